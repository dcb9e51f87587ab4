module tsn_stream_id_hash #(
    parameter int unsigned KeyW = 320,
    parameter int unsigned SetW = 8
) (
    input  logic [KeyW-1:0] key,
    output logic [SetW-1:0] set
);

  localparam int unsigned CrcW = 16;
  localparam logic [CrcW-1:0] Poly = 16'h1021;

  typedef logic [CrcW-1:0][KeyW-1:0] masks_t;

  // CRC-16 with init 0 shifted over the key from its top bit down, so each CRC bit is the
  // parity of a fixed key mask and leading zero bits leave the result unchanged
  function automatic masks_t crc_masks();
    masks_t masks;
    logic [KeyW-1:0] feedback;
    masks = '0;
    for (int i = KeyW - 1; i >= 0; i--) begin
      feedback = masks[CrcW-1];
      feedback[i] = ~feedback[i];
      for (int b = CrcW - 1; b > 0; b--) begin
        masks[b] = masks[b-1] ^ (Poly[b] ? feedback : '0);
      end
      masks[0] = feedback;
    end
    return masks;
  endfunction

  localparam masks_t Masks = crc_masks();

  logic [CrcW-1:0] crc;

  always_comb begin
    for (int b = 0; b < CrcW; b++) begin
      crc[b] = ^(key & Masks[b]);
    end
    set = '0;
    for (int b = 0; b < CrcW; b++) begin
      set[b%SetW] = set[b%SetW] ^ crc[b];
    end
  end

endmodule
