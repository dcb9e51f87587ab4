module tsn_egress_select #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned WireW = 16,
    parameter int unsigned LeadCycles = 512,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NQ = tsn_pkg::num_queues(Cfg),
    localparam int unsigned NC = tsn_pkg::num_sources(Cfg),
    localparam int unsigned CtxIdxW = $clog2(NC)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // queue, port and MAC state
    input logic [NQ-1:0]                 nonempty,
    input logic [NP-1:0][7:0]            gate,
    input logic [NP-1:0][7:0]            shaper,
    input logic [NP-1:0][7:0]            preempt,
    input logic [NP-1:0]                 down,
    input logic [NP-1:0][1:0]            pending,
    input logic [NP-1:0][1:0][WireW-1:0] estimate,
    input logic [NP-1:0]                 busy,
    input logic [NP-1:0][1:0]            holdoff,
    input logic [NC-1:0]                 idle,
    input logic [NC-1:0]                 flush_due,
    input logic [NC-1:0]                 recover,

    // dequeue requests and the contexts that wait for their responses
    output logic                                    deq_valid,
    input  logic                                    deq_ready,
    output tsn_pkg::deq_req_t                       deq_req,
    input  logic                                    deq_rsp_valid,
    output logic                                    load,
    output logic              [        CtxIdxW-1:0] load_ctx,
    output logic                                    load_flush,
    output logic              [tsn_pkg::ClassW-1:0] load_class,
    output logic                                    head_valid,
    output logic              [        CtxIdxW-1:0] head_ctx
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned DeqFifoDepth = 16;
  localparam int unsigned DeqFifoW = $clog2(DeqFifoDepth);

  // next queue per context, registered
  logic [NC-1:0] want_q;
  logic [NC-1:0] want_flush_q;
  logic [NC-1:0][ClassW-1:0] want_class_q;

  logic [NC-1:0] want_d;
  logic [NC-1:0] want_flush_d;
  logic [NC-1:0][ClassW-1:0] want_class_d;

  always_comb begin
    for (int unsigned c = 0; c < NC; c++) begin
      int unsigned p;
      int unsigned m;
      logic [7:0] classes;
      logic can;
      p = ctx_port(c);
      m = ctx_mac(c);
      want_flush_d[c] = down[p];
      for (int unsigned k = 0; k < 8; k++) begin
        if (want_flush_d[c]) begin
          classes[k] = nonempty[p*8+k];
        end else begin
          classes[k] = nonempty[p*8+k] && (preempt[p][k] == m[0]) && shaper[p][k] &&
              start_allowed(gate[p][k]);
        end
      end
      if (want_flush_d[c]) begin
        can = (m == 0);
      end else begin
        can = !pending[p][m] && !flush_due[c] && (estimate[p][m] <= WireW'(LeadCycles));
      end
      want_d[c] = idle[c] && !busy[p] && (holdoff[p] == '0) && can && (classes != '0);
      want_class_d[c] = '0;
      for (int unsigned k = 0; k < 8; k++) begin
        if (classes[k]) begin
          want_class_d[c] = ClassW'(k);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q <= '0;
      want_flush_q <= '0;
      want_class_q <= '0;
    end else begin
      want_q <= want_d;
      want_flush_q <= want_flush_d;
      want_class_q <= want_class_d;
    end
  end

  // dequeue request register, loaded only when empty so the want registers are current
  logic deq_valid_q;
  deq_req_t deq_req_q;
  logic [NC-1:0] request;
  logic [NC-1:0] grant;
  logic any;

  // Contexts in recovery are masked here as well, because the want registers lag the abandon
  // report by a cycle and would otherwise grant a dequeue while the copies return.
  assign request = want_q & ~recover;

  tsn_ingress_rr #(
      .Width(NC)
  ) u_deq_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(load),
      .grant  (grant),
      .any    (any)
  );

  assign load = !deq_valid_q && any;

  always_comb begin
    load_ctx = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      if (grant[c]) begin
        load_ctx = CtxIdxW'(c);
      end
    end
  end

  assign load_flush = want_flush_q[load_ctx];
  assign load_class = want_class_q[load_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid_q <= 1'b0;
      deq_req_q   <= '0;
    end else if (load) begin
      deq_valid_q <= 1'b1;
      deq_req_q.queue <= QueueW'({ctx_port(32'(load_ctx)), load_class});
    end else if (deq_ready) begin
      deq_valid_q <= 1'b0;
    end
  end

  assign deq_valid = deq_valid_q;
  assign deq_req   = deq_req_q;

  // contexts waiting for dequeue responses, in request order
  logic [DeqFifoDepth-1:0][CtxIdxW-1:0] deq_fifo_q;
  logic [DeqFifoW:0] deq_wr_q;
  logic [DeqFifoW:0] deq_rd_q;

  assign head_valid = (deq_wr_q != deq_rd_q);
  assign head_ctx   = deq_fifo_q[deq_rd_q[DeqFifoW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_fifo_q <= '0;
      deq_wr_q   <= '0;
      deq_rd_q   <= '0;
    end else begin
      if (load) begin
        deq_fifo_q[deq_wr_q[DeqFifoW-1:0]] <= load_ctx;
        deq_wr_q <= deq_wr_q + 1'b1;
      end
      if (deq_rsp_valid && head_valid) begin
        deq_rd_q <= deq_rd_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) deq_valid && !deq_ready |=> deq_valid);
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid && !deq_ready |=> $stable(
      deq_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) deq_rsp_valid |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !recover[load_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n)
      (deq_wr_q - deq_rd_q) <= (DeqFifoW + 1)'(DeqFifoDepth));

endmodule
