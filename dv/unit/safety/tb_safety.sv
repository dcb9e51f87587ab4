module tb_safety;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgFull;
  localparam int NP = num_ports(Cfg);
  localparam int WatchdogCycles = 20_000;

  // values of the specification
  localparam int Window = 128;
  localparam int RecordCapacity = 66;
  localparam int RamCapacity = 64;
  localparam int DirectDelay = 2;
  localparam int FirstWrite = 2;
  localparam int Budget[NumFaultSources] = '{3, 4, 9, 8, 6, 8, 4, 2, 5, 2, 6, 3, 40, 2, 2, 0};
  localparam int InternalBudget = 2;

  int errors;
  int checks;
  int cyc;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %0d: %s", cyc, what);
      if (errors > 20) $finish;
    end
  endfunction

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #938 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cyc);
      $finish;
    end
  end

  // design under test
  fault_t [NumFaultSources-1:0] fault_in;
  logic [PtpW-1:0] ptp_now;
  logic [NumFaultClasses-1:0] fault_ack;
  logic [NumFaultClasses-1:0] fault_line;
  logic rec_valid;
  logic rec_ready;
  fault_rec_t rec;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t safety_fault;

  tsn_safety #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fault_in      (fault_in),
      .ptp_now       (ptp_now),
      .fault_ack     (fault_ack),
      .fault_line    (fault_line),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec           (rec),
      .wdg_service   (1'b0),
      .tbl_req       (tbl_req),
      .tbl_rsp       (tbl_rsp),
      .fault_out     (safety_fault),
      .fail_safe     (),
      .fail_safe_mark(),
      .fail_safe_drop(1'b0),
      .deq_fire      (1'b0),
      .deq_queue     ('0),
      .deq_rsp_valid (1'b0),
      .deq_ts        ('0),
      .deq_ts_valid  (1'b0),
      .rx_valid      (1'b0),
      .rx_port       ('0),
      .rx_length     ('0),
      .rx_drop       (DropNone),
      .tx_frames     ('0),
      .tx_bytes      ('0),
      .tx_underrun   ('0),
      .late_drop     ('0),
      .stats_tbl_req ('0),
      .stats_tbl_rsp (),
      .scrub_req     (),
      .scrub_rsp     ('0)
  );

  // events sent, by index
  typedef struct {
    int source;
    int sent;
    fault_class_e fault_class;
    logic [PtpW-1:0] time_stamp;
    int written;
    int delivered;
  } sent_t;

  sent_t sent[logic [15:0]];
  logic [15:0] serial;
  int shared_in_window;

  // the unit of a record; source 15 reports for the gate unit
  function automatic unit_e source_unit(input int source);
    return (source == SourceGateUpper) ? UnitGate : unit_e'(source);
  endfunction

  task automatic send(input int source, input fault_class_e fault_class);
    fault_in[source].valid = 1'b1;
    fault_in[source].fault_class = fault_class;
    fault_in[source].unit = source_unit(source);
    fault_in[source].index = serial;
    sent[serial] = '{source, cyc, fault_class, ptp_now, -1, 0};
    serial++;
    if (source != SourceGateUpper) shared_in_window++;
  endtask

  task automatic step(input int n = 1);
    repeat (n) begin
      @(negedge clk);
      fault_in = '0;
      ptp_now  = ptp_now + PtpW'(64'h1_0000_0753);
    end
  endtask

  // class lines follow the events of the previous cycle, because every acknowledge is held
  logic [NumFaultClasses-1:0] line_expect;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_expect <= '0;
    end else begin
      logic [NumFaultClasses-1:0] classes;
      check(fault_line == line_expect, $sformatf(
            "class lines %b, events of the last cycle %b", fault_line, line_expect));
      classes = '0;
      for (int source = 0; source < NumFaultSources; source++) begin
        if (fault_in[source].valid) classes[fault_in[source].fault_class] = 1'b1;
      end
      line_expect <= classes;
      check(!safety_fault.valid, "no event of the safety unit itself");
    end
  end

  // writes into the record fifo, each checked against its event
  int write_bound;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < 2; port++) begin
        if (u_dut.u_record.wr_valid[port]) begin
          fault_rec_t written;
          logic [15:0] index;
          written = u_dut.u_record.wr_rec[port];
          index   = written.index;
          if (!sent.exists(index)) begin
            check(0, $sformatf("write of index %h that was never sent", index));
          end else if (sent[index].written >= 0) begin
            check(0, $sformatf("index %h written twice", index));
          end else begin
            sent[index].written = cyc;
            check(cyc - sent[index].sent >= FirstWrite && cyc - sent[index].sent <= write_bound,
                  $sformatf(
                  "index %h of source %0d written %0d cycles after its event, bound %0d",
                  index,
                  sent[index].source,
                  cyc - sent[index].sent,
                  write_bound
                  ));
            if (sent[index].source == SourceGateUpper) begin
              check(cyc - sent[index].sent == DirectDelay, $sformatf(
                    "source 15 index %h written %0d cycles after its event",
                    index,
                    cyc - sent[index].sent
                    ));
            end
          end
        end
      end
    end
  end

  // records read by the island, in the order of each source
  fault_rec_t records[$];

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) records.push_back(rec);
  end

  // table port of the safety unit
  task automatic status(output int count, output bit flag, output int level);
    @(negedge clk);
    tbl_req = '0;
    tbl_req.valid = 1'b1;
    @(negedge clk);
    tbl_req = '0;
    check(tbl_rsp.valid && !tbl_rsp.error, "status read answered");
    count = int'(tbl_rsp.rdata[15:0]);
    flag  = tbl_rsp.rdata[16];
    level = int'(tbl_rsp.rdata[38:32]);
  endtask

  task automatic clear_status();
    @(negedge clk);
    tbl_req = '0;
    tbl_req.valid = 1'b1;
    tbl_req.write = 1'b1;
    @(negedge clk);
    tbl_req = '0;
  endtask

  // every event sent since the last call, against what the island read
  task automatic check_records(input string what, input int expect_lost);
    int count;
    bit flag;
    int level;
    int delivered;
    int last_sent[NumFaultSources];
    bit cut[NumFaultSources];

    status(count, flag, level);
    check(count == expect_lost && flag == (expect_lost != 0), $sformatf(
          "%s: overflow count %0d flag %0d, expected %0d", what, count, flag, expect_lost));

    foreach (last_sent[source]) last_sent[source] = -1;
    foreach (records[i]) begin
      logic [15:0] index;
      index = records[i].index;
      if (!sent.exists(index)) begin
        check(0, $sformatf("%s: record of index %h that was never sent", what, index));
        continue;
      end
      sent[index].delivered++;
      check(records[i].unit == source_unit(sent[index].source
            ) && records[i].fault_class == sent[index].fault_class &&
                records[i].time_stamp == sent[index].time_stamp,
            $sformatf(
            "%s: record %p of source %0d sent in cycle %0d",
            what,
            records[i],
            sent[index].source,
            sent[index].sent
            ));
      check(sent[index].delivered == 1, $sformatf(
            "%s: index %h read %0d times", what, index, sent[index].delivered));
      check(int'(index) > last_sent[sent[index].source], $sformatf(
            "%s: index %h of source %0d read out of order", what, index, sent[index].source));
      last_sent[sent[index].source] = int'(index);
    end

    // a lost event is never followed by a recorded one of its source
    delivered = 0;
    cut = '{default: 0};
    foreach (sent[index]) begin
      if (sent[index].delivered == 0) begin
        cut[sent[index].source] = 1'b1;
      end else begin
        delivered++;
        check(!cut[sent[index].source], $sformatf(
              "%s: index %h of source %0d recorded after a lost event of its source",
              what,
              index,
              sent[index].source
              ));
      end
    end
    check(delivered == sent.num() - expect_lost, $sformatf(
          "%s: %0d of %0d events recorded, %0d expected lost",
          what,
          delivered,
          sent.num(),
          expect_lost
          ));
    records.delete();
    sent.delete();
    shared_in_window = 0;
  endtask

  initial begin
    int count;
    bit flag;
    int level;
    int total;

    rst_n = 1'b0;
    fault_in = '0;
    ptp_now = PtpW'(64'h0000_1234_0000_0000);
    fault_ack = '1;
    rec_ready = 1'b1;
    tbl_req = '0;
    serial = '0;
    write_bound = 1 + InternalBudget;
    foreach (Budget[source]) begin
      if (source != SourceGateUpper) write_bound += Budget[source];
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    step(10);

    // one source twice in consecutive cycles, every other source in the same cycles
    for (int cycle = 0; cycle < 2; cycle++) begin
      for (int source = 0; source < NumFaultSources; source++) begin
        send(source, fault_class_e'((source + cycle) % NumFaultClasses));
      end
      step();
    end
    step(Window);
    check_records("two events of every source", 0);

    // stream identification twice in a row while the sources around it report once
    for (int cycle = 0; cycle < 2; cycle++) begin
      send(UnitStreamId, FaultCorrected);
      if (cycle == 0) begin
        send(UnitArb, FaultCorrected);
        send(UnitPsfp, FaultStream);
      end else begin
        send(UnitCsr, FaultUncorrectable);
        send(UnitFwd, FaultTiming);
      end
      step();
    end
    step(Window);
    check_records("two lookups in a row", 0);

    // every source at its whole budget from the same cycle, source 15 in the first cycles
    for (int cycle = 0; cycle < Budget[UnitGate]; cycle++) begin
      for (int source = 0; source < NumFaultSources; source++) begin
        if (source == SourceGateUpper ? cycle < 4 : cycle < Budget[source]) begin
          send(source, (cycle % 3 == 0) ? FaultUncorrectable : FaultCorrected);
        end
      end
      step();
    end
    step(2 * Window);
    check_records("bursts at every source at once", 0);

    // the same bursts with the island not reading: the fifo keeps what fits
    rec_ready = 1'b0;
    total = 0;
    for (int cycle = 0; cycle < Budget[UnitGate]; cycle++) begin
      for (int source = 0; source < NumFaultSources; source++) begin
        if (source != SourceGateUpper && cycle < Budget[source]) begin
          send(source, FaultCorrected);
          total++;
        end
      end
      step();
    end
    step(Window);
    status(count, flag, level);
    check(level == RamCapacity, $sformatf("level %0d with the fifo full", level));
    rec_ready = 1'b1;
    step(4 * RecordCapacity);
    check(records.size() == RecordCapacity, $sformatf(
          "%0d records read after a full fifo", records.size()));
    check_records("record fifo full", total - RecordCapacity);
    clear_status();
    status(count, flag, level);
    check(count == 0 && !flag && level == 0, $sformatf(
          "status after the clear: count %0d flag %0d level %0d", count, flag, level));

    // one source sending in consecutive cycles after the clear, while the others stay quiet
    for (int cycle = 0; cycle < Budget[UnitBufmgr]; cycle++) begin
      send(UnitBufmgr, FaultCorrected);
      send(SourceGateUpper, FaultCorrected);
      step();
    end
    step(Window);
    check_records("one source alone", 0);

    if (errors == 0 && checks > 0) $display("PASS tb_safety: %0d checks", checks);
    else $display("FAIL tb_safety: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
