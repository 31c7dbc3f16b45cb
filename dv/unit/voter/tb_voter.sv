// Hough voter unit testbench

`include "msf_defs.vh"

module tb_voter
  import msf_ecc_pkg::*;
#(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS   = 128
);

  localparam LAYER_W = $clog2(NUM_LAYERS);
  localparam STRIP_W = $clog2(NUM_STRIPS);
  localparam CENT_W = STRIP_W + 3;
  localparam BIN_W = $clog2(NUM_BINS);
  localparam OFFSET_W = CENT_W + 1;
  localparam OFFSET_CODE_W = OFFSET_W + OffsetCheckW;
  localparam L = NUM_LAYERS;
  localparam NS = NUM_SLOPES;
  localparam NI = NUM_BINS;

  // Cell {parity, tag, count, mask}
  localparam TAG_W = `MSF_TAG_W;
  localparam COUNT_W = `MSF_VOTE_COUNT_W;
  localparam NUM_BANKS = `MSF_ACC_BANKS;
  localparam CELL_W = 1 + TAG_W + COUNT_W + L;
  localparam WORD_W = NUM_BANKS * CELL_W;
  localparam VOTE_W = COUNT_W + L;
  localparam TAG_LSB = L + COUNT_W;
  localparam MAX_COUNT = 7;

  // Geometry and schedule
  localparam BIN_SPAN = 32 * NI;
  localparam MAX_CENTROID = 8 * (NUM_STRIPS - 1);
  localparam OFFSET_RANGE = BIN_SPAN / 4;
  localparam FIRST_LIVE = `MSF_INIT_XINGS;
  localparam XING_CYCLES = `MSF_XING_CYCLES;
  localparam INIT_CYCLES = `MSF_INIT_XINGS * `MSF_XING_CYCLES;
  localparam WINDOW_CLOSE = `MSF_CYC_CLOSE;
  localparam DEADLINE = `MSF_CYC_DEADLINE;
  localparam OPEN_SPAN = 16;
  localparam VISIT_BOUND = 800;

  // Offers leave four cycles after the cluster, and its RAM write is one cycle earlier
  localparam OUT_LATENCY = 4;
  localparam WRITE_LATENCY = 3;
  localparam RING = 16;
  localparam VOTED_TARGETS = 11;
  localparam MAX_ERRORS = 20;
  localparam CYCLE_LIMIT = 200000;

  // Kinds of input cycles
  localparam int ENTRY_RESET = 0;
  localparam int ENTRY_INIT = 1;
  localparam int ENTRY_IDLE = 2;
  localparam int ENTRY_CLUSTER = 3;
  localparam int ENTRY_DROPPED = 4;

  // Operations still in the pipeline when a resync acts
  localparam RESYNC_WRITES = WRITE_LATENCY;
  localparam RESYNC_OUTPUTS = OUT_LATENCY;

  // Clock and design under test
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy = 1'b1;
  logic init_busy_early = 1'b1;
  logic resync_load = 1'b0;
  logic resync_load_early = 1'b0;
  logic [7:0] xing_seq = '0;
  logic [7:0] first_live = 8'(FIRST_LIVE);
  logic s_clu_valid = 1'b0;
  logic [7:0] s_clu_seq = '0;
  logic s_clu_bank = 1'b0;
  logic [LAYER_W-1:0] s_clu_layer = '0;
  logic [CENT_W-1:0] s_clu_centroid = '0;
  logic s_close_valid = 1'b0;
  logic [7:0] s_close_seq = '0;
  wire vote_stall;
  logic [2*L*NS*OFFSET_CODE_W-1:0] offsets;
  logic [2*`MSF_CFG4_W-1:0] threshold = '0;
  wire [NS-1:0] m_offer_valid;
  wire [7:0] m_offer_seq;
  wire [NS*BIN_W-1:0] m_offer_bin;
  wire [NS*L-1:0] m_offer_mask;
  wire [NS*COUNT_W-1:0] m_offer_count;
  wire m_close_valid;
  wire [7:0] m_close_seq;
  wire [`MSF_CNT_STEP_W-1:0] pipe_parity_count;
  wire [`MSF_CNT_STEP_W-1:0] cell_parity_count;
  wire [`MSF_CNT_STEP_W-1:0] vote_mismatch_count;
  wire table_err_valid;
  wire [`MSF_SEQ_W-1:0] table_err_seq;
  wire [`MSF_CNT_STEP_W-1:0] table_err_count;

  always #5 clk = ~clk;

  msf_voter #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_SLOPES(NUM_SLOPES),
      .NUM_BINS  (NUM_BINS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .init_busy_early(init_busy_early),
      .resync_load_early(resync_load_early),
      .seq(xing_seq),
      .first_live(first_live),
      .s_clu_valid(s_clu_valid),
      .s_clu_seq(s_clu_seq),
      .s_clu_bank(s_clu_bank),
      .s_clu_layer(s_clu_layer),
      .s_clu_centroid(s_clu_centroid),
      .s_close_valid(s_close_valid),
      .s_close_seq(s_close_seq),
      .vote_stall(vote_stall),
      .offsets(offsets),
      .threshold(threshold),
      .m_offer_valid(m_offer_valid),
      .m_offer_seq(m_offer_seq),
      .m_offer_bin(m_offer_bin),
      .m_offer_mask(m_offer_mask),
      .m_offer_count(m_offer_count),
      .m_close_valid(m_close_valid),
      .m_close_seq(m_close_seq),
      .pipe_parity_count(pipe_parity_count),
      .cell_parity_count(cell_parity_count),
      .table_err_valid(table_err_valid),
      .table_err_seq(table_err_seq),
      .table_err_count(table_err_count),
      .vote_mismatch_count(vote_mismatch_count)
  );

  // Configuration
  int offset_tab[2][L][NS];
  int threshold_tab[2];

  // Reference cells {count, mask} by lane, bin and crossing, and the last word written
  logic [VOTE_W-1:0] ref_cell[NS][NI][256];
  logic [WORD_W-1:0] mirror[NS][NI];
  bit mirror_known[NS][NI];
  int visit_cycle[NS][NI];
  int visit_gap[NS][NI];
  int longest_gap = 0;

  // RAM write ports of every lane
  logic [NS-1:0] tap_wr_en;
  logic [BIN_W-1:0] tap_wr_addr[NS];
  logic [WORD_W-1:0] tap_wr_data[NS];
  logic [NS-1:0] tap_modify_valid;
  logic [BIN_W-1:0] tap_modify_addr[NS];

  // Input cycles waiting for their write and outputs
  int ent_kind[RING];
  int ent_seq[RING];
  int ent_acc_bank[RING];
  bit ent_close_valid[RING];
  int ent_close_seq[RING];
  logic [NS-1:0] ent_inject[RING];
  bit ent_flush[RING];
  bit ent_in_range[RING][NS];
  int ent_bin[RING][NS];
  logic [CELL_W-1:0] ent_cell[RING][NS];
  bit ent_offer[RING][NS];
  logic [VOTE_W-1:0] ent_before[RING][NS];
  int ent_layer[RING];
  int ent_threshold[RING];
  int ct_hist[RING];

  // Crossing state
  int cyc = 0;
  int live_start = 0;
  bit live_armed = 1'b0;
  int closed_through = FIRST_LIVE - 1;
  bit stall_last = 1'b0;
  int bank_tab[256];
  bit bank_hold = 1'b0;
  int pool_centroid[256][4];

  // Loop bounds kept in variables, so that the simulator does not unroll the checks
  int lane_total;
  int word_total;
  int scan_lane = 0;

  // Sequencer controls
  int avoid_lane = -1;
  int avoid_bin = 0;
  bit fast_close = 1'b0;
  bit hold_close = 1'b0;
  int close_pct = 20;
  bit scan_request = 1'b0;
  logic [NS-1:0] scan_bad;
  logic [NS-1:0] flip_write_valid = '0;
  logic [NS-1:0] flip_read_visit = '0;
  logic [NS-1:0] flip_modify_addr = '0;

  // Resync and voted-target upsets
  bit resync_request = 1'b0;
  int resync_cycle = -1;
  int resync_first = 0;
  int mismatch_total = 0;
  int cov_resync_drop = 0;
  int cov_resync_flush = 0;

  // Observations
  int last_sweep_cycle = -1;
  int last_sweep_addr = 0;
  int last_vote_cycle[NS];
  int last_vote_addr[NS];
  int last_vote_bank[NS];
  int last_vote_cycle2[NS];
  int last_vote_addr2[NS];
  int last_vote_bank2[NS];
  int last_lane_sweep_cycle;
  int cell_expect = 0;
  int cell_seen = 0;
  int pipe_expect = 0;
  int pipe_seen = 0;
  int table_expect = 0;
  int table_seen = 0;
  int table_flag_seq = -1;
  int errors = 0;
  int cluster_total = 0;
  int offer_total = 0;
  int close_total = 0;

  // Coverage
  int cov_forward[3][2];
  int cov_vote_sweep[3];
  int cov_sweep_vote[3];
  int cov_saturate = 0;
  int cov_tag_replace = 0;
  int cov_cell_parity = 0;
  int cov_pipe_parity = 0;
  int cov_stall = 0;
  int cov_close_offers = 0;
  int cov_out_of_range = 0;
  int cov_alias_empty = 0;
  int cov_first_cycle = 0;

  // Random numbers from the seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL %0d errors", errors);
      $finish;
    end
  endtask

  // Cell helpers
  function automatic logic [CELL_W-1:0] make_cell(int seq, logic [VOTE_W-1:0] vote);
    logic [TAG_W-1:0] tag;
    tag = TAG_W'(seq >> 3);
    return {^{tag, vote}, tag, vote};
  endfunction

  function automatic logic [CELL_W-1:0] word_cell(logic [WORD_W-1:0] word, int bank);
    return word[bank*CELL_W+:CELL_W];
  endfunction

  function automatic bit cell_good(logic [CELL_W-1:0] item);
    return ^item == 1'b0;
  endfunction

  function automatic int cell_tag(logic [CELL_W-1:0] item);
    return int'(item[TAG_LSB+:TAG_W]);
  endfunction

  function automatic int cell_count(logic [CELL_W-1:0] item);
    return int'(item[L+:COUNT_W]);
  endfunction

  // Votes of crossing seq as seen through a cell
  function automatic logic [VOTE_W-1:0] cell_votes(logic [CELL_W-1:0] item, int seq);
    if (cell_good(item) && (cell_tag(item) == ((seq >> 3) & 15))) begin
      return item[VOTE_W-1:0];
    end
    return '0;
  endfunction

  function automatic bit open_under(int crossing7, int through);
    int ahead;
    ahead = (crossing7 - through) & 127;
    return (ahead >= 1) && (ahead <= OPEN_SPAN);
  endfunction

  function automatic int popcount(logic [L-1:0] mask);
    int total;
    total = 0;
    for (int layer = 0; layer < L; layer++) begin
      total += int'(mask[layer]);
    end
    return total;
  endfunction

  // Crossing timing
  function automatic bit is_live(int cycle);
    return live_armed && (cycle >= live_start);
  endfunction

  function automatic int start_cycle(int crossing);
    return live_start + XING_CYCLES * (crossing - FIRST_LIVE);
  endfunction

  function automatic int lane_bin(int bank, int layer, int centroid, int lane);
    int diff;
    diff = centroid - offset_tab[bank][layer][lane];
    if ((diff < 0) || (diff >= BIN_SPAN)) begin
      return -1;
    end
    return diff / 32;
  endfunction

  // Lowest legal centroid that lands in a bin of one lane
  function automatic int find_centroid(int lane, int bank, int layer, int bin);
    int low;
    int centroid;
    low = 32 * bin + offset_tab[bank][layer][lane];
    centroid = (low <= 0) ? 0 : ((low + 3) / 4) * 4;
    if ((centroid < low) || (centroid > low + 31) || (centroid > MAX_CENTROID)) begin
      return -1;
    end
    return centroid;
  endfunction

  function automatic int random_centroid();
    int first;
    int width;
    width = rnd_range(1, 3);
    first = rnd_range(0, NUM_STRIPS - width);
    return (2 * first + width - 1) * 4;
  endfunction

  // Load offsets and thresholds
  task automatic load_config(int spread);
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < L; layer++) begin
        for (int lane = 0; lane < lane_total; lane++) begin
          offset_tab[bank][layer][lane] = rnd_range(-spread, spread);
          offsets[((bank*L+layer)*NS+lane)*OFFSET_CODE_W+:OFFSET_CODE_W] = OFFSET_CODE_W'(
              encode(MaxDataW'(OFFSET_W'(offset_tab[bank][layer][lane])), OFFSET_W, OffsetCheckW));
        end
      end
    end
  endtask

  task automatic set_thresholds(int bank0, int bank1);
    threshold_tab[0] = bank0;
    threshold_tab[1] = bank1;
    threshold = {4'(bank1), 4'(bank0)};
  endtask

  // Forget everything the design held before a reset
  task automatic model_reset();
    for (int slot = 0; slot < RING; slot++) begin
      ent_kind[slot] = ENTRY_RESET;
      ent_inject[slot] = '0;
      ent_flush[slot] = 1'b0;
      ent_close_valid[slot] = 1'b0;
      ct_hist[slot] = FIRST_LIVE - 1;
    end
    for (int lane = 0; lane < lane_total; lane++) begin
      for (int word = 0; word < word_total; word++) begin
        mirror_known[lane][word] = 1'b0;
      end
      last_vote_cycle[lane]  = -100;
      last_vote_cycle2[lane] = -100;
    end
    last_lane_sweep_cycle = -100;
    closed_through = FIRST_LIVE - 1;
    live_armed = 1'b0;
    stall_last = 1'b0;
    resync_cycle = -1;
    cell_expect = 0;
    cell_seen = 0;
    pipe_expect = 0;
    pipe_seen = 0;
    table_expect = 0;
    table_seen = 0;
  endtask

  // Check the outputs of the cluster four cycles back
  task automatic check_outputs();
    int slot;
    bit any_offer;
    bit expect_offer;
    slot = (cyc - OUT_LATENCY) & (RING - 1);
    any_offer = 1'b0;
    if (m_close_valid !== (ent_close_valid[slot] && !ent_flush[slot])) begin
      fail($sformatf(
           "close valid %b, expected %b", m_close_valid, ent_close_valid[slot] && !ent_flush[slot]
           ));
    end else if (m_close_valid && (int'(m_close_seq) != ent_close_seq[slot])) begin
      fail($sformatf("close of %0d, expected %0d", m_close_seq, ent_close_seq[slot]));
    end
    for (int lane = 0; lane < lane_total; lane++) begin
      expect_offer = (ent_kind[slot] == ENTRY_CLUSTER) && ent_in_range[slot][lane] &&
          ent_offer[slot][lane] && !ent_inject[slot][lane] && !ent_flush[slot];
      if (m_offer_valid[lane] !== expect_offer) begin
        fail($sformatf("lane %0d offer %b, expected %b", lane, m_offer_valid[lane], expect_offer));
      end else if (expect_offer) begin
        any_offer = 1'b1;
        offer_total++;
        if ((int'(m_offer_bin[lane*BIN_W+:BIN_W]) != ent_bin[slot][lane]) ||
            (m_offer_mask[lane*L+:L] !== ent_cell[slot][lane][L-1:0]) ||
            (m_offer_count[lane*COUNT_W+:COUNT_W] !== ent_cell[slot][lane][L+:COUNT_W])) begin
          fail($sformatf(
               "lane %0d offer bin %0d mask %h count %0d, expected %0d %h %0d",
               lane,
               m_offer_bin[lane*BIN_W+:BIN_W],
               m_offer_mask[lane*L+:L],
               m_offer_count[lane*COUNT_W+:COUNT_W],
               ent_bin[slot][lane],
               ent_cell[slot][lane][L-1:0],
               ent_cell[slot][lane][L+:COUNT_W]
               ));
        end
      end
    end
    if (any_offer && (int'(m_offer_seq) != ent_seq[slot])) begin
      fail($sformatf("offer of %0d, expected %0d", m_offer_seq, ent_seq[slot]));
    end
    if (any_offer && m_close_valid) begin
      cov_close_offers++;
    end

    // Nothing of a crossing before the resync leaves after it, checked while
    // the 8-bit sequence numbers cannot wrap past the resync
    if ((resync_cycle >= 0) && (cyc > resync_cycle) && (cyc < resync_cycle + 64 * XING_CYCLES))
    begin
      if (m_close_valid && (((int'(m_close_seq) - resync_first) & 255) >= 128)) begin
        fail($sformatf("close of %0d after the resync at %0d", m_close_seq, resync_first));
      end
      if ((m_offer_valid != '0) && (((int'(m_offer_seq) - resync_first) & 255) >= 128)) begin
        fail($sformatf("offer of %0d after the resync at %0d", m_offer_seq, resync_first));
      end
    end
    if (m_close_valid) begin
      close_total++;
    end

    // Parity and table error counts, never ahead of the upsets deposited
    if ($isunknown({pipe_parity_count, cell_parity_count, table_err_count})) begin
      fail("parity or table error count unknown");
    end else begin
      pipe_seen += int'(pipe_parity_count);
      cell_seen += int'(cell_parity_count);
      table_seen += int'(table_err_count);
      if (pipe_parity_count != 0) cov_pipe_parity++;
      if (cell_parity_count != 0) cov_cell_parity++;
    end
    if (pipe_seen > pipe_expect) begin
      fail($sformatf("%0d pipeline parity drops counted, %0d upsets deposited", pipe_seen,
                     pipe_expect));
      pipe_expect = pipe_seen;
    end
    if (cell_seen > cell_expect) begin
      fail($sformatf("%0d cell parity errors counted, %0d cells corrupted", cell_seen, cell_expect));
      cell_expect = cell_seen;
    end
    if (table_seen > table_expect) begin
      fail($sformatf("%0d offset double errors counted, %0d expected", table_seen, table_expect));
      table_expect = table_seen;
    end
    if (table_err_valid === 1'b1) begin
      if (int'(table_err_seq) != table_flag_seq) begin
        fail($sformatf("table error of %0d, expected %0d", table_err_seq, table_flag_seq));
      end
      table_flag_seq = -1;
    end
  endtask

  // Compare the counts once the pipeline has drained
  task automatic check_counts(string label);
    if (pipe_seen != pipe_expect) begin
      fail($sformatf("%s: %0d pipeline parity drops counted, %0d expected", label, pipe_seen,
                     pipe_expect));
    end
    if (cell_seen != cell_expect) begin
      fail($sformatf("%s: %0d cell parity errors counted, %0d expected", label, cell_seen,
                     cell_expect));
    end
    if (table_seen != table_expect) begin
      fail($sformatf("%s: %0d offset double errors counted, %0d expected", label, table_seen,
                     table_expect));
    end
    pipe_expect = pipe_seen;
    cell_expect = cell_seen;
    table_expect = table_seen;
  endtask

  // Note a vote write for the forwarding and sweep coverage
  task automatic note_vote(int lane, int addr, int bank);
    for (int distance = 1; distance <= 2; distance++) begin
      if ((last_vote_cycle[lane] == cyc - distance) && (last_vote_addr[lane] == addr)) begin
        cov_forward[distance][last_vote_bank[lane]==bank]++;
      end else if ((last_vote_cycle2[lane] == cyc - distance) && (last_vote_addr2[lane] == addr)) begin
        cov_forward[distance][last_vote_bank2[lane]==bank]++;
      end
      if ((last_lane_sweep_cycle == cyc - distance) && (last_sweep_addr == addr)) begin
        cov_sweep_vote[distance]++;
      end
    end
    last_vote_cycle2[lane] = last_vote_cycle[lane];
    last_vote_addr2[lane]  = last_vote_addr[lane];
    last_vote_bank2[lane]  = last_vote_bank[lane];
    last_vote_cycle[lane]  = cyc;
    last_vote_addr[lane]   = addr;
    last_vote_bank[lane]   = bank;
  endtask

  // Check the RAM writes of the operation three cycles back
  task automatic check_writes();
    int slot;
    int addr;
    int sweep_addr;
    int writers;
    int dropped;
    int bank;
    int crossing7;
    int ct_old;
    int ct_new;
    bit open_old;
    bit open_new;
    bit expect_write;
    logic [WORD_W-1:0] data;
    logic [CELL_W-1:0] old_cell;
    logic [CELL_W-1:0] new_cell;
    slot = (cyc - WRITE_LATENCY) & (RING - 1);
    writers = 0;
    sweep_addr = -1;
    for (int lane = 0; lane < lane_total; lane++) begin
      writers += int'(tap_wr_en[lane] === 1'b1);
    end
    case (ent_kind[slot])
      ENTRY_RESET: begin
        if (writers != 0) begin
          fail("RAM write after reset");
        end
      end
      ENTRY_INIT: begin
        if (writers != NS) begin
          fail($sformatf("initialization wrote %0d lanes", writers));
        end
        for (int lane = 0; lane < lane_total; lane++) begin
          addr = int'(tap_wr_addr[lane]);
          if (tap_wr_data[lane] !== '0) begin
            fail($sformatf("lane %0d initialization word %0d not zero", lane, addr));
          end
          if (lane == 0) begin
            sweep_addr = addr;
          end else if (addr != sweep_addr) begin
            fail("initialization words differ between lanes");
          end
          mirror[lane][addr] = '0;
          mirror_known[lane][addr] = 1'b1;
          visit_cycle[lane][addr] = cyc;
        end
      end
      ENTRY_CLUSTER: begin
        bank = ent_acc_bank[slot];
        for (int lane = 0; lane < lane_total; lane++) begin
          expect_write = ent_in_range[slot][lane] && !ent_inject[slot][lane];
          if (tap_wr_en[lane] !== expect_write) begin
            fail($sformatf("lane %0d write %b, expected %b", lane, tap_wr_en[lane], expect_write));
            continue;
          end
          if (!expect_write) begin
            continue;
          end
          addr = int'(tap_wr_addr[lane]);
          data = tap_wr_data[lane];
          if (addr != ent_bin[slot][lane]) begin
            fail($sformatf(
                 "lane %0d vote wrote word %0d, expected %0d", lane, addr, ent_bin[slot][lane]));
            continue;
          end
          if (!mirror_known[lane][addr]) begin
            fail($sformatf("lane %0d vote on word %0d never initialized", lane, addr));
          end
          old_cell = word_cell(mirror[lane][addr], bank);
          if (cell_good(
                  old_cell
              ) && (cell_count(
                  old_cell
              ) != 0) && (cell_tag(
                  old_cell
              ) != ((ent_seq[slot] >> 3) & 15))) begin
            cov_tag_replace++;
          end
          for (int other = 0; other < NUM_BANKS; other++) begin
            new_cell = word_cell(data, other);
            if (other == bank) begin
              if (new_cell !== ent_cell[slot][lane]) begin
                fail($sformatf(
                     "lane %0d word %0d bank %0d cell %h, expected %h",
                     lane,
                     addr,
                     other,
                     new_cell,
                     ent_cell[slot][lane]
                     ));
              end
            end else if (new_cell !== word_cell(mirror[lane][addr], other)) begin
              fail($sformatf(
                   "lane %0d word %0d bank %0d changed by a vote of bank %0d",
                   lane,
                   addr,
                   other,
                   bank
                   ));
            end
          end
          mirror[lane][addr] = data;
          note_vote(lane, addr, bank);
        end
      end
      ENTRY_DROPPED: begin
        if (writers != 0) begin
          fail($sformatf("vote dropped by the resync wrote %0d lanes", writers));
        end
      end
      ENTRY_IDLE: begin
        dropped = 0;
        for (int lane = 0; lane < lane_total; lane++) begin
          dropped += int'(ent_inject[slot][lane]);
        end
        if ((writers != 0) && (writers != NS - dropped)) begin
          fail($sformatf("sweep wrote %0d lanes with %0d dropped", writers, dropped));
        end
        if (writers != 0) begin
          ct_old = ct_hist[(cyc-6)&(RING-1)];
          ct_new = ct_hist[(cyc-1)&(RING-1)];
          for (int lane = 0; lane < lane_total; lane++) begin
            if (tap_wr_en[lane] !== 1'b1) begin
              continue;
            end
            addr = int'(tap_wr_addr[lane]);
            data = tap_wr_data[lane];
            if (sweep_addr < 0) begin
              sweep_addr = addr;
            end else if (addr != sweep_addr) begin
              fail("sweep words differ between lanes");
              continue;
            end
            if (!mirror_known[lane][addr]) begin
              fail($sformatf("lane %0d sweep of word %0d never initialized", lane, addr));
            end
            for (int other = 0; other < NUM_BANKS; other++) begin
              old_cell  = word_cell(mirror[lane][addr], other);
              new_cell  = word_cell(data, other);
              crossing7 = (cell_tag(old_cell) << 3) | other;
              open_old  = open_under(crossing7, ct_old);
              open_new  = open_under(crossing7, ct_new);
              if (!cell_good(old_cell) || (!open_old && !open_new)) begin
                if (new_cell !== '0) begin
                  fail($sformatf(
                       "lane %0d word %0d bank %0d not cleared by the sweep", lane, addr, other));
                end
              end else if (open_old && open_new) begin
                if (new_cell !== old_cell) begin
                  fail($sformatf(
                       "lane %0d word %0d bank %0d of an open crossing swept", lane, addr, other));
                end
              end else if ((new_cell !== old_cell) && (new_cell !== '0)) begin
                fail($sformatf("lane %0d word %0d bank %0d altered by the sweep", lane, addr, other
                     ));
              end
            end
            for (int distance = 1; distance <= 2; distance++) begin
              if ((last_vote_cycle[lane] == cyc - distance) && (last_vote_addr[lane] == addr)) begin
                cov_vote_sweep[distance]++;
              end
            end
            mirror[lane][addr] = data;

            // Visit gap of this lane's word
            visit_gap[lane][addr] = cyc - visit_cycle[lane][addr];
            if (is_live(cyc) && (visit_gap[lane][addr] > VISIT_BOUND)) begin
              fail($sformatf("lane %0d word %0d swept after %0d cycles", lane, addr,
                             visit_gap[lane][addr]));
            end
            if (is_live(cyc) && (visit_gap[lane][addr] > longest_gap)) begin
              longest_gap = visit_gap[lane][addr];
            end
            visit_cycle[lane][addr] = cyc;
          end
          last_sweep_cycle = cyc;
          last_sweep_addr = sweep_addr;
          last_lane_sweep_cycle = cyc;
        end
      end
      default: fail("bad entry");
    endcase
  endtask

  // Vote the cluster of this cycle into the reference
  task automatic take_inputs();
    int slot;
    int crossing;
    int seq;
    int bank;
    int layer;
    int bin;
    logic [VOTE_W-1:0] vote;
    logic [L-1:0] mask;
    int count;
    slot = cyc & (RING - 1);
    ent_inject[slot] = '0;
    ent_flush[slot] = 1'b0;
    ent_close_valid[slot] = s_close_valid;
    ent_close_seq[slot] = int'(s_close_seq);
    if (init_busy) begin
      ent_kind[slot] = ENTRY_INIT;
      if (s_clu_valid || s_close_valid) begin
        fail("traffic during initialization");
      end
      if (is_live(cyc)) begin
        fail("initialization past crossing 63");
      end
      ct_hist[slot] = closed_through;
      return;
    end
    if (!is_live(cyc)) begin
      fail("initialization ended early");
    end
    if (cyc == live_start) begin
      for (int lane = 0; lane < lane_total; lane++) begin
        for (int word = 0; word < word_total; word++) begin
          visit_cycle[lane][word] = cyc;
        end
      end
    end

    // Start a crossing every nine cycles
    if (((cyc - live_start) % XING_CYCLES) == 0) begin
      crossing = FIRST_LIVE + (cyc - live_start) / XING_CYCLES;
      seq = crossing & 255;
      for (int lane = 0; lane < lane_total; lane++) begin
        for (int word = 0; word < word_total; word++) begin
          ref_cell[lane][word][seq] = '0;
        end
      end
      bank_tab[seq] = bank_hold ? bank_tab[(seq+255)&255] :
          (chance(8) ? 1 - bank_tab[(seq+255)&255] : bank_tab[(seq+255)&255]);
      for (int track = 0; track < 4; track++) begin
        pool_centroid[seq][track] = random_centroid();
      end
    end

    ent_kind[slot] = s_clu_valid ? ENTRY_CLUSTER : ENTRY_IDLE;
    if (s_clu_valid) begin
      cluster_total++;
      seq = int'(s_clu_seq);
      crossing = closed_through + ((seq - closed_through) & 255);
      if (stall_last) begin
        fail("cluster in a stalled cycle");
      end
      if ((crossing - closed_through < 1) || (crossing - closed_through > 2)) begin
        fail($sformatf("cluster of %0d with closed-through %0d", crossing, closed_through));
      end
      if (cyc < start_cycle(crossing)) begin
        fail($sformatf("cluster of %0d before its crossing", crossing));
      end
      if (s_close_valid && (s_close_seq == s_clu_seq)) begin
        fail("cluster with its own close");
      end
      if (cyc == live_start) begin
        cov_first_cycle++;
      end
      bank = int'(s_clu_bank);
      layer = int'(s_clu_layer);
      ent_seq[slot] = seq;
      ent_acc_bank[slot] = seq & 7;
      ent_layer[slot] = layer;
      ent_threshold[slot] = threshold_tab[bank];
      for (int lane = 0; lane < lane_total; lane++) begin
        bin = lane_bin(bank, layer, int'(s_clu_centroid), lane);
        ent_in_range[slot][lane] = (bin >= 0);
        ent_bin[slot][lane] = bin;
        if (bin < 0) begin
          cov_out_of_range++;
          continue;
        end
        vote = ref_cell[lane][bin][seq];
        ent_before[slot][lane] = vote;
        count = int'(vote[L+:COUNT_W]);
        if (count == MAX_COUNT) begin
          cov_saturate++;
        end
        count = (count == MAX_COUNT) ? MAX_COUNT : count + 1;
        mask = vote[L-1:0] | (L'(1) << layer);
        vote = {COUNT_W'(count), mask};
        ref_cell[lane][bin][seq] = vote;
        ent_cell[slot][lane] = make_cell(seq, vote);
        ent_offer[slot][lane] = popcount(mask) >= threshold_tab[bank];
      end
    end

    // Follow the closes
    if (s_close_valid) begin
      if (int'(s_close_seq) != ((closed_through + 1) & 255)) begin
        fail($sformatf("close of %0d after %0d", s_close_seq, closed_through));
      end
      closed_through++;
    end
    ct_hist[slot] = closed_through;
  endtask

  // Undo the votes whose writes were suppressed
  task automatic drop_injected();
    int slot;
    int later;
    int bin;
    int seq;
    int count;
    logic [VOTE_W-1:0] vote;
    slot = (cyc - WRITE_LATENCY) & (RING - 1);
    if ((ent_kind[slot] != ENTRY_CLUSTER) || (ent_inject[slot] == '0)) begin
      return;
    end
    for (int lane = 0; lane < lane_total; lane++) begin
      if (!ent_inject[slot][lane] || !ent_in_range[slot][lane]) begin
        continue;
      end
      bin  = ent_bin[slot][lane];
      seq  = ent_seq[slot];
      vote = ent_before[slot][lane];

      // Replay the votes on the same cell that followed the lost one
      for (int distance = 1; distance < WRITE_LATENCY; distance++) begin
        later = (slot + distance) & (RING - 1);
        if ((ent_kind[later] == ENTRY_CLUSTER) && ent_in_range[later][lane] &&
            (ent_bin[later][lane] == bin) && (ent_seq[later] == seq)) begin
          ent_before[later][lane] = vote;
          if (ent_inject[later][lane]) begin
            continue;
          end
          count = int'(vote[L+:COUNT_W]);
          count = (count == MAX_COUNT) ? MAX_COUNT : count + 1;
          vote = {COUNT_W'(count), vote[L-1:0] | (L'(1) << ent_layer[later])};
          ent_cell[later][lane] = make_cell(seq, vote);
          ent_offer[later][lane] = popcount(vote[L-1:0]) >= ent_threshold[later];
        end
      end
      ref_cell[lane][bin][seq] = vote;
    end
  endtask

  // Drop what a resync in this cycle removes. The write of the operation three
  // cycles back lands, but its offer does not leave.
  task automatic apply_resync();
    int slot;
    for (int distance = 0; distance < RESYNC_OUTPUTS; distance++) begin
      slot = (cyc - distance) & (RING - 1);
      ent_flush[slot] = 1'b1;
      if (ent_close_valid[slot]) begin
        cov_resync_flush++;
      end
      if ((distance < RESYNC_WRITES) && (ent_kind[slot] == ENTRY_CLUSTER)) begin
        ent_kind[slot] = ENTRY_DROPPED;
        cov_resync_drop++;
      end
    end
    closed_through = FIRST_LIVE + (cyc - live_start) / XING_CYCLES;
    ct_hist[cyc&(RING-1)] = closed_through;
    resync_cycle = cyc;
    resync_first = (closed_through + 1) & 255;
    $display("voter: resync at cycle %0d, first crossing %0d", cyc, closed_through + 1);
  endtask

  // Check every cycle at the clock edge
  always @(posedge clk) begin
    if (rst) begin
      model_reset();
    end else begin
      check_outputs();
      drop_injected();
      check_writes();
      take_inputs();
      if (resync_load) begin
        apply_resync();
      end
      if ($isunknown(vote_mismatch_count)) begin
        fail("vote mismatch count unknown");
      end else begin
        mismatch_total += int'(vote_mismatch_count);
      end
      if (vote_stall) begin
        cov_stall++;
      end
      stall_last = vote_stall;
      if (is_live(cyc) && (cyc == live_start + WRITE_LATENCY)) begin
        for (int lane = 0; lane < lane_total; lane++) begin
          for (int word = 0; word < word_total; word++) begin
            if (!mirror_known[lane][word]) begin
              fail($sformatf("lane %0d word %0d not initialized", lane, word));
            end
          end
        end
      end
      // Scan the words of one lane a cycle for a visit that never came
      if (is_live(cyc)) begin
        scan_lane = (scan_lane + 1) % lane_total;
        for (int word = 0; word < word_total; word++) begin
          if (cyc - visit_cycle[scan_lane][word] > VISIT_BOUND + WRITE_LATENCY) begin
            fail($sformatf("lane %0d word %0d not swept for %0d cycles", scan_lane, word,
                           cyc - visit_cycle[scan_lane][word]));
            visit_cycle[scan_lane][word] = cyc;
          end
        end
      end
    end
    cyc++;
    if (cyc > CYCLE_LIMIT) begin
      errors++;
      $display("FAIL cycle limit reached");
      $finish;
    end
  end

  // Watch the RAM ports of every lane
  for (genvar lane = 0; lane < NS; lane++) begin : gen_tap
    assign tap_wr_en[lane]   = dut.gen_lane[lane].u_lane.u_ram.wr_en;
    assign tap_wr_addr[lane] = dut.gen_lane[lane].u_lane.u_ram.wr_addr;
    assign tap_wr_data[lane] = dut.gen_lane[lane].u_lane.u_ram.wr_data;
    assign tap_modify_valid[lane] = dut.gen_lane[lane].u_lane.modify_valid_reg;
    assign tap_modify_addr[lane] = dut.gen_lane[lane].u_lane.modify_addr_reg;

    // Compare the RAM with the words written
    function automatic bit lane_differs();
      for (int word = 0; word < word_total; word++) begin
        if (dut.gen_lane[lane].u_lane.u_ram.mem[word] !== mirror[lane][word]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    assign scan_bad[lane] = scan_request && lane_differs();

    // Raise or clear the write-stage valid bit of this lane on request
    always @(posedge flip_write_valid[lane]) begin
      dut.gen_lane[lane].u_lane.write_valid_reg = !dut.gen_lane[lane].u_lane.write_valid_reg;
    end

    // Flip the low bit of the read-stage visit address of this lane on request
    always @(posedge flip_read_visit[lane]) begin
      dut.gen_lane[lane].u_lane.read_visit_reg[0] = !dut.gen_lane[lane].u_lane.read_visit_reg[0];
    end

    // Flip the low bit of the modify-stage address of this lane on request
    always @(posedge flip_modify_addr[lane]) begin
      dut.gen_lane[lane].u_lane.modify_addr_reg[0] = !dut.gen_lane[lane].u_lane.modify_addr_reg[0];
    end
  end

  // Drive one cycle: a cluster if asked and legal, and the close that is due
  task automatic step(input bit want, input int crossing, input int layer, input int centroid,
                      output bit sent);
    int next;
    int age;
    bit close_now;
    bit pick;
    @(negedge clk);
    xing_seq = is_live(cyc) ? 8'(FIRST_LIVE + (cyc - live_start) / XING_CYCLES) : 8'd0;
    resync_load = resync_request && is_live(cyc) &&
        (((cyc - live_start) % XING_CYCLES) == XING_CYCLES - 1);
    resync_load_early = resync_request && is_live(cyc + 1) &&
        (((cyc + 1 - live_start) % XING_CYCLES) == XING_CYCLES - 1);
    if (resync_load) begin
      resync_request = 1'b0;
    end
    pick = (crossing < 0);
    next = closed_through + 1;
    age = cyc - start_cycle(next);
    close_now = is_live(cyc) && !hold_close &&
        ((age >= DEADLINE) || ((age >= WINDOW_CLOSE) && (fast_close || chance(close_pct))));

    // Pick a random cluster of an open crossing when none is given
    if (crossing < 0) begin
      crossing = (close_now || chance(30)) ? next + 1 : next;
      if (cyc < start_cycle(crossing)) begin
        crossing = next;
      end
      layer = rnd_range(0, L - 1);
      centroid = chance(60) ? pool_centroid[crossing&255][rnd_range(0, 3)] : random_centroid();
      for (
          int tries = 0;
          tries < 8 && (avoid_lane >= 0) && (lane_bin(
              bank_tab[crossing&255], layer, centroid, avoid_lane
          ) == avoid_bin);
          tries++
      ) begin
        centroid = random_centroid();
      end
      if ((avoid_lane >= 0) && (lane_bin(
              bank_tab[crossing&255], layer, centroid, avoid_lane
          ) == avoid_bin)) begin
        want = 1'b0;
      end
    end

    sent = want && is_live(cyc) && !stall_last && (crossing - closed_through >= 1) &&
        (crossing - closed_through <= 2) && !(close_now && (crossing == next)) &&
        (cyc >= start_cycle(crossing));
    init_busy = !is_live(cyc);
    init_busy_early = !is_live(cyc + 1);
    s_close_valid = close_now;
    s_close_seq = 8'(next);
    s_clu_valid = sent;
    s_clu_seq = 8'(crossing);
    s_clu_bank = 1'(bank_tab[crossing&255]);
    s_clu_layer = LAYER_W'(layer);
    s_clu_centroid = CENT_W'(centroid);
    if (pick && want && !sent && !stall_last && (cyc >= start_cycle(next + 1))) begin
      fail("random cluster refused");
    end
  endtask

  task automatic idle(int cycles);
    bit sent;
    for (int count = 0; count < cycles; count++) begin
      step(1'b0, 0, 0, 0, sent);
    end
  endtask

  // Send one cluster as soon as its crossing allows
  task automatic send(int crossing, int layer, int centroid);
    bit sent;
    sent = 1'b0;
    for (int tries = 0; tries < 400 && !sent; tries++) begin
      step(1'b1, crossing, layer, centroid, sent);
    end
    if (!sent) begin
      fail($sformatf("cluster of crossing %0d never legal", crossing));
    end
  endtask

  // Closed-through number once the close driven in this cycle is taken
  function automatic int closed_now();
    return closed_through + int'(s_close_valid);
  endfunction

  // Wait until a crossing can take clusters
  task automatic wait_open(int crossing);
    for (int tries = 0; tries < 2000; tries++) begin
      if ((crossing - closed_now() >= 1) && (crossing - closed_now() <= 2) &&
          (cyc + 1 >= start_cycle(
              crossing
          ))) begin
        return;
      end
      idle(1);
    end
    fail($sformatf("crossing %0d never opened", crossing));
  endtask

  // Random traffic, optionally keeping one lane off one word
  task automatic random_traffic(int cycles, int rate, int lane, int bin);
    bit sent;
    avoid_lane = lane;
    avoid_bin  = bin;
    for (int count = 0; count < cycles; count++) begin
      step(chance(rate), -1, 0, 0, sent);
    end
    avoid_lane = -1;
  endtask

  // Compare every open cell with the reference after the pipeline drains
  task automatic full_scan(string label);
    int crossing;
    int seq;
    logic [CELL_W-1:0] item;
    logic [VOTE_W-1:0] expected;
    idle(6);
    scan_request = 1'b1;
    #1;
    if (scan_bad !== '0) begin
      fail($sformatf("%s: RAM differs from the words written, lanes %h", label, scan_bad));
    end
    scan_request = 1'b0;
    for (int lane = 0; lane < lane_total; lane++) begin
      for (int word = 0; word < word_total; word++) begin
        for (int step_ahead = 1; step_ahead <= OPEN_SPAN; step_ahead++) begin
          crossing = closed_through + step_ahead;
          seq = crossing & 255;
          item = word_cell(mirror[lane][word], seq & 7);
          expected = (cyc > start_cycle(crossing)) ? ref_cell[lane][word][seq] : '0;
          if (cell_votes(item, seq) !== expected) begin
            fail($sformatf(
                 "%s: lane %0d word %0d crossing %0d holds %h, expected %h",
                 label,
                 lane,
                 word,
                 crossing,
                 cell_votes(
                     item, seq
                 ),
                 expected
                 ));
          end
        end
      end
    end
    check_counts(label);
    $display("voter: %s scan done at cycle %0d", label, cyc);
  endtask

  // Reset, then initialize the accumulator
  task automatic reset_and_init();
    @(negedge clk);
    rst = 1'b1;
    init_busy = 1'b1;
    init_busy_early = 1'b1;
    resync_load = 1'b0;
    resync_load_early = 1'b0;
    s_clu_valid = 1'b0;
    s_close_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    repeat (INIT_CYCLES - 1) @(negedge clk);
    live_start = cyc + 1;
    live_armed = 1'b1;
    init_busy_early = 1'b0;
    $display("voter: initialization ends at cycle %0d", cyc);
  endtask

  // Directed: one word at distances one, two and three, and two banks of one word
  task automatic test_same_word();
    int crossing;
    int centroid;
    $display("voter: same word at distances one to three");
    bank_hold  = 1'b1;
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    centroid = random_centroid();
    send(crossing, 0, centroid);
    send(crossing, 1, centroid);
    send(crossing, 1, centroid);
    idle(1);
    send(crossing, 2 % L, centroid);
    idle(2);
    send(crossing, 3 % L, centroid);
    idle(3);
    send(crossing, 0, centroid);
    idle(6);

    $display("voter: same word, two banks");
    crossing = closed_now() + 1;
    wait_open(crossing + 1);
    centroid = random_centroid();
    send(crossing, 0, centroid);
    send(crossing + 1, 1, centroid);
    send(crossing, 1, centroid);
    idle(1);
    send(crossing + 1, 0, centroid);
    send(crossing, 2 % L, centroid);
    idle(2);
    send(crossing + 1, 2 % L, centroid);
    idle(6);
    bank_hold  = 1'b0;
    hold_close = 1'b0;
    full_scan("same word");
  endtask

  // Directed: a saturating count from duplicate clusters on one layer
  task automatic test_saturation();
    int crossing;
    int centroid;
    $display("voter: saturation with duplicate clusters");
    set_thresholds(1, 1);
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    centroid = random_centroid();
    for (int count = 0; count < 10; count++) begin
      send(crossing, L - 1, centroid);
    end
    send(crossing, 0, centroid);
    hold_close = 1'b0;
    idle(6);
    full_scan("saturation");
  endtask

  // Directed: crossings eight apart on one cell, across their closes
  task automatic test_eight_apart();
    int crossing;
    int centroid;
    $display("voter: one cell from crossings eight apart");
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    centroid = random_centroid();
    send(crossing, 1, centroid);
    send(crossing, 2 % L, centroid);
    hold_close = 1'b0;
    fast_close = 1'b1;
    while (closed_through < crossing + 6) begin
      idle(1);
    end
    hold_close = 1'b1;
    fast_close = 1'b0;
    wait_open(crossing + 8);
    send(crossing + 8, 1, centroid);
    hold_close = 1'b0;
    idle(6);
    full_scan("eight apart");
  endtask

  // Directed: a vote and a sweep on one word, in both orders, one and two cycles apart
  task automatic test_vote_sweep();
    int target;
    int lane;
    int layer;
    int centroid;
    int crossing;
    int seen;
    $display("voter: vote and sweep on one word");
    for (int pattern = 0; pattern < 5; pattern++) begin
      // Let the credit drain so that the sweep runs every fourth cycle
      idle(120);
      seen = last_sweep_cycle;
      while (last_sweep_cycle == seen) begin
        idle(1);
      end
      // The next sweep issues in the current cycle, the one after four cycles later
      target = (last_sweep_addr + 2) % NI;
      hold_close = 1'b1;
      crossing = closed_now() + 1;
      centroid = -1;
      for (lane = 0; lane < NS && centroid < 0; lane++) begin
        for (layer = 0; layer < L && centroid < 0; layer++) begin
          centroid = find_centroid(lane, bank_tab[crossing&255], layer, target);
          if (centroid >= 0) begin
            break;
          end
        end
        if (centroid >= 0) begin
          break;
        end
      end
      if (centroid >= 0) begin
        // Issue two or one cycles before, with, and one or two after the target sweep
        idle(1 + pattern);
        send(crossing, layer, centroid);
      end
      hold_close = 1'b0;
      idle(8);
    end
    full_scan("vote and sweep");
  endtask

  // Directed: a cell with a flipped parity bit reads as empty
  task automatic test_cell_parity();
    int crossing;
    int seq;
    int layer;
    int word;
    int centroid;
    logic [WORD_W-1:0] data;
    $display("voter: cell with a flipped parity bit");
    idle(120);
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    crossing = closed_now() + 1;
    seq = crossing & 255;
    centroid = -1;
    layer = 0;
    word = 0;
    for (int tries = 0; tries < NI && centroid < 0; tries++) begin
      word = (last_sweep_addr + NI / 2 + tries) % NI;
      centroid = find_centroid(0, bank_tab[seq], layer, word);
    end
    if (centroid < 0) begin
      fail("no centroid reaches lane 0");
      return;
    end
    send(crossing, 0, centroid);
    send(crossing, 0, centroid);
    idle(5);
    data = dut.gen_lane[0].u_lane.u_ram.mem[word];
    data[(seq&7)*CELL_W+CELL_W-1] = !data[(seq&7)*CELL_W+CELL_W-1];
    dut.gen_lane[0].u_lane.u_ram.mem[word] = data;
    mirror[0][word] = data;
    ref_cell[0][word][seq] = '0;
    cell_expect++;
    send(crossing, 0, centroid);
    hold_close = 1'b0;
    idle(8);
    if (cell_seen != cell_expect) begin
      fail("flipped cell parity not reported");
    end
    full_scan("cell parity");
  endtask

  // Directed: a write address upset in the write stage is suppressed and reported
  task automatic test_pipe_parity();
    int crossing;
    int word;
    int centroid;
    int issue;
    $display("voter: write address upset");
    idle(120);
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    crossing = closed_now() + 1;
    centroid = -1;
    word = 0;
    for (int tries = 0; tries < NI && centroid < 0; tries++) begin
      word = (last_sweep_addr + NI / 2 + tries) % NI;
      centroid = find_centroid(0, bank_tab[crossing&255], 0, word);
    end
    if (centroid < 0) begin
      fail("no centroid reaches lane 0");
      return;
    end
    send(crossing, 0, centroid);
    issue = cyc;
    send(crossing, 0, centroid);
    idle(2);
    dut.gen_lane[0].u_lane.write_addr_reg[0] = !dut.gen_lane[0].u_lane.write_addr_reg[0];
    ent_inject[issue&(RING-1)][0] = 1'b1;
    pipe_expect++;
    hold_close = 1'b0;
    idle(8);
    full_scan("pipe parity");
  endtask

  // Directed: upsets in the read and modify stages, two stages of one lane and
  // several lanes in one cycle, and a write enable raised in a lane that does
  // not vote
  task automatic test_pipe_stages();
    int crossing;
    int centroid;
    int bank;
    int idle_lane;
    int first;
    int second;
    bit usable;
    $display("voter: read and modify stage upsets");
    idle(120);
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    crossing = closed_now() + 1;
    bank = bank_tab[crossing&255];

    // Find a centroid that votes in lanes 0 to 3 on layers 0 to 3 and misses a later lane
    centroid = -1;
    idle_lane = -1;
    for (int tries = 0; tries < 4000 && idle_lane < 0; tries++) begin
      centroid = random_centroid();
      usable = 1'b1;
      for (int lane = 0; lane < 4; lane++) begin
        for (int layer = 0; layer < 4; layer++) begin
          if (lane_bin(bank, layer % L, centroid, lane) < 0) usable = 1'b0;
        end
      end
      for (int lane = 4; lane < lane_total && usable && idle_lane < 0; lane++) begin
        if (lane_bin(bank, 0, centroid, lane) < 0) idle_lane = lane;
      end
    end
    if (idle_lane < 0) begin
      fail("no centroid votes in lanes 0 to 3 and misses another lane");
      hold_close = 1'b0;
      return;
    end

    // Read-stage tag of lane 1
    send(crossing, 0, centroid);
    first = cyc;
    @(posedge clk);
    #1;
    dut.gen_lane[1].u_lane.read_tag_reg[0] = !dut.gen_lane[1].u_lane.read_tag_reg[0];
    ent_inject[first&(RING-1)][1] = 1'b1;
    pipe_expect++;
    idle(4);

    // Modify-stage forwarding select of lane 2
    send(crossing, 1, centroid);
    first = cyc;
    @(posedge clk);
    @(posedge clk);
    #1;
    dut.gen_lane[2].u_lane.modify_forward_hold_reg =
        !dut.gen_lane[2].u_lane.modify_forward_hold_reg;
    ent_inject[first&(RING-1)][2] = 1'b1;
    pipe_expect++;
    idle(4);

    // Two votes on one word: both stages of lane 3 and the read stage of lane 0 at once
    send(crossing, 2 % L, centroid);
    first = cyc;
    send(crossing, 3 % L, centroid);
    second = cyc;
    @(posedge clk);
    #1;
    dut.gen_lane[3].u_lane.modify_tag_reg[1] = !dut.gen_lane[3].u_lane.modify_tag_reg[1];
    dut.gen_lane[3].u_lane.read_bank_reg[0] = !dut.gen_lane[3].u_lane.read_bank_reg[0];
    dut.gen_lane[0].u_lane.read_visit_reg[0] = !dut.gen_lane[0].u_lane.read_visit_reg[0];
    ent_inject[first&(RING-1)][3] = 1'b1;
    ent_inject[second&(RING-1)][3] = 1'b1;
    ent_inject[second&(RING-1)][0] = 1'b1;
    pipe_expect += 3;
    idle(4);

    // Write enable raised in a lane whose vote is out of range
    send(crossing, 0, centroid);
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    #1;
    flip_write_valid[idle_lane] = 1'b1;
    #1;
    flip_write_valid[idle_lane] = 1'b0;
    pipe_expect++;
    hold_close = 1'b0;
    idle(8);
    full_scan("pipeline stages");
  endtask

  // Directed: bad cells in several banks and lanes of one word, all cleared and
  // counted by one sweep
  task automatic test_cell_sweep();
    int word;
    int flips;
    int cell_before;
    logic [WORD_W-1:0] data;
    $display("voter: bad cells in several banks and lanes");
    cell_before = cell_seen;
    idle(20);
    word  = (last_sweep_addr + NI / 2) % NI;
    flips = 0;
    for (int lane = 0; lane < 4; lane++) begin
      case (lane)
        0: data = dut.gen_lane[0].u_lane.u_ram.mem[word];
        1: data = dut.gen_lane[1].u_lane.u_ram.mem[word];
        2: data = dut.gen_lane[2].u_lane.u_ram.mem[word];
        default: data = dut.gen_lane[3].u_lane.u_ram.mem[word];
      endcase
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (((lane == 0) || (bank == lane)) && (word_cell(data, bank) == '0)) begin
          data[bank*CELL_W+CELL_W-1] = 1'b1;
          flips++;
        end
      end
      case (lane)
        0: dut.gen_lane[0].u_lane.u_ram.mem[word] = data;
        1: dut.gen_lane[1].u_lane.u_ram.mem[word] = data;
        2: dut.gen_lane[2].u_lane.u_ram.mem[word] = data;
        default: dut.gen_lane[3].u_lane.u_ram.mem[word] = data;
      endcase
      mirror[lane][word] = data;
    end
    if (flips < 2) begin
      fail($sformatf("only %0d empty cells found in word %0d", flips, word));
    end
    cell_expect += flips;
    idle(4 * NI + 40);
    if (cell_seen != cell_expect) begin
      fail($sformatf("%0d bad cells counted, %0d deposited", cell_seen, cell_expect));
    end
    $display("voter: %0d bad cells in word %0d, %0d counted", flips, word, cell_seen - cell_before);
    full_scan("cell sweep");
  endtask

  // Directed: double errors in the offsets that one cluster reads in three lanes
  task automatic test_table_errors();
    int crossing;
    int bank;
    int layer;
    int lanes;
    int item;
    $display("voter: offset double errors in three lanes");
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    crossing = closed_now() + 1;
    bank = bank_tab[crossing&255];
    layer = L - 1;
    lanes = 3;

    // Flip two check bits, which leaves the data as stored
    for (int lane = 0; lane < lanes; lane++) begin
      item = (bank * L + layer) * NS + lane;
      offsets[item*OFFSET_CODE_W+OFFSET_W+:2] = ~offsets[item*OFFSET_CODE_W+OFFSET_W+:2];
    end
    table_expect += lanes;
    table_flag_seq = crossing & 255;
    send(crossing, layer, random_centroid());
    idle(6);
    for (int lane = 0; lane < lanes; lane++) begin
      item = (bank * L + layer) * NS + lane;
      offsets[item*OFFSET_CODE_W+:OFFSET_CODE_W] = OFFSET_CODE_W'(
          encode(MaxDataW'(OFFSET_W'(offset_tab[bank][layer][lane])), OFFSET_W, OffsetCheckW));
    end
    hold_close = 1'b0;
    if (table_flag_seq != -1) begin
      fail("offset double error not flagged");
    end
    full_scan("table errors");
  endtask

  // Directed: a cell untouched for 128 crossings, then voted again
  task automatic test_alias();
    int crossing;
    int centroid;
    int word;
    int seq;
    logic [CELL_W-1:0] item;
    $display("voter: cell voted again 128 crossings later");
    hold_close = 1'b1;
    crossing   = closed_now() + 1;
    wait_open(crossing);
    crossing = closed_now() + 1;
    centroid = -1;
    word = 0;
    while (centroid < 0) begin
      centroid = random_centroid();
      word = lane_bin(bank_tab[crossing&255], 0, centroid, 0);
      if (word < 0) begin
        centroid = -1;
      end
    end
    send(crossing, 0, centroid);
    send(crossing, 1, centroid);
    hold_close = 1'b0;
    bank_hold  = 1'b1;
    while (closed_through < crossing + 126) begin
      random_traffic(1, 100, 0, word);
    end
    hold_close = 1'b1;
    wait_open(crossing + 128);
    seq  = (crossing + 128) & 255;
    item = word_cell(mirror[0][word], seq & 7);
    if (cell_votes(item, seq) == '0) begin
      cov_alias_empty++;
    end
    send(crossing + 128, 0, centroid);
    hold_close = 1'b0;
    bank_hold  = 1'b0;
    idle(6);
    full_scan("alias");
  endtask

  // Directed: the first sweep of a word after its crossing closed fails the
  // read-stage check in one lane under a backlog. The repeated sweep must
  // reach the word within the visit bound, and crossing k + 128 must find the
  // cell of k empty.
  task automatic test_dropped_sweep();
    int crossing;
    int seq;
    int word;
    int lane;
    int layer;
    int centroid;
    int seen;
    int issue;
    int dropped_cycle;
    logic [CELL_W-1:0] item;
    $display("voter: sweep dropped in the read stage under a backlog");

    // Drain the credit, then take a word the moment the sweep has written it
    hold_close = 1'b1;
    idle(120);
    crossing = closed_now() + 1;
    wait_open(crossing);
    crossing = closed_now() + 1;
    seq = crossing & 255;
    centroid = -1;
    lane = 0;
    layer = 0;
    word = 0;
    for (int tries = 0; tries < 8 && centroid < 0; tries++) begin
      seen = last_sweep_cycle;
      while (last_sweep_cycle == seen) begin
        idle(1);
      end
      word = last_sweep_addr;
      for (lane = 0; lane < lane_total && centroid < 0; lane++) begin
        for (layer = 0; layer < L && centroid < 0; layer++) begin
          centroid = find_centroid(lane, bank_tab[seq], layer, word);
        end
      end
    end
    if (centroid < 0) begin
      fail("no lane reaches a freshly swept word");
      hold_close = 1'b0;
      return;
    end
    lane--;
    layer--;

    // Vote k into the word, then keep a backlog without touching it
    send(crossing, layer, centroid);
    $display("voter: crossing %0d voted lane %0d word %0d at cycle %0d", crossing, lane, word, cyc);
    bank_hold  = 1'b1;
    hold_close = 1'b0;
    fast_close = 1'b1;

    // Drop the first sweep of the word after k has closed
    issue = -1;
    while (issue < 0) begin
      random_traffic(1, 100, lane, word);
      #1;
      if ((dut.op_sweep === 1'b1) && (int'(dut.visit_addr_reg) == word) &&
          (closed_through >= crossing)) begin
        issue = cyc;
      end
    end
    @(posedge clk);
    #1;
    flip_read_visit[lane] = 1'b1;
    #1;
    flip_read_visit[lane] = 1'b0;
    ent_inject[issue&(RING-1)][lane] = 1'b1;
    pipe_expect++;
    dropped_cycle = issue + WRITE_LATENCY;
    $display("voter: sweep of word %0d dropped in lane %0d, issued at cycle %0d", word, lane, issue);

    // The word must be swept again in that lane within the bound
    while ((visit_cycle[lane][word] <= dropped_cycle) && (cyc < dropped_cycle + VISIT_BOUND)) begin
      random_traffic(1, 100, lane, word);
    end
    if (visit_cycle[lane][word] <= dropped_cycle) begin
      fail($sformatf("lane %0d word %0d not swept again after the dropped sweep", lane, word));
    end else begin
      $display("voter: word %0d swept again at cycle %0d, %0d cycles after the last visit",
               word, visit_cycle[lane][word], visit_gap[lane][word]);
    end

    // Crossing k + 128 has the bank and tag of k and must vote from an empty cell
    while (closed_through < crossing + 126) begin
      random_traffic(1, 100, lane, word);
    end
    hold_close = 1'b1;
    fast_close = 1'b0;
    wait_open(crossing + 128);
    seq  = (crossing + 128) & 255;
    item = word_cell(mirror[lane][word], seq & 7);
    if (cell_votes(item, seq) != '0) begin
      fail($sformatf("crossing %0d finds the cell of %0d in lane %0d word %0d", crossing + 128,
                     crossing, lane, word));
    end
    send(crossing + 128, layer, centroid);
    hold_close = 1'b0;
    bank_hold  = 1'b0;
    idle(6);
    full_scan("dropped sweep");
  endtask

  // Drop the sweep in the modify stage of one lane, where the sweep repeat report has it
  task automatic drop_modify_sweep(int lane, output int word, output int dropped_cycle);
    word = int'(tap_modify_addr[lane]);
    flip_modify_addr[lane] = 1'b1;
    #1;
    flip_modify_addr[lane] = 1'b0;
    ent_inject[(cyc-2)&(RING-1)][lane] = 1'b1;
    pipe_expect++;
    dropped_cycle = cyc - 2 + WRITE_LATENCY;
    $display("voter: sweep of word %0d dropped in the modify stage of lane %0d at cycle %0d", word,
             lane, cyc);
  endtask

  // Directed: two sweeps issued in consecutive cycles, dropped in consecutive
  // cycles in one lane or in two lanes. The second drop steps the visit address
  // back from an address that has already stepped back, and both words must be
  // swept again within the visit bound with no cell changed.
  task automatic test_double_dropped_sweep(bit two_lanes);
    int first_lane;
    int second_lane;
    int first_word;
    int second_word;
    int first_dropped;
    int second_dropped;
    bit found;
    bit sent;
    string place;
    place = two_lanes ? "two lanes" : "one lane";
    $display("voter: two sweeps dropped in consecutive cycles in %s", place);
    first_lane = rnd_range(0, lane_total - 1);
    second_lane = two_lanes ? (first_lane + rnd_range(1, lane_total - 1)) % lane_total : first_lane;

    // Build sweep credit under a backlog, then idle until two sweeps follow each other
    found = 1'b0;
    for (int attempt = 0; attempt < 20 && !found; attempt++) begin
      random_traffic(120, 100, -1, 0);
      for (int cycle = 0; cycle < 12 && !found; cycle++) begin
        step(1'b0, 0, 0, 0, sent);
        @(posedge clk);
        #1;
        found = (dut.u_sweep_repeat.q[1:0] == 2'b11) && (tap_modify_valid[first_lane] === 1'b1);
      end
    end
    if (!found) begin
      fail("no two sweeps issued in consecutive cycles");
      return;
    end

    // Drop the older sweep now and the younger one in the next cycle
    drop_modify_sweep(first_lane, first_word, first_dropped);
    step(1'b0, 0, 0, 0, sent);
    @(posedge clk);
    #1;
    if (tap_modify_valid[second_lane] !== 1'b1) begin
      fail($sformatf("lane %0d modify stage empty in the cycle after the first drop", second_lane));
      return;
    end
    drop_modify_sweep(second_lane, second_word, second_dropped);
    if (!two_lanes && (second_word == first_word)) begin
      fail($sformatf("both sweeps dropped in lane %0d name word %0d", first_lane, first_word));
    end

    // Both words must be swept again in the lanes that dropped them
    while (((visit_cycle[first_lane][first_word] <= first_dropped) ||
            (visit_cycle[second_lane][second_word] <= second_dropped)) &&
           (cyc < first_dropped + VISIT_BOUND)) begin
      random_traffic(1, 60, -1, 0);
    end
    if (visit_cycle[first_lane][first_word] <= first_dropped) begin
      fail($sformatf("lane %0d word %0d not swept again after its dropped sweep", first_lane,
                     first_word));
    end
    if (visit_cycle[second_lane][second_word] <= second_dropped) begin
      fail($sformatf("lane %0d word %0d not swept again after its dropped sweep", second_lane,
                     second_word));
    end
    $display("voter: words %0d and %0d swept again at cycles %0d and %0d", first_word, second_word,
             visit_cycle[first_lane][first_word], visit_cycle[second_lane][second_word]);
    random_traffic(200, 60, -1, 0);
    full_scan({"two sweeps dropped in ", place});
  endtask

  // Resync in mid-traffic: nothing older leaves, later crossings vote from empty cells
  task automatic test_resync();
    int drops;
    int flushes;
    $display("voter: resync in mid-traffic");
    drops = cov_resync_drop;
    flushes = cov_resync_flush;
    close_pct = 5;
    random_traffic(400, 100, -1, 0);

    // Hold the closes back, then release them from phase 5 so that some are in
    // the pipeline when the resync acts in phase 8
    hold_close = 1'b1;
    random_traffic(30, 100, -1, 0);
    while (((cyc - live_start) % XING_CYCLES) != 4) begin
      random_traffic(1, 100, -1, 0);
    end
    hold_close = 1'b0;
    fast_close = 1'b1;
    resync_request = 1'b1;
    while (resync_request) begin
      random_traffic(1, 100, -1, 0);
    end
    fast_close = 1'b0;
    random_traffic(40, 100, -1, 0);
    full_scan("just after resync");
    close_pct = 20;
    random_traffic(800, 90, -1, 0);
    full_scan("after resync");
    if ((cov_resync_drop == drops) || (cov_resync_flush == flushes)) begin
      fail("resync found no vote or no close in flight");
    end
  endtask

  // Flip one bit of one copy of a voted register
  task automatic flip_voted(int voted, int copy, int bit_index);
    case (voted * 3 + copy)
      0:
      dut.u_visit_addr.u_copy_a.value_reg[bit_index%BIN_W] =
          !dut.u_visit_addr.u_copy_a.value_reg[bit_index%BIN_W];
      1:
      dut.u_visit_addr.u_copy_b.value_reg[bit_index%BIN_W] =
          !dut.u_visit_addr.u_copy_b.value_reg[bit_index%BIN_W];
      2:
      dut.u_visit_addr.u_copy_c.value_reg[bit_index%BIN_W] =
          !dut.u_visit_addr.u_copy_c.value_reg[bit_index%BIN_W];
      3: dut.u_tick.u_copy_a.value_reg[bit_index%2] = !dut.u_tick.u_copy_a.value_reg[bit_index%2];
      4: dut.u_tick.u_copy_b.value_reg[bit_index%2] = !dut.u_tick.u_copy_b.value_reg[bit_index%2];
      5: dut.u_tick.u_copy_c.value_reg[bit_index%2] = !dut.u_tick.u_copy_c.value_reg[bit_index%2];
      6:
      dut.u_credit.u_copy_a.value_reg[bit_index%7] = !dut.u_credit.u_copy_a.value_reg[bit_index%7];
      7:
      dut.u_credit.u_copy_b.value_reg[bit_index%7] = !dut.u_credit.u_copy_b.value_reg[bit_index%7];
      8:
      dut.u_credit.u_copy_c.value_reg[bit_index%7] = !dut.u_credit.u_copy_c.value_reg[bit_index%7];
      9: dut.u_vote_stall.u_copy_a.value_reg[0] = !dut.u_vote_stall.u_copy_a.value_reg[0];
      10: dut.u_vote_stall.u_copy_b.value_reg[0] = !dut.u_vote_stall.u_copy_b.value_reg[0];
      11: dut.u_vote_stall.u_copy_c.value_reg[0] = !dut.u_vote_stall.u_copy_c.value_reg[0];
      12:
      dut.u_closed_through.u_copy_a.value_reg[bit_index%8] =
          !dut.u_closed_through.u_copy_a.value_reg[bit_index%8];
      13:
      dut.u_closed_through.u_copy_b.value_reg[bit_index%8] =
          !dut.u_closed_through.u_copy_b.value_reg[bit_index%8];
      14:
      dut.u_closed_through.u_copy_c.value_reg[bit_index%8] =
          !dut.u_closed_through.u_copy_c.value_reg[bit_index%8];
      15:
      dut.u_open_tags.u_copy_a.value_reg[bit_index%64] =
          !dut.u_open_tags.u_copy_a.value_reg[bit_index%64];
      16:
      dut.u_open_tags.u_copy_b.value_reg[bit_index%64] =
          !dut.u_open_tags.u_copy_b.value_reg[bit_index%64];
      17:
      dut.u_open_tags.u_copy_c.value_reg[bit_index%64] =
          !dut.u_open_tags.u_copy_c.value_reg[bit_index%64];
      18:
      dut.u_seq_pipe.u_copy_a.value_reg[bit_index%32] =
          !dut.u_seq_pipe.u_copy_a.value_reg[bit_index%32];
      19:
      dut.u_seq_pipe.u_copy_b.value_reg[bit_index%32] =
          !dut.u_seq_pipe.u_copy_b.value_reg[bit_index%32];
      20:
      dut.u_seq_pipe.u_copy_c.value_reg[bit_index%32] =
          !dut.u_seq_pipe.u_copy_c.value_reg[bit_index%32];
      21:
      dut.u_close_pipe.u_copy_a.value_reg[bit_index%36] =
          !dut.u_close_pipe.u_copy_a.value_reg[bit_index%36];
      22:
      dut.u_close_pipe.u_copy_b.value_reg[bit_index%36] =
          !dut.u_close_pipe.u_copy_b.value_reg[bit_index%36];
      23:
      dut.u_close_pipe.u_copy_c.value_reg[bit_index%36] =
          !dut.u_close_pipe.u_copy_c.value_reg[bit_index%36];
      24:
      dut.u_table_err.u_copy_a.value_reg[bit_index%9] =
          !dut.u_table_err.u_copy_a.value_reg[bit_index%9];
      25:
      dut.u_table_err.u_copy_b.value_reg[bit_index%9] =
          !dut.u_table_err.u_copy_b.value_reg[bit_index%9];
      26:
      dut.u_table_err.u_copy_c.value_reg[bit_index%9] =
          !dut.u_table_err.u_copy_c.value_reg[bit_index%9];
      27:
      dut.gen_lane[NS-1].u_lane.u_offer_valid.u_copy_a.value_reg[0] =
          !dut.gen_lane[NS-1].u_lane.u_offer_valid.u_copy_a.value_reg[0];
      28:
      dut.gen_lane[NS-1].u_lane.u_offer_valid.u_copy_b.value_reg[0] =
          !dut.gen_lane[NS-1].u_lane.u_offer_valid.u_copy_b.value_reg[0];
      29:
      dut.gen_lane[0].u_lane.u_offer_valid.u_copy_c.value_reg[0] =
          !dut.gen_lane[0].u_lane.u_offer_valid.u_copy_c.value_reg[0];
      30:
      dut.u_sweep_repeat.u_copy_a.value_reg[bit_index%7] =
          !dut.u_sweep_repeat.u_copy_a.value_reg[bit_index%7];
      31:
      dut.u_sweep_repeat.u_copy_b.value_reg[bit_index%7] =
          !dut.u_sweep_repeat.u_copy_b.value_reg[bit_index%7];
      default:
      dut.u_sweep_repeat.u_copy_c.value_reg[bit_index%7] =
          !dut.u_sweep_repeat.u_copy_c.value_reg[bit_index%7];
    endcase
  endtask

  // Upsets in voted registers in mid-traffic: behaviour unchanged, each seen once
  task automatic test_voted();
    int flips;
    int start_count;
    bit sent;
    $display("voter: upsets in voted registers");
    flips = 0;
    start_count = mismatch_total;
    for (int voted = 0; voted < VOTED_TARGETS; voted++) begin
      for (int copy = 0; copy < 3; copy++) begin
        random_traffic(rnd_range(3, 40), 80, -1, 0);
        step(1'b0, 0, 0, 0, sent);
        #1;
        flip_voted(voted, copy, rnd_range(0, 63));
        flips++;
      end
    end

    // Three registers corrected in one cycle count three
    random_traffic(20, 80, -1, 0);
    step(1'b0, 0, 0, 0, sent);
    #1;
    flip_voted(6, 0, rnd_range(0, 63));
    flip_voted(8, 1, rnd_range(0, 63));
    flip_voted(9, 2, 0);
    flips += 3;
    random_traffic(200, 80, -1, 0);
    full_scan("voted upsets");
    if (mismatch_total - start_count != flips) begin
      fail($sformatf("%0d corrections counted for %0d upsets", mismatch_total - start_count, flips));
    end
    $display("voter: %0d upsets, %0d corrections counted", flips, mismatch_total - start_count);
  endtask

  // Run everything
  int seed;
  bit sent_first;

  initial begin
    lane_total = NS;
    word_total = NI;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 1);
    for (int index = 0; index < 3; index++) begin
      seed = int'(rnd());
    end
    $display("voter: seed %0d, %0d layers, %0d slopes, %0d bins", seed, L, NS, NI);
    for (int distance = 0; distance < 3; distance++) begin
      cov_vote_sweep[distance] = 0;
      cov_sweep_vote[distance] = 0;
      cov_forward[distance][0] = 0;
      cov_forward[distance][1] = 0;
    end
    for (int seq = 0; seq < 256; seq++) begin
      bank_tab[seq] = 0;
    end
    load_config(OFFSET_RANGE);
    set_thresholds(3, L / 2);
    model_reset();
    reset_and_init();

    // Cluster in the first live cycle
    step(1'b1, FIRST_LIVE, 0, random_centroid(), sent_first);
    if (!sent_first) begin
      fail("first live cycle refused a cluster");
    end
    set_thresholds(1, 2);
    random_traffic(200, 100, -1, 0);
    set_thresholds(3, L / 2);
    full_scan("first cycle");

    test_same_word();
    test_saturation();
    test_eight_apart();
    test_vote_sweep();
    test_cell_parity();
    test_pipe_parity();
    test_pipe_stages();
    test_cell_sweep();
    test_table_errors();

    $display("voter: random traffic at one cluster per cycle");
    set_thresholds(rnd_range(1, L), rnd_range(0, L));
    close_pct = 30;
    random_traffic(3000, 100, -1, 0);
    full_scan("full rate");

    $display("voter: random traffic at 60 percent");
    set_thresholds(rnd_range(1, L), rnd_range(1, L));
    close_pct = 10;
    random_traffic(2000, 60, -1, 0);
    full_scan("60 percent");

    test_alias();
    test_dropped_sweep();
    test_double_dropped_sweep(1'b0);
    test_double_dropped_sweep(1'b1);
    test_resync();
    test_voted();
    if (mismatch_total != 3 * VOTED_TARGETS + 3) begin
      fail($sformatf("%0d corrections counted in the run, %0d upsets injected", mismatch_total,
                     3 * VOTED_TARGETS + 3));
    end

    $display("voter: reset in mid-traffic");
    random_traffic(37, 100, -1, 0);
    load_config(OFFSET_RANGE);
    reset_and_init();
    step(1'b1, FIRST_LIVE, 1, random_centroid(), sent_first);
    if (!sent_first) begin
      fail("first live cycle after reset refused a cluster");
    end
    random_traffic(1500, 90, -1, 0);
    full_scan("after reset");

    // Coverage of the corner cases
    $display("voter: %0d clusters, %0d offers, %0d closes, %0d stalls", cluster_total, offer_total,
             close_total, cov_stall);
    $display("voter: forward distance 1 same/other bank %0d/%0d, distance 2 %0d/%0d",
             cov_forward[1][1], cov_forward[1][0], cov_forward[2][1], cov_forward[2][0]);
    $display("voter: vote then sweep %0d/%0d, sweep then vote %0d/%0d", cov_vote_sweep[1],
             cov_vote_sweep[2], cov_sweep_vote[1], cov_sweep_vote[2]);
    $display("voter: saturated %0d, tag replaced %0d, cell parity %0d, pipe parity %0d",
             cov_saturate, cov_tag_replace, cov_cell_parity, cov_pipe_parity);
    $display("voter: close with offers %0d, out of range %0d, alias empty %0d, first cycle %0d",
             cov_close_offers, cov_out_of_range, cov_alias_empty, cov_first_cycle);
    $display("voter: resync dropped %0d votes and %0d closes in flight", cov_resync_drop,
             cov_resync_flush);
    $display("voter: longest sweep gap %0d cycles", longest_gap);
    if ((cov_forward[1][1] == 0) || (cov_forward[1][0] == 0) || (cov_forward[2][1] == 0) ||
        (cov_forward[2][0] == 0) || (cov_vote_sweep[1] == 0) || (cov_vote_sweep[2] == 0) ||
        (cov_sweep_vote[1] == 0) || (cov_sweep_vote[2] == 0) || (cov_saturate == 0) ||
        (cov_tag_replace == 0) || (cov_cell_parity == 0) || (cov_pipe_parity == 0) ||
        (cov_stall == 0) || (cov_close_offers == 0) || (cov_out_of_range == 0) ||
        (cov_alias_empty == 0) || (cov_first_cycle != 2)) begin
      fail("a corner case was not reached");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  final begin
    if (errors != 0) begin
      $fatal(1, "voter: %0d errors", errors);
    end
  end

endmodule
