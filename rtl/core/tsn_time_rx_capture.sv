module tsn_time_rx_capture #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    // SFD sampling edge to the capture, in 2^-16 ns: the port clock periods up to the push into
    // the crossing (10G lane 0, the lane is removed later) and two and a half core periods
    parameter int unsigned LatencyXg = 4 * 6400 * 65536 / 1000 + 5 * 1875 * 65536 / 2000,
    parameter int unsigned LatencyG = 3 * 8000 * 65536 / 1000 + 5 * 1875 * 65536 / 2000,
    localparam int unsigned NumLines = tsn_pkg::line_ports(Cfg)
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic               [ tsn_pkg::PtpW-1:0] ptp_now,
    input  logic               [              15:0] ptp_frac,
    input  logic               [      NumLines-1:0] rx_ts_valid,
    output logic               [      NumLines-1:0] rx_ts_ready,
    input  tsn_pkg::ts_event_t [      NumLines-1:0] rx_ts_event,
    input  logic                                    ts_query_valid,
    input  logic               [tsn_pkg::PortW-1:0] ts_query_port,
    input  logic                                    ts_query_preempt,
    input  logic               [ tsn_pkg::TagW-1:0] ts_query_tag,
    output logic                                    ts_result_valid,
    output logic                                    ts_result_found,
    output logic               [ tsn_pkg::PtpW-1:0] ts_result,
    output logic                                    capture_dropped
);

  localparam int unsigned PtpW = tsn_pkg::PtpW;
  localparam int unsigned TagW = tsn_pkg::TagW;
  localparam int unsigned NumFifos = 2 * NumLines;
  localparam int unsigned FifoW = $clog2(NumFifos);
  localparam int unsigned LineW = $clog2(NumLines);
  localparam int unsigned Depth = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned CountW = 3;
  localparam int unsigned PayloadW = FifoW + TagW;

  logic active_q;

  // per port holding registers
  logic [NumLines-1:0] hold_valid_q;
  tsn_pkg::ts_event_t [NumLines-1:0] hold_event_q;
  logic [NumLines-1:0][PtpW-1:0] hold_time_q;
  logic [NumLines-1:0][15:0] hold_frac_q;

  // round robin into the shared adjust pipeline
  logic [LineW-1:0] last_q;
  logic grant_valid;
  logic [LineW-1:0] grant;
  logic [FifoW-1:0] grant_fifo;

  logic adjust_valid;
  logic [PtpW-1:0] adjust_time;
  logic [PayloadW-1:0] adjust_payload;
  logic [FifoW-1:0] push_fifo;
  logic [TagW-1:0] push_tag;

  // capture fifos
  logic [NumFifos-1:0][Depth-1:0][PtpW-1:0] time_q;
  logic [NumFifos-1:0][Depth-1:0][TagW-1:0] tag_q;
  logic [NumFifos-1:0][SlotW-1:0] head_q;
  logic [NumFifos-1:0][CountW-1:0] count_q;
  logic [NumFifos-1:0][SlotW-1:0] head_d;
  logic [NumFifos-1:0][CountW-1:0] count_d;
  logic [NumFifos-1:0] drop;
  logic capture_dropped_q;

  // query
  logic query_valid_q;
  logic query_known_q;
  logic [FifoW-1:0] query_fifo_q;
  logic [TagW-1:0] query_tag_q;
  logic [SlotW-1:0] query_head;
  logic [CountW-1:0] query_count;
  logic [Depth-1:0] slot_match;
  logic hit;
  logic [SlotW-1:0] hit_rank;
  logic [SlotW-1:0] hit_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign rx_ts_ready = active_q ? ~hold_valid_q : '0;

  always_comb begin
    grant_valid = 1'b0;
    grant = '0;
    for (int unsigned offset = 1; offset <= NumLines; offset++) begin
      logic [  LineW:0] position;
      logic [LineW-1:0] line;
      position = (LineW + 1)'(last_q) + (LineW + 1)'(offset);
      if (position >= (LineW + 1)'(NumLines)) position = position - (LineW + 1)'(NumLines);
      line = LineW'(position);
      if (!grant_valid && hold_valid_q[line]) begin
        grant_valid = 1'b1;
        grant = line;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      last_q <= '0;
    end else begin
      for (int unsigned line = 0; line < NumLines; line++) begin
        if (rx_ts_valid[line] && rx_ts_ready[line]) begin
          hold_valid_q[line] <= 1'b1;
        end else if (grant_valid && grant == LineW'(line)) begin
          hold_valid_q[line] <= 1'b0;
        end
      end
      if (grant_valid) begin
        last_q <= grant;
      end
    end
  end

  // The time is taken in the cycle the event is popped; the latency is removed later.
  always_ff @(posedge clk) begin
    for (int unsigned line = 0; line < NumLines; line++) begin
      if (rx_ts_valid[line] && rx_ts_ready[line]) begin
        hold_event_q[line] <= rx_ts_event[line];
        hold_time_q[line]  <= ptp_now;
        hold_frac_q[line]  <= ptp_frac;
      end
    end
  end

  assign grant_fifo = {grant, hold_event_q[grant].preempt};

  tsn_time_adjust #(
      .PayloadW (PayloadW),
      .LatencyXg(LatencyXg),
      .LatencyG (LatencyG)
  ) u_adjust (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (grant_valid),
      .in_time    (hold_time_q[grant]),
      .in_frac    (hold_frac_q[grant]),
      .in_lane    (hold_event_q[grant].lane),
      .in_gig     (32'(grant) >= Cfg.num_xg),
      .in_payload ({grant_fifo, hold_event_q[grant].tag}),
      .out_valid  (adjust_valid),
      .out_time   (adjust_time),
      .out_payload(adjust_payload)
  );

  assign push_fifo = adjust_payload[PayloadW-1:TagW];
  assign push_tag  = adjust_payload[TagW-1:0];

  // query stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid_q <= 1'b0;
      query_known_q <= 1'b0;
      query_fifo_q  <= '0;
      query_tag_q   <= '0;
    end else begin
      query_valid_q <= ts_query_valid;
      query_known_q <= 32'(ts_query_port) < NumLines;
      query_fifo_q  <= (32'(ts_query_port) < NumLines) ? FifoW'({ts_query_port, ts_query_preempt}) : '0;
      query_tag_q <= ts_query_tag;
    end
  end

  // query stage 2: the oldest capture with the tag
  assign query_head  = head_q[query_fifo_q];
  assign query_count = count_q[query_fifo_q];

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      slot_match[slot] = tag_q[query_fifo_q][slot] == query_tag_q;
    end
  end

  always_comb begin
    hit = 1'b0;
    hit_rank = '0;
    for (int unsigned rank = 0; rank < Depth; rank++) begin
      if (!hit && rank < 32'(query_count) && slot_match[SlotW'(query_head+SlotW'(rank))]) begin
        hit = query_valid_q && query_known_q;
        hit_rank = SlotW'(rank);
      end
    end
  end

  assign hit_slot = query_head + hit_rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_result_valid <= 1'b0;
      ts_result_found <= 1'b0;
    end else begin
      ts_result_valid <= query_valid_q;
      ts_result_found <= hit;
    end
  end

  always_ff @(posedge clk) begin
    ts_result <= time_q[query_fifo_q][hit_slot];
  end

  // fifo update: the hit and older captures leave, then the new capture enters
  always_comb begin
    for (int unsigned fifo = 0; fifo < NumFifos; fifo++) begin
      logic [CountW-1:0] popped;
      logic [CountW-1:0] count_left;
      logic [ SlotW-1:0] head_left;
      popped = (hit && query_fifo_q == FifoW'(fifo)) ? CountW'(hit_rank) + 1'b1 : '0;
      count_left = count_q[fifo] - popped;
      head_left = head_q[fifo] + SlotW'(popped);
      head_d[fifo] = head_left;
      count_d[fifo] = count_left;
      if (adjust_valid && push_fifo == FifoW'(fifo)) begin
        if (count_left == CountW'(Depth)) begin
          head_d[fifo] = head_left + 1'b1;
        end else begin
          count_d[fifo] = count_left + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned fifo = 0; fifo < NumFifos; fifo++) begin
      logic [SlotW-1:0] tail;
      // a pop moves the head and shrinks the count by the same amount, so the tail stays
      tail = head_q[fifo] + SlotW'(count_q[fifo]);
      if (adjust_valid && push_fifo == FifoW'(fifo)) begin
        time_q[fifo][tail] <= adjust_time;
        tag_q[fifo][tail]  <= push_tag;
      end
    end
  end

  // a full fifo loses its oldest capture
  always_comb begin
    for (int unsigned fifo = 0; fifo < NumFifos; fifo++) begin
      drop[fifo] = adjust_valid && push_fifo == FifoW'(fifo) &&
          (count_q[fifo] == CountW'(Depth)) &&
          !(hit && query_fifo_q == FifoW'(fifo));
    end
  end

  // The drop flag is registered to keep the tag match out of the counter adder. Only the
  // drop count sees the extra cycle, so no timestamp needs a correction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_dropped_q <= 1'b0;
    end else begin
      capture_dropped_q <= |drop;
    end
  end

  assign capture_dropped = capture_dropped_q;

  // assertions
  for (genvar line = 0; line < NumLines; line++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) rx_ts_valid[line] && !rx_ts_ready[line]
                     |=> $stable(
        rx_ts_event[line]
    ));
  end
  assert property (@(posedge clk) disable iff (!rst_n) ts_query_valid |-> ##2 ts_result_valid);
  assert property (@(posedge clk) disable iff (!rst_n) ts_result_found |-> ts_result_valid);
  assert property (@(posedge clk) disable iff (!rst_n) adjust_valid |-> 32'(push_fifo) < NumFifos);
  assert property (@(posedge clk) disable iff (!rst_n) query_count <= CountW'(Depth));

endmodule
