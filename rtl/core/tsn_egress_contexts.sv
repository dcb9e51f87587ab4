module tsn_egress_contexts #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NC = tsn_pkg::num_sources(Cfg),
    localparam int unsigned CtxIdxW = $clog2(NC),
    localparam int unsigned InflightW = tsn_egress_pkg::InflightW,
    localparam int unsigned BeatCountW = tsn_egress_pkg::BeatCountW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // dequeue and frame information
    input logic                                              deq_load,
    input logic                       [         CtxIdxW-1:0] deq_ctx,
    input logic                                              deq_flush,
    input logic                       [ tsn_pkg::ClassW-1:0] deq_class,
    input logic                                              info_valid,
    input logic                       [         CtxIdxW-1:0] info_ctx,
    input logic                                              frame_valid,
    input logic                       [         CtxIdxW-1:0] frame_ctx,
    input logic                                              frame_flush,
    input logic                       [tsn_pkg::CellIdW-1:0] frame_head,
    input logic                       [                 3:0] frame_cells,
    input logic                       [                 3:0] frame_copies,
    input tsn_egress_pkg::edit_desc_t                        frame_desc,

    // ports
    input logic [NP-1:0] down,
    input logic [NP-1:0] flush_event,

    // read issue and response
    input logic                         rd_load,
    input logic [          CtxIdxW-1:0] rd_ctx,
    input logic                         rd_discard,
    input logic [                  2:0] rd_resv,
    input logic                         rsp_valid,
    input logic [tsn_pkg::ContextW-1:0] rsp_context,
    input logic [ tsn_pkg::CellIdW-1:0] rsp_next,

    // editor and transmit fifo writes
    input  logic                                               tx_valid,
    input  logic                       [tsn_pkg::ContextW-1:0] tx_context,
    input  logic                                               fin_valid,
    input  logic                       [tsn_pkg::ContextW-1:0] fin_context,
    input  logic                       [       BeatCountW-1:0] fin_refund,
    input  logic                                               edit_credit,
    output logic                                               edit_valid,
    output tsn_egress_pkg::edit_desc_t                         edit_desc,

    // context state
    output logic [NC-1:0]                       idle,
    output logic [NC-1:0]                       active,
    output logic [NC-1:0]                       flush,
    output logic [NC-1:0]                       flush_due,
    output logic [NC-1:0]                       outst,
    output logic [NC-1:0]                       known,
    output logic [NC-1:0]                       deq_flushed,
    output logic [NC-1:0][ tsn_pkg::ClassW-1:0] ctx_class,
    output logic [NC-1:0][tsn_pkg::CellIdW-1:0] cell_id,
    output logic [NC-1:0][                 3:0] cells,
    output logic [NC-1:0][                 3:0] issued,
    output logic [NC-1:0][                 3:0] copies,
    output logic [NC-1:0][      BeatCountW-1:0] out_beats,
    output logic [NC-1:0][      BeatCountW-1:0] resv,
    output logic [NC-1:0][       InflightW-1:0] inflight,
    output logic                                credit_any,

    // returned cells
    output logic               rsp_ok,
    output logic [CtxIdxW-1:0] rsp_ctx,
    output logic               rsp_edit,
    output logic               rsp_done,
    output logic               inflight_err
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned CtxW = ContextW;
  localparam int unsigned CreditW = $clog2(EditDepth + 1);
  localparam int unsigned WriteLag = 3;

  typedef enum logic [1:0] {
    CtxIdle,
    CtxDeq,
    CtxInfo,
    CtxActive
  } ctx_state_e;

  typedef enum logic {
    ReadData,
    ReadDiscard
  } read_kind_e;

  ctx_state_e [NC-1:0] st_q, st_d;
  logic [NC-1:0] flush_q, flush_d;
  logic [NC-1:0] flush_due_q, flush_due_d;
  logic [NC-1:0] outst_q, outst_d;
  logic [NC-1:0] known_q, known_d;
  logic [NC-1:0] deq_flush_q, deq_flush_d;
  read_kind_e [NC-1:0] kind_q, kind_d;
  logic [NC-1:0][ClassW-1:0] class_q, class_d;
  logic [NC-1:0][CellIdW-1:0] cell_q, cell_d;
  logic [NC-1:0][3:0] cells_q, cells_d;
  logic [NC-1:0][3:0] issued_q, issued_d;
  logic [NC-1:0][3:0] copies_q, copies_d;
  edit_desc_t [NC-1:0] frame_q, frame_d;
  logic [NC-1:0][BeatCountW-1:0] resv_q, resv_d;
  logic [NC-1:0][2:0] last_resv_q, last_resv_d;
  logic [NC-1:0][InflightW-1:0] inflight_q, inflight_d;
  logic [CreditW-1:0] credit_q, credit_d;

  // read responses: link to the next cell, record to the editor
  logic edit_valid_q;
  edit_desc_t edit_desc_q;

  assign rsp_ctx  = CtxIdxW'(rsp_context);
  assign rsp_ok   = rsp_valid && (32'(rsp_context) < NC) && outst_q[rsp_ctx];
  assign rsp_done = rsp_ok && (issued_q[rsp_ctx] == cells_q[rsp_ctx]);
  assign rsp_edit = rsp_ok && (kind_q[rsp_ctx] == ReadData);

  // flush marker: an editor record without a cell, sent in a cycle without a returned cell once
  // the context has no read in flight; it needs no fifo room because the MAC holds it
  logic mark_go;
  logic [CtxIdxW-1:0] mark_ctx;

  always_comb begin
    mark_go  = 1'b0;
    mark_ctx = '0;
    for (int c = NC - 1; c >= 0; c--) begin
      if (flush_due_q[c] && !outst_q[c]) begin
        mark_go  = 1'b1;
        mark_ctx = CtxIdxW'(c);
      end
    end
    // one credit stays back for a read slot granted on the same cycle
    if (rsp_ok || credit_q < CreditW'(2)) begin
      mark_go = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_valid_q <= 1'b0;
      edit_desc_q  <= '0;
    end else begin
      edit_valid_q <= rsp_edit || mark_go;
      if (mark_go) begin
        edit_desc_q <= '0;
        edit_desc_q.context_id <= CtxW'(mark_ctx);
        edit_desc_q.close <= 1'b1;
        edit_desc_q.resv <= 3'd1;
      end
      if (rsp_ok) begin
        edit_desc_q <= frame_q[rsp_ctx];
        edit_desc_q.context_id <= CtxW'(rsp_ctx);
        edit_desc_q.close <= 1'b0;
        edit_desc_q.cell_index <= issued_q[rsp_ctx] - 4'd1;
        edit_desc_q.last_cell <= (issued_q[rsp_ctx] == cells_q[rsp_ctx]);
        edit_desc_q.resv <= last_resv_q[rsp_ctx];
      end
    end
  end

  assign edit_valid = edit_valid_q;
  assign edit_desc  = edit_desc_q;

  // editor writes, seen in tx_space after a few cycles
  logic [WriteLag-1:0] wr_lag_valid_q;
  logic [WriteLag-1:0][CtxW-1:0] wr_lag_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_lag_valid_q <= '0;
      wr_lag_ctx_q   <= '0;
    end else begin
      wr_lag_valid_q <= {wr_lag_valid_q[WriteLag-2:0], tx_valid};
      wr_lag_ctx_q   <= {wr_lag_ctx_q[WriteLag-2:0], tx_context};
    end
  end

  // The beats a read reserves are added to the context's in-flight count a cycle after the
  // grant, which keeps the read-slot arbiter out of the in-flight check. The context waits for
  // its response meanwhile, and the arbiter reads the count only once the response is back.
  logic add_valid_q;
  logic [CtxIdxW-1:0] add_ctx_q;
  logic [2:0] add_resv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_ctx_q   <= '0;
      add_resv_q  <= '0;
    end else begin
      add_valid_q <= rd_load;
      add_ctx_q   <= rd_ctx;
      add_resv_q  <= rd_resv;
    end
  end

  // next state
  always_comb begin
    st_d = st_q;
    flush_d = flush_q;
    flush_due_d = flush_due_q;
    outst_d = outst_q;
    known_d = known_q;
    deq_flush_d = deq_flush_q;
    kind_d = kind_q;
    class_d = class_q;
    cell_d = cell_q;
    cells_d = cells_q;
    issued_d = issued_q;
    copies_d = copies_q;
    frame_d = frame_q;
    resv_d = resv_q;
    last_resv_d = last_resv_q;
    inflight_d = inflight_q;
    credit_d = credit_q;
    inflight_err = 1'b0;

    // dequeue issued
    if (deq_load) begin
      st_d[deq_ctx] = CtxDeq;
      deq_flush_d[deq_ctx] = deq_flush;
      class_d[deq_ctx] = deq_class;
    end

    // dequeue response handed to the length pipeline
    if (info_valid) begin
      st_d[info_ctx] = CtxInfo;
    end

    // frame ready to read
    if (frame_valid) begin
      st_d[frame_ctx] = CtxActive;
      flush_d[frame_ctx] = frame_flush;
      outst_d[frame_ctx] = 1'b0;
      known_d[frame_ctx] = 1'b1;
      cell_d[frame_ctx] = frame_head;
      cells_d[frame_ctx] = frame_cells;
      issued_d[frame_ctx] = '0;
      copies_d[frame_ctx] = frame_copies;
      frame_d[frame_ctx] = frame_desc;
      resv_d[frame_ctx] = '0;
    end

    // read issued
    if (rd_load) begin
      outst_d[rd_ctx] = 1'b1;
      known_d[rd_ctx] = 1'b0;
      issued_d[rd_ctx] = issued_q[rd_ctx] + 4'd1;
      kind_d[rd_ctx] = rd_discard ? ReadDiscard : ReadData;
      last_resv_d[rd_ctx] = rd_resv;
      if (!rd_discard) begin
        resv_d[rd_ctx] = resv_q[rd_ctx] + BeatCountW'(rd_resv);
      end
    end
    if (add_valid_q) begin
      inflight_d[add_ctx_q] = inflight_q[add_ctx_q] + InflightW'(add_resv_q);
    end

    // flush marker sent
    if (mark_go) begin
      flush_due_d[mark_ctx] = 1'b0;
      inflight_d[mark_ctx]  = inflight_d[mark_ctx] + InflightW'(1);
    end

    // read returned
    if (rsp_ok) begin
      outst_d[rsp_ctx] = 1'b0;
      known_d[rsp_ctx] = 1'b1;
      cell_d[rsp_ctx]  = rsp_next;
      if (rsp_done) begin
        st_d[rsp_ctx] = CtxIdle;
        known_d[rsp_ctx] = 1'b0;
      end
    end

    // link down: abandon the copy being read, a flush marker follows what the fifo holds
    for (int unsigned c = 0; c < NC; c++) begin
      if (down[ctx_port(
              c
          )] && (st_q[c] == CtxActive) && !flush_q[c] && (issued_d[c] < cells_q[c])) begin
        flush_d[c] = 1'b1;
      end
      if (flush_event[ctx_port(c)]) begin
        flush_due_d[c] = 1'b1;
      end
    end

    // beats written and refunds
    for (int unsigned c = 0; c < NC; c++) begin
      logic [InflightW-1:0] sub;
      sub = '0;
      if (wr_lag_valid_q[WriteLag-1] && (wr_lag_ctx_q[WriteLag-1] == CtxW'(c))) begin
        sub = sub + InflightW'(1);
      end
      if (fin_valid && (fin_context == CtxW'(c))) begin
        sub = sub + InflightW'(fin_refund);
      end
      if (sub > inflight_d[c]) begin
        inflight_err  = 1'b1;
        inflight_d[c] = '0;
      end else begin
        inflight_d[c] = inflight_d[c] - sub;
      end
    end

    // editor credits
    if (rd_load && !rd_discard) begin
      credit_d = credit_d - CreditW'(1);
    end
    if (mark_go) begin
      credit_d = credit_d - CreditW'(1);
    end
    if (edit_credit) begin
      credit_d = credit_d + CreditW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= '{default: CtxIdle};
      flush_q <= '0;
      flush_due_q <= '0;
      outst_q <= '0;
      known_q <= '0;
      deq_flush_q <= '0;
      kind_q <= '{default: ReadData};
      class_q <= '0;
      cell_q <= '0;
      cells_q <= '0;
      issued_q <= '0;
      copies_q <= '0;
      frame_q <= '0;
      resv_q <= '0;
      last_resv_q <= '0;
      inflight_q <= '0;
      credit_q <= CreditW'(EditDepth);
    end else begin
      st_q <= st_d;
      flush_q <= flush_d;
      flush_due_q <= flush_due_d;
      outst_q <= outst_d;
      known_q <= known_d;
      deq_flush_q <= deq_flush_d;
      kind_q <= kind_d;
      class_q <= class_d;
      cell_q <= cell_d;
      cells_q <= cells_d;
      issued_q <= issued_d;
      copies_q <= copies_d;
      frame_q <= frame_d;
      resv_q <= resv_d;
      last_resv_q <= last_resv_d;
      inflight_q <= inflight_d;
      credit_q <= credit_d;
    end
  end

  // state seen by the scheduler and the read-slot arbiter
  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      idle[c] = st_q[c] == CtxIdle;
      active[c] = st_q[c] == CtxActive;
      out_beats[c] = frame_q[c].out_beats;
    end
  end

  assign flush = flush_q;
  assign flush_due = flush_due_q;
  assign outst = outst_q;
  assign known = known_q;
  assign deq_flushed = deq_flush_q;
  assign ctx_class = class_q;
  assign cell_id = cell_q;
  assign cells = cells_q;
  assign issued = issued_q;
  assign copies = copies_q;
  assign resv = resv_q;
  assign inflight = inflight_q;
  assign credit_any = credit_q != '0;

  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_ok);
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q && !edit_desc_q.close |-> $past(
      rsp_edit
  ));
  assert property (@(posedge clk) disable iff (!rst_n) edit_valid_q && edit_desc_q.close |-> $past(
      mark_go
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !inflight_err);
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(EditDepth));

endmodule
