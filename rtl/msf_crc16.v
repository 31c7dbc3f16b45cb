// Parallel CRC-16

`include "msf_defs.vh"

module msf_crc16 #(
    parameter DATA_W = 272
) (
    input  [DATA_W-1:0] data,
    output [      15:0] crc
);

  localparam CRC_W = 16;
  localparam [CRC_W-1:0] POLY = `MSF_CRC_POLY;
  localparam [CRC_W-1:0] INIT = `MSF_CRC_INIT;

  // Advance the register by one zero bit
  function [CRC_W-1:0] crc_shift;
    input [CRC_W-1:0] state;
    begin
      crc_shift = {state[CRC_W-2:0], 1'b0} ^ (state[CRC_W-1] ? POLY : {CRC_W{1'b0}});
    end
  endfunction

  // Data bits that feed one CRC bit. Data bit j is followed by j more bits,
  // so its column is the polynomial shifted j times.
  function [DATA_W-1:0] data_taps;
    input [3:0] crc_bit;
    integer j;
    reg [CRC_W-1:0] column;
    begin
      data_taps = {DATA_W{1'b0}};
      column = POLY;
      for (j = 0; j < DATA_W; j = j + 1) begin
        data_taps[j] = column[crc_bit];
        column = crc_shift(column);
      end
    end
  endfunction

  // Contribution of the initial value
  function [CRC_W-1:0] init_term;
    input integer length;
    integer j;
    begin
      init_term = INIT;
      for (j = 0; j < length; j = j + 1) begin
        init_term = crc_shift(init_term);
      end
    end
  endfunction

  localparam [CRC_W-1:0] INIT_TERM = init_term(DATA_W);

  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < CRC_W; crc_bit = crc_bit + 1) begin : g_bit
      localparam [3:0] BIT_INDEX = crc_bit;
      localparam [DATA_W-1:0] TAPS = data_taps(BIT_INDEX);
      assign crc[crc_bit] = INIT_TERM[crc_bit] ^ (^(data & TAPS));
    end
  endgenerate

endmodule
