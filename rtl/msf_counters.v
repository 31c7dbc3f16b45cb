// Event counters

`include "msf_defs.vh"

module msf_counters (
    input                                         clk,
    input                                         rst,
    input  [`MSF_NUM_COUNTERS*`MSF_CNT_INC_W-1:0] inc,
    output [    `MSF_NUM_COUNTERS*`MSF_CNT_W-1:0] counters,
    output                                        vote_mismatch
);

  localparam CNT_W = `MSF_CNT_W;
  localparam INC_W = `MSF_CNT_INC_W;
  localparam NUM_COUNTERS = `MSF_NUM_COUNTERS;

  wire    [NUM_COUNTERS*CNT_W-1:0] count_reg;
  reg     [NUM_COUNTERS*CNT_W-1:0] count_next;
  reg     [               CNT_W:0] sum;
  integer                          index;

  // Add with saturation at all ones
  always @(*) begin
    count_next = count_reg;
    sum = {(CNT_W + 1) {1'b0}};
    for (index = 0; index < NUM_COUNTERS; index = index + 1) begin
      sum = {1'b0, count_reg[index*CNT_W+:CNT_W]} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc[index*INC_W+:INC_W]};
      if (sum[CNT_W]) begin
        count_next[index*CNT_W+:CNT_W] = {CNT_W{1'b1}};
      end else begin
        count_next[index*CNT_W+:CNT_W] = sum[CNT_W-1:0];
      end
    end
  end

  // Vote every counter
  wire count_mismatch;

  msf_tmr_reg #(
      .WIDTH(NUM_COUNTERS * CNT_W)
  ) u_count (
      .clk(clk),
      .rst(rst),
      .en(1'b1),
      .d(count_next),
      .q(count_reg),
      .mismatch(count_mismatch)
  );

  reg vote_mismatch_reg;

  always @(posedge clk) begin
    if (rst) begin
      vote_mismatch_reg <= 1'b0;
    end else begin
      vote_mismatch_reg <= count_mismatch;
    end
  end

  assign counters = count_reg;
  assign vote_mismatch = vote_mismatch_reg;

endmodule
