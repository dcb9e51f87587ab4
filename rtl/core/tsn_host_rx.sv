module tsn_host_rx #(
    parameter int unsigned Depth = 4
) (
    input  logic                                            clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                            enable,
    input  logic                   [     tsn_pkg::PtpW-1:0] ptp_now,
    // host stream
    input  logic                                            s_tvalid,
    output logic                                            s_tready,
    input  logic                   [ tsn_pkg::BeatBits-1:0] s_tdata,
    input  logic                   [tsn_pkg::BeatBytes-1:0] s_tkeep,
    input  logic                                            s_tlast,
    input  tsn_pkg::host_rx_user_t                          s_tuser,
    // arbiter source
    output logic                                            out_valid,
    input  logic                                            out_ready,
    output tsn_pkg::rx_cell_t                               out_cell,
    output tsn_pkg::host_rx_user_t                          out_user,
    output logic                   [     tsn_pkg::PtpW-1:0] out_ts,
    // events
    output logic                                            ev_frame,
    output logic                                            ev_runt,
    output logic                                            ev_cut,
    output logic                                            ev_resync,
    output logic                                            ev_stall
);

  import tsn_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned CountW = 6;
  localparam int unsigned IndexW = 6;
  localparam int unsigned PadBytes = MinFrameBytes - 4;
  localparam int unsigned LimitBytes = MaxFrameBytes - 4;

  typedef struct packed {
    rx_cell_t content;
    host_rx_user_t user;
    logic [PtpW-1:0] ts;
  } entry_t;

  // input state: frame bytes so far, and drops up to the next tlast
  logic move;
  logic extra_q;
  logic accept;
  logic in_frame_q;
  logic resync_q;
  logic discard_q;
  logic [FrameLenW-1:0] bytes_q;
  logic [IndexW-1:0] index_q;
  logic [CountW-1:0] keep_count;
  logic [FrameLenW+1:0] total;
  logic dropping;
  logic over;

  logic live_q;
  logic offered_q;

  // tready stays low in reset, where the pipeline flops would otherwise let it rise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // The host is inside a frame from its first offered beat until its tlast is taken. This flop
  // has no reset because it must carry that state across one. In reset and in the cycle after
  // it stays set only while tvalid stays high, so a frame offered when the reset came is
  // dropped, a frame first offered during or after the reset is taken whole, and tvalid low in
  // the power-on reset defines the flop.
  always_ff @(posedge clk) begin
    if (!live_q) begin
      offered_q <= offered_q && s_tvalid;
    end else if (s_tvalid) begin
      offered_q <= !(s_tready && s_tlast);
    end
  end

  assign s_tready = live_q && enable && move && !extra_q;
  assign accept = s_tvalid && s_tready;
  assign dropping = resync_q || discard_q;
  assign total = (FrameLenW + 2)'(bytes_q) + (FrameLenW + 2)'(keep_count);
  assign over = total > (FrameLenW + 2)'(LimitBytes);

  // tkeep is read on the last beat only, as the position of its highest set bit
  always_comb begin
    keep_count = CountW'(BeatBytes);
    if (s_tlast) begin
      keep_count = CountW'(1);
      for (int i = 0; i < BeatBytes; i++) begin
        if (s_tkeep[i]) keep_count = CountW'(i + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      resync_q   <= 1'b0;
      discard_q  <= 1'b0;
      bytes_q    <= '0;
      index_q    <= '0;
    end else if (!live_q) begin
      resync_q <= s_tvalid && offered_q;
    end else if (accept) begin
      if (dropping) begin
        if (s_tlast) begin
          resync_q  <= 1'b0;
          discard_q <= 1'b0;
        end
      end else if (s_tlast || over) begin
        in_frame_q <= 1'b0;
        discard_q  <= !s_tlast;
        bytes_q    <= '0;
        index_q    <= '0;
      end else begin
        in_frame_q <= 1'b1;
        bytes_q    <= FrameLenW'(total);
        index_q    <= index_q + 1'b1;
      end
    end
  end

  // stage a: the accepted beat, bytes past the end cleared
  logic a_valid_q;
  logic [BeatBits-1:0] a_data_q;
  logic a_first_q;
  logic a_last_q;
  logic a_cut_q;
  logic [IndexW-1:0] a_index_q;
  logic [FrameLenW-1:0] a_total_q;
  host_rx_user_t a_user_q;
  logic [PtpW-1:0] a_ts_q;
  logic [BeatBits-1:0] masked;

  always_comb begin
    masked = s_tdata;
    for (int i = 0; i < BeatBytes; i++) begin
      if (CountW'(i) >= keep_count) masked[8*i+:8] = 8'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (move && !extra_q) begin
      a_valid_q <= accept && !dropping;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !dropping) begin
      a_data_q  <= masked;
      a_first_q <= !in_frame_q;
      a_last_q  <= s_tlast || over;
      a_cut_q   <= over;
      a_index_q <= index_q;
      a_total_q <= FrameLenW'(total);
      if (!in_frame_q) begin
        a_user_q <= s_tuser;
        a_ts_q   <= ptp_now;
      end
    end
  end

  // stage b: padding, the extra beat and the crc of the bytes before the fcs
  logic [FrameLenW-1:0] length;
  logic [FrameLenW+1:0] length_rest;
  logic [IndexW-1:0] fcs_beat;
  logic [IndexW-1:0] end_beat;
  logic b_in;
  logic b_extra;
  logic [BeatBits-1:0] b_data;
  logic [CountW-1:0] b_count;
  logic b_fcs_start;
  logic b_last;
  logic [IndexW-1:0] b_index;
  logic [31:0] crc_in;
  logic [31:0] crc_calc;
  logic [31:0] crc_out;

  logic [31:0] crc_q;
  logic [FrameLenW-1:0] length_q;
  logic [IndexW-1:0] extra_index_q;

  assign length = (a_total_q < FrameLenW'(PadBytes)) ? FrameLenW'(PadBytes) : a_total_q;
  assign length_rest = (FrameLenW + 2)'(length) - (FrameLenW + 2)'({a_index_q, 5'd0});
  assign fcs_beat = IndexW'(length >> 5);
  assign end_beat = IndexW'((length + FrameLenW'(3)) >> 5);

  always_comb begin
    b_in = move && (extra_q || a_valid_q);
    b_extra = 1'b0;
    b_data = a_data_q;
    b_count = CountW'(BeatBytes);
    b_fcs_start = 1'b0;
    b_last = a_last_q;
    b_index = a_index_q;
    crc_in = a_first_q ? '1 : crc_q;
    if (extra_q) begin
      b_data = '0;
      b_fcs_start = IndexW'(length_q >> 5) == extra_index_q;
      b_count = b_fcs_start ? CountW'(length_q[4:0]) : '0;
      b_last = 1'b1;
      b_index = extra_index_q;
      crc_in = crc_q;
    end else if (a_last_q && !a_cut_q) begin
      b_count = (length_rest >= (FrameLenW + 2)'(BeatBytes)) ? CountW'(BeatBytes) :
          CountW'(length_rest);
      b_fcs_start = fcs_beat == a_index_q;
      b_extra = end_beat != a_index_q;
      b_last = !b_extra;
    end
  end

  tsn_crc32_256 u_crc (
      .crc_i(crc_in),
      .data (b_data),
      .count(b_count),
      .crc_o(crc_calc)
  );

  assign crc_out = (b_count == '0) ? crc_in : crc_calc;

  logic b_valid_q;
  logic [BeatBits-1:0] b_data_q;
  logic [31:0] b_crc_q;
  logic b_fcs_q;
  logic [4:0] b_offset_q;
  logic b_first_q;
  logic b_last_q;
  logic b_cut_q;
  logic [IndexW-1:0] b_index_q;
  logic [5:0] b_bytes_q;
  host_rx_user_t b_user_q;
  logic [PtpW-1:0] b_ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extra_q <= 1'b0;
      b_valid_q <= 1'b0;
      crc_q <= '1;
    end else if (move) begin
      b_valid_q <= b_in;
      if (extra_q) begin
        extra_q <= 1'b0;
      end else if (a_valid_q) begin
        extra_q <= b_extra;
      end
      if (b_in) begin
        crc_q <= crc_out;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move && !extra_q && a_valid_q && a_last_q) begin
      length_q <= length;
      extra_index_q <= a_index_q + 1'b1;
    end
    if (b_in) begin
      b_data_q   <= b_data;
      b_crc_q    <= crc_out;
      b_fcs_q    <= b_fcs_start;
      b_offset_q <= extra_q ? length_q[4:0] : length[4:0];
      b_first_q  <= !extra_q && a_first_q;
      b_last_q   <= b_last;
      b_cut_q    <= !extra_q && a_cut_q;
      b_index_q  <= b_index;
      b_bytes_q  <= 6'(b_count);
      if (!extra_q && a_first_q) begin
        b_user_q <= a_user_q;
        b_ts_q   <= a_ts_q;
      end
    end
  end

  // stage c: fcs inserted, the beat placed in its cell
  logic [BeatBits+31:0] fcs_placed;
  logic [BeatBits-1:0] c_data;
  logic [5:0] c_bytes;
  logic [31:0] spill_q;
  logic [2:0] spill_bytes_q;
  logic push;
  logic full;
  logic [1:0] c_slot;

  assign fcs_placed = (BeatBits + 32)'(~b_crc_q) << {b_offset_q, 3'd0};
  assign c_slot = b_index_q[1:0];

  always_comb begin
    c_data  = b_data_q | BeatBits'(spill_q);
    c_bytes = b_bytes_q + 6'(spill_bytes_q);
    if (b_fcs_q) begin
      c_data = c_data | fcs_placed[BeatBits-1:0];
      c_bytes = ({1'b0, b_offset_q} + 6'd4 > 6'(BeatBytes)) ? 6'(BeatBytes) :
          {1'b0, b_offset_q} + 6'd4;
    end
  end

  assign push = b_valid_q && (b_last_q || c_slot == 2'd3);
  assign move = !(push && full);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q <= '0;
      spill_bytes_q <= '0;
    end else if (move && b_valid_q) begin
      if (b_fcs_q && b_offset_q > 5'd28) begin
        spill_q <= fcs_placed[BeatBits+:32];
        spill_bytes_q <= 3'(6'd4 - (6'd32 - {1'b0, b_offset_q}));
      end else begin
        spill_q <= '0;
        spill_bytes_q <= '0;
      end
    end
  end

  entry_t build_q;
  entry_t build;

  always_comb begin
    build = build_q;
    if (b_first_q) begin
      build.user = b_user_q;
      build.ts   = b_ts_q;
    end
    if (c_slot == 2'd0) begin
      build.content.data = '0;
    end
    build.content.data[BeatBits*c_slot+:BeatBits] = c_data;
    build.content.last_byte = 7'({c_slot, 5'd0} + 7'(c_bytes) - 7'd1);
    build.content.sof = b_first_q || (c_slot != 2'd0 && build_q.content.sof);
    build.content.eof = b_last_q;
    build.content.preempt = 1'b0;
    build.content.tag = '0;
    build.content.status = b_cut_q ? RxCut : RxOk;
  end

  always_ff @(posedge clk) begin
    if (move && b_valid_q) begin
      build_q <= build;
    end
  end

  // cell fifo
  entry_t mem_q[Depth];
  logic [AddrW:0] wr_ptr_q;
  logic [AddrW:0] rd_ptr_q;
  logic pop;

  assign full = (wr_ptr_q[AddrW] != rd_ptr_q[AddrW]) && (wr_ptr_q[AddrW-1:0] == rd_ptr_q[AddrW-1:0]);
  assign out_valid = wr_ptr_q != rd_ptr_q;
  assign pop = out_valid && out_ready;
  assign out_cell = mem_q[rd_ptr_q[AddrW-1:0]].content;
  assign out_user = mem_q[rd_ptr_q[AddrW-1:0]].user;
  assign out_ts = mem_q[rd_ptr_q[AddrW-1:0]].ts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push && !full) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && !full) begin
      mem_q[wr_ptr_q[AddrW-1:0]] <= build;
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_frame  <= 1'b0;
      ev_runt   <= 1'b0;
      ev_cut    <= 1'b0;
      ev_resync <= 1'b0;
      ev_stall  <= 1'b0;
    end else begin
      ev_frame  <= accept && !dropping && s_tlast && !over;
      ev_runt   <= accept && !dropping && s_tlast && !over && total < (FrameLenW + 2)'(PadBytes);
      ev_cut    <= accept && !dropping && over;
      ev_resync <= accept && resync_q && s_tlast;
      ev_stall  <= s_tvalid && !s_tready;
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr_q - rd_ptr_q) <= (AddrW + 1)'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) extra_q |-> !s_tready);
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> b_index_q < IndexW'(MaxFrameCells * CellBeats));

endmodule
