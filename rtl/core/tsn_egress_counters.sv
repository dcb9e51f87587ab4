module tsn_egress_counters #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [            NP-1:0][1:0] started,
    input logic [            NP-1:0]      underrun,
    input logic                           drop_valid,
    input logic [tsn_pkg::PortW-1:0]      drop_port,
    input logic                           overrun_valid,
    input logic [tsn_pkg::PortW-1:0]      overrun_port,

    // writes clear a port's counters whatever the data
    // verilator lint_off UNUSEDSIGNAL
    input  req_t tbl_req,
    // verilator lint_on UNUSEDSIGNAL
    output rsp_t tbl_rsp
);

  import tsn_pkg::*;

  localparam int unsigned CountW = 32;

  logic [NP-1:0][CountW-1:0] frames_q;
  logic [NP-1:0][CountW-1:0] underruns_q;
  logic [NP-1:0][CountW-1:0] drops_q;
  logic [NP-1:0][CountW-1:0] overruns_q;
  logic tbl_clear;
  logic [PortW-1:0] tbl_port;

  assign tbl_port = tbl_req.index[PortW-1:0];
  assign tbl_clear = tbl_req.valid && tbl_req.write && (tbl_req.table_sel == 4'd0) &&
      (tbl_req.index < 16'(NP));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= '0;
      underruns_q <= '0;
      drops_q <= '0;
      overruns_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (tbl_clear && (tbl_port == PortW'(p))) begin
          frames_q[p] <= '0;
          underruns_q[p] <= '0;
          drops_q[p] <= '0;
          overruns_q[p] <= '0;
        end else begin
          frames_q[p] <= frames_q[p] + CountW'(started[p][0]) + CountW'(started[p][1]);
          underruns_q[p] <= underruns_q[p] + CountW'(underrun[p]);
          if (drop_valid && (drop_port == PortW'(p))) begin
            drops_q[p] <= drops_q[p] + CountW'(1);
          end
          if (overrun_valid && (overrun_port == PortW'(p))) begin
            overruns_q[p] <= overruns_q[p] + CountW'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp <= '0;
    end else begin
      tbl_rsp <= '0;
      if (tbl_req.valid) begin
        tbl_rsp.valid <= 1'b1;
        if (tbl_req.table_sel != 4'd0 || tbl_req.index >= 16'(NP)) begin
          tbl_rsp.error <= 1'b1;
        end else if (!tbl_req.write) begin
          tbl_rsp.rdata <= {
            overruns_q[tbl_port], drops_q[tbl_port], underruns_q[tbl_port], frames_q[tbl_port]
          };
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> tbl_rsp.valid);

endmodule
