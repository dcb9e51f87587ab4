module tsn_parser (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    in_valid,
    input  logic            [tsn_pkg::CellBits-1:0] in_data,
    input  logic            [                  7:0] in_bytes,
    output logic                                    out_valid,
    output tsn_pkg::parse_t                         out_parse
);

  import tsn_pkg::*;

  localparam int unsigned WindowBytes = 72;
  localparam int unsigned NumL3Offsets = 6;
  localparam int unsigned NumL4Offsets = 11;

  localparam logic [15:0] TypeCtag = 16'h8100;
  localparam logic [15:0] TypeStag = 16'h88A8;
  localparam logic [15:0] TypeRtag = 16'hF1C1;
  localparam logic [15:0] TypeIpv4 = 16'h0800;
  localparam logic [15:0] TypeIpv6 = 16'h86DD;
  localparam logic [15:0] TypePtp = 16'h88F7;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [15:0] PortPtpEvent = 16'd319;

  // L3 start for no tag, one tag, two tags, each without and with an R-TAG
  localparam int unsigned L3Offset[NumL3Offsets] = '{14, 18, 22, 20, 24, 28};

  typedef logic [WindowBytes-1:0][7:0] window_t;

  function automatic logic [7:0] cell_byte(input logic [CellBits-1:0] data, input int unsigned idx);
    return data[idx*8+:8];
  endfunction

  function automatic logic [15:0] cell_half(input logic [CellBits-1:0] data,
                                            input int unsigned idx);
    return {data[idx*8+:8], data[(idx+1)*8+:8]};
  endfunction

  // stage 1: tags, R-TAG, EtherType and the L3 window

  logic [15:0] type12;
  logic [15:0] type16;
  logic [15:0] type20;
  logic outer_tag;
  logic inner_tag;
  logic [15:0] type_after_tags;
  logic [6:0] tag_end;
  logic rtag;
  logic [6:0] type_offset;
  logic [2:0] l3_sel;
  window_t window;

  assign type12 = cell_half(in_data, 12);
  assign type16 = cell_half(in_data, 16);
  assign type20 = cell_half(in_data, 20);

  always_comb begin
    outer_tag = (type12 == TypeCtag || type12 == TypeStag) && in_bytes >= 8'd16;
    inner_tag = outer_tag && type16 == TypeCtag && in_bytes >= 8'd20;
    if (inner_tag) begin
      type_after_tags = type20;
      tag_end = 7'd20;
    end else if (outer_tag) begin
      type_after_tags = type16;
      tag_end = 7'd16;
    end else begin
      type_after_tags = type12;
      tag_end = 7'd12;
    end
    rtag = type_after_tags == TypeRtag && {1'b0, in_bytes} >= {2'b0, tag_end} + 9'd6;
    type_offset = rtag ? tag_end + 7'd6 : tag_end;
    l3_sel = {1'b0, inner_tag, outer_tag & ~inner_tag} + (rtag ? 3'd3 : 3'd0);
  end

  always_comb begin
    window = '0;
    for (int unsigned sel = 0; sel < NumL3Offsets; sel++) begin
      if (l3_sel == 3'(sel)) begin
        window = in_data[L3Offset[sel]*8+:WindowBytes*8];
      end
    end
  end

  logic s1_valid_q;
  logic [7:0] s1_bytes_q;
  logic [MacW-1:0] s1_dmac_q;
  logic [MacW-1:0] s1_smac_q;
  logic s1_outer_q;
  logic [15:0] s1_tci_q;
  logic s1_inner_q;
  logic [VidW-1:0] s1_vid2_q;
  logic s1_rtag_q;
  logic [6:0] s1_rtag_offset_q;
  logic [SeqW-1:0] s1_seq_q;
  logic [6:0] s1_type_offset_q;
  logic [15:0] s1_type_q;
  window_t s1_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_bytes_q <= in_bytes;
      s1_dmac_q <= {
        cell_byte(in_data, 0),
        cell_byte(in_data, 1),
        cell_byte(in_data, 2),
        cell_byte(in_data, 3),
        cell_byte(in_data, 4),
        cell_byte(in_data, 5)
      };
      s1_smac_q <= {
        cell_byte(in_data, 6),
        cell_byte(in_data, 7),
        cell_byte(in_data, 8),
        cell_byte(in_data, 9),
        cell_byte(in_data, 10),
        cell_byte(in_data, 11)
      };
      s1_outer_q <= outer_tag;
      s1_tci_q <= cell_half(in_data, 14);
      s1_inner_q <= inner_tag;
      s1_vid2_q <= {in_data[18*8+:4], in_data[19*8+:8]};
      s1_rtag_q <= rtag;
      s1_rtag_offset_q <= tag_end;
      s1_seq_q <= inner_tag ? cell_half(
          in_data, 24
      ) : outer_tag ? cell_half(
          in_data, 20
      ) : cell_half(
          in_data, 16
      );
      s1_type_offset_q <= type_offset;
      s1_type_q <= rtag ? (inner_tag ? cell_half(
          in_data, 26
      ) : outer_tag ? cell_half(
          in_data, 22
      ) : cell_half(
          in_data, 18
      )) : type_after_tags;
      s1_window_q <= window;
    end
  end

  // stage 2: IPv4 and IPv6 headers, L4 ports

  logic signed [8:0] rest;
  logic type_ok;
  logic [15:0] ethertype;
  logic [3:0] ihl;
  logic ipv4;
  logic ipv6;
  logic [12:0] frag_offset;
  logic [7:0] proto;
  logic [5:0] dscp;
  logic [127:0] sip;
  logic [127:0] dip;
  logic [3:0] l4_sel;
  logic [7:0] l4_offset;
  logic [31:0] l4_ports;
  logic [3:0] l4_ptp_type;
  logic l4_ok;
  logic l4_ptp_ok;

  function automatic logic fits(input logic signed [8:0] available, input logic [8:0] bytes);
    return available >= $signed(bytes);
  endfunction

  always_comb begin
    rest = $signed({1'b0, s1_bytes_q}) - $signed({2'b0, s1_type_offset_q}) - 9'sd2;
    type_ok = $signed({1'b0, s1_bytes_q}) >= $signed({2'b0, s1_type_offset_q}) + 9'sd2;
    ethertype = type_ok ? s1_type_q : 16'h0;
    ihl = s1_window_q[0][3:0];
    ipv4 = ethertype == TypeIpv4 && s1_window_q[0][7:4] == 4'd4 && ihl >= 4'd5 && fits(rest, 20);
    ipv6 = ethertype == TypeIpv6 && s1_window_q[0][7:4] == 4'd6 && fits(rest, 40);
    frag_offset = {s1_window_q[6][4:0], s1_window_q[7]};
    proto = '0;
    dscp = '0;
    sip = '0;
    dip = '0;
    l4_sel = '0;
    if (ipv4) begin
      proto = s1_window_q[9];
      dscp = s1_window_q[1][7:2];
      sip[31:0] = {s1_window_q[12], s1_window_q[13], s1_window_q[14], s1_window_q[15]};
      dip[31:0] = {s1_window_q[16], s1_window_q[17], s1_window_q[18], s1_window_q[19]};
      l4_sel = ihl - 4'd5;
    end else if (ipv6) begin
      proto = s1_window_q[6];
      dscp  = {s1_window_q[0][3:0], s1_window_q[1][7:6]};
      for (int unsigned i = 0; i < 16; i++) begin
        sip[127-i*8-:8] = s1_window_q[8+i];
        dip[127-i*8-:8] = s1_window_q[24+i];
      end
      l4_sel = 4'd5;
    end
    l4_offset = {2'b0, l4_sel, 2'b0} + 8'd20;
    l4_ports = '0;
    l4_ptp_type = '0;
    for (int unsigned sel = 0; sel < NumL4Offsets; sel++) begin
      if (l4_sel == 4'(sel)) begin
        l4_ports = {
          s1_window_q[20+sel*4], s1_window_q[21+sel*4], s1_window_q[22+sel*4], s1_window_q[23+sel*4]
        };
        l4_ptp_type = s1_window_q[28+sel*4][3:0];
      end
    end
    l4_ok = (ipv4 && frag_offset == '0 || ipv6) && (proto == ProtoTcp || proto == ProtoUdp) &&
        rest >= $signed({1'b0, l4_offset}) + 9'sd4;
    l4_ptp_ok = rest >= $signed({1'b0, l4_offset}) + 9'sd9;
  end

  logic s2_valid_q;
  logic [MacW-1:0] s2_dmac_q;
  logic [MacW-1:0] s2_smac_q;
  logic s2_outer_q;
  logic [15:0] s2_tci_q;
  logic s2_inner_q;
  logic [VidW-1:0] s2_vid2_q;
  logic s2_rtag_q;
  logic [6:0] s2_rtag_offset_q;
  logic [SeqW-1:0] s2_seq_q;
  logic [15:0] s2_type_q;
  logic s2_l2_ptp_q;
  logic [3:0] s2_l2_ptp_type_q;
  logic s2_ipv4_q;
  logic s2_ipv6_q;
  logic [127:0] s2_sip_q;
  logic [127:0] s2_dip_q;
  logic [7:0] s2_proto_q;
  logic [5:0] s2_dscp_q;
  logic s2_l4_q;
  logic [31:0] s2_ports_q;
  logic s2_udp_ptp_q;
  logic [3:0] s2_udp_ptp_type_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_dmac_q <= s1_dmac_q;
      s2_smac_q <= s1_smac_q;
      s2_outer_q <= s1_outer_q;
      s2_tci_q <= s1_tci_q;
      s2_inner_q <= s1_inner_q;
      s2_vid2_q <= s1_vid2_q;
      s2_rtag_q <= s1_rtag_q;
      s2_rtag_offset_q <= s1_rtag_offset_q;
      s2_seq_q <= s1_seq_q;
      s2_type_q <= ethertype;
      s2_l2_ptp_q <= ethertype == TypePtp && fits(rest, 1);
      s2_l2_ptp_type_q <= s1_window_q[0][3:0];
      s2_ipv4_q <= ipv4;
      s2_ipv6_q <= ipv6;
      s2_sip_q <= sip;
      s2_dip_q <= dip;
      s2_proto_q <= proto;
      s2_dscp_q <= dscp;
      s2_l4_q <= l4_ok;
      s2_ports_q <= l4_ok ? l4_ports : '0;
      s2_udp_ptp_q <= l4_ok && proto == ProtoUdp && l4_ports[15:0] == PortPtpEvent && l4_ptp_ok;
      s2_udp_ptp_type_q <= l4_ptp_type;
    end
  end

  // stage 3: PTP and the result register

  parse_t parse;

  always_comb begin
    parse = '0;
    parse.dmac = s2_dmac_q;
    parse.smac = s2_smac_q;
    if (s2_outer_q) begin
      parse.vlan_valid = 1'b1;
      parse.pcp = s2_tci_q[15:13];
      parse.dei = s2_tci_q[12];
      parse.vid = s2_tci_q[11:0];
    end
    if (s2_inner_q) begin
      parse.vlan2_valid = 1'b1;
      parse.vid2 = s2_vid2_q;
    end
    if (s2_rtag_q) begin
      parse.rtag_valid = 1'b1;
      parse.rtag_offset = s2_rtag_offset_q;
      parse.seq = s2_seq_q;
    end
    parse.ethertype = s2_type_q;
    parse.ipv4 = s2_ipv4_q;
    parse.ipv6 = s2_ipv6_q;
    parse.sip = s2_sip_q;
    parse.dip = s2_dip_q;
    parse.proto = s2_proto_q;
    parse.dscp = s2_dscp_q;
    parse.l4_valid = s2_l4_q;
    parse.sport = s2_ports_q[31:16];
    parse.dport = s2_ports_q[15:0];
    if (s2_l2_ptp_q) begin
      parse.ptp_type  = s2_l2_ptp_type_q;
      parse.ptp_event = s2_l2_ptp_type_q <= 4'd3;
    end else if (s2_udp_ptp_q) begin
      parse.ptp_type  = s2_udp_ptp_type_q;
      parse.ptp_event = s2_udp_ptp_type_q <= 4'd3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      out_parse <= parse;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> in_bytes >= 8'd1 && in_bytes <= 8'(CellBytes));
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> ##2 out_valid);

endmodule
