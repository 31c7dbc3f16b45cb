// Candidate collector

`include "msf_defs.vh"

module msf_collector #(
    parameter NUM_LAYERS = 8,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter NUM_SEGMENTS = 4,
    parameter SLOPE_W = $clog2(NUM_SLOPES),
    parameter BIN_W = $clog2(NUM_BINS)
) (
    input clk,
    input rst,
    input resync_load_early,
    input [NUM_SLOPES-1:0] s_offer_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slots are banked by the low sequence bits alone.
    input [`MSF_SEQ_W-1:0] s_offer_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input [NUM_SLOPES*BIN_W-1:0] s_offer_bin,
    input [NUM_SLOPES*NUM_LAYERS-1:0] s_offer_mask,
    input [NUM_SLOPES*`MSF_VOTE_COUNT_W-1:0] s_offer_count,
    input s_close_valid,
    input [`MSF_SEQ_W-1:0] s_close_seq,
    input [`MSF_SEQ_W-1:0] cand_rd_seq,
    output [NUM_SEGMENTS-1:0] cand_valid,
    output [NUM_SEGMENTS*SLOPE_W-1:0] cand_slope,
    output [NUM_SEGMENTS*BIN_W-1:0] cand_bin,
    output cand_ovf_valid,
    output [`MSF_SEQ_W-1:0] cand_ovf_seq,
    output [`MSF_VOTES_COLLECTOR_W-1:0] vote_mismatch_count
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam COUNT_W = `MSF_VOTE_COUNT_W;
  localparam BANK_W = `MSF_ACC_BANK_W;
  localparam NUM_ENTRIES = `MSF_ACC_BANKS;
  // A candidate key {valid, layers, count, ~slope, ~bin} compares as an
  // unsigned number in rank order, and an empty slot has the all-zero key.
  localparam LAYER_CNT_W = $clog2(NUM_LAYERS + 1);
  localparam KEY_W = 1 + LAYER_CNT_W + COUNT_W + SLOPE_W + BIN_W;
  localparam VALID_BIT = KEY_W - 1;
  localparam RESULT_W = NUM_SEGMENTS * (1 + SLOPE_W + BIN_W);
  localparam NUM_LEVELS = $clog2(NUM_SLOPES);

  // Lanes take their controls from a copy per group of eight lanes
  localparam GROUP_LANES = 8;
  localparam NUM_GROUPS = (NUM_SLOPES + GROUP_LANES - 1) / GROUP_LANES;
  localparam CONTROL_W = 2 + 2 * BANK_W;
  localparam NUM_VOTED = 6 + NUM_LEVELS + NUM_GROUPS;
  localparam VOTES_W = `MSF_VOTES_COLLECTOR_W;

  // Keep a copy of the resync
  wire resync_load_reg;
  wire resync_mismatch;

  msf_tmr_reg #(
      .WIDTH(1)
  ) u_resync_load (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       (resync_load_early),
      .q       (resync_load_reg),
      .mismatch(resync_mismatch)
  );

  // Register the close for the snapshot
  wire close_valid_reg;
  wire [SEQ_W-1:0] close_seq_reg;
  wire close_mismatch;
  wire close_valid_next = s_close_valid && !resync_load_reg;

  msf_tmr_reg #(
      .WIDTH(1 + SEQ_W)
  ) u_close (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({close_valid_next, s_close_seq}),
      .q       ({close_valid_reg, close_seq_reg}),
      .mismatch(close_mismatch)
  );

  // Register the resync, the close and the offer bank once per group of
  // lanes, loaded with the values of the central registers. Each lane uses
  // its group's voted copy directly, because a bank held in one lane alone
  // would let an upset free or fill the slots of another crossing.
  wire [NUM_GROUPS*CONTROL_W-1:0] group_control;
  wire [NUM_GROUPS-1:0] group_mismatch;

  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : gen_lane_group
      msf_tmr_reg #(
          .WIDTH(CONTROL_W)
      ) u_lane_control (
          .clk     (clk),
          .rst     (rst),
          .en      (1'b1),
          .d       ({
            resync_load_early, close_valid_next, s_close_seq[BANK_W-1:0], s_offer_seq[BANK_W-1:0]
          }),
          .q       (group_control[group*CONTROL_W+:CONTROL_W]),
          .mismatch(group_mismatch[group])
      );
    end
  endgenerate

  // Keep two slots per lane and bank
  wire [NUM_SLOPES*2*KEY_W-1:0] snap_key;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_SLOPES; lane = lane + 1) begin : gen_lane
      wire [CONTROL_W-1:0] control = group_control[(lane/GROUP_LANES)*CONTROL_W+:CONTROL_W];

      msf_collector_lane #(
          .NUM_LAYERS(NUM_LAYERS),
          .NUM_SLOPES(NUM_SLOPES),
          .NUM_BINS  (NUM_BINS),
          .LANE_INDEX(lane)
      ) u_lane (
          .clk        (clk),
          .rst        (rst),
          .resync_load(control[CONTROL_W-1]),
          .offer_valid(s_offer_valid[lane]),
          .offer_bank (control[BANK_W-1:0]),
          .offer_bin  (s_offer_bin[lane*BIN_W+:BIN_W]),
          .offer_mask (s_offer_mask[lane*NUM_LAYERS+:NUM_LAYERS]),
          .offer_count(s_offer_count[lane*COUNT_W+:COUNT_W]),
          .close_valid(control[2*BANK_W]),
          .close_bank (control[BANK_W+:BANK_W]),
          .snap_key   (snap_key[lane*2*KEY_W+:2*KEY_W])
      );
    end
  endgenerate

  // Track the snapshot
  wire snap_valid_reg;
  wire [SEQ_W-1:0] snap_seq_reg;
  wire snap_mismatch;

  msf_tmr_reg #(
      .WIDTH(1 + SEQ_W)
  ) u_snap (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({close_valid_reg && !resync_load_reg, close_seq_reg}),
      .q       ({snap_valid_reg, snap_seq_reg}),
      .mismatch(snap_mismatch)
  );

  // Remove ghosts and rank
  wire root_valid;
  wire [SEQ_W-1:0] root_seq;
  wire [NUM_SEGMENTS*KEY_W-1:0] root_key;
  wire root_ovf;
  wire [NUM_LEVELS-1:0] engine_mismatch;

  msf_rank_engine #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_SLOPES  (NUM_SLOPES),
      .NUM_BINS    (NUM_BINS),
      .NUM_SEGMENTS(NUM_SEGMENTS)
  ) u_rank_engine (
      .clk        (clk),
      .rst        (rst),
      .resync_load(resync_load_reg),
      .snap_valid (snap_valid_reg),
      .snap_seq   (snap_seq_reg),
      .snap_key   (snap_key),
      .root_valid (root_valid),
      .root_seq   (root_seq),
      .root_key   (root_key),
      .root_ovf   (root_ovf),
      .mismatch   (engine_mismatch)
  );

  // Decode the ranked keys
  wire [NUM_SEGMENTS-1:0] result_valid;
  wire [NUM_SEGMENTS*SLOPE_W-1:0] result_slope;
  wire [NUM_SEGMENTS*BIN_W-1:0] result_bin;

  genvar segment;
  generate
    for (segment = 0; segment < NUM_SEGMENTS; segment = segment + 1) begin : gen_segment
      /* verilator lint_off UNUSEDSIGNAL */
      // The layer and vote counts of a key only set its rank.
      wire [KEY_W-1:0] key = root_key[segment*KEY_W+:KEY_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign result_valid[segment] = key[VALID_BIT];
      assign result_slope[segment*SLOPE_W+:SLOPE_W] =
          key[VALID_BIT] ? ~key[BIN_W+:SLOPE_W] : {SLOPE_W{1'b0}};
      assign result_bin[segment*BIN_W+:BIN_W] = key[VALID_BIT] ? ~key[BIN_W-1:0] : {BIN_W{1'b0}};
    end
  endgenerate

  // Store the result of each crossing
  wire [RESULT_W-1:0] result_rd_data;

  msf_ram_1r1w #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(RESULT_W)
  ) u_result_ram (
      .clk    (clk),
      .wr_en  (root_valid),
      .wr_addr(root_seq[BANK_W-1:0]),
      .wr_data({result_bin, result_slope, result_valid}),
      .rd_en  (1'b1),
      .rd_addr(cand_rd_seq[BANK_W-1:0]),
      .rd_data(result_rd_data)
  );

  // Tag each entry with its crossing
  wire [NUM_ENTRIES-1:0] tag_valid;
  reg [NUM_ENTRIES-1:0] tag_valid_next;
  wire [NUM_ENTRIES*SEQ_W-1:0] tag_seq;
  reg [NUM_ENTRIES*SEQ_W-1:0] tag_seq_next;
  wire tag_valid_mismatch;
  wire tag_seq_mismatch;

  always @(*) begin
    tag_valid_next = tag_valid;
    tag_seq_next   = tag_seq;
    if (root_valid) begin
      tag_valid_next[root_seq[BANK_W-1:0]] = 1'b1;
      tag_seq_next[root_seq[BANK_W-1:0]*SEQ_W+:SEQ_W] = root_seq;
    end

    // Forget every result on a resync
    if (resync_load_reg) begin
      tag_valid_next = {NUM_ENTRIES{1'b0}};
    end
  end

  msf_tmr_reg #(
      .WIDTH(NUM_ENTRIES)
  ) u_tag_valid (
      .clk     (clk),
      .rst     (rst),
      .en      (root_valid || resync_load_reg),
      .d       (tag_valid_next),
      .q       (tag_valid),
      .mismatch(tag_valid_mismatch)
  );

  msf_tmr_reg #(
      .WIDTH(NUM_ENTRIES * SEQ_W)
  ) u_tag_seq (
      .clk     (clk),
      .rst     (rst),
      .en      (root_valid),
      .d       (tag_seq_next),
      .q       (tag_seq),
      .mismatch(tag_seq_mismatch)
  );

  // Match the read against the tag
  reg hit_reg;
  wire [BANK_W-1:0] rd_index = cand_rd_seq[BANK_W-1:0];
  wire hit_next = tag_valid[rd_index] && (tag_seq[rd_index*SEQ_W+:SEQ_W] == cand_rd_seq);

  always @(posedge clk) begin
    if (rst) begin
      hit_reg <= 1'b0;
    end else begin
      hit_reg <= hit_next;
    end
  end

  assign cand_valid = result_rd_data[NUM_SEGMENTS-1:0] & {NUM_SEGMENTS{hit_reg}};
  assign cand_slope = result_rd_data[NUM_SEGMENTS+:NUM_SEGMENTS*SLOPE_W] &
      {(NUM_SEGMENTS * SLOPE_W) {hit_reg}};
  assign cand_bin = result_rd_data[NUM_SEGMENTS*(1+SLOPE_W)+:NUM_SEGMENTS*BIN_W] &
      {(NUM_SEGMENTS * BIN_W) {hit_reg}};

  // Flag more than K survivors
  // The report is voted, because its crossing picks the frame that is flagged.
  wire ovf_valid_reg;
  wire [SEQ_W-1:0] ovf_seq_reg;
  wire ovf_mismatch;

  msf_tmr_reg #(
      .WIDTH(1 + SEQ_W)
  ) u_overflow (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({root_valid && root_ovf, root_seq}),
      .q       ({ovf_valid_reg, ovf_seq_reg}),
      .mismatch(ovf_mismatch)
  );

  assign cand_ovf_valid = ovf_valid_reg;
  assign cand_ovf_seq   = ovf_seq_reg;

  // Count the corrected registers
  wire [VOTES_W-1:0] mismatch_sum;
  reg  [VOTES_W-1:0] vote_mismatch_count_reg;

  msf_count_ones #(
      .IN_W (NUM_VOTED),
      .OUT_W(VOTES_W)
  ) u_mismatch_count (
      .bits ({
          group_mismatch,
          resync_mismatch,
          ovf_mismatch,
          engine_mismatch,
          snap_mismatch,
          close_mismatch,
          tag_seq_mismatch,
          tag_valid_mismatch
      }),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {VOTES_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
