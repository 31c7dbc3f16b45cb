// Fast-command source model

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

module msf_fcmd_source (
    input             clk,
    input             rst,
    input      [31:0] cycle_count,
    output reg        s_fcmd_valid,
    output reg [ 7:0] s_fcmd_data
);

  import msf_tb_pkg::*;

  // Codewords waiting for their cycle
  bit [7:0] pending[int];
  int sent;

  // Send a 4-bit code in a crossing and phase of the current reset, with the codeword bits
  // set in flip inverted (0 for a clean codeword). The call returns at once, and the command
  // is driven in its cycle. Only one command can be sent in a cycle. In reset, crossing 0
  // phase 0 is the first cycle after reset ends.
  function automatic void send(int xing, int phase, int code, int flip = 0);
    send_raw(xing, phase, msf_ecc_pkg::fcmd_codeword(4'(code)) ^ 8'(flip));
  endfunction

  // Send any byte in a crossing and phase
  function automatic void send_raw(int xing, int phase, bit [7:0] data);
    int cycle = XingCycles * xing + phase;
    if (phase < 0 || phase >= XingCycles) begin
      tb_error($sformatf("fast command phase %0d out of range", phase));
    end else if (cycle < int'(cycle_count) + (rst ? 0 : 1)) begin
      tb_error($sformatf("fast command for crossing %0d phase %0d is already past", xing, phase));
    end else if (pending.exists(cycle)) begin
      tb_error($sformatf("two fast commands for crossing %0d phase %0d", xing, phase));
    end else begin
      pending[cycle] = data;
    end
  endfunction

  // Drop every command not yet sent
  function automatic void flush();
    pending.delete();
  endfunction

  initial begin
    s_fcmd_valid = 1'b0;
    s_fcmd_data  = 8'h00;
    sent = 0;
  end

  // Drive each command in its cycle
  // Sample reset just after the falling edge, because the testbench releases reset on that
  // edge and a command for the first cycle after reset must see it released. Out of reset,
  // send_raw takes no command for the current cycle, so an idle cycle skips that extra time
  // step, which would otherwise evaluate the whole design once more in every cycle.
  always @(negedge clk) begin
    int cycle;
    if (rst || pending.exists(int'(cycle_count)) || s_fcmd_valid || s_fcmd_data != 8'h00) begin
      #1ps;
      cycle = rst ? -1 : int'(cycle_count);
      if (pending.exists(cycle)) begin
        s_fcmd_valid <= 1'b1;
        s_fcmd_data  <= pending[cycle];
        pending.delete(cycle);
      end else begin
        s_fcmd_valid <= 1'b0;
        s_fcmd_data  <= 8'h00;
      end
    end
  end

  // Log every transfer
  always @(posedge clk) begin
    if (!rst && s_fcmd_valid) begin
      $fdisplay(log_fd, "K %0d %0d %02h", cycle_count / XingCycles, cycle_count % XingCycles,
                s_fcmd_data);
      sent++;
    end
  end

endmodule

/* verilator coverage_on */
