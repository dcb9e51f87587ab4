module tsn_crc32 #(
    parameter  int unsigned Bytes  = 8,
    localparam int unsigned MsgW   = 8 * Bytes,
    localparam int unsigned CountW = $clog2(Bytes) + 1
) (
    input  logic [      31:0] crc_i,
    input  logic [  MsgW-1:0] data,
    input  logic [CountW-1:0] count,
    output logic [      31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  typedef logic [31:0][MsgW-1:0] rows_t;

  // row i lists the message bits that reach crc bit i from a zero start
  function automatic rows_t crc_rows();
    rows_t            state;
    logic  [MsgW-1:0] feedback;
    state = '0;
    for (int j = 0; j < MsgW; j++) begin
      feedback = state[0];
      feedback[j] = ~feedback[j];
      for (int k = 0; k < 31; k++) begin
        state[k] = state[k+1] ^ (Poly[k] ? feedback : '0);
      end
      state[31] = Poly[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam rows_t Rows = crc_rows();

  // the incoming crc is folded into the first four bytes and the valid bytes are moved to the
  // top of the word, because leading zero bytes leave a zero crc unchanged and the full-width
  // matrix then serves every count
  logic [CountW-2:0] shift;
  logic [MsgW-1:0] folded;
  logic [MsgW-1:0] aligned;
  logic [31:0] carry;

  assign shift  = ~(CountW - 1)'(count - 1'b1);
  assign folded = data ^ MsgW'(crc_i);

  always_comb begin
    aligned = folded;
    for (int b = CountW - 2; b >= 0; b--) begin
      if (shift[b]) begin
        aligned = aligned << (8 * (1 << b));
      end
    end
  end

  // crc bytes beyond a short count pass straight through
  always_comb begin
    carry = '0;
    for (int n = 1; n < 4; n++) begin
      carry |= {32{count == CountW'(n)}} & (crc_i >> (8 * n));
    end
  end

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      crc_o[i] = ^(aligned & Rows[i]) ^ carry[i];
    end
  end

  if (Bytes < 4 || (Bytes & (Bytes - 1)) != 0) begin : g_bad_bytes
    $error("tsn_crc32 needs a power of two of at least four bytes");
  end

endmodule
