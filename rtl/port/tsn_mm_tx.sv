module tsn_mm_tx #(
    parameter int unsigned CyclesPerMs = 156250
) (
    input logic clk,
    input logic rst_n,
    // configuration, static while preempt_enable is set; the defaults keep an unconnected
    // instance a plain pass-through
    input logic preempt_enable = 1'b0,
    input logic verify_disable = 1'b0,
    input logic [7:0] verify_time = 8'd10,
    input logic [1:0] add_frag_size = 2'd0,
    input logic link_up = 1'b1,
    // hold and the gate of the preemptable frame in transmission
    input logic hold = 1'b0,
    input logic pre_open = 1'b1,
    // the express FIFO of the transmit MAC holds a start permit
    input logic express_permit = 1'b0,
    // from the receive side of the port
    input logic verify_received = 1'b0,
    input logic respond_received = 1'b0,
    // express [0] and preemptable [1] frames from the transmit MAC
    input logic [1:0] in_valid,
    output logic [1:0] in_ready,
    input logic [1:0][tsn_pkg::WordBits-1:0] in_data,
    input logic [1:0][2:0] in_last,
    input logic [1:0] in_sof,
    input logic [1:0] in_eof,
    input logic [1:0] in_err,
    output logic abandon,
    // per FIFO, a frame taken from the MAC was dropped or abandoned before it reached the encoder
    output logic [1:0] unsent,
    // to the encoder, the first word of a frame or mPacket is its preamble
    output logic out_valid,
    input logic out_ready,
    output logic [tsn_pkg::WordBits-1:0] out_data,
    output logic [2:0] out_last,
    output logic out_sof,
    output logic out_eof,
    output logic out_err,
    output logic out_start,
    // the frame of a start was taken from the preemptable FIFO
    output logic out_fifo,
    // status and counter events
    output tsn_pkg::verify_state_e verify_state,
    output logic active,
    output logic frag_sent,
    output logic hold_rise,
    output logic abandoned,
    output logic tmr_mismatch
);

  localparam int unsigned WordBytes = tsn_pkg::WordBits / 8;
  localparam int unsigned AheadDepth = 12;
  localparam int unsigned PtrW = $clog2(AheadDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned AheadW = CountW + 3;
  // Seven words in the buffer, one more gained while the preamble goes out and the word the MAC
  // shows cover the longest chunk plus the 64 bytes that must follow a cut. A started frame comes
  // from the MAC without gaps, so the lead lasts until its end word.
  localparam int unsigned StartWords = 7;
  localparam int unsigned PosW = 12;
  localparam int unsigned MinFinal = 64;
  localparam int unsigned FirstMinData = 60;
  localparam int unsigned VerifyOps = 8;
  // room for verifies that arrive back to back while a frame of the longest length is sent
  localparam int unsigned RespondW = 5;
  localparam int unsigned VerifyLastBytes = 4;
  // no preemptable start for 32 core cycles (60.0 ns) after preemption stops, rounded up to
  // whole port cycles
  localparam int unsigned StopNs = 61;
  localparam int unsigned StopCycles = (CyclesPerMs * StopNs + 999_999) / 1_000_000;
  localparam int unsigned StopW = $clog2(StopCycles + 1);
  localparam logic [7:0] CodeSfd = 8'hD5;
  localparam logic [7:0] CodeVerify = 8'h07;
  localparam logic [7:0] CodeRespond = 8'h19;
  // the fragment count bytes are the SMD-S values
  localparam logic [3:0][7:0] CodeStart = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] CodeCont = {8'h2A, 8'h9E, 8'h52, 8'h61};

  typedef struct packed {
    logic [tsn_pkg::WordBits-1:0] data;
    logic [2:0] last;
    logic sof;
    logic eof;
    logic err;
    logic merge;
  } word_t;

  typedef enum logic [2:0] {
    StIdle,
    StExpress,
    StWhole,
    StPacket,
    StVerify,
    StErrored
  } state_e;

  // verification
  logic send_verify;
  logic verify_sent;
  logic verify_mismatch;

  tsn_mm_verify #(
      .CyclesPerMs(CyclesPerMs)
  ) u_verify (
      .clk             (clk),
      .rst_n           (rst_n),
      .preempt_enable  (preempt_enable),
      .verify_disable  (verify_disable),
      .verify_time     (verify_time),
      .link_up         (link_up),
      .respond_received(respond_received),
      .verify_sent     (verify_sent),
      .send_verify     (send_verify),
      .state           (verify_state),
      .mismatch        (verify_mismatch)
  );

  logic active_d;
  logic [StopW-1:0] stop_count_q;

  assign active_d = preempt_enable && link_up &&
      (verify_state == tsn_pkg::MmVerifySucceeded || verify_state == tsn_pkg::MmVerifyDisabled);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      tmr_mismatch <= 1'b0;
    end else begin
      active <= active_d;
      tmr_mismatch <= verify_mismatch;
    end
  end

  // quiet time after preemption stops; a link loss flushes the port and needs none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_count_q <= '0;
    end else if (active && !active_d && link_up) begin
      stop_count_q <= StopW'(StopCycles);
    end else if (stop_count_q != '0) begin
      stop_count_q <= stop_count_q - 1'b1;
    end
  end

  // look-ahead buffer of the preemptable frame
  word_t ahead_q[AheadDepth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] eof_count_q;
  logic [PosW-1:0] in_pos_q;
  word_t head;
  logic head_valid;
  logic push;
  logic pop;

  assign head = ahead_q[rd_ptr_q];
  assign head_valid = count_q != '0;

  // error flags of the frame ends in the buffer, oldest in bit 0
  logic [AheadDepth-1:0] end_err_q;
  logic head_aborted;

  assign head_aborted = eof_count_q != '0 && end_err_q[0];

  typedef struct packed {
    logic [tsn_pkg::WordBits-1:0] data;
    logic [2:0] last;
    logic eof;
    logic err;
  } express_t;

  logic express_valid_q;
  express_t express_q;

  // stage state
  state_e state_q;
  state_e state_d;
  logic [PosW-1:0] pos_q;
  logic [PosW-1:0] pos_d;
  logic [PosW-1:0] floor_q;
  logic [PosW-1:0] floor_d;
  logic first_q;
  logic first_d;
  logic [1:0] frame_count_q;
  logic [1:0] frame_count_d;
  logic [1:0] cur_frame_q;
  logic [1:0] cur_frame_d;
  logic [1:0] frag_count_q;
  logic [1:0] frag_count_d;
  logic [2:0] verify_op_q;
  logic [2:0] verify_op_d;
  logic remainder_q;
  logic remainder_d;
  logic errored_q;
  logic errored_d;
  logic drop_q;
  logic drop_d;
  logic [RespondW-1:0] responds_q;
  logic respond_sent;
  logic continuation_sent;
  logic abandon_d;
  logic unsent_d;

  // packer request
  logic op_valid;
  logic op_ready;
  logic op_preamble;
  logic [7:0] op_code;
  logic op_start;
  logic op_preempt;
  logic op_fifo;
  logic op_wait;
  logic [tsn_pkg::WordBits-1:0] op_data;
  logic [2:0] op_lo;
  logic [3:0] op_count;
  logic op_header;
  logic [7:0] op_header_byte;
  logic op_crc_init;
  logic op_crc_update;
  logic op_check;
  logic op_check_invert;
  logic op_check_verify;
  logic op_end;
  logic op_err;

  // cut point of the current chunk
  logic [PosW-1:0] min_data;
  logic [2:0] byte_index;
  logic [2:0] head_hi;
  logic [3:0] head_len;
  logic [PosW:0] gap;
  logic gap_positive;
  logic in_chunk;
  logic [3:0] cut_offset;
  logic [3:0] peek_bytes;
  logic [AheadW-1:0] ahead_bytes;
  logic request;
  logic cut;

  assign min_data = PosW'(FirstMinData) + PosW'({add_frag_size, 6'd0});
  assign byte_index = pos_q[2:0];
  assign head_hi = head.eof ? head.last : 3'(WordBytes - 1);
  assign head_len = {1'b0, head_hi} - {1'b0, byte_index} + 4'd1;
  assign gap = {1'b0, floor_q} - {1'b0, pos_q};
  assign gap_positive = !gap[PosW] && gap != '0;
  assign in_chunk = !gap_positive || gap <= (PosW + 1)'(head_len);
  assign cut_offset = gap_positive ? gap[3:0] : 4'd0;
  assign peek_bytes = !in_valid[1] ? 4'd0 : in_eof[1] ? {1'b0, in_last[1]} + 4'd1 : 4'(WordBytes);
  assign ahead_bytes = {count_q, 3'd0} - AheadW'(byte_index) + AheadW'(peek_bytes);
  // A frame that started with SMD-S is still cut for express and hold after preemption stops,
  // because the permits of express frames behind it count it only to its next boundary.
  assign request = in_valid[0] || hold;
  assign cut = request && eof_count_q == '0 && in_chunk &&
      ahead_bytes >= AheadW'(cut_offset) + AheadW'(MinFinal);

  // start of a preemptable frame
  logic lookahead_ready;
  logic start_ready;
  logic resume_ready;

  assign lookahead_ready = count_q >= CountW'(StartWords) || eof_count_q != '0 ||
      (in_valid[1] && in_eof[1]);
  logic merged;

  // A frame taken while preemption was active has been reported started under it, so it still
  // leaves with SMD-S if preemption stops before its first byte. A frame taken whole while it was
  // not active leaves whole and is not held when preemption becomes active before its start,
  // because the abandon cannot reach a frame whose end word has left the MAC.
  assign merged = (head.merge || (active && eof_count_q == '0)) && link_up;
  // A start in the cycle of an abandon would be emptied from the buffer under its own preamble.
  assign start_ready = head_valid && !drop_q && !errored_q && !remainder_q && !abandon &&
      !abandon_d && (!merged || (!hold && lookahead_ready));
  assign resume_ready = remainder_q && !hold && pre_open && link_up;

  // A frame taken under active preemption but not yet started can wait behind hold and express
  // frames. It is abandoned like a held remainder when its gate closes, because its first byte
  // would then leave with the gate closed. Its end word stays in the MAC until it starts, also
  // behind the end of the frame ahead, so the abandon reaches it.
  logic waiting_start;

  assign waiting_start = head_valid && head.sof && eof_count_q == '0 && merged && !drop_q &&
      !errored_q && !remainder_q && state_q != StPacket && state_q != StWhole;
  assign abandon_d = (remainder_q || waiting_start) && !pre_open && link_up && !abandon;

  // An end word leaves the MAC only once the frame is in transmission and no cut can fall before
  // it, because the MAC then reports the frame sent and an abandon would no longer reach it.
  logic [PosW-1:0] in_total;
  logic [PosW-1:0] floor_now;
  logic short_frame;
  logic in_merge_q;
  logic in_merged;
  logic eof_held_behind;
  logic eof_ok;

  assign in_total = in_pos_q + PosW'(in_last[1]) + 1'b1;
  assign floor_now = pos_q > floor_q ? pos_q : floor_q;
  assign short_frame = in_total < min_data + PosW'(MinFinal);

  // the frame being taken is merged if its first word was, or if preemption is active now
  assign in_merged = (active || in_merge_q) && link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_merge_q <= 1'b0;
    end else if (push && in_sof[1]) begin
      in_merge_q <= active;
    end
  end

  // end word of a merged short frame kept in the MAC behind the end word of the frame ahead
  assign eof_held_behind = in_valid[1] && in_eof[1] && eof_count_q != '0 && short_frame &&
      in_merged;

  always_comb begin
    if (eof_count_q != '0) begin
      eof_ok = short_frame && !in_merged;
    end else if (drop_q || state_q == StWhole) begin
      eof_ok = 1'b1;
    end else if (remainder_q) begin
      eof_ok = 1'b0;
    end else if (state_q == StPacket) begin
      eof_ok = in_total < floor_now + PosW'(MinFinal);
    end else begin
      eof_ok = short_frame && !merged;
    end
  end

  // While preemption is not active, a preemptable frame is not taken during the quiet time, and
  // not while an express frame holds its permit, so that the express frame starts first.
  logic pre_start_blocked;

  assign pre_start_blocked = !active && (stop_count_q != '0 || express_permit || in_valid[0]);

  // the transmit MAC takes no word from both lanes in one cycle
  assign in_ready[1] = count_q != CountW'(AheadDepth) && !abandon && (!in_eof[1] || eof_ok) &&
      !(in_sof[1] && pre_start_blocked) && !(in_valid[0] && in_ready[0]);
  assign push = in_valid[1] && in_ready[1];

  // stage control
  always_comb begin
    state_d = state_q;
    pos_d = pos_q;
    floor_d = floor_q;
    first_d = first_q;
    frame_count_d = frame_count_q;
    cur_frame_d = cur_frame_q;
    frag_count_d = frag_count_q;
    verify_op_d = verify_op_q;
    remainder_d = remainder_q;
    errored_d = errored_q;
    drop_d = drop_q;
    respond_sent = 1'b0;
    verify_sent = 1'b0;
    continuation_sent = 1'b0;
    unsent_d = 1'b0;
    pop = 1'b0;
    in_ready[0] = 1'b0;

    op_valid = 1'b0;
    op_preamble = 1'b0;
    op_code = CodeSfd;
    op_start = 1'b0;
    op_preempt = 1'b0;
    op_fifo = 1'b0;
    op_wait = 1'b0;
    op_data = head.data;
    op_lo = byte_index;
    op_count = '0;
    op_header = 1'b0;
    op_header_byte = CodeStart[frag_count_q];
    op_crc_init = 1'b0;
    op_crc_update = 1'b0;
    op_check = 1'b0;
    op_check_invert = 1'b0;
    op_check_verify = 1'b0;
    op_end = 1'b0;
    op_err = 1'b0;

    unique case (state_q)
      StIdle: begin
        op_preamble = 1'b1;
        if (responds_q != '0 && link_up) begin
          op_valid = 1'b1;
          op_code  = CodeRespond;
          if (op_ready) begin
            respond_sent = 1'b1;
            verify_op_d = '0;
            state_d = StVerify;
          end
        end else if (start_ready && head_aborted) begin
          drop_d   = 1'b1;
          unsent_d = 1'b1;
        end else if (start_ready && !merged) begin
          // a whole frame already taken from the MAC goes ahead of express, because it was
          // taken while no express frame held its permit
          op_valid = 1'b1;
          op_start = 1'b1;
          op_fifo  = 1'b1;
          if (op_ready) begin
            state_d = StWhole;
          end
        end else if (in_valid[0]) begin
          // the first word is taken with the preamble, because the MAC may withdraw a frame
          // that has not started
          op_valid = 1'b1;
          op_start = 1'b1;
          in_ready[0] = op_ready;
          if (op_ready) begin
            state_d = StExpress;
          end
        end else if (send_verify && link_up) begin
          op_valid = 1'b1;
          op_code  = CodeVerify;
          if (op_ready) begin
            verify_sent = 1'b1;
            verify_op_d = '0;
            state_d = StVerify;
          end
        end else if (errored_q) begin
          op_valid  = 1'b1;
          op_code   = CodeCont[cur_frame_q];
          op_header = 1'b1;
          if (op_ready) begin
            continuation_sent = 1'b1;
            errored_d = 1'b0;
            state_d = StErrored;
          end
        end else if (resume_ready) begin
          op_valid  = 1'b1;
          op_code   = CodeCont[cur_frame_q];
          op_header = 1'b1;
          op_wait   = 1'b1;
          if (op_ready) begin
            continuation_sent = 1'b1;
            frag_count_d = frag_count_q + 1'b1;
            remainder_d = 1'b0;
            first_d = 1'b0;
            state_d = StPacket;
          end
        end else if (start_ready) begin
          op_valid = 1'b1;
          op_code = CodeStart[frame_count_q];
          op_start = 1'b1;
          op_preempt = 1'b1;
          op_fifo = 1'b1;
          if (op_ready) begin
            cur_frame_d = frame_count_q;
            frame_count_d = frame_count_q + 1'b1;
            frag_count_d = '0;
            pos_d = '0;
            floor_d = min_data;
            first_d = 1'b1;
            state_d = StPacket;
          end
        end
      end

      StExpress: begin
        op_valid = express_valid_q;
        op_data = express_q.data;
        op_lo = '0;
        op_count = express_q.eof ? {1'b0, express_q.last} + 4'd1 : 4'(WordBytes);
        op_end = express_q.eof;
        op_err = express_q.err;
        in_ready[0] = !express_valid_q || (op_ready && !express_q.eof);
        if (express_valid_q && op_ready && express_q.eof) begin
          state_d = StIdle;
        end
      end

      StWhole: begin
        op_valid = head_valid;
        op_lo = '0;
        op_count = head.eof ? {1'b0, head.last} + 4'd1 : 4'(WordBytes);
        op_end = head.eof;
        op_err = head.err;
        if (head_valid && op_ready) begin
          pop = 1'b1;
          if (head.eof) begin
            state_d = StIdle;
          end
        end
      end

      StPacket: begin
        op_crc_init   = first_q;
        op_crc_update = 1'b1;
        if (!link_up) begin
          // the frame ends without a final mPacket, the byte sent is only a carrier for the error
          op_valid = 1'b1;
          op_count = 4'd1;
          op_crc_update = 1'b0;
          op_end = 1'b1;
          op_err = 1'b1;
          if (op_ready) begin
            drop_d  = 1'b1;
            state_d = StIdle;
          end
        end else if (cut) begin
          op_valid = 1'b1;
          op_count = cut_offset;
          op_check = 1'b1;
          op_end   = 1'b1;
          if (op_ready) begin
            pop = 4'(byte_index) + cut_offset == 4'(WordBytes);
            pos_d = pos_q + PosW'(cut_offset);
            floor_d = pos_q + PosW'(cut_offset) + min_data;
            first_d = 1'b0;
            remainder_d = 1'b1;
            state_d = StIdle;
          end
        end else begin
          op_valid = head_valid;
          op_count = head_len;
          op_end   = head.eof;
          op_err   = head.err;
          if (head_valid && op_ready) begin
            pop = 1'b1;
            pos_d = pos_q + PosW'(head_len);
            first_d = 1'b0;
            if (head.eof) begin
              state_d = StIdle;
            end
          end
        end
      end

      StVerify: begin
        op_valid = 1'b1;
        op_data = '0;
        op_lo = '0;
        op_count = 4'(WordBytes);
        if (verify_op_q == 3'(VerifyOps - 1)) begin
          op_count = 4'(VerifyLastBytes);
          op_check = 1'b1;
          op_check_verify = 1'b1;
          op_end = 1'b1;
        end
        if (op_ready) begin
          verify_op_d = verify_op_q + 1'b1;
          if (op_end) begin
            state_d = StIdle;
          end
        end
      end

      StErrored: begin
        op_valid = 1'b1;
        op_lo = '0;
        op_check = 1'b1;
        op_check_invert = 1'b1;
        op_end = 1'b1;
        if (op_ready) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    // held remainder: abandoned at a gate close, dropped at a link loss
    if (abandon_d) begin
      remainder_d = 1'b0;
      errored_d   = remainder_q;
    end
    if (!link_up) begin
      errored_d = 1'b0;
      if (remainder_q) begin
        remainder_d = 1'b0;
        drop_d = 1'b1;
      end
    end

    // words of a dropped frame are discarded up to its end
    if (drop_q && head_valid) begin
      pop = 1'b1;
      if (head.eof) begin
        drop_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      pos_q <= '0;
      floor_q <= '0;
      first_q <= 1'b0;
      frame_count_q <= '0;
      cur_frame_q <= '0;
      frag_count_q <= '0;
      verify_op_q <= '0;
      remainder_q <= 1'b0;
      errored_q <= 1'b0;
      drop_q <= 1'b0;
      abandon <= 1'b0;
    end else begin
      state_q <= state_d;
      pos_q <= pos_d;
      floor_q <= floor_d;
      first_q <= first_d;
      frame_count_q <= frame_count_d;
      cur_frame_q <= cur_frame_d;
      frag_count_q <= frag_count_d;
      verify_op_q <= verify_op_d;
      remainder_q <= remainder_d;
      errored_q <= errored_d;
      drop_q <= drop_d;
      abandon <= abandon_d;
    end
  end

  // responds owed, one for every verify received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responds_q <= '0;
    end else if (!link_up) begin
      responds_q <= '0;
    end else if (verify_received && !respond_sent) begin
      responds_q <= responds_q == '1 ? responds_q : responds_q + 1'b1;
    end else if (!verify_received && respond_sent) begin
      responds_q <= responds_q - 1'b1;
    end
  end

  // end flags shift with the frame ends
  logic [AheadDepth-1:0] end_err_d;

  always_comb begin
    logic [PtrW-1:0] ends_kept;
    end_err_d = end_err_q;
    ends_kept = PtrW'(eof_count_q);
    if (pop && head.eof) begin
      end_err_d = end_err_q >> 1;
      ends_kept = ends_kept - 1'b1;
    end
    if (push && in_eof[1]) begin
      end_err_d[ends_kept] = in_err[1];
    end
  end

  // look-ahead buffer, emptied by an abandon since it then holds only the abandoned frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      eof_count_q <= '0;
      end_err_q <= '0;
      in_pos_q <= '0;
    end else if (abandon) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      eof_count_q <= '0;
      end_err_q <= '0;
      in_pos_q <= '0;
    end else begin
      end_err_q <= end_err_d;
      if (push) begin
        wr_ptr_q <= wr_ptr_q == PtrW'(AheadDepth - 1) ? '0 : wr_ptr_q + 1'b1;
        in_pos_q <= in_eof[1] ? '0 : in_pos_q + PosW'(WordBytes);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q == PtrW'(AheadDepth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
      eof_count_q <= eof_count_q + CountW'(push && in_eof[1]) - CountW'(pop && head.eof);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      ahead_q[wr_ptr_q] <= '{
          data: in_data[1],
          last: in_last[1],
          sof: in_sof[1],
          eof: in_eof[1],
          err: in_err[1],
          merge: active
      };
    end
  end

  // express word between the MAC and the packer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_valid_q <= 1'b0;
    end else if (in_ready[0]) begin
      express_valid_q <= in_valid[0];
    end else if (express_valid_q && op_ready && state_q == StExpress) begin
      express_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready[0]) begin
      express_q.data <= in_data[0];
      express_q.last <= in_last[0];
      express_q.eof  <= in_eof[0];
      express_q.err  <= in_err[0];
    end
  end

  // counter events
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_rise <= 1'b0;
      frag_sent <= 1'b0;
      abandoned <= 1'b0;
    end else begin
      hold_q <= hold;
      hold_rise <= hold && !hold_q;
      frag_sent <= continuation_sent;
      abandoned <= abandon_d && remainder_q;
    end
  end

  // A frame that is ended with an error while its preamble has not yet been taken by the encoder
  // is dropped whole at the packer output, because a frame that has not reached the MII must not
  // be started. Only the newest start can be pending then, so the next preamble is its own.
  logic pack_valid;
  logic pack_ready;
  logic [1:0] starts_q;
  logic abort_now;
  logic armed_q;
  logic armed_fifo_q;
  logic squash_q;
  logic squash_start;
  logic squash;

  assign abort_now = starts_q == 2'd1 &&
      ((state_q == StExpress && in_valid[0] && in_err[0]) ||
       ((state_q == StWhole || state_q == StPacket) && head_aborted));
  assign squash_start = !squash_q && (armed_q || abort_now) && pack_valid && out_start;
  assign squash = squash_q || squash_start;
  assign out_valid = pack_valid && !squash;
  assign pack_ready = out_ready || squash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_q <= '0;
      armed_q <= 1'b0;
      armed_fifo_q <= 1'b0;
      squash_q <= 1'b0;
      unsent <= '0;
    end else begin
      starts_q <= starts_q + 2'(op_valid && op_ready && op_start) -
          2'(pack_valid && pack_ready && out_start);
      if (squash_start) begin
        armed_q <= 1'b0;
      end else if (abort_now) begin
        armed_q <= 1'b1;
        armed_fifo_q <= state_q != StExpress;
      end
      if (squash && pack_valid && out_eof) begin
        squash_q <= 1'b0;
      end else if (squash_start) begin
        squash_q <= 1'b1;
      end
      unsent[0] <= squash_start && !(armed_q ? armed_fifo_q : state_q != StExpress);
      // a frame abandoned before its preamble takes its tag back like a dropped one
      unsent[1] <= (squash_start && (armed_q ? armed_fifo_q : state_q != StExpress)) || unsent_d ||
          (abandon_d && !remainder_q);
    end
  end

  tsn_mm_tx_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_valid),
      .op_ready       (op_ready),
      .op_preamble    (op_preamble),
      .op_code        (op_code),
      .op_start       (op_start),
      .op_preempt     (op_preempt),
      .op_fifo        (op_fifo),
      .op_wait        (op_wait),
      .op_data        (op_data),
      .op_lo          (op_lo),
      .op_count       (op_count),
      .op_header      (op_header),
      .op_header_byte (op_header_byte),
      .op_crc_init    (op_crc_init),
      .op_crc_update  (op_crc_update),
      .op_check       (op_check),
      .op_check_invert(op_check_invert),
      .op_check_verify(op_check_verify),
      .op_end         (op_end),
      .op_err         (op_err),
      .out_valid      (pack_valid),
      .out_ready      (pack_ready),
      .out_data       (out_data),
      .out_last       (out_last),
      .out_sof        (out_sof),
      .out_eof        (out_eof),
      .out_err        (out_err),
      .out_start      (out_start),
      .out_fifo       (out_fifo)
  );

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q != CountW'(AheadDepth));
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StIdle && head_valid && !drop_q && !remainder_q && !abandon |->
                   head.sof);
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_q |-> state_q != StWhole && state_q != StPacket);
  assert property (@(posedge clk) disable iff (!rst_n) remainder_q |-> state_q != StPacket);
  assert property (@(posedge clk) disable iff (!rst_n) remainder_q |-> eof_count_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StPacket && op_valid && op_ready && cut |-> cut_offset <= head_len);
  assert property (@(posedge clk) disable iff (!rst_n) abandon |=> !abandon);
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(op_valid && op_ready && op_start && op_preempt && (abandon_d || abandon)));
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid && op_ready && op_start && op_preempt |-> eof_count_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid && op_ready && op_start && op_preempt |-> pre_open);
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && head.sof && head.merge && link_up && !drop_q &&
                   state_q != StWhole && state_q != StPacket |-> eof_count_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StIdle && in_valid[0] |-> in_sof[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == StExpress && express_valid_q && !express_q.eof |-> !in_valid[0] ||
                   !in_sof[0]);
  assert property (@(posedge clk) disable iff (!rst_n) state_q != StExpress |-> !express_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid && op_ready && op_start |-> starts_q != 2'd3);
  // the FIFO of a start is the FIFO its first word came from
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid && op_ready && op_start |-> (op_fifo ?
                   head_valid && head.sof && !(in_valid[0] && in_ready[0]) :
                   in_valid[0] && in_ready[0] && in_sof[0]));
  assert property (@(posedge clk) disable iff (!rst_n) squash_start |-> starts_q != '0);

  cover property (@(posedge clk) disable iff (!rst_n) eof_held_behind);

endmodule
