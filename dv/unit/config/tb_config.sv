// Configuration unit testbench

`include "msf_defs.vh"

module tb_config #(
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
  localparam L = NUM_LAYERS;
  localparam NS = NUM_SLOPES;
  localparam MASKS = 1 << L;
  localparam MASK_BYTES = NUM_STRIPS / 8;
  localparam MASK_WORDS_PER_LAYER = NUM_STRIPS / 32;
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
  logic [NUM_PORTS-1:0] mask_rd_bit;
  logic [2*L*NS*OFFSET_W-1:0] offsets;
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
  logic [11:0] orbit_length;
  logic [11:0] bcr_value;
  logic [7:0] cal_delay;
  logic [7:0] watchdog_margin;
  logic scrub_enable;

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
      .mask_rd_bit(mask_rd_bit),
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
      .orbit_length(orbit_length),
      .bcr_value(bcr_value),
      .cal_delay(cal_delay),
      .watchdog_margin(watchdog_margin),
      .scrub_enable(scrub_enable)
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
  logic [NUM_PORTS-1:0] exp_mask_bit;
  logic [NUM_PORTS-1:0] mask_check;
  logic [COEF_W-1:0] exp_coef;
  bit coef_check;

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
  task automatic model_copy();
    bit from;
    from = live_m;
    for (int layer = 0; layer < L; layer++) begin
      for (int strip = 0; strip < NUM_STRIPS; strip++) begin
        mask_m[!from][layer][strip] = mask_m[from][layer][strip];
      end
      for (int slope = 0; slope < NS; slope++) begin
        offset_m[!from][layer][slope] = offset_m[from][layer][slope];
      end
      z_m[!from][layer] = z_m[from][layer];
    end
    for (int index = 0; index < NUM_SMALL; index++) begin
      small_m[!from][index] = small_m[from][index];
    end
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
      mask_check[port] = !rst && xing >= INIT_XINGS;
      exp_mask_bit[port] = mask_m[mask_rd_bank[port]][mask_rd_layer[port*LAYER_W+:LAYER_W]]
                                 [mask_rd_strip[port*STRIP_W+:STRIP_W]];
    end
    coef_check = coef_rd_valid;
    exp_coef   = coef_m[coef_rd_bank][coef_rd_mask];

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
      if (mask_check[port] && mask_rd_bit[port] !== exp_mask_bit[port]) begin
        fail($sformatf(
             "mask port %0d bit %b, expected %b", port, mask_rd_bit[port], exp_mask_bit[port]));
      end
    end
    if (coef_check && coef_rd_data !== exp_coef) begin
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

  // Compare every table of both banks
  task automatic check_tables(input string where);
    int errors_before;
    logic [31:0] word;
    errors_before = errors;
    if (copy_m || drain_m || posted_addr.size() > 0) begin
      fail({"tables compared while the banks are busy at ", where});
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < L; layer++) begin
        for (int word_index = 0; word_index < MASK_WORDS_PER_LAYER; word_index++) begin
          word = dut.mask_mem[(bank*L+layer)*MASK_WORDS_PER_LAYER+word_index];
          for (int bit_index = 0; bit_index < 32; bit_index++) begin
            if (word[bit_index] !== mask_m[bank][layer][word_index*32+bit_index]) begin
              fail($sformatf(
                   "%s: mask bank %0d layer %0d strip %0d",
                   where,
                   bank,
                   layer,
                   word_index * 32 + bit_index
                   ));
            end
          end
        end
        for (int slope = 0; slope < NS; slope++) begin
          if (offsets[((bank*L+layer)*NS+slope)*OFFSET_W+:OFFSET_W] !== offset_m[bank][layer][slope]) begin
            fail($sformatf("%s: offset bank %0d layer %0d slope %0d", where, bank, layer, slope));
          end
        end
        if (z_pos[(bank*L+layer)*8+:8] !== z_m[bank][layer]) begin
          fail($sformatf("%s: z bank %0d layer %0d", where, bank, layer));
        end
      end
      for (int mask = 0; mask < MASKS; mask++) begin
        if (dut.u_coef_ram.mem[bank*MASKS+mask] !== coef_m[bank][mask]) begin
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

    // Read a mask bit on every port in every cycle
    for (int port = 0; port < NUM_PORTS; port++) begin
      lateness  = $urandom_range(MAX_LATENESS, 0);
      read_xing = xing - lateness;
      if (read_xing < last_resync_xing) begin
        read_xing = last_resync_xing;
      end
      mask_rd_bank[port] = bank_of_xing.exists(read_xing) ? bank_of_xing[read_xing] : live_m;
      mask_rd_layer[port*LAYER_W+:LAYER_W] = LAYER_W'($urandom_range(L - 1, 0));
      mask_rd_strip[port*STRIP_W+:STRIP_W] = STRIP_W'($urandom_range(NUM_STRIPS - 1, 0));
    end

    // Read coefficients in four cycles of every crossing
    read_xing = xing - FIT_DELAY;
    coef_rd_valid = xing >= INIT_XINGS && phase >= 5 && read_xing >= last_resync_xing;
    coef_rd_bank = bank_of_xing.exists(read_xing) ? bank_of_xing[read_xing] : 1'b0;
    coef_rd_mask = L'($urandom());
  endtask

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

  task automatic bus_read(input logic [15:0] addr, output logic [7:0] data);
    int waited;
    reg_rd_valid = 1'b1;
    reg_addr = addr;
    rd_active = 1'b1;
    rd_addr = addr;
    rd_decode_cyc = cyc + 2;
    rd_expect_set = 1'b0;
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
