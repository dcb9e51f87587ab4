module tb_counter;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgFull;
  localparam int NP = num_ports(Cfg);
  localparam int WatchdogCycles = 400_000;

  // values of the specification
  localparam int StatsKinds = 16;
  localparam int StatsUsedKinds = 13;
  localparam int StatsWords = NP * StatsKinds;
  localparam int StatsFaultBase = 'h0400;
  localparam int MaxLength = 2047;
  // a read holds the events given up to six cycles before its answer
  localparam int ReadAge = 6;
  localparam int History = 64;
  localparam int IncUpsetIndex = 6 * StatsKinds + 10;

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

  // statistics under test
  logic rx_valid;
  logic [PortW-1:0] rx_port;
  logic [FrameLenW-1:0] rx_length;
  drop_e rx_drop;
  logic tx_valid;
  logic [PortW-1:0] tx_port;
  logic [FrameLenW-1:0] tx_length;
  logic [NP-1:0] tx_underrun;
  logic [3:0][NP-1:0] late_drop;
  tbl_req_t stats_req;
  tbl_rsp_t stats_rsp;
  fault_t stats_fault;

  tsn_stats #(
      .NumPorts(NP)
  ) u_stats (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_valid   (rx_valid),
      .rx_port    (rx_port),
      .rx_length  (rx_length),
      .rx_drop    (rx_drop),
      .tx_valid   (tx_valid),
      .tx_port    (tx_port),
      .tx_length  (tx_length),
      .tx_underrun(tx_underrun),
      .late_drop  (late_drop),
      .tbl_req    (stats_req),
      .tbl_rsp    (stats_rsp),
      .fault      (stats_fault)
  );

  // model of the statistics, with the recent past of every counter
  longint stats_model[StatsWords];
  longint stats_past[History][StatsWords];
  logic [NP-1:0] underrun_prev;

  function automatic int stats_drop_kind(input drop_e drop);
    case (drop)
      DropRxError: return 4;
      DropLength: return 5;
      DropFilter: return 6;
      default: return 7;
    endcase
  endfunction

  // the events of one cycle, given at the falling edge and counted by the model at once
  task automatic stats_count();
    if (rx_valid) begin
      stats_model[rx_port*StatsKinds+0]++;
      stats_model[rx_port*StatsKinds+1] += rx_length;
      if (rx_drop != DropNone) stats_model[rx_port*StatsKinds+stats_drop_kind(rx_drop)]++;
    end
    if (tx_valid) begin
      stats_model[tx_port*StatsKinds+2]++;
      stats_model[tx_port*StatsKinds+3] += tx_length;
    end
    for (int p = 0; p < NP; p++) begin
      if (tx_underrun[p] && !underrun_prev[p]) stats_model[p*StatsKinds+8]++;
      for (int late = 0; late < 4; late++)
      if (late_drop[late][p]) stats_model[p*StatsKinds+9+late]++;
    end
    underrun_prev = tx_underrun;
    stats_past[cycle%History] = stats_model;
  endtask

  function automatic longint wrap48(input longint value);
    return value & 64'hFFFF_FFFF_FFFF;
  endfunction

  // faults, counted by index
  int stats_faults[int];

  always @(negedge clk) begin
    if (rst_n && stats_fault.valid) begin
      if (stats_fault.unit != UnitSafety || stats_fault.fault_class != FaultUncorrectable)
        fail($sformatf(
             "statistics fault of unit %0d class %0d", stats_fault.unit, stats_fault.fault_class));
      stats_faults[int'(stats_fault.index)]++;
    end
  end

  // event modes
  typedef enum int {
    Idle,
    Random,
    Peak,
    HalfRate
  } mode_e;
  mode_e stats_mode;
  int half_rate_port;

  task automatic stats_idle();
    rx_valid = 1'b0;
    rx_port = '0;
    rx_length = '0;
    rx_drop = DropNone;
    tx_valid = 1'b0;
    tx_port = '0;
    tx_length = '0;
    tx_underrun = '0;
    late_drop = '0;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      case (stats_mode)
        Random: begin
          rx_valid = $urandom_range(0, 3) != 0;
          rx_port = PortW'($urandom_range(0, NP - 1));
          rx_length = FrameLenW'($urandom_range(0, MaxLength));
          rx_drop = drop_e'($urandom_range(0, 6));
          tx_valid = $urandom_range(0, 3) != 0;
          tx_port = PortW'($urandom_range(0, NP - 1));
          tx_length = FrameLenW'($urandom_range(0, MaxLength));
          tx_underrun = NP'($urandom());
          late_drop = {NP'($urandom()), NP'($urandom()), NP'($urandom()), NP'($urandom())};
        end
        // every counter of port 0 at the most its source can give
        Peak: begin
          rx_valid = 1'b1;
          rx_port = '0;
          rx_length = FrameLenW'(MaxLength);
          rx_drop = DropRxError;
          tx_valid = 1'b1;
          tx_port = '0;
          tx_length = FrameLenW'(MaxLength);
          tx_underrun = NP'(!tx_underrun[0]);
          late_drop = {4{NP'(1)}};
        end
        // admission drops of one port at one per two cycles
        HalfRate: begin
          stats_idle();
          late_drop[1] = NP'(cycle % 2) << half_rate_port;
        end
        default: stats_idle();
      endcase
      stats_count();
    end
  end

  // table access; the answer cycle is returned with the response
  task automatic stats_access(input bit write, input int index, input logic [127:0] wdata,
                              output tbl_rsp_t rsp, output int answer);
    int waited = 0;
    @(negedge clk);
    stats_req = '0;
    stats_req.valid = 1'b1;
    stats_req.write = write;
    stats_req.index = 16'(index);
    stats_req.wdata = wdata;
    @(negedge clk);
    stats_req = '0;
    while (!stats_rsp.valid && waited < 1024) begin
      @(negedge clk);
      waited++;
    end
    rsp = stats_rsp;
    answer = cycle;
    if (!rsp.valid) fail($sformatf("no answer to a statistics access of index %0d", index));
  endtask

  task automatic stats_write(input int index, input longint value, input logic [1:0] inject);
    tbl_rsp_t rsp;
    int answer;
    stats_access(1'b1, index, {inject, 78'd0, 48'(value)}, rsp, answer);
    if (rsp.error) fail($sformatf("write of statistics index %0d answered with an error", index));
  endtask

  // a read, against the model at the age of the answer
  task automatic stats_check(input int index, input string what);
    tbl_rsp_t rsp;
    int answer;
    longint want;
    stats_access(1'b0, index, '0, rsp, answer);
    want = wrap48(stats_past[(answer-ReadAge)%History][index]);
    if (rsp.error || longint'(rsp.rdata[47:0]) != want || rsp.rdata[127:48] != '0)
      fail($sformatf(
           "%s: index %0d reads %0d (error %0d), model %0d",
           what,
           index,
           rsp.rdata[47:0],
           rsp.error,
           want
           ));
  endtask

  task automatic stats_expect_error(input int index, input string what);
    tbl_rsp_t rsp;
    int answer;
    stats_access(1'b0, index, '0, rsp, answer);
    if (!rsp.error) fail($sformatf("%s: index %0d read without an error", what, index));
  endtask

  task automatic step(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // one fault of an index within a visit interval, then none for three more
  task automatic stats_expect_fault(input int index, input string what);
    step(StatsWords + 8);
    if (!stats_faults.exists(StatsFaultBase + index) || stats_faults[StatsFaultBase+index] != 1)
      fail($sformatf(
           "%s: %0d reports of index 0x%04h",
           what,
           stats_faults.exists(
               StatsFaultBase + index
           ) ? stats_faults[StatsFaultBase+index] : 0,
           StatsFaultBase + index
           ));
    step(3 * StatsWords);
    if (stats_faults.size() != 1 || stats_faults[StatsFaultBase+index] != 1)
      fail($sformatf(
           "%s: %0d indexes reported, %0d reports of 0x%04h",
           what,
           stats_faults.size(),
           stats_faults[StatsFaultBase+index],
           StatsFaultBase + index
           ));
    stats_faults.delete();
  endtask

  task automatic stats_check_all(input string what);
    for (int p = 0; p < NP; p++)
      for (int k = 0; k < StatsUsedKinds; k++) stats_check(p * StatsKinds + k, what);
  endtask

  task automatic test_stats();
    int index;
    tbl_rsp_t rsp;
    int answer;

    // zero after reset, and errors outside the table
    stats_check_all("after reset");
    stats_access(1'b0, StatsUsedKinds, '0, rsp, answer);
    if (!rsp.error) fail("kind 13 read without an error");
    stats_access(1'b0, NP * StatsKinds, '0, rsp, answer);
    if (!rsp.error) fail("port 13 read without an error");

    // reads under continuous events of every source
    stats_mode = Random;
    for (int i = 0; i < 400; i++) begin
      index = $urandom_range(0, NP - 1) * StatsKinds + $urandom_range(0, StatsUsedKinds - 1);
      stats_check(index, "read under random events");
    end
    stats_mode = Idle;
    step(8);
    stats_check_all("after random events");

    // every counter of port 0 at its peak for five visit intervals; an increment register that
    // overflows fails its assertion
    for (int k = 0; k < StatsUsedKinds; k++) stats_write(k, 0, 2'b00);
    step(8);
    for (int k = 0; k < StatsUsedKinds; k++) stats_model[k] = 0;
    stats_mode = Peak;
    step(5 * StatsWords);
    for (int k = 0; k < StatsUsedKinds; k++) stats_check(k, "read at the peak rate");
    stats_mode = Idle;
    step(8);
    for (int k = 0; k < StatsUsedKinds; k++) stats_check(k, "after the peak rate");

    // admission drops at one per two cycles for 5,000 cycles
    half_rate_port = 3;
    stats_write(3 * StatsKinds + 10, 0, 2'b00);
    step(8);
    stats_model[3*StatsKinds+10] = 0;
    stats_mode = HalfRate;
    step(5000);
    stats_mode = Idle;
    step(8);
    stats_check(3 * StatsKinds + 10, "after 2,500 drops at one per two cycles");
    if (stats_model[3*StatsKinds+10] != 2500)
      fail($sformatf("the model counted %0d drops", stats_model[3*StatsKinds+10]));

    // an upset in a counter word: one report, errors until the counter is written
    stats_faults.delete();
    stats_mode = Random;
    index = 5 * StatsKinds + 1;
    u_stats.u_counters.u_ram.flip_stored_bit(index, 17);
    stats_expect_fault(index, "counter word upset");
    stats_expect_error(index, "counter word upset");
    stats_expect_error(index, "counter word upset, a second read");
    stats_check(5 * StatsKinds + 0, "the neighbour of an upset word");
    stats_mode = Idle;
    step(8);
    stats_write(index, 1000, 2'b00);
    stats_model[index] = 1000;
    stats_check(index, "an upset word written again");
    if (stats_faults.size() != 0) fail("reports after the upset word was written");

    // an upset in an increment register, planted while it holds a count
    stats_mode = HalfRate;
    half_rate_port = 6;
    index = IncUpsetIndex;
    step(StatsWords / 2);
    u_stats.u_counters.g_word[IncUpsetIndex].g_lane[0].u_inc.flip_bit(2);
    stats_expect_fault(index, "increment register upset");
    stats_expect_error(index, "increment register upset");
    stats_mode = Idle;
    step(8);
    stats_write(index, 0, 2'b00);
    step(8);
    stats_model[index] = 0;
    stats_check(index, "a counter written after an increment upset");

    // an upset in the poison bit of an idle counter is reported as well
    index = 9 * StatsKinds + 12;
    u_stats.u_counters.u_ram.flip_stored_bit(index, 49);
    stats_expect_fault(index, "poison bit upset");
    stats_expect_error(index, "poison bit upset");
    stats_write(index, 5, 2'b00);
    step(8);
    stats_model[index] = 5;
    stats_check(index, "a counter written after a poison upset");

    // injection on write: a single flip is found, a double flip is not
    index = 2 * StatsKinds + 3;
    stats_write(index, 1000, 2'b01);
    stats_expect_fault(index, "single flip injected on write");
    stats_expect_error(index, "single flip injected on write");
    stats_write(index, 1000, 2'b10);
    step(2 * StatsWords);
    stats_model[index] = 1000 ^ 3;
    stats_check(index, "double flip injected on write");
    if (stats_faults.size() != 0) fail("a double flip was reported");
    stats_write(index, 0, 2'b00);
    stats_model[index] = 0;

    step(8);
    stats_check_all("at the end");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    stats_mode = Idle;
    stats_req = '0;
    stats_idle();
    underrun_prev = '0;
    foreach (stats_model[i]) stats_model[i] = 0;
    foreach (stats_past[i, j]) stats_past[i][j] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_stats();

    if (errors == 0) $display("PASS tb_counter");
    else $display("FAIL tb_counter: %0d errors", errors);
    $finish;
  end

endmodule
