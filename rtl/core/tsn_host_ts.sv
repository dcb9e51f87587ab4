module tsn_host_ts #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    parameter type req_t = tsn_pkg::tbl_req_t,
    parameter type rsp_t = tsn_pkg::tbl_rsp_t,
    parameter int unsigned NumEvents = 11,
    localparam int unsigned NL = tsn_pkg::line_ports(Cfg)
) (
    input  logic                                        clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                [    tsn_pkg::PtpW-1:0] ptp_now,
    // editor beats toward the line ports
    input  logic                                        beat_valid,
    input  logic                [tsn_pkg::ContextW-1:0] beat_context,
    input  logic                                        beat_sof,
    input  logic                                        beat_eof,
    input  logic                                        beat_err,
    input  logic                                        beat_ts_req,
    output logic                [    tsn_pkg::TagW-1:0] beat_tag,
    input  logic                [               NL-1:0] tx_in_reset,
    input  logic                [               NL-1:0] tx_sfd_valid,
    input  tsn_pkg::ts_event_t  [               NL-1:0] tx_sfd_event,
    // adapter counts
    input  logic                [        NumEvents-1:0] events,
    // verilator lint_off UNUSEDSIGNAL
    // nothing here takes write data
    input  req_t                                        tbl_req,
    // verilator lint_on UNUSEDSIGNAL
    output rsp_t                                        tbl_rsp,
    output tsn_pkg::fault_t                             fault,
    // scrubbing of the record RAM
    input  tsn_pkg::scrub_req_t                         scrub_req,
    output tsn_pkg::scrub_rsp_t                         scrub_rsp
);

  import tsn_pkg::*;

  localparam int unsigned NumTags = 1 << TagW;
  localparam int unsigned RecordDepth = 64;
  localparam int unsigned LevelW = $clog2(RecordDepth) + 1;
  localparam int unsigned RecordW = PortW + 1 + TagW + PtpW;
  localparam int unsigned LineW = $clog2(NL);
  localparam int unsigned NumCounters = NumEvents + 3;
  localparam logic [3:0] SelRecord = 4'd0;
  localparam logic [3:0] SelCounter = 4'd1;

  // Every frame written into a line TX FIFO takes the next tag of that FIFO. The tag rides on its
  // first beat and comes back with its SFD event, which takes the request bit kept under the tag.
  // A frame that never starts leaves its bit set until the tag comes round again, except across
  // a transmit reset, which clears the bits of its port.
  logic [NL-1:0][1:0][TagW-1:0] tag_q;
  logic [NL-1:0][1:0][NumTags-1:0] request_q;
  logic [NL-1:0] sfd_request;
  logic request_unanswered;

  logic beat_marker;
  logic beat_line;
  logic [PortW-1:0] beat_port;
  logic beat_mac;
  logic beat_start;

  assign beat_marker = beat_sof && beat_eof && beat_err;
  assign beat_line = beat_valid && 32'(beat_context) < 2 * NL;
  assign beat_port = beat_context[ContextW-1:1];
  assign beat_mac = beat_context[0];
  assign beat_start = beat_line && beat_sof && !beat_marker;
  assign beat_tag = beat_line ? tag_q[beat_port][beat_mac] : '0;

  always_comb begin
    for (int unsigned p = 0; p < NL; p++) begin
      sfd_request[p] = tx_sfd_valid[p] &&
          request_q[p][tx_sfd_event[p].preempt][tx_sfd_event[p].tag];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      request_q <= '0;
      request_unanswered <= 1'b0;
    end else begin
      request_unanswered <= 1'b0;
      for (int unsigned p = 0; p < NL; p++) begin
        for (int unsigned m = 0; m < 2; m++) begin
          if (tx_sfd_valid[p] && tx_sfd_event[p].preempt == m[0]) begin
            request_q[p][m][tx_sfd_event[p].tag] <= 1'b0;
          end
          if (beat_start && beat_port == PortW'(p) && beat_mac == m[0]) begin
            request_q[p][m][tag_q[p][m]] <= beat_ts_req && !beat_err;
            request_unanswered <= request_q[p][m][tag_q[p][m]];
            tag_q[p][m] <= tag_q[p][m] + 1'b1;
          end
          if (tx_in_reset[p]) begin
            request_q[p][m] <= '0;
          end
        end
      end
    end
  end

  // records
  logic record_read;
  logic record_valid;
  logic [RecordW-1:0] record;
  logic record_single;
  logic record_double;
  logic [LevelW-1:0] record_level;
  logic [LineW:0] hold_dropped;
  logic fifo_dropped;
  logic record_written;
  logic scrub_single;
  logic scrub_double;
  logic [5:0] scrub_addr;

  tsn_time_tx_record #(
      .Cfg(Cfg)
  ) u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_now         (ptp_now),
      .ptp_frac        (16'd0),
      .tx_sfd_valid    (sfd_request),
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

  // a record enters the fifo when its level rises or stays level across a read
  logic [LevelW-1:0] level_prev_q;
  logic read_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_prev_q <= '0;
      read_prev_q  <= 1'b0;
    end else begin
      level_prev_q <= record_level;
      read_prev_q  <= record_read;
    end
  end

  assign record_written = record_level != level_prev_q - LevelW'(read_prev_q);

  // table requests
  logic req_valid_q;
  logic req_write_q;
  logic [3:0] req_sel_q;
  logic [15:0] req_index_q;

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
    end
  end

  assign record_read = req_valid_q && !req_write_q && req_sel_q == SelRecord && record_level != '0;

  // counters, saturating, cleared by a write
  logic [NumCounters-1:0][31:0] counter_q;
  logic [NumCounters-1:0][LineW+1:0] counter_add;
  logic [LineW:0] hold_dropped_q;
  logic fifo_dropped_q;
  logic record_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_dropped_q   <= '0;
      fifo_dropped_q   <= 1'b0;
      record_written_q <= 1'b0;
    end else begin
      hold_dropped_q   <= hold_dropped;
      fifo_dropped_q   <= fifo_dropped;
      record_written_q <= record_written;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumEvents; i++) begin
      counter_add[i] = (LineW + 2)'(events[i]);
    end
    counter_add[NumEvents]   = (LineW + 2)'(record_written_q);
    counter_add[NumEvents+1] = (LineW + 2)'(hold_dropped_q) + (LineW + 2)'(fifo_dropped_q);
    counter_add[NumEvents+2] = (LineW + 2)'(request_unanswered);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        logic [32:0] sum;
        sum = {1'b0, counter_q[i]} + 33'(counter_add[i]);
        if (req_valid_q && req_write_q && req_sel_q == SelCounter && req_index_q == 16'(i)) begin
          counter_q[i] <= '0;
        end else if (sum[32]) begin
          counter_q[i] <= '1;
        end else begin
          counter_q[i] <= sum[31:0];
        end
      end
    end
  end

  // responses
  logic record_wait_q;
  logic [LevelW-1:0] record_level_q;
  logic [5:0] record_addr_q;
  logic rsp_valid_q;
  logic rsp_error_q;
  logic [127:0] rsp_rdata_q;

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
        rsp_rdata_q   <= {1'b1, 24'd0, 7'(record_level_q), 7'd0, record};
      end else if (req_valid_q && !record_read) begin
        rsp_valid_q <= 1'b1;
        rsp_error_q <= 1'b0;
        rsp_rdata_q <= '0;
        case (req_sel_q)
          SelRecord: begin
            rsp_error_q <= req_write_q;
          end
          SelCounter: begin
            if (32'(req_index_q) < NumCounters) begin
              rsp_rdata_q[31:0] <= counter_q[req_index_q[$clog2(NumCounters)-1:0]];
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

  // Record RAM errors, with the record address as index. A record read and a scrub read never
  // return in the same cycle, because the record RAM takes a scrub only when no read is issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault <= '0;
    end else begin
      fault.valid <= (record_valid && (record_single || record_double)) || scrub_single ||
          scrub_double;
      fault.fault_class <= (record_valid ? record_double : scrub_double) ?
          FaultUncorrectable : FaultCorrected;
      fault.unit <= UnitHost;
      fault.index <= record_valid ? 16'(record_addr_q - 1'b1) : 16'(scrub_addr);
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |=> !tbl_req.valid);
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req.valid |-> !record_wait_q);
  assert property (@(posedge clk) disable iff (!rst_n) record_read |-> ##2 record_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(record_valid && (scrub_single ||
                   scrub_double)));

endmodule
