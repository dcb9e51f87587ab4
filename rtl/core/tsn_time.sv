module tsn_time #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    localparam int unsigned NumLines = tsn_pkg::line_ports(Cfg)
) (
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // only the increment fields of the configuration are used here
    input  tsn_pkg::csr_cfg_t                        csr_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                [ tsn_pkg::PtpW-1:0] ptp_now,
    // a clock set or step has been applied
    output logic                                     step_announce,
    // ingress SFD events
    input  logic                [      NumLines-1:0] rx_ts_valid,
    output logic                [      NumLines-1:0] rx_ts_ready,
    input  tsn_pkg::ts_event_t  [      NumLines-1:0] rx_ts_event,
    // capture lookup from the ingress arbiter
    input  logic                                     ts_query_valid,
    input  logic                [tsn_pkg::PortW-1:0] ts_query_port,
    input  logic                                     ts_query_preempt,
    input  logic                [ tsn_pkg::TagW-1:0] ts_query_tag,
    output logic                                     ts_result_valid,
    output logic                                     ts_result_found,
    output logic                [ tsn_pkg::PtpW-1:0] ts_result,
    // egress SFD events
    input  logic                [      NumLines-1:0] tx_sfd_valid,
    input  tsn_pkg::ts_event_t  [      NumLines-1:0] tx_sfd_event,
    input  req_t                                     tbl_req,
    output rsp_t                                     tbl_rsp,
    output tsn_pkg::fault_t                          fault,
    // scrubbing of the egress record RAM
    input  tsn_pkg::scrub_req_t                      scrub_req,
    output tsn_pkg::scrub_rsp_t                      scrub_rsp
);

  localparam int unsigned PtpW = tsn_pkg::PtpW;

  // table selects
  localparam logic [3:0] TblClock = 4'd0;
  localparam logic [3:0] TblStep = 4'd1;
  localparam logic [3:0] TblRecord = 4'd2;
  localparam logic [3:0] TblCounter = 4'd3;

  localparam int unsigned NumCounters = 3;
  localparam logic [31:0] NsPerSec = 32'd1_000_000_000;
  localparam logic signed [31:0] StepLimit = 32'sd536_870_912;

  localparam int unsigned RecordW = tsn_pkg::PortW + 1 + tsn_pkg::TagW + PtpW;
  localparam int unsigned LevelW = 7;

  logic [31:0] ptp_frac;

  // table request register
  logic req_valid_q;
  logic req_write_q;
  logic [3:0] req_sel_q;
  logic [15:0] req_index_q;
  logic [127:0] req_wdata_q;

  logic set_valid;
  logic step_valid;
  logic set_ok;
  logic step_ok;

  logic record_read;
  logic record_wait_q;
  logic record_valid;
  logic [RecordW-1:0] record;
  logic record_single;
  logic record_double;
  logic [LevelW-1:0] record_level;
  logic [LevelW-1:0] record_level_q;
  logic [5:0] record_addr_q;

  logic capture_dropped;
  logic [$clog2(NumLines):0] hold_dropped;
  logic [NumCounters-1:0][$clog2(NumLines):0] counter_add;
  logic fifo_dropped;
  logic [$clog2(NumLines):0] hold_dropped_q;
  logic fifo_dropped_q;
  logic [NumCounters-1:0][31:0] counter_q;
  logic [NumCounters-1:0][32:0] counter_sum;

  logic rsp_valid_q;
  logic rsp_error_q;
  logic [127:0] rsp_rdata_q;

  // clock
  tsn_time_counter u_counter (
      .clk       (clk),
      .rst_n     (rst_n),
      .incr_ns   (csr_cfg.time_incr_ns),
      .incr_frac (csr_cfg.time_incr_frac),
      .set_valid (set_valid),
      .set_sec   (req_wdata_q[111:64]),
      .set_ns    (req_wdata_q[61:32]),
      .set_frac  (req_wdata_q[31:0]),
      .step_valid(step_valid),
      .step_ns   ($signed(req_wdata_q[31:0])),
      .ptp_now   (ptp_now),
      .ptp_frac  (ptp_frac)
  );

  // ingress captures
  tsn_time_rx_capture #(
      .Cfg(Cfg)
  ) u_rx_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_now         (ptp_now),
      .ptp_frac        (ptp_frac[31:16]),
      .rx_ts_valid     (rx_ts_valid),
      .rx_ts_ready     (rx_ts_ready),
      .rx_ts_event     (rx_ts_event),
      .ts_query_valid  (ts_query_valid),
      .ts_query_port   (ts_query_port),
      .ts_query_preempt(ts_query_preempt),
      .ts_query_tag    (ts_query_tag),
      .ts_result_valid (ts_result_valid),
      .ts_result_found (ts_result_found),
      .ts_result       (ts_result),
      .capture_dropped (capture_dropped)
  );

  // egress records
  logic scrub_single;
  logic scrub_double;
  logic [5:0] scrub_addr;

  tsn_time_tx_record #(
      .Cfg(Cfg)
  ) u_tx_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_now         (ptp_now),
      .ptp_frac        (ptp_frac[31:16]),
      .tx_sfd_valid    (tx_sfd_valid),
      .tx_sfd_event    (tx_sfd_event),
      .read_req        (record_read),
      .read_valid      (record_valid),
      .read_record     (record),
      .read_single_err (record_single),
      .read_double_err (record_double),
      .level           (record_level),
      .hold_dropped    (hold_dropped),
      .fifo_dropped    (fifo_dropped),
      .scrub_req       (scrub_req),
      .scrub_rsp       (scrub_rsp),
      .scrub_single_err(scrub_single),
      .scrub_double_err(scrub_double),
      .scrub_addr      (scrub_addr)
  );

  // table requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= tbl_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_req.valid) begin
      req_write_q <= tbl_req.write;
      req_sel_q   <= tbl_req.table_sel;
      req_index_q <= tbl_req.index;
      req_wdata_q <= tbl_req.wdata;
    end
  end

  assign set_ok = req_wdata_q[63:32] < NsPerSec && req_wdata_q[127:112] == '0;
  assign step_ok = ($signed(
      req_wdata_q[31:0]
  ) < StepLimit) && ($signed(
      req_wdata_q[31:0]
  ) > -StepLimit);
  assign set_valid = req_valid_q && req_write_q && req_sel_q == TblClock && set_ok;
  assign step_valid = req_valid_q && req_write_q && req_sel_q == TblStep && step_ok;
  assign record_read = req_valid_q && !req_write_q && req_sel_q == TblRecord && record_level != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_announce <= 1'b0;
    end else begin
      step_announce <= set_valid || step_valid;
    end
  end

  // counters, saturating, cleared by a table write
  always_comb begin
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_sum[i] = {1'b0, counter_q[i]} + 33'(counter_add[i]);
    end
  end

  // The egress drop counts are registered here, as the capture registers its own, to keep the
  // drop logic out of the 32-bit adder. A drop is counted one cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_dropped_q <= '0;
      fifo_dropped_q <= 1'b0;
    end else begin
      hold_dropped_q <= hold_dropped;
      fifo_dropped_q <= fifo_dropped;
    end
  end

  assign counter_add = {
    ($clog2(NumLines) + 1)'(fifo_dropped_q),
    hold_dropped_q,
    ($clog2(NumLines) + 1)'(capture_dropped)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        if (req_valid_q && req_write_q && req_sel_q == TblCounter && req_index_q == 16'(i)) begin
          counter_q[i] <= '0;
        end else if (counter_sum[i][32]) begin
          counter_q[i] <= '1;
        end else begin
          counter_q[i] <= counter_sum[i][31:0];
        end
      end
    end
  end

  // responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wait_q  <= 1'b0;
      record_level_q <= '0;
      record_addr_q  <= '0;
      rsp_valid_q    <= 1'b0;
      rsp_error_q    <= 1'b0;
      rsp_rdata_q    <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (record_read) begin
        record_wait_q  <= 1'b1;
        record_level_q <= record_level;
        record_addr_q  <= record_addr_q + 1'b1;
      end
      if (record_wait_q && record_valid) begin
        record_wait_q <= 1'b0;
        rsp_valid_q   <= 1'b1;
        rsp_error_q   <= record_double;
        rsp_rdata_q   <= {1'b1, 24'd0, record_level_q, 7'd0, record};
      end else if (req_valid_q && !record_read) begin
        rsp_valid_q <= 1'b1;
        rsp_error_q <= 1'b0;
        rsp_rdata_q <= '0;
        case (req_sel_q)
          TblClock: begin
            rsp_error_q <= req_write_q && !set_ok;
            rsp_rdata_q <= {16'd0, ptp_now, ptp_frac};
          end
          TblStep: begin
            rsp_error_q <= !req_write_q || !step_ok;
          end
          TblRecord: begin
            rsp_error_q <= req_write_q;
          end
          TblCounter: begin
            if (32'(req_index_q) < NumCounters) begin
              rsp_rdata_q[31:0] <= counter_q[req_index_q[1:0]];
            end else begin
              rsp_error_q <= 1'b1;
            end
          end
          default: begin
            rsp_error_q <= 1'b1;
          end
        endcase
      end
    end
  end

  always_comb begin
    tbl_rsp = '0;
    tbl_rsp.valid = rsp_valid_q;
    tbl_rsp.error = rsp_error_q;
    tbl_rsp.rdata = rsp_rdata_q;
  end

  // faults: record ram read errors, the index is the record address; record and scrub reads
  // return in different cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
    end else begin
      fault.valid <= (record_valid && (record_single || record_double)) || scrub_single ||
          scrub_double;
      fault.fault_class <= (record_valid ? record_double : scrub_double) ?
          tsn_pkg::FaultUncorrectable : tsn_pkg::FaultCorrected;
      fault.unit <= tsn_pkg::UnitTime;
      fault.index <= record_valid ? 16'(record_addr_q - 1'b1) : 16'(scrub_addr);
    end
  end

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> !tbl_req.valid);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> !record_wait_q);
  assert property (@(posedge clk) disable iff (!rst_n) record_read |-> ##2 record_valid);
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record_wait_q);

endmodule
