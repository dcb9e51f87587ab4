module tsn_psfp_isolate #(
    parameter int unsigned Ports = 12
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [Ports-1:0] rx_cut,
    input logic             red_valid,
    input logic [      3:0] red_port,

    input logic [Ports-1:0] enable,
    input logic [      7:0] cut_threshold,
    input logic [     15:0] red_threshold,
    input logic [     31:0] window,
    input logic [Ports-1:0] release_ports,

    output logic [Ports-1:0] isolated,
    output logic [Ports-1:0][7:0] cut_count,
    output logic [Ports-1:0][15:0] red_count,
    output tsn_pkg::fault_t fault
);

  import tsn_pkg::FaultStream;
  import tsn_pkg::UnitPsfp;

  localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1;

  // window
  logic [31:0] window_count_q;
  logic window_end;

  assign window_end = window != '0 && window_count_q >= window - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
    end else if (window_end) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q + 1'b1;
    end
  end

  // events per port
  logic [Ports-1:0] trip;
  logic [Ports-1:0] report_q;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      trip[p] = enable[p] && !isolated[p] &&
          ((cut_threshold != '0 && rx_cut[p] && cut_count[p] + 1'b1 >= cut_threshold) ||
           (red_threshold != '0 && red_valid && red_port == 4'(p) &&
            red_count[p] + 1'b1 >= red_threshold));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isolated  <= '0;
      cut_count <= '0;
      red_count <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (release_ports[p] || window_end) begin
          cut_count[p] <= '0;
          red_count[p] <= '0;
        end else begin
          if (rx_cut[p] && cut_count[p] != '1) begin
            cut_count[p] <= cut_count[p] + 1'b1;
          end
          if (red_valid && red_port == 4'(p) && red_count[p] != '1) begin
            red_count[p] <= red_count[p] + 1'b1;
          end
        end
        if (release_ports[p]) begin
          isolated[p] <= 1'b0;
        end else if (trip[p]) begin
          isolated[p] <= 1'b1;
        end
      end
    end
  end

  // one stream fault per isolated port, lowest port first
  logic pick_valid;
  logic [PortW-1:0] pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int p = Ports - 1; p >= 0; p--) begin
      if (report_q[p]) begin
        pick_valid = 1'b1;
        pick = PortW'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
      fault <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (trip[p]) begin
          report_q[p] <= 1'b1;
        end else if (pick_valid && pick == PortW'(p)) begin
          report_q[p] <= 1'b0;
        end
      end
      fault <= '0;
      fault.unit <= UnitPsfp;
      fault.fault_class <= FaultStream;
      if (pick_valid) begin
        fault.valid <= 1'b1;
        fault.index <= 16'(pick);
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n)
      trip != '0 && release_ports == '0 |=> (isolated & $past(
      trip
  )) == $past(
      trip
  ));
  assert property (@(posedge clk) disable iff (!rst_n) release_ports != '0 |=> (isolated & $past(
      release_ports
  )) == '0);

endmodule
