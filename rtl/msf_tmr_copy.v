// One copy of a voted register

module msf_tmr_copy #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  reg [WIDTH-1:0] value_reg;

  always @(posedge clk) begin
    if (rst) begin
      value_reg <= RESET_VALUE;
    end else begin
      value_reg <= d;
    end
  end

  assign q = value_reg;

endmodule
