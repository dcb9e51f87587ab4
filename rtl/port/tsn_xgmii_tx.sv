module tsn_xgmii_tx (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [  tsn_pkg::WordBits-1:0] in_data,
    input  logic [                    2:0] in_last,
    input  logic                           in_sof,
    input  logic                           in_eof,
    input  logic                           in_err,
    input  logic                           in_start,
    input  logic                           in_fifo,
    output logic [  tsn_pkg::WordBits-1:0] xgmii_txd,
    output logic [tsn_pkg::WordBits/8-1:0] xgmii_txc,
    output logic                           sfd_valid,
    output logic                           sfd_fifo,
    output logic [                    2:0] sfd_lane
);

  localparam int unsigned Lanes = tsn_pkg::WordBits / 8;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam logic [7:0] CharStart = 8'hFB;
  localparam logic [7:0] CharTerm = 8'hFD;
  localparam logic [7:0] CharError = 8'hFE;
  localparam logic [7:0] CharIdle = 8'h07;
  localparam int unsigned GapW = 6;
  localparam logic [GapW-1:0] GapMax = '1;
  localparam int unsigned IpgBytes = 12;
  localparam int unsigned DicMax = 3;
  localparam logic [2:0] SfdLaneLow = 3'd7;
  localparam logic [2:0] SfdLaneHigh = 3'd3;

  // state
  logic active_q;
  logic high_q;
  logic [HalfLanes-1:0][7:0] carry_q;
  logic carry_end_q;
  logic [2:0] carry_count_q;
  logic term_q;
  logic end_err_q;
  logic [GapW-1:0] gap_q;
  logic [1:0] dic_q;
  logic sfd_pend_q;
  logic sfd_fifo_q;

  logic idle_state;
  logic can_low;
  logic can_high;
  logic start_low;
  logic start_high;

  assign idle_state = !active_q && !carry_end_q && !term_q;
  assign can_low = gap_q >= GapW'(IpgBytes - DicMax) + GapW'(dic_q);
  assign can_high = gap_q + GapW'(HalfLanes) >= GapW'(IpgBytes - DicMax) + GapW'(dic_q);
  assign start_low = idle_state && in_valid && in_sof && can_low;
  assign start_high = idle_state && in_valid && in_sof && !can_low && can_high;
  assign in_ready = active_q || (idle_state && (!in_sof || can_low || can_high));

  // deficit idle count after a start with gap bytes since the terminate
  function automatic logic [1:0] dic_after(input logic [GapW-1:0] gap, input logic [1:0] dic);
    logic signed [GapW+1:0] diff;
    diff = (GapW + 2)'(IpgBytes) + (GapW + 2)'(dic) - (GapW + 2)'(gap);
    return diff > 0 ? diff[1:0] : 2'd0;
  endfunction

  // lane contents
  logic [Lanes-1:0][7:0] lane_data;
  logic [Lanes-1:0] lane_ctrl;
  logic [7:0] end_char;
  logic term_lane_valid;
  logic [2:0] term_lane;

  logic active_next;
  logic high_next;
  logic [HalfLanes-1:0][7:0] carry_next;
  logic carry_end_next;
  logic [2:0] carry_count_next;
  logic term_next;
  logic end_err_next;
  logic [GapW-1:0] gap_next;
  logic [1:0] dic_next;

  always_comb begin
    lane_data = {Lanes{CharIdle}};
    lane_ctrl = '1;
    end_char = CharTerm;
    term_lane_valid = 1'b0;
    term_lane = '0;
    active_next = active_q;
    high_next = high_q;
    carry_next = carry_q;
    carry_end_next = 1'b0;
    carry_count_next = carry_count_q;
    term_next = 1'b0;
    end_err_next = end_err_q;
    gap_next = gap_q > GapMax - GapW'(Lanes) ? GapMax : gap_q + GapW'(Lanes);
    dic_next = dic_q;

    if (term_q) begin
      end_char = end_err_q ? CharError : CharTerm;
      term_lane_valid = 1'b1;
      term_lane = '0;
    end else if (carry_end_q) begin
      end_char = end_err_q ? CharError : CharTerm;
      for (int lane = 0; lane < HalfLanes; lane++) begin
        if (3'(lane) < carry_count_q) begin
          lane_data[lane] = carry_q[lane];
          lane_ctrl[lane] = 1'b0;
        end
      end
      term_lane_valid = 1'b1;
      term_lane = carry_count_q;
    end else if (active_q && !high_q) begin
      if (in_valid) begin
        end_char = in_err ? CharError : CharTerm;
        end_err_next = in_err;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (!in_eof || 3'(lane) <= in_last) begin
            lane_data[lane] = in_data[8*lane+:8];
            lane_ctrl[lane] = 1'b0;
          end
        end
        if (in_eof) begin
          active_next = 1'b0;
          term_next = in_last == 3'(Lanes - 1);
          term_lane_valid = in_last != 3'(Lanes - 1);
          term_lane = in_last + 3'd1;
        end
      end else begin
        end_char = CharError;
        active_next = 1'b0;
        term_lane_valid = 1'b1;
        term_lane = '0;
      end
    end else if (active_q) begin
      for (int lane = 0; lane < HalfLanes; lane++) begin
        lane_data[lane] = carry_q[lane];
        lane_ctrl[lane] = 1'b0;
      end
      if (in_valid) begin
        end_char = in_err ? CharError : CharTerm;
        end_err_next = in_err;
        for (int lane = 0; lane < HalfLanes; lane++) begin
          if (!in_eof || 3'(lane) <= in_last) begin
            lane_data[HalfLanes+lane] = in_data[8*lane+:8];
            lane_ctrl[HalfLanes+lane] = 1'b0;
          end
        end
        carry_next = in_data[tsn_pkg::WordBits-1-:tsn_pkg::WordBits/2];
        if (in_eof) begin
          active_next = 1'b0;
          term_lane_valid = in_last < 3'(HalfLanes - 1);
          term_lane = in_last + 3'(HalfLanes + 1);
          term_next = in_last == 3'(HalfLanes - 1);
          carry_end_next = in_last >= 3'(HalfLanes);
          carry_count_next = in_last - 3'(HalfLanes - 1);
        end
      end else begin
        end_char = CharError;
        active_next = 1'b0;
        term_lane_valid = 1'b1;
        term_lane = 3'(HalfLanes);
      end
    end else if (start_low) begin
      lane_data = in_data;
      lane_ctrl = '0;
      lane_data[0] = CharStart;
      lane_ctrl[0] = 1'b1;
      active_next = 1'b1;
      high_next = 1'b0;
      dic_next = dic_after(gap_q, dic_q);
    end else if (start_high) begin
      for (int lane = 0; lane < HalfLanes; lane++) begin
        lane_data[HalfLanes+lane] = in_data[8*lane+:8];
        lane_ctrl[HalfLanes+lane] = 1'b0;
      end
      lane_data[HalfLanes] = CharStart;
      lane_ctrl[HalfLanes] = 1'b1;
      carry_next = in_data[tsn_pkg::WordBits-1-:tsn_pkg::WordBits/2];
      active_next = 1'b1;
      high_next = 1'b1;
      dic_next = dic_after(gap_q + GapW'(HalfLanes), dic_q);
    end

    if (term_lane_valid) begin
      lane_data[term_lane] = end_char;
      lane_ctrl[term_lane] = 1'b1;
      gap_next = GapW'(Lanes) - GapW'(term_lane);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      high_q <= 1'b0;
      carry_end_q <= 1'b0;
      carry_count_q <= '0;
      term_q <= 1'b0;
      end_err_q <= 1'b0;
      gap_q <= GapMax;
      dic_q <= '0;
      sfd_pend_q <= 1'b0;
      sfd_fifo_q <= 1'b0;
      xgmii_txd <= {Lanes{CharIdle}};
      xgmii_txc <= '1;
      sfd_valid <= 1'b0;
      sfd_fifo <= 1'b0;
      sfd_lane <= '0;
    end else begin
      active_q <= active_next;
      high_q <= high_next;
      carry_end_q <= carry_end_next;
      carry_count_q <= carry_count_next;
      term_q <= term_next;
      end_err_q <= end_err_next;
      gap_q <= gap_next;
      dic_q <= dic_next;
      sfd_pend_q <= start_high && in_start;
      if (start_low || start_high) begin
        sfd_fifo_q <= in_fifo;
      end
      xgmii_txd <= lane_data;
      xgmii_txc <= lane_ctrl;
      sfd_valid <= (start_low && in_start) || sfd_pend_q;
      sfd_fifo  <= start_low ? in_fifo : sfd_fifo_q;
      sfd_lane  <= start_low ? SfdLaneLow : SfdLaneHigh;
    end
  end

  always_ff @(posedge clk) begin
    carry_q <= carry_next;
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> in_valid);
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> !in_sof);
  assert property (@(posedge clk) disable iff (!rst_n) !(term_q && carry_end_q));

endmodule
