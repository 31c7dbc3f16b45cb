// Gate-level reset check

`timescale 1ns / 1ps

module tb_reset #(
    parameter NUM_PORTS = 2,
    parameter STRIP_W = 6,
    parameter LINK_W = 16,
    parameter RESET_CYCLES = 8,
    parameter CHECK_CYCLES = 2000
);

  reg clk;
  reg rst;
  wire [NUM_PORTS-1:0] s_hit_ready;
  wire [LINK_W-1:0] m_link_data;
  wire i2c_sda_oe;
  wire cal_pulse;
  integer cycle;
  integer unknown_cycles;
  integer first_unknown;

  msf_top dut (
      .clk(clk),
      .rst(rst),
      .s_hit_valid({NUM_PORTS{1'b0}}),
      .s_hit_ready(s_hit_ready),
      .s_hit_layer({NUM_PORTS{1'b0}}),
      .s_hit_strip({(NUM_PORTS * STRIP_W) {1'b0}}),
      .s_hit_pair({NUM_PORTS{1'b0}}),
      .s_hit_bcid({(NUM_PORTS * 12) {1'b0}}),
      .s_hit_bcr({(NUM_PORTS * 3) {1'b0}}),
      .m_link_data(m_link_data),
      .s_fcmd_valid(1'b0),
      .s_fcmd_data(8'h00),
      .i2c_scl(1'b1),
      .i2c_sda(1'b1),
      .i2c_sda_oe(i2c_sda_oe),
      .i2c_addr(7'h2A),
      .cal_pulse(cal_pulse)
  );

  // Clock at 360 MHz
  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  // Report an output that is not 0 or 1
  task check_outputs;
    begin
      if (^{s_hit_ready, m_link_data, i2c_sda_oe, cal_pulse} === 1'bx) begin
        if (unknown_cycles < 10) begin
          $display(
              "gl-reset: cycle %0d unknown s_hit_ready %b m_link_data %b i2c_sda_oe %b cal_pulse %b",
              cycle, s_hit_ready, m_link_data, i2c_sda_oe, cal_pulse);
        end
        if (unknown_cycles == 0) first_unknown = cycle;
        unknown_cycles = unknown_cycles + 1;
      end
    end
  endtask

  initial begin
    unknown_cycles = 0;
    first_unknown = -1;

    // Hold reset from the unknown start
    rst = 1'b1;
    $display("gl-reset: reset held for %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    #0.5 rst = 1'b0;

    // Sample every cycle after reset, away from the clock edge
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs;
      if (cycle % 500 == 0) $display("gl-reset: cycle %0d link word %h", cycle, m_link_data);
    end

    if (unknown_cycles == 0) begin
      $display("gl-reset: control outputs known in all %0d cycles after reset", CHECK_CYCLES);
      $display("PASS");
    end else begin
      $display("gl-reset: %0d of %0d cycles had an unknown output, the first at cycle %0d",
               unknown_cycles, CHECK_CYCLES, first_unknown);
      $display("FAIL");
    end
    $finish;
  end

endmodule
