// SECDED encoder

module msf_secded_enc #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  [        DATA_W-1:0] data,
    output [DATA_W+CHECK_W-1:0] code
);

  `include "msf_secded.vh"

  localparam HAMMING_W = CHECK_W - 1;

  wire [HAMMING_W-1:0] hamming;

  genvar check_index;
  genvar data_index;

  // Hamming bits over the data positions they cover
  generate
    for (check_index = 0; check_index < HAMMING_W; check_index = check_index + 1) begin : g_check
      wire [DATA_W-1:0] covered;
      for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_cover
        assign covered[data_index] = ((secded_data_pos(data_index) >> check_index) & 1) != 0;
      end
      assign hamming[check_index] = ^(data & covered);
    end
  endgenerate

  // Overall parity makes the codeword even
  assign code = {^{data, hamming}, hamming, data};

endmodule
