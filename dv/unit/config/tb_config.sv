// Configuration unit testbench

`include "msf_defs.vh"

module tb_config
  import msf_ecc_pkg::*;
#(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter NUM_PORTS  = 4,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS   = 128
);

  localparam LAYER_W = $clog2(NUM_LAYERS);
  localparam STRIP_W = $clog2(NUM_STRIPS);
  localparam CENT_W = STRIP_W + 3;
  localparam OFFSET_W = CENT_W + 1;
  localparam OFFSET_CODE_W = OFFSET_W + OffsetCheckW;
  localparam MASK_CODE_W = MaskDataW + MaskCheckW;
  localparam COEF_CODE_W = CoefDataW + CoefCheckW;
  localparam L = NUM_LAYERS;
  localparam NS = NUM_SLOPES;
  localparam MASKS = 1 << L;
  localparam MASK_BYTES = NUM_STRIPS / 8;
  localparam MASK_WORDS_PER_LAYER = NUM_STRIPS / 32;
  localparam TABLE_WORDS_PER_LAYER = NUM_STRIPS / 64;
  localparam COEF_W = `MSF_COEF_SET_W;
  localparam STAGE_W = COEF_W - 8;
  localparam EPOCH_W = `MSF_EPOCH_W;
  localparam CNT_W = `MSF_CNT_W;
  localparam NUM_COUNTERS = `MSF_NUM_COUNTERS;
  localparam SLOTS = `MSF_HB_BANKS;

  // Schedule from the specification
  localparam XING = `MSF_XING_CYCLES;
  localparam LAST_PHASE = `MSF_LAST_PHASE;
  localparam INIT_XINGS = `MSF_INIT_XINGS;
  localparam DRAIN_XINGS = `MSF_FRAME_DELAY;
  localparam COPY_LIMIT = 520;
  localparam FIT_DELAY = `MSF_FIT_XING_DELAY;
  localparam MAX_LATENESS = `MSF_MAX_LATENESS;
  localparam READ_LIMIT = 8;
  localparam READ_CYCLES = 4;
  localparam REPLAY_MARGIN = 4;
  localparam MAX_ERRORS = 20;
  localparam CYCLE_LIMIT = 200000;

  // Banked register indices at 0x0610 + index
  localparam NUM_SMALL = 6;
  localparam SMALL_ROAD = 2;
  localparam SMALL_CHI2 = 5;

  // Copy states seen from outside
  localparam int COPY_NO = 0;
  localparam int COPY_YES = 1;
  localparam int COPY_UNKNOWN = 2;

  // Read reply kinds
  localparam int KIND_NONE = 0;
  localparam int KIND_SINGLE = 1;
  localparam int KIND_WIDE = 2;

  // Clock and design under test
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy = 1'b1;
  logic xing_start = 1'b0;
  logic [7:0] seq = 8'd0;
  logic reg_wr_valid = 1'b0;
  logic reg_rd_valid = 1'b0;
  logic [15:0] reg_addr = 16'd0;
  logic [7:0] reg_wr_data = 8'd0;
  logic [7:0] reg_rd_data;
  logic reg_rd_done;
  logic apply_receive = 1'b0;
  logic apply_load = 1'b0;
  logic resync_load = 1'b0;
  logic apply_accepted_valid;
  logic apply_refused_valid;
  logic [NUM_COUNTERS*CNT_W-1:0] counters;
  logic [SLOTS-1:0] xing_bank;
  logic [SLOTS*EPOCH_W-1:0] xing_epoch;
  logic [SLOTS-1:0] xing_epoch_first;
  logic [NUM_PORTS-1:0] mask_rd_bank = '0;
  logic [NUM_PORTS*LAYER_W-1:0] mask_rd_layer = '0;
  logic [NUM_PORTS*STRIP_W-1:0] mask_rd_strip = '0;
  logic [NUM_PORTS-1:0] mask_rd_pair = '0;
  logic [2*NUM_PORTS-1:0] mask_rd_bit;
  logic [NUM_PORTS-1:0] mask_rd_err;
  logic [2*L*NS*OFFSET_CODE_W-1:0] offsets;
  logic [2*L*8-1:0] z_pos;
  logic [7:0] threshold;
  logic [7:0] cluster_width;
  logic [15:0] road_width;
  logic [7:0] min_layers;
  logic [7:0] qual_layers;
  logic [15:0] qual_chi2;
  logic coef_rd_valid = 1'b0;
  logic coef_rd_bank = 1'b0;
  logic [L-1:0] coef_rd_mask = '0;
  logic [COEF_W-1:0] coef_rd_data;
  logic coef_rd_err;
  logic [11:0] orbit_length;
  logic [11:0] bcr_value;
  logic [7:0] cal_delay;
  logic [7:0] watchdog_margin;
  logic scrub_enable;
  logic [`MSF_CNT_INC_W-1:0] ecc_corrected;
  logic [`MSF_CNT_INC_W-1:0] ecc_uncorrectable;
  logic [`MSF_VOTES_CONFIG_W-1:0] vote_mismatch_count;

  int cyc;
  int xing;
  int phase;

  always #5 clk = !clk;

  msf_config #(
      .NUM_LAYERS(NUM_LAYERS),
      .NUM_STRIPS(NUM_STRIPS),
      .NUM_PORTS (NUM_PORTS),
      .NUM_SLOPES(NUM_SLOPES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .init_busy(init_busy),
      .xing_start(xing_start),
      .seq(seq),
      .reg_wr_valid(reg_wr_valid),
      .reg_rd_valid(reg_rd_valid),
      .reg_addr(reg_addr),
      .reg_wr_data(reg_wr_data),
      .reg_rd_data(reg_rd_data),
      .reg_rd_done(reg_rd_done),
      .apply_receive(apply_receive),
      .apply_load(apply_load),
      .resync_load(resync_load),
      .apply_accepted_valid(apply_accepted_valid),
      .apply_refused_valid(apply_refused_valid),
      .counters(counters),
      .xing_bank(xing_bank),
      .xing_epoch(xing_epoch),
      .xing_epoch_first(xing_epoch_first),
      .mask_rd_bank(mask_rd_bank),
      .mask_rd_layer(mask_rd_layer),
      .mask_rd_strip(mask_rd_strip),
      .mask_rd_pair(mask_rd_pair),
      .mask_rd_bit(mask_rd_bit),
      .mask_rd_err(mask_rd_err),
      .offsets(offsets),
      .z_pos(z_pos),
      .threshold(threshold),
      .cluster_width(cluster_width),
      .road_width(road_width),
      .min_layers(min_layers),
      .qual_layers(qual_layers),
      .qual_chi2(qual_chi2),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank(coef_rd_bank),
      .coef_rd_mask(coef_rd_mask),
      .coef_rd_data(coef_rd_data),
      .coef_rd_err(coef_rd_err),
      .orbit_length(orbit_length),
      .bcr_value(bcr_value),
      .cal_delay(cal_delay),
      .watchdog_margin(watchdog_margin),
      .scrub_enable(scrub_enable),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .vote_mismatch_count(vote_mismatch_count)
  );

  // Fixed counter values for register reads
  genvar counter;
  generate
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin : g_counter
      assign counters[counter*CNT_W+:CNT_W] = 16'h1000 + 16'(counter * 16'h0111);
    end
  endgenerate

  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("FAIL cycle %0d: %s", cyc, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "config: too many errors");
    end
  endtask

  // Reference model of both banks and the epoch state

  // Bank contents
  bit mask_m[2][L][NUM_STRIPS];
  logic [OFFSET_W-1:0] offset_m[2][L][NS];
  logic [7:0] z_m[2][L];
  logic [7:0] small_m[2][NUM_SMALL];
  logic [COEF_W-1:0] coef_m[2][MASKS];
  logic [STAGE_W-1:0] stage_m;

  // Global registers
  logic [11:0] orbit_m;
  logic [11:0] bcr_m;
  logic [7:0] orbit_stage_m;
  logic [7:0] bcr_stage_m;
  logic [7:0] cal_delay_m;
  logic [7:0] watchdog_m;
  logic scrub_m;
  bit orbit_refused_m;
  bit apply_refused_m;
  logic [COEF_W-1:0] capture_m;

  // Epoch state
  bit live_m;
  logic [7:0] epoch_m;
  int switch_xing;
  bit drain_m;
  int drain_last_xing;
  bit copy_m;
  int copy_start_cyc;
  bit copy_seen_done;
  int copy_seen_cyc;
  int last_resync_xing;
  int accepted_count;
  int refused_count;
  bit bank_of_xing[int];
  logic [EPOCH_W-1:0] epoch_of_xing[int];
  bit first_of_xing[int];

  // Decoder model: loads of received commands
  bit apply_load_at[int];
  bit resync_load_at[int];

  // Posted shadow writes held during the drain
  logic [15:0] posted_addr[$];
  logic [7:0] posted_data[$];

  // Request pipeline
  bit wr_prev_valid;
  logic [15:0] wr_prev_addr;
  logic [7:0] wr_prev_data;
  bit rd_active;
  int rd_decode_cyc;
  logic [15:0] rd_addr;
  logic [7:0] rd_expect;
  logic [7:0] rd_care;
  bit rd_expect_set;
  int rd_copy_state;

  // Expected registered outputs
  bit exp_accept;
  bit exp_refuse;
  logic [2*NUM_PORTS-1:0] exp_mask_bit;
  logic [NUM_PORTS-1:0] mask_check;
  logic [COEF_W-1:0] exp_coef;
  bit coef_check;
  logic [NUM_PORTS-1:0] exp_mask_err;
  bit exp_coef_err;

  // Table words holding a double error, by word index. Mask word w is word
  // w/2 of the odd-strip table when w is odd and of the even-strip table
  // otherwise, so the words of one layer and bank are adjacent.
  bit bad_mask_word[int];
  bit bad_coef_word[int];

  // Directed datapath reads, -1 when the background chooses
  int force_mask_word[NUM_PORTS];
  int force_coef_word;

  // Protection events seen at the outputs
  int corrected_seen = 0;
  int uncorrectable_seen = 0;
  int mismatch_seen = 0;

  function automatic int small_width(input int index);
    return (index == SMALL_ROAD || index == SMALL_CHI2) ? 8 : 4;
  endfunction

  // Where the copy stands, judged from the bound alone
  function automatic int copy_state(input int at_cycle);
    if (!copy_m || (copy_seen_done && at_cycle >= copy_seen_cyc)) begin
      return COPY_NO;
    end
    if (at_cycle < copy_start_cyc + MASKS) begin
      return COPY_YES;
    end
    if (at_cycle >= copy_start_cyc + COPY_LIMIT) begin
      return COPY_NO;
    end
    return COPY_UNKNOWN;
  endfunction

  // Write one byte into a bank
  task automatic bank_write(input bit bank, input int offset, input logic [7:0] data);
    int layer;
    int item;
    int mask;
    int index;
    if (offset < 'h0200) begin
      layer = offset / 64;
      index = offset % 64;
      if (layer < L && index < MASK_BYTES) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          mask_m[bank][layer][index*8+bit_index] = data[bit_index];
        end
      end
    end else if (offset < 'h0600) begin
      item  = (offset - 'h0200) / 2;
      layer = item / 64;
      index = item % 64;
      if (layer < L && index < NS) begin
        if (offset % 2 == 1) begin
          offset_m[bank][layer][index][OFFSET_W-1:8] = data[OFFSET_W-9:0];
        end else begin
          offset_m[bank][layer][index][7:0] = data;
        end
      end
    end else if (offset >= 'h0600 && offset < 'h0600 + L) begin
      z_m[bank][offset-'h0600] = data;
    end else if (offset >= 'h0610 && offset < 'h0610 + NUM_SMALL) begin
      index = offset - 'h0610;
      small_m[bank][index] = data & ((1 << small_width(index)) - 1);
    end else if (offset >= 'h1000 && offset < 'h2000) begin
      mask  = (offset - 'h1000) / 16;
      index = offset % 16;
      if (mask < MASKS && index < 14) begin
        stage_m[index*8+:8] = data;
      end else if (mask < MASKS && index == 14) begin
        coef_m[bank][mask] = {data, stage_m};
      end
    end
  endtask

  // Whole value of a bank register and the byte addressed
  task automatic bank_read(input bit bank, input int offset, output int kind, output int byte_index,
                           output logic [COEF_W-1:0] value);
    int layer;
    int item;
    int mask;
    int index;
    kind = KIND_NONE;
    byte_index = 0;
    value = '0;
    if (offset < 'h0200) begin
      layer = offset / 64;
      index = offset % 64;
      if (layer < L && index < MASK_BYTES) begin
        kind = KIND_SINGLE;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          value[bit_index] = mask_m[bank][layer][index*8+bit_index];
        end
      end
    end else if (offset < 'h0600) begin
      item  = (offset - 'h0200) / 2;
      layer = item / 64;
      index = item % 64;
      if (layer < L && index < NS) begin
        kind = KIND_WIDE;
        byte_index = offset % 2;
        value = COEF_W'(offset_m[bank][layer][index]);
      end
    end else if (offset >= 'h0600 && offset < 'h0600 + L) begin
      kind  = KIND_SINGLE;
      value = COEF_W'(z_m[bank][offset-'h0600]);
    end else if (offset >= 'h0610 && offset < 'h0610 + NUM_SMALL) begin
      kind  = KIND_SINGLE;
      value = COEF_W'(small_m[bank][offset-'h0610]);
    end else if (offset >= 'h1000 && offset < 'h2000) begin
      mask  = (offset - 'h1000) / 16;
      index = offset % 16;
      if (mask < MASKS && index <= 14) begin
        kind = KIND_WIDE;
        byte_index = index;
        value = coef_m[bank][mask];
      end
    end
  endtask

  // Value of any register byte, with the capture of wide registers
  task automatic model_read(input logic [15:0] addr, output logic [7:0] data,
                            output logic [7:0] care);
    int kind;
    int byte_index;
    logic [COEF_W-1:0] value;
    kind = KIND_NONE;
    byte_index = 0;
    value = '0;
    care = 8'hFF;
    if (!addr[15]) begin
      bank_read(addr[14] ? live_m : !live_m, int'(addr[13:0]), kind, byte_index, value);
      if (copy_m && !addr[14]) begin
        care = 8'h00;
      end
    end else if (addr[14:8] == 7'h01) begin
      if (addr[7:1] < NUM_COUNTERS) begin
        kind = KIND_WIDE;
        byte_index = int'(addr[0]);
        value = COEF_W'(counters[addr[7:1]*CNT_W+:CNT_W]);
      end
    end else begin
      case (addr)
        16'h8000, 16'h8001: begin
          kind = KIND_WIDE;
          byte_index = int'(addr[0]);
          value = COEF_W'(16'h5346);
        end
        16'h8002: begin
          kind  = KIND_SINGLE;
          value = (L < 8) ? 1 : 0;
        end
        16'h8004, 16'h8005: begin
          kind = KIND_WIDE;
          byte_index = int'(addr[0]);
          value = COEF_W'(orbit_m);
        end
        16'h8006, 16'h8007: begin
          kind = KIND_WIDE;
          byte_index = int'(addr[0]);
          value = COEF_W'(bcr_m);
        end
        16'h8008: begin
          kind  = KIND_SINGLE;
          value = COEF_W'(cal_delay_m);
        end
        16'h8009: begin
          kind  = KIND_SINGLE;
          value = COEF_W'(watchdog_m);
        end
        16'h800A: begin
          kind  = KIND_SINGLE;
          value = COEF_W'(scrub_m);
        end
        16'h8010: begin
          kind = KIND_SINGLE;
          value[0] = live_m;
          value[1] = drain_m;
          rd_copy_state = copy_state(cyc);
          value[2] = (rd_copy_state == COPY_YES);
          care[2] = (rd_copy_state != COPY_UNKNOWN);
          value[3] = (xing < INIT_XINGS);
          value[4] = orbit_refused_m;
          value[5] = apply_refused_m;
          orbit_refused_m = 1'b0;
          apply_refused_m = 1'b0;
        end
        16'h8011: begin
          kind  = KIND_SINGLE;
          value = COEF_W'(epoch_m);
        end
        default: kind = KIND_NONE;
      endcase
    end
    if (kind == KIND_NONE) begin
      data = 8'd0;
    end else if (kind == KIND_SINGLE) begin
      data = value[7:0];
    end else if (byte_index == 0) begin
      capture_m = value;
      data = value[7:0];
    end else begin
      data = capture_m[byte_index*8+:8];
    end
  endtask

  // Copy the live bank into the freed bank
  // Its loops are kept rolled, because every call of tick expands this task again
  task automatic model_copy();
    bit from;
    from = live_m;
    /*verilator unroll_disable*/
    for (int layer = 0; layer < L; layer++) begin
      for (int strip = 0; strip < NUM_STRIPS; strip++) begin
        mask_m[!from][layer][strip] = mask_m[from][layer][strip];
      end
      /*verilator unroll_disable*/
      for (int slope = 0; slope < NS; slope++) begin
        offset_m[!from][layer][slope] = offset_m[from][layer][slope];
      end
      z_m[!from][layer] = z_m[from][layer];
    end
    /*verilator unroll_disable*/
    for (int index = 0; index < NUM_SMALL; index++) begin
      small_m[!from][index] = small_m[from][index];
    end
    /*verilator unroll_disable*/
    for (int mask = 0; mask < MASKS; mask++) begin
      coef_m[!from][mask] = coef_m[from][mask];
    end
  endtask

  // Commit one byte write received a cycle earlier
  task automatic model_commit(input logic [15:0] addr, input logic [7:0] data);
    logic [11:0] value;
    if (!addr[15]) begin
      if (addr[14]) begin
        return;
      end
      if (drain_m) begin
        posted_addr.push_back(addr);
        posted_data.push_back(data);
      end else begin
        // A write during the copy lands after it, and the model has copied already
        bank_write(!live_m, int'(addr[13:0]), data);
      end
      return;
    end
    case (addr)
      16'h8004: orbit_stage_m = data;
      16'h8005: begin
        value = {data[3:0], orbit_stage_m};
        if (value < 12'd16) begin
          orbit_refused_m = 1'b1;
        end else begin
          orbit_m = value;
        end
      end
      16'h8006: bcr_stage_m = data;
      16'h8007: bcr_m = {data[3:0], bcr_stage_m};
      16'h8008: cal_delay_m = data;
      16'h8009: watchdog_m = data;
      16'h800A: scrub_m = data[0];
      default:  ;
    endcase
  endtask

  task automatic model_reset();
    /*verilator unroll_disable*/
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < L; layer++) begin
        for (int strip = 0; strip < NUM_STRIPS; strip++) begin
          mask_m[bank][layer][strip] = 1'b0;
        end
        for (int slope = 0; slope < NS; slope++) begin
          offset_m[bank][layer][slope] = '0;
        end
        z_m[bank][layer] = '0;
      end
      for (int index = 0; index < NUM_SMALL; index++) begin
        small_m[bank][index] = '0;
      end
      for (int mask = 0; mask < MASKS; mask++) begin
        coef_m[bank][mask] = '0;
      end
    end
    stage_m = '0;
    orbit_m = 12'd3564;
    bcr_m = '0;
    orbit_stage_m = 8'hEC;
    bcr_stage_m = 8'h00;
    cal_delay_m = '0;
    watchdog_m = '0;
    scrub_m = 1'b1;
    orbit_refused_m = 1'b0;
    apply_refused_m = 1'b0;
    capture_m = '0;
    live_m = 1'b0;
    epoch_m = '0;
    switch_xing = -1;
    drain_m = 1'b0;
    drain_last_xing = -1;
    copy_m = 1'b0;
    copy_start_cyc = 0;
    copy_seen_done = 1'b0;
    copy_seen_cyc = 0;
    last_resync_xing = 0;
    bank_of_xing.delete();
    epoch_of_xing.delete();
    first_of_xing.delete();
    apply_load_at.delete();
    resync_load_at.delete();
    posted_addr.delete();
    posted_data.delete();
    wr_prev_valid = 1'b0;
    rd_active = 1'b0;
    force_coef_word = -1;
    foreach (force_mask_word[port]) force_mask_word[port] = -1;
  endtask

  // Start the copy after the drain
  task automatic model_copy_start();
    drain_m = 1'b0;
    copy_m = 1'b1;
    copy_start_cyc = cyc;
    copy_seen_done = 1'b0;
    model_copy();
    while (posted_addr.size() > 0) begin
      bank_write(!live_m, int'(posted_addr[0][13:0]), posted_data[0]);
      void'(posted_addr.pop_front());
      void'(posted_data.pop_front());
    end
  endtask

  // Step the model through the cycle whose inputs are driven now
  task automatic model_cycle();
    bit busy;
    int state;

    // Act at the start of a crossing
    if (phase == 0) begin
      if (drain_m && (xing == drain_last_xing + 1 || xing == last_resync_xing)) begin
        model_copy_start();
      end
      if (xing == switch_xing) begin
        live_m = !live_m;
        epoch_m = epoch_m + 8'd1;
        drain_m = 1'b1;
        drain_last_xing = xing + DRAIN_XINGS - 1;
      end
      bank_of_xing[xing]  = live_m;
      epoch_of_xing[xing] = epoch_m[EPOCH_W-1:0];
      first_of_xing[xing] = (xing == switch_xing);
    end

    // Settle the copy once its end was seen or its bound passed
    if (copy_m && ((copy_seen_done && cyc >= copy_seen_cyc + REPLAY_MARGIN) ||
                   cyc >= copy_start_cyc + COPY_LIMIT + REPLAY_MARGIN)) begin
      copy_m = 1'b0;
    end

    // Expect datapath reads from the contents before this cycle's writes
    for (int port = 0; port < NUM_PORTS; port++) begin
      int read_bank = int'(mask_rd_bank[port]);
      int read_layer = int'(mask_rd_layer[port*LAYER_W+:LAYER_W]);
      int read_strip = int'(mask_rd_strip[port*STRIP_W+:STRIP_W]);
      bit read_pair = mask_rd_pair[port];
      mask_check[port] = !rst && xing >= INIT_XINGS;
      exp_mask_err[port] = bad_mask_word.exists(mask_word_index(read_bank, read_layer, read_strip));
      exp_mask_bit[2*port] = mask_m[read_bank][read_layer][read_strip];
      exp_mask_bit[2*port+1] = 1'b0;
      if (read_pair) begin
        exp_mask_err[port] |= bad_mask_word.exists(
            mask_word_index(read_bank, read_layer, read_strip + 1));
        exp_mask_bit[2*port+1] = mask_m[read_bank][read_layer][read_strip+1];
      end
    end
    coef_check = coef_rd_valid;
    exp_coef = coef_m[coef_rd_bank][coef_rd_mask];
    exp_coef_err = bad_coef_word.exists(int'({coef_rd_bank, coef_rd_mask}));

    // Decode a register read
    if (rd_active && cyc == rd_decode_cyc) begin
      model_read(rd_addr, rd_expect, rd_care);
      rd_expect_set = 1'b1;
    end

    // Judge an apply at receipt
    exp_accept = 1'b0;
    exp_refuse = 1'b0;
    if (apply_receive && xing >= INIT_XINGS) begin
      state = copy_state(cyc);
      if (state == COPY_UNKNOWN) begin
        fail("apply sent while the end of the copy is unknown");
      end
      busy = (switch_xing > xing) || drain_m || state == COPY_YES;
      if (busy) begin
        exp_refuse = 1'b1;
        apply_refused_m = 1'b1;
        refused_count++;
      end else begin
        exp_accept  = 1'b1;
        switch_xing = xing + 2;
        accepted_count++;
      end
    end

    // Commit last cycle's write
    if (wr_prev_valid) begin
      model_commit(wr_prev_addr, wr_prev_data);
    end
    wr_prev_valid = reg_wr_valid && xing >= INIT_XINGS && !rst;
    wr_prev_addr  = reg_addr;
    wr_prev_data  = reg_wr_data;
  endtask

  // Compare the registered outputs after the edge
  task automatic check_outputs();
    int index;
    if (apply_accepted_valid !== exp_accept || apply_refused_valid !== exp_refuse) begin
      fail($sformatf(
           "apply decision %b/%b, expected %b/%b",
           apply_accepted_valid,
           apply_refused_valid,
           exp_accept,
           exp_refuse
           ));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (mask_check[port] && mask_rd_err[port] !== exp_mask_err[port]) begin
        fail($sformatf(
             "mask port %0d double error flag %b, expected %b",
             port,
             mask_rd_err[port],
             exp_mask_err[port]
             ));
      end
      if (mask_check[port] && !exp_mask_err[port] &&
          mask_rd_bit[2*port+:2] !== exp_mask_bit[2*port+:2]) begin
        fail($sformatf(
             "mask port %0d bits %b, expected %b",
             port,
             mask_rd_bit[2*port+:2],
             exp_mask_bit[2*port+:2]
             ));
      end
    end
    if (coef_check && coef_rd_err !== exp_coef_err) begin
      fail($sformatf("coefficient double error flag %b, expected %b", coef_rd_err, exp_coef_err));
    end
    if (coef_check && !exp_coef_err && coef_rd_data !== exp_coef) begin
      fail($sformatf("coefficient read %h, expected %h", coef_rd_data, exp_coef));
    end

    // Crossing table entries of the last 16 crossings
    for (int back = 0; back < SLOTS && back <= xing; back++) begin
      if (!rst && bank_of_xing.exists(xing - back)) begin
        index = (xing - back) % SLOTS;
        if (xing_bank[index] !== bank_of_xing[xing-back] ||
            xing_epoch[index*EPOCH_W+:EPOCH_W] !== epoch_of_xing[xing-back] ||
            xing_epoch_first[index] !== first_of_xing[xing-back]) begin
          fail($sformatf(
               "crossing %0d entry bank %b epoch %0d first %b, expected %b %0d %b",
               xing - back,
               xing_bank[index],
               xing_epoch[index*EPOCH_W+:EPOCH_W],
               xing_epoch_first[index],
               bank_of_xing[xing-back],
               epoch_of_xing[xing-back],
               first_of_xing[xing-back]
               ));
        end
      end
    end

    // Global registers
    if (orbit_length !== orbit_m || bcr_value !== bcr_m || cal_delay !== cal_delay_m ||
        watchdog_margin !== watchdog_m || scrub_enable !== scrub_m) begin
      fail($sformatf(
           "globals %0d %0d %0d %0d %b, expected %0d %0d %0d %0d %b",
           orbit_length,
           bcr_value,
           cal_delay,
           watchdog_margin,
           scrub_enable,
           orbit_m,
           bcr_m,
           cal_delay_m,
           watchdog_m,
           scrub_m
           ));
    end

    // Small banked registers, the shadow only when no copy is running
    for (int bank = 0; bank < 2; bank++) begin
      if (!(copy_m && bank != int'(live_m))) begin
        if (threshold[bank*4+:4] !== small_m[bank][0][3:0] ||
            cluster_width[bank*4+:4] !== small_m[bank][1][3:0] ||
            road_width[bank*8+:8] !== small_m[bank][2] || min_layers[bank*4+:4] !== small_m[bank][3][3:0] ||
            qual_layers[bank*4+:4] !== small_m[bank][4][3:0] || qual_chi2[bank*8+:8] !== small_m[bank][5]) begin
          fail($sformatf("banked registers of bank %0d differ", bank));
        end
      end
    end
  endtask

  // Expected codewords of the model, from the code model of the testbench
  function automatic logic [MASK_CODE_W-1:0] mask_code_m(int bank, int layer, int word_index);
    logic [MaxDataW-1:0] data = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      data[bit_index] = mask_m[bank][layer][(word_index/2)*64+2*bit_index+word_index%2];
    end
    return MASK_CODE_W'(encode(data, MaskDataW, MaskCheckW));
  endfunction

  // Stored mask codewords, by the word index of the testbench
  function automatic logic [MASK_CODE_W-1:0] mask_stored(input int word);
    if (word % 2 == 1) begin
      return dut.u_tables.mask_odd_mem[word/2];
    end
    return dut.u_tables.mask_even_mem[word/2];
  endfunction

  task automatic mask_deposit(input int word, input logic [MASK_CODE_W-1:0] code);
    if (word % 2 == 1) begin
      dut.u_tables.mask_odd_mem[word/2] = code;
    end else begin
      dut.u_tables.mask_even_mem[word/2] = code;
    end
  endtask

  function automatic logic [OFFSET_CODE_W-1:0] offset_code_m(int bank, int layer, int slope);
    return OFFSET_CODE_W'(encode(MaxDataW'(offset_m[bank][layer][slope]), OFFSET_W, OffsetCheckW));
  endfunction

  function automatic logic [COEF_CODE_W-1:0] coef_code_m(int bank, int mask);
    return COEF_CODE_W'(encode(MaxDataW'(coef_m[bank][mask]), CoefDataW, CoefCheckW));
  endfunction

  // Compare every stored codeword of both banks
  task automatic check_tables(input string where);
    int errors_before;
    errors_before = errors;
    if (copy_m || drain_m || posted_addr.size() > 0) begin
      fail({"tables compared while the banks are busy at ", where});
    end

    // Keep the loops rolled, because each call expands this task again
    /*verilator unroll_disable*/
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < L; layer++) begin
        for (int word_index = 0; word_index < MASK_WORDS_PER_LAYER; word_index++) begin
          if (mask_stored((bank*L+layer)*MASK_WORDS_PER_LAYER+word_index) !== mask_code_m(
                  bank, layer, word_index
              )) begin
            fail($sformatf("%s: mask bank %0d layer %0d word %0d", where, bank, layer, word_index));
          end
        end
        /*verilator unroll_disable*/
        for (int slope = 0; slope < NS; slope++) begin
          if (offsets[((bank*L+layer)*NS+slope)*OFFSET_CODE_W+:OFFSET_CODE_W] !== offset_code_m(
                  bank, layer, slope
              )) begin
            fail($sformatf("%s: offset bank %0d layer %0d slope %0d", where, bank, layer, slope));
          end
        end
        if (z_pos[(bank*L+layer)*8+:8] !== z_m[bank][layer]) begin
          fail($sformatf("%s: z bank %0d layer %0d", where, bank, layer));
        end
      end
      for (int mask = 0; mask < MASKS; mask++) begin
        if (dut.u_coef.u_coef_ram.mem[bank*MASKS+mask] !== coef_code_m(bank, mask)) begin
          fail($sformatf("%s: coefficients bank %0d mask %0d", where, bank, mask));
        end
      end
    end
    if (errors == errors_before) begin
      $display("config: tables of both banks match at %s", where);
    end
  endtask

  // Stimulus

  // Drive the timer, the decoder loads and the datapath readers
  task automatic drive_background();
    int lateness;
    int read_xing;
    phase = cyc % XING;
    xing = cyc / XING;
    xing_start = (phase == 0);
    seq = 8'(xing);
    init_busy = (xing < INIT_XINGS);
    apply_load = (phase == LAST_PHASE) && apply_load_at.exists(xing);
    resync_load = (phase == LAST_PHASE) && resync_load_at.exists(xing);

    // Read a strip or a pair on every port in every cycle
    for (int port = 0; port < NUM_PORTS; port++) begin
      lateness  = $urandom_range(MAX_LATENESS, 0);
      read_xing = xing - lateness;
      if (read_xing < last_resync_xing) begin
        read_xing = last_resync_xing;
      end
      mask_rd_bank[port] = bank_of_xing.exists(read_xing) ? bank_of_xing[read_xing] : live_m;
      mask_rd_layer[port*LAYER_W+:LAYER_W] = LAYER_W'($urandom_range(L - 1, 0));
      mask_rd_strip[port*STRIP_W+:STRIP_W] = STRIP_W'($urandom_range(NUM_STRIPS - 1, 0));
      mask_rd_pair[port] = $urandom_range(1, 0) == 1 &&
          mask_rd_strip[port*STRIP_W+:STRIP_W] != STRIP_W'(NUM_STRIPS - 1);
      if (force_mask_word[port] >= 0) begin
        mask_rd_bank[port] = 1'(force_mask_word[port] / (L * MASK_WORDS_PER_LAYER));
        mask_rd_layer[port*LAYER_W+:LAYER_W] =
            LAYER_W'(force_mask_word[port] / MASK_WORDS_PER_LAYER % L);
        mask_rd_strip[port*STRIP_W+:STRIP_W] = STRIP_W'(
            (force_mask_word[port] % MASK_WORDS_PER_LAYER) / 2 * 64 +
            2 * $urandom_range(31, 0) + force_mask_word[port] % 2);
        mask_rd_pair[port] = 1'b0;
      end
    end

    // Read coefficients in four cycles of every crossing
    read_xing = xing - FIT_DELAY;
    coef_rd_valid = fitter_reads(cyc);
    coef_rd_bank = bank_of_xing.exists(read_xing) ? bank_of_xing[read_xing] : 1'b0;
    coef_rd_mask = L'($urandom());
    if (force_coef_word >= 0) begin
      {coef_rd_bank, coef_rd_mask} = (L + 1)'(force_coef_word);
    end
  endtask

  // Cycles in which the fitter reads the coefficients
  function automatic bit fitter_reads(input int at_cycle);
    int at_xing = at_cycle / XING;
    return at_xing >= INIT_XINGS && at_cycle % XING >= 5 && at_xing - FIT_DELAY >= last_resync_xing;
  endfunction

  // Word index of a mask read
  function automatic int mask_word_index(input int bank, input int layer, input int strip);
    return (bank * L + layer) * MASK_WORDS_PER_LAYER + strip / 64 * 2 + strip % 2;
  endfunction

  // Advance one cycle
  task automatic tick();
    model_cycle();
    @(posedge clk);
    @(negedge clk);
    check_outputs();
    reg_wr_valid  = 1'b0;
    reg_rd_valid  = 1'b0;
    apply_receive = 1'b0;
    cyc++;
    if (cyc > CYCLE_LIMIT) begin
      $display("FAIL cycle limit reached");
      $fatal(1, "config: cycle limit");
    end
    drive_background();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_until(input int at_xing, input int at_phase);
    if (xing > at_xing || (xing == at_xing && phase > at_phase)) begin
      fail($sformatf("wait for crossing %0d phase %0d is in the past", at_xing, at_phase));
    end
    while (xing < at_xing || phase != at_phase) begin
      tick();
    end
  endtask

  task automatic bus_write(input logic [15:0] addr, input logic [7:0] data);
    reg_wr_valid = 1'b1;
    reg_addr = addr;
    reg_wr_data = data;
    tick();
  endtask

  // Reads of COEF byte 0 wait for a cycle without a fitter read
  function automatic bit reads_ram(input logic [15:0] addr);
    int offset = int'(addr[13:0]);
    return !addr[15] && offset >= 'h1000 && offset < 'h1000 + 16 * MASKS && offset % 16 == 0;
  endfunction

  task automatic bus_read(input logic [15:0] addr, output logic [7:0] data);
    int waited;
    int expect_waited;
    reg_rd_valid = 1'b1;
    reg_addr = addr;
    rd_active = 1'b1;
    rd_addr = addr;
    rd_decode_cyc = cyc + 2;
    rd_expect_set = 1'b0;
    expect_waited = READ_CYCLES;
    if (reads_ram(addr)) begin
      while (fitter_reads(rd_decode_cyc + expect_waited - READ_CYCLES)) begin expect_waited++;
          end
    end
    waited = 0;
    do begin
      tick();
      waited++;
    end while (!reg_rd_done && waited <= READ_LIMIT);
    rd_active = 1'b0;
    data = reg_rd_data;
    if (!reg_rd_done) begin
      fail($sformatf("read of %h not done within %0d cycles", addr, READ_LIMIT));
    end else if (!rd_expect_set) begin
      fail($sformatf("read of %h done before its decode", addr));
    end else if ((reg_rd_data & rd_care) !== (rd_expect & rd_care)) begin
      fail($sformatf("read of %h returned %h, expected %h", addr, reg_rd_data, rd_expect));
    end else if (waited != expect_waited) begin
      fail($sformatf("read of %h took %0d cycles, expected %0d", addr, waited, expect_waited));
    end
  endtask

  task automatic bus_check(input logic [15:0] addr);
    logic [7:0] data;
    bus_read(addr, data);
  endtask

  // Send an apply in this cycle, loaded by the decoder in phase 8 of the next crossing
  task automatic send_apply();
    apply_receive = 1'b1;
    apply_load_at[xing+1] = 1'b1;
    tick();
  endtask

  // Send a resync, which acts at the start of crossing xing + 2
  task automatic send_resync();
    resync_load_at[xing+1] = 1'b1;
    last_resync_xing = xing + 2;
  endtask

  // Poll STATUS until the copy has ended, and check its bound
  task automatic wait_copy_done(input string where);
    logic [7:0] status;
    int start;
    start = cyc;
    while (copy_m && !copy_seen_done) begin
      bus_read(`MSF_REG_STATUS, status);
      if (!status[2] && rd_copy_state != COPY_NO) begin
        copy_seen_done = 1'b1;
        copy_seen_cyc  = rd_decode_cyc;
        $display("config: %s copy ended within %0d cycles", where, rd_decode_cyc - copy_start_cyc);
      end
      if (cyc - start > 2 * COPY_LIMIT) begin
        fail({"copy never ended at ", where});
        return;
      end
    end
    idle(REPLAY_MARGIN + 1);
  endtask

  task automatic wait_drain_end();
    while (switch_xing >= xing || drain_m) begin
      tick();
    end
  endtask

  task automatic wait_idle_banks(input string where);
    while (switch_xing >= xing || drain_m) begin
      tick();
    end
    wait_copy_done(where);
  endtask

  // Write a random configuration into the shadow
  task automatic write_random_config(input int count);
    int layer;
    logic [13:0] offset;
    for (int index = 0; index < count; index++) begin
      layer  = $urandom_range(L - 1, 0);
      offset = 14'(layer * 64 + $urandom_range(MASK_BYTES - 1, 0));
      bus_write({2'b00, offset}, 8'($urandom()));
      offset = 14'(16'h0200 + 2 * (layer * 64 + $urandom_range(NS - 1, 0)));
      bus_write({2'b00, offset}, 8'($urandom()));
      bus_write({2'b00, offset + 14'd1}, 8'($urandom()));
    end
    for (int index = 0; index < L; index++) begin
      bus_write(16'h0600 + 16'(index), 8'($urandom()));
    end
    for (int index = 0; index < NUM_SMALL; index++) begin
      bus_write(16'h0610 + 16'(index), 8'($urandom()));
    end
    for (int entry = 0; entry < 4; entry++) begin
      offset = 14'(16'h1000 + 16 * $urandom_range(MASKS - 1, 0));
      for (int index = 0; index < 15; index++) begin
        bus_write({2'b00, offset + 14'(index)}, 8'($urandom()));
      end
    end
  endtask

  // Read back a sample of both banks over the bus
  task automatic read_back_sample(input int count, input bit with_wide);
    logic [15:0] addr;
    logic [13:0] offset;
    int kind;
    for (int index = 0; index < count; index++) begin
      addr[14] = 1'($urandom_range(1, 0));
      kind = with_wide ? $urandom_range(4, 0) : $urandom_range(3, 2);
      case (kind)
        0: offset = 14'($urandom_range(L - 1, 0) * 64 + $urandom_range(MASK_BYTES - 1, 0));
        1: offset = 14'(16'h0200 + 2 * ($urandom_range(L - 1, 0) * 64 + $urandom_range(NS - 1, 0)));
        2: offset = 14'(16'h0600 + $urandom_range(L - 1, 0));
        3: offset = 14'(16'h0610 + $urandom_range(NUM_SMALL - 1, 0));
        default: offset = 14'(16'h1000 + 16 * $urandom_range(MASKS - 1, 0));
      endcase
      addr = {1'b0, addr[14], offset};
      bus_check(addr);
      if (offset >= 14'h0200 && offset < 14'h0600) begin
        bus_check(addr + 16'd1);
      end else if (offset >= 14'h1000) begin
        for (int byte_index = 1; byte_index < 16; byte_index++) begin
          bus_check(addr + 16'(byte_index));
        end
      end
    end
  endtask

  // Protection tests

  localparam MASK_WORDS = 2 * L * MASK_WORDS_PER_LAYER;
  localparam OFFSET_WORDS = 2 * L * NS;
  localparam COEF_WORDS = 2 * MASKS;
  localparam COEF_PASS = (COEF_WORDS * XING + 4) / 5;
  localparam SCRUB_PASS_MAX = (OFFSET_WORDS > COEF_PASS) ? OFFSET_WORDS : COEF_PASS;
  localparam SCRUB_PASS_MARGIN = 32;
  localparam NUM_FLIPS = 16;

  // Words injected with errors
  int single_mask[$];
  int single_offset[$];
  int single_coef[$];
  int double_mask[$];
  int double_offset[$];
  int double_coef[$];
  logic [COEF_CODE_W-1:0] double_code[$];

  always @(posedge clk) begin
    if (!rst) begin
      corrected_seen <= corrected_seen + int'(ecc_corrected);
      uncorrectable_seen <= uncorrectable_seen + int'(ecc_uncorrectable);
      mismatch_seen <= mismatch_seen + int'(vote_mismatch_count);
    end
  end

  // Flip bits of stored codewords, as an upset would
  task automatic flip_mask(input int word, input int bit_index);
    logic [MASK_CODE_W-1:0] code;
    code = mask_stored(word);
    code[bit_index] = !code[bit_index];
    mask_deposit(word, code);
  endtask

  task automatic flip_offset(input int word, input int bit_index);
    logic [OFFSET_CODE_W-1:0] code;
    code = dut.u_tables.offset_mem[word];
    code[bit_index] = !code[bit_index];
    dut.u_tables.offset_mem[word] = code;
  endtask

  task automatic flip_coef(input int word, input int bit_index);
    logic [COEF_CODE_W-1:0] code;
    code = dut.u_coef.u_coef_ram.mem[word];
    code[bit_index] = !code[bit_index];
    dut.u_coef.u_coef_ram.mem[word] = code;
  endtask

  // Pick a word of one bank that no earlier injection used
  function automatic int pick_word(input int bank, input int bank_words, ref int used[$]);
    int word;
    do begin
      word = bank * bank_words + $urandom_range(bank_words - 1, 0);
    end while (word inside {used});
    return word;
  endfunction

  // Register address of a table word, live or shadow by its bank
  function automatic logic [15:0] bank_addr(input int bank, input int offset);
    return {1'b0, bank == int'(live_m), 14'(offset)};
  endfunction

  // A mask word covers 64 strips, the register bytes 8w to 8w + 7 of its layer
  function automatic int mask_offset(input int word);
    return (word / MASK_WORDS_PER_LAYER % L) * 64 + (word % MASK_WORDS_PER_LAYER) / 2 * 8;
  endfunction

  function automatic int offset_offset(input int word);
    return 'h0200 + 2 * ((word / NS % L) * 64 + word % NS);
  endfunction

  function automatic int coef_offset(input int word);
    return 'h1000 + 16 * (word % MASKS);
  endfunction

  // Read a word on the datapath port and over the bus
  task automatic read_mask_word(input int word, input bit with_bus);
    force_mask_word[0] = word;
    idle(2);
    force_mask_word[0] = -1;
    if (with_bus) begin
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        bus_check(bank_addr(word / (MASK_WORDS / 2), mask_offset(word) + byte_index));
      end
    end
  endtask

  task automatic read_coef_word(input int word, input bit with_bus);
    force_coef_word = word;
    idle(XING);
    force_coef_word = -1;
    if (with_bus) begin
      for (int byte_index = 0; byte_index < 15; byte_index++) begin
        bus_check(bank_addr(word / MASKS, coef_offset(word) + byte_index));
      end
    end
  endtask

  // Classify a stored word with the code model
  function automatic int offset_state(input int word);
    return classify(MaxCodeW'(offsets[word*OFFSET_CODE_W+:OFFSET_CODE_W]), OFFSET_W, OffsetCheckW);
  endfunction

  // Single errors in every table of both banks
  task automatic test_single_errors(input int per_table);
    int corrected_before;
    int word;
    $display("config: single errors, %0d words per table and bank", per_table);
    bus_write(`MSF_REG_SCRUB, 8'd0);
    idle(4);
    corrected_before = corrected_seen;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < per_table; index++) begin
        word = pick_word(bank, MASK_WORDS / 2, single_mask);
        single_mask.push_back(word);
        flip_mask(word, $urandom_range(MASK_CODE_W - 1, 0));
        word = pick_word(bank, OFFSET_WORDS / 2, single_offset);
        single_offset.push_back(word);
        flip_offset(word, $urandom_range(OFFSET_CODE_W - 1, 0));
        word = pick_word(bank, COEF_WORDS / 2, single_coef);
        single_coef.push_back(word);
        flip_coef(word, $urandom_range(COEF_CODE_W - 1, 0));
      end
    end

    // Corrected on every read while the scrub is off
    foreach (single_mask[index]) read_mask_word(single_mask[index], index < 2);
    foreach (single_coef[index]) read_coef_word(single_coef[index], index < 2);
    foreach (single_offset[index]) begin
      if (offset_state(single_offset[index]) != 1) begin
        fail($sformatf("offset word %0d does not hold a single error", single_offset[index]));
      end
      if (index < 2) begin
        bus_check(bank_addr(
                  single_offset[index] / (OFFSET_WORDS / 2), offset_offset(single_offset[index])));
        bus_check(bank_addr(
                  single_offset[index] / (OFFSET_WORDS / 2), offset_offset(single_offset[index]) + 1
                  ));
      end
    end
    if (corrected_seen != corrected_before) begin
      fail("words corrected while the scrub is off");
    end

    // Scrubbed within one pass and counted once each
    $display("config: scrub pass of at most %0d cycles", SCRUB_PASS_MAX);
    bus_write(`MSF_REG_SCRUB, 8'd1);
    idle(SCRUB_PASS_MAX + SCRUB_PASS_MARGIN);
    if (corrected_seen - corrected_before != 6 * per_table) begin
      fail($sformatf(
           "ECC_CORRECTED counted %0d words, expected %0d",
           corrected_seen - corrected_before,
           6 * per_table
           ));
    end
    $display("config: %0d words corrected by the scrub", corrected_seen - corrected_before);
    check_tables("after the scrub of single errors");
    single_mask.delete();
    single_offset.delete();
    single_coef.delete();
  endtask

  // Double errors in both banks, flagged on read and left by the scrub
  task automatic test_double_errors();
    int corrected_before;
    int uncorrectable_before;
    int first;
    int second;
    int bank;
    int word;
    $display("config: double errors");
    bus_write(`MSF_REG_SCRUB, 8'd0);
    idle(4);
    corrected_before = corrected_seen;
    uncorrectable_before = uncorrectable_seen;
    for (int index = 0; index < 2; index++) begin
      bank   = index == 0 ? int'(!live_m) : int'(live_m);
      first  = $urandom_range(MASK_CODE_W - 1, 0);
      second = (first + $urandom_range(MASK_CODE_W - 1, 1)) % MASK_CODE_W;
      word   = pick_word(bank, MASK_WORDS / 2, double_mask);
      double_mask.push_back(word);
      flip_mask(word, first);
      flip_mask(word, second);
      bad_mask_word[word] = 1'b1;
      first = $urandom_range(COEF_CODE_W - 1, 0);
      second = (first + $urandom_range(COEF_CODE_W - 1, 1)) % COEF_CODE_W;
      word = pick_word(bank, COEF_WORDS / 2, double_coef);
      double_coef.push_back(word);
      flip_coef(word, first);
      flip_coef(word, second);
      double_code.push_back(dut.u_coef.u_coef_ram.mem[word]);
      bad_coef_word[word] = 1'b1;
    end
    first  = $urandom_range(OFFSET_CODE_W - 1, 0);
    second = (first + $urandom_range(OFFSET_CODE_W - 1, 1)) % OFFSET_CODE_W;
    word   = pick_word(int'(!live_m), OFFSET_WORDS / 2, double_offset);
    double_offset.push_back(word);
    flip_offset(word, first);
    flip_offset(word, second);

    // Flagged on every datapath read
    foreach (double_mask[index]) read_mask_word(double_mask[index], 1'b0);
    foreach (double_coef[index]) read_coef_word(double_coef[index], 1'b0);
    if (offset_state(double_offset[0]) != 2) begin
      fail("offset word does not hold a double error");
    end

    // Counted on every scrub pass and left as they are
    bus_write(`MSF_REG_SCRUB, 8'd1);
    idle(SCRUB_PASS_MAX + SCRUB_PASS_MARGIN);
    if (uncorrectable_seen - uncorrectable_before < 5 || corrected_seen != corrected_before) begin
      fail($sformatf(
           "scrub counted %0d double and %0d single errors, expected at least 5 and 0",
           uncorrectable_seen - uncorrectable_before,
           corrected_seen - corrected_before
           ));
    end
    $display("config: %0d double errors counted by the scrub",
             uncorrectable_seen - uncorrectable_before);
    foreach (double_coef[index]) begin
      if (dut.u_coef.u_coef_ram.mem[double_coef[index]] !== double_code[index]) begin
        fail($sformatf("scrub rewrote coefficient word %0d with a double error", double_coef[index]
             ));
      end
    end
    if (offset_state(
            double_offset[0]
        ) != 2 || classify(
            MaxCodeW'(mask_stored(double_mask[0])), MaskDataW, MaskCheckW
        ) != 2) begin
      fail("scrub rewrote a word with a double error");
    end

    // Rewrite every byte of the shadow words, deposit the live words
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      model_byte_rewrite(mask_offset(double_mask[0]) + byte_index);
    end
    for (int byte_index = 0; byte_index < 2; byte_index++) begin
      model_byte_rewrite(offset_offset(double_offset[0]) + byte_index);
    end
    for (int byte_index = 0; byte_index < 15; byte_index++) begin
      model_byte_rewrite(coef_offset(double_coef[0]) + byte_index);
    end
    // Expect clean reads from the cycle of the deposit on
    bad_mask_word.delete();
    bad_coef_word.delete();
    word = double_mask[1];
    mask_deposit(word, mask_code_m(
                 int'(live_m), word / MASK_WORDS_PER_LAYER % L, word % MASK_WORDS_PER_LAYER));
    dut.u_coef.u_coef_ram.mem[double_coef[1]] = coef_code_m(int'(live_m), double_coef[1] % MASKS);
    idle(2);
    double_mask.delete();
    double_offset.delete();
    double_coef.delete();
    double_code.delete();
    check_tables("after the double errors were rewritten");
  endtask

  // Double errors found by the mask and offset scrubs in one cycle. Every mask
  // word holds one, so the read of the single bad offset word meets a bad mask
  // read whatever the scrub order, and each read counts once.
  task automatic test_double_errors_meet();
    logic [MASK_CODE_W-1:0] mask_saved[MASK_WORDS];
    logic [OFFSET_CODE_W-1:0] offset_saved;
    int used[$];
    int offset_word;
    int first;
    int uncorrectable_before;
    $display("config: double errors met by the mask and offset scrubs");
    bus_write(`MSF_REG_SCRUB, 8'd0);
    idle(4);
    for (int word = 0; word < MASK_WORDS; word++) begin
      mask_saved[word] = mask_stored(word);
      first = $urandom_range(MASK_CODE_W - 1, 0);
      flip_mask(word, first);
      flip_mask(word, (first + $urandom_range(MASK_CODE_W - 1, 1)) % MASK_CODE_W);
      bad_mask_word[word] = 1'b1;
    end
    offset_word = pick_word(int'(!live_m), OFFSET_WORDS / 2, used);
    offset_saved = dut.u_tables.offset_mem[offset_word];
    first = $urandom_range(OFFSET_CODE_W - 1, 0);
    flip_offset(offset_word, first);
    flip_offset(offset_word, (first + $urandom_range(OFFSET_CODE_W - 1, 1)) % OFFSET_CODE_W);

    // Scrub for one offset pass, which reads every mask word several times
    uncorrectable_before = uncorrectable_seen;
    bus_write(`MSF_REG_SCRUB, 8'd1);
    idle(OFFSET_WORDS - 1);
    bus_write(`MSF_REG_SCRUB, 8'd0);
    idle(8);
    if (uncorrectable_seen - uncorrectable_before != OFFSET_WORDS + 1) begin
      fail($sformatf(
           "ECC_UNCORRECTABLE counted %0d scrub reads, expected %0d",
           uncorrectable_seen - uncorrectable_before,
           OFFSET_WORDS + 1
           ));
    end
    $display("config: %0d double errors counted in %0d scrub cycles",
             uncorrectable_seen - uncorrectable_before, OFFSET_WORDS);

    // Put the words back
    for (int word = 0; word < MASK_WORDS; word++) begin
      mask_deposit(word, mask_saved[word]);
    end
    dut.u_tables.offset_mem[offset_word] = offset_saved;
    bad_mask_word.delete();
    bus_write(`MSF_REG_SCRUB, 8'd1);
    idle(2);
    check_tables("after the double errors met by two scrubs");
  endtask

  // Write a shadow byte with the value the model holds
  task automatic model_byte_rewrite(input int offset);
    int kind;
    int byte_index;
    logic [COEF_W-1:0] value;
    bank_read(!live_m, offset, kind, byte_index, value);
    bus_write({2'b00, 14'(offset)}, value[byte_index*8+:8]);
  endtask

  // Single upsets in copies of voted registers
  task automatic test_voted_upsets(input int count);
    int mismatch_before;
    int choice;
    $display("config: %0d upsets in voted registers", count);
    mismatch_before = mismatch_seen;
    for (int index = 0; index < count; index++) begin
      choice = $urandom_range(7, 0);
      case (choice)
        0: dut.u_registers.u_threshold.u_copy_b.value_reg[$urandom_range(7, 0)] ^= 1'b1;
        1: dut.u_epoch_control.u_xing_table.u_copy_a.value_reg[$urandom_range(95, 0)] ^= 1'b1;
        2: dut.u_epoch_control.u_epoch.u_copy_c.value_reg[$urandom_range(21, 0)] ^= 1'b1;
        3: dut.u_tables.u_offset_scrub_ptr.u_copy_a.value_reg[0] ^= 1'b1;
        4: dut.u_coef.u_scrub.u_copy_b.value_reg[$urandom_range(2*L+4, 0)] ^= 1'b1;
        5: dut.u_registers.u_orbit_length.u_copy_c.value_reg[$urandom_range(11, 0)] ^= 1'b1;
        6: dut.u_register_read.u_capture.u_copy_a.value_reg[$urandom_range(COEF_W-1, 0)] ^= 1'b1;
        default: dut.u_registers.u_z_pos.u_copy_b.value_reg[$urandom_range(2*L*8-1, 0)] ^= 1'b1;
      endcase
      idle($urandom_range(12, 3));
    end
    if (mismatch_seen - mismatch_before != count) begin
      fail($sformatf(
           "%0d voting corrections counted, expected %0d", mismatch_seen - mismatch_before, count));
    end
  endtask

  // Check the apply counts against the model
  int seen_accepted = 0;
  int seen_refused = 0;

  always @(posedge clk) begin
    if (!rst) begin
      seen_accepted <= seen_accepted + int'(apply_accepted_valid);
      seen_refused  <= seen_refused + int'(apply_refused_valid);
    end
  end

  // Test cases

  int seed;
  int apply_xing;
  int boundary;
  logic [7:0] data;
  logic [7:0] value_a;
  logic [7:0] value_b;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("config: seed %0d, %0d layers, %0d strips, %0d ports, %0d slopes", seed, L,
             NUM_STRIPS, NUM_PORTS, NS);

    // Reset and initialization
    model_reset();
    cyc   = 0;
    phase = 0;
    xing  = 0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    drive_background();
    $display("config: initialization");
    bus_check(`MSF_REG_STATUS);
    wait_until(INIT_XINGS, 0);
    bus_check(`MSF_REG_ID);
    bus_check(`MSF_REG_ID + 16'd1);
    bus_check(`MSF_REG_BUILD);
    bus_check(`MSF_REG_ORBIT_LENGTH);
    bus_check(`MSF_REG_ORBIT_LENGTH + 16'd1);
    bus_check(`MSF_REG_STATUS);
    bus_check(`MSF_REG_EPOCH);
    bus_check(`MSF_REG_COUNTER_BASE + 16'd2 * `MSF_CNT_APPLIES);
    bus_check(`MSF_REG_COUNTER_BASE + 16'd2 * `MSF_CNT_APPLIES + 16'd1);
    check_tables("end of initialization");

    // Read every counter and the addresses past the last one
    for (int counter = 0; counter <= NUM_COUNTERS; counter++) begin
      bus_check(`MSF_REG_COUNTER_BASE + 16'(2 * counter));
      bus_check(`MSF_REG_COUNTER_BASE + 16'(2 * counter + 1));
    end

    // Load a configuration into the shadow
    $display("config: random configuration into the shadow");
    write_random_config(48);
    read_back_sample(40, 1'b1);
    check_tables("shadow loaded");

    // Apply with six crossings in flight, then a write just before S
    $display("config: apply with crossings in flight, write just before S");
    wait_until(xing + 1, 3);
    apply_xing = xing;
    send_apply();
    boundary = apply_xing + 2;
    value_a  = 8'($urandom_range(15, 1));
    wait_until(boundary - 1, LAST_PHASE - 1);
    bus_write(`MSF_REG_THRESHOLD, value_a);
    wait_until(boundary, 2);
    bus_check(`MSF_REG_STATUS);
    bus_check(`MSF_REG_EPOCH);
    bus_check(16'h4000 | `MSF_REG_THRESHOLD);
    if (threshold[live_m*4+:4] !== value_a[3:0]) begin
      fail("write committed before S is not in the new epoch");
    end

    // Second apply before the drain completes
    $display("config: second apply during the drain");
    wait_until(boundary + 3, 5);
    send_apply();
    bus_check(`MSF_REG_STATUS);
    bus_check(`MSF_REG_STATUS);

    // Shadow write during the drain
    $display("config: shadow write during the drain");
    wait_until(boundary + 6, 1);
    bus_write(`MSF_REG_ROAD_WIDTH, 8'($urandom()));
    bus_check(`MSF_REG_ROAD_WIDTH);
    bus_check(16'h4000 | `MSF_REG_ROAD_WIDTH);
    read_back_sample(3, 1'b0);
    wait_until(boundary + DRAIN_XINGS - 1, LAST_PHASE - 6);
    bus_check(`MSF_REG_STATUS);
    wait_until(boundary + DRAIN_XINGS, 0);
    bus_check(`MSF_REG_STATUS);
    wait_copy_done("first apply");
    check_tables("after the first copy");
    read_back_sample(20, 1'b1);

    // Applies in consecutive crossings, and a write just after S
    $display("config: applies in consecutive crossings, write just after S");
    write_random_config(8);
    wait_until(xing + 1, LAST_PHASE);
    apply_xing = xing;
    send_apply();
    boundary = apply_xing + 2;
    send_apply();
    value_b = 8'($urandom());
    wait_until(boundary - 1, LAST_PHASE);
    bus_write(`MSF_REG_QUAL_CHI2, value_b);
    wait_until(boundary, 3);
    if (qual_chi2[live_m*8+:8] === value_b && small_m[live_m][SMALL_CHI2] !== value_b) begin
      fail("write committed in S reached the new epoch");
    end
    wait_idle_banks("consecutive applies");
    bus_check(`MSF_REG_QUAL_CHI2);
    bus_check(16'h4000 | `MSF_REG_QUAL_CHI2);
    check_tables("after the consecutive applies");

    // Two partial updates, each followed by an apply
    $display("config: two partial updates");
    write_random_config(2);
    value_a = 8'($urandom_range(15, 1));
    bus_write(`MSF_REG_THRESHOLD, value_a);
    wait_until(xing + 1, 0);
    send_apply();
    wait_idle_banks("first partial update");
    value_b = 8'($urandom());
    bus_write(`MSF_REG_ROAD_WIDTH, value_b);
    wait_until(xing + 1, 4);
    send_apply();

    // Shadow write during the copy
    wait_drain_end();
    idle(3);
    $display("config: shadow write during the copy");
    if (copy_state(cyc) != COPY_YES) begin
      fail("copy not running for the write during the copy");
    end
    bus_write(`MSF_REG_MIN_LAYERS, 8'($urandom()));
    wait_copy_done("second partial update");
    if (threshold[live_m*4+:4] !== value_a[3:0] || road_width[live_m*8+:8] !== value_b) begin
      fail("second epoch lost a partial update");
    end
    bus_check(`MSF_REG_MIN_LAYERS);
    bus_check(16'h4000 | `MSF_REG_MIN_LAYERS);
    check_tables("after two partial updates");

    // Apply, resync during the drain, then an accepted apply
    $display("config: resync during the drain");
    write_random_config(4);
    wait_until(xing + 1, 2);
    apply_xing = xing;
    send_apply();
    boundary = apply_xing + 2;
    wait_until(boundary + 1, 6);
    send_resync();
    wait_until(boundary + 3, 1);
    bus_check(`MSF_REG_STATUS);
    wait_copy_done("resync");
    $display("config: copy after the resync seen ended in crossing S + %0d", xing - boundary);
    write_random_config(2);
    send_apply();
    wait_idle_banks("apply after the resync");
    check_tables("after the resync");

    // Unused strip-mask addresses
    $display("config: writes to unused strip-mask addresses");
    for (int layer = 0; layer < 8; layer++) begin
      for (int index = 0; index < 64; index += 7) begin
        if (layer >= L || index >= MASK_BYTES) begin
          bus_write(16'(layer * 64 + index), 8'($urandom_range(255, 1)));
        end
      end
    end
    for (int layer = 0; layer < 8; layer++) begin
      for (int index = 0; index < 64; index += 7) begin
        if (layer >= L || index >= MASK_BYTES) begin
          bus_check(16'(layer * 64 + index));
        end
      end
    end
    check_tables("after writes to unused strip-mask addresses");

    // Protection of the tables and the voted registers
    test_single_errors(3);
    test_double_errors();
    test_double_errors_meet();
    test_voted_upsets(NUM_FLIPS);
    $display("config: apply with the scrub running");
    write_random_config(2);
    wait_until(xing + 1, 1);
    send_apply();
    wait_idle_banks("apply with the scrub running");
    check_tables("after the apply with the scrub running");

    // Staged global registers
    $display("config: orbit length and crossing-reset value");
    bus_write(`MSF_REG_ORBIT_LENGTH, 8'd16);
    bus_write(`MSF_REG_ORBIT_LENGTH + 16'd1, 8'd0);
    bus_check(`MSF_REG_STATUS);
    bus_write(`MSF_REG_ORBIT_LENGTH, 8'd0);
    idle(2);
    if (orbit_length !== 12'd16) begin
      fail("orbit length changed on its low byte");
    end
    bus_write(`MSF_REG_ORBIT_LENGTH + 16'd1, 8'd1);
    bus_check(`MSF_REG_STATUS);
    bus_check(`MSF_REG_ORBIT_LENGTH);
    bus_check(`MSF_REG_ORBIT_LENGTH + 16'd1);
    bus_write(`MSF_REG_ORBIT_LENGTH, 8'd15);
    bus_write(`MSF_REG_ORBIT_LENGTH + 16'd1, 8'd0);
    idle(2);
    if (orbit_length !== 12'd256) begin
      fail("orbit length below 16 was taken");
    end
    bus_check(`MSF_REG_STATUS);
    bus_check(`MSF_REG_STATUS);
    bus_write(`MSF_REG_BCR_VALUE, 8'h34);
    idle(2);
    bus_write(`MSF_REG_BCR_VALUE + 16'd1, 8'h02);
    bus_check(`MSF_REG_BCR_VALUE);
    bus_check(`MSF_REG_BCR_VALUE + 16'd1);
    bus_write(`MSF_REG_CAL_DELAY, 8'd7);
    bus_write(`MSF_REG_WATCHDOG, 8'd9);
    bus_write(`MSF_REG_SCRUB, 8'd0);
    bus_check(`MSF_REG_EPOCH);
    idle(20);

    // Reset during a drain, then a read in the first cycle after it
    $display("config: reset during the drain");
    write_random_config(2);
    wait_until(xing + 1, 1);
    send_apply();
    wait_until(xing + 4, 3);
    rst = 1'b1;
    xing_start = 1'b0;
    init_busy = 1'b1;
    apply_load = 1'b0;
    resync_load = 1'b0;
    coef_rd_valid = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    cyc = 0;
    rst = 1'b0;
    drive_background();
    bus_check(`MSF_REG_STATUS);
    wait_until(INIT_XINGS, 0);
    bus_check(`MSF_REG_STATUS);
    bus_check(`MSF_REG_EPOCH);
    bus_check(`MSF_REG_ORBIT_LENGTH);
    check_tables("after a reset during the drain");
    write_random_config(2);
    wait_until(xing + 1, 0);
    send_apply();
    wait_idle_banks("apply after the reset");
    check_tables("after the apply following the reset");

    // Summary
    if (seen_accepted != accepted_count || seen_refused != refused_count) begin
      fail($sformatf(
           "apply pulses %0d/%0d, expected %0d/%0d",
           seen_accepted,
           seen_refused,
           accepted_count,
           refused_count
           ));
    end
    if (mismatch_seen != NUM_FLIPS) begin
      fail($sformatf(
           "%0d voting corrections in the whole run, expected %0d", mismatch_seen, NUM_FLIPS));
    end
    $display("config: %0d applies accepted, %0d refused, epoch %0d, %0d cycles", accepted_count,
             refused_count, epoch_m, cyc);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1, "config: %0d errors", errors);
    end
  end

endmodule
