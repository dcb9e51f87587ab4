module tsn_crc32_64 (
    input  logic [31:0] crc_i,
    input  logic [63:0] data,
    input  logic [ 3:0] count,
    output logic [31:0] crc_o
);

  tsn_crc32 #(
      .Bytes(8)
  ) u_crc (
      .crc_i(crc_i),
      .data (data),
      .count(count),
      .crc_o(crc_o)
  );

endmodule
