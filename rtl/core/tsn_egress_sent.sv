module tsn_egress_sent #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter int unsigned Depth = 8,
    localparam int unsigned NP = tsn_pkg::num_ports(Cfg),
    localparam int unsigned LenW = tsn_pkg::FrameLenW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // editor beats; only the control fields are read
    input logic                         beat_valid,
    input logic [tsn_pkg::ContextW-1:0] beat_context,
    input logic                         beat_sof,
    input logic                         beat_eof,
    input logic                         beat_err,
    input logic [                  4:0] beat_last,

    // transmit MACs
    input logic                [NP-1:0][1:0] report_valid,
    input tsn_pkg::tx_report_e [NP-1:0][1:0] report,
    input logic                [NP-1:0][1:0] lost,

    // frames sent per port and their bytes, both MACs added
    output logic [NP-1:0][   1:0] frames,
    output logic [NP-1:0][LenW:0] bytes
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NumLineCtx = 2 * NL;
  localparam int unsigned HostCtx = 2 * NL;
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  // input registers
  logic beat_valid_q;
  logic [ContextW-1:0] beat_context_q;
  logic beat_sof_q;
  logic beat_eof_q;
  logic beat_err_q;
  logic [4:0] beat_last_q;
  logic [NP-1:0][1:0] report_valid_q;
  tx_report_e [NP-1:0][1:0] report_q;
  logic [NP-1:0][1:0] lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q   <= 1'b0;
      report_valid_q <= '0;
      lost_q         <= '0;
    end else begin
      beat_valid_q   <= beat_valid;
      report_valid_q <= report_valid;
      lost_q         <= lost;
    end
  end

  always_ff @(posedge clk) begin
    beat_context_q <= beat_context;
    beat_sof_q     <= beat_sof;
    beat_eof_q     <= beat_eof;
    beat_err_q     <= beat_err;
    beat_last_q    <= beat_last;
    report_q       <= report;
  end

  // Lengths of the frames whose first beat was written, in the order of their reports. A flush
  // marker (start, end and error) gets no report and no entry. A frame that ends with an error
  // keeps no length, since its report is never a sent one.
  logic [NumLineCtx:0][BeatCountW-1:0] beats_q;
  logic [NumLineCtx:0][BeatCountW-1:0] beats_d;
  logic [NumLineCtx-1:0][Depth-1:0][LenW-1:0] length_q;
  logic [NumLineCtx-1:0][IdxW-1:0] slot_q;
  logic [NumLineCtx-1:0][IdxW-1:0] wr_q;
  logic [NumLineCtx-1:0][IdxW-1:0] rd_q;
  logic [NumLineCtx-1:0][CountW-1:0] count_q;
  logic [NumLineCtx-1:0] push;
  logic [NumLineCtx-1:0] pop;
  logic [NumLineCtx-1:0] close;
  logic [NumLineCtx:0] sent_d;
  logic [NumLineCtx:0][LenW-1:0] sent_length_d;
  logic [LenW-1:0] beat_length;

  // bytes of the frame up to and including an end beat
  assign beat_length = LenW'({beats_q[beat_context_q], BeatShift'(0)}) + LenW'(beat_last_q) +
      LenW'(1);

  always_comb begin
    for (int unsigned c = 0; c <= NumLineCtx; c++) begin
      logic mine;
      mine = beat_valid_q && beat_context_q == ContextW'(c);
      beats_d[c] = beats_q[c];
      if (mine && beat_sof_q) begin
        beats_d[c] = BeatCountW'(1);
      end else if (mine && !beat_eof_q) begin
        beats_d[c] = beats_q[c] + BeatCountW'(1);
      end
    end
    for (int unsigned c = 0; c < NumLineCtx; c++) begin
      logic mine;
      mine = beat_valid_q && beat_context_q == ContextW'(c);
      push[c] = mine && beat_sof_q && !beat_err_q && !lost_q[ctx_port(c)][ctx_mac(c)];
      close[c] = mine && !beat_sof_q && beat_eof_q && !beat_err_q;
      pop[c] = report_valid_q[ctx_port(c)][ctx_mac(c)] && (count_q[c] != '0 || push[c]);
      sent_d[c] = pop[c] && report_q[ctx_port(c)][ctx_mac(c)] == ReportSent;
      sent_length_d[c] = length_q[c][rd_q[c]];
    end
    sent_d[HostCtx] = beat_valid_q && beat_context_q == ContextW'(HostCtx) && !beat_sof_q &&
        beat_eof_q && !beat_err_q;
    sent_length_d[HostCtx] = beat_length;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      slot_q  <= '0;
      wr_q    <= '0;
      rd_q    <= '0;
      count_q <= '0;
    end else begin
      beats_q <= beats_d;
      for (int unsigned c = 0; c < NumLineCtx; c++) begin
        if (lost_q[ctx_port(c)][ctx_mac(c)]) begin
          rd_q[c]    <= wr_q[c];
          count_q[c] <= '0;
        end else begin
          wr_q[c] <= wr_q[c] + IdxW'(push[c]);
          rd_q[c] <= rd_q[c] + IdxW'(pop[c]);
          count_q[c] <= count_q[c] + CountW'(push[c]) - CountW'(pop[c]);
        end
        if (push[c]) begin
          slot_q[c] <= wr_q[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumLineCtx; c++) begin
      if (close[c]) begin
        length_q[c][slot_q[c]] <= beat_length;
      end
    end
  end

  // sent events, then their sum per port
  logic [NumLineCtx:0] sent_q;
  logic [NumLineCtx:0][LenW-1:0] sent_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_d;
    end
  end

  always_ff @(posedge clk) begin
    sent_length_q <= sent_length_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames <= '0;
      bytes  <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        logic [1:0] count;
        logic [LenW:0] sum;
        count = '0;
        sum   = '0;
        for (int unsigned m = 0; m < 2; m++) begin
          if (2 * p + m <= NumLineCtx && sent_q[2*p+m]) begin
            count = count + 2'd1;
            sum   = sum + (LenW + 1)'(sent_length_q[2*p+m]);
          end
        end
        frames[p] <= count;
        bytes[p]  <= sum;
      end
    end
  end

  // assertions
  for (genvar c = 0; c < NumLineCtx; c++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     push[c] |-> count_q[c] != CountW'(Depth) || pop[c]);
  end

  initial begin
    assert ((1 << IdxW) == Depth);
  end

endmodule
