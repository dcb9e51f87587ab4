module tsn_crc32_256 (
    input  logic [ 31:0] crc_i,
    input  logic [255:0] data,
    input  logic [  5:0] count,
    output logic [ 31:0] crc_o
);

  tsn_crc32 #(
      .Bytes(32)
  ) u_crc (
      .crc_i(crc_i),
      .data (data),
      .count(count),
      .crc_o(crc_o)
  );

endmodule
