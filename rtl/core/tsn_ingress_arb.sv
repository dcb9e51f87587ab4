module tsn_ingress_arb #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NL = tsn_pkg::line_ports(Cfg)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 init_done,
    // verilator lint_off UNUSEDSIGNAL
    // only the port enables are read here
    input  tsn_pkg::csr_cfg_t                                    csr_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // line port receive FIFOs
    input  logic                   [               NL-1:0]       rx_cell_valid,
    output logic                   [               NL-1:0]       rx_cell_ready,
    input  tsn_pkg::rx_cell_t      [               NL-1:0]       rx_cell,
    input  logic                   [               NL-1:0]       rx_in_reset,
    input  logic                   [               NL-1:0][31:0] rx_reset_counts,
    // host ingress adapter
    input  logic                                                 host_cell_valid,
    output logic                                                 host_cell_ready,
    input  tsn_pkg::rx_cell_t                                    host_cell,
    input  tsn_pkg::host_rx_user_t                               host_user,
    input  logic                   [    tsn_pkg::PtpW-1:0]       host_ts,
    // timestamp lookup
    output logic                                                 ts_query_valid,
    output logic                   [   tsn_pkg::PortW-1:0]       ts_query_port,
    output logic                                                 ts_query_preempt,
    output logic                   [    tsn_pkg::TagW-1:0]       ts_query_tag,
    input  logic                                                 ts_result_valid,
    input  logic                                                 ts_result_found,
    input  logic                   [    tsn_pkg::PtpW-1:0]       ts_result,
    // buffer write slot
    input  logic                                                 alloc_valid,
    input  logic                   [ tsn_pkg::CellIdW-1:0]       alloc_cell,
    input  logic                                                 cells_full,
    output logic                                                 cell_wr_valid,
    input  logic                                                 cell_wr_ready,
    output logic                   [tsn_pkg::CellBits-1:0]       cell_wr_data,
    output logic                                                 cell_wr_link_valid,
    output logic                   [ tsn_pkg::CellIdW-1:0]       cell_wr_link_prev,
    // frame pipeline
    output logic                                                 out_valid,
    input  logic                                                 out_ready,
    output tsn_pkg::frame_desc_t                                 out_desc,
    input  req_t                                                 tbl_req,
    output rsp_t                                                 tbl_rsp,
    output tsn_pkg::fault_t                                      fault,
    input  tsn_pkg::scrub_req_t                                  scrub_req,
    output tsn_pkg::scrub_rsp_t                                  scrub_rsp
);

  import tsn_pkg::*;

  localparam int unsigned NS = num_sources(Cfg);
  localparam int unsigned NF = NL + 1;
  localparam int unsigned HostSrc = NS - 1;
  localparam int unsigned HostFifo = NL;
  localparam int unsigned StageDepth = 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned RecDepth = 2 * NS;
  localparam int unsigned RecAddrW = $clog2(RecDepth);
  localparam int unsigned CountW = $clog2(MaxFrameCells + 1);
  localparam int unsigned ParseWait = 3;

  // pending parse record, two per source so that a new frame can start while the end cell of
  // the previous one still waits in staging
  typedef struct packed {
    parse_t parse;
    logic [PtpW-1:0] ts;
    logic ts_valid;
    logic [MaxPorts-1:0] host_mask;
    logic host_ts_req;
  } record_t;

  localparam int unsigned RecW = $bits(record_t);

  // per source receive state seen at commit
  typedef struct packed {
    logic pending;
    logic parity;
    logic err;
    logic [CountW-1:0] count;
    logic [FrameLenW-1:0] bytes;
  } rx_state_t;

  // staging entry toward the write slot
  // a token entry writes no cell and only ends the frame of its source
  typedef struct packed {
    logic is_cell;
    logic [SourceW-1:0] src;
    logic parity;
    logic sof;
    logic eof;
    logic abort_prev;
    logic err;
    logic [FrameLenW-1:0] length;
    logic [FrameLenW-1:0] prev_length;
    logic [CellBits-1:0] data;
  } stage_t;

  function automatic int unsigned fifo_of(input int unsigned src);
    return (src == HostSrc) ? HostFifo : src / 2;
  endfunction

  // post-reset walk of the record RAM
  logic rec_walk_q;
  logic [RecAddrW-1:0] rec_walk_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_walk_q <= 1'b1;
      rec_walk_addr_q <= '0;
    end else if (rec_walk_q) begin
      rec_walk_addr_q <= rec_walk_addr_q + 1'b1;
      if (32'(rec_walk_addr_q) == RecDepth - 1) begin
        rec_walk_q <= 1'b0;
      end
    end
  end

  // request register and masks for the two grants in flight
  logic [NS-1:0] req_q;
  logic [NL-1:0] in_reset_q;
  logic gnt_valid_q;
  logic gnt_abort_q;
  logic [NS-1:0] gnt_src_q;
  logic [NF-1:0] gnt_fifo_q;
  logic [NS-1:0] prev_src_q;
  logic [NF-1:0] prev_fifo_q;
  logic [NS-1:0] pending_vec;
  logic [$clog2(StageDepth+1)-1:0] credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      in_reset_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NL; p++) begin
        req_q[2*p]   <= rx_cell_valid[p] && !rx_cell[p].preempt;
        req_q[2*p+1] <= rx_cell_valid[p] && rx_cell[p].preempt;
      end
      req_q[HostSrc] <= host_cell_valid;
      in_reset_q <= rx_in_reset;
    end
  end

  // grant: aborts, then express, then preemptable, then host
  logic [NF-1:0] fifo_busy;
  logic [NS-1:0] src_busy;
  logic [NL-1:0] express_req;
  logic [NL-1:0] preempt_req;
  logic host_req;
  logic [NS-1:0] abort_req;
  logic [NS-1:0] abort_pick;
  logic [NL-1:0] express_pick;
  logic [NL-1:0] preempt_pick;
  logic express_any;
  logic preempt_any;
  logic grant_en;
  logic grant_abort;
  logic grant_express;
  logic grant_preempt;
  logic grant_host;
  logic [NS-1:0] grant_src;
  logic [NF-1:0] grant_fifo;

  // a FIFO popped in the last two cycles still shows its old head in req_q, so it sits out
  assign fifo_busy = gnt_fifo_q | prev_fifo_q;
  assign src_busy  = gnt_src_q | prev_src_q;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      express_req[p] = req_q[2*p] && !fifo_busy[p];
      preempt_req[p] = req_q[2*p+1] && !fifo_busy[p];
    end
    host_req  = req_q[HostSrc] && !fifo_busy[HostFifo];
    abort_req = '0;
    for (int unsigned s = 0; s < HostSrc; s++) begin
      abort_req[s] = pending_vec[s] && in_reset_q[s/2] && !src_busy[s];
    end
    abort_pick = abort_req & (~abort_req + NS'(1));
  end

  tsn_ingress_rr #(
      .Width(NL)
  ) u_rr_express (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (express_req),
      .advance(grant_express),
      .grant  (express_pick),
      .any    (express_any)
  );

  tsn_ingress_rr #(
      .Width(NL)
  ) u_rr_preempt (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (preempt_req),
      .advance(grant_preempt),
      .grant  (preempt_pick),
      .any    (preempt_any)
  );

  always_comb begin
    grant_en = init_done && !rec_walk_q && credit_q != '0 && !gnt_valid_q;
    grant_abort = grant_en && (|abort_req);
    grant_express = grant_en && !(|abort_req) && express_any;
    grant_preempt = grant_en && !(|abort_req) && !express_any && preempt_any;
    grant_host = grant_en && !(|abort_req) && !express_any && !preempt_any && host_req;
    grant_src = '0;
    grant_fifo = '0;
    for (int unsigned p = 0; p < NL; p++) begin
      grant_src[2*p] = grant_abort ? abort_pick[2*p] : grant_express && express_pick[p];
      grant_src[2*p+1] = grant_abort ? abort_pick[2*p+1] : grant_preempt && preempt_pick[p];
      grant_fifo[p] = grant_src[2*p] || grant_src[2*p+1];
    end
    grant_src[HostSrc]   = grant_host;
    grant_fifo[HostFifo] = grant_host;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_valid_q <= 1'b0;
      gnt_abort_q <= 1'b0;
      gnt_src_q   <= '0;
      gnt_fifo_q  <= '0;
      prev_src_q  <= '0;
      prev_fifo_q <= '0;
    end else begin
      gnt_valid_q <= |grant_src;
      gnt_abort_q <= grant_abort;
      gnt_src_q   <= grant_src;
      gnt_fifo_q  <= grant_fifo;
      prev_src_q  <= gnt_src_q;
      prev_fifo_q <= gnt_fifo_q;
    end
  end

  // pop: the granted FIFO head and the source state go into the commit register
  rx_state_t state_q[NS];
  rx_cell_t pop_cell;
  logic pop_present;
  rx_state_t pop_state;
  logic [SourceW-1:0] pop_src_bin;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      rx_cell_ready[p] = gnt_valid_q && !gnt_abort_q && gnt_fifo_q[p];
    end
    host_cell_ready = gnt_valid_q && !gnt_abort_q && gnt_fifo_q[HostFifo];
    pop_cell = '0;
    pop_present = 1'b0;
    for (int unsigned p = 0; p < NL; p++) begin
      pop_cell = pop_cell | (gnt_fifo_q[p] ? rx_cell[p] : '0);
      pop_present = pop_present | (gnt_fifo_q[p] && rx_cell_valid[p]);
    end
    pop_cell = pop_cell | (gnt_fifo_q[HostFifo] ? host_cell : '0);
    pop_present = pop_present | (gnt_fifo_q[HostFifo] && host_cell_valid);
    pop_state = '0;
    pop_src_bin = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      pop_state   = pop_state | (gnt_src_q[s] ? state_q[s] : '0);
      pop_src_bin = pop_src_bin | (gnt_src_q[s] ? SourceW'(s) : '0);
    end
  end

  logic c_valid_q;
  logic c_abort_q;
  logic c_present_q;
  logic [SourceW-1:0] c_src_q;
  logic [NS-1:0] c_src_oh_q;
  rx_state_t c_state_q;
  rx_cell_t c_cell_q;
  host_rx_user_t c_user_q;
  logic [PtpW-1:0] c_ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_abort_q <= 1'b0;
      c_present_q <= 1'b0;
      c_src_q <= '0;
      c_src_oh_q <= '0;
      c_state_q <= '0;
    end else begin
      c_valid_q <= gnt_valid_q;
      c_abort_q <= gnt_abort_q;
      c_present_q <= pop_present && !gnt_abort_q;
      c_src_q <= pop_src_bin;
      c_src_oh_q <= gnt_valid_q ? gnt_src_q : '0;
      c_state_q <= pop_state;
    end
  end

  always_ff @(posedge clk) begin
    if (gnt_valid_q) begin
      c_cell_q <= pop_cell;
      c_user_q <= host_user;
      c_ts_q   <= host_ts;
    end
  end

  // commit: discard, start, continue, end or abandon the frame of the source
  logic c_line;
  logic c_in_reset;
  logic [7:0] c_bytes;
  logic [FrameLenW-1:0] c_sum;
  logic c_bad;
  logic c_push;
  logic c_start;
  logic c_overflow;
  stage_t c_entry;
  rx_state_t c_next;

  always_comb begin
    c_line = 32'(c_src_q) != HostSrc;
    c_in_reset = 1'b0;
    for (int unsigned p = 0; p < NL; p++) begin
      c_in_reset = c_in_reset || (in_reset_q[p] && (c_src_oh_q[2*p] || c_src_oh_q[2*p+1]));
    end
    c_bytes = {1'b0, c_cell_q.last_byte} + 8'd1;
    c_sum = c_state_q.bytes + FrameLenW'(c_bytes);
    c_bad = c_cell_q.status != RxOk;
    c_push = 1'b0;
    c_start = 1'b0;
    c_overflow = 1'b0;
    c_next = c_state_q;
    c_entry = '0;
    c_entry.src = c_src_q;
    c_entry.parity = c_state_q.parity;
    c_entry.data = c_cell_q.data;
    c_entry.length = c_state_q.bytes;
    if (!c_valid_q) begin
      c_next = c_state_q;
    end else if (c_abort_q || !c_present_q || c_in_reset) begin
      if (c_state_q.pending && (c_abort_q || c_in_reset)) begin
        c_push = 1'b1;
        c_next.pending = 1'b0;
      end
    end else if (c_cell_q.sof) begin
      c_push = 1'b1;
      c_start = 1'b1;
      c_entry.is_cell = 1'b1;
      c_entry.sof = 1'b1;
      c_entry.eof = c_cell_q.eof;
      c_entry.abort_prev = c_state_q.pending;
      c_entry.prev_length = c_state_q.bytes;
      c_entry.parity = !c_state_q.parity;
      c_entry.length = FrameLenW'(c_bytes);
      c_entry.err = c_bad;
      c_next.pending = !c_cell_q.eof;
      c_next.parity = !c_state_q.parity;
      c_next.err = c_bad;
      c_next.count = CountW'(1);
      c_next.bytes = FrameLenW'(c_bytes);
    end else if (c_state_q.pending && c_state_q.count == CountW'(MaxFrameCells)) begin
      c_push = 1'b1;
      c_overflow = 1'b1;
      c_next.pending = 1'b0;
    end else if (c_state_q.pending) begin
      c_push = 1'b1;
      c_entry.is_cell = 1'b1;
      c_entry.eof = c_cell_q.eof;
      c_entry.length = c_sum;
      c_entry.err = c_state_q.err || c_bad;
      c_next.pending = !c_cell_q.eof;
      c_next.err = c_state_q.err || c_bad;
      c_next.count = c_state_q.count + CountW'(1);
      c_next.bytes = c_sum;
    end
  end

  for (genvar s = 0; s < NS; s++) begin : g_state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[s] <= '0;
      end else if (c_src_oh_q[s]) begin
        state_q[s] <= c_next;
      end
    end
    assign pending_vec[s] = state_q[s].pending;
  end

  // parser and timestamp query for every frame start
  logic   parse_valid;
  parse_t parse_result;

  tsn_parser u_parser (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_start),
      .in_data  (c_cell_q.data),
      .in_bytes (c_bytes),
      .out_valid(parse_valid),
      .out_parse(parse_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_query_valid <= 1'b0;
      ts_query_port <= '0;
      ts_query_preempt <= 1'b0;
      ts_query_tag <= '0;
    end else begin
      ts_query_valid <= c_start && c_line;
      ts_query_port <= PortW'(c_src_q[SourceW-1:1]);
      ts_query_preempt <= c_src_q[0];
      ts_query_tag <= c_cell_q.tag;
    end
  end

  // record write three cycles after the start, when parser and time unit have answered
  logic [2:0] rec_valid_q;
  logic [2:0] rec_line_q;
  logic [2:0][RecAddrW-1:0] rec_addr_q;
  host_rx_user_t [2:0] rec_user_q;
  logic [2:0][PtpW-1:0] rec_ts_q;
  record_t rec_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
      rec_line_q  <= '0;
      rec_addr_q  <= '0;
      rec_user_q  <= '0;
    end else begin
      rec_valid_q <= {rec_valid_q[1:0], c_start};
      rec_line_q  <= {rec_line_q[1:0], c_line};
      rec_addr_q  <= {rec_addr_q[1:0], RecAddrW'({c_src_q, !c_state_q.parity})};
      rec_user_q  <= {rec_user_q[1:0], c_user_q};
    end
  end

  // host frames bring their own time
  always_ff @(posedge clk) begin
    rec_ts_q <= {rec_ts_q[1:0], c_ts_q};
  end

  always_comb begin
    rec_wdata = '0;
    rec_wdata.parse = parse_result;
    rec_wdata.ts = ts_result;
    rec_wdata.ts_valid = rec_line_q[2] && ts_result_valid && ts_result_found;
    if (!rec_line_q[2]) begin
      rec_wdata.ts          = rec_ts_q[2];
      rec_wdata.ts_valid    = 1'b1;
      rec_wdata.host_mask   = rec_user_q[2].direct ? MaxPorts'(rec_user_q[2].dest_mask) : '0;
      rec_wdata.host_ts_req = rec_user_q[2].ts_req;
    end
  end

  logic rec_re;
  logic [RecAddrW-1:0] rec_raddr;
  logic rec_rd_valid;
  record_t rec_rdata;
  logic rec_err_single;
  logic rec_err_double;

  // scrub of one record, in a cycle with no frame end, answered three cycles after it is taken
  logic scrub_busy_q;
  logic scrub_read;
  logic scrub_fix;
  logic [RecAddrW-1:0] scrub_index;
  logic scrub_done;
  logic scrub_cancel;
  logic scrub_err_q;
  logic scrub_err_double_q;
  logic [RecAddrW-1:0] scrub_err_addr_q;

  assign scrub_rsp.ready = init_done && !rec_walk_q && !rec_re && !scrub_busy_q;
  assign scrub_read = scrub_req.valid && scrub_rsp.ready && scrub_req.table_sel == 4'd0 &&
      32'(scrub_req.index) < RecDepth;

  logic scrub_other_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q  <= 1'b0;
      scrub_other_q <= 1'b0;
    end else begin
      if (scrub_req.valid && scrub_rsp.ready) begin
        scrub_busy_q <= 1'b1;
      end else if (scrub_rsp.done) begin
        scrub_busy_q <= 1'b0;
      end
      scrub_other_q <= scrub_req.valid && scrub_rsp.ready && !scrub_read;
    end
  end

  assign scrub_rsp.done = scrub_done || scrub_other_q;
  assign scrub_rsp.cancelled = scrub_cancel;

  tsn_fwd_scrub #(
      .IndexW(RecAddrW)
  ) u_scrub (
      .clk        (clk),
      .rst_n      (rst_n),
      .read       (scrub_read),
      .read_index (scrub_req.index[RecAddrW-1:0]),
      .rd_single  (rec_err_single),
      .rd_double  (rec_err_double),
      .write_valid(rec_valid_q[2] || rec_walk_q),
      .write_index(rec_walk_q ? rec_walk_addr_q : rec_addr_q[2]),
      .fix_valid  (scrub_fix),
      .fix_index  (scrub_index),
      .done       (scrub_done),
      .cancelled  (scrub_cancel)
  );

  tsn_ram_1r1w #(
      .Depth(RecDepth),
      .Width(RecW),
      .Ecc  (1'b1)
  ) u_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (rec_valid_q[2] || rec_walk_q || scrub_fix),
      .waddr     (rec_walk_q ? rec_walk_addr_q : (scrub_fix ? scrub_index : rec_addr_q[2])),
      .wdata     (rec_walk_q ? '0 : (scrub_fix ? rec_rdata : rec_wdata)),
      .inject    (2'b00),
      .re        (rec_re || scrub_read),
      .raddr     (rec_re ? rec_raddr : scrub_req.index[RecAddrW-1:0]),
      .rd_valid  (rec_rd_valid),
      .rdata     (rec_rdata),
      .err_single(rec_err_single),
      .err_double(rec_err_double)
  );

  // staging FIFO in front of the write slot, one credit per entry
  // A single-cell frame waits ParseWait cycles after its start before it ends, because its
  // record is written only when the parser and the time unit have answered.
  stage_t stage_q[StageDepth];
  logic [StageDepth-1:0][1:0] stage_wait_q;
  logic [$clog2(StageDepth)-1:0] stage_rd_q;
  logic [$clog2(StageDepth)-1:0] stage_wr_q;
  logic [$clog2(StageDepth+1)-1:0] stage_count_q;
  logic [$clog2(OutDepth+1)-1:0] out_credit_q;
  stage_t head;
  localparam int unsigned CutW = $clog2(NS);

  logic [NS-1:0] cut_q;
  logic head_valid;
  logic head_finish_ok;
  logic head_cut;
  logic head_abort_prev;
  logic head_write;
  logic write_fire;
  logic abort_fire;
  logic cut_fire;
  logic skip_fire;
  logic retire;
  logic grant_any;
  logic commit_release;

  assign head = stage_q[stage_rd_q];
  assign head_valid = stage_count_q != '0;
  assign head_finish_ok = out_credit_q != '0;

  // A cell that finds every cell of the buffer owned is not written. Its frame is cut and
  // dropped with the cells written so far, because a frame in progress that waits for a cell
  // can hold the last ones for good. The rest of a cut frame is discarded at the head.
  assign head_cut = cut_q[CutW'(head.src)];
  assign head_abort_prev = head.abort_prev && !head_cut;
  assign skip_fire = head_valid && head_cut && !head.sof;
  assign head_write = head_valid && head.is_cell && !head_abort_prev && !skip_fire &&
      (!head.eof || (head_finish_ok && stage_wait_q[stage_rd_q] == 2'd0));
  assign cell_wr_valid = head_write && !cells_full;
  assign cell_wr_data = head.data;
  assign cell_wr_link_valid = cell_wr_valid && !head.sof;
  assign write_fire = cell_wr_valid && cell_wr_ready;
  assign cut_fire = head_write && cells_full && head_finish_ok;
  assign abort_fire = head_valid && !skip_fire && (!head.is_cell || head_abort_prev) &&
      head_finish_ok;
  assign retire = write_fire || (abort_fire && !head.is_cell) || cut_fire || skip_fire;
  assign grant_any = |grant_src;
  assign commit_release = c_valid_q && !c_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_rd_q <= '0;
      stage_wr_q <= '0;
      stage_count_q <= '0;
      stage_wait_q <= '0;
      credit_q <= ($clog2(StageDepth + 1))'(StageDepth);
    end else begin
      for (int unsigned i = 0; i < StageDepth; i++) begin
        if (stage_wait_q[i] != 2'd0) begin
          stage_wait_q[i] <= stage_wait_q[i] - 2'd1;
        end
      end
      if (c_push) begin
        stage_wr_q <= stage_wr_q + 1'b1;
        stage_wait_q[stage_wr_q] <= c_start ? 2'(ParseWait) : 2'd0;
      end
      if (retire) begin
        stage_rd_q <= stage_rd_q + 1'b1;
      end
      stage_count_q <= stage_count_q + c_push - retire;
      credit_q <= credit_q - grant_any + commit_release + retire;
    end
  end

  always_ff @(posedge clk) begin
    if (c_push) begin
      stage_q[stage_wr_q] <= c_entry;
    end
    if (abort_fire && head.is_cell) begin
      stage_q[stage_rd_q].abort_prev <= 1'b0;
    end
  end

  // write side: cell lists and links per source
  logic [NS-1:0][MaxFrameCells-1:0][CellIdW-1:0] cells_q;
  logic [NS-1:0][CountW-1:0] written_q;
  logic [NS-1:0][CellIdW-1:0] last_cell_q;
  logic [CountW-1:0] write_index;

  assign write_index = head.sof ? '0 : written_q[head.src];
  assign cell_wr_link_prev = last_cell_q[head.src];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= '0;
      last_cell_q <= '0;
    end else if (write_fire) begin
      written_q[head.src]   <= write_index + CountW'(1);
      last_cell_q[head.src] <= alloc_cell;
    end else if (abort_fire || cut_fire) begin
      written_q[head.src] <= '0;
    end
  end

  // cut frames still to be discarded, cleared by their end or by the next start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else if (cut_fire) begin
      cut_q[CutW'(head.src)] <= !head.eof;
    end else if ((write_fire && head.sof) || (skip_fire && (!head.is_cell || head.eof))) begin
      cut_q[CutW'(head.src)] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      cells_q[head.src][write_index] <= alloc_cell;
    end
  end

  // finish: cell list in F1, record and descriptor in F2
  logic fin_valid;
  logic f1_valid_q;
  logic f1_abort_q;
  logic f1_cut_q;
  logic [SourceW-1:0] f1_src_q;
  logic [CountW-1:0] f1_cells_q;
  logic [FrameLenW-1:0] f1_length_q;
  logic f1_err_q;
  logic [RecAddrW-1:0] f1_rec_addr_q;

  assign fin_valid = (write_fire && head.eof) || abort_fire || cut_fire;
  assign rec_re = write_fire && head.eof;
  assign rec_raddr = RecAddrW'({head.src, head.parity});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_abort_q <= 1'b0;
      f1_cut_q <= 1'b0;
      f1_src_q <= '0;
      f1_cells_q <= '0;
      f1_length_q <= '0;
      f1_err_q <= 1'b0;
      f1_rec_addr_q <= '0;
    end else begin
      f1_valid_q <= fin_valid;
      f1_abort_q <= abort_fire || cut_fire;
      f1_cut_q <= cut_fire;
      f1_src_q <= head.src;
      f1_length_q <= (abort_fire && head.is_cell) ? head.prev_length : head.length;
      if (abort_fire) begin
        f1_cells_q <= written_q[head.src];
      end else if (cut_fire) begin
        f1_cells_q  <= write_index;
        f1_length_q <= FrameLenW'(32'(write_index) * CellBytes);
      end else begin
        f1_cells_q <= write_index + CountW'(1);
      end
      f1_err_q <= head.err;
      f1_rec_addr_q <= rec_raddr;
    end
  end

  logic [PortW-1:0] f1_port;
  drop_e f1_drop;
  logic [MaxFrameCells-1:0][CellIdW-1:0] f1_list;

  always_comb begin
    f1_port = (32'(f1_src_q) == HostSrc) ? PortW'(HostFifo) : PortW'(f1_src_q[SourceW-1:1]);
    if (f1_cut_q) begin
      f1_drop = DropAdmission;
    end else if (f1_abort_q) begin
      f1_drop = DropAbort;
    end else if (f1_err_q) begin
      f1_drop = DropRxError;
    end else if (f1_length_q < FrameLenW'(MinFrameBytes) ||
                 f1_length_q > FrameLenW'(MaxFrameBytes)) begin
      f1_drop = DropLength;
    end else if (!csr_cfg.port_enable[f1_port]) begin
      f1_drop = DropFilter;
    end else begin
      f1_drop = DropNone;
    end
    for (int unsigned i = 0; i < MaxFrameCells; i++) begin
      f1_list[i] = (CountW'(i) < f1_cells_q) ? cells_q[f1_src_q][i] : '0;
    end
  end

  logic f2_valid_q;
  logic f2_abort_q;
  logic [RecAddrW-1:0] f2_rec_addr_q;
  frame_desc_t f2_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_abort_q <= 1'b0;
      f2_rec_addr_q <= '0;
    end else begin
      f2_valid_q <= f1_valid_q;
      f2_abort_q <= f1_abort_q;
      f2_rec_addr_q <= f1_rec_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_valid_q) begin
      f2_desc_q <= '0;
      f2_desc_q.source <= f1_src_q;
      f2_desc_q.in_port <= f1_port;
      f2_desc_q.preempt <= 32'(f1_src_q) != HostSrc && f1_src_q[0];
      f2_desc_q.length <= f1_length_q;
      f2_desc_q.num_cells <= 4'(f1_cells_q);
      f2_desc_q.cells <= f1_list;
      f2_desc_q.drop <= f1_drop;
    end
  end

  frame_desc_t f2_desc;

  always_comb begin
    f2_desc = f2_desc_q;
    if (!f2_abort_q) begin
      f2_desc.parse = rec_rdata.parse;
      f2_desc.ts = rec_rdata.ts;
      f2_desc.ts_valid = rec_rdata.ts_valid;
      f2_desc.host_mask = rec_rdata.host_mask;
      f2_desc.host_ts_req = rec_rdata.host_ts_req;
      if (rec_err_double) begin
        f2_desc.drop = DropAbort;
      end
    end
  end

  // output FIFO toward the frame pipeline
  frame_desc_t out_q[OutDepth];
  logic [$clog2(OutDepth)-1:0] out_rd_q;
  logic [$clog2(OutDepth)-1:0] out_wr_q;
  logic [$clog2(OutDepth+1)-1:0] out_count_q;
  logic out_pop;

  assign out_valid = out_count_q != '0;
  assign out_desc  = out_q[out_rd_q];
  assign out_pop   = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rd_q <= '0;
      out_wr_q <= '0;
      out_count_q <= '0;
      out_credit_q <= ($clog2(OutDepth + 1))'(OutDepth);
    end else begin
      if (f2_valid_q) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q  <= out_count_q + f2_valid_q - out_pop;
      out_credit_q <= out_credit_q - fin_valid + out_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (f2_valid_q) begin
      out_q[out_wr_q] <= f2_desc;
    end
  end

  // receive counters
  tsn_pkg::fault_t counter_fault;
  logic counter_fault_taken;

  tsn_ingress_counters #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .upd_valid   (f2_valid_q),
      .upd_port    (f2_desc.in_port),
      .upd_drop    (f2_desc.drop),
      .upd_length  (f2_desc.length),
      .reset_counts(rx_reset_counts),
      .tbl_req     (tbl_req),
      .tbl_rsp     (tbl_rsp),
      .fault       (counter_fault),
      .fault_taken (counter_fault_taken)
  );

  // faults: record RAM errors first, an overlong frame waits its turn, counter parity last
  logic overflow_pending_q;
  logic [SourceW-1:0] overflow_src_q;
  logic rec_err;

  assign rec_err = f2_valid_q && !f2_abort_q && (rec_err_single || rec_err_double);

  // a scrub read has no frame behind it, so its error is held until the frame errors leave a slot
  logic [1:0] scrub_read_q;
  logic [RecAddrW-1:0] scrub_read_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q <= '0;
      scrub_read_addr_q <= '0;
    end else begin
      scrub_read_q <= {scrub_read_q[0], scrub_read};
      if (scrub_read) begin
        scrub_read_addr_q <= scrub_req.index[RecAddrW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
      overflow_pending_q <= 1'b0;
      overflow_src_q <= '0;
      scrub_err_q <= 1'b0;
      scrub_err_double_q <= 1'b0;
      scrub_err_addr_q <= '0;
    end else begin
      fault <= '0;
      if (rec_err) begin
        fault.valid <= 1'b1;
        fault.fault_class <= rec_err_double ? FaultUncorrectable : FaultCorrected;
        fault.unit <= UnitArb;
        fault.index <= 16'(f2_rec_addr_q);
      end else if (overflow_pending_q) begin
        fault.valid <= 1'b1;
        fault.fault_class <= FaultUncorrectable;
        fault.unit <= UnitArb;
        fault.index <= 16'h8000 | 16'(overflow_src_q);
      end else if (scrub_err_q) begin
        fault.valid <= 1'b1;
        fault.fault_class <= scrub_err_double_q ? FaultUncorrectable : FaultCorrected;
        fault.unit <= UnitArb;
        fault.index <= 16'(scrub_err_addr_q);
      end else if (counter_fault.valid) begin
        fault <= counter_fault;
      end
      if (scrub_read_q[1] && (rec_err_single || rec_err_double)) begin
        scrub_err_q <= 1'b1;
        scrub_err_double_q <= rec_err_double;
        scrub_err_addr_q <= scrub_read_addr_q;
      end else if (!rec_err && !overflow_pending_q) begin
        scrub_err_q <= 1'b0;
      end
      if (c_overflow) begin
        overflow_pending_q <= 1'b1;
        overflow_src_q <= c_src_q;
      end else if (!rec_err) begin
        overflow_pending_q <= 1'b0;
      end
    end
  end

  assign counter_fault_taken = counter_fault.valid && !rec_err && !overflow_pending_q &&
      !scrub_err_q;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_src));
  assert property (@(posedge clk) disable iff (!rst_n) rec_walk_q |-> !rec_valid_q[2] && !c_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_q |=> !gnt_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_q) <= StageDepth);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_count_q) <= StageDepth);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_count_q) <= OutDepth);
  assert property (@(posedge clk) disable iff (!rst_n) c_push |-> 32'(stage_count_q) < StageDepth || retire);
  assert property (@(posedge clk) disable iff (!rst_n) f2_valid_q |-> 32'(out_count_q) < OutDepth || out_pop);
  assert property (@(posedge clk) disable iff (!rst_n) cell_wr_valid && cell_wr_ready |-> alloc_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cell_wr_valid && !cell_wr_ready |=> cell_wr_valid && $stable(
      cell_wr_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && c_present_q && 32'(c_src_q) != HostSrc |-> c_cell_q.preempt == c_src_q[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && c_present_q && !c_cell_q.eof |-> c_cell_q.last_byte == 7'(CellBytes - 1));
  assert property (@(posedge clk) disable iff (!rst_n) !c_overflow);
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> write_index < CountW'(MaxFrameCells));
  assert property (@(posedge clk) disable iff (!rst_n) cell_wr_valid |-> !cells_full);
  assert property (@(posedge clk) disable iff (!rst_n) !(cut_fire && (write_fire || abort_fire)));
  assert property (@(posedge clk) disable iff (!rst_n) skip_fire |-> !write_fire && !abort_fire);
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_q[2] |-> parse_valid);
  assert property (@(posedge clk) disable iff (!rst_n) ts_query_valid |=> ##1 ts_result_valid);
  assert property (@(posedge clk) disable iff (!rst_n) f2_valid_q && !f2_abort_q |-> rec_rd_valid);

endmodule
