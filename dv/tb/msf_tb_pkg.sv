// Top-level testbench shared items

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

package msf_tb_pkg;

  // Run log and error tally
  int log_fd = 0;
  int error_count = 0;

  // Schedule constants
  localparam int XingCycles = 9;
  localparam int InitXings = 64;
  localparam int FrameDelay = 14;
  localparam int FirstFrameXing = InitXings + FrameDelay;
  localparam int FrameWords = 9;
  localparam int DefaultOrbit = 3564;

  // Report a check failure
  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR: %s", message);
  endfunction

  // Advance CRC-16 by one bit
  function automatic logic [15:0] crc16_bit(logic [15:0] crc, logic data_bit);
    logic feedback;
    feedback = crc[15] ^ data_bit;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc = crc ^ 16'h1021;
    return crc;
  endfunction

  // Advance CRC-16 by one byte, most significant bit first
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] data);
    for (int i = 7; i >= 0; i--) crc = crc16_bit(crc, data[i]);
    return crc;
  endfunction

  // Check the CRC against its known check value
  function automatic void crc16_self_test();
    string text = "123456789";
    logic [15:0] crc = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) crc = crc16_byte(crc, text[i]);
    if (crc != 16'h29B1) tb_error($sformatf("CRC self-test gave %04h", crc));
  endfunction

endpackage

/* verilator coverage_on */
