// Hit intake port

`include "msf_defs.vh"

module msf_intake_port #(
    parameter NUM_LAYERS = 8,
    parameter NUM_STRIPS = 512,
    parameter PORT_INDEX = 0,
    parameter XING_TABLE = 16,
    parameter LAYER_W = $clog2(NUM_LAYERS),
    parameter STRIP_W = $clog2(NUM_STRIPS),
    parameter CENT_W = STRIP_W + 3,
    parameter ENTRY_W = CENT_W + 12
) (
    input                                          clk,
    input                                          rst,
    input                                          resync_load,
    input                                          s_hit_valid,
    output                                         s_hit_ready,
    input                                          s_hit_layer,
    input  [                          STRIP_W-1:0] s_hit_strip,
    input  [                      `MSF_BCID_W-1:0] s_hit_bcid,
    input  [                       `MSF_BCR_W-1:0] s_hit_bcr,
    input  [                     `MSF_PHASE_W-1:0] phase,
    input                                          xing_start,
    input  [                       `MSF_SEQ_W-1:0] seq,
    input                                          init_busy,
    input  [                       `MSF_SEQ_W-1:0] first_live,
    input  [`MSF_HIST_DEPTH*`MSF_HIST_ENTRY_W-1:0] history,
    input  [                       XING_TABLE-1:0] xing_bank,
    input  [                    2*`MSF_CFG4_W-1:0] cluster_width,
    output                                         mask_rd_bank,
    output [                          LAYER_W-1:0] mask_rd_layer,
    output [                          STRIP_W-1:0] mask_rd_strip,
    input                                          mask_rd_bit,
    input                                          mask_rd_err,
    output                                         head_valid,
    output [                          ENTRY_W-1:0] head_entry,
    input                                          head_pop,
    output                                         late_valid,
    output [                       `MSF_SEQ_W-1:0] late_seq,
    output                                         oow_valid,
    output                                         table_err_valid,
    output [                       `MSF_SEQ_W-1:0] table_err_seq,
    output [              `MSF_VOTES_INTAKE_W-1:0] vote_mismatch_count
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam CFG4_W = `MSF_CFG4_W;
  localparam HIST_DEPTH = `MSF_HIST_DEPTH;
  localparam HIST_ENTRY_W = `MSF_HIST_ENTRY_W;
  localparam HIST_VALID_BIT = HIST_ENTRY_W - 1;
  localparam PAIR_W = `MSF_BCR_W + `MSF_BCID_W;
  localparam MAX_LATENESS = `MSF_MAX_LATENESS;
  localparam LATE_INDEX = MAX_LATENESS + 1;
  localparam XING_TABLE_W = $clog2(XING_TABLE);
  localparam PORT_LAYERS = 2;
  localparam CLOSE_XINGS = `MSF_CYC_CLOSE / `MSF_XING_CYCLES;
  localparam [SEQ_W-1:0] CLOSE_DISTANCE = CLOSE_XINGS;
  localparam FIFO_DEPTH = `MSF_FIFO_DEPTH;
  localparam NUM_VOTED = 3 + 3 + PORT_LAYERS + 3 + 1;
  localparam VOTES_W = `MSF_VOTES_INTAKE_W;
  localparam PTR_W = `MSF_FIFO_PTR_W;
  localparam ESTIMATE_W = PTR_W + 2;
  localparam QUEUE_WRITES = 3;
  localparam WRITE_COUNT_W = 2;
  localparam CANDIDATES = PORT_LAYERS + 2;
  localparam SLOT_COUNT_W = 3;
  localparam [LAYER_W-1:0] PORT_BASE = PORT_INDEX * PORT_LAYERS;

  // Keep room for one more hit and two markers. A port can wait up to 14
  // cycles with a marker at its head and another pending in the merge, and a
  // second marker can arrive in that time.
  localparam MARKER_RESERVE = 2;
  localparam [ESTIMATE_W-1:0] READY_LIMIT = FIFO_DEPTH - 1 - MARKER_RESERVE;

  // Transfer stage
  wire                                  ready_reg;
  reg                                   ready_next;
  wire                                  transfer;

  // Capture stage
  reg                                   capture_valid_reg;
  wire                                  capture_discard_reg;
  wire                                  capture_close_reg;
  wire                                  capture_live_reg;
  wire    [                  SEQ_W-1:0] capture_close_seq_reg;
  reg                                   capture_layer_reg;
  reg     [                STRIP_W-1:0] capture_strip_reg;
  wire    [                  SEQ_W-1:0] capture_seq_reg;
  wire    [             HIST_DEPTH-1:0] capture_match_reg;

  // Match results
  reg     [             HIST_DEPTH-1:0] pair_match;
  reg     [             HIST_DEPTH-1:0] latest_match;
  reg     [       HIST_DEPTH*SEQ_W-1:0] candidate_seq;
  reg     [             HIST_DEPTH-1:0] candidate_bank;
  reg     [           HIST_ENTRY_W-1:0] history_entry;
  reg     [           XING_TABLE_W-1:0] bank_index;
  reg                                   match_found;
  reg     [                  SEQ_W-1:0] select_seq;
  reg                                   select_bank;
  wire                                  accept;
  wire                                  late;
  integer                               age;
  integer                               lateness;
  integer                               choice;

  // Mask request stage
  reg                                   request_valid_reg;
  wire                                  request_close_reg;
  wire                                  request_marker_reg;
  wire    [                  SEQ_W-1:0] request_close_seq_reg;
  reg                                   request_layer_reg;
  reg     [                STRIP_W-1:0] request_strip_reg;
  wire    [                  SEQ_W-1:0] request_seq_reg;
  wire                                  request_bank_reg;
  reg                                   late_valid_reg;
  reg     [                  SEQ_W-1:0] late_seq_reg;
  reg                                   oow_valid_reg;
  reg                                   table_err_valid_reg;
  reg     [                  SEQ_W-1:0] table_err_seq_reg;

  // Cluster stage
  reg                                   build_valid_reg;
  wire                                  build_close_reg;
  wire                                  build_marker_reg;
  wire    [                  SEQ_W-1:0] build_close_seq_reg;
  reg                                   build_layer_reg;
  reg     [                STRIP_W-1:0] build_strip_reg;
  reg     [                STRIP_W-1:0] build_prev_strip_reg;
  reg                                   build_has_prev_reg;
  wire    [                  SEQ_W-1:0] build_seq_reg;
  wire                                  build_bank_reg;
  wire    [            PORT_LAYERS-1:0] open_valid;
  wire    [            PORT_LAYERS-1:0] replace;
  wire    [    PORT_LAYERS*ENTRY_W-1:0] emit_entry;
  wire    [            PORT_LAYERS-1:0] close_emit;
  wire                                  marker_write;
  wire    [                ENTRY_W-1:0] marker_entry;

  // Queue write compaction
  wire    [             CANDIDATES-1:0] write_valid;
  wire    [     CANDIDATES*ENTRY_W-1:0] write_entry;
  reg     [   QUEUE_WRITES*ENTRY_W-1:0] slot_entry;
  reg     [           SLOT_COUNT_W-1:0] slot_count;
  integer                               candidate;
  wire    [                    PTR_W:0] queue_level;

  // Ready lookahead
  wire                                  live_next;
  wire    [             ESTIMATE_W-1:0] fill_estimate;

  // Close path
  wire    [                  SEQ_W-1:0] close_seq_next;
  wire                                  request_drop;
  wire                                  request_close_next;
  wire                                  request_marker_next;
  wire                                  build_close_next;
  wire                                  build_marker_next;

  // Voting
  wire    [                        2:0] close_mismatch;
  wire    [                        2:0] hit_mismatch;
  wire    [            PORT_LAYERS-1:0] open_mismatch;
  wire    [                        2:0] queue_mismatch;
  wire                                  ready_mismatch;
  wire    [                VOTES_W-1:0] mismatch_sum;
  reg     [                VOTES_W-1:0] vote_mismatch_count_reg;

  function [ENTRY_W-1:0] make_entry;
    input marker;
    input [SEQ_W-1:0] entry_seq;
    input bank;
    input layer_bit;
    input [CENT_W-1:0] centroid;
    begin
      make_entry = {^{marker, entry_seq, bank}, marker, entry_seq, bank, layer_bit, centroid};
    end
  endfunction

  // Accept a hit
  assign transfer = s_hit_valid && ready_reg && !rst;

  // Capture the hit with the history of its transfer cycle
  always @(posedge clk) begin
    if (rst) begin
      capture_valid_reg <= 1'b0;
    end else begin
      capture_valid_reg <= transfer;
    end
  end

  // Vote the close, its crossing and the resync along the pipeline. An upset
  // there would write a marker for the wrong crossing with valid entry parity.
  assign close_seq_next = seq - CLOSE_DISTANCE;

  msf_tmr_reg #(
      .WIDTH(3 + SEQ_W)
  ) u_close_capture (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({
        resync_load,
        xing_start && !init_busy,
        history[CLOSE_XINGS*HIST_ENTRY_W+HIST_VALID_BIT],
        close_seq_next
      }),
      .q       ({capture_discard_reg, capture_close_reg, capture_live_reg, capture_close_seq_reg}),
      .mismatch(close_mismatch[0])
  );

  always @(posedge clk) begin
    capture_layer_reg <= s_hit_layer;
    capture_strip_reg <= s_hit_strip;
  end

  // Match the hit against the live history entries of its transfer cycle.
  // Matching ahead of the capture register leaves eight match bits to vote
  // instead of the whole history.
  always @* begin
    for (age = 0; age < HIST_DEPTH; age = age + 1) begin
      history_entry = history[age*HIST_ENTRY_W+:HIST_ENTRY_W];
      pair_match[age] = history_entry[HIST_VALID_BIT] &&
          (history_entry[PAIR_W-1:0] == {s_hit_bcr, s_hit_bcid});
    end
  end

  // Vote the match and its crossing. An upset there would move an accepted
  // hit into another crossing of its window with valid entry parity.
  msf_tmr_reg #(
      .WIDTH(SEQ_W + HIST_DEPTH)
  ) u_hit_capture (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({seq, pair_match}),
      .q       ({capture_seq_reg, capture_match_reg}),
      .mismatch(hit_mismatch[0])
  );

  // Keep the most recent match and look up the bank of each candidate
  always @* begin
    match_found = 1'b0;
    for (lateness = 0; lateness < HIST_DEPTH; lateness = lateness + 1) begin
      latest_match[lateness] = capture_match_reg[lateness] && !match_found;
      match_found = match_found || capture_match_reg[lateness];

      candidate_seq[lateness*SEQ_W+:SEQ_W] = capture_seq_reg - lateness[SEQ_W-1:0];
      bank_index = candidate_seq[lateness*SEQ_W+:XING_TABLE_W];
      candidate_bank[lateness] = xing_bank[bank_index];
    end
  end

  // Select the most recent match
  always @* begin
    select_seq  = {SEQ_W{1'b0}};
    select_bank = 1'b0;
    for (choice = 0; choice <= MAX_LATENESS; choice = choice + 1) begin
      if (latest_match[choice]) begin
        select_seq  = candidate_seq[choice*SEQ_W+:SEQ_W];
        select_bank = candidate_bank[choice];
      end
    end
  end

  // Classify the hit, whose matched entry is always live
  assign accept = |latest_match[MAX_LATENESS:0];
  assign late   = latest_match[LATE_INDEX];

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg  <= 1'b0;
      late_valid_reg     <= 1'b0;
      late_seq_reg       <= {SEQ_W{1'b0}};
      oow_valid_reg      <= 1'b0;
    end else begin
      request_valid_reg  <= capture_valid_reg && accept;
      late_valid_reg     <= capture_valid_reg && late;
      late_seq_reg       <= candidate_seq[LATE_INDEX*SEQ_W+:SEQ_W];
      oow_valid_reg      <= capture_valid_reg && !accept && !late;

      // Hits transferred before the resync are still classified and counted,
      // but an accepted one is removed.
      if (request_drop) begin
        request_valid_reg <= 1'b0;
      end
    end
  end

  assign request_drop = resync_load || capture_discard_reg;
  assign request_close_next = capture_close_reg && !request_drop;
  assign request_marker_next = capture_close_reg && capture_live_reg && !request_drop;

  msf_tmr_reg #(
      .WIDTH(2 + SEQ_W)
  ) u_close_request (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({request_close_next, request_marker_next, capture_close_seq_reg}),
      .q       ({request_close_reg, request_marker_reg, request_close_seq_reg}),
      .mismatch(close_mismatch[1])
  );

  always @(posedge clk) begin
    request_layer_reg <= capture_layer_reg;
    request_strip_reg <= capture_strip_reg;
  end

  msf_tmr_reg #(
      .WIDTH(SEQ_W + 1)
  ) u_hit_request (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({select_seq, select_bank}),
      .q       ({request_seq_reg, request_bank_reg}),
      .mismatch(hit_mismatch[1])
  );

  // Request the mask bit of the crossing bank
  assign mask_rd_bank  = request_bank_reg;
  assign mask_rd_layer = PORT_BASE + {{(LAYER_W - 1) {1'b0}}, request_layer_reg};
  assign mask_rd_strip = request_strip_reg;

  // Wait for the mask bit
  always @(posedge clk) begin
    if (rst) begin
      build_valid_reg <= 1'b0;
    end else begin
      build_valid_reg <= request_valid_reg && !resync_load;
    end
  end

  assign build_close_next = request_close_reg && !resync_load;
  assign build_marker_next = request_marker_reg && !resync_load;

  msf_tmr_reg #(
      .WIDTH(2 + SEQ_W)
  ) u_close_build (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({build_close_next, build_marker_next, request_close_seq_reg}),
      .q       ({build_close_reg, build_marker_reg, build_close_seq_reg}),
      .mismatch(close_mismatch[2])
  );

  always @(posedge clk) begin
    build_layer_reg      <= request_layer_reg;
    build_strip_reg      <= request_strip_reg;
    build_prev_strip_reg <= request_strip_reg - 1'b1;
    build_has_prev_reg   <= (request_strip_reg != {STRIP_W{1'b0}});
  end

  msf_tmr_reg #(
      .WIDTH(SEQ_W + 1)
  ) u_hit_build (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({request_seq_reg, request_bank_reg}),
      .q       ({build_seq_reg, build_bank_reg}),
      .mismatch(hit_mismatch[2])
  );

  // Build one open cluster per layer
  genvar layer;
  generate
    for (layer = 0; layer < PORT_LAYERS; layer = layer + 1) begin : gen_layer
      localparam [0:0] LAYER_BIT = layer;

      localparam OPEN_W = 3 + SEQ_W + 2 * STRIP_W + CFG4_W;

      wire               open_valid_reg;
      wire [  SEQ_W-1:0] open_seq_reg;
      wire               open_bank_reg;
      wire [STRIP_W-1:0] open_first_reg;
      wire [STRIP_W-1:0] open_last_reg;
      wire [ CFG4_W-1:0] open_width_reg;
      wire               open_room_reg;
      wire [ OPEN_W-1:0] open_state;
      wire [ OPEN_W-1:0] open_next;
      wire [ CFG4_W-1:0] width_setting;
      wire [ CFG4_W-1:0] width_limit;
      wire               hit_here;
      wire               extend;
      wire [  SEQ_W-1:0] close_distance;
      wire               closable;
      wire               after_valid;
      wire [  SEQ_W-1:0] after_seq;
      wire               after_bank;
      wire [STRIP_W-1:0] after_first;
      wire [STRIP_W-1:0] after_last;
      wire [ CFG4_W-1:0] after_width;
      wire [ CENT_W-1:0] open_centroid;

      // Extend or replace on an unmasked hit
      assign hit_here = build_valid_reg && !mask_rd_bit && (build_layer_reg == LAYER_BIT);
      assign extend = hit_here && open_valid_reg && open_room_reg &&
          (open_seq_reg == build_seq_reg) && build_has_prev_reg &&
          (build_prev_strip_reg == open_last_reg);
      assign replace[layer] = hit_here && open_valid_reg && !extend;

      // Close an open cluster of the closing crossing or older. A hit in the
      // build stage during a close belongs to a later crossing, so a layer
      // with a hit never closes in that cycle.
      assign close_distance = open_seq_reg - build_close_seq_reg;
      assign closable = close_distance[SEQ_W-1] || (close_distance == {SEQ_W{1'b0}});
      assign close_emit[layer] = build_close_reg && open_valid_reg && !hit_here && closable;

      // Emit the open cluster
      assign open_centroid = {{1'b0, open_first_reg} + {1'b0, open_last_reg}, 2'b00};
      assign emit_entry[layer*ENTRY_W+:ENTRY_W] = make_entry(
          1'b0, open_seq_reg, open_bank_reg, LAYER_BIT, open_centroid
      );

      // Update the open cluster
      assign after_valid = (open_valid_reg && !close_emit[layer]) || hit_here;
      assign after_seq = hit_here ? build_seq_reg : open_seq_reg;
      assign after_bank = hit_here ? build_bank_reg : open_bank_reg;
      assign after_first = (hit_here && !extend) ? build_strip_reg : open_first_reg;
      assign after_last = hit_here ? build_strip_reg : open_last_reg;
      assign after_width = extend ? open_width_reg + 1'b1 :
          hit_here ? {{(CFG4_W - 1) {1'b0}}, 1'b1} : open_width_reg;

      // Keep the width check of the next hit off the cluster stage path
      assign width_setting = cluster_width[after_bank*CFG4_W+:CFG4_W];
      assign width_limit = (width_setting == {CFG4_W{1'b0}}) ? {{(CFG4_W - 1) {1'b0}}, 1'b1} :
          width_setting;

      // Hold the open cluster in a voted register, emptied by a resync
      assign open_next = resync_load ? {OPEN_W{1'b0}} : {
        after_valid,
        after_seq,
        after_bank,
        after_first,
        after_last,
        after_width,
        after_width < width_limit
      };

      msf_tmr_reg #(
          .WIDTH(OPEN_W)
      ) u_open (
          .clk     (clk),
          .rst     (rst),
          .en      (1'b1),
          .d       (open_next),
          .q       (open_state),
          .mismatch(open_mismatch[layer])
      );

      assign {open_valid_reg, open_seq_reg, open_bank_reg, open_first_reg, open_last_reg,
              open_width_reg, open_room_reg} = open_state;

      assign open_valid[layer] = open_valid_reg;
    end
  endgenerate

  // Write the close marker after the clusters
  assign marker_write = build_close_reg && build_marker_reg;
  assign marker_entry = make_entry(1'b1, build_close_seq_reg, 1'b0, 1'b0, {CENT_W{1'b0}});

  // Order the queue writes
  assign write_valid = {marker_write, close_emit, |replace};
  assign write_entry = {
    marker_entry, emit_entry, replace[1] ? emit_entry[ENTRY_W+:ENTRY_W] : emit_entry[0+:ENTRY_W]
  };

  always @* begin
    slot_count = {SLOT_COUNT_W{1'b0}};
    slot_entry = {(QUEUE_WRITES * ENTRY_W) {1'b0}};
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      if (write_valid[candidate]) begin
        if (slot_count < QUEUE_WRITES) begin
          slot_entry[slot_count*ENTRY_W+:ENTRY_W] = write_entry[candidate*ENTRY_W+:ENTRY_W];
        end
        slot_count = slot_count + 1'b1;
      end
    end
  end

  msf_port_queue #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (FIFO_DEPTH),
      .PTR_W  (PTR_W),
      .WRITES (QUEUE_WRITES),
      .COUNT_W(WRITE_COUNT_W)
  ) u_queue (
      .clk     (clk),
      .rst     (rst),
      .flush   (resync_load),
      .wr_count(slot_count[WRITE_COUNT_W-1:0]),
      .wr_data (slot_entry),
      .rd_valid(head_valid),
      .rd_data (head_entry),
      .rd_pop  (head_pop),
      .level   (queue_level),
      .mismatch(queue_mismatch)
  );

  // Raise ready when every hit in flight and two markers still fit
  assign live_next = !init_busy || ((phase == `MSF_LAST_PHASE) && (seq + 1'b1 == first_live));
  assign fill_estimate = {{(ESTIMATE_W - PTR_W - 1) {1'b0}}, queue_level} +
      open_valid[0] + open_valid[1] + capture_valid_reg + request_valid_reg +
      build_valid_reg + transfer + marker_write;

  // A resync empties every stage, so the port is ready from phase 0 of R
  always @* begin
    ready_next = live_next && (resync_load || (fill_estimate <= READY_LIMIT));
  end

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_ready (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (ready_next),
      .q       (ready_reg),
      .mismatch(ready_mismatch)
  );

  // Count the corrected registers
  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits ({ready_mismatch, queue_mismatch, open_mismatch, hit_mismatch, close_mismatch}),
      .count(mismatch_sum)
  );

  // Report mask words with a double error, with the crossing of the hit
  always @(posedge clk) begin
    if (rst) begin
      table_err_valid_reg <= 1'b0;
      table_err_seq_reg <= {SEQ_W{1'b0}};
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      table_err_valid_reg <= build_valid_reg && mask_rd_err && !resync_load;
      table_err_seq_reg <= build_seq_reg;
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  // Gate ready with reset so that no hit is taken by a stage in reset
  assign s_hit_ready = ready_reg && !rst;

  assign late_valid  = late_valid_reg;
  assign late_seq    = late_seq_reg;
  assign oow_valid   = oow_valid_reg;
  assign table_err_valid = table_err_valid_reg;
  assign table_err_seq = table_err_seq_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
