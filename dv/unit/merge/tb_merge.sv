module tb_merge;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgFull;
  localparam int NL = line_ports(Cfg);
  localparam int NumCounters = 7;
  localparam int WatchdogCycles = 200_000;

  // values of the specification
  localparam int TablePortSelects = 3;
  localparam int VerifyTimeReset = 10;
  localparam int VerifyTimeMax = 128;
  localparam int CounterFaultBase = 'h0100;

  int errors;
  int cycle;

  task automatic fail(input string msg);
    $display("FAIL %s at cycle %0d", msg, cycle);
    errors++;
    if (errors > 20) $finish;
  endtask

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #938 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // design under test
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  mm_cfg_t [NL-1:0] mm_cfg;
  logic [NL-1:0][7:0] class_preempt;
  verify_state_e [NL-1:0] mm_state;
  logic [NL-1:0] mm_active;
  mm_events_t [NL-1:0] mm_events;
  fault_t fault;

  tsn_mm_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req),
      .tbl_rsp      (tbl_rsp),
      .mm_cfg       (mm_cfg),
      .class_preempt(class_preempt),
      .mm_state     (mm_state),
      .mm_active    (mm_active),
      .mm_events    (mm_events),
      .fault        (fault)
  );

  // faults seen on the output
  fault_t faults[$];

  always @(posedge clk) begin
    if (rst_n && fault.valid) faults.push_back(fault);
  end

  // reference model of the entries
  typedef struct {
    bit preempt_enable;
    bit verify_disable;
    int verify_time;
    int add_frag_size;
    bit [7:0] classes;
  } config_t;

  config_t model_cfg[NL];
  longint unsigned model_count[NL][NumCounters];

  function automatic logic [127:0] config_entry(input config_t c);
    logic [127:0] e;
    e = '0;
    e[0] = c.preempt_enable;
    e[1] = c.verify_disable;
    e[15:8] = 8'(c.verify_time);
    e[17:16] = 2'(c.add_frag_size);
    e[31:24] = c.classes;
    return e;
  endfunction

  function automatic config_t random_config();
    config_t c;
    c.preempt_enable = 1'($urandom);
    c.verify_disable = 1'($urandom);
    c.verify_time = 1 + int'($urandom_range(VerifyTimeMax - 1));
    c.add_frag_size = int'($urandom_range(3));
    c.classes = 8'($urandom);
    return c;
  endfunction

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // one request, its response in the next cycle
  task automatic access(input bit write, input int table_sel, input int index,
                        input logic [127:0] wdata, output bit error,
                        output logic [127:0] rdata);
    @(negedge clk);
    tbl_req = '0;
    tbl_req.valid = 1'b1;
    tbl_req.write = write;
    tbl_req.table_sel = 4'(table_sel);
    tbl_req.index = 16'(index);
    tbl_req.wdata = wdata;
    @(negedge clk);
    tbl_req = '0;
    if (!tbl_rsp.valid) fail($sformatf("no response to select %0d index %0d", table_sel, index));
    error = tbl_rsp.error;
    rdata = tbl_rsp.rdata;
  endtask

  task automatic expect_ok(input bit write, input int table_sel, input int index,
                           input logic [127:0] wdata, output logic [127:0] rdata);
    bit error;
    access(write, table_sel, index, wdata, error, rdata);
    if (error) fail($sformatf("error response to select %0d index %0d write %0d", table_sel, index,
                              write));
  endtask

  task automatic expect_error(input bit write, input int table_sel, input int index,
                              input logic [127:0] wdata, input string what);
    bit error;
    logic [127:0] rdata;
    access(write, table_sel, index, wdata, error, rdata);
    if (!error) fail($sformatf("no error response to %s", what));
    if (rdata != '0) fail($sformatf("read data with the error response to %s", what));
  endtask

  task automatic check_config(input int port, input string when);
    logic [127:0] rdata;
    expect_ok(0, 0, port, '0, rdata);
    if (rdata != config_entry(model_cfg[port]))
      fail($sformatf("port %0d configuration %h, expected %h %s", port, rdata[31:0],
                     config_entry(model_cfg[port]) [31:0], when));
    if (mm_cfg[port].preempt_enable != model_cfg[port].preempt_enable ||
        mm_cfg[port].verify_disable != model_cfg[port].verify_disable ||
        int'(mm_cfg[port].verify_time) != model_cfg[port].verify_time ||
        int'(mm_cfg[port].add_frag_size) != model_cfg[port].add_frag_size ||
        class_preempt[port] != model_cfg[port].classes)
      fail($sformatf("port %0d configuration outputs differ from the entry %s", port, when));
  endtask

  task automatic check_counters(input int port);
    logic [127:0] rx;
    logic [127:0] tx;
    expect_ok(0, 1, port, '0, rx);
    expect_ok(0, 2, port, '0, tx);
    for (int c = 0; c < 4; c++)
      if (rx[32*c+:32] != 32'(model_count[port][c]))
        fail($sformatf("port %0d receive counter %0d is %0d, expected %0d", port, c, rx[32*c+:32],
                       32'(model_count[port][c])));
    for (int c = 4; c < NumCounters; c++)
      if (tx[32*(c-4)+:32] != 32'(model_count[port][c]))
        fail($sformatf("port %0d transmit counter %0d is %0d, expected %0d", port, c,
                       tx[32*(c-4)+:32], 32'(model_count[port][c])));
    if (tx[98:96] != 3'(mm_state[port]) || tx[99] != mm_active[port] || tx[127:100] != '0)
      fail($sformatf("port %0d status bits %h", port, tx[127:96]));
  endtask

  // one event pulse per set bit of kinds (counter order), one cycle
  task automatic pulse(input int port, input bit [NumCounters-1:0] kinds);
    @(negedge clk);
    mm_events[port].assembly_error = kinds[0];
    mm_events[port].smd_error = kinds[1];
    mm_events[port].reassembled = kinds[2];
    mm_events[port].fragment_received = kinds[3];
    mm_events[port].fragment_sent = kinds[4];
    mm_events[port].hold_rise = kinds[5];
    mm_events[port].abandoned = kinds[6];
    for (int c = 0; c < NumCounters; c++) model_count[port][c] += kinds[c];
    @(negedge clk);
    mm_events[port] = '0;
  endtask

  task automatic expect_fault(input fault_class_e fault_class, input int index, input string what);
    step(4);
    if (faults.size() != 1) begin
      fail($sformatf("%0d faults for %s, expected one", faults.size(), what));
    end else if (faults[0].unit != UnitMerge || faults[0].fault_class != fault_class ||
                 int'(faults[0].index) != index) begin
      fail($sformatf("fault unit %0d class %0d index %h for %s, expected unit %0d class %0d index %h",
                     faults[0].unit, faults[0].fault_class, faults[0].index, what, UnitMerge,
                     fault_class, index));
    end
    faults.delete();
  endtask

  // a counter set to a value with good or bad parity, by a force released at once; no event may
  // arrive meanwhile
  logic [NL-1:0][NumCounters-1:0][31:0] count_force;
  logic [NL-1:0][NumCounters-1:0] parity_force;

  task automatic set_counter(input int port, input int c, input logic [31:0] value,
                             input bit good_parity);
    @(negedge clk);
    count_force = u_dut.count_q;
    parity_force = u_dut.parity_q;
    count_force[port][c] = value;
    parity_force[port][c] = good_parity ? ^value : !(^value);
    force u_dut.count_q = count_force;
    force u_dut.parity_q = parity_force;
    @(negedge clk);
    release u_dut.count_q;
    release u_dut.parity_q;
    model_count[port][c] = value;
  endtask

  initial begin
    logic [127:0] rdata;
    config_t c;
    errors = 0;
    cycle = 0;
    tbl_req = '0;
    mm_events = '0;
    mm_active = '0;
    for (int p = 0; p < NL; p++) mm_state[p] = MmVerifyInitial;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(3);

    // reset values
    for (int p = 0; p < NL; p++) begin
      model_cfg[p] = '{0, 0, VerifyTimeReset, 0, 8'h00};
      for (int k = 0; k < NumCounters; k++) model_count[p][k] = 0;
      check_config(p, "after reset");
      check_counters(p);
    end

    // configuration written and read back, outputs two cycles after the request
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NL; p++) begin
        model_cfg[p] = random_config();
        expect_ok(1, 0, p, config_entry(model_cfg[p]), rdata);
        check_config(p, "after a write");
      end
    end
    model_cfg[0].verify_time = 1;
    expect_ok(1, 0, 0, config_entry(model_cfg[0]), rdata);
    model_cfg[1].verify_time = VerifyTimeMax;
    expect_ok(1, 0, 1, config_entry(model_cfg[1]), rdata);
    check_config(0, "with verify time 1");
    check_config(1, "with verify time 128");

    // refused requests change nothing
    c = model_cfg[2];
    c.verify_time = 0;
    expect_error(1, 0, 2, config_entry(c), "verify time 0");
    c.verify_time = VerifyTimeMax + 1;
    expect_error(1, 0, 2, config_entry(c), "verify time 129");
    expect_error(1, 0, NL, config_entry(random_config()), "a write above the last port");
    expect_error(0, 0, NL, '0, "a read above the last port");
    expect_error(0, 1, NL, '0, "a counter read above the last port");
    expect_error(1, 1, 2, '0, "a write of the receive counters");
    expect_error(1, 2, 2, '0, "a write of the transmit counters");
    for (int s = TablePortSelects; s < 16; s++) expect_error(0, s, 0, '0, "an unknown select");
    check_config(2, "after refused writes");
    check_counters(2);

    // counters and status
    for (int k = 0; k < 400; k++) begin
      int p = int'($urandom_range(NL - 1));
      pulse(p, NumCounters'($urandom));
      if (k % 50 == 0) begin
        mm_state[p] = verify_state_e'($urandom_range(4));
        mm_active[p] = 1'($urandom);
        step(1);
      end
    end
    step(3);
    for (int p = 0; p < NL; p++) check_counters(p);
    if (faults.size() != 0) fail($sformatf("%0d faults without an error", faults.size()));

    // wrap
    set_counter(3, 5, 32'hFFFF_FFFF, 1);
    pulse(3, 7'b010_0000);
    step(3);
    check_counters(3);
    if (faults.size() != 0) fail("a counter wrap raised a fault");

    // injected configuration errors
    model_cfg[4] = random_config();
    expect_ok(1, 0, 4, config_entry(model_cfg[4]) | {2'b01, 126'd0}, rdata);
    expect_fault(FaultCorrected, 4, "a single error in port 4");
    check_config(4, "after a corrected error");
    step(10);
    if (faults.size() != 0) fail("a corrected entry reported again");
    model_cfg[5] = random_config();
    expect_ok(1, 0, 5, config_entry(model_cfg[5]) | {2'b10, 126'd0}, rdata);
    expect_fault(FaultUncorrectable, 5, "a double error in port 5");
    step(20);
    if (faults.size() != 0) fail("a double error reported twice");
    expect_ok(1, 0, 5, config_entry(model_cfg[5]), rdata);
    step(4);
    if (faults.size() != 0) fail("a rewritten entry still reports");
    check_config(5, "after the double error was written over");

    // counter parity, found by an update and by a read
    set_counter(6, 2, 32'd1234, 0);
    pulse(6, 7'b000_0100);
    expect_fault(FaultUncorrectable, CounterFaultBase + 6 * 8 + 2, "a parity error on an update");
    set_counter(7, 4, 32'd77, 0);
    expect_error(0, 2, 7, '0, "a read of a bad counter");
    expect_fault(FaultUncorrectable, CounterFaultBase + 7 * 8 + 4, "a parity error on a read");
    set_counter(7, 4, 32'd77, 1);
    check_counters(7);

    if (errors == 0) $display("PASS tb_merge");
    else $display("FAIL tb_merge: %0d errors", errors);
    $finish;
  end

endmodule
