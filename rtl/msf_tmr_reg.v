// Triple-voted register

module msf_tmr_reg #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst,
    input              en,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q,
    output             mismatch
);

  wire [WIDTH-1:0] copy_a;
  wire [WIDTH-1:0] copy_b;
  wire [WIDTH-1:0] copy_c;
  wire [WIDTH-1:0] load_value;

  // Write back the voted value when not loading
  assign load_value = en ? d : q;

  // Each copy is its own instance so synthesis cannot merge the three
  msf_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_a (
      .clk(clk),
      .rst(rst),
      .d  (load_value),
      .q  (copy_a)
  );

  msf_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_b (
      .clk(clk),
      .rst(rst),
      .d  (load_value),
      .q  (copy_b)
  );

  msf_tmr_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_c (
      .clk(clk),
      .rst(rst),
      .d  (load_value),
      .q  (copy_c)
  );

  // Bitwise majority
  assign q = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);

  assign mismatch = |((copy_a ^ copy_b) | (copy_a ^ copy_c));

endmodule
