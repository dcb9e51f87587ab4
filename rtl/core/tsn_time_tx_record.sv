module tsn_time_tx_record #(
    parameter tsn_pkg::cfg_t Cfg = tsn_pkg::CfgDefault,
    // SFD sampling edge to the capture, in 2^-16 ns: the event is pushed into the crossing at
    // that edge and takes two and a half core periods through it (10G lane 0)
    parameter int unsigned LatencyXg = 5 * 1875 * 65536 / 2000,
    parameter int unsigned LatencyG = 5 * 1875 * 65536 / 2000,
    localparam int unsigned NumLines = tsn_pkg::line_ports(Cfg),
    localparam int unsigned Depth = 64,
    localparam int unsigned LevelW = $clog2(Depth) + 1,
    localparam int unsigned RecordW = tsn_pkg::PortW + 1 + tsn_pkg::TagW + tsn_pkg::PtpW,
    localparam int unsigned LineW = $clog2(NumLines)
) (
    input  logic                                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n also disables the assertions, which lint counts as a synchronous use
    input  logic                                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                [tsn_pkg::PtpW-1:0] ptp_now,
    input  logic                [             15:0] ptp_frac,
    input  logic                [     NumLines-1:0] tx_sfd_valid,
    input  tsn_pkg::ts_event_t  [     NumLines-1:0] tx_sfd_event,
    // record read, data two cycles after the request
    input  logic                                    read_req,
    output logic                                    read_valid,
    output logic                [      RecordW-1:0] read_record,
    output logic                                    read_single_err,
    output logic                                    read_double_err,
    output logic                [       LevelW-1:0] level,
    output logic                [          LineW:0] hold_dropped,
    output logic                                    fifo_dropped,
    // scrubbing, index = record address; errors of scrub reads with their address
    input  tsn_pkg::scrub_req_t                     scrub_req,
    output tsn_pkg::scrub_rsp_t                     scrub_rsp,
    output logic                                    scrub_single_err,
    output logic                                    scrub_double_err,
    output logic                [$clog2(Depth)-1:0] scrub_addr
);

  localparam int unsigned PtpW = tsn_pkg::PtpW;
  localparam int unsigned PortW = tsn_pkg::PortW;
  localparam int unsigned TagW = tsn_pkg::TagW;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PayloadW = PortW + 1 + TagW;

  // per port holding registers
  logic [NumLines-1:0] hold_valid_q;
  tsn_pkg::ts_event_t [NumLines-1:0] hold_event_q;
  logic [NumLines-1:0][PtpW-1:0] hold_time_q;
  logic [NumLines-1:0][15:0] hold_frac_q;
  logic [NumLines-1:0] hold_lost;

  logic [LineW-1:0] last_q;
  logic grant_valid;
  logic [LineW-1:0] grant;

  logic adjust_valid;
  logic [PtpW-1:0] adjust_time;
  logic [PayloadW-1:0] adjust_payload;

  logic [LevelW-1:0] wr_ptr_q;
  logic [LevelW-1:0] rd_ptr_q;
  logic write;
  logic read;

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

  // An event that finds its holding register still occupied is lost and counted.
  always_comb begin
    for (int unsigned line = 0; line < NumLines; line++) begin
      hold_lost[line] = tx_sfd_valid[line] && hold_valid_q[line] &&
          !(grant_valid && grant == LineW'(line));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      last_q <= '0;
    end else begin
      for (int unsigned line = 0; line < NumLines; line++) begin
        if (tx_sfd_valid[line]) begin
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

  always_ff @(posedge clk) begin
    for (int unsigned line = 0; line < NumLines; line++) begin
      if (tx_sfd_valid[line] && !hold_lost[line]) begin
        hold_event_q[line] <= tx_sfd_event[line];
        hold_time_q[line]  <= ptp_now;
        hold_frac_q[line]  <= ptp_frac;
      end
    end
  end

  tsn_time_adjust #(
      .PayloadW (PayloadW),
      .LatencyXg(LatencyXg),
      .LatencyG (LatencyG)
  ) u_adjust (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant_valid),
      .in_time(hold_time_q[grant]),
      .in_frac(hold_frac_q[grant]),
      .in_lane(hold_event_q[grant].lane),
      .in_gig(32'(grant) >= Cfg.num_xg),
      .in_payload({PortW'(grant), hold_event_q[grant].preempt, hold_event_q[grant].tag}),
      .out_valid(adjust_valid),
      .out_time(adjust_time),
      .out_payload(adjust_payload)
  );

  // record fifo
  assign level = wr_ptr_q - rd_ptr_q;
  assign write = adjust_valid && level != LevelW'(Depth);
  assign read  = read_req && level != '0;

  // Scrub of one record: read in a cycle without a record read and written back two cycles
  // later, unless an event wrote the record meanwhile or takes the write port then. A record
  // outside the FIFO may never have been written, so it is answered without a read.
  logic scrub_issue;
  logic scrub_held;
  logic [AddrW-1:0] scrub_index;
  logic [1:0] scrub_q;
  logic [1:0] scrub_read_q;
  logic [AddrW-1:0] scrub_addr_q;
  logic scrub_written_q;
  logic scrub_hit;
  logic scrub_we;
  logic ram_valid;
  logic ram_single;
  logic ram_double;
  logic [RecordW-1:0] ram_rdata;

  assign scrub_index = AddrW'(scrub_req.index);
  assign scrub_rsp.ready = !read && scrub_q == '0 && scrub_req.table_sel == '0;
  assign scrub_issue = scrub_req.valid && scrub_rsp.ready;
  assign scrub_held = LevelW'(scrub_index - rd_ptr_q[AddrW-1:0]) < level;
  assign scrub_hit = write && wr_ptr_q[AddrW-1:0] == scrub_addr_q;
  assign scrub_we = scrub_read_q[1] && !write && !scrub_written_q && !ram_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_q <= '0;
      scrub_read_q <= '0;
      scrub_addr_q <= '0;
      scrub_written_q <= 1'b0;
      scrub_rsp.done <= 1'b0;
      scrub_rsp.cancelled <= 1'b0;
    end else begin
      scrub_q <= {scrub_q[0], scrub_issue};
      scrub_read_q <= {scrub_read_q[0], scrub_issue && scrub_held};
      scrub_rsp.done <= scrub_q[1];
      scrub_rsp.cancelled <= scrub_read_q[1] && !ram_double && (write || scrub_written_q);
      if (scrub_issue) begin
        scrub_addr_q <= scrub_index;
        scrub_written_q <= write && wr_ptr_q[AddrW-1:0] == scrub_index;
      end else if (scrub_hit) begin
        scrub_written_q <= 1'b1;
      end
    end
  end

  assign read_valid = ram_valid && !scrub_read_q[1];
  assign read_record = ram_rdata;
  assign read_single_err = ram_single;
  assign read_double_err = ram_double;
  assign scrub_single_err = scrub_read_q[1] && ram_single;
  assign scrub_double_err = scrub_read_q[1] && ram_double;
  assign scrub_addr = scrub_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  tsn_ram_1r1w #(
      .Depth(Depth),
      .Width(RecordW),
      .Ecc  (1'b1)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .we        (write || scrub_we),
      .waddr     (write ? wr_ptr_q[AddrW-1:0] : scrub_addr_q),
      .wdata     (write ? {adjust_payload, adjust_time} : ram_rdata),
      .inject    (2'b00),
      .re        (read || (scrub_issue && scrub_held)),
      .raddr     (read ? rd_ptr_q[AddrW-1:0] : scrub_index),
      .rd_valid  (ram_valid),
      .rdata     (ram_rdata),
      .err_single(ram_single),
      .err_double(ram_double)
  );

  always_comb begin
    hold_dropped = '0;
    for (int unsigned line = 0; line < NumLines; line++) begin
      hold_dropped = hold_dropped + (LineW + 1)'(hold_lost[line]);
    end
  end
  assign fifo_dropped = adjust_valid && !write;

  // assertions
  assert property (@(posedge clk) disable iff (!rst_n) level <= LevelW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) read |-> ##2 read_valid);
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read_q[1] |-> ram_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_req.valid && !scrub_rsp.ready |=> scrub_req.valid);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tx_sfd_valid));

endmodule
