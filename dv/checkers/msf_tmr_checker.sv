// Voted register checker

module msf_tmr_checker #(
    parameter WIDTH = 1
) (
    input             clk,
    input             rst,
    input             en,
    input [WIDTH-1:0] d,
    input [WIDTH-1:0] q,
    input             mismatch,
    input [WIDTH-1:0] copy_a,
    input [WIDTH-1:0] copy_b,
    input [WIDTH-1:0] copy_c
);

  wire [WIDTH-1:0] majority = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  wire             differ = (copy_a != copy_b) || (copy_a != copy_c);

  int              index;

  // Enter this register in the injector's list
  initial index = msf_upset_pkg::enroll($sformatf("%m"), WIDTH);

  // Flip one bit of one copy when the injector picks this register
  // The flip lands between clock edges, as an upset would, so the next edge sees it. Either
  // request slot can name the register.
  always @(negedge clk) begin
    for (int slot = 0; slot < msf_upset_pkg::Slots; slot++) begin
      if (msf_upset_pkg::pending_register[slot] == index) begin
        case (msf_upset_pkg::pending_copy[slot])
          0: u_copy_a.value_reg[msf_upset_pkg::pending_bit[slot]%WIDTH] =
              ~u_copy_a.value_reg[msf_upset_pkg::pending_bit[slot]%WIDTH];
          1: u_copy_b.value_reg[msf_upset_pkg::pending_bit[slot]%WIDTH] =
              ~u_copy_b.value_reg[msf_upset_pkg::pending_bit[slot]%WIDTH];
          default:
          u_copy_c.value_reg[msf_upset_pkg::pending_bit[slot]%WIDTH] =
              ~u_copy_c.value_reg[msf_upset_pkg::pending_bit[slot]%WIDTH];
        endcase
        msf_upset_pkg::pending_register[slot] = -1;
      end
    end
  end

  // Count corrections seen at the register
  always @(posedge clk) begin
    if (!rst && differ) msf_upset_pkg::differences_seen++;
  end

  // The output is the bitwise vote
  a_vote :
  assert property (@(posedge clk) disable iff (rst) q == majority)
  else $error("tmr: q %h, majority %h", q, majority);

  a_mismatch :
  assert property (@(posedge clk) disable iff (rst) mismatch == differ)
  else $error("tmr: mismatch %b with copies %h %h %h", mismatch, copy_a, copy_b, copy_c);

  // A difference is gone one cycle later, with every copy holding the corrected value
  a_corrected :
  assert property (@(posedge clk) disable iff (rst)
      differ |=> !differ && copy_a == $past(en ? d : majority))
  else $error("tmr: copies %h %h %h one cycle after a difference", copy_a, copy_b, copy_c);

endmodule

bind msf_tmr_reg msf_tmr_checker #(
    .WIDTH(WIDTH)
) u_tmr_checker (
    .clk(clk),
    .rst(rst),
    .en(en),
    .d(d),
    .q(q),
    .mismatch(mismatch),
    .copy_a(u_copy_a.value_reg),
    .copy_b(u_copy_b.value_reg),
    .copy_c(u_copy_c.value_reg)
);
