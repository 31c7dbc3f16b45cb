// Voted register proof

module formal_tmr #(
    parameter             WIDTH       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input             clk,
    input             rst,
    input             en,
    input [WIDTH-1:0] d
);

  wire [WIDTH-1:0] q;
  wire             mismatch;

  msf_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_reg (
      .clk     (clk),
      .rst     (rst),
      .en      (en),
      .d       (d),
      .q       (q),
      .mismatch(mismatch)
  );

  wire [WIDTH-1:0] copy_a = u_reg.u_copy_a.value_reg;
  wire [WIDTH-1:0] copy_b = u_reg.u_copy_b.value_reg;
  wire [WIDTH-1:0] copy_c = u_reg.u_copy_c.value_reg;

  wire [WIDTH-1:0] majority = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  wire             differ = (copy_a != copy_b) || (copy_a != copy_c);
  wire             two_agree = (copy_a == copy_b) || (copy_a == copy_c) || (copy_b == copy_c);

  // Start from any state in which one copy at most is upset
  // The start state is left free, so one step of this proof covers every
  // state and every input at once.
  reg              checking = 1'b0;
  reg  [WIDTH-1:0] expected;

  always @(*) begin
    if (!checking) begin
      assume (two_agree);
    end
  end

  // Record the value every copy must hold next
  always @(posedge clk) begin
    checking <= 1'b1;
    if (rst) begin
      expected <= RESET_VALUE;
    end else if (en) begin
      expected <= d;
    end else begin
      expected <= majority;
    end
  end

  // Check the vote and the mismatch report in every state
  always @(*) begin
    assert (q == majority);
    assert (mismatch == differ);
  end

  // Check that every copy holds the corrected value one cycle later
  always @(*) begin
    if (checking) begin
      assert (copy_a == expected);
      assert (copy_b == expected);
      assert (copy_c == expected);
    end
  end

endmodule
