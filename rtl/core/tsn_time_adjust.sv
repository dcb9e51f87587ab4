module tsn_time_adjust #(
    parameter int unsigned PayloadW = 8,
    // latencies in units of 2^-16 ns, the 10G one for lane 0
    parameter int LatencyXg = 0,
    parameter int LatencyG = 0
) (
    input  logic                     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                     in_valid,
    input  logic [tsn_pkg::PtpW-1:0] in_time,
    input  logic [             15:0] in_frac,
    input  logic [              2:0] in_lane,
    input  logic                     in_gig,
    input  logic [     PayloadW-1:0] in_payload,
    output logic                     out_valid,
    output logic [tsn_pkg::PtpW-1:0] out_time,
    output logic [     PayloadW-1:0] out_payload
);

  localparam int unsigned FixW = 24;
  localparam int unsigned SecW = 48;
  localparam int unsigned NumLanes = 8;
  // 0.8 ns per byte lane at 10G
  localparam int unsigned LaneStep = 52429;
  localparam logic [31:0] NsPerSec = 32'd1_000_000_000;

  typedef logic [NumLanes-1:0][FixW-1:0] offsets_t;

  // A later lane crosses the MII later, so its SFD is that much closer to the event.
  function automatic offsets_t lane_offsets();
    offsets_t offsets;
    for (int lane = 0; lane < NumLanes; lane++) begin
      offsets[lane] = FixW'(LatencyXg - lane * LaneStep);
    end
    return offsets;
  endfunction

  localparam offsets_t OffsetXg = lane_offsets();
  localparam logic [FixW-1:0] OffsetG = FixW'(LatencyG);

  logic [FixW-1:0] offset;

  logic stage1_valid_q;
  logic signed [9:0] stage1_offset_ns_q;
  logic [SecW-1:0] stage1_sec_q;
  logic [31:0] stage1_ns_q;
  logic [PayloadW-1:0] stage1_payload_q;

  logic stage2_valid_q;
  logic signed [31:0] stage2_ns_q;
  logic [SecW-1:0] stage2_sec_q;
  logic [PayloadW-1:0] stage2_payload_q;

  // stage 1: offset and fraction borrow
  assign offset = in_gig ? OffsetG : OffsetXg[in_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      // The fraction borrow joins the whole nanoseconds here, so stage 2 has one subtract. The
      // offset is signed because an egress SFD in a late lane crosses the MII after the event.
      stage1_offset_ns_q <= 10'($signed(offset[FixW-1:16])) + $signed(10'(in_frac < offset[15:0]));
      stage1_sec_q       <= in_time[tsn_pkg::PtpW-1:32];
      stage1_ns_q        <= in_time[31:0];
      stage1_payload_q   <= in_payload;
    end
  end

  // stage 2: nanosecond subtract
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_ns_q      <= $signed(stage1_ns_q) - 32'(stage1_offset_ns_q);
      stage2_sec_q     <= stage1_sec_q;
      stage2_payload_q <= stage1_payload_q;
    end
  end

  // stage 3: borrow from or carry into the seconds
  logic ns_under;
  logic ns_over;

  assign ns_under = stage2_ns_q[31];
  assign ns_over  = !ns_under && stage2_ns_q >= $signed(NsPerSec);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      if (ns_under) begin
        out_time <= {stage2_sec_q - 1'b1, stage2_ns_q + NsPerSec};
      end else if (ns_over) begin
        out_time <= {stage2_sec_q + 1'b1, stage2_ns_q - NsPerSec};
      end else begin
        out_time <= {stage2_sec_q, stage2_ns_q};
      end
      out_payload <= stage2_payload_q;
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_time[31:0] < NsPerSec);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_time[31:0] < NsPerSec);
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_lane, in_gig, in_frac}
  ));

endmodule
