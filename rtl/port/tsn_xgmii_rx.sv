module tsn_xgmii_rx (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [  tsn_pkg::WordBits-1:0] xgmii_rxd,
    input  logic [tsn_pkg::WordBits/8-1:0] xgmii_rxc,
    output logic                           word_valid,
    output logic [  tsn_pkg::WordBits-1:0] word_data,
    output logic [                    2:0] word_last,
    output logic                           word_sof,
    output logic                           word_eof,
    output logic                           word_err,
    output logic [                    7:0] word_code,
    output logic                           sfd_valid,
    output logic [                    2:0] sfd_lane,
    output logic [                    7:0] sfd_code
);

  localparam int unsigned Lanes = tsn_pkg::WordBits / 8;
  localparam int unsigned HalfBits = tsn_pkg::WordBits / 2;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam logic [7:0] CharStart = 8'hFB;
  localparam logic [7:0] CharTerm = 8'hFD;
  localparam logic [7:0] CharError = 8'hFE;
  localparam logic [7:0] CharIdle = 8'h07;
  localparam logic [7:0] Preamble = 8'h55;
  localparam logic [3:0][7:0] CodeCont = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [2:0] SfdLaneLow = 3'd7;
  localparam logic [2:0] SfdLaneHigh = 3'd3;

  // input registers, current and previous word
  logic [tsn_pkg::WordBits-1:0] cur_data_q;
  logic [Lanes-1:0] cur_ctrl_q;
  logic [tsn_pkg::WordBits-1:0] prev_data_q;
  logic [Lanes-1:0] prev_ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_data_q  <= {Lanes{CharIdle}};
      cur_ctrl_q  <= '1;
      prev_data_q <= {Lanes{CharIdle}};
      prev_ctrl_q <= '1;
    end else begin
      cur_data_q  <= xgmii_rxd;
      cur_ctrl_q  <= xgmii_rxc;
      prev_data_q <= cur_data_q;
      prev_ctrl_q <= cur_ctrl_q;
    end
  end

  // both alignments of the frame word and the lane 0 of the word after it
  logic [tsn_pkg::WordBits-1:0] low_data;
  logic [Lanes-1:0] low_ctrl;
  logic [tsn_pkg::WordBits-1:0] high_data;
  logic [Lanes-1:0] high_ctrl;

  assign low_data  = prev_data_q;
  assign low_ctrl  = prev_ctrl_q;
  assign high_data = {cur_data_q[HalfBits-1:0], prev_data_q[tsn_pkg::WordBits-1:HalfBits]};
  assign high_ctrl = {cur_ctrl_q[HalfLanes-1:0], prev_ctrl_q[Lanes-1:HalfLanes]};

  // state
  logic active_q;
  logic align_high_q;
  logic shift_q;
  logic first_q;
  logic err_q;
  logic [7:0] code_q;
  logic [7:0] carry_q;
  logic carry_ctrl_q;

  logic [tsn_pkg::WordBits-1:0] align_data;
  logic [Lanes-1:0] align_ctrl;
  logic [tsn_pkg::WordBits-1:0] frame_data;
  logic [Lanes-1:0] frame_ctrl;
  logic [7:0] next_byte;
  logic next_ctrl;

  assign align_data = align_high_q ? high_data : low_data;
  assign align_ctrl = align_high_q ? high_ctrl : low_ctrl;

  // A continuation carries its fragment count in the last lane of the start word, so its frame
  // words begin one lane early, with the byte kept from the word before.
  always_comb begin
    if (shift_q) begin
      frame_data = {align_data[tsn_pkg::WordBits-9:0], carry_q};
      frame_ctrl = {align_ctrl[Lanes-2:0], carry_ctrl_q};
      next_byte  = align_data[tsn_pkg::WordBits-8+:8];
      next_ctrl  = align_ctrl[Lanes-1];
    end else begin
      frame_data = align_data;
      frame_ctrl = align_ctrl;
      next_byte  = align_high_q ? cur_data_q[HalfBits+:8] : cur_data_q[7:0];
      next_ctrl  = align_high_q ? cur_ctrl_q[HalfLanes] : cur_ctrl_q[0];
    end
  end

  // start detection
  function automatic logic preamble_ok(input logic [tsn_pkg::WordBits-1:0] data,
                                       input logic [Lanes-1:1] ctrl, input logic cont);
    logic ok;
    ok = ctrl == '0;
    for (int lane = 1; lane < Lanes - 2; lane++) begin
      ok &= data[8*lane+:8] == Preamble;
    end
    ok &= cont || data[8*(Lanes-2)+:8] == Preamble;
    return ok;
  endfunction

  function automatic logic is_cont(input logic [7:0] code);
    logic found;
    found = 1'b0;
    for (int n = 0; n < 4; n++) begin
      found |= code == CodeCont[n];
    end
    return found;
  endfunction

  logic start_low;
  logic start_high;
  logic start;
  logic [tsn_pkg::WordBits-1:0] start_data;
  logic [Lanes-1:0] start_ctrl;
  logic start_cont;
  logic start_ok;
  logic [7:0] start_code;

  // A start in lane 4 ends a frame aligned to lane 0 that is still open in that word.
  assign start_low = !active_q && low_ctrl[0] && low_data[7:0] == CharStart;
  assign start_high = (!active_q || !align_high_q) && !start_low && high_ctrl[0] &&
      high_data[7:0] == CharStart;
  assign start = start_low || start_high;
  assign start_data = start_low ? low_data : high_data;
  assign start_ctrl = start_low ? low_ctrl : high_ctrl;
  assign start_cont = is_cont(start_data[8*(Lanes-2)+:8]);
  assign start_ok = preamble_ok(start_data, start_ctrl[Lanes-1:1], start_cont);
  assign start_code = start_cont ? start_data[8*(Lanes-2)+:8] : start_data[8*(Lanes-1)+:8];

  // end of frame: the first control other than /E/ ends it, /E/ marks it
  logic [Lanes-1:0] end_lane;
  logic [Lanes-1:0] error_lane;
  logic [Lanes-1:0] below_end;
  logic has_end;
  logic [2:0] end_index;
  logic end_is_term;
  logic next_end;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      end_lane[lane]   = frame_ctrl[lane] && frame_data[8*lane+:8] != CharError;
      error_lane[lane] = frame_ctrl[lane] && frame_data[8*lane+:8] == CharError;
    end
  end

  always_comb begin
    end_index = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (end_lane[lane]) begin
        end_index = 3'(lane);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      below_end[lane] = !has_end || 3'(lane) < end_index;
    end
  end

  assign has_end = |end_lane;
  assign end_is_term = frame_data[8*end_index+:8] == CharTerm;
  assign next_end = next_ctrl && next_byte != CharError;

  // a frame that ends in the lane of its first byte leaves as one errored byte
  logic word_empty;
  logic word_end;
  logic word_error;

  assign word_empty = has_end && end_index == '0;
  assign word_end = has_end || next_end;
  assign word_error = err_q || word_empty || |(error_lane & below_end) ||
      (has_end ? !end_is_term : next_end && next_byte != CharTerm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      align_high_q <= 1'b0;
      shift_q <= 1'b0;
      first_q <= 1'b0;
      err_q <= 1'b0;
      code_q <= '0;
      carry_ctrl_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      align_high_q <= start_high;
      shift_q <= start_cont;
      first_q <= 1'b1;
      err_q <= !start_ok;
      code_q <= start_code;
      carry_ctrl_q <= start_ctrl[Lanes-1];
    end else if (active_q) begin
      active_q <= !word_end;
      first_q <= 1'b0;
      err_q <= word_error;
      carry_ctrl_q <= align_ctrl[Lanes-1];
    end
  end

  always_ff @(posedge clk) begin
    carry_q <= start ? start_data[8*(Lanes-1)+:8] : align_data[8*(Lanes-1)+:8];
  end

  // output word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_last  <= '0;
      word_sof   <= 1'b0;
      word_eof   <= 1'b0;
      word_err   <= 1'b0;
      word_code  <= '0;
    end else begin
      word_valid <= active_q;
      word_last  <= word_empty ? '0 : has_end ? end_index - 3'd1 : 3'(Lanes - 1);
      word_sof   <= first_q;
      word_eof   <= word_end;
      word_err   <= word_error;
      word_code  <= code_q;
    end
  end

  always_ff @(posedge clk) begin
    word_data <= frame_data;
  end

  // sfd event, the high start delayed a cycle so both report the same latency from the wire
  logic sfd_high_q;
  logic [7:0] sfd_high_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfd_high_q <= 1'b0;
      sfd_high_code_q <= '0;
      sfd_valid <= 1'b0;
      sfd_lane <= '0;
      sfd_code <= '0;
    end else begin
      sfd_high_q <= start_high && start_ok;
      sfd_high_code_q <= start_code;
      sfd_valid <= sfd_high_q || (start_low && start_ok);
      sfd_lane <= sfd_high_q ? SfdLaneHigh : SfdLaneLow;
      sfd_code <= sfd_high_q ? sfd_high_code_q : start_code;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) !(sfd_high_q && start_low && start_ok));
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_eof |=> !word_valid || word_sof);
  assert property (@(posedge clk) disable iff (!rst_n) active_q && has_end |-> end_index != '0 || first_q);

endmodule
