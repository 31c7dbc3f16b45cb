// SECDED code model for table deposits

// Keep testbench code out of the RTL coverage
/* verilator coverage_off */

package msf_ecc_pkg;

  localparam int MaxDataW = 128;
  localparam int MaxCodeW = MaxDataW + 9;

  // Table word widths
  localparam int MaskDataW = 32;
  localparam int MaskCheckW = 7;
  localparam int CoefDataW = 120;
  localparam int CoefCheckW = 8;
  localparam int OffsetCheckW = 6;

  // Code position of data bit i: positions count from 1 and skip powers of two
  // The three functions here are kept out of line, because Verilator would
  // otherwise expand them and unroll their loops at every deposit in a test.
  function automatic int data_position(int data_index);
    /*verilator no_inline_task*/
    int position = 2;
    int count = -1;
    while (count < data_index) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  // Encode to {parity, hamming, data}
  function automatic logic [MaxCodeW-1:0] encode(logic [MaxDataW-1:0] data, int data_w,
                                                 int check_w);
    /*verilator no_inline_task*/
    logic [MaxCodeW-1:0] code = '0;
    logic [7:0] hamming = '0;
    int position;
    for (int i = 0; i < data_w; i++) begin
      code[i]  = data[i];
      position = data_position(i);
      for (int check = 0; check < check_w - 1; check++) begin
        if (((position >> check) & 1) != 0) hamming[check] ^= data[i];
      end
    end
    for (int check = 0; check < check_w - 1; check++) code[data_w+check] = hamming[check];
    code[data_w+check_w-1] = ^code;
    return code;
  endfunction

  // Classify a stored word: 0 clean, 1 single error, 2 double error
  function automatic int classify(logic [MaxCodeW-1:0] code, int data_w, int check_w);
    /*verilator no_inline_task*/
    logic [MaxDataW-1:0] data = '0;
    logic [MaxCodeW-1:0] clean;
    int distance = 0;
    logic parity = 1'b0;
    for (int i = 0; i < data_w; i++) data[i] = code[i];
    clean = encode(data, data_w, check_w);
    for (int i = 0; i < data_w + check_w; i++) begin
      distance += int'(clean[i] != code[i]);
      parity ^= code[i];
    end
    if (distance == 0) return 0;
    if (parity) return 1;
    return 2;
  endfunction

  // Extended Hamming (8,4) codeword of a fast-command code
  function automatic logic [7:0] fcmd_codeword(logic [3:0] code);
    logic [7:0] word;
    word[1] = code[0] ^ code[1] ^ code[3];
    word[2] = code[0] ^ code[2] ^ code[3];
    word[3] = code[0];
    word[4] = code[1] ^ code[2] ^ code[3];
    word[5] = code[1];
    word[6] = code[2];
    word[7] = code[3];
    word[0] = ^word[7:1];
    return word;
  endfunction

endpackage

/* verilator coverage_on */
