module tsn_egress_shaper #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned WireW = 16,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned NQ = tsn_pkg::num_queues(Cfg),
    localparam int unsigned SlopeW = 20,
    localparam int unsigned BoundW = 16,
    localparam int unsigned CreditW = 34
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [NQ-1:0]      nonempty,
    input logic [NP-1:0][7:0] gate,

    // two shapers per port; slopes in bytes per core cycle with 16 fraction bits, send slope
    // and low credit as two's complement
    input logic [NP-1:0][1:0]                      enable,
    input logic [NP-1:0][1:0][tsn_pkg::ClassW-1:0] shaped_class,
    input logic [NP-1:0][1:0][         SlopeW-1:0] idle_slope,
    input logic [NP-1:0][1:0][         SlopeW-1:0] send_slope,
    input logic [NP-1:0][1:0][         BoundW-1:0] hi_credit,
    input logic [NP-1:0][1:0][         BoundW-1:0] lo_credit,

    // frames selected, with their wire time in core cycles
    input logic                       sent_valid,
    input logic [ tsn_pkg::PortW-1:0] sent_port,
    input logic [tsn_pkg::ClassW-1:0] sent_class,
    input logic [          WireW-1:0] sent_wire,

    output logic [NP-1:0][1:0][CreditW-1:0] credit,
    output logic [NP-1:0][7:0]              shaper_ok
);

  import tsn_pkg::*;

  localparam int unsigned FracW = 16;

  typedef logic signed [CreditW-1:0] credit_t;

  function automatic credit_t from_bytes(input logic [BoundW-1:0] bytes, input logic signed_value);
    logic [CreditW-FracW-1:0] whole;
    whole = signed_value ? {{(CreditW - FracW - BoundW) {bytes[BoundW-1]}}, bytes} :
        (CreditW - FracW)'(bytes);
    return credit_t'({whole, FracW'(0)});
  endfunction

  // bounds and slopes, with the limits moved by one step so that the clamp needs no second add
  credit_t [NP-1:0][1:0] idle_q;
  credit_t [NP-1:0][1:0] send_q;
  credit_t [NP-1:0][1:0] hi_q;
  credit_t [NP-1:0][1:0] lo_q;
  credit_t [NP-1:0][1:0] hi_step_q;
  credit_t [NP-1:0][1:0] lo_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      send_q <= '0;
      hi_q <= '0;
      lo_q <= '0;
      hi_step_q <= '0;
      lo_step_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          idle_q[p][s] <= credit_t'(idle_slope[p][s]);
          send_q[p][s] <= credit_t'({
            {(CreditW - SlopeW) {send_slope[p][s][SlopeW-1]}}, send_slope[p][s]
          });
          hi_q[p][s] <= from_bytes(hi_credit[p][s], 1'b0);
          lo_q[p][s] <= from_bytes(lo_credit[p][s], 1'b1);
          hi_step_q[p][s] <= hi_q[p][s] - idle_q[p][s];
          lo_step_q[p][s] <= lo_q[p][s] - send_q[p][s];
        end
      end
    end
  end

  // selection events
  logic event_q;
  logic [PortW-1:0] event_port_q;
  logic [ClassW-1:0] event_class_q;
  logic [WireW-1:0] event_wire_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= 1'b0;
      event_port_q <= '0;
      event_class_q <= '0;
      event_wire_q <= '0;
    end else begin
      event_q <= sent_valid;
      event_port_q <= sent_port;
      event_class_q <= sent_class;
      event_wire_q <= sent_wire;
    end
  end

  // credit: send slope while a frame of the class is on the wire, idle slope while it waits
  // with its gate open, frozen while the gate is closed
  credit_t [NP-1:0][1:0] credit_q;
  logic [NP-1:0][1:0][WireW-1:0] busy_q;
  logic [NP-1:0][1:0][WireW-1:0] busy_d;
  logic [NP-1:0][1:0][ClassW-1:0] class_last_q;
  logic [NP-1:0][1:0] queued;
  logic [NP-1:0][1:0] open;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned s = 0; s < 2; s++) begin
        logic [WireW:0] busy;
        queued[p][s] = nonempty[p*NumClasses+32'(shaped_class[p][s])];
        open[p][s] = gate[p][shaped_class[p][s]];
        busy = {1'b0, busy_q[p][s]};
        if (busy_q[p][s] != '0) begin
          busy = busy - (WireW + 1)'(1);
        end

        // the frame on the wire belongs to the old class once the shaper is disabled or moved
        if (!enable[p][s] || shaped_class[p][s] != class_last_q[p][s]) begin
          busy = '0;
        end
        if (event_q && (event_port_q == PortW'(p)) && (event_class_q == shaped_class[p][s])) begin
          busy = busy + (WireW + 1)'(event_wire_q);
        end
        busy_d[p][s] = busy[WireW] ? '1 : busy[WireW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
      busy_q <= '0;
      class_last_q <= '0;
    end else begin
      busy_q <= busy_d;
      class_last_q <= shaped_class;
      for (int unsigned p = 0; p < NP; p++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if (!enable[p][s]) begin
            credit_q[p][s] <= '0;
          end else if (busy_q[p][s] != '0) begin
            credit_q[p][s] <= (credit_q[p][s] < lo_step_q[p][s]) ? lo_q[p][s] :
                credit_q[p][s] + send_q[p][s];
          end else if ((queued[p][s] || credit_q[p][s] < 0) && open[p][s]) begin
            credit_q[p][s] <= (credit_q[p][s] > hi_step_q[p][s]) ? hi_q[p][s] :
                credit_q[p][s] + idle_q[p][s];
          end else if (!queued[p][s] && credit_q[p][s] > 0) begin
            credit_q[p][s] <= '0;
          end
        end
      end
    end
  end

  logic [NP-1:0][7:0] ok_d;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        ok_d[p][k] = 1'b1;
        for (int unsigned s = 0; s < 2; s++) begin
          if (enable[p][s] && (shaped_class[p][s] == ClassW'(k)) && (credit_q[p][s] < 0)) begin
            ok_d[p][k] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_ok <= '1;
    end else begin
      shaper_ok <= ok_d;
    end
  end

  assign credit = credit_q;

  for (genvar p = 0; p < NP; p++) begin : g_check
    for (genvar s = 0; s < 2; s++) begin : g_shaper
      assert property (@(posedge clk) disable iff (!rst_n) enable[p][s] && $stable(
          enable[p][s]
      ) && $stable(
          hi_q[p][s]
      ) && $stable(
          lo_q[p][s]
      ) && $stable(
          hi_step_q[p][s]
      ) && $stable(
          lo_step_q[p][s]
      ) && (credit_q[p][s] >= lo_q[p][s]) && (credit_q[p][s] <= hi_q[p][s]) |=>
          (credit_q[p][s] >= lo_q[p][s]) && (credit_q[p][s] <= hi_q[p][s]));
    end
  end

endmodule
