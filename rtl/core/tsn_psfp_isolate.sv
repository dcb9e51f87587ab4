module tsn_psfp_isolate #(
    parameter  int unsigned Ports   = 12,
    localparam int unsigned PolicyW = Ports + 56
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [Ports-1:0] rx_cut,
    input logic             red_valid,
    input logic [      3:0] red_port,

    input  logic               policy_write,
    input  logic [PolicyW-1:0] policy_wdata,
    input  logic [        1:0] policy_inject,
    output logic [PolicyW-1:0] policy,
    output logic               policy_error,
    input  logic [  Ports-1:0] release_ports,

    output logic [Ports-1:0] isolated,
    output logic [Ports-1:0][7:0] cut_count,
    output logic [Ports-1:0][15:0] red_count,
    output tsn_pkg::fault_t fault,
    output tsn_pkg::fault_t policy_fault
);

  import tsn_pkg::FaultCorrected;
  import tsn_pkg::FaultStream;
  import tsn_pkg::FaultUncorrectable;
  import tsn_pkg::UnitPsfp;

  localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned CheckW = $clog2(PolicyW + $clog2(PolicyW) + 1) + 1;
  localparam int unsigned CodeW = PolicyW + CheckW;
  localparam logic [15:0] PolicyIndex = 16'h7000;

  // policy word with SECDED
  // The word is decoded in every cycle into a register. A corrected word is rewritten from that
  // register in the next cycle, and the check is masked in the cycle of a rewrite because the
  // decoder still shows the old codeword.
  logic [CodeW-1:0] code_q;
  logic [CodeW-1:0] code_d;
  logic [PolicyW-1:0] encode_in;
  logic [PolicyW-1:0] decoded;
  logic [CodeW-1:0] inject_mask;
  logic code_we;
  logic single;
  logic double;
  logic repair_q;
  logic double_seen_q;

  assign encode_in = policy_write ? policy_wdata : policy;
  assign inject_mask = policy_write ? CodeW'({policy_inject[1], |policy_inject}) : '0;
  assign code_we = policy_write || repair_q;

  tsn_secded_enc #(
      .DataW(PolicyW)
  ) u_enc (
      .data(encode_in),
      .code(code_d)
  );

  tsn_secded_dec #(
      .DataW(PolicyW)
  ) u_dec (
      .code      (code_q),
      .data      (decoded),
      .single_err(single),
      .double_err(double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= '0;
      policy <= '0;
      repair_q <= 1'b0;
      double_seen_q <= 1'b0;
      policy_fault <= '0;
    end else begin
      if (code_we) begin
        code_q <= code_d ^ inject_mask;
      end
      policy   <= decoded;
      repair_q <= single && !code_we;
      if (code_we) begin
        double_seen_q <= 1'b0;
      end else if (double) begin
        double_seen_q <= 1'b1;
      end
      policy_fault <= '0;
      policy_fault.unit <= UnitPsfp;
      policy_fault.index <= PolicyIndex;
      policy_fault.fault_class <= double ? FaultUncorrectable : FaultCorrected;
      policy_fault.valid <= !code_we && (single || (double && !double_seen_q));
    end
  end

  assign policy_error = double_seen_q;

  // policy fields
  logic [Ports-1:0] enable;
  logic [7:0] cut_threshold;
  logic [15:0] red_threshold;
  logic [31:0] window;

  assign enable = policy[Ports-1:0];
  assign cut_threshold = policy[Ports+:8];
  assign red_threshold = policy[Ports+8+:16];
  assign window = policy[Ports+24+:32];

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
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_write && policy_inject == '0 |=> !single && !double);

endmodule
