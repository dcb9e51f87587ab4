module tsn_secded_dec #(
    parameter int unsigned DataW = 64,
    localparam int unsigned CheckW = (DataW < 3) ? DataW + 2 : $clog2(
        DataW + $clog2(DataW) + 1
    ) + 1,
    localparam int unsigned CodeW = DataW + CheckW
) (
    input  logic [CodeW-1:0] code,
    output logic [DataW-1:0] data,
    output logic             single_err,
    output logic             double_err
);

  typedef logic [CheckW-1:0][DataW-1:0] rows_t;
  typedef logic [DataW-1:0][CheckW-1:0] columns_t;

  // same matrix as tsn_secded_enc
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

  function automatic columns_t transpose(input rows_t rows);
    columns_t columns;
    for (int i = 0; i < CheckW; i++) begin
      for (int j = 0; j < DataW; j++) begin
        columns[j][i] = rows[i][j];
      end
    end
    return columns;
  endfunction

  localparam rows_t Rows = hsiao_rows();
  localparam columns_t Columns = transpose(Rows);

  logic [DataW-1:0] data_in;
  logic [CheckW-1:0] check_in;
  logic [CheckW-1:0] syndrome;
  logic [DataW-1:0] flip;
  logic syndrome_odd;
  logic [CheckW-1:0] unit_syndrome;
  logic check_bit_err;

  assign data_in  = code[DataW-1:0];
  assign check_in = code[CodeW-1:DataW];

  always_comb begin
    for (int i = 0; i < CheckW; i++) begin
      syndrome[i] = ^(data_in & Rows[i]) ^ check_in[i];
    end
  end

  always_comb begin
    for (int j = 0; j < DataW; j++) begin
      flip[j] = syndrome == Columns[j];
    end
  end

  // an odd syndrome that matches no column comes from three or more flipped bits, so it is
  // reported as uncorrectable together with the even ones
  assign syndrome_odd = ^syndrome;
  always_comb begin
    for (int i = 0; i < CheckW; i++) begin
      unit_syndrome[i] = syndrome == CheckW'(1 << i);
    end
  end

  assign check_bit_err = |unit_syndrome;
  assign data = data_in ^ flip;
  assign single_err = syndrome_odd & (check_bit_err | (|flip));
  assign double_err = (|syndrome) & ~single_err;

endmodule
