// Ghost removal and top-K ranking

`include "msf_defs.vh"

module msf_rank_engine #(
    parameter NUM_LAYERS = 8,
    parameter NUM_SLOPES = 64,
    parameter NUM_BINS = 128,
    parameter NUM_SEGMENTS = 4,
    parameter SLOPE_W = $clog2(NUM_SLOPES),
    parameter BIN_W = $clog2(NUM_BINS),
    parameter LAYER_CNT_W = $clog2(NUM_LAYERS + 1),
    parameter KEY_W = 1 + LAYER_CNT_W + `MSF_VOTE_COUNT_W + SLOPE_W + BIN_W,
    parameter NUM_LEVELS = $clog2(NUM_SLOPES)
) (
    input clk,
    input rst,
    input resync_load,
    input snap_valid,
    input [`MSF_SEQ_W-1:0] snap_seq,
    input [NUM_SLOPES*2*KEY_W-1:0] snap_key,
    output root_valid,
    output [`MSF_SEQ_W-1:0] root_seq,
    output [NUM_SEGMENTS*KEY_W-1:0] root_key,
    output root_ovf,
    output [NUM_LEVELS-1:0] mismatch
);

  localparam SEQ_W = `MSF_SEQ_W;
  localparam LANE_LIST_W = 2 * KEY_W;
  localparam VALID_BIT = KEY_W - 1;

  // Length of the lists leaving a merge level
  function integer list_length;
    input integer level;
    begin
      list_length = 2 << level;
      if (list_length > NUM_SEGMENTS) begin
        list_length = NUM_SEGMENTS;
      end
    end
  endfunction

  function adjacent_bins;
    input [BIN_W-1:0] first;
    input [BIN_W-1:0] second;
    begin
      adjacent_bins = (first == second) ||
          ({1'b0, first} == {1'b0, second} + 1'b1) ||
          ({1'b0, second} == {1'b0, first} + 1'b1);
    end
  endfunction

  wire [NUM_SLOPES*2-1:0] ghost_inner;
  wire [NUM_SLOPES*2-1:0] ghost_from_next;
  wire [NUM_SLOPES*2-1:0] ghost_from_previous;
  wire [NUM_SLOPES*LANE_LIST_W-1:0] lane_list;

  wire list_valid_reg;
  wire [SEQ_W-1:0] list_seq_reg;
  reg [NUM_SLOPES*LANE_LIST_W-1:0] list_key_reg;

  genvar lane;
  genvar low_slot;
  genvar high_slot;
  genvar level;
  genvar node;

  // The slot bins inside the keys are inverted, which leaves their distance
  // unchanged, so the neighbourhood test runs on the key fields directly.
  generate
    for (lane = 0; lane < NUM_SLOPES; lane = lane + 1) begin : gen_lane
      wire [KEY_W-1:0] low_key = snap_key[(2*lane)*KEY_W+:KEY_W];
      wire [KEY_W-1:0] high_key = snap_key[(2*lane+1)*KEY_W+:KEY_W];

      // Compare the two slots of the lane
      wire high_above = high_key > low_key;
      wire inner_near = adjacent_bins(low_key[BIN_W-1:0], high_key[BIN_W-1:0]);

      assign ghost_inner[2*lane]   = inner_near && high_above;
      assign ghost_inner[2*lane+1] = inner_near && !high_above && low_key[VALID_BIT];

      // Compare with the next lane
      if (lane < NUM_SLOPES - 1) begin : gen_next
        wire [KEY_W-1:0] next_key[0:1];
        wire [3:0] next_above;
        wire [3:0] next_near;

        assign next_key[0] = snap_key[(2*lane+2)*KEY_W+:KEY_W];
        assign next_key[1] = snap_key[(2*lane+3)*KEY_W+:KEY_W];

        for (low_slot = 0; low_slot < 2; low_slot = low_slot + 1) begin : gen_own
          for (high_slot = 0; high_slot < 2; high_slot = high_slot + 1) begin : gen_other
            wire [KEY_W-1:0] own_key = snap_key[(2*lane+low_slot)*KEY_W+:KEY_W];

            assign next_above[2*low_slot+high_slot] = next_key[high_slot] > own_key;
            assign next_near[2*low_slot+high_slot] = adjacent_bins(
                own_key[BIN_W-1:0], next_key[high_slot][BIN_W-1:0]
            );
          end
        end

        // Mark ghosts on both sides of the pair
        assign ghost_from_next[2*lane] =
            (next_near[0] && next_above[0]) || (next_near[1] && next_above[1]);
        assign ghost_from_next[2*lane+1] =
            (next_near[2] && next_above[2]) || (next_near[3] && next_above[3]);
        assign ghost_from_previous[2*lane+2] =
            (next_near[0] && !next_above[0] && low_key[VALID_BIT]) ||
            (next_near[2] && !next_above[2] && high_key[VALID_BIT]);
        assign ghost_from_previous[2*lane+3] =
            (next_near[1] && !next_above[1] && low_key[VALID_BIT]) ||
            (next_near[3] && !next_above[3] && high_key[VALID_BIT]);
      end else begin : gen_edge
        assign ghost_from_next[2*lane]   = 1'b0;
        assign ghost_from_next[2*lane+1] = 1'b0;
      end

      // Keep the survivors in rank order
      wire low_ghost = ghost_inner[2*lane] || ghost_from_next[2*lane] ||
          ghost_from_previous[2*lane];
      wire high_ghost = ghost_inner[2*lane+1] || ghost_from_next[2*lane+1] ||
          ghost_from_previous[2*lane+1];
      wire low_keep = low_key[VALID_BIT] && !low_ghost;
      wire high_keep = high_key[VALID_BIT] && !high_ghost;

      wire first_keep = high_above ? high_keep : low_keep;
      wire second_keep = high_above ? low_keep : high_keep;
      wire [KEY_W-1:0] first_key = high_above ? high_key : low_key;
      wire [KEY_W-1:0] second_key = high_above ? low_key : high_key;

      assign lane_list[lane*LANE_LIST_W+:KEY_W] = first_keep ? first_key :
          (second_keep ? second_key : {KEY_W{1'b0}});
      assign lane_list[lane*LANE_LIST_W+KEY_W+:KEY_W] = (first_keep && second_keep) ?
          second_key : {KEY_W{1'b0}};
    end

    assign ghost_from_previous[1:0] = 2'b00;
  endgenerate

  // Register the lane lists
  // The crossing of every stage is voted, because it picks the result entry
  // and its tag.
  msf_tmr_reg #(
      .WIDTH(1 + SEQ_W)
  ) u_list_crossing (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({snap_valid && !resync_load, snap_seq}),
      .q       ({list_valid_reg, list_seq_reg}),
      .mismatch(mismatch[0])
  );

  always @(posedge clk) begin
    list_key_reg <= lane_list;
  end

  // Merge the lists, one level a cycle. The last level is left unregistered
  // because the result buffer write is its stage register, which keeps the
  // large build inside the nine-cycle read budget.
  generate
    for (level = 1; level <= NUM_LEVELS; level = level + 1) begin : gen_level
      localparam IN_LEN = list_length(level - 1);
      localparam OUT_LEN = list_length(level);
      localparam NUM_NODES = NUM_SLOPES >> level;

      wire in_valid;
      wire [SEQ_W-1:0] in_seq;
      wire [2*NUM_NODES*IN_LEN*KEY_W-1:0] in_key;
      wire [2*NUM_NODES-1:0] in_ovf;
      wire [NUM_NODES*OUT_LEN*KEY_W-1:0] merged_key;
      wire [NUM_NODES-1:0] merged_ovf;
      wire stage_valid;
      wire [SEQ_W-1:0] stage_seq;
      wire [NUM_NODES*OUT_LEN*KEY_W-1:0] stage_key;
      wire [NUM_NODES-1:0] stage_ovf;

      // Take the lists of the level below
      if (level == 1) begin : gen_from_lanes
        assign in_valid = list_valid_reg;
        assign in_seq   = list_seq_reg;
        assign in_key   = list_key_reg;
        assign in_ovf   = {(2 * NUM_NODES) {1'b0}};
      end else begin : gen_from_level
        assign in_valid = gen_level[level-1].stage_valid;
        assign in_seq   = gen_level[level-1].stage_seq;
        assign in_key   = gen_level[level-1].stage_key;
        assign in_ovf   = gen_level[level-1].stage_ovf;
      end

      for (node = 0; node < NUM_NODES; node = node + 1) begin : gen_node
        msf_rank_merge #(
            .KEY_W  (KEY_W),
            .IN_LEN (IN_LEN),
            .OUT_LEN(OUT_LEN)
        ) u_merge (
            .a_key  (in_key[(2*node)*IN_LEN*KEY_W+:IN_LEN*KEY_W]),
            .a_ovf  (in_ovf[2*node]),
            .b_key  (in_key[(2*node+1)*IN_LEN*KEY_W+:IN_LEN*KEY_W]),
            .b_ovf  (in_ovf[2*node+1]),
            .out_key(merged_key[node*OUT_LEN*KEY_W+:OUT_LEN*KEY_W]),
            .out_ovf(merged_ovf[node])
        );
      end

      // Register every level but the last
      if (level < NUM_LEVELS) begin : gen_register
        wire valid_reg;
        wire [SEQ_W-1:0] seq_reg;
        reg [NUM_NODES*OUT_LEN*KEY_W-1:0] key_reg;
        reg [NUM_NODES-1:0] ovf_reg;

        msf_tmr_reg #(
            .WIDTH(1 + SEQ_W)
        ) u_level_crossing (
            .clk     (clk),
            .rst     (rst),
            .en      (1'b1),
            .d       ({in_valid && !resync_load, in_seq}),
            .q       ({valid_reg, seq_reg}),
            .mismatch(mismatch[level])
        );

        always @(posedge clk) begin
          key_reg <= merged_key;
          ovf_reg <= merged_ovf;
        end

        assign stage_valid = valid_reg;
        assign stage_seq   = seq_reg;
        assign stage_key   = key_reg;
        assign stage_ovf   = ovf_reg;
      end else begin : gen_root
        assign stage_valid = in_valid;
        assign stage_seq   = in_seq;
        assign stage_key   = merged_key;
        assign stage_ovf   = merged_ovf;
      end
    end
  endgenerate

  assign root_valid = gen_level[NUM_LEVELS].stage_valid && !resync_load;
  assign root_seq   = gen_level[NUM_LEVELS].stage_seq;
  assign root_key   = gen_level[NUM_LEVELS].stage_key;
  assign root_ovf   = gen_level[NUM_LEVELS].stage_ovf[0];

endmodule
