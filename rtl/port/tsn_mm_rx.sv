module tsn_mm_rx (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // from the decoder
    input  logic                                        word_valid,
    input  logic                [tsn_pkg::WordBits-1:0] word_data,
    input  logic                [                  2:0] word_last,
    input  logic                                        word_sof,
    input  logic                                        word_eof,
    input  logic                                        word_err,
    input  logic                [                  7:0] word_code,
    input  logic                                        sfd_valid,
    input  logic                [                  2:0] sfd_lane,
    input  logic                [                  7:0] sfd_code,
    // express stream
    output logic                                        exp_valid,
    output logic                [tsn_pkg::WordBits-1:0] exp_data,
    output logic                [                  2:0] exp_last,
    output logic                                        exp_sof,
    output logic                                        exp_eof,
    output tsn_pkg::rx_status_e                         exp_status,
    // preemptable stream
    output logic                                        pre_valid,
    output logic                [tsn_pkg::WordBits-1:0] pre_data,
    output logic                [                  2:0] pre_last,
    output logic                                        pre_sof,
    output logic                                        pre_eof,
    output tsn_pkg::rx_status_e                         pre_status,
    // timestamp event and cut
    output logic                                        ts_valid,
    output logic                                        ts_preempt,
    output logic                [                  2:0] ts_lane,
    output logic                                        cut
);

  `include "tsn_crc32_residue.svh"

  localparam logic [7:0] CodeSfd = 8'hD5;
  localparam int unsigned CutWords = tsn_pkg::CutBytes / (tsn_pkg::WordBits / 8);
  localparam int unsigned CountW = $clog2(CutWords);

  // frame state
  logic in_frame_q;
  logic err_q;
  logic [CountW-1:0] count_q;
  logic [31:0] crc_q;

  logic accept;
  logic frame_err;
  logic word_cut;
  logic [31:0] crc_in;
  logic [31:0] crc_next;
  logic [3:0] crc_count;

  assign accept = word_valid && (word_sof || in_frame_q);
  assign frame_err = (word_sof ? 1'b0 : err_q) || word_err || word_code != CodeSfd;
  assign word_cut = !word_eof && !word_sof && count_q == CountW'(CutWords - 1);
  assign crc_in = word_sof ? '1 : crc_q;
  assign crc_count = word_eof ? {1'b0, word_last} + 4'd1 : 4'd8;

  tsn_crc32_64 u_crc (
      .crc_i(crc_in),
      .data (word_data),
      .count(crc_count),
      .crc_o(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      err_q <= 1'b0;
      count_q <= '0;
      crc_q <= '1;
    end else if (accept) begin
      in_frame_q <= !word_eof && !word_cut;
      err_q <= frame_err;
      count_q <= word_sof ? CountW'(1) : count_q + CountW'(1);
      crc_q <= crc_next;
    end
  end

  // express output; SMD frames are not decoded yet and leave here as receive errors
  tsn_pkg::rx_status_e status;

  always_comb begin
    status = tsn_pkg::RxOk;
    if (word_cut) begin
      status = tsn_pkg::RxCut;
    end else if (word_eof && frame_err) begin
      status = tsn_pkg::RxPhyErr;
    end else if (word_eof && !tsn_crc32_residue_ok(crc_next)) begin
      status = tsn_pkg::RxFcsErr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid <= 1'b0;
      exp_last <= '0;
      exp_sof <= 1'b0;
      exp_eof <= 1'b0;
      exp_status <= tsn_pkg::RxOk;
      cut <= 1'b0;
    end else begin
      exp_valid <= accept;
      exp_last <= word_cut ? '1 : word_last;
      exp_sof <= word_sof;
      exp_eof <= word_eof || word_cut;
      exp_status <= status;
      cut <= accept && word_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      exp_data <= word_data;
    end
  end

  // preemptable stream, carries nothing until reassembly is built
  assign pre_valid = 1'b0;
  assign pre_data = '0;
  assign pre_last = '0;
  assign pre_sof = 1'b0;
  assign pre_eof = 1'b0;
  assign pre_status = tsn_pkg::RxOk;

  // timestamp events of express frames only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_valid <= 1'b0;
      ts_lane  <= '0;
    end else begin
      ts_valid <= sfd_valid && sfd_code == CodeSfd;
      ts_lane  <= sfd_lane;
    end
  end

  assign ts_preempt = 1'b0;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_sof |-> !in_frame_q);
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid && exp_eof |=> !exp_valid || exp_sof);
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> count_q < CountW'(CutWords));

endmodule
