module tsn_mm_rx (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        link_up,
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
    output logic                                        cut,
    // verification and counter events
    output logic                                        verify_received,
    output logic                                        respond_received,
    output logic                                        assembly_error,
    output logic                                        smd_error,
    output logic                                        reassembled,
    output logic                                        fragment_received,
    // frame in assembly, for the count of a receive reset on the core side
    output logic                                        assembly_start,
    output logic                                        assembly_end
);

  `include "tsn_crc32_residue.svh"

  localparam int unsigned WordBytes = tsn_pkg::WordBits / 8;
  localparam int unsigned CutWords = tsn_pkg::CutBytes / WordBytes;
  localparam int unsigned CountW = $clog2(CutWords);

  localparam logic [7:0] CodeSfd = 8'hD5;
  localparam logic [7:0] CodeVerify = 8'h07;
  localparam logic [7:0] CodeRespond = 8'h19;
  localparam logic [3:0][7:0] CodeStart = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] CodeCont = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FragCount = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // A good mCRC differs from a good FCS only in its last two bytes, so the crc run over an
  // mPacket with its mCRC ends at the FCS residue xor the crc of 00 00 FF FF from zero.
  localparam logic [31:0] MCrcResidue = 32'h609D_321C;
  localparam logic [31:0] MCrcMask = 32'h0000_FFFF;

  // three words of reassembly buffer
  localparam int unsigned Slots = 3;
  localparam int unsigned BufBytes = Slots * WordBytes;
  localparam int unsigned FillW = $clog2(BufBytes + 1);
  localparam int unsigned PosW = FillW + 1;
  localparam int unsigned SlotW = $clog2(Slots + 1);
  localparam int unsigned HoldBytes = 4;

  typedef enum logic [2:0] {
    KindExpress,
    KindStart,
    KindCont,
    KindVerify,
    KindRespond,
    KindUndefined
  } kind_e;

  function automatic kind_e kind_of(input logic [7:0] code);
    kind_e kind;
    kind = KindUndefined;
    if (code == CodeSfd) begin
      kind = KindExpress;
    end else if (code == CodeVerify) begin
      kind = KindVerify;
    end else if (code == CodeRespond) begin
      kind = KindRespond;
    end
    for (int n = 0; n < 4; n++) begin
      if (code == CodeStart[n]) begin
        kind = KindStart;
      end
      if (code == CodeCont[n]) begin
        kind = KindCont;
      end
    end
    return kind;
  endfunction

  // word decode
  kind_e word_kind;
  logic first_cont;
  logic [tsn_pkg::WordBits-1:0] frame_data;
  logic [3:0] word_bytes;
  logic [3:0] frame_bytes;

  assign word_kind   = kind_of(word_code);
  assign first_cont  = word_sof && word_kind == KindCont;
  assign frame_data  = first_cont ? word_data >> 8 : word_data;
  assign word_bytes  = word_eof ? {1'b0, word_last} + 4'd1 : 4'(WordBytes);
  assign frame_bytes = word_bytes - 4'(first_cont);

  logic [1:0] frag_value;
  logic frag_known;

  always_comb begin
    frag_value = '0;
    frag_known = 1'b0;
    for (int n = 0; n < 4; n++) begin
      if (word_data[7:0] == FragCount[n]) begin
        frag_value = 2'(n);
        frag_known = 1'b1;
      end
    end
  end

  // running crc, shared by express frames and mPackets
  logic [31:0] crc_q;
  logic [31:0] cont_crc_q;
  logic err_q;

  logic [31:0] crc_in;
  logic [31:0] crc_next;
  logic frame_err;
  logic short_packet;

  assign crc_in = !word_sof ? crc_q : first_cont ? cont_crc_q : '1;
  assign frame_err = (word_sof ? 1'b0 : err_q) || word_err;
  assign short_packet = word_sof && word_eof && frame_bytes < 4'(HoldBytes);

  tsn_crc32_64 u_crc (
      .crc_i(crc_in),
      .data (frame_data),
      .count(frame_bytes),
      .crc_o(crc_next)
  );

  logic fcs_good;
  logic mcrc_good;

  assign fcs_good  = tsn_crc32_residue_ok(crc_next) && !short_packet;
  assign mcrc_good = crc_next == MCrcResidue && !short_packet;

  // The crc of the frame bytes ahead of a good mCRC is the mCRC itself with its last two bytes
  // restored, so it is taken from the check bytes rather than from a second crc stage. The words
  // are used as received, because the fragment count byte keeps the bytes contiguous.
  logic [tsn_pkg::WordBits-1:0] prev_word_q;
  logic [2*tsn_pkg::WordBits-1:0] tail_window;
  logic [31:0] check_bytes;

  assign tail_window = {word_data, prev_word_q};
  assign check_bytes = tail_window[8*(word_bytes+4'(WordBytes-HoldBytes))+:32];

  always_ff @(posedge clk) begin
    if (word_valid) begin
      prev_word_q <= word_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
      cont_crc_q <= '1;
      err_q <= 1'b0;
    end else if (word_valid) begin
      crc_q <= crc_next;
      err_q <= frame_err;
      if (word_eof && mcrc_good && !frame_err &&
          (word_kind == KindStart || word_kind == KindCont)) begin
        cont_crc_q <= check_bytes ^ MCrcMask;
      end
    end
  end

  // express frames
  logic in_frame_q;
  logic [CountW-1:0] count_q;

  logic accept;
  logic word_cut;

  assign accept   = word_valid && (word_sof ? word_kind == KindExpress : in_frame_q);
  assign word_cut = !word_eof && !word_sof && count_q == CountW'(CutWords - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      count_q <= '0;
    end else if (accept) begin
      in_frame_q <= !word_eof && !word_cut;
      count_q <= word_sof ? CountW'(1) : count_q + CountW'(1);
    end
  end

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

  logic exp_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_valid <= 1'b0;
      exp_last <= '0;
      exp_sof <= 1'b0;
      exp_eof <= 1'b0;
      exp_status <= tsn_pkg::RxOk;
      exp_cut <= 1'b0;
    end else begin
      exp_valid <= accept;
      exp_last <= word_cut ? '1 : word_last;
      exp_sof <= word_sof;
      exp_eof <= word_eof || word_cut;
      exp_status <= status;
      exp_cut <= accept && word_cut;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      exp_data <= word_data;
    end
  end

  // mPacket stage
  logic s2_valid;
  logic s2_sof;
  logic s2_eof;
  kind_e s2_kind;
  logic [3:0] s2_bytes;
  logic [1:0] s2_frag;
  logic s2_frag_known;
  logic s2_err;
  logic s2_fcs_good;
  logic s2_mcrc_good;
  logic [tsn_pkg::WordBits-1:0] s2_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_sof <= 1'b0;
      s2_eof <= 1'b0;
      s2_kind <= KindExpress;
      s2_bytes <= '0;
      s2_frag <= '0;
      s2_frag_known <= 1'b0;
      s2_err <= 1'b0;
      s2_fcs_good <= 1'b0;
      s2_mcrc_good <= 1'b0;
    end else begin
      s2_valid <= word_valid && word_kind != KindExpress;
      s2_sof <= word_sof;
      s2_eof <= word_eof;
      s2_kind <= word_kind;
      s2_bytes <= frame_bytes;
      s2_frag <= frag_value;
      s2_frag_known <= frag_known;
      s2_err <= frame_err;
      s2_fcs_good <= fcs_good;
      s2_mcrc_good <= mcrc_good;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      s2_data <= frame_data;
    end
  end

  // frame length in assembly, so that a frame cut on the stream is not counted as reassembled
  localparam int unsigned LengthW = $clog2(tsn_pkg::CutBytes + WordBytes + 1);

  logic [LengthW-1:0] length_q;
  logic long_q;

  logic restart;
  logic [LengthW-1:0] length_sum;
  logic [LengthW-1:0] length_frame;
  logic long_frame;
  logic long_end;

  assign restart = s2_sof && s2_kind == KindStart;
  assign length_sum = (restart ? '0 : length_q) + LengthW'(s2_bytes);
  assign long_end = (!restart && long_q) || length_sum > LengthW'(tsn_pkg::CutBytes);

  // receive rules
  logic take_q;
  kind_e take_kind_q;
  logic assembling_q;
  logic [1:0] expect_q;

  logic take;
  logic assembling;
  logic [1:0] expect_next;
  logic word_taken;
  logic close_old;
  logic drop_old;
  logic open_new;
  logic append;
  logic remove_check;
  logic close_new;
  tsn_pkg::rx_status_e close_status;
  logic assembly_event;
  logic smd_event;
  logic reassembled_event;
  logic fragment_event;
  logic verify_event;
  logic respond_event;

  always_comb begin
    take = take_q;
    assembling = assembling_q;
    expect_next = expect_q;
    word_taken = 1'b0;
    close_old = 1'b0;
    drop_old = 1'b0;
    open_new = 1'b0;
    append = 1'b0;
    remove_check = 1'b0;
    close_new = 1'b0;
    close_status = tsn_pkg::RxOk;
    assembly_event = 1'b0;
    smd_event = 1'b0;
    reassembled_event = 1'b0;
    fragment_event = 1'b0;
    verify_event = 1'b0;
    respond_event = 1'b0;

    // an mPacket cut short by a link loss or by the next start
    if (take_q && (!link_up || (s2_valid && s2_sof))) begin
      close_old = take_kind_q == KindStart || take_kind_q == KindCont;
      assembly_event = assembling;
      take = 1'b0;
      assembling = 1'b0;
    end

    if (!link_up && assembling) begin
      close_old = 1'b1;
      assembly_event = 1'b1;
      assembling = 1'b0;
    end

    // start of an mPacket
    if (link_up && s2_valid && s2_sof) begin
      unique case (s2_kind)
        KindVerify, KindRespond: begin
          take = 1'b1;
        end
        KindStart: begin
          if (assembling) begin
            close_old = 1'b1;
            drop_old = 1'b1;
            assembly_event = 1'b1;
            assembling = 1'b0;
          end
          open_new = 1'b1;
          take = 1'b1;
        end
        KindCont: begin
          if (!assembling) begin
            smd_event = 1'b1;
          end else begin
            fragment_event = 1'b1;
            if (s2_frag_known && s2_frag == expect_q) begin
              take = 1'b1;
            end else begin
              close_old = 1'b1;
              assembly_event = 1'b1;
              assembling = 1'b0;
            end
          end
        end
        default: begin
          smd_event = 1'b1;
        end
      endcase
    end

    // words and end of a taken mPacket
    word_taken = link_up && s2_valid && take;
    append = word_taken && (s2_kind == KindStart || s2_kind == KindCont);

    if (word_taken && s2_eof) begin
      take = 1'b0;
      if (s2_kind == KindVerify) begin
        verify_event = s2_mcrc_good && !s2_err;
      end else if (s2_kind == KindRespond) begin
        respond_event = s2_mcrc_good && !s2_err;
      end else if (s2_fcs_good && !s2_err) begin
        close_new = 1'b1;
        reassembled_event = s2_kind == KindCont && !long_end;
        assembling = 1'b0;
      end else if (s2_mcrc_good && !s2_err) begin
        remove_check = 1'b1;
        assembling   = 1'b1;
        expect_next  = s2_kind == KindStart ? 2'd0 : expect_q + 2'd1;
      end else begin
        close_new = 1'b1;
        close_status = s2_err ? tsn_pkg::RxPhyErr : tsn_pkg::RxFcsErr;
        assembly_event = s2_kind == KindCont;
        assembling = 1'b0;
      end
    end
  end

  assign length_frame = length_sum - (remove_check ? LengthW'(HoldBytes) : '0);
  assign long_frame   = (!restart && long_q) || length_frame > LengthW'(tsn_pkg::CutBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q <= '0;
      long_q   <= 1'b0;
    end else if (append) begin
      long_q <= long_frame;
      if (!long_frame) begin
        length_q <= length_frame;
      end
    end
  end

  assign assembly_start = assembling && !assembling_q;
  assign assembly_end   = !assembling && assembling_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_kind_q <= KindExpress;
      assembling_q <= 1'b0;
      expect_q <= '0;
    end else begin
      take_q <= take;
      assembling_q <= assembling;
      expect_q <= expect_next;
      if (link_up && s2_valid && s2_sof) begin
        take_kind_q <= s2_kind;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_received <= 1'b0;
      respond_received <= 1'b0;
      assembly_error <= 1'b0;
      smd_error <= 1'b0;
      reassembled <= 1'b0;
      fragment_received <= 1'b0;
    end else begin
      verify_received <= verify_event;
      respond_received <= respond_event;
      assembly_error <= assembly_event;
      smd_error <= smd_event;
      reassembled <= reassembled_event;
      fragment_received <= fragment_event;
    end
  end

  // reassembly buffer
  // Slots below base hold ended frames and leave one a cycle. The open frame fills from base, and
  // its last HoldBytes bytes stay while its mPacket runs because they may be an mCRC.
  typedef struct packed {
    logic [Slots-1:0] eof;
    logic [Slots-1:0][2:0] last;
    tsn_pkg::rx_status_e [Slots-1:0] status;
    logic [SlotW-1:0] base;
    logic [FillW-1:0] fill;
    logic open;
    logic emitted;
  } buf_ctrl_t;

  function automatic buf_ctrl_t close_frame(input buf_ctrl_t ctrl,
                                            input tsn_pkg::rx_status_e end_status);
    buf_ctrl_t closed;
    logic [FillW-1:0] final_byte;
    logic [SlotW-1:0] end_slot;
    closed = ctrl;
    final_byte = ctrl.fill - FillW'(1);
    end_slot = ctrl.base + SlotW'(final_byte >> 3);
    if (ctrl.fill != '0) begin
      closed.eof[end_slot] = 1'b1;
      closed.last[end_slot] = final_byte[2:0];
      closed.status[end_slot] = end_status;
      closed.base = end_slot + SlotW'(1);
    end else if (ctrl.emitted) begin
      // the frame has left whole words already, so a single byte carries its end mark
      closed.eof[ctrl.base] = 1'b1;
      closed.last[ctrl.base] = '0;
      closed.status[ctrl.base] = end_status;
      closed.base = ctrl.base + SlotW'(1);
    end
    closed.fill = '0;
    closed.open = 1'b0;
    closed.emitted = 1'b0;
    return closed;
  endfunction

  logic [BufBytes-1:0][7:0] buf_q;
  buf_ctrl_t ctrl_q;

  logic [BufBytes-1:0][7:0] buf_next;
  buf_ctrl_t ctrl_next;
  logic [PosW-1:0] write_pos;
  logic [PosW-1:0] write_offset;
  logic [FillW-1:0] fill_appended;
  logic pop;
  logic [tsn_pkg::WordBits-1:0] head_data;
  logic head_eof;
  logic [2:0] head_last;
  tsn_pkg::rx_status_e head_status;

  always_comb begin
    buf_next  = buf_q;
    ctrl_next = ctrl_q;

    // A partial frame that has not started on the stream when the next SMD-S comes is dropped
    // here, so its first word never follows the timestamp event of that SMD-S.
    if (drop_old && !ctrl_next.emitted) begin
      ctrl_next.open = 1'b0;
      ctrl_next.fill = '0;
    end else if (close_old && ctrl_next.open) begin
      ctrl_next = close_frame(ctrl_next, tsn_pkg::RxPhyErr);
    end

    if (open_new) begin
      ctrl_next.open = 1'b1;
      ctrl_next.fill = '0;
      ctrl_next.emitted = 1'b0;
    end

    // append
    write_offset = '0;
    write_pos = PosW'(WordBytes) * PosW'(ctrl_next.base) + PosW'(ctrl_next.fill);
    if (append) begin
      for (int i = 0; i < BufBytes; i++) begin
        write_offset = PosW'(i) - write_pos;
        if (PosW'(i) >= write_pos && write_offset < PosW'(s2_bytes)) begin
          buf_next[i] = s2_data[8*write_offset[2:0]+:8];
        end
      end
      ctrl_next.fill = ctrl_next.fill + FillW'(s2_bytes);
    end
    fill_appended = ctrl_next.fill;

    if (remove_check) begin
      ctrl_next.fill = ctrl_next.fill - FillW'(HoldBytes);
    end

    if (close_new) begin
      ctrl_next = close_frame(ctrl_next, close_status);
    end

    // head word
    // The express stream has the cycle when both have a word, because the receive MAC takes one
    // word a cycle. The line gaps around the express frame leave room to drain the buffer.
    pop = !accept && (ctrl_next.base != '0 || (ctrl_next.open &&
        ctrl_next.fill >= FillW'(take ? WordBytes + HoldBytes : WordBytes)));
    head_data = buf_next[WordBytes-1:0];
    head_eof = ctrl_next.eof[0];
    head_last = ctrl_next.last[0];
    head_status = ctrl_next.status[0];

    if (pop) begin
      for (int i = 0; i < BufBytes - WordBytes; i++) begin
        buf_next[i] = buf_next[i+WordBytes];
      end
      for (int s = 0; s < Slots - 1; s++) begin
        ctrl_next.eof[s] = ctrl_next.eof[s+1];
        ctrl_next.last[s] = ctrl_next.last[s+1];
        ctrl_next.status[s] = ctrl_next.status[s+1];
      end
      ctrl_next.eof[Slots-1] = 1'b0;
      ctrl_next.last[Slots-1] = '0;
      ctrl_next.status[Slots-1] = tsn_pkg::RxOk;
      if (ctrl_next.base != '0) begin
        ctrl_next.base = ctrl_next.base - SlotW'(1);
      end else begin
        ctrl_next.fill = ctrl_next.fill - FillW'(WordBytes);
        ctrl_next.emitted = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_next;
    end
  end

  always_ff @(posedge clk) begin
    buf_q <= buf_next;
  end

  // preemptable output
  // After a cut the words up to the end mark of that frame leave the buffer unseen.
  logic out_sof_q;
  logic out_drop_q;
  logic [CountW-1:0] out_words_q;

  logic out_cut;
  logic pre_cut;

  assign out_cut = pop && !out_sof_q && !out_drop_q && !head_eof &&
      out_words_q == CountW'(CutWords - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sof_q <= 1'b1;
      out_drop_q <= 1'b0;
      out_words_q <= '0;
      pre_valid <= 1'b0;
      pre_last <= '0;
      pre_sof <= 1'b0;
      pre_eof <= 1'b0;
      pre_status <= tsn_pkg::RxOk;
      pre_cut <= 1'b0;
    end else begin
      pre_valid <= pop && !out_drop_q;
      pre_last <= head_eof ? head_last : 3'(WordBytes - 1);
      pre_sof <= out_sof_q;
      pre_eof <= head_eof || out_cut;
      pre_status <= out_cut ? tsn_pkg::RxCut : head_eof ? head_status : tsn_pkg::RxOk;
      pre_cut <= out_cut;
      if (pop) begin
        out_sof_q   <= head_eof;
        out_drop_q  <= (out_drop_q || out_cut) && !head_eof;
        out_words_q <= out_sof_q ? CountW'(1) : out_words_q + CountW'(!out_drop_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      pre_data <= head_data;
    end
  end

  assign cut = exp_cut || pre_cut;

  // timestamp events at the SFD and at SMD-S
  logic sfd_start;

  always_comb begin
    sfd_start = 1'b0;
    for (int n = 0; n < 4; n++) begin
      sfd_start |= sfd_code == CodeStart[n];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_valid <= 1'b0;
      ts_preempt <= 1'b0;
      ts_lane <= '0;
    end else begin
      ts_valid <= sfd_valid && (sfd_code == CodeSfd || (sfd_start && link_up));
      ts_preempt <= sfd_code != CodeSfd;
      ts_lane <= sfd_lane;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_sof |-> !in_frame_q);
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid && exp_eof |=> !exp_valid || exp_sof);
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> count_q < CountW'(CutWords));
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_sof |-> !take_q);
  assert property (@(posedge clk) disable iff (!rst_n) append |-> write_pos + PosW'(s2_bytes) <= PosW'(BufBytes));
  assert property (@(posedge clk) disable iff (!rst_n) PosW'(WordBytes) * PosW'(ctrl_q.base) + PosW'(ctrl_q.fill) <= PosW'(BufBytes));
  assert property (@(posedge clk) disable iff (!rst_n) remove_check |-> fill_appended >= FillW'(HoldBytes));
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid && pre_eof |=> !pre_valid || pre_sof);
  assert property (@(posedge clk) disable iff (!rst_n) !(exp_cut && pre_cut));
  assert property (@(posedge clk) disable iff (!rst_n) !(exp_valid && pre_valid));
  assert property (@(posedge clk) disable iff (!rst_n) assembling_q |-> ctrl_q.open);

endmodule
