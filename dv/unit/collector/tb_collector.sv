// Collector unit testbench

`include "msf_defs.vh"

module tb_collector #(
    parameter NUM_LAYERS = 8,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter NUM_SEGMENTS = 4
);

  localparam SLOPE_W = $clog2(NUM_SLOPES);
  localparam BIN_W = $clog2(NUM_BINS);
  localparam COUNT_W = 3;
  localparam MAX_COUNT = 7;
  localparam K = NUM_SEGMENTS;
  localparam BANKS = 8;
  localparam LAST_GROUP = (NUM_SLOPES + 7) / 8 - 1;

  // Close bank bit 2 in a lane group's control register
  localparam GROUP_CLOSE_BIT = 5;
  localparam READ_DELAY = 9;
  localparam OVF_DEADLINE = 11;
  localparam BANK_SPACING = READ_DELAY + 1;
  localparam MAX_MESSAGES = 20;
  localparam TICK_LIMIT = 2000000;

  typedef struct packed {
    int slope;
    int bin;
    int mask;
    int count;
  } cell_t;

  typedef struct packed {
    int bin;
    int mask;
    int count;
  } offer_t;

  typedef cell_t cell_q_t[$];
  typedef offer_t offer_q_t[$];

  typedef enum int {
    ORDER_RANDOM,
    ORDER_FORWARD,
    ORDER_REVERSE
  } order_e;

  class xing_c;
    int id;
    int threshold;
    order_e order;
    cell_t cells[$];
    offer_t lane_q[NUM_SLOPES][$];
    int pending;
    int close_tick;
    cell_t expect_q[$];
    bit expect_ovf;
    bit ovf_seen;
    bit read_done;
    cell_t got_q[$];
  endclass

  // Clock and design under test
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic resync_load;
  logic resync_load_early;
  logic [NUM_SLOPES-1:0] offer_valid;
  logic [7:0] offer_seq;
  logic [NUM_SLOPES*BIN_W-1:0] offer_bin;
  logic [NUM_SLOPES*NUM_LAYERS-1:0] offer_mask;
  logic [NUM_SLOPES*COUNT_W-1:0] offer_count;
  logic close_valid;
  logic [7:0] close_seq;
  logic [7:0] rd_seq;
  wire [K-1:0] cand_valid;
  wire [K*SLOPE_W-1:0] cand_slope;
  wire [K*BIN_W-1:0] cand_bin;
  wire cand_ovf_valid;
  wire [7:0] cand_ovf_seq;
  wire [`MSF_VOTES_COLLECTOR_W-1:0] vote_mismatch_count;

  always #5 clk = ~clk;

  msf_collector #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_SLOPES  (NUM_SLOPES),
      .NUM_BINS    (NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .resync_load_early  (resync_load_early),
      .s_offer_valid      (offer_valid),
      .s_offer_seq        (offer_seq),
      .s_offer_bin        (offer_bin),
      .s_offer_mask       (offer_mask),
      .s_offer_count      (offer_count),
      .s_close_valid      (close_valid),
      .s_close_seq        (close_seq),
      .cand_rd_seq        (rd_seq),
      .cand_valid         (cand_valid),
      .cand_slope         (cand_slope),
      .cand_bin           (cand_bin),
      .cand_ovf_valid     (cand_ovf_valid),
      .cand_ovf_seq       (cand_ovf_seq),
      .vote_mismatch_count(vote_mismatch_count)
  );

  // Testbench state
  xing_c pending_q[$];
  xing_c open_q[$];
  xing_c bank_closes[BANKS][$];
  xing_c watch_q[$];
  xing_c recent_q[$];
  xing_c read_plan[int];
  int force_reads[$];
  int last_close_tick[BANKS];
  int now = 0;
  int next_id = 0;
  int errors = 0;
  int closes = 0;
  int reads_checked = 0;
  int strict_reads = 0;
  int hit_reads = 0;
  int overflows = 0;
  int ghost_total = 0;
  int longest_close_run = 0;
  int close_run = 0;
  int last_close = -100;

  // Traffic policy
  int max_open = 2;
  int offer_pct = 100;
  int lane_pct = 70;
  int close_pct = 100;
  bit hold_closes = 1'b0;
  bit force_offer = 1'b0;
  bit resync_request = 1'b0;
  int flip_pct = 0;

  // Resyncs and voted-bit upsets
  int resyncs = 0;
  int flips = 0;
  int mismatches = 0;

  // Upset in the close bank that every lane frees and snapshots
  int upset_close_id = -1;
  int upset_hit_seq = -1;
  bit upset_flip_next = 1'b0;

  // Count a correction reported in the first cycle of a reset too, because
  // a bit flipped just before the reset is reported there.
  bit rst_prev = 1'b1;

  always @(posedge clk) begin
    if (!rst_prev) mismatches += int'(vote_mismatch_count);
    rst_prev <= rst;
  end

  // Read presented in the previous tick
  bit read_pending = 1'b0;
  int read_seq_prev;
  xing_c read_owner_prev;
  cell_q_t read_allowed[$];

  // Report a failure
  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_MESSAGES) begin
      $display("ERROR tick %0d: %s", now, message);
    end
  endfunction

  // Reference model
  function automatic int popcount(int value);
    int total = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      total += (value >> bit_index) & 1;
    end
    return total;
  endfunction

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic bit ranks_above(cell_t a, cell_t b);
    int a_layers = popcount(a.mask);
    int b_layers = popcount(b.mask);
    if (a_layers != b_layers) return a_layers > b_layers;
    if (a.count != b.count) return a.count > b.count;
    if (a.slope != b.slope) return a.slope < b.slope;
    return a.bin < b.bin;
  endfunction

  function automatic cell_q_t sort_by_rank(cell_q_t list);
    cell_q_t sorted;
    foreach (list[i]) begin
      int place = sorted.size();
      for (int j = 0; j < sorted.size(); j++) begin
        if (ranks_above(list[i], sorted[j])) begin
          place = j;
          break;
        end
      end
      sorted.insert(place, list[i]);
    end
    return sorted;
  endfunction

  function automatic void predict(xing_c x);
    cell_q_t kept;
    cell_q_t survivors;

    // Keep the best two cells of each slope
    for (int slope = 0; slope < NUM_SLOPES; slope++) begin
      cell_q_t lane_cells;
      foreach (x.cells[i]) begin
        if (x.cells[i].slope == slope) lane_cells.push_back(x.cells[i]);
      end
      lane_cells = sort_by_rank(lane_cells);
      for (int i = 0; i < lane_cells.size() && i < 2; i++) kept.push_back(lane_cells[i]);
    end

    // Remove ghosts
    foreach (kept[i]) begin
      bit ghost = 1'b0;
      foreach (kept[j]) begin
        if (j != i && distance(
                kept[j].slope, kept[i].slope
            ) <= 1 && distance(
                kept[j].bin, kept[i].bin
            ) <= 1 && ranks_above(
                kept[j], kept[i]
            )) begin
          ghost = 1'b1;
        end
      end
      if (ghost) ghost_total++;
      else survivors.push_back(kept[i]);
    end

    // Rank the survivors
    survivors = sort_by_rank(survivors);
    x.expect_q.delete();
    for (int i = 0; i < survivors.size() && i < K; i++) x.expect_q.push_back(survivors[i]);
    x.expect_ovf = survivors.size() > K;
  endfunction

  // Offer streams that only grow each cell
  function automatic offer_q_t cell_offers(cell_t target, int threshold);
    offer_q_t offers;
    int layers[$];
    int votes[$];
    int layer_count = popcount(target.mask);
    int extra;
    int state_mask = 0;
    int state_count = 0;

    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (((target.mask >> layer) & 1) != 0) layers.push_back(layer);
    end
    votes = layers;
    if (target.count < MAX_COUNT) extra = target.count - layer_count;
    else extra = ((MAX_COUNT > layer_count) ? MAX_COUNT - layer_count : 0) + $urandom_range(0, 2);
    for (int i = 0; i < extra; i++) votes.push_back(layers[$urandom_range(0, layers.size()-1)]);
    votes.shuffle();

    foreach (votes[i]) begin
      state_mask |= 1 << votes[i];
      state_count = (state_count < MAX_COUNT) ? state_count + 1 : MAX_COUNT;
      if (popcount(state_mask) >= threshold) begin
        offers.push_back('{bin: target.bin, mask: state_mask, count: state_count});
      end
    end
    return offers;
  endfunction

  function automatic void build_offers(xing_c x);
    x.pending = 0;
    for (int lane = 0; lane < NUM_SLOPES; lane++) begin
      offer_q_t streams[$];
      foreach (x.cells[i]) begin
        if (x.cells[i].slope == lane) streams.push_back(cell_offers(x.cells[i], x.threshold));
      end
      if (x.order == ORDER_REVERSE) streams.reverse();
      x.lane_q[lane].delete();
      if (x.order == ORDER_RANDOM) begin
        int left = 0;
        foreach (streams[i]) left += streams[i].size();
        while (left > 0) begin
          int pick = $urandom_range(0, streams.size() - 1);
          if (streams[pick].size() > 0) begin
            x.lane_q[lane].push_back(streams[pick].pop_front());
            left--;
          end
        end
      end else begin
        foreach (streams[i]) begin
          foreach (streams[i][j]) x.lane_q[lane].push_back(streams[i][j]);
        end
      end
      x.pending += x.lane_q[lane].size();
    end
  endfunction

  // Crossing builders
  function automatic xing_c new_xing(int threshold, order_e order);
    xing_c x = new();
    x.id = next_id;
    next_id++;
    x.threshold = threshold;
    x.order = order;
    x.close_tick = -1;
    return x;
  endfunction

  function automatic void add_cell(xing_c x, int slope, int bin, int mask, int count);
    x.cells.push_back('{slope: slope, bin: bin, mask: mask, count: count});
  endfunction

  function automatic bit cell_free(xing_c x, int slope, int bin);
    if (slope < 0 || slope >= NUM_SLOPES || bin < 0 || bin >= NUM_BINS) return 1'b0;
    foreach (x.cells[i]) begin
      if (x.cells[i].slope == slope && x.cells[i].bin == bin) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int random_mask(int layer_count);
    int mask = 0;
    while (popcount(mask) < layer_count) mask |= 1 << $urandom_range(0, NUM_LAYERS - 1);
    return mask;
  endfunction

  function automatic xing_c make_random(int profile);
    xing_c x = new_xing($urandom_range(1, NUM_LAYERS), ORDER_RANDOM);
    int cells;
    int base = $urandom_range(0, NUM_SLOPES - 4);
    case (profile)
      0: cells = $urandom_range(0, 2 * K + 2);
      1: cells = $urandom_range(4, 20);
      default: cells = $urandom_range(NUM_SLOPES / 2, NUM_SLOPES + NUM_SLOPES / 4);
    endcase

    for (int attempt = 0; attempt < 4 * cells && x.cells.size() < cells; attempt++) begin
      int slope;
      int bin;
      int layer_count;
      if (x.cells.size() > 0 && $urandom_range(0, 99) < 40) begin
        cell_t near = x.cells[$urandom_range(0, x.cells.size()-1)];
        slope = near.slope + $urandom_range(0, 2) - 1;
        bin   = near.bin + $urandom_range(0, 4) - 2;
      end else begin
        slope = (profile == 1) ? base + $urandom_range(0, 3) : $urandom_range(0, NUM_SLOPES - 1);
        bin   = $urandom_range(0, NUM_BINS - 1);
      end
      if (cell_free(x, slope, bin)) begin
        layer_count = $urandom_range(x.threshold, NUM_LAYERS);
        add_cell(x, slope, bin, random_mask(layer_count), $urandom_range(
                 (layer_count < MAX_COUNT) ? layer_count : MAX_COUNT, MAX_COUNT));
      end
    end
    return x;
  endfunction

  function automatic void prepare(xing_c x);
    build_offers(x);
    predict(x);
    pending_q.push_back(x);
  endfunction

  // Expected outcomes of a read in the current tick
  function automatic cell_q_t result_of(xing_c x, int seq);
    cell_q_t none;
    if (x != null && (x.id & 255) == seq) return x.expect_q;
    return none;
  endfunction

  function automatic void plan_read(int seq, xing_c owner);
    xing_c visible = null;
    int bank = seq % BANKS;
    read_allowed.delete();
    for (int i = 0; i < bank_closes[bank].size(); i++) begin
      xing_c x = bank_closes[bank][i];
      if (x.close_tick + READ_DELAY <= now) visible = x;
      else if (x.close_tick < now) read_allowed.push_back(result_of(x, seq));
    end
    read_allowed.push_back(result_of(visible, seq));
    if (owner != null && (read_allowed.size() != 1 || visible != owner)) begin
      fail($sformatf("read plan of crossing %0d is not strict", owner.id));
    end
    read_pending = 1'b1;
    read_seq_prev = seq;
    read_owner_prev = owner;
  endfunction

  function automatic string format_list(cell_q_t list);
    string text = "";
    foreach (list[i]) text = {text, $sformatf(" (%0d,%0d)", list[i].slope, list[i].bin)};
    return (list.size() == 0) ? " none" : text;
  endfunction

  // Compare the read data with the model
  function automatic void check_read();
    cell_q_t got;
    bit matched = 1'b0;
    int valid_count = 0;

    for (int i = 0; i < K; i++) begin
      if (cand_valid[i]) begin
        valid_count++;
        got.push_back('{slope: int'(cand_slope[i*SLOPE_W+:SLOPE_W]),
                      bin: int'(cand_bin[i*BIN_W+:BIN_W]), mask: 0, count: 0});
      end
    end
    if (valid_count != 0 && cand_valid != K'((1 << valid_count) - 1)) begin
      fail($sformatf("read of %0d: valid bits %b not contiguous", read_seq_prev, cand_valid));
    end

    foreach (read_allowed[option]) begin
      bit same = (read_allowed[option].size() == got.size());
      foreach (got[i]) begin
        if (same && (got[i].slope != read_allowed[option][i].slope ||
                     got[i].bin != read_allowed[option][i].bin)) begin
          same = 1'b0;
        end
      end
      if (same) matched = 1'b1;
    end
    if (!matched && read_seq_prev != upset_hit_seq) begin
      fail($sformatf(
           "read of %0d: got%s, expected%s",
           read_seq_prev,
           format_list(
               got
           ),
           format_list(
               read_allowed[read_allowed.size()-1]
           )
           ));
    end

    reads_checked++;
    if (got.size() > 0) hit_reads++;
    if (read_owner_prev != null) begin
      strict_reads++;
      read_owner_prev.got_q = got;
      read_owner_prev.read_done = 1'b1;
    end
  endfunction

  // Match overflow pulses to closed crossings
  function automatic void check_overflow();
    if (cand_ovf_valid) begin
      bit found = 1'b0;
      foreach (watch_q[i]) begin
        if (!found && (watch_q[i].id & 255) == int'(cand_ovf_seq) && watch_q[i].expect_ovf &&
            !watch_q[i].ovf_seen) begin
          watch_q[i].ovf_seen = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) fail($sformatf("unexpected overflow pulse for %0d", cand_ovf_seq));
      else overflows++;
    end
    while (watch_q.size() > 0 && now - watch_q[0].close_tick > OVF_DEADLINE) begin
      xing_c x = watch_q.pop_front();
      if (x.expect_ovf && !x.ovf_seen) fail($sformatf("no overflow pulse for crossing %0d", x.id));
    end
  endfunction

  // Drive random values on idle fields
  task automatic drive_idle();
    offer_valid = '0;
    offer_seq   = 8'($urandom);
    for (int lane = 0; lane < NUM_SLOPES; lane++) begin
      offer_bin[lane*BIN_W+:BIN_W] = BIN_W'($urandom);
      offer_mask[lane*NUM_LAYERS+:NUM_LAYERS] = NUM_LAYERS'($urandom);
      offer_count[lane*COUNT_W+:COUNT_W] = COUNT_W'($urandom);
    end
    close_valid = 1'b0;
    close_seq = 8'($urandom);
    rd_seq = 8'($urandom);
    resync_load = 1'b0;
    resync_load_early = 1'b0;
  endtask

  // Flip one bit of one copy of a voted register
`define TB_FLIP_COPY(register) \
  begin \
    int copy = $urandom_range(0, 2); \
    bit_index = $urandom_range(0, $bits(register.u_copy_a.value_reg) - 1); \
    if (copy == 0) register.u_copy_a.value_reg[bit_index] = ~register.u_copy_a.value_reg[bit_index]; \
    else if (copy == 1) register.u_copy_b.value_reg[bit_index] = ~register.u_copy_b.value_reg[bit_index]; \
    else register.u_copy_c.value_reg[bit_index] = ~register.u_copy_c.value_reg[bit_index]; \
  end

  // The engine levels 1 to 3 are registered in both builds.
  task automatic flip_copy();
    int bit_index;
    case ($urandom_range(
        0, 11
    ))
      0: `TB_FLIP_COPY(dut.u_tag_valid)
      1: `TB_FLIP_COPY(dut.u_tag_seq)
      2: `TB_FLIP_COPY(dut.u_close)
      3: `TB_FLIP_COPY(dut.gen_lane_group[0].u_lane_control)
      4: `TB_FLIP_COPY(dut.u_snap)
      5: `TB_FLIP_COPY(dut.u_overflow)
      6: `TB_FLIP_COPY(dut.u_rank_engine.u_list_crossing)
      7: `TB_FLIP_COPY(dut.u_rank_engine.gen_level[1].gen_register.u_level_crossing)
      8: `TB_FLIP_COPY(dut.u_rank_engine.gen_level[2].gen_register.u_level_crossing)
      9: `TB_FLIP_COPY(dut.gen_lane_group[LAST_GROUP].u_lane_control)
      10: `TB_FLIP_COPY(dut.u_resync_load)
      default: `TB_FLIP_COPY(dut.u_rank_engine.gen_level[3].gen_register.u_level_crossing)
    endcase
    flips++;
  endtask

  // Resync in this cycle and forget every crossing in flight
  // The read planned in this cycle still sees the state before the resync.
  function automatic void resync_model();
    int due[$];
    foreach (read_plan[tick_due]) due.push_back(read_plan[tick_due].id & 255);
    read_plan.delete();
    foreach (due[i]) force_reads.push_back(due[i]);
    foreach (open_q[i]) force_reads.push_back(open_q[i].id & 255);
    open_q.delete();
    watch_q.delete();
    for (int bank = 0; bank < BANKS; bank++) bank_closes[bank].delete();
    resync_load = 1'b1;
    resyncs++;
  endfunction

  // Pick a read target when none is due
  function automatic int random_read_seq();
    int choice = $urandom_range(0, 99);
    if (force_reads.size() > 0) return force_reads.pop_front();
    if (choice < 45 && recent_q.size() > 0)
      return recent_q[$urandom_range(0, recent_q.size()-1)].id & 255;
    if (choice < 65 && open_q.size() > 0)
      return open_q[$urandom_range(0, open_q.size()-1)].id & 255;
    if (choice < 80) return (next_id + $urandom_range(0, 3)) & 255;
    return $urandom_range(0, 255);
  endfunction

  // One clock cycle of stimulus and checking
  task automatic tick();
    xing_c closing = null;
    xing_c offering = null;
    xing_c candidates[$];
    int seq;

    @(negedge clk);
    now++;
    if (upset_flip_next) begin
      dut.u_close.u_copy_b.value_reg[2] = ~dut.u_close.u_copy_b.value_reg[2];
      dut.gen_lane_group[0].u_lane_control.u_copy_b.value_reg[GROUP_CLOSE_BIT] =
          ~dut.gen_lane_group[0].u_lane_control.u_copy_b.value_reg[GROUP_CLOSE_BIT];
      flips += 2;
      upset_flip_next = 1'b0;
    end
    if (now > TICK_LIMIT) begin
      $display("FAIL time-out after %0d ticks", now);
      $fatal(1, "time-out");
    end

    if (read_pending) check_read();
    read_pending = 1'b0;
    check_overflow();
    drive_idle();
    rst = 1'b0;

    // Open crossings whose bank is free
    while (pending_q.size() > 0 && (open_q.size() < max_open || force_offer) &&
           (open_q.size() == 0 || pending_q[0].id - open_q[0].id < BANKS)) begin
      open_q.push_back(pending_q.pop_front());
    end

    // Close the oldest crossing once its offers are out
    if (open_q.size() > 0 && open_q[0].pending == 0 && !hold_closes &&
        now - last_close_tick[open_q[0].id % BANKS] >= BANK_SPACING &&
        $urandom_range(
            0, 99
        ) < close_pct) begin
      closing = open_q.pop_front();
      closing.close_tick = now;
      if (closing.id == upset_close_id) upset_flip_next = 1'b1;
      last_close_tick[closing.id%BANKS] = now;
      bank_closes[closing.id%BANKS].push_back(closing);
      if (bank_closes[closing.id%BANKS].size() > 3)
        void'(bank_closes[closing.id%BANKS].pop_front());
      watch_q.push_back(closing);
      recent_q.push_back(closing);
      if (recent_q.size() > 24) void'(recent_q.pop_front());
      read_plan[now+READ_DELAY] = closing;
      close_valid = 1'b1;
      close_seq = 8'(closing.id);
      closes++;
      close_run = (last_close == now - 1) ? close_run + 1 : 1;
      if (close_run > longest_close_run) longest_close_run = close_run;
      last_close = now;
    end

    // Offer from one open crossing
    foreach (open_q[i]) begin
      if (open_q[i].pending > 0) candidates.push_back(open_q[i]);
    end
    if (candidates.size() > 0 && (force_offer || $urandom_range(0, 99) < offer_pct)) begin
      offering  = candidates[$urandom_range(0, candidates.size()-1)];
      offer_seq = 8'(offering.id);
      for (int lane = 0; lane < NUM_SLOPES; lane++) begin
        if (offering.lane_q[lane].size() > 0 && (force_offer || $urandom_range(
                0, 99
            ) < lane_pct)) begin
          offer_t offer = offering.lane_q[lane].pop_front();
          offer_valid[lane] = 1'b1;
          offer_bin[lane*BIN_W+:BIN_W] = BIN_W'(offer.bin);
          offer_mask[lane*NUM_LAYERS+:NUM_LAYERS] = NUM_LAYERS'(offer.mask);
          offer_count[lane*COUNT_W+:COUNT_W] = COUNT_W'(offer.count);
          offering.pending--;
        end
      end
    end
    force_offer = 1'b0;

    // Read the crossing that is due, or another one
    if (read_plan.exists(now)) begin
      xing_c owner = read_plan[now];
      read_plan.delete(now);
      rd_seq = 8'(owner.id);
      plan_read(owner.id & 255, owner);
    end else begin
      seq = random_read_seq();
      rd_seq = 8'(seq);
      plan_read(seq, null);
    end

    if (resync_request) begin
      resync_model();
      resync_request = 1'b0;
    end
    if ($urandom_range(0, 99) < flip_pct) flip_copy();
  endtask

  // Hold reset with random inputs, then restart the model
  task automatic reset_dut(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      now++;
      if (read_pending) check_read();
      check_overflow();

      // Forget everything the reset discards
      open_q.delete();
      watch_q.delete();
      recent_q.delete();
      read_plan.delete();
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_closes[bank].delete();
        last_close_tick[bank] = -100;
      end

      rst = 1'b1;
      drive_idle();
      offer_valid = NUM_SLOPES'({$urandom, $urandom});
      close_valid = 1'($urandom);
      read_allowed.delete();
      read_allowed.push_back(result_of(null, 0));
      read_pending = 1'b1;
      read_seq_prev = int'(rd_seq);
      read_owner_prev = null;
    end
  endtask

  // Resync at the end of the next cycle, then offer in the first cycle after it
  task automatic resync_dut();
    resync_request = 1'b1;
    resync_load_early = 1'b1;
    tick();
    force_offer = 1'b1;
  endtask

  function automatic bit offers_left();
    foreach (open_q[i]) begin
      if (open_q[i].pending > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Run until every queued crossing is closed and read
  task automatic drain();
    int start = now;
    while (pending_q.size() > 0 || open_q.size() > 0 || read_plan.size() > 0 ||
           watch_q.size() > 0) begin
      tick();
      if (now - start > 100000) begin
        $display("FAIL drain did not finish");
        $fatal(1, "drain");
      end
    end
  endtask

  // Compare a hand-derived result with the model
  function automatic void expect_model(xing_c x, string name, int slope_list[$], int bin_list[$]);
    cell_q_t wanted;
    for (int i = 0; i < slope_list.size() && i < K; i++) begin
      wanted.push_back('{slope: slope_list[i], bin: bin_list[i], mask: 0, count: 0});
    end
    if (format_list(
            wanted
        ) != format_list(
            x.expect_q
        ) || x.expect_ovf != (slope_list.size() > K)) begin
      fail($sformatf(
           "%s: model gives%s, case lists%s", name, format_list(x.expect_q), format_list(wanted)));
    end
  endfunction

  function automatic void expect_same(xing_c a, xing_c b, string name);
    if (!a.read_done || !b.read_done || format_list(a.got_q) != format_list(b.got_q)) begin
      fail($sformatf(
           "%s: crossing %0d gave%s, crossing %0d gave%s",
           name,
           a.id,
           format_list(
               a.got_q
           ),
           b.id,
           format_list(
               b.got_q
           )
           ));
    end
  endfunction

  // Directed cases
  function automatic xing_c order_case(order_e order);
    xing_c x = new_xing(1, order);
    add_cell(x, 2, 10, 'b0111, 4);
    add_cell(x, 2, 20, 'b0011, 5);
    add_cell(x, 2, 30, 'b1111, 4);
    add_cell(x, 2, 40, 'b0111, 3);
    add_cell(x, 3, 11, 'b0011, 2);
    add_cell(x, 4, 50, 'b1111, 7);
    add_cell(x, 4, 51, 'b1111, 6);
    add_cell(x, 4, 55, 'b0001, 1);
    prepare(x);
    expect_model(x, "order", '{4, 2, 2}, '{50, 30, 10});
    return x;
  endfunction

  task automatic run_directed();
    xing_c forward;
    xing_c reverse;
    xing_c shuffled;
    xing_c x;
    int skipped;

    // Offer order does not change the result
    forward  = order_case(ORDER_FORWARD);
    reverse  = order_case(ORDER_REVERSE);
    shuffled = order_case(ORDER_RANDOM);
    drain();
    expect_same(forward, reverse, "order reverse");
    expect_same(forward, shuffled, "order shuffled");
    $display("directed: offer order, %0d errors", errors);

    // Ties go to the lower slope, then the lower bin
    x = new_xing(2, ORDER_RANDOM);
    add_cell(x, 9, 30, 'b0111, 3);
    add_cell(x, 5, 12, 'b0111, 3);
    add_cell(x, 5, 10, 'b0111, 3);
    add_cell(x, 12, 3, 'b0111, 3);
    add_cell(x, 20, 40, 'b0111, 5);
    prepare(x);
    expect_model(x, "ties", '{20, 5, 5, 9, 12}, '{40, 10, 12, 30, 3});
    drain();
    $display("directed: rank ties, %0d errors", errors);

    // Ghosts in the same lane and the lane above, none two bins away
    x = new_xing(2, ORDER_RANDOM);
    add_cell(x, 20, 52, 'b1111, 7);
    add_cell(x, 10, 40, 'b1111, 6);
    add_cell(x, 10, 41, 'b1111, 5);
    add_cell(x, 12, 40, 'b0111, 5);
    add_cell(x, 11, 39, 'b0111, 3);
    add_cell(x, 20, 50, 'b0011, 2);
    prepare(x);
    expect_model(x, "ghosts", '{20, 10, 12, 20}, '{52, 40, 40, 50});

    // Ghost in the lane below and a chained neighbour
    x = new_xing(1, ORDER_RANDOM);
    add_cell(x, 3, 5, 'b0011, 2);
    add_cell(x, 4, 6, 'b0111, 3);
    add_cell(x, 4, 8, 'b0011, 2);
    add_cell(x, 5, 9, 'b0001, 1);
    prepare(x);
    expect_model(x, "ghosts below", '{4, 4}, '{6, 8});
    drain();
    $display("directed: ghosts, %0d errors", errors);

    // Edge slopes and bins are not neighbours
    x = new_xing(1, ORDER_RANDOM);
    add_cell(x, 0, 0, 'b0011, 2);
    add_cell(x, 0, NUM_BINS - 1, 'b0011, 3);
    add_cell(x, NUM_SLOPES - 1, 1, 'b0111, 3);
    add_cell(x, NUM_SLOPES - 1, NUM_BINS - 1, 'b0001, 1);
    prepare(x);
    expect_model(x, "edges", '{NUM_SLOPES - 1, 0, 0, NUM_SLOPES - 1},
                 '{1, NUM_BINS - 1, 0, NUM_BINS - 1});
    drain();
    $display("directed: edges, %0d errors", errors);

    // Best two of a crowded lane, arriving first and last
    for (int order = ORDER_FORWARD; order <= ORDER_REVERSE; order++) begin
      x = new_xing(1, order_e'(order));
      add_cell(x, 7, 0, 'b0001, 1);
      add_cell(x, 7, 10, 'b0011, 2);
      add_cell(x, 7, 20, 'b1111, 6);
      add_cell(x, 7, 30, 'b0111, 3);
      add_cell(x, 7, 40, 'b0011, 3);
      add_cell(x, 7, 50, 'b1111, 5);
      prepare(x);
      expect_model(x, "crowded lane", '{7, 7}, '{20, 50});
    end
    drain();
    $display("directed: crowded lane, %0d errors", errors);

    // Exactly K survivors, then more than K
    for (int extra = 0; extra <= K + 1; extra += K + 1) begin
      int slope_list[$];
      int bin_list  [$];
      x = new_xing(2, ORDER_RANDOM);
      for (int i = 0; i < K + extra; i++) begin
        add_cell(x, (3 * i) % NUM_SLOPES, 5 + 7 * i, 'b0011, 2);
        slope_list.push_back((3 * i) % NUM_SLOPES);
        bin_list.push_back(5 + 7 * i);
      end
      prepare(x);
      expect_model(x, "overflow", slope_list, bin_list);
    end
    drain();
    $display("directed: overflow, %0d errors", errors);

    // Back-to-back closes of every bank
    hold_closes = 1'b1;
    max_open = BANKS;
    for (int i = 0; i < BANKS; i++) begin
      x = make_random(i % 3);
      prepare(x);
    end
    while (pending_q.size() > 0 || offers_left()) tick();
    repeat (BANK_SPACING) tick();
    hold_closes = 1'b0;
    close_run = 0;
    longest_close_run = 0;
    drain();
    if (longest_close_run < BANKS) begin
      fail($sformatf("back-to-back: longest run of closes %0d", longest_close_run));
    end
    max_open = 2;
    $display("directed: %0d back-to-back closes, %0d errors", longest_close_run, errors);

    // Reads of crossings that never closed
    skipped = next_id;
    next_id += 2;
    x = make_random(0);
    prepare(x);
    force_reads.push_back(skipped & 255);
    force_reads.push_back((skipped + 1) & 255);
    force_reads.push_back(x.id & 255);
    force_reads.push_back((x.id + 8) & 255);
    drain();
    if (force_reads.size() != 0) fail("reads of unclosed crossings not issued");
    $display("directed: reads of unclosed crossings, %0d errors", errors);

    // Resync with one crossing in the engine and one fully offered
    begin
      xing_c engine_x;
      xing_c held_x;
      xing_c after_held;
      xing_c after_engine;
      int full = (1 << NUM_LAYERS) - 1;
      engine_x = new_xing(1, ORDER_RANDOM);
      add_cell(engine_x, 20, 40, full, MAX_COUNT);
      add_cell(engine_x, 22, 44, full, MAX_COUNT);
      prepare(engine_x);
      held_x = new_xing(1, ORDER_RANDOM);
      add_cell(held_x, 24, 48, full, MAX_COUNT);
      add_cell(held_x, 26, 52, full, MAX_COUNT);
      prepare(held_x);
      hold_closes = 1'b1;
      while (pending_q.size() > 0 || offers_left()) tick();
      repeat (BANK_SPACING) tick();
      hold_closes = 1'b0;
      close_pct   = 100;
      while (engine_x.close_tick < 0) tick();
      hold_closes = 1'b1;
      resync_dut();
      hold_closes = 1'b0;

      // Reuse both banks with new cells
      next_id += (BANKS + held_x.id - next_id % BANKS) % BANKS;
      after_held = new_xing(1, ORDER_RANDOM);
      add_cell(after_held, 5, 10, 'b0011, 2);
      prepare(after_held);
      expect_model(after_held, "resync held bank", '{5}, '{10});
      next_id += (BANKS + engine_x.id - next_id % BANKS) % BANKS;
      after_engine = new_xing(1, ORDER_RANDOM);
      add_cell(after_engine, 7, 12, 'b0011, 2);
      prepare(after_engine);
      expect_model(after_engine, "resync engine bank", '{7}, '{12});
      drain();
      if (!after_held.read_done || !after_engine.read_done) fail("resync: banks not reused");
      if (engine_x.read_done || held_x.read_done)
        fail("resync: discarded crossing was read as due");
    end
    $display("directed: resync, %0d errors", errors);
  endtask

  // Flip bank bit 2 of one copy of the close register and of the first lane
  // group's copy in the cycle after a close, which frees and snapshots that
  // bank in every lane. Only the crossing closed may differ, so the crossing
  // eight later is judged.
  task automatic run_close_bank_upset();
    xing_c hit_x;
    xing_c later_x;
    hit_x = new_xing(1, ORDER_RANDOM);
    add_cell(hit_x, 2, 10, 'b0011, 2);
    prepare(hit_x);
    for (int index = 1; index < BANKS; index++) prepare(new_xing(1, ORDER_RANDOM));
    later_x = new_xing(1, ORDER_RANDOM);
    add_cell(later_x, 5, 20, 'b0011, 2);
    prepare(later_x);
    expect_model(later_x, "close bank upset", '{5}, '{20});
    upset_close_id = hit_x.id;
    upset_hit_seq = hit_x.id & 255;
    drain();
    upset_close_id = -1;
    upset_hit_seq = -1;
    if (!later_x.read_done) fail("close bank upset: later crossing not read");
    $display("upset: close bank upset, %0d errors", errors);
  endtask

  // Random phases of traffic
  task automatic run_random(int crossings);
    int start_closes = closes;
    int reset_points[$];
    int resync_points[$];
    int reports = 0;
    reset_points.push_back($urandom_range(crossings / 4, crossings / 2));
    reset_points.push_back($urandom_range(crossings / 2 + 1, 3 * crossings / 4));
    resync_points.push_back($urandom_range(crossings / 8, crossings / 4 - 1));
    resync_points.push_back($urandom_range(3 * crossings / 4 + 1, 7 * crossings / 8));
    flip_pct = 2;

    while (closes - start_closes < crossings) begin
      int phase_ticks = $urandom_range(20, 200);
      bit backlog = ($urandom_range(0, 99) < 25);
      max_open  = backlog ? BANKS : $urandom_range(1, 4);
      offer_pct = $urandom_range(40, 100);
      lane_pct  = $urandom_range(20, 100);
      close_pct = backlog ? 100 : $urandom_range(30, 100);

      for (int i = 0; i < phase_ticks; i++) begin
        // Keep crossings queued, sometimes skipping a number
        while (pending_q.size() < 2) begin
          if ($urandom_range(0, 99) < 3) next_id += $urandom_range(1, 2);
          prepare(make_random(($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : 0));
        end
        hold_closes = backlog && (i < phase_ticks / 2);

        // Reset in mid-traffic and offer in the first cycle after it
        if (reset_points.size() > 0 && closes - start_closes >= reset_points[0]) begin
          void'(reset_points.pop_front());
          $display("random: reset after %0d crossings", closes - start_closes);
          reset_dut($urandom_range(1, 4));
          pending_q.delete();
          prepare(make_random(2));
          force_offer = 1'b1;
          force_reads.push_back(next_id & 255);
        end

        // Resync in mid-traffic and offer in the first cycle after it
        if (resync_points.size() > 0 && closes - start_closes >= resync_points[0]) begin
          void'(resync_points.pop_front());
          $display("random: resync after %0d crossings", closes - start_closes);
          resync_dut();
        end
        tick();
      end

      if ((closes - start_closes) / 500 > reports) begin
        reports = (closes - start_closes) / 500;
        $display("random: %0d crossings closed, %0d reads checked, %0d errors",
                 closes - start_closes, reads_checked, errors);
      end
    end
    hold_closes = 1'b0;
    flip_pct = 0;
    drain();
  endtask

  initial begin
    static int seed = 1;
    static int crossings = 3000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    void'($value$plusargs("xings=%d", crossings));
    $display("tb_collector: L=%0d NS=%0d NI=%0d K=%0d seed %0d", NUM_LAYERS, NUM_SLOPES, NUM_BINS,
             NUM_SEGMENTS, seed);
    for (int bank = 0; bank < BANKS; bank++) last_close_tick[bank] = -100;
    drive_idle();

    reset_dut(4);
    run_directed();
    reset_dut(2);
    force_reads.push_back(next_id & 255);
    run_random(crossings);
    run_close_bank_upset();

    repeat (2) @(negedge clk);
    $display("summary: %0d resyncs, %0d voted bits flipped, %0d corrections", resyncs, flips,
             mismatches);
    if (flips == 0 || mismatches != flips) fail("corrections do not match the flipped bits");
    $display(
        "summary: %0d closes, %0d reads (%0d due, %0d with candidates), %0d overflows, %0d ghosts",
        closes, reads_checked, strict_reads, hit_reads, overflows, ghost_total);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "collector test failed");
    end
  end

endmodule
