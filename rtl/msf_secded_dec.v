// SECDED decoder

module msf_secded_dec #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  [DATA_W+CHECK_W-1:0] code,
    output [        DATA_W-1:0] data,
    output                      single_err,
    output                      double_err
);

  `include "msf_secded.vh"

  localparam HAMMING_W = CHECK_W - 1;
  localparam CODE_LAST = DATA_W + HAMMING_W;

  wire [   DATA_W-1:0] stored_data;
  wire [HAMMING_W-1:0] stored_hamming;
  wire [HAMMING_W-1:0] syndrome;
  wire [   DATA_W-1:0] flip;
  wire                 parity_err;
  wire                 position_valid;

  assign stored_data = code[DATA_W-1:0];
  assign stored_hamming = code[DATA_W+:HAMMING_W];

  genvar check_index;
  genvar data_index;

  // Syndrome over the covered data positions
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      wire [DATA_W-1:0] covered;
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_cover
        assign covered[data_index] = ((secded_data_pos(data_index) >> check_index) & 1) != 0;
      end
      assign syndrome[check_index] = stored_hamming[check_index] ^ (^(stored_data & covered));
    end

    // Flip the data bit the syndrome points at
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_flip
      assign flip[data_index] = parity_err && ({{(32 - HAMMING_W) {1'b0}}, syndrome} == secded_data_pos(
          data_index
      ));
    end
  endgenerate

  assign parity_err = ^code;

  // A syndrome past the last position can only come from several errors.
  // A syndrome of one bit names a check bit, which can sit past the last
  // data position when the data is short (10-bit offsets with 5 check bits).
  wire syndrome_in_code = {{(32 - HAMMING_W) {1'b0}}, syndrome} <= CODE_LAST;
  wire syndrome_one_bit = (syndrome & (syndrome - 1'b1)) == {HAMMING_W{1'b0}};
  assign position_valid = syndrome_in_code || syndrome_one_bit;

  assign data = stored_data ^ flip;
  assign single_err = parity_err && position_valid;
  assign double_err = (!parity_err && (syndrome != {HAMMING_W{1'b0}})) || (parity_err && !position_valid);

endmodule
