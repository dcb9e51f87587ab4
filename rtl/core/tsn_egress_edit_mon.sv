module tsn_egress_edit_mon #(
    parameter int unsigned NumContexts = 25
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                                      beat_valid,
    input logic              [tsn_pkg::ContextW-1:0] beat_context,
    // the timestamp request is not part of the frame
    // verilator lint_off UNUSEDSIGNAL
    input tsn_pkg::tx_beat_t                         beat,
    // verilator lint_on UNUSEDSIGNAL

    output logic                         mismatch,
    output logic [tsn_pkg::ContextW-1:0] mismatch_context
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  `include "tsn_crc32_residue.svh"

  localparam logic [31:0] Ones32 = crc_ones_after_zeros(BeatBytes);

  // stage 0: the last beat right aligned, so its data term is a full-beat crc
  logic m0_valid_q;
  logic [ContextW-1:0] m0_ctx_q;
  logic m0_sof_q;
  logic m0_eof_q;
  logic m0_err_q;
  logic [4:0] m0_last_q;
  logic [BeatBits-1:0] m0_data_q;
  logic [BeatBits-1:0] m0_aligned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_valid_q <= 1'b0;
      m0_ctx_q   <= '0;
      m0_sof_q   <= 1'b0;
      m0_eof_q   <= 1'b0;
      m0_err_q   <= 1'b0;
      m0_last_q  <= '0;
    end else begin
      m0_valid_q <= beat_valid && (32'(beat_context) < NumContexts);
      m0_ctx_q   <= beat_context;
      m0_sof_q   <= beat.sof;
      m0_eof_q   <= beat.eof;
      m0_err_q   <= beat.err;
      m0_last_q  <= beat.last_byte;
    end
  end

  always_ff @(posedge clk) begin
    m0_data_q <= beat.data;
    m0_aligned_q <= beat.data << {~beat.last_byte, 3'b000};
  end

  // stage 1: data terms
  logic [31:0] data_full;
  logic [31:0] data_part;

  tsn_crc32_256 u_full (
      .crc_i(32'd0),
      .data (m0_data_q),
      .count(6'd32),
      .crc_o(data_full)
  );

  tsn_crc32_256 u_part (
      .crc_i(32'd0),
      .data (m0_aligned_q),
      .count(6'd32),
      .crc_o(data_part)
  );

  logic m1_valid_q;
  logic [ContextW-1:0] m1_ctx_q;
  logic m1_sof_q;
  logic m1_eof_q;
  logic m1_err_q;
  logic [5:0] m1_count_q;
  logic [31:0] m1_full_q;
  logic [31:0] m1_part_q;
  logic [31:0] m1_state_q;
  logic [NumContexts-1:0][31:0] state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
      m1_ctx_q   <= '0;
      m1_sof_q   <= 1'b0;
      m1_eof_q   <= 1'b0;
      m1_err_q   <= 1'b0;
      m1_count_q <= '0;
      m1_full_q  <= '0;
      m1_part_q  <= '0;
      m1_state_q <= '0;
    end else begin
      m1_valid_q <= m0_valid_q;
      m1_ctx_q   <= m0_ctx_q;
      m1_sof_q   <= m0_sof_q;
      m1_eof_q   <= m0_eof_q;
      m1_err_q   <= m0_err_q;
      m1_count_q <= {1'b0, m0_last_q} + 6'd1;
      m1_full_q  <= m0_sof_q ? (data_full ^ Ones32) : data_full;
      m1_part_q  <= data_part;
      m1_state_q <= state_q[m0_ctx_q];
    end
  end

  // stage 2: running state per context, bypassed from the previous beat
  logic [31:0] state_in;
  logic [31:0] state_adv;
  logic m2_valid_q;
  logic [ContextW-1:0] m2_ctx_q;
  logic m2_check_q;
  logic [5:0] m2_count_q;
  logic [31:0] m2_part_q;
  logic [31:0] m2_state_q;

  assign state_in = (m2_valid_q && (m2_ctx_q == m1_ctx_q)) ? m2_state_q : m1_state_q;

  tsn_crc32_256 u_adv (
      .crc_i(state_in),
      .data ('0),
      .count(6'd32),
      .crc_o(state_adv)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_valid_q <= 1'b0;
      m2_ctx_q <= '0;
      m2_check_q <= 1'b0;
      m2_count_q <= '0;
      m2_part_q <= '0;
      m2_state_q <= '0;
      state_q <= '0;
    end else begin
      m2_valid_q <= m1_valid_q;
      m2_ctx_q   <= m1_ctx_q;
      m2_check_q <= m1_valid_q && m1_eof_q && !m1_err_q;
      m2_count_q <= m1_count_q;
      m2_part_q  <= m1_part_q;
      if (m1_valid_q) begin
        if (m1_eof_q) begin
          m2_state_q <= state_in;
        end else begin
          m2_state_q <= m1_sof_q ? m1_full_q : (state_adv ^ m1_full_q);
          state_q[m1_ctx_q] <= m1_sof_q ? m1_full_q : (state_adv ^ m1_full_q);
        end
      end
    end
  end

  // stage 3: last beat, stage 4: residue
  logic [31:0] state_part;
  logic m3_check_q;
  logic [ContextW-1:0] m3_ctx_q;
  logic [31:0] m3_state_q;
  logic [31:0] m3_part_q;

  tsn_crc32_256 u_last (
      .crc_i(m2_state_q),
      .data ('0),
      .count(m2_count_q),
      .crc_o(state_part)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_check_q <= 1'b0;
      m3_ctx_q <= '0;
      m3_state_q <= '0;
      m3_part_q <= '0;
      mismatch <= 1'b0;
      mismatch_context <= '0;
    end else begin
      m3_check_q <= m2_check_q;
      m3_ctx_q <= m2_ctx_q;
      m3_state_q <= state_part;
      m3_part_q <= m2_part_q;
      mismatch <= m3_check_q && !tsn_crc32_residue_ok(m3_state_q ^ m3_part_q);
      mismatch_context <= m3_ctx_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat.eof && !beat.err |-> !beat.sof);

endmodule
