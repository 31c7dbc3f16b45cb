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
    parameter ENTRY_W = `MSF_ENTRY_W(CENT_W)
) (
    input                                          clk,
    input                                          rst,
    input                                          resync_load,
    input                                          s_hit_valid,
    output                                         s_hit_ready,
    input                                          s_hit_layer,
    input  [                          STRIP_W-1:0] s_hit_strip,
    input                                          s_hit_pair,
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
    output                                         mask_rd_pair,
    input  [                                  1:0] mask_rd_bit,
    input                                          mask_rd_err,
    output                                         head_valid,
    output [                          ENTRY_W-1:0] follow_entry,
    input                                          head_pop,
    output [                 `MSF_TRACK_SLOTS-1:0] marker_drained,
    output                                         late_valid,
    output                                         late_pair,
    output [                       `MSF_SEQ_W-1:0] late_seq,
    output                                         oow_valid,
    output                                         oow_pair,
    output                                         pair_last_valid,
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
  localparam NUM_VOTED = 3 + 3 + PORT_LAYERS + 1 + 3 + 1 + 2;
  localparam VOTES_W = `MSF_VOTES_INTAKE_W;
  localparam PTR_W = `MSF_FIFO_PTR_W;
  localparam ESTIMATE_W = PTR_W + 2;
  localparam QUEUE_WRITES = 4;
  localparam CANDIDATES = PORT_LAYERS + 2;
  localparam SLOT_COUNT_W = 3;
  localparam [LAYER_W-1:0] PORT_BASE = PORT_INDEX * PORT_LAYERS;
  localparam integer LAST_STRIP_INDEX = NUM_STRIPS - 1;
  localparam [STRIP_W-1:0] LAST_STRIP = LAST_STRIP_INDEX[STRIP_W-1:0];
  localparam [CFG4_W-1:0] ONE_STRIP = 1;
  localparam TRACK_W = `MSF_TRACK_W;

  // Hold the entries owed to 20, well below the 28 that the queue could take
  // with one more transfer and two markers. The lower limit keeps the last
  // cluster of a crossing written behind a burst close enough to the head to
  // leave the queue before the vote deadline.
  localparam [ESTIMATE_W-1:0] READY_LIMIT = 20;

  // Transfer stage
  wire                               ready_reg;
  reg                                ready_next;
  wire                               transfer;

  // Capture stage
  reg                                capture_valid_reg;
  wire                               capture_discard_reg;
  wire                               capture_close_reg;
  wire                               capture_live_reg;
  wire    [               SEQ_W-1:0] capture_close_seq_reg;
  reg                                capture_layer_reg;
  reg     [             STRIP_W-1:0] capture_strip_reg;
  reg                                capture_pair_reg;
  wire                               capture_at_last;
  wire                               capture_double;
  wire    [               SEQ_W-1:0] capture_seq_reg;
  wire    [          HIST_DEPTH-1:0] capture_match_reg;

  // Match results
  reg     [          HIST_DEPTH-1:0] pair_match;
  reg     [          HIST_DEPTH-1:0] latest_match;
  reg     [    HIST_DEPTH*SEQ_W-1:0] candidate_seq;
  reg     [          HIST_DEPTH-1:0] candidate_bank;
  reg     [        HIST_ENTRY_W-1:0] history_entry;
  reg     [        XING_TABLE_W-1:0] bank_index;
  reg                                match_found;
  reg     [               SEQ_W-1:0] select_seq;
  reg                                select_bank;
  wire                               accept;
  wire                               late;
  integer                            age;
  integer                            lateness;
  integer                            choice;

  // Mask request stage
  reg                                request_valid_reg;
  wire                               request_close_reg;
  wire                               request_marker_reg;
  wire    [               SEQ_W-1:0] request_close_seq_reg;
  reg                                request_layer_reg;
  reg     [             STRIP_W-1:0] request_strip_reg;
  reg                                request_pair_reg;
  wire    [               SEQ_W-1:0] request_seq_reg;
  wire                               request_bank_reg;
  reg                                late_valid_reg;
  reg                                late_pair_reg;
  reg     [               SEQ_W-1:0] late_seq_reg;
  reg                                oow_valid_reg;
  reg                                oow_pair_reg;
  reg                                pair_last_valid_reg;
  reg                                table_err_valid_reg;
  reg     [               SEQ_W-1:0] table_err_seq_reg;

  // Cluster stage
  reg                                build_valid_reg;
  wire                               build_close_reg;
  wire                               build_marker_reg;
  wire    [               SEQ_W-1:0] build_close_seq_reg;
  reg                                build_layer_reg;
  reg     [             STRIP_W-1:0] build_strip_reg;
  reg     [             STRIP_W-1:0] build_next_strip_reg;
  reg     [             STRIP_W-1:0] build_prev_strip_reg;
  reg                                build_has_prev_reg;
  reg                                build_pair_reg;
  wire    [               SEQ_W-1:0] build_seq_reg;
  wire                               build_bank_reg;
  wire    [              CFG4_W-1:0] build_width_setting;
  wire                               build_wide;
  wire    [         PORT_LAYERS-1:0] open_valid;
  wire    [         PORT_LAYERS-1:0] replace;
  wire    [         PORT_LAYERS-1:0] split;
  wire    [ PORT_LAYERS*ENTRY_W-1:0] emit_entry;
  wire    [ PORT_LAYERS*ENTRY_W-1:0] split_entry;
  wire    [         PORT_LAYERS-1:0] close_emit;
  wire                               marker_write;
  wire    [             ENTRY_W-1:0] marker_entry;

  // Queue write compaction
  wire    [          CANDIDATES-1:0] write_valid;
  wire    [  CANDIDATES*ENTRY_W-1:0] write_entry;
  reg     [QUEUE_WRITES*ENTRY_W-1:0] slot_entry;
  reg     [        SLOT_COUNT_W-1:0] slot_count;
  integer                            candidate;
  wire    [                 PTR_W:0] queue_level;
  wire    [               PTR_W-1:0] queue_write_pointer;
  wire    [               PTR_W-1:0] queue_read_pointer;

  // Queue write stage
  wire    [        SLOT_COUNT_W-1:0] write_count_next;
  wire    [        SLOT_COUNT_W-1:0] write_count_reg;
  reg     [QUEUE_WRITES*ENTRY_W-1:0] write_entry_reg;
  wire                               write_marker_reg;
  wire    [             TRACK_W-1:0] write_marker_slot_reg;


  // Ready lookahead
  wire                               live_next;
  wire                               narrow_width;
  wire    [          ESTIMATE_W-1:0] fill_estimate;

  // Close path
  wire    [               SEQ_W-1:0] close_seq_next;
  wire                               request_drop;
  wire                               request_close_next;
  wire                               request_marker_next;
  wire                               build_close_next;
  wire                               build_marker_next;

  // Voting
  wire    [                     2:0] close_mismatch;
  wire    [                     2:0] hit_mismatch;
  wire    [         PORT_LAYERS-1:0] open_mismatch;
  wire                               write_mismatch;
  wire                               marker_mismatch;
  wire                               track_mismatch;
  wire    [                     2:0] queue_mismatch;
  wire                               ready_mismatch;
  wire    [             VOTES_W-1:0] mismatch_sum;
  reg     [             VOTES_W-1:0] vote_mismatch_count_reg;

  function [ENTRY_W-1:0] make_entry;
    input marker;
    input [SEQ_W-1:0] entry_seq;
    input bank;
    input layer_bit;
    input [CENT_W-1:0] centroid;
    begin
      make_entry = {ENTRY_W{1'b0}};
      make_entry[CENT_W-1:0] = centroid;
      make_entry[`MSF_ENTRY_LAYER_BIT(CENT_W)] = layer_bit;
      make_entry[`MSF_ENTRY_BANK_BIT(CENT_W)] = bank;
      make_entry[`MSF_ENTRY_SEQ_LSB(CENT_W)+:SEQ_W] = entry_seq;
      make_entry[`MSF_ENTRY_MARKER_BIT(CENT_W)] = marker;
      make_entry[`MSF_ENTRY_PARITY_BIT(CENT_W)] = ^{marker, entry_seq, bank};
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
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d({
        resync_load,
        xing_start && !init_busy,
        history[CLOSE_XINGS*HIST_ENTRY_W+HIST_VALID_BIT],
        close_seq_next
      }),
      .q({capture_discard_reg, capture_close_reg, capture_live_reg, capture_close_seq_reg}),
      .mismatch(close_mismatch[0])
  );

  always @(posedge clk) begin
    capture_layer_reg <= s_hit_layer;
    capture_strip_reg <= s_hit_strip;
    capture_pair_reg  <= s_hit_pair;
  end

  // Take a pair at the last strip of the layer as a single hit
  assign capture_at_last = (capture_strip_reg == LAST_STRIP);
  assign capture_double  = capture_pair_reg && !capture_at_last;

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

  // Judge lateness once per transfer
  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
      late_valid_reg    <= 1'b0;
      late_seq_reg      <= {SEQ_W{1'b0}};
      oow_valid_reg     <= 1'b0;
    end else begin
      request_valid_reg <= capture_valid_reg && accept;
      late_valid_reg    <= capture_valid_reg && late;
      late_seq_reg      <= candidate_seq[LATE_INDEX*SEQ_W+:SEQ_W];
      oow_valid_reg     <= capture_valid_reg && !accept && !late;

      // Hits transferred before the resync are still classified and counted,
      // but an accepted one is removed.
      if (request_drop) begin
        request_valid_reg <= 1'b0;
      end
    end
  end

  // Mark dropped pairs, which count two hits, and pairs at the last strip
  always @(posedge clk) begin
    if (rst) begin
      late_pair_reg <= 1'b0;
      oow_pair_reg <= 1'b0;
      pair_last_valid_reg <= 1'b0;
    end else begin
      late_pair_reg <= capture_valid_reg && late && capture_double;
      oow_pair_reg <= capture_valid_reg && !accept && !late && capture_double;
      pair_last_valid_reg <= capture_valid_reg && capture_pair_reg && capture_at_last;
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
    request_pair_reg  <= capture_valid_reg && capture_double;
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

  // Request the mask bits of the crossing bank
  assign mask_rd_bank  = request_bank_reg;
  assign mask_rd_layer = PORT_BASE + {{(LAYER_W - 1) {1'b0}}, request_layer_reg};
  assign mask_rd_strip = request_strip_reg;
  assign mask_rd_pair  = request_pair_reg;

  // Wait for the mask bits
  always @(posedge clk) begin
    if (rst) begin
      build_valid_reg <= 1'b0;
    end else begin
      build_valid_reg <= request_valid_reg && !resync_load;
    end
  end

  assign build_close_next  = request_close_reg && !resync_load;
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
    build_next_strip_reg <= request_strip_reg + 1'b1;
    build_prev_strip_reg <= request_strip_reg - 1'b1;
    build_has_prev_reg   <= (request_strip_reg != {STRIP_W{1'b0}});
    build_pair_reg       <= request_pair_reg;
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

  // Width limit of the hit's own bank, where 0 acts as 1
  assign build_width_setting = cluster_width[build_bank_reg*CFG4_W+:CFG4_W];
  assign build_wide = (build_width_setting > ONE_STRIP);

  // Build one open cluster per layer. The hits of a pair are taken in strip
  // order, so a pair can emit the open cluster and a full cluster of its
  // first strip in one cycle.
  genvar layer;
  generate
    for (layer = 0; layer < PORT_LAYERS; layer = layer + 1) begin : gen_layer
      localparam [0:0] LAYER_BIT = layer;

      localparam OPEN_W = 4 + SEQ_W + 2 * STRIP_W + CFG4_W;

      wire               open_valid_reg;
      wire [  SEQ_W-1:0] open_seq_reg;
      wire               open_bank_reg;
      wire [STRIP_W-1:0] open_first_reg;
      wire [STRIP_W-1:0] open_last_reg;
      wire [ CFG4_W-1:0] open_width_reg;
      wire               open_room_reg;
      wire               open_spare_reg;
      wire [ OPEN_W-1:0] open_state;
      wire [ OPEN_W-1:0] open_next;
      wire [ CFG4_W-1:0] width_setting;
      wire [ CFG4_W-1:0] width_limit;
      wire               layer_here;
      wire               hit_first;
      wire               hit_second;
      wire               hit_here;
      wire               joins_first;
      wire               joins_second;
      wire               extend;
      wire               first_room;
      wire [        1:0] hit_count;
      wire [STRIP_W-1:0] start_strip;
      wire [  STRIP_W:0] split_sum;
      wire [  SEQ_W-1:0] close_distance;
      wire               closable;
      wire               after_valid;
      wire [  SEQ_W-1:0] after_seq;
      wire               after_bank;
      wire [STRIP_W-1:0] after_first;
      wire [STRIP_W-1:0] after_last;
      wire [ CFG4_W-1:0] after_width;
      wire [ CENT_W-1:0] open_centroid;
      wire [ CENT_W-1:0] split_centroid;

      // Mask each hit of the transfer on its own
      assign layer_here = build_valid_reg && (build_layer_reg == LAYER_BIT);
      assign hit_first = layer_here && !mask_rd_bit[0];
      assign hit_second = layer_here && build_pair_reg && !mask_rd_bit[1];
      assign hit_here = hit_first || hit_second;
      assign hit_count = {1'b0, hit_first} + {1'b0, hit_second};

      // Extend the open cluster with the first unmasked hit
      assign joins_first = build_has_prev_reg && (build_prev_strip_reg == open_last_reg);
      assign joins_second = (build_strip_reg == open_last_reg);
      assign extend = hit_here && open_valid_reg && open_room_reg &&
          (open_seq_reg == build_seq_reg) && (hit_first ? joins_first : joins_second);
      assign replace[layer] = hit_here && open_valid_reg && !extend;

      // Emit the cluster of the first strip when the second finds it full
      assign first_room = extend ? open_spare_reg : build_wide;
      assign split[layer] = hit_first && hit_second && !first_room;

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

      // Emit the cluster that ends at the first strip
      assign split_sum = extend ? {1'b0, open_first_reg} + {1'b0, build_strip_reg} :
          {build_strip_reg, 1'b0};
      assign split_centroid = {split_sum, 2'b00};
      assign split_entry[layer*ENTRY_W+:ENTRY_W] = make_entry(
          1'b0, build_seq_reg, build_bank_reg, LAYER_BIT, split_centroid
      );

      // Update the open cluster
      assign start_strip = hit_first ? build_strip_reg : build_next_strip_reg;
      assign after_valid = (open_valid_reg && !close_emit[layer]) || hit_here;
      assign after_seq = hit_here ? build_seq_reg : open_seq_reg;
      assign after_bank = hit_here ? build_bank_reg : open_bank_reg;
      assign after_first = split[layer] ? build_next_strip_reg :
          (hit_here && !extend) ? start_strip : open_first_reg;
      assign after_last = hit_second ? build_next_strip_reg :
          hit_first ? build_strip_reg : open_last_reg;
      assign after_width = split[layer] ? ONE_STRIP :
          extend ? open_width_reg + {{(CFG4_W - 2) {1'b0}}, hit_count} :
          hit_here ? {{(CFG4_W - 2) {1'b0}}, hit_count} : open_width_reg;

      // Keep the width checks of the next transfer off the cluster stage path
      assign width_setting = cluster_width[after_bank*CFG4_W+:CFG4_W];
      assign width_limit = (width_setting == {CFG4_W{1'b0}}) ? ONE_STRIP : width_setting;

      // Hold the open cluster in a voted register, emptied by a resync
      assign open_next = resync_load ? {OPEN_W{1'b0}} : {
        after_valid,
        after_seq,
        after_bank,
        after_first,
        after_last,
        after_width,
        after_width < width_limit,
        {1'b0, after_width} + 1'b1 < {1'b0, width_limit}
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
              open_width_reg, open_room_reg, open_spare_reg} = open_state;

      assign open_valid[layer] = open_valid_reg;
    end
  endgenerate

  // Write the close marker after the clusters
  assign marker_write = build_close_reg && build_marker_reg;
  assign marker_entry = make_entry(1'b1, build_close_seq_reg, 1'b0, 1'b0, {CENT_W{1'b0}});

  // Order the queue writes. Each layer's open cluster goes ahead of the
  // cluster that a pair splits off on the same layer.
  assign write_valid = {
    marker_write, |split, replace[1] || close_emit[1], replace[0] || close_emit[0]
  };
  assign write_entry = {
    marker_entry, split[1] ? split_entry[ENTRY_W+:ENTRY_W] : split_entry[0+:ENTRY_W], emit_entry
  };

  always @* begin
    slot_count = {SLOT_COUNT_W{1'b0}};
    slot_entry = {(QUEUE_WRITES * ENTRY_W) {1'b0}};
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      if (write_valid[candidate]) begin
        slot_entry[slot_count*ENTRY_W+:ENTRY_W] = write_entry[candidate*ENTRY_W+:ENTRY_W];
        slot_count = slot_count + 1'b1;
      end
    end
  end

  // Register the entries of the cycle ahead of the queue write. The count is
  // voted because a wrong count writes or loses a marker whose parity is
  // valid.
  assign write_count_next = resync_load ? {SLOT_COUNT_W{1'b0}} : slot_count;

  msf_tmr_reg #(
      .WIDTH(SLOT_COUNT_W)
  ) u_write_count (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (write_count_next),
      .q       (write_count_reg),
      .mismatch(write_mismatch)
  );

  always @(posedge clk) begin
    write_entry_reg <= slot_entry;
  end

  msf_tmr_reg #(
      .WIDTH(1 + TRACK_W)
  ) u_write_marker (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({marker_write && !resync_load, build_close_seq_reg[TRACK_W-1:0]}),
      .q       ({write_marker_reg, write_marker_slot_reg}),
      .mismatch(marker_mismatch)
  );

  msf_port_queue #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (FIFO_DEPTH),
      .PTR_W  (PTR_W),
      .WRITES (QUEUE_WRITES),
      .COUNT_W(SLOT_COUNT_W)
  ) u_queue (
      .clk          (clk),
      .rst          (rst),
      .flush        (resync_load),
      .wr_count     (write_count_reg),
      .wr_data      (write_entry_reg),
      .rd_valid     (head_valid),
      .rd_follow    (follow_entry),
      .rd_pop       (head_pop),
      .level        (queue_level),
      .write_pointer(queue_write_pointer),
      .read_pointer (queue_read_pointer),
      .mismatch     (queue_mismatch)
  );

  // Track the last cluster of each crossing
  msf_drain_track #(
      .ENTRY_W(ENTRY_W),
      .CENT_W (CENT_W),
      .PTR_W  (PTR_W),
      .WRITES (QUEUE_WRITES),
      .COUNT_W(SLOT_COUNT_W)
  ) u_drain (
      .clk           (clk),
      .rst           (rst),
      .resync_load   (resync_load),
      .marker_valid  (write_marker_reg),
      .marker_slot   (write_marker_slot_reg),
      .write_count   (write_count_reg),
      .write_entry   (write_entry_reg),
      .write_pointer (queue_write_pointer),
      .read_pointer  (queue_read_pointer),
      .level         (queue_level),
      .marker_drained(marker_drained),
      .mismatch      (track_mismatch)
  );

  // Raise ready when every entry that the pipeline can still write fits the
  // limit. A transfer counts one entry and an open cluster one. A pair counts
  // a second entry while either bank has a maximum width of 1, the only width
  // at which it emits the cluster of its first strip as well. Neither bank
  // that a transfer in flight uses can be written, so the widths hold.
  assign live_next = !init_busy || ((phase == `MSF_LAST_PHASE) && (seq + 1'b1 == first_live));
  assign narrow_width = (cluster_width[0+:CFG4_W] <= ONE_STRIP) ||
      (cluster_width[CFG4_W+:CFG4_W] <= ONE_STRIP);
  assign fill_estimate = {{(ESTIMATE_W - PTR_W - 1) {1'b0}}, queue_level} +
      {{(ESTIMATE_W - SLOT_COUNT_W) {1'b0}}, write_count_reg} + open_valid[0] + open_valid[1] +
      capture_valid_reg + (capture_valid_reg && capture_pair_reg && narrow_width) +
      request_valid_reg + (request_valid_reg && request_pair_reg && narrow_width) +
      build_valid_reg + (build_valid_reg && build_pair_reg && narrow_width) +
      transfer + (transfer && s_hit_pair && narrow_width) + marker_write;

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
      .bits({
        track_mismatch,
        marker_mismatch,
        ready_mismatch,
        queue_mismatch,
        write_mismatch,
        open_mismatch,
        hit_mismatch,
        close_mismatch
      }),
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
  assign late_pair   = late_pair_reg;
  assign late_seq    = late_seq_reg;
  assign oow_valid   = oow_valid_reg;
  assign oow_pair    = oow_pair_reg;
  assign pair_last_valid = pair_last_valid_reg;
  assign table_err_valid = table_err_valid_reg;
  assign table_err_seq = table_err_seq_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
