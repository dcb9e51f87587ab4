module tsn_port_fault #(
    parameter  tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned   NL  = tsn_pkg::line_ports(Cfg),
    localparam int unsigned   NQ  = tsn_pkg::num_queues(Cfg)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic            [NL-1:0] link_up,
    input  logic            [NQ-1:0] queue_nonempty,
    input  logic            [NL-1:0] rx_cross_error,
    input  logic            [NL-1:0] merge_mismatch,
    output tsn_pkg::fault_t          fault
);

  import tsn_pkg::*;

  localparam int unsigned PortIdxW = $clog2(NL);

  // events waiting for the fault output, one bit per port and kind
  logic [NL-1:0] link_q;
  logic [NL-1:0] loss_pend_q;
  logic [NL-1:0] cross_pend_q;
  logic [NL-1:0] vote_pend_q;
  logic [NL-1:0] loss_new;
  logic [NL-1:0] loss_take;
  logic [NL-1:0] cross_take;
  logic [NL-1:0] vote_take;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      loss_new[p] = link_q[p] && !link_up[p] && (|queue_nonempty[p*NumClasses+:NumClasses]);
    end
  end

  // crossing errors first, then link losses and voter mismatches, lowest port first
  logic cross_any;
  logic loss_any;
  logic vote_any;
  logic [PortIdxW-1:0] cross_port;
  logic [PortIdxW-1:0] loss_port;
  logic [PortIdxW-1:0] vote_port;

  always_comb begin
    cross_any  = 1'b0;
    loss_any   = 1'b0;
    vote_any   = 1'b0;
    cross_port = '0;
    loss_port  = '0;
    vote_port  = '0;
    for (int p = NL - 1; p >= 0; p--) begin
      if (cross_pend_q[p]) begin
        cross_any  = 1'b1;
        cross_port = PortIdxW'(p);
      end
      if (loss_pend_q[p]) begin
        loss_any  = 1'b1;
        loss_port = PortIdxW'(p);
      end
      if (vote_pend_q[p]) begin
        vote_any  = 1'b1;
        vote_port = PortIdxW'(p);
      end
    end
    cross_take = '0;
    loss_take  = '0;
    vote_take  = '0;
    if (cross_any) begin
      cross_take[cross_port] = 1'b1;
    end else if (loss_any) begin
      loss_take[loss_port] = 1'b1;
    end else if (vote_any) begin
      vote_take[vote_port] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q       <= '0;
      loss_pend_q  <= '0;
      cross_pend_q <= '0;
      vote_pend_q  <= '0;
      fault        <= '0;
    end else begin
      link_q       <= link_up;
      loss_pend_q  <= (loss_pend_q & ~loss_take) | loss_new;
      cross_pend_q <= (cross_pend_q & ~cross_take) | rx_cross_error;
      vote_pend_q  <= (vote_pend_q & ~vote_take) | merge_mismatch;
      fault        <= '0;
      if (cross_any) begin
        fault.valid       <= 1'b1;
        fault.fault_class <= FaultUncorrectable;
        fault.unit        <= UnitPort;
        fault.index       <= 16'(cross_port);
      end else if (loss_any) begin
        fault.valid       <= 1'b1;
        fault.fault_class <= FaultStream;
        fault.unit        <= UnitPort;
        fault.index       <= 16'(loss_port);
      end else if (vote_any) begin
        fault.valid       <= 1'b1;
        fault.fault_class <= FaultCorrected;
        fault.unit        <= UnitPort;
        fault.index       <= 16'(vote_port);
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cross_take | loss_take | vote_take
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fault.valid |-> fault.unit == UnitPort);

endmodule
