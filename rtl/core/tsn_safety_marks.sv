module tsn_safety_marks #(
    parameter  int unsigned Words  = 16,
    localparam int unsigned WordW  = 64,
    localparam int unsigned IndexW = $clog2(Words),
    localparam int unsigned CheckW = 8,
    localparam int unsigned CodeW  = WordW + CheckW
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                              wr_valid,
    input  logic            [     IndexW-1:0] wr_index,
    input  logic            [      WordW-1:0] wr_data,
    input  logic            [            1:0] wr_inject,
    input  logic            [     IndexW-1:0] rd_index,
    output logic            [      WordW-1:0] rd_data,
    output logic                              rd_double,
    output logic            [Words*WordW-1:0] marks,
    output tsn_pkg::fault_t                   fault
);

  logic [Words-1:0][CodeW-1:0] code_q;
  logic [Words-1:0][WordW-1:0] data;
  logic [Words-1:0] single;
  logic [Words-1:0] double;
  logic [Words-1:0] reported_q;
  logic [CodeW-1:0] wr_code;
  logic [CodeW-1:0] fix_code;
  logic pick_valid;
  logic [IndexW-1:0] pick;
  logic fix_valid_q;
  logic [IndexW-1:0] fix_index_q;
  logic [WordW-1:0] fix_data_q;
  logic [Words-1:0] fixing_q;

  tsn_secded_enc #(
      .DataW(WordW)
  ) u_wr_enc (
      .data(wr_data),
      .code(wr_code)
  );

  // all words are decoded in every cycle because the filter needs every mark at once
  for (genvar word = 0; word < Words; word++) begin : g_word
    tsn_secded_dec #(
        .DataW(WordW)
    ) u_dec (
        .code      (code_q[word]),
        .data      (data[word]),
        .single_err(single[word]),
        .double_err(double[word])
    );
  end

  // One word per cycle is reported, and a single-bit error is written back corrected in the
  // next cycle. The word is left out of that cycle's pick, because it was reported already.
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int word = Words - 1; word >= 0; word--) begin
      if ((single[word] || (double[word] && !reported_q[word])) && !fixing_q[word]) begin
        pick_valid = 1'b1;
        pick = IndexW'(word);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
      fix_index_q <= '0;
      fixing_q <= '0;
    end else begin
      fix_valid_q <= pick_valid && single[pick] && !(wr_valid && wr_index == pick);
      fix_index_q <= pick;
      fixing_q <= '0;
      if (pick_valid && single[pick] && !(wr_valid && wr_index == pick)) begin
        fixing_q[pick] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    fix_data_q <= data[pick];
  end

  tsn_secded_enc #(
      .DataW(WordW)
  ) u_fix_enc (
      .data(fix_data_q),
      .code(fix_code)
  );

  // the code of an all-zero word is all zero, so the reset value is a valid empty table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= '0;
      reported_q <= '0;
    end else begin
      if (fix_valid_q && !(wr_valid && wr_index == fix_index_q)) begin
        code_q[fix_index_q] <= fix_code;
      end
      if (pick_valid && double[pick]) begin
        reported_q[pick] <= 1'b1;
      end
      if (wr_valid) begin
        code_q[wr_index] <= wr_code ^ CodeW'({wr_inject[1], wr_inject[1] || wr_inject[0]});
        reported_q[wr_index] <= 1'b0;
      end
    end
  end

  // a word with an uncorrectable error marks no stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks <= '0;
      fault <= '0;
    end else begin
      for (int word = 0; word < Words; word++) begin
        marks[word*WordW+:WordW] <= double[word] ? '0 : data[word];
      end
      fault <= '0;
      fault.unit <= tsn_pkg::UnitSafety;
      if (pick_valid) begin
        fault.valid <= 1'b1;
        fault.fault_class <= double[pick] ? tsn_pkg::FaultUncorrectable : tsn_pkg::FaultCorrected;
        fault.index <= 16'h0100 | 16'(pick);
      end
    end
  end

  assign rd_data   = data[rd_index];
  assign rd_double = double[rd_index];

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |=> fault.valid);
  assert property (@(posedge clk) disable iff (!rst_n) !wr_valid && pick_valid && single[pick] |=>
                   fix_valid_q && fix_index_q == $past(
      pick
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid_q && !wr_valid |=> !single[$past(
      fix_index_q
  )]);

endmodule
