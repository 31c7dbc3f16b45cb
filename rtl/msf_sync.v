// Input synchronizer wrapper

module msf_sync #(
    parameter WIDTH = 1,
    parameter RESET_VALUE = 1'b1
) (
    input              clk,
    input              rst,
    input  [WIDTH-1:0] async_in,
    output [WIDTH-1:0] sync_out
);

  reg [WIDTH-1:0] meta_reg;
  reg [WIDTH-1:0] sync_reg;

  // Two flip-flop stages
  always @(posedge clk) begin
    if (rst) begin
      meta_reg <= {WIDTH{RESET_VALUE}};
      sync_reg <= {WIDTH{RESET_VALUE}};
    end else begin
      meta_reg <= async_in;
      sync_reg <= meta_reg;
    end
  end

  assign sync_out = sync_reg;

endmodule
