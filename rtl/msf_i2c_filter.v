// I2C line spike filter

module msf_i2c_filter #(
    parameter SAMPLES = 19,
    parameter COUNT_W = $clog2(SAMPLES)
) (
    input  clk,
    input  rst,
    input  line_in,
    output level,
    output rise,
    output fall,
    output mismatch
);

  localparam STATE_W = COUNT_W + 3;

  wire [COUNT_W-1:0] count_reg;
  wire               level_reg;
  wire               rise_reg;
  wire               fall_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                level_next;
  reg                rise_next;
  reg                fall_next;
  wire               differ;

  assign differ = line_in != level_reg;

  // Take the new level after SAMPLES equal samples
  always @* begin
    count_next = {COUNT_W{1'b0}};
    level_next = level_reg;
    rise_next  = 1'b0;
    fall_next  = 1'b0;
    if (differ) begin
      if (count_reg == SAMPLES - 1) begin
        level_next = line_in;
        rise_next  = line_in;
        fall_next  = !line_in;
      end else begin
        count_next = count_reg + 1'b1;
      end
    end
  end

  // Voted filter state, idle bus high after reset
  msf_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE({{COUNT_W{1'b0}}, 3'b100})
  ) u_state (
      .clk     (clk),
      .rst     (rst),
      .en      (1'b1),
      .d       ({count_next, level_next, rise_next, fall_next}),
      .q       ({count_reg, level_reg, rise_reg, fall_reg}),
      .mismatch(mismatch)
  );

  assign level = level_reg;
  assign rise  = rise_reg;
  assign fall  = fall_reg;

endmodule
