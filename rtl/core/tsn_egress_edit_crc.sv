module tsn_egress_edit_crc #(
    parameter int unsigned NumContexts = 25,
    localparam int unsigned HeadW = 8 * tsn_egress_pkg::HeadBytes
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic in_valid,
    // positions and edits are the output side's business
    // verilator lint_off UNUSEDSIGNAL
    input tsn_egress_pkg::pass_t in_pass,
    // verilator lint_on UNUSEDSIGNAL
    input logic [tsn_pkg::BeatBits-1:0] raw,
    input logic [HeadW-1:0] head,
    input logic [tsn_pkg::BeatBits-1:0] last_aligned,
    input logic [tsn_pkg::BeatBits-1:0] end_aligned,

    output logic out_valid,
    output logic bad,
    output logic [31:0] fcs
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  `include "tsn_crc32_residue.svh"

  localparam int unsigned NC = NumContexts;
  localparam int unsigned LowBytes = HeadBytes - BeatBytes;

  localparam logic [31:0] Ones22 = crc_ones_after_zeros(22);
  localparam logic [31:0] Ones26 = crc_ones_after_zeros(26);
  localparam logic [31:0] Ones28 = crc_ones_after_zeros(28);
  localparam logic [31:0] Ones30 = crc_ones_after_zeros(30);
  localparam logic [31:0] Ones32 = crc_ones_after_zeros(32);
  localparam logic [31:0] Ones34 = crc_ones_after_zeros(34);
  localparam logic [31:0] Ones36 = crc_ones_after_zeros(36);
  localparam logic [31:0] Ones38 = crc_ones_after_zeros(38);
  localparam logic [31:0] Ones42 = crc_ones_after_zeros(42);

  // crc state after the edited first beat, by its length
  function automatic logic [31:0] ones_after(input logic [5:0] bytes);
    case (bytes)
      6'd22:   return Ones22;
      6'd26:   return Ones26;
      6'd28:   return Ones28;
      6'd30:   return Ones30;
      6'd34:   return Ones34;
      6'd36:   return Ones36;
      6'd38:   return Ones38;
      6'd42:   return Ones42;
      default: return Ones32;
    endcase
  endfunction

  // data terms from a zero start
  logic [31:0] d_full;
  logic [31:0] head_low;
  logic [31:0] d_head;
  logic [31:0] x_data;
  logic [31:0] y_data;

  tsn_crc32_256 u_d_full (
      .crc_i(32'd0),
      .data (raw),
      .count(6'd32),
      .crc_o(d_full)
  );

  tsn_crc32_256 u_head_low (
      .crc_i(32'd0),
      .data ({(BeatBits - 8 * LowBytes)'(0), head[8*LowBytes-1:0]}),
      .count(6'(LowBytes)),
      .crc_o(head_low)
  );

  tsn_crc32_256 u_d_head (
      .crc_i(32'd0),
      .data (head[HeadW-1:8*LowBytes]),
      .count(6'd32),
      .crc_o(d_head)
  );

  tsn_crc32_256 u_x_data (
      .crc_i(32'd0),
      .data (last_aligned),
      .count(6'd32),
      .crc_o(x_data)
  );

  tsn_crc32_256 u_y_data (
      .crc_i(32'd0),
      .data (end_aligned),
      .count(6'd32),
      .crc_o(y_data)
  );

  // running crc states per context: original and new
  logic [NC-1:0][31:0] orig_tbl_q;
  logic [NC-1:0][31:0] new_tbl_q;

  logic d_valid_q;
  pass_t d_pass_q;
  logic [31:0] d_orig_term_q;
  logic [31:0] d_new_term_q;
  logic [31:0] d_x_data_q;
  logic [31:0] d_y_data_q;
  logic [31:0] d_head_low_q;
  logic [31:0] d_orig_rd_q;
  logic [31:0] d_new_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_pass_q <= '0;
      d_orig_term_q <= '0;
      d_new_term_q <= '0;
      d_x_data_q <= '0;
      d_y_data_q <= '0;
      d_head_low_q <= '0;
      d_orig_rd_q <= '0;
      d_new_rd_q <= '0;
    end else begin
      d_valid_q <= in_valid;
      d_pass_q <= in_pass;
      d_orig_term_q <= in_pass.first ? (d_full ^ Ones32) : d_full;
      d_new_term_q <= in_pass.first ? (d_head ^ ones_after(in_pass.desc.head_bytes)) : d_full;
      d_x_data_q <= x_data;
      d_y_data_q <= y_data;
      d_head_low_q <= head_low;
      d_orig_rd_q <= orig_tbl_q[in_pass.context_id];
      d_new_rd_q <= new_tbl_q[in_pass.context_id];
    end
  end


  // stage d: the loop, one beat per cycle per context
  logic e_valid_q;
  pass_t e_pass_q;
  logic [31:0] e_orig_q;
  logic [31:0] e_new_q;
  logic [31:0] e_x_data_q;
  logic [31:0] e_y_data_q;
  logic [31:0] orig_in;
  logic [31:0] new_in;
  logic [31:0] orig_adv;
  logic [31:0] new_adv;
  logic [31:0] orig_next;
  logic [31:0] new_next;
  logic loop_bypass;
  logic loop_write;

  assign loop_bypass = e_valid_q && (e_pass_q.kind == PassData) &&
      (e_pass_q.context_id == d_pass_q.context_id);
  assign orig_in = loop_bypass ? e_orig_q : d_orig_rd_q;
  assign new_in = loop_bypass ? e_new_q : d_new_rd_q;
  assign loop_write = d_valid_q && (d_pass_q.kind == PassData);

  tsn_crc32_256 u_orig_adv (
      .crc_i(orig_in),
      .data ('0),
      .count(6'd32),
      .crc_o(orig_adv)
  );

  tsn_crc32_256 u_new_adv (
      .crc_i(new_in),
      .data ('0),
      .count(6'd32),
      .crc_o(new_adv)
  );

  logic [31:0] head_adv;

  tsn_crc32_256 u_head_adv (
      .crc_i(d_head_low_q),
      .data ('0),
      .count(6'd32),
      .crc_o(head_adv)
  );

  always_comb begin
    orig_next = orig_in;
    new_next  = new_in;
    if (d_pass_q.kind == PassData) begin
      if (!d_pass_q.last_in) begin
        orig_next = d_pass_q.first ? d_orig_term_q : (orig_adv ^ d_orig_term_q);
      end
      if (d_pass_q.before_end) begin
        new_next = d_pass_q.first ? (head_adv ^ d_new_term_q) : (new_adv ^ d_new_term_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
      e_pass_q <= '0;
      e_orig_q <= '0;
      e_new_q <= '0;
      e_x_data_q <= '0;
      e_y_data_q <= '0;
      orig_tbl_q <= '0;
      new_tbl_q <= '0;
    end else begin
      e_valid_q <= d_valid_q;
      e_pass_q <= d_pass_q;
      e_orig_q <= orig_next;
      e_new_q <= new_next;
      e_x_data_q <= d_x_data_q;
      e_y_data_q <= d_y_data_q;
      if (loop_write) begin
        orig_tbl_q[d_pass_q.context_id] <= orig_next;
        new_tbl_q[d_pass_q.context_id]  <= new_next;
      end
    end
  end


  // stage e: the short last step of each crc
  logic [31:0] x_state;
  logic [31:0] y_state;

  tsn_crc32_256 u_x_state (
      .crc_i(e_orig_q),
      .data ('0),
      .count(e_pass_q.desc.last_count),
      .crc_o(x_state)
  );

  tsn_crc32_256 u_y_state (
      .crc_i(e_new_q),
      .data ('0),
      .count(e_pass_q.desc.data_end_count),
      .crc_o(y_state)
  );

  logic f_valid_q;
  pass_t f_pass_q;
  logic [31:0] f_x_state_q;
  logic [31:0] f_y_state_q;
  logic [31:0] f_x_data_q;
  logic [31:0] f_y_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_q <= 1'b0;
      f_pass_q <= '0;
      f_x_state_q <= '0;
      f_y_state_q <= '0;
      f_x_data_q <= '0;
      f_y_data_q <= '0;
    end else begin
      f_valid_q <= e_valid_q;
      f_pass_q <= e_pass_q;
      f_x_state_q <= x_state;
      f_y_state_q <= y_state;
      f_x_data_q <= e_x_data_q;
      f_y_data_q <= e_y_data_q;
    end
  end


  // stage f: residue check of the stored fcs
  logic g_valid_q;
  // only the pad count is left to use in stage g
  // verilator lint_off UNUSEDSIGNAL
  pass_t g_pass_q;
  // verilator lint_on UNUSEDSIGNAL
  logic g_bad_q;
  logic [31:0] g_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid_q <= 1'b0;
      g_pass_q  <= '0;
      g_bad_q   <= 1'b0;
      g_new_q   <= '0;
    end else begin
      g_valid_q <= f_valid_q;
      g_pass_q  <= f_pass_q;
      g_bad_q   <= !tsn_crc32_residue_ok(f_x_state_q ^ f_x_data_q);
      g_new_q   <= f_y_state_q ^ f_y_data_q;
    end
  end


  // stage g: padding into the new crc
  logic [31:0] padded;

  tsn_crc32_256 u_pad (
      .crc_i(g_new_q),
      .data ('0),
      .count({2'b00, g_pass_q.desc.pad_count}),
      .crc_o(padded)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      bad <= 1'b0;
      fcs <= '0;
    end else begin
      out_valid <= g_valid_q;
      bad <= g_bad_q;
      fcs <= ~((g_pass_q.desc.pad_count != '0) ? padded : g_new_q);
    end
  end

endmodule
