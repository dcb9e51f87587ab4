module tsn_secded_enc #(
    parameter int unsigned DataW = 64,
    // smallest Hamming width for DataW plus one (8 for 64, 7 for 39, 6 for 26 and 13), and
    // every module that sizes a codeword repeats this rule
    localparam int unsigned CheckW = (DataW < 3) ? DataW + 2 : $clog2(
        DataW + $clog2(DataW) + 1
    ) + 1,
    localparam int unsigned CodeW = DataW + CheckW
) (
    input  logic [DataW-1:0] data,
    output logic [CodeW-1:0] code
);

  typedef logic [CheckW-1:0][DataW-1:0] rows_t;

  // hsiao columns of odd weight three and up, lightest first
  function automatic rows_t hsiao_rows();
    rows_t                  rows;
    int unsigned            column;
    logic        [CheckW:0] value;
    rows   = '0;
    column = 0;
    for (int weight = 3; weight <= CheckW; weight += 2) begin
      for (int v = 0; v < (1 << CheckW); v++) begin
        value = (CheckW + 1)'(v);
        if ($countones(value) == weight && column < DataW) begin
          for (int i = 0; i < CheckW; i++) begin
            rows[i][column] = value[i];
          end
          column++;
        end
      end
    end
    return rows;
  endfunction

  localparam rows_t Rows = hsiao_rows();

  logic [CheckW-1:0] check;

  always_comb begin
    for (int i = 0; i < CheckW; i++) begin
      check[i] = ^(data & Rows[i]);
    end
  end

  assign code = {check, data};

endmodule
