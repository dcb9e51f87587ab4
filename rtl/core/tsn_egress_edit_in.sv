module tsn_egress_edit_in (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                       rd_rsp_valid,
    // the link field belongs to the scheduler
    // verilator lint_off UNUSEDSIGNAL
    input  tsn_pkg::cell_rd_rsp_t      rd_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       edit_valid,
    input  tsn_egress_pkg::edit_desc_t edit_desc,
    output logic                       edit_credit,

    output logic                                          pass_valid,
    output tsn_egress_pkg::pass_t                         pass,
    output logic                  [tsn_pkg::BeatBits-1:0] pass_data,
    output logic                                          single_err,

    input  tsn_pkg::scrub_req_t scrub_req,
    output tsn_pkg::scrub_rsp_t scrub_rsp,
    output logic                scrub_double
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned Depth = EditDepth;
  localparam int unsigned AddrW = $clog2(Depth);

  // returned cell, paired with its record one cycle later; a close record comes alone
  logic [CellBits-1:0] cell_q;
  logic [ContextW-1:0] cell_ctx_q;
  logic cell_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_ctx_q <= '0;
      cell_bad_q <= 1'b0;
    end else begin
      cell_bad_q <= rd_rsp_valid && rd_rsp.uncorrectable;
      if (rd_rsp_valid) begin
        cell_ctx_q <= rd_rsp.context_id;
      end
    end
  end

  // wide data register qualified by edit_valid
  always_ff @(posedge clk) begin
    if (rd_rsp_valid) begin
      cell_q <= rd_rsp.data;
    end
  end

  // entry control in flops, beats in four banks
  edit_desc_t [Depth-1:0] desc_q;
  logic [Depth-1:0][ContextW-1:0] ctx_q;
  logic [Depth-1:0] bad_q;
  logic [AddrW-1:0] wptr_q;
  logic [AddrW-1:0] rptr_q;
  logic [AddrW:0] count_q;
  logic pop;

  logic [CellBeats-1:0] bank_re;
  logic [CellBeats-1:0] bank_rd_valid;
  logic [CellBeats-1:0][BeatBits-1:0] bank_rdata;
  logic [CellBeats-1:0] bank_single;
  logic [CellBeats-1:0] bank_double;
  logic [2:0] seq_q;

  // scrub of one beat of a waiting cell, index entry × 4 + beat
  // Free entries hold no data and are never written after reset, so a request for one is
  // answered at once without a read.
  logic [AddrW-1:0] scrub_entry;
  logic [1:0] scrub_bank;
  logic scrub_take;
  logic scrub_read;
  logic scrub_busy_q;
  logic [2:1] scrub_read_q;
  logic scrub_other_q;
  logic [AddrW-1:0] scrub_entry_q;
  logic [1:0] scrub_bank_q;
  logic scrub_written_q;
  logic scrub_hit;
  logic scrub_wanted;
  logic scrub_fix;
  logic [AddrW-1:0] scrub_offset;

  assign scrub_entry = scrub_req.index[AddrW+1:2];
  assign scrub_bank = scrub_req.index[1:0];
  assign scrub_offset = scrub_entry - rptr_q;
  assign scrub_rsp.ready = !scrub_busy_q && !bank_re[scrub_bank];
  assign scrub_take = scrub_req.valid && scrub_rsp.ready;
  assign scrub_read = scrub_take && scrub_req.table_sel == 4'd0 &&
      32'(scrub_req.index) < CellBeats * Depth && (AddrW + 1)'(scrub_offset) < count_q;

  assign scrub_hit = scrub_read_q != '0 && edit_valid && wptr_q == scrub_entry_q;
  assign scrub_wanted = scrub_read_q[2] && bank_single[scrub_bank_q] &&
      !bank_double[scrub_bank_q] && !scrub_written_q && !scrub_hit;
  assign scrub_fix = scrub_wanted && !edit_valid;
  assign scrub_double = scrub_read_q[2] && bank_double[scrub_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q <= 1'b0;
      scrub_read_q <= '0;
      scrub_other_q <= 1'b0;
      scrub_entry_q <= '0;
      scrub_bank_q <= '0;
      scrub_written_q <= 1'b0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      if (scrub_take) begin
        scrub_busy_q <= 1'b1;
      end else if (scrub_rsp.done) begin
        scrub_busy_q <= 1'b0;
      end
      scrub_read_q <= {scrub_read_q[1], scrub_read};
      scrub_other_q <= scrub_take && !scrub_read;
      scrub_rsp.done <= scrub_read_q[2] || scrub_other_q;
      scrub_rsp.cancelled <= (scrub_read_q[2] && (scrub_written_q || scrub_hit)) ||
          (scrub_wanted && !scrub_fix);
      if (scrub_read) begin
        scrub_entry_q <= scrub_entry;
        scrub_bank_q <= scrub_bank;
        scrub_written_q <= edit_valid && wptr_q == scrub_entry;
      end else begin
        scrub_written_q <= scrub_written_q || scrub_hit;
      end
    end
  end

  for (genvar k = 0; k < CellBeats; k++) begin : g_bank
    logic fix;

    assign fix = scrub_fix && scrub_bank_q == 2'(k);

    tsn_ram_1r1w #(
        .Depth(Depth),
        .Width(BeatBits),
        .Ecc  (1'b1)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .we        (edit_valid || fix),
        .waddr     (edit_valid ? wptr_q : scrub_entry_q),
        .wdata     (edit_valid ? cell_q[k*BeatBits+:BeatBits] : bank_rdata[k]),
        .inject    (2'b00),
        .re        (bank_re[k] || (scrub_read && scrub_bank == 2'(k))),
        .raddr     (bank_re[k] ? rptr_q : scrub_entry),
        .rd_valid  (bank_rd_valid[k]),
        .rdata     (bank_rdata[k]),
        .err_single(bank_single[k]),
        .err_double(bank_double[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q  <= '0;
      ctx_q   <= '0;
      bad_q   <= '0;
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      if (edit_valid) begin
        desc_q[wptr_q] <= edit_desc;
        ctx_q[wptr_q] <= edit_desc.context_id;
        bad_q[wptr_q] <= cell_bad_q && !edit_desc.close;
        wptr_q <= wptr_q + 1'b1;
      end
      if (pop) begin
        rptr_q <= rptr_q + 1'b1;
      end
      count_q <= count_q + (AddrW + 1)'(edit_valid) - (AddrW + 1)'(pop);
    end
  end

  // beat sequencer: the valid beats of the head cell, then a flush pass when the frame needs
  // one more output beat than its input beats give
  edit_desc_t head;
  logic head_valid;
  logic [BeatCountW-1:0] left;
  logic [2:0] beats;
  logic extra;
  pass_kind_e kind;
  logic last_pass;
  pass_t seq_pass;

  assign head = desc_q[rptr_q];
  assign head_valid = (count_q != '0);
  assign left = head.in_beats - {head.cell_index, 2'b00};
  assign beats = (left > BeatCountW'(4)) ? 3'd4 : 3'(left);
  assign extra = head.last_cell && head.extra_beat;

  always_comb begin
    if (head.close) begin
      kind = PassClose;
      last_pass = 1'b1;
    end else if (seq_q < beats) begin
      kind = PassData;
      last_pass = (seq_q + 3'd1 == beats) && !extra;
    end else begin
      kind = PassFlush;
      last_pass = 1'b1;
    end
  end

  always_comb begin
    logic [BeatCountW-1:0] beat;
    beat = {head.cell_index, 2'b00} + BeatCountW'(seq_q);
    seq_pass.kind = kind;
    seq_pass.context_id = ctx_q[rptr_q];
    seq_pass.desc = head;
    seq_pass.beat = beat;
    seq_pass.first = (kind == PassData) && (beat == '0);
    seq_pass.last_in = (kind == PassData) && (beat + 1'b1 == head.in_beats);
    seq_pass.data_end = (kind == PassData) && (beat == head.data_end_beat);
    seq_pass.before_end = (beat < head.data_end_beat);
    seq_pass.cell_start = (seq_q == '0);
    seq_pass.fin = (kind != PassData) || (last_pass && head.last_cell);
    seq_pass.bad = bad_q[rptr_q] && (kind == PassData);
  end

  assign pop = head_valid && last_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (head_valid) begin
      seq_q <= last_pass ? '0 : seq_q + 3'd1;
    end
  end

  always_comb begin
    bank_re = '0;
    if (head_valid && kind == PassData) begin
      bank_re[seq_q[1:0]] = 1'b1;
    end
  end

  // two cycles of ram latency
  logic r1_valid_q;
  logic r2_valid_q;
  pass_t r1_pass_q;
  pass_t r2_pass_q;
  logic [1:0] r1_bank_q;
  logic [1:0] r2_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q  <= 1'b0;
      r2_valid_q  <= 1'b0;
      r1_pass_q   <= '0;
      r2_pass_q   <= '0;
      r1_bank_q   <= '0;
      r2_bank_q   <= '0;
      edit_credit <= 1'b0;
    end else begin
      r1_valid_q  <= head_valid;
      r2_valid_q  <= r1_valid_q;
      r1_pass_q   <= seq_pass;
      r2_pass_q   <= r1_pass_q;
      r1_bank_q   <= seq_q[1:0];
      r2_bank_q   <= r1_bank_q;
      edit_credit <= pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
      pass <= '0;
      single_err <= 1'b0;
    end else begin
      pass_valid <= r2_valid_q;
      pass <= r2_pass_q;
      single_err <= |bank_single;
      if (r2_pass_q.kind == PassData && bank_double[r2_bank_q]) begin
        pass.bad <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pass_data <= bank_rdata[r2_bank_q];
  end

  assert property (@(posedge clk) disable iff (!rst_n) edit_valid |-> count_q < (AddrW + 1)'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid_q && r2_pass_q.kind == PassData |-> bank_rd_valid[r2_bank_q]);
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid && !edit_desc.close |-> $past(
      rd_rsp_valid
  ) && cell_ctx_q == edit_desc.context_id);

endmodule
