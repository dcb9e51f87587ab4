module tsn_egress_frame_info #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    localparam int unsigned CtxIdxW = $clog2(tsn_pkg::num_sources(Cfg)),
    localparam int unsigned WireW = 16
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic vlan_aware,
    input logic in_valid,
    input logic [CtxIdxW-1:0] in_ctx,
    // the timestamp and stream fields are not used on the way out
    // verilator lint_off UNUSEDSIGNAL
    input tsn_pkg::deq_rsp_t in_rsp,
    // verilator lint_on UNUSEDSIGNAL

    output logic info_valid,
    output logic [CtxIdxW-1:0] info_ctx,

    // egress length one cycle ahead of the outputs below
    output logic early_valid,
    output logic [CtxIdxW-1:0] early_ctx,
    output logic [tsn_pkg::FrameLenW-1:0] early_length,

    output logic out_valid,
    output logic [CtxIdxW-1:0] out_ctx,
    output tsn_pkg::deq_rsp_t out_rsp,
    output tsn_egress_pkg::edit_desc_t out_desc,
    output logic [tsn_pkg::FrameLenW-1:0] out_length,
    output logic [WireW-1:0] out_wire,
    output logic [WireW-1:0] out_frag
);

  import tsn_pkg::*;
  import tsn_egress_pkg::*;

  localparam int unsigned NL = line_ports(Cfg);
  localparam int unsigned NumXg = Cfg.num_xg;
  localparam int unsigned FragBytes = 148;

  function automatic int unsigned ctx_port(input int unsigned c);
    return c / 2;
  endfunction

  // dequeue response pipeline: edit rule, lengths and wire time
  logic d1_valid_q;
  logic [CtxIdxW-1:0] d1_ctx_q;
  deq_rsp_t d1_rsp_q;
  logic d1_insert_q;
  logic d1_vlan_strip_q;
  logic d1_rtag_strip_q;
  logic d1_rtag_insert_q;

  logic [PortW-1:0] in_port;

  assign in_port = PortW'(in_ctx >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_ctx_q <= '0;
      d1_rsp_q <= '0;
      d1_insert_q <= 1'b0;
      d1_vlan_strip_q <= 1'b0;
      d1_rtag_strip_q <= 1'b0;
      d1_rtag_insert_q <= 1'b0;
    end else begin
      d1_valid_q <= in_valid;
      if (in_valid) begin
        d1_ctx_q <= in_ctx;
        d1_rsp_q <= in_rsp;
        d1_insert_q <= vlan_aware && !in_rsp.frame.tag_in && !in_rsp.frame.untag_mask[in_port];
        d1_vlan_strip_q <= vlan_aware && in_rsp.frame.tag_in && in_rsp.frame.untag_mask[in_port];
        // the r-tag must lie in the first beat and after the addresses
        d1_rtag_strip_q <= in_rsp.frame.rtag_in && in_rsp.frame.rtag_strip_mask[in_port] &&
            (in_rsp.frame.rtag_offset >= 7'd12) && (in_rsp.frame.rtag_offset <= 7'd26);
        d1_rtag_insert_q <= !in_rsp.frame.rtag_in && in_rsp.frame.rtag_insert_mask[in_port];
      end
    end
  end

  logic d2_valid_q;
  logic [CtxIdxW-1:0] d2_ctx_q;
  deq_rsp_t d2_rsp_q;
  edit_desc_t d2_desc_q;
  logic [FrameLenW-1:0] d2_edit_len_q;

  logic [FrameLenW-1:0] len;
  logic [FrameLenW-1:0] delta;

  assign len = d1_rsp_q.frame.length;
  assign delta = FrameLenW'(d1_insert_q ? 4 : 0) - FrameLenW'(d1_vlan_strip_q ? 4 : 0) -
      FrameLenW'(d1_rtag_strip_q ? 6 : 0) + FrameLenW'(d1_rtag_insert_q ? 6 : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
      d2_ctx_q <= '0;
      d2_rsp_q <= '0;
      d2_desc_q <= '0;
      d2_edit_len_q <= '0;
    end else begin
      d2_valid_q <= d1_valid_q;
      if (d1_valid_q) begin
        d2_ctx_q <= d1_ctx_q;
        d2_rsp_q <= d1_rsp_q;
        d2_edit_len_q <= len + delta;
        d2_desc_q <= '0;
        d2_desc_q.edited <= d1_insert_q || d1_vlan_strip_q || d1_rtag_strip_q || d1_rtag_insert_q;
        d2_desc_q.insert <= d1_insert_q;
        d2_desc_q.vlan_strip <= d1_vlan_strip_q;
        d2_desc_q.rtag_strip <= d1_rtag_strip_q;
        // an inserted r-tag is placed after the vlan tag that leaves with the frame
        if (d1_rtag_insert_q) begin
          d2_desc_q.rtag_offset <= (d1_insert_q || (d1_rsp_q.frame.tag_in && !d1_vlan_strip_q)) ?
              5'd16 : 5'd12;
        end else begin
          d2_desc_q.rtag_offset <= d1_rsp_q.frame.rtag_offset[4:0];
        end
        d2_desc_q.rtag_insert <= d1_rtag_insert_q;
        d2_desc_q.seq <= d1_rsp_q.frame.seq;
        d2_desc_q.tci <= {d1_rsp_q.frame.pcp, 1'b0, d1_rsp_q.frame.vid};
        d2_desc_q.ts_req <= d1_rsp_q.frame.ts_req;
        d2_desc_q.head_bytes <= 6'(32 + 6'(delta));
        d2_desc_q.in_beats <= BeatCountW'((len + FrameLenW'(31)) >> 5);
        d2_desc_q.last_count <= 6'((len - 1'b1) & FrameLenW'(31)) + 6'd1;
        d2_desc_q.data_end_beat <= BeatCountW'((len - FrameLenW'(5)) >> 5);
        d2_desc_q.data_end_count <= 6'((len - FrameLenW'(5)) & FrameLenW'(31)) + 6'd1;
      end
    end
  end

  logic d3_valid_q;
  logic [CtxIdxW-1:0] d3_ctx_q;
  deq_rsp_t d3_rsp_q;
  edit_desc_t d3_desc_q;
  logic [FrameLenW-1:0] d3_out_len_q;

  logic short_frame;

  assign short_frame = d2_edit_len_q < FrameLenW'(MinFrameBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d3_valid_q <= 1'b0;
      d3_ctx_q <= '0;
      d3_rsp_q <= '0;
      d3_desc_q <= '0;
      d3_out_len_q <= '0;
    end else begin
      d3_valid_q <= d2_valid_q;
      if (d2_valid_q) begin
        d3_ctx_q  <= d2_ctx_q;
        d3_rsp_q  <= d2_rsp_q;
        d3_desc_q <= d2_desc_q;
        if (!d2_desc_q.edited) begin
          d3_out_len_q <= d2_rsp_q.frame.length;
          d3_desc_q.pad_count <= '0;
        end else if (short_frame) begin
          d3_out_len_q <= FrameLenW'(MinFrameBytes);
          d3_desc_q.pad_count <= 4'(FrameLenW'(MinFrameBytes) - d2_edit_len_q);
        end else begin
          d3_out_len_q <= d2_edit_len_q;
          d3_desc_q.pad_count <= '0;
        end
        d3_desc_q.pad_pos <= d2_edit_len_q - FrameLenW'(4);
      end
    end
  end

  logic d4_valid_q;
  logic [CtxIdxW-1:0] d4_ctx_q;
  deq_rsp_t d4_rsp_q;
  edit_desc_t d4_desc_q;
  logic [FrameLenW-1:0] d4_out_len_q;
  logic [WireW-1:0] d4_wire_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d4_valid_q <= 1'b0;
      d4_ctx_q <= '0;
      d4_rsp_q <= '0;
      d4_desc_q <= '0;
      d4_out_len_q <= '0;
      d4_wire_bytes_q <= '0;
    end else begin
      d4_valid_q <= d3_valid_q;
      if (d3_valid_q) begin
        d4_ctx_q <= d3_ctx_q;
        d4_rsp_q <= d3_rsp_q;
        d4_desc_q <= d3_desc_q;
        d4_out_len_q <= d3_out_len_q;
        d4_desc_q.fcs_pos <= d3_out_len_q - FrameLenW'(4);
        d4_desc_q.out_beats <= BeatCountW'((d3_out_len_q + FrameLenW'(31)) >> 5);
        // preamble, start delimiter and the minimum gap
        d4_wire_bytes_q <= WireW'(d3_out_len_q) + WireW'(20);
      end
    end
  end

  // wire time in core cycles: 0.42 per byte at 10G, 4.25 at 1G, one 32-byte beat a cycle at
  // the host
  logic d5_valid_q;
  logic [CtxIdxW-1:0] d5_ctx_q;
  deq_rsp_t d5_rsp_q;
  edit_desc_t d5_desc_q;
  logic [FrameLenW-1:0] d5_out_len_q;
  logic [WireW-1:0] d5_wire_q;
  logic [WireW-1:0] d5_frag_q;
  logic fast;
  logic host;
  logic [WireW-1:0] wire_fast;
  logic [WireW-1:0] wire_slow;
  logic [WireW-1:0] wire_host;
  logic [BeatCountW-1:0] emitted;

  assign fast = ctx_port(32'(d4_ctx_q)) < NumXg;
  assign host = ctx_port(32'(d4_ctx_q)) >= NL;
  assign wire_fast = ((d4_wire_bytes_q << 5) - (d4_wire_bytes_q << 2) - d4_wire_bytes_q) >> 6;
  assign wire_slow = (d4_wire_bytes_q << 2) + (d4_wire_bytes_q >> 2);
  assign wire_host = d4_wire_bytes_q >> 5;
  assign emitted = d4_desc_q.in_beats - BeatCountW'(d4_desc_q.head_bytes < 6'd32);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d5_valid_q <= 1'b0;
      d5_ctx_q <= '0;
      d5_rsp_q <= '0;
      d5_desc_q <= '0;
      d5_out_len_q <= '0;
      d5_wire_q <= '0;
      d5_frag_q <= '0;
    end else begin
      d5_valid_q <= d4_valid_q;
      if (d4_valid_q) begin
        d5_ctx_q <= d4_ctx_q;
        d5_rsp_q <= d4_rsp_q;
        d5_desc_q <= d4_desc_q;
        d5_desc_q.extra_beat <= d4_desc_q.out_beats > emitted;
        d5_out_len_q <= d4_out_len_q;
        if (host) begin
          d5_wire_q <= wire_host;
        end else begin
          d5_wire_q <= fast ? wire_fast : wire_slow;
        end
        d5_frag_q <= fast ? WireW'((FragBytes * 27) / 64) : WireW'(FragBytes * 4);
      end
    end
  end

  assign info_valid = d1_valid_q;
  assign info_ctx = d1_ctx_q;
  assign early_valid = d4_valid_q;
  assign early_ctx = d4_ctx_q;
  assign early_length = d4_out_len_q;
  assign out_valid = d5_valid_q;
  assign out_ctx = d5_ctx_q;
  assign out_rsp = d5_rsp_q;
  assign out_desc = d5_desc_q;
  assign out_length = d5_out_len_q;
  assign out_wire = d5_wire_q;
  assign out_frag = d5_frag_q;

endmodule
