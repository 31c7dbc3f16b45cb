// Fit residuals and squares

`include "msf_defs.vh"

module msf_fit_residual #(
    parameter NUM_LAYERS = 8,
    parameter VAL_W      = 13,
    parameter INTER_W    = 15,
    parameter SLOPE_FRAC = 6,
    parameter ERR_ABS_W  = 11,
    parameter SQ_W       = 2 * ERR_ABS_W
) (
    input                                     clk,
    input                                     bank,
    input         [2*NUM_LAYERS*`MSF_Z_W-1:0] z_pos,
    input         [     NUM_LAYERS*VAL_W-1:0] value,
    input         [           NUM_LAYERS-1:0] mask,
    input  signed [     `MSF_FIT_SLOPE_W-1:0] slope,
    input  signed [              INTER_W-1:0] intercept,
    output        [      NUM_LAYERS*SQ_W-1:0] square,
    output                                    square_big
);

  localparam Z_W = `MSF_Z_W;
  localparam RES_W = INTER_W + 1;
  localparam SZ_W = `MSF_FIT_SLOPE_W + Z_W;
  localparam ERR_W = RES_W + SLOPE_FRAC + 1;

  // Subtract the intercept and weight the slope by z
  reg signed [Z_W-1:0] layer_z;
  reg signed [VAL_W-1:0] layer_value;
  reg [NUM_LAYERS*RES_W-1:0] res_next;
  reg [NUM_LAYERS*SZ_W-1:0] sz_next;
  reg [NUM_LAYERS*RES_W-1:0] res_reg;
  reg [NUM_LAYERS*SZ_W-1:0] sz_reg;

  always @(*) begin : residual_inputs
    integer layer;
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      layer_z = bank ? z_pos[(NUM_LAYERS+layer)*Z_W+:Z_W] : z_pos[layer*Z_W+:Z_W];
      layer_value = value[layer*VAL_W+:VAL_W];
      res_next[layer*RES_W+:RES_W] = {{(RES_W - VAL_W) {layer_value[VAL_W-1]}}, layer_value}
          - {intercept[INTER_W-1], intercept};
      sz_next[layer*SZ_W+:SZ_W] = slope * layer_z;
    end
  end

  always @(posedge clk) begin
    res_reg <= res_next;
    sz_reg  <= sz_next;
  end

  // Form residuals, clamp large ones
  localparam signed [ERR_W-1:0] ERR_LIMIT = 1 << ERR_ABS_W;
  reg signed [RES_W-1:0] res_item;
  reg signed [SZ_W-1:0] sz_item;
  reg signed [ERR_W-1:0] err;
  reg err_big;
  reg [NUM_LAYERS*ERR_ABS_W-1:0] err_abs_next;
  reg err_big_next;
  reg [NUM_LAYERS*ERR_ABS_W-1:0] err_abs_reg;
  reg err_big_reg;

  always @(*) begin : residuals
    integer layer;
    err_big_next = 1'b0;
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      res_item = res_reg[layer*RES_W+:RES_W];
      sz_item = sz_reg[layer*SZ_W+:SZ_W];
      err = {res_item[RES_W-1], res_item, {SLOPE_FRAC{1'b0}}} - {{(ERR_W - SZ_W) {sz_item[SZ_W-1]}}, sz_item};
      err_big = mask[layer] && (err >= ERR_LIMIT || err <= -ERR_LIMIT);
      err_big_next = err_big_next || err_big;
      err_abs_next[layer*ERR_ABS_W+:ERR_ABS_W] = mask[layer] && !err_big
          ? (err[ERR_W-1] ? -err[ERR_ABS_W-1:0] : err[ERR_ABS_W-1:0]) : {ERR_ABS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    err_abs_reg <= err_abs_next;
    err_big_reg <= err_big_next;
  end

  // Square residuals
  reg [NUM_LAYERS*SQ_W-1:0] square_reg;
  reg square_big_reg;

  always @(posedge clk) begin : squares
    integer layer;
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin
      square_reg[layer*SQ_W+:SQ_W] <= err_abs_reg[layer*ERR_ABS_W+:ERR_ABS_W]
          * err_abs_reg[layer*ERR_ABS_W+:ERR_ABS_W];
    end
    square_big_reg <= err_big_reg;
  end

  assign square = square_reg;
  assign square_big = square_big_reg;

endmodule
