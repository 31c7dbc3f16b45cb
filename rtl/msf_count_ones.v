// Set-bit count

module msf_count_ones #(
    parameter IN_W  = 4,
    parameter OUT_W = 3
) (
    input  [ IN_W-1:0] bits,
    output [OUT_W-1:0] count
);

  reg     [OUT_W-1:0] sum;
  integer             index;

  // Add the set bits
  always @* begin
    sum = {OUT_W{1'b0}};
    for (index = 0; index < IN_W; index = index + 1) begin
      sum = sum + {{(OUT_W - 1) {1'b0}}, bits[index]};
    end
  end

  assign count = sum;

endmodule
