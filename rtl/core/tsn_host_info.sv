module tsn_host_info #(
    parameter int unsigned Depth = 8
) (
    input  logic                                        clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                        deq_fire,
    input  logic                                        deq_host,
    input  logic                                        deq_rsp_valid,
    input  logic                   [tsn_pkg::PortW-1:0] deq_port,
    input  logic                   [ tsn_pkg::PtpW-1:0] deq_ts,
    output logic                                        info_valid,
    output tsn_pkg::host_tx_user_t                      info
);

  localparam int unsigned AddrW = $clog2(Depth);

  // dequeue responses return in request order, so one bit per request marks the host copies
  logic [Depth-1:0] host_q;
  logic [AddrW:0] wr_ptr_q;
  logic [AddrW:0] rd_ptr_q;
  logic outstanding;

  assign outstanding = wr_ptr_q != rd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_q   <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (deq_fire) begin
        host_q[wr_ptr_q[AddrW-1:0]] <= deq_host;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (deq_rsp_valid && outstanding) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid <= 1'b0;
      info <= '0;
    end else begin
      info_valid <= deq_rsp_valid && outstanding && host_q[rd_ptr_q[AddrW-1:0]];
      info.in_port <= deq_port;
      info.ts <= deq_ts;
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) deq_rsp_valid |-> outstanding);
  assert property (@(posedge clk) disable iff (!rst_n)
                   deq_fire |-> (wr_ptr_q - rd_ptr_q) < (AddrW + 1)'(Depth));

endmodule
