// Fit road and hit choice

`include "msf_defs.vh"

module msf_fit_road #(
    parameter NUM_LAYERS    = 8,
    parameter NUM_SLOPES    = 64,
    parameter HB_SLOTS      = 8,
    parameter CENT_W        = 12,
    parameter BIN_W         = 7,
    parameter LAYER_W       = $clog2(NUM_LAYERS),
    parameter SLOPE_W       = $clog2(NUM_SLOPES),
    parameter OFFSET_W      = CENT_W + 1,
    parameter OFFSET_CODE_W = OFFSET_W + `MSF_ECC_OFFSET_W,
    parameter VAL_W         = CENT_W + 1,
    parameter ZV_W          = `MSF_Z_W + VAL_W,
    parameter NUM_W         = LAYER_W + 1
) (
    input clk,

    input               issue_bank,
    input [SLOPE_W-1:0] issue_slope,
    input [  BIN_W-1:0] issue_bin,
    input               road_bank,
    input               pick_bank,
    input [  BIN_W-1:0] pick_bin,

    input [2*NUM_LAYERS*NUM_SLOPES*OFFSET_CODE_W-1:0] offsets,
    input [                2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos,
    input [                        2*`MSF_ROAD_W-1:0] road_width,

    input [       NUM_LAYERS*HB_SLOTS-1:0] hb_rd_valid,
    input [NUM_LAYERS*HB_SLOTS*CENT_W-1:0] hb_rd_centroid,

    output                        issue_offset_err,
    output [      NUM_LAYERS-1:0] pick_mask,
    output [NUM_LAYERS*VAL_W-1:0] hit_value,
    output [ NUM_LAYERS*ZV_W-1:0] hit_weighted,
    output [      NUM_LAYERS-1:0] hit_mask,
    output [           NUM_W-1:0] hit_count
);

  localparam Z_W = `MSF_Z_W;
  localparam CENTRE_W = CENT_W + 2;
  localparam TABLE_ROWS = 2 * NUM_SLOPES;
  localparam [4:0] BIN_HALF = 5'd16;

  // Centre the road of every layer
  // One decoded entry of both banks selects the offset, which keeps the
  // fanout of the bank register small.
  wire [CENTRE_W-1:0] issue_base = {{(CENTRE_W - BIN_W - 5) {1'b0}}, issue_bin, BIN_HALF};
  wire [TABLE_ROWS-1:0] issue_row_hot = {{(TABLE_ROWS - 1) {1'b0}}, 1'b1} << {issue_bank, issue_slope};
  wire [NUM_LAYERS*CENTRE_W-1:0] centre_next;
  reg [NUM_LAYERS*CENTRE_W-1:0] centre_reg;
  reg [NUM_LAYERS*OFFSET_CODE_W-1:0] issue_codes;
  reg [OFFSET_CODE_W-1:0] row_code;
  wire [NUM_LAYERS-1:0] issue_offset_double;

  always @(*) begin : road_codes
    integer layer;
    integer row;
    issue_codes = {NUM_LAYERS * OFFSET_CODE_W{1'b0}};
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      for (row = 0; row < TABLE_ROWS; row = row + 1) begin
        row_code = offsets[(((row/NUM_SLOPES)*NUM_LAYERS+layer)*NUM_SLOPES+row%NUM_SLOPES)*OFFSET_CODE_W+:OFFSET_CODE_W];
        issue_codes[layer*OFFSET_CODE_W+:OFFSET_CODE_W] = issue_codes[layer*OFFSET_CODE_W+:OFFSET_CODE_W] |
            ({OFFSET_CODE_W{issue_row_hot[row]}} & row_code);
      end
    end
  end

  // Correct the selected offset of every layer
  genvar gc;
  generate
    for (gc = 0; gc < NUM_LAYERS; gc = gc + 1) begin : g_road_offset
      wire [OFFSET_W-1:0] issue_offset;
      /* verilator lint_off UNUSEDSIGNAL */
      // A single error is corrected in place and never reported by a reader.
      wire issue_offset_single;
      /* verilator lint_on UNUSEDSIGNAL */

      msf_secded_dec #(
          .DATA_W (OFFSET_W),
          .CHECK_W(`MSF_ECC_OFFSET_W)
      ) u_offset_dec (
          .code(issue_codes[gc*OFFSET_CODE_W+:OFFSET_CODE_W]),
          .data(issue_offset),
          .single_err(issue_offset_single),
          .double_err(issue_offset_double[gc])
      );

      assign centre_next[gc*CENTRE_W+:CENTRE_W] = issue_base +
          {{(CENTRE_W - OFFSET_W) {issue_offset[OFFSET_W-1]}}, issue_offset};
    end
  endgenerate

  assign issue_offset_err = |issue_offset_double;

  always @(posedge clk) begin
    centre_reg <= centre_next;
  end

  // Choose the nearest hit per layer
  wire [`MSF_ROAD_W-1:0] road_limit = road_bank ? road_width[`MSF_ROAD_W+:`MSF_ROAD_W]
      : road_width[0+:`MSF_ROAD_W];
  wire [NUM_LAYERS-1:0] pick_hit;
  wire [NUM_LAYERS*CENT_W-1:0] pick_centroid;

  genvar gl;
  generate
    for (gl = 0; gl < NUM_LAYERS; gl = gl + 1) begin : g_layer
      msf_fit_select #(
          .HB_SLOTS(HB_SLOTS),
          .CENT_W  (CENT_W),
          .CENTRE_W(CENTRE_W)
      ) u_select (
          .clk          (clk),
          .road_centre  (centre_reg[gl*CENTRE_W+:CENTRE_W]),
          .road_width   (road_limit),
          .slot_valid   (hb_rd_valid[gl*HB_SLOTS+:HB_SLOTS]),
          .slot_centroid(hb_rd_centroid[gl*HB_SLOTS*CENT_W+:HB_SLOTS*CENT_W]),
          .hit          (pick_hit[gl]),
          .centroid     (pick_centroid[gl*CENT_W+:CENT_W])
      );
    end
  endgenerate

  assign pick_mask = pick_hit;

  // Offset hits from the bin centre, weight by z
  wire [CENT_W-1:0] pick_base = {pick_bin, BIN_HALF};
  reg signed [VAL_W-1:0] value;
  reg signed [Z_W-1:0] pick_z;
  reg [NUM_W-1:0] count_next;
  reg [NUM_LAYERS*VAL_W-1:0] value_next;
  reg [NUM_LAYERS*ZV_W-1:0] weighted_next;
  reg [NUM_LAYERS*VAL_W-1:0] value_reg;
  reg [NUM_LAYERS*ZV_W-1:0] weighted_reg;
  reg [NUM_LAYERS-1:0] mask_reg;
  reg [NUM_W-1:0] count_reg;

  always @(*) begin : hit_values
    integer layer;
    count_next = {NUM_W{1'b0}};
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      value = pick_hit[layer] ? $signed({1'b0, pick_centroid[layer*CENT_W+:CENT_W]}) -
          $signed({1'b0, pick_base}) : {VAL_W{1'b0}};
      pick_z = pick_bank ? z_pos[(NUM_LAYERS+layer)*Z_W+:Z_W] : z_pos[layer*Z_W+:Z_W];
      value_next[layer*VAL_W+:VAL_W] = value;
      weighted_next[layer*ZV_W+:ZV_W] = value * pick_z;
      count_next = count_next + pick_hit[layer];
    end
  end

  always @(posedge clk) begin
    value_reg <= value_next;
    weighted_reg <= weighted_next;
    mask_reg <= pick_hit;
    count_reg <= count_next;
  end

  assign hit_value = value_reg;
  assign hit_weighted = weighted_reg;
  assign hit_mask = mask_reg;
  assign hit_count = count_reg;

endmodule
