module tsn_safety_residence #(
    parameter  int unsigned NumQueues = 104,
    localparam int unsigned QueueW    = tsn_pkg::QueueW,
    localparam int unsigned ValueW    = 32
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                [tsn_pkg::PtpW-1:0] ptp_now,
    input  logic                                    deq_fire,
    input  logic                [       QueueW-1:0] deq_queue,
    input  logic                                    deq_rsp_valid,
    input  logic                [tsn_pkg::PtpW-1:0] deq_ts,
    input  logic                                    deq_ts_valid,
    // table access, index is the queue
    input  logic                                    tbl_valid,
    input  logic                                    tbl_write,
    input  logic                [       QueueW-1:0] tbl_queue,
    input  logic                [       ValueW-1:0] tbl_threshold,
    input  logic                [              1:0] tbl_inject,
    output logic                                    tbl_done,
    output logic                                    tbl_error,
    output logic                [     2*ValueW-1:0] tbl_rdata,
    output tsn_pkg::fault_t                         fault,
    // scrubbing of the threshold RAM, index = queue
    input  tsn_pkg::scrub_req_t                     scrub_req,
    output tsn_pkg::scrub_rsp_t                     scrub_rsp
);

  localparam int unsigned AddrW = $clog2(NumQueues);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned PtrW = $clog2(FifoDepth);
  localparam int unsigned SecW = tsn_pkg::PtpW - 32;
  localparam logic [32:0] Second = 33'd1_000_000_000;

  // queues of the dequeues in flight, answered in order
  logic [FifoDepth-1:0][QueueW-1:0] fifo_q;
  logic [PtrW:0] fifo_wr_q;
  logic [PtrW:0] fifo_rd_q;
  logic [QueueW-1:0] head_queue;

  assign head_queue = fifo_q[fifo_rd_q[PtrW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
    end else begin
      if (deq_fire) fifo_wr_q <= fifo_wr_q + 1'b1;
      if (deq_rsp_valid) fifo_rd_q <= fifo_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (deq_fire) fifo_q[fifo_wr_q[PtrW-1:0]] <= deq_queue;
  end

  // The threshold RAM is cleared by a walk after reset, because a never-written word would
  // decode as an error at the first dequeue of its queue.
  logic walk_q;
  logic [AddrW-1:0] walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b1;
      walk_index_q <= '0;
    end else if (walk_q) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (32'(walk_index_q) == NumQueues - 1) walk_q <= 1'b0;
    end
  end

  // threshold RAM, read by dequeues first and by the table port in a free cycle
  logic tbl_pending_q;
  logic tbl_write_q;
  logic [QueueW-1:0] tbl_queue_q;
  logic [ValueW-1:0] tbl_threshold_q;
  logic [1:0] tbl_inject_q;
  logic tbl_read_issue;
  logic [1:0] tbl_read_q;
  logic ram_re;
  logic [QueueW-1:0] ram_raddr;
  logic ram_valid;
  logic [ValueW-1:0] threshold;
  logic ram_single;
  logic ram_double;
  logic [1:0][QueueW-1:0] ram_addr_q;
  logic scrub_issue;
  logic [QueueW-1:0] scrub_queue;

  assign tbl_read_issue = tbl_pending_q && !tbl_write_q && !walk_q && !deq_rsp_valid &&
      tbl_read_q == '0;
  assign ram_re = (deq_rsp_valid && !walk_q) || tbl_read_issue || scrub_issue;
  assign ram_raddr = deq_rsp_valid ? head_queue : (tbl_read_issue ? tbl_queue_q : scrub_queue);

  // Scrub of one threshold: read in a cycle free of dequeues and table reads and written back
  // two cycles later, unless a table write took the queue meanwhile or takes the write port then.
  logic [1:0] scrub_q;
  logic [QueueW-1:0] scrub_queue_q;
  logic scrub_written_q;
  logic table_write;
  logic scrub_we;

  assign scrub_queue = QueueW'(scrub_req.index);
  assign scrub_rsp.ready = !walk_q && !deq_rsp_valid && !tbl_read_issue && scrub_q == '0 &&
      scrub_req.table_sel == '0;
  assign scrub_issue = scrub_req.valid && scrub_rsp.ready;
  assign table_write = tbl_pending_q && tbl_write_q && !walk_q;
  assign scrub_we = scrub_q[1] && !table_write && !scrub_written_q && !ram_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= '0;
      scrub_queue_q <= '0;
      scrub_written_q <= 1'b0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      scrub_q <= {scrub_q[0], scrub_issue};
      scrub_rsp.done <= scrub_q[1];
      scrub_rsp.cancelled <= scrub_q[1] && !ram_double && (table_write || scrub_written_q);
      if (scrub_issue) begin
        scrub_queue_q   <= scrub_queue;
        scrub_written_q <= table_write && tbl_queue_q == scrub_queue;
      end else if (table_write && tbl_queue_q == scrub_queue_q) begin
        scrub_written_q <= 1'b1;
      end
    end
  end

  tsn_ram_1r1w #(
      .Depth(NumQueues),
      .Width(ValueW),
      .Ecc  (1'b1)
  ) u_threshold (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (walk_q || (tbl_pending_q && tbl_write_q) || scrub_we),
      .waddr     (walk_q ? walk_index_q : AddrW'(scrub_we ? scrub_queue_q : tbl_queue_q)),
      .wdata     (walk_q ? '0 : (scrub_we ? threshold : tbl_threshold_q)),
      .inject    ((walk_q || scrub_we) ? 2'b00 : tbl_inject_q),
      .re        (ram_re),
      .raddr     (AddrW'(ram_raddr)),
      .rd_valid  (ram_valid),
      .rdata     (threshold),
      .err_single(ram_single),
      .err_double(ram_double)
  );

  // residence in ns, saturated, from the dequeue response through three stages
  logic [2:1] stage_valid_q;
  logic [3:3] check_valid_q;
  logic [3:1] stage_ts_valid_q;
  logic [2:1][QueueW-1:0] stage_queue_q;
  logic [SecW-1:0] now_sec_q;
  logic [SecW-1:0] ts_sec_q;
  logic [31:0] now_ns_q;
  logic [31:0] ts_ns_q;
  logic [SecW-1:0] diff_sec_q;
  logic [32:0] diff_ns_q;
  logic [31:0] diff_ns_next;
  logic [ValueW-1:0] residence;
  logic [ValueW-1:0] residence_q;
  logic [ValueW-1:0] threshold_q;
  logic threshold_bad_q;
  logic [QueueW-1:0] check_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      check_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1], deq_rsp_valid && !walk_q};
      check_valid_q <= stage_valid_q[2];
    end
  end

  always_ff @(posedge clk) begin
    stage_queue_q <= {stage_queue_q[1], head_queue};
    stage_ts_valid_q <= {stage_ts_valid_q[2:1], deq_ts_valid};
    now_sec_q <= ptp_now[tsn_pkg::PtpW-1:32];
    now_ns_q <= ptp_now[31:0];
    ts_sec_q <= deq_ts[tsn_pkg::PtpW-1:32];
    ts_ns_q <= deq_ts[31:0];
    diff_sec_q <= now_sec_q - ts_sec_q;
    diff_ns_q <= {1'b0, now_ns_q} - {1'b0, ts_ns_q};
  end

  // A timestamp ahead of the time (after a step back) gives zero, one more than a second
  // behind saturates.
  assign diff_ns_next = diff_ns_q[31:0] + Second[31:0];

  always_comb begin
    if (diff_sec_q == '0) begin
      residence = diff_ns_q[32] ? '0 : diff_ns_q[31:0];
    end else if (diff_sec_q == SecW'(1)) begin
      residence = diff_ns_next;
    end else if (diff_sec_q[SecW-1]) begin
      residence = '0;
    end else begin
      residence = '1;
    end
  end

  always_ff @(posedge clk) begin
    residence_q <= residence;
    threshold_q <= threshold;
    threshold_bad_q <= ram_double;
    check_queue_q <= stage_queue_q[2];
  end

  // maxima with parity, updated in the check stage
  logic [NumQueues-1:0][ValueW-1:0] max_q;
  logic [NumQueues-1:0] max_parity_q;
  logic [ValueW-1:0] check_max;
  logic check_max_bad;
  logic crossed;
  logic raise;
  logic clear;

  assign check_max = max_q[AddrW'(check_queue_q)];
  assign check_max_bad = ^{check_max, max_parity_q[AddrW'(check_queue_q)]};
  // a copy whose frame has no ingress timestamp updates nothing and raises nothing
  assign raise = check_valid_q[3] && stage_ts_valid_q[3] && residence_q > check_max;
  assign crossed = check_valid_q[3] && stage_ts_valid_q[3] && !threshold_bad_q &&
      threshold_q != '0 && residence_q > threshold_q;
  assign clear = tbl_pending_q && tbl_write_q && !walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_q <= '0;
      max_parity_q <= '0;
    end else begin
      if (raise) begin
        max_q[AddrW'(check_queue_q)] <= residence_q;
        max_parity_q[AddrW'(check_queue_q)] <= ^residence_q;
      end
      if (clear) begin
        max_q[AddrW'(tbl_queue_q)] <= '0;
        max_parity_q[AddrW'(tbl_queue_q)] <= 1'b0;
      end
    end
  end

  // table port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_pending_q <= 1'b0;
      tbl_read_q <= '0;
      tbl_done <= 1'b0;
      tbl_error <= 1'b0;
      tbl_rdata <= '0;
    end else begin
      tbl_read_q <= {tbl_read_q[0], tbl_read_issue};
      tbl_done   <= 1'b0;
      if (tbl_valid) begin
        tbl_pending_q <= 1'b1;
      end else if (tbl_pending_q && tbl_write_q && !walk_q) begin
        tbl_pending_q <= 1'b0;
        tbl_done <= 1'b1;
        tbl_error <= 1'b0;
        tbl_rdata <= '0;
      end else if (tbl_read_q[1]) begin
        tbl_pending_q <= 1'b0;
        tbl_done <= 1'b1;
        tbl_error <= ram_double || ^{max_q[AddrW'(tbl_queue_q)], max_parity_q[AddrW'(tbl_queue_q)]};
        tbl_rdata <= {threshold, max_q[AddrW'(tbl_queue_q)]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_valid) begin
      tbl_write_q <= tbl_write;
      tbl_queue_q <= tbl_queue;
      tbl_threshold_q <= tbl_threshold;
      tbl_inject_q <= tbl_inject;
    end
  end

  // events: threshold crossing, then maxima parity, then threshold RAM errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_addr_q <= '0;
      fault <= '0;
    end else begin
      ram_addr_q <= {ram_addr_q[0], ram_raddr};
      fault <= '0;
      fault.unit <= tsn_pkg::UnitSafety;
      if (ram_valid && (ram_single || ram_double)) begin
        fault.valid <= 1'b1;
        fault.fault_class <= ram_double ? tsn_pkg::FaultUncorrectable : tsn_pkg::FaultCorrected;
        fault.index <= 16'h0200 | 16'(ram_addr_q[1]);
      end
      if (check_valid_q[3] && check_max_bad) begin
        fault.valid <= 1'b1;
        fault.fault_class <= tsn_pkg::FaultUncorrectable;
        fault.index <= 16'h0300 | 16'(check_queue_q);
      end
      if (crossed) begin
        fault.valid <= 1'b1;
        fault.fault_class <= tsn_pkg::FaultTiming;
        fault.index <= 16'(check_queue_q);
      end
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_q - fifo_rd_q <= (PtrW + 1)'(FifoDepth));
  assert property (@(posedge clk) disable iff (!rst_n) deq_rsp_valid |-> fifo_wr_q != fifo_rd_q);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_valid |-> !tbl_pending_q);
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q[2] |-> ram_valid);
  assert property (@(posedge clk) disable iff (!rst_n) scrub_q[1] |-> ram_valid);

endmodule
