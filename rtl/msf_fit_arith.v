// Fit product pipeline

`include "msf_defs.vh"

module msf_fit_arith #(
    parameter COEF_W    = `MSF_COEF_W,
    parameter OP_W      = 24,
    parameter ROUND_BIT = 21,
    parameter SUM_W     = COEF_W + OP_W + 1
) (
    input                      clk,
    input  signed [COEF_W-1:0] coef_a,
    input  signed [COEF_W-1:0] coef_b,
    input  signed [  OP_W-1:0] op_a,
    input  signed [  OP_W-1:0] op_b,
    output signed [ SUM_W-1:0] sum
);

  // Coefficients split into two unsigned 14-bit digits and a signed top digit,
  // operands into an unsigned 12-bit digit and a signed top digit, so that no
  // partial product is wider than 15 x 13 bits.
  localparam COEF_DIGIT_W = 14;
  localparam OP_DIGIT_W = 12;
  localparam COEF_TOP_W = COEF_W - 2 * COEF_DIGIT_W;
  localparam OP_TOP_W = OP_W - OP_DIGIT_W;
  localparam PP_W = COEF_DIGIT_W + OP_DIGIT_W + 4;
  localparam DIGIT_SUM_W = PP_W + OP_DIGIT_W + 3;

  // Split coefficients and operands into digits
  wire signed [COEF_DIGIT_W:0] a_digit0 = {1'b0, coef_a[COEF_DIGIT_W-1:0]};
  wire signed [COEF_DIGIT_W:0] a_digit1 = {1'b0, coef_a[2*COEF_DIGIT_W-1:COEF_DIGIT_W]};
  wire signed [COEF_TOP_W-1:0] a_digit2 = coef_a[COEF_W-1:2*COEF_DIGIT_W];
  wire signed [COEF_DIGIT_W:0] b_digit0 = {1'b0, coef_b[COEF_DIGIT_W-1:0]};
  wire signed [COEF_DIGIT_W:0] b_digit1 = {1'b0, coef_b[2*COEF_DIGIT_W-1:COEF_DIGIT_W]};
  wire signed [COEF_TOP_W-1:0] b_digit2 = coef_b[COEF_W-1:2*COEF_DIGIT_W];
  wire signed [OP_DIGIT_W:0] x_digit0 = {1'b0, op_a[OP_DIGIT_W-1:0]};
  wire signed [OP_TOP_W-1:0] x_digit1 = op_a[OP_W-1:OP_DIGIT_W];
  wire signed [OP_DIGIT_W:0] y_digit0 = {1'b0, op_b[OP_DIGIT_W-1:0]};
  wire signed [OP_TOP_W-1:0] y_digit1 = op_b[OP_W-1:OP_DIGIT_W];

  // Form partial products
  reg signed [PP_W-1:0] pa00_reg;
  reg signed [PP_W-1:0] pa01_reg;
  reg signed [PP_W-1:0] pa10_reg;
  reg signed [PP_W-1:0] pa11_reg;
  reg signed [PP_W-1:0] pa20_reg;
  reg signed [PP_W-1:0] pa21_reg;
  reg signed [PP_W-1:0] pb00_reg;
  reg signed [PP_W-1:0] pb01_reg;
  reg signed [PP_W-1:0] pb10_reg;
  reg signed [PP_W-1:0] pb11_reg;
  reg signed [PP_W-1:0] pb20_reg;
  reg signed [PP_W-1:0] pb21_reg;

  always @(posedge clk) begin
    pa00_reg <= a_digit0 * x_digit0;
    pa01_reg <= a_digit0 * x_digit1;
    pa10_reg <= a_digit1 * x_digit0;
    pa11_reg <= a_digit1 * x_digit1;
    pa20_reg <= a_digit2 * x_digit0;
    pa21_reg <= a_digit2 * x_digit1;
    pb00_reg <= b_digit0 * y_digit0;
    pb01_reg <= b_digit0 * y_digit1;
    pb10_reg <= b_digit1 * y_digit0;
    pb11_reg <= b_digit1 * y_digit1;
    pb20_reg <= b_digit2 * y_digit0;
    pb21_reg <= b_digit2 * y_digit1;
  end

  // Sign-extend partial products
  wire signed [DIGIT_SUM_W-1:0] pa00 = {{(DIGIT_SUM_W - PP_W) {pa00_reg[PP_W-1]}}, pa00_reg};
  wire signed [DIGIT_SUM_W-1:0] pa01 = {{(DIGIT_SUM_W - PP_W) {pa01_reg[PP_W-1]}}, pa01_reg};
  wire signed [DIGIT_SUM_W-1:0] pa10 = {{(DIGIT_SUM_W - PP_W) {pa10_reg[PP_W-1]}}, pa10_reg};
  wire signed [DIGIT_SUM_W-1:0] pa11 = {{(DIGIT_SUM_W - PP_W) {pa11_reg[PP_W-1]}}, pa11_reg};
  wire signed [DIGIT_SUM_W-1:0] pa20 = {{(DIGIT_SUM_W - PP_W) {pa20_reg[PP_W-1]}}, pa20_reg};
  wire signed [DIGIT_SUM_W-1:0] pa21 = {{(DIGIT_SUM_W - PP_W) {pa21_reg[PP_W-1]}}, pa21_reg};
  wire signed [DIGIT_SUM_W-1:0] pb00 = {{(DIGIT_SUM_W - PP_W) {pb00_reg[PP_W-1]}}, pb00_reg};
  wire signed [DIGIT_SUM_W-1:0] pb01 = {{(DIGIT_SUM_W - PP_W) {pb01_reg[PP_W-1]}}, pb01_reg};
  wire signed [DIGIT_SUM_W-1:0] pb10 = {{(DIGIT_SUM_W - PP_W) {pb10_reg[PP_W-1]}}, pb10_reg};
  wire signed [DIGIT_SUM_W-1:0] pb11 = {{(DIGIT_SUM_W - PP_W) {pb11_reg[PP_W-1]}}, pb11_reg};
  wire signed [DIGIT_SUM_W-1:0] pb20 = {{(DIGIT_SUM_W - PP_W) {pb20_reg[PP_W-1]}}, pb20_reg};
  wire signed [DIGIT_SUM_W-1:0] pb21 = {{(DIGIT_SUM_W - PP_W) {pb21_reg[PP_W-1]}}, pb21_reg};
  wire signed [DIGIT_SUM_W-1:0] round_half = 1 <<< ROUND_BIT;

  // Reduce three addends to a sum and a carry word
  function automatic [2*DIGIT_SUM_W-1:0] compress;
    input [DIGIT_SUM_W-1:0] first;
    input [DIGIT_SUM_W-1:0] second;
    input [DIGIT_SUM_W-1:0] third;
    begin
      compress = {
        ((first & second) | (first & third) | (second & third)) << 1, first ^ second ^ third
      };
    end
  endfunction

  // Sum per coefficient digit
  // Each digit sum goes through carry-save compressors and one carry
  // propagate add, which keeps the stage to a single wide add in series.
  wire [2*DIGIT_SUM_W-1:0] d0_first = compress(pa00, pa01 <<< OP_DIGIT_W, pb00);
  wire [2*DIGIT_SUM_W-1:0] d0_second = compress(
      d0_first[DIGIT_SUM_W-1:0], d0_first[2*DIGIT_SUM_W-1:DIGIT_SUM_W], pb01 <<< OP_DIGIT_W
  );
  wire [2*DIGIT_SUM_W-1:0] d0_third = compress(
      d0_second[DIGIT_SUM_W-1:0], d0_second[2*DIGIT_SUM_W-1:DIGIT_SUM_W], round_half
  );
  wire [2*DIGIT_SUM_W-1:0] d1_first = compress(pa10, pa11 <<< OP_DIGIT_W, pb10);
  wire [2*DIGIT_SUM_W-1:0] d1_second = compress(
      d1_first[DIGIT_SUM_W-1:0], d1_first[2*DIGIT_SUM_W-1:DIGIT_SUM_W], pb11 <<< OP_DIGIT_W
  );
  wire [2*DIGIT_SUM_W-1:0] d2_first = compress(pa20, pa21 <<< OP_DIGIT_W, pb20);
  wire [2*DIGIT_SUM_W-1:0] d2_second = compress(
      d2_first[DIGIT_SUM_W-1:0], d2_first[2*DIGIT_SUM_W-1:DIGIT_SUM_W], pb21 <<< OP_DIGIT_W
  );

  reg signed [DIGIT_SUM_W-1:0] digit0_reg;
  reg signed [DIGIT_SUM_W-1:0] digit1_reg;
  reg signed [DIGIT_SUM_W-1:0] digit2_reg;

  always @(posedge clk) begin
    digit0_reg <= d0_third[DIGIT_SUM_W-1:0] + d0_third[2*DIGIT_SUM_W-1:DIGIT_SUM_W];
    digit1_reg <= d1_second[DIGIT_SUM_W-1:0] + d1_second[2*DIGIT_SUM_W-1:DIGIT_SUM_W];
    digit2_reg <= d2_second[DIGIT_SUM_W-1:0] + d2_second[2*DIGIT_SUM_W-1:DIGIT_SUM_W];
  end

  // Add the middle digit
  wire signed [SUM_W-1:0] digit0 = {
    {(SUM_W - DIGIT_SUM_W) {digit0_reg[DIGIT_SUM_W-1]}}, digit0_reg
  };
  wire signed [SUM_W-1:0] digit1 = {
    {(SUM_W - DIGIT_SUM_W) {digit1_reg[DIGIT_SUM_W-1]}}, digit1_reg
  };
  reg signed [SUM_W-1:0] low_reg;
  reg signed [DIGIT_SUM_W-1:0] top_reg;

  always @(posedge clk) begin
    low_reg <= digit0 + (digit1 <<< COEF_DIGIT_W);
    top_reg <= digit2_reg;
  end

  // Add the top digit
  wire signed [SUM_W-1:0] top = {{(SUM_W - DIGIT_SUM_W) {top_reg[DIGIT_SUM_W-1]}}, top_reg};
  reg signed  [SUM_W-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= low_reg + (top <<< (2 * COEF_DIGIT_W));
  end

  assign sum = sum_reg;

endmodule
