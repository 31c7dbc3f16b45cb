// CRC of both builds' frames

module msf_m64_crcs (
    input  [271:0] large_data,
    input  [127:0] small_data,
    output [ 15:0] large_crc,
    output [ 15:0] small_crc
);

  msf_crc16 #(
      .DATA_W(272)
  ) u_large (
      .data(large_data),
      .crc (large_crc)
  );

  msf_crc16 #(
      .DATA_W(128)
  ) u_small (
      .data(small_data),
      .crc (small_crc)
  );

endmodule
