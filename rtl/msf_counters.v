// Event counters

`include "msf_defs.vh"

module msf_counters (
    input                                          clk,
    input                                          rst,
    input  [`MSF_NUM_COUNTERS*`MSF_CNT_STEP_W-1:0] inc,
    output [     `MSF_NUM_COUNTERS*`MSF_CNT_W-1:0] counters,
    output [                  `MSF_CNT_STEP_W-1:0] vote_mismatch_count
);

  localparam CNT_W = `MSF_CNT_W;
  localparam STEP_W = `MSF_CNT_STEP_W;
  localparam NUM_COUNTERS = `MSF_NUM_COUNTERS;

  wire [NUM_COUNTERS*CNT_W-1:0] count_reg;
  wire [NUM_COUNTERS-1:0] count_mismatch;

  // One voted register per counter, so that each correction counts
  genvar index;
  generate
    for (index = 0; index < NUM_COUNTERS; index = index + 1) begin : gen_counter
      wire [CNT_W:0] sum = {1'b0, count_reg[index*CNT_W+:CNT_W]} +
          {{(CNT_W + 1 - STEP_W) {1'b0}}, inc[index*STEP_W+:STEP_W]};

      // Add with saturation at all ones
      wire [CNT_W-1:0] count_next = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];

      msf_tmr_reg #(
          .WIDTH(CNT_W)
      ) u_count (
          .clk(clk),
          .rst(rst),
          .en(1'b1),
          .d(count_next),
          .q(count_reg[index*CNT_W+:CNT_W]),
          .mismatch(count_mismatch[index])
      );
    end
  endgenerate

  // Count the counters corrected in this cycle
  wire [STEP_W-1:0] mismatch_sum;
  reg  [STEP_W-1:0] vote_mismatch_count_reg;

  msf_count_ones #(
      .IN_W (NUM_COUNTERS),
      .OUT_W(STEP_W)
  ) u_mismatch_count (
      .bits (count_mismatch),
      .count(mismatch_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_count_reg <= {STEP_W{1'b0}};
    end else begin
      vote_mismatch_count_reg <= mismatch_sum;
    end
  end

  assign counters = count_reg;
  assign vote_mismatch_count = vote_mismatch_count_reg;

endmodule
