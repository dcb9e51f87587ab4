module tsn_mm_tx_pack (
    input  logic                         clk,
    input  logic                         rst_n,
    // one preamble word with an optional header byte, or a run of bytes with an optional check
    input  logic                         op_valid,
    output logic                         op_ready,
    input  logic                         op_preamble,
    input  logic [                  7:0] op_code,
    input  logic                         op_start,
    input  logic                         op_preempt,
    // the frame of a start was taken from the preemptable FIFO
    input  logic                         op_fifo,
    // hold the preamble until the first run is in, for a run too short to follow it at once
    input  logic                         op_wait,
    input  logic [tsn_pkg::WordBits-1:0] op_data,
    input  logic [                  2:0] op_lo,
    input  logic [                  3:0] op_count,
    input  logic                         op_header,
    input  logic [                  7:0] op_header_byte,
    input  logic                         op_crc_init,
    input  logic                         op_crc_update,
    input  logic                         op_check,
    input  logic                         op_check_invert,
    input  logic                         op_check_verify,
    input  logic                         op_end,
    input  logic                         op_err,
    // to the encoder
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic [tsn_pkg::WordBits-1:0] out_data,
    output logic [                  2:0] out_last,
    output logic                         out_sof,
    output logic                         out_eof,
    output logic                         out_err,
    output logic                         out_start,
    output logic                         out_fifo
);

  localparam int unsigned WordBytes = tsn_pkg::WordBits / 8;
  localparam int unsigned RunBytes = 16;
  localparam int unsigned CombinedBytes = 24;
  localparam int unsigned FillW = 5;
  localparam logic [31:0] CheckMask = 32'hFFFF_0000;
  localparam int unsigned VerifyBytes = 60;
  localparam logic [7:0] PreambleByte = 8'h55;

  // mCRC of the 60 zero bytes of a verify or respond mPacket
  function automatic logic [31:0] verify_check();
    logic [31:0] crc;
    crc = '1;
    for (int n = 0; n < 8 * VerifyBytes; n++) begin
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc ^ CheckMask;
  endfunction

  localparam logic [31:0] VerifyCheck = verify_check();

  // a continuation has one preamble byte fewer, then its code and the fragment count
  function automatic logic [tsn_pkg::WordBits-1:0] preamble_word(
      input logic [7:0] code, input logic header, input logic [7:0] header_byte);
    if (header) begin
      return {header_byte, code, {(WordBytes - 2) {PreambleByte}}};
    end
    return {code, {(WordBytes - 1) {PreambleByte}}};
  endfunction

  // A whole express or unfragmented frame bypasses the run stages while they are empty, so that
  // the MAC merge adds no latency to a port without active preemption. Such a word waits while
  // the output is stalled, because a word taken into the empty stages then would leave a gap.
  logic direct;
  logic pack_idle;
  logic plain;

  // input register
  logic a_valid_q;
  logic a_preamble_q;
  logic [7:0] a_code_q;
  logic a_start_q;
  logic a_fifo_q;
  logic a_wait_q;
  logic [tsn_pkg::WordBits-1:0] a_data_q;
  logic [2:0] a_lo_q;
  logic [3:0] a_count_q;
  logic a_header_q;
  logic [7:0] a_header_byte_q;
  logic a_crc_init_q;
  logic a_crc_update_q;
  logic a_check_q;
  logic a_check_invert_q;
  logic a_check_verify_q;
  logic a_end_q;
  logic a_err_q;
  logic a_ready;

  assign op_ready = (!a_valid_q || a_ready) && !(pack_idle && plain && out_valid && !out_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_preamble_q <= 1'b0;
      a_start_q <= 1'b0;
      a_fifo_q <= 1'b0;
      a_wait_q <= 1'b0;
      a_lo_q <= '0;
      a_count_q <= '0;
      a_header_q <= 1'b0;
      a_crc_init_q <= 1'b0;
      a_crc_update_q <= 1'b0;
      a_check_q <= 1'b0;
      a_check_invert_q <= 1'b0;
      a_check_verify_q <= 1'b0;
      a_end_q <= 1'b0;
      a_err_q <= 1'b0;
    end else if (op_ready) begin
      a_valid_q <= op_valid && !direct;
      a_preamble_q <= op_preamble;
      a_start_q <= op_start;
      a_fifo_q <= op_fifo;
      a_wait_q <= op_wait;
      a_lo_q <= op_lo;
      a_count_q <= op_count;
      a_header_q <= op_header;
      a_crc_init_q <= op_crc_init;
      a_crc_update_q <= op_crc_update;
      a_check_q <= op_check;
      a_check_invert_q <= op_check_invert;
      a_check_verify_q <= op_check_verify;
      a_end_q <= op_end;
      a_err_q <= op_err;
    end
  end

  always_ff @(posedge clk) begin
    if (op_ready) begin
      a_code_q <= op_code;
      a_data_q <= op_data;
      a_header_byte_q <= op_header_byte;
    end
  end

  // run bytes and running crc
  logic [tsn_pkg::WordBits-1:0] shifted;
  logic [tsn_pkg::WordBits-1:0] kept;
  logic [31:0] crc_q;
  logic [31:0] crc_base;
  logic [31:0] crc_word;
  logic [31:0] crc_next;
  logic [31:0] check;
  logic [RunBytes-1:0][7:0] run;
  logic [FillW-1:0] run_count;
  logic [FillW-1:0] check_at;

  assign shifted  = a_data_q >> (8 * a_lo_q);
  assign crc_base = a_crc_init_q ? '1 : crc_q;

  always_comb begin
    kept = '0;
    for (int n = 0; n < WordBytes; n++) begin
      if (4'(n) < a_count_q) begin
        kept[8*n+:8] = shifted[8*n+:8];
      end
    end
  end

  tsn_crc32_64 u_crc (
      .crc_i(crc_base),
      .data (shifted),
      .count(a_count_q),
      .crc_o(crc_word)
  );

  // the crc unit has no zero count, so an empty run keeps the crc
  assign crc_next = a_count_q == '0 ? crc_base : crc_word;

  always_comb begin
    check = ~crc_next ^ CheckMask;
    if (a_check_invert_q) begin
      check = ~check;
    end
    if (a_check_verify_q) begin
      check = VerifyCheck;
    end
  end

  assign check_at = FillW'(a_count_q);

  always_comb begin
    run = (8 * RunBytes)'(kept);
    if (a_check_q) begin
      run = run | ((8 * RunBytes)'(check) << (8 * check_at));
    end
  end

  assign run_count = check_at + (a_check_q ? FillW'(4) : '0);

  // run register
  logic b_valid_q;
  logic b_preamble_q;
  logic [7:0] b_code_q;
  logic b_start_q;
  logic b_fifo_q;
  logic b_wait_q;
  logic b_header_q;
  logic [7:0] b_header_byte_q;
  logic [RunBytes-1:0][7:0] b_run_q;
  logic [FillW-1:0] b_count_q;
  logic b_end_q;
  logic b_err_q;
  logic b_ready;

  assign a_ready = !b_valid_q || b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
    end else if (a_valid_q && a_ready && !a_preamble_q && a_crc_update_q) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_preamble_q <= 1'b0;
      b_start_q <= 1'b0;
      b_fifo_q <= 1'b0;
      b_wait_q <= 1'b0;
      b_header_q <= 1'b0;
      b_count_q <= '0;
      b_end_q <= 1'b0;
      b_err_q <= 1'b0;
    end else if (a_ready) begin
      b_valid_q <= a_valid_q;
      b_preamble_q <= a_preamble_q;
      b_start_q <= a_start_q;
      b_fifo_q <= a_fifo_q;
      b_wait_q <= a_wait_q;
      b_header_q <= a_header_q;
      b_count_q <= run_count;
      b_end_q <= a_end_q;
      b_err_q <= a_err_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_ready) begin
      b_code_q <= a_code_q;
      b_header_byte_q <= a_header_byte_q;
      b_run_q <= run;
    end
  end

  // word packer
  logic pre_valid_q;
  logic [7:0] pre_code_q;
  logic pre_header_q;
  logic [7:0] pre_header_byte_q;
  logic pre_start_q;
  logic pre_fifo_q;
  logic [RunBytes-1:0][7:0] acc_q;
  logic [FillW-1:0] fill_q;
  logic end_q;
  logic err_q;
  logic in_packet_q;

  logic load;
  logic take_preamble;
  logic take_run;
  logic [CombinedBytes-1:0][7:0] combined;
  logic [FillW-1:0] total;
  logic ending;
  logic ending_err;
  logic emit_held;
  logic emit_preamble;
  logic emit_end;
  logic emit_full;

  assign load = !out_valid || out_ready;

  // direct path
  logic [tsn_pkg::WordBits-1:0] direct_data;

  assign pack_idle = !a_valid_q && !b_valid_q && !pre_valid_q && fill_q == '0 && !end_q;
  assign plain = op_preamble ? op_start && !op_preempt && !op_wait :
      op_lo == '0 && !op_check && !op_crc_init && !op_crc_update &&
      (op_end || op_count == 4'(WordBytes));
  assign direct = op_valid && pack_idle && plain && load;

  always_comb begin
    direct_data = '0;
    for (int n = 0; n < WordBytes; n++) begin
      if (4'(n) < op_count) begin
        direct_data[8*n+:8] = op_data[8*n+:8];
      end
    end
  end

  assign take_preamble = load && b_valid_q && b_preamble_q && !pre_valid_q && fill_q == '0 &&
      !end_q;
  assign take_run = load && b_valid_q && !b_preamble_q && !end_q &&
      (pre_valid_q || fill_q < FillW'(WordBytes));
  assign b_ready = take_preamble || take_run;

  assign combined = (8 * CombinedBytes)'(acc_q) |
      (take_run ? (8 * CombinedBytes)'(b_run_q) << (8 * fill_q) : '0);
  assign total = fill_q + (take_run ? b_count_q : '0);
  assign ending = end_q || (take_run && b_end_q);
  assign ending_err = err_q || (take_run && b_err_q);
  assign emit_held = pre_valid_q && take_run;
  assign emit_preamble = take_preamble && !b_wait_q;
  assign emit_end = !pre_valid_q && !take_preamble && ending && total <= FillW'(WordBytes);
  assign emit_full = !pre_valid_q && !take_preamble && !emit_end && total >= FillW'(WordBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
      pre_start_q <= 1'b0;
      pre_fifo_q <= 1'b0;
      pre_header_q <= 1'b0;
      acc_q <= '0;
      fill_q <= '0;
      end_q <= 1'b0;
      err_q <= 1'b0;
      in_packet_q <= 1'b0;
      out_valid <= 1'b0;
      out_last <= '0;
      out_sof <= 1'b0;
      out_eof <= 1'b0;
      out_err <= 1'b0;
      out_start <= 1'b0;
      out_fifo <= 1'b0;
    end else if (direct) begin
      out_valid <= 1'b1;
      out_last  <= !op_preamble && op_end ? 3'(op_count - 1'b1) : 3'd7;
      out_sof   <= op_preamble;
      out_eof   <= !op_preamble && op_end;
      out_err   <= !op_preamble && op_end && op_err;
      out_start <= op_preamble;
      out_fifo  <= op_fifo;
      if (op_preamble) begin
        in_packet_q <= 1'b1;
      end else if (op_end) begin
        in_packet_q <= 1'b0;
      end
    end else if (load) begin
      out_valid <= emit_held || emit_preamble || emit_end || emit_full;
      out_last  <= 3'd7;
      out_sof   <= emit_held || emit_preamble;
      out_eof   <= emit_end;
      out_err   <= emit_end && ending_err;
      out_start <= (emit_held && pre_start_q) || (emit_preamble && b_start_q);
      out_fifo  <= (emit_held && pre_fifo_q) || (emit_preamble && b_fifo_q);

      if (take_preamble && b_wait_q) begin
        pre_valid_q  <= 1'b1;
        pre_start_q  <= b_start_q;
        pre_fifo_q   <= b_fifo_q;
        pre_header_q <= b_header_q;
      end

      if (emit_preamble) begin
        in_packet_q <= 1'b1;
      end else if (emit_held) begin
        pre_valid_q <= 1'b0;
        in_packet_q <= 1'b1;
        acc_q <= combined[RunBytes-1:0];
        fill_q <= total;
        end_q <= ending;
        err_q <= ending_err;
      end else if (emit_end) begin
        in_packet_q <= 1'b0;
        out_last <= total == '0 ? '0 : 3'(total - 1'b1);
        acc_q <= '0;
        fill_q <= '0;
        end_q <= 1'b0;
        err_q <= 1'b0;
      end else if (emit_full) begin
        acc_q  <= combined[CombinedBytes-1:WordBytes];
        fill_q <= total - FillW'(WordBytes);
        end_q  <= ending;
        err_q  <= ending_err;
      end else if (!pre_valid_q) begin
        acc_q  <= combined[RunBytes-1:0];
        fill_q <= total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_preamble) begin
      pre_code_q <= b_code_q;
      pre_header_byte_q <= b_header_byte_q;
    end
    if (direct) begin
      out_data <= op_preamble ? preamble_word(op_code, op_header, op_header_byte) : direct_data;
    end else if (load) begin
      if (emit_held) begin
        out_data <= preamble_word(pre_code_q, pre_header_q, pre_header_byte_q);
      end else if (emit_preamble) begin
        out_data <= preamble_word(b_code_q, b_header_q, b_header_byte_q);
      end else if (emit_end || emit_full) begin
        out_data <= combined[WordBytes-1:0];
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_packet_q && load |-> emit_held || emit_end || emit_full || direct);
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> op_ready);
  assert property (@(posedge clk) disable iff (!rst_n) total <= FillW'(CombinedBytes - 4));
  assert property (@(posedge clk) disable iff (!rst_n) !(take_preamble && take_run));
  assert property (@(posedge clk) disable iff (!rst_n) a_valid_q |-> a_count_q <= 4'(WordBytes));
  assert property (@(posedge clk) disable iff (!rst_n)
                   a_valid_q && !a_preamble_q |-> 4'(a_lo_q) + a_count_q <= 4'(WordBytes));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
