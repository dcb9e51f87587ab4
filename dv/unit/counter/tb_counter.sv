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
  localparam int NL = line_ports(Cfg);
  localparam int RxLanes = 6;
  localparam int RxFaultBase = 'h0100;
  localparam int TxLanes = 3;
  localparam int TxFaultBase = 'h0400;
  // the transmit counters take their events without an input register
  localparam int TxReadAge = 5;
  localparam int RxUpsetPort = 4;
  localparam int TxUpsetPort = 7;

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
  logic [NP-1:0][1:0] tx_frames;
  logic [NP-1:0][FrameLenW:0] tx_bytes;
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
      .tx_frames  (tx_frames),
      .tx_bytes   (tx_bytes),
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
    for (int p = 0; p < NP; p++) begin
      stats_model[p*StatsKinds+2] += tx_frames[p];
      stats_model[p*StatsKinds+3] += tx_bytes[p];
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
    tx_frames = '0;
    tx_bytes = '0;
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
          for (int p = 0; p < NP; p++) begin
            tx_frames[p] = 2'($urandom_range(0, 2));
            tx_bytes[p] = '0;
            for (int m = 0; m < tx_frames[p]; m++) tx_bytes[p] += (FrameLenW + 1)'($urandom_range(0, MaxLength));
          end
          tx_underrun = NP'($urandom());
          late_drop = {NP'($urandom()), NP'($urandom()), NP'($urandom()), NP'($urandom())};
        end
        // every counter of port 0 at the most its source can give
        Peak: begin
          rx_valid = 1'b1;
          rx_port = '0;
          rx_length = FrameLenW'(MaxLength);
          rx_drop = DropRxError;
          tx_frames = '0;
          tx_bytes = '0;
          tx_frames[0] = 2'd2;
          tx_bytes[0] = (FrameLenW + 1)'(2 * MaxLength);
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

  // A word is read three cycles before its write-back, and a bit flipped in between is written
  // over. Upsets are planted in the cycle after a write-back of the word, so that they stay.
  task automatic wait_written(input int counters, input int word);
    bit written;
    do begin
      @(negedge clk);
      case (counters)
        0: written = u_stats.u_counters.u_ram.we && int'(u_stats.u_counters.u_ram.waddr) == word;
        1: written = u_rx.u_counters.u_ram.we && int'(u_rx.u_counters.u_ram.waddr) == word;
        default: written = u_tx.u_counters.u_ram.we && int'(u_tx.u_counters.u_ram.waddr) == word;
      endcase
    end while (!written);
    @(negedge clk);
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


  // receive counters under test
  logic upd_valid;
  logic [PortW-1:0] upd_port;
  drop_e upd_drop;
  logic [FrameLenW-1:0] upd_length;
  logic [NL-1:0][31:0] reset_counts;
  tbl_req_t rx_req;
  tbl_rsp_t rx_rsp;
  fault_t rx_fault;
  logic rx_fault_taken;
  bit rx_fault_hold;

  tsn_ingress_counters #(
      .Cfg(Cfg)
  ) u_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .upd_valid   (upd_valid),
      .upd_port    (upd_port),
      .upd_drop    (upd_drop),
      .upd_length  (upd_length),
      .reset_counts(reset_counts),
      .tbl_req     (rx_req),
      .tbl_rsp     (rx_rsp),
      .fault       (rx_fault),
      .fault_taken (rx_fault_taken)
  );

  assign rx_fault_taken = rx_fault.valid && !rx_fault_hold;

  // transmit counters under test
  logic [NP-1:0][1:0] started;
  logic [NP-1:0] underrun;
  logic drop_valid;
  logic [PortW-1:0] drop_port;
  tbl_req_t tx_req;
  tbl_rsp_t tx_rsp;
  fault_t tx_fault;
  logic tx_fault_taken;

  tsn_egress_counters #(
      .Cfg(Cfg)
  ) u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .started    (started),
      .underrun   (underrun),
      .drop_valid (drop_valid),
      .drop_port  (drop_port),
      .tbl_req    (tx_req),
      .tbl_rsp    (tx_rsp),
      .fault      (tx_fault),
      .fault_taken(tx_fault_taken)
  );

  assign tx_fault_taken = tx_fault.valid;

  // models of the receive and transmit counters, with their recent past
  longint rx_model[NP][RxLanes];
  longint rx_past[History][NP][RxLanes];
  longint tx_model[NP][TxLanes];
  longint tx_past[History][NP][TxLanes];
  int rx_faults[int];
  int tx_faults[int];

  function automatic int rx_lane(input drop_e drop);
    case (drop)
      DropNone: return 0;
      DropRxError: return 2;
      DropLength: return 3;
      DropFilter: return 4;
      default: return 5;
    endcase
  endfunction

  always @(negedge clk) begin
    if (rst_n && rx_fault_taken) begin
      if (rx_fault.unit != UnitArb || rx_fault.fault_class != FaultUncorrectable)
        fail($sformatf(
             "receive counter fault of unit %0d class %0d", rx_fault.unit, rx_fault.fault_class));
      rx_faults[int'(rx_fault.index)]++;
    end
    if (rst_n && tx_fault.valid) begin
      if (tx_fault.unit != UnitSched || tx_fault.fault_class != FaultUncorrectable)
        fail($sformatf(
             "transmit counter fault of unit %0d class %0d", tx_fault.unit, tx_fault.fault_class));
      tx_faults[int'(tx_fault.index)]++;
    end
  end

  mode_e rx_mode;
  mode_e tx_mode;
  drop_e peak_drop;

  task automatic port_idle();
    upd_valid = 1'b0;
    upd_port = '0;
    upd_drop = DropNone;
    upd_length = '0;
    started = '0;
    underrun = '0;
    drop_valid = 1'b0;
    drop_port = '0;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      upd_valid = 1'b0;
      case (rx_mode)
        Random: begin
          upd_valid  = $urandom_range(0, 3) != 0;
          upd_port   = PortW'($urandom_range(0, NP - 1));
          upd_drop   = drop_e'($urandom_range(0, 6));
          upd_length = FrameLenW'($urandom_range(0, MaxLength));
        end
        Peak: begin
          upd_valid  = 1'b1;
          upd_port   = '0;
          upd_drop   = peak_drop;
          upd_length = FrameLenW'(MaxLength);
        end
        default: ;
      endcase
      started = '0;
      underrun = '0;
      drop_valid = 1'b0;
      case (tx_mode)
        Random: begin
          for (int p = 0; p < NP; p++) started[p] = 2'($urandom());
          underrun   = NP'($urandom());
          drop_valid = $urandom_range(0, 1) != 0;
          drop_port  = PortW'($urandom_range(0, NP - 1));
        end
        Peak: begin
          started[0]  = 2'b11;
          underrun[0] = 1'b1;
          drop_valid  = 1'b1;
          drop_port   = '0;
        end
        // editor drops of one port at one per two cycles
        HalfRate: begin
          drop_valid = cycle % 2 == 0;
          drop_port  = PortW'(half_rate_port);
        end
        default: ;
      endcase

      if (upd_valid) begin
        rx_model[upd_port][rx_lane(upd_drop)]++;
        if (upd_drop == DropNone) rx_model[upd_port][1] += upd_length;
      end
      for (int p = 0; p < NP; p++) begin
        tx_model[p][0] += started[p][0] + started[p][1];
        tx_model[p][1] += underrun[p];
      end
      if (drop_valid) tx_model[drop_port][2]++;
      rx_past[cycle%History] = rx_model;
      tx_past[cycle%History] = tx_model;
    end
  end

  // table access of the receive (0) or transmit (1) counters
  task automatic port_access(input bit tx, input bit write, input int sel, input int index,
                             input logic [127:0] wdata, output tbl_rsp_t rsp, output int answer);
    tbl_req_t req;
    int waited = 0;
    req = '0;
    req.valid = 1'b1;
    req.write = write;
    req.table_sel = 4'(sel);
    req.index = 16'(index);
    req.wdata = wdata;
    @(negedge clk);
    if (tx) tx_req = req;
    else rx_req = req;
    @(negedge clk);
    rx_req = '0;
    tx_req = '0;
    do begin
      rsp = tx ? tx_rsp : rx_rsp;
      if (!rsp.valid) @(negedge clk);
      waited++;
    end while (!rsp.valid && waited < 1024);
    answer = cycle;
    if (!rsp.valid) fail($sformatf("no answer to a counter access of port %0d", index));
  endtask

  function automatic logic [127:0] rx_entry(input longint counts[RxLanes]);
    return {
      16'(counts[5]), 16'(counts[4]), 16'(counts[3]), 16'(counts[2]), 32'(counts[1]), 32'(counts[0])
    };
  endfunction

  function automatic logic [127:0] tx_entry(input longint counts[TxLanes]);
    return {32'd0, 32'(counts[2]), 32'(counts[1]), 32'(counts[0])};
  endfunction

  task automatic port_check(input bit tx, input int port, input string what);
    tbl_rsp_t rsp;
    int answer;
    logic [127:0] want;
    port_access(tx, 1'b0, 0, port, '0, rsp, answer);
    want = tx ? tx_entry(tx_past[(answer-TxReadAge)%History][port]) :
        rx_entry(rx_past[(answer-ReadAge)%History][port]);
    if (rsp.error || rsp.rdata != want)
      fail($sformatf(
           "%s: %s counters of port %0d read %h (error %0d), model %h",
           what,
           tx ? "transmit" : "receive",
           port,
           rsp.rdata,
           rsp.error,
           want
           ));
  endtask

  task automatic port_expect_error(input bit tx, input int port, input string what);
    tbl_rsp_t rsp;
    int answer;
    port_access(tx, 1'b0, 0, port, '0, rsp, answer);
    if (!rsp.error || rsp.rdata != '0)
      fail($sformatf("%s: port %0d read %h without an error", what, port, rsp.rdata));
  endtask

  // a write sets the receive counters and clears the transmit counters
  task automatic port_write(input bit tx, input int port, input logic [127:0] wdata);
    tbl_rsp_t rsp;
    int answer;
    port_access(tx, 1'b1, 0, port, wdata, rsp, answer);
    if (rsp.error) fail($sformatf("write of port %0d answered with an error", port));
    step(2);
    if (tx) begin
      for (int lane = 0; lane < TxLanes; lane++) tx_model[port][lane] = 0;
    end else begin
      rx_model[port][0] = longint'(wdata[31:0]);
      rx_model[port][1] = longint'(wdata[63:32]);
      for (int lane = 2; lane < RxLanes; lane++)
      rx_model[port][lane] = longint'(wdata[16*lane+32+:16]);
    end
  endtask

  task automatic port_check_all(input string what);
    for (int p = 0; p < NP; p++) begin
      port_check(1'b0, p, what);
      port_check(1'b1, p, what);
    end
  endtask

  task automatic port_expect_faults(input int rx_index, input int tx_index, input string what);
    step(4 * NP + 8);
    if (rx_index >= 0 && (rx_faults.size() != 1 || !rx_faults.exists(
            rx_index
        ) || rx_faults[rx_index] != 1))
      fail($sformatf(
           "%s: %0d receive counter indexes reported, expected one of 0x%04h",
           what,
           rx_faults.size(),
           rx_index
           ));
    if (tx_index >= 0 && (tx_faults.size() != 1 || !tx_faults.exists(
            tx_index
        ) || tx_faults[tx_index] != 1))
      fail($sformatf(
           "%s: %0d transmit counter indexes reported, expected one of 0x%04h",
           what,
           tx_faults.size(),
           tx_index
           ));
    if (rx_index < 0 && rx_faults.size() != 0) fail($sformatf("%s: receive counter faults", what));
    if (tx_index < 0 && tx_faults.size() != 0) fail($sformatf("%s: transmit counter faults", what));
    rx_faults.delete();
    tx_faults.delete();
  endtask

  task automatic test_ports();
    tbl_rsp_t rsp;
    int answer;
    logic [127:0] entry;

    port_check_all("after reset");
    port_access(1'b0, 1'b0, 0, NP, '0, rsp, answer);
    if (!rsp.error) fail("receive counters of port 13 read without an error");
    port_access(1'b1, 1'b0, 0, NP, '0, rsp, answer);
    if (!rsp.error) fail("transmit counters of port 13 read without an error");
    port_access(1'b1, 1'b0, 1, 0, '0, rsp, answer);
    if (!rsp.error) fail("transmit select 1 read without an error");

    // receive reset counts of the ports, answered in the next cycle
    for (int p = 0; p < NL; p++) reset_counts[p] = 32'($urandom());
    for (int p = 0; p < NL; p++) begin
      port_access(1'b0, 1'b0, 1, p, '0, rsp, answer);
      if (rsp.error || rsp.rdata != 128'(reset_counts[p]))
        fail($sformatf("receive reset counts of port %0d read %h", p, rsp.rdata));
    end
    port_access(1'b0, 1'b1, 1, 0, '0, rsp, answer);
    if (!rsp.error) fail("a write of the receive reset counts was accepted");

    // reads under continuous events
    rx_mode = Random;
    tx_mode = Random;
    for (int i = 0; i < 300; i++) begin
      port_check(1'b0, $urandom_range(0, NP - 1), "read under random events");
      port_check(1'b1, $urandom_range(0, NP - 1), "read under random events");
    end
    rx_mode = Idle;
    tx_mode = Idle;
    step(8);
    port_check_all("after random events");

    // port 0 at its peak for five visit intervals, each receive lane in turn
    port_write(1'b0, 0, '0);
    port_write(1'b1, 0, '0);
    tx_mode = Peak;
    for (int lane = 0; lane < RxLanes; lane++) begin
      peak_drop = lane == 0 ? DropNone : drop_e'(lane - 1);
      if (lane == 1) continue;
      rx_mode = Peak;
      step(5 * NP);
      port_check(1'b0, 0, "read at the peak rate");
      port_check(1'b1, 0, "read at the peak rate");
    end
    rx_mode = Idle;
    tx_mode = Idle;
    step(8);
    port_check(1'b0, 0, "after the peak rate");
    port_check(1'b1, 0, "after the peak rate");

    // editor drops at one per two cycles for 5,000 cycles
    half_rate_port = 2;
    port_write(1'b1, 2, '0);
    tx_mode = HalfRate;
    step(5000);
    tx_mode = Idle;
    step(8);
    port_check(1'b1, 2, "after 2,500 drops at one per two cycles");
    if (tx_model[2][2] != 2500) fail($sformatf("the model counted %0d drops", tx_model[2][2]));

    // upsets in counter words: one report each, errors until written
    rx_faults.delete();
    tx_faults.delete();
    rx_mode = Random;
    tx_mode = Random;
    wait_written(1, RxUpsetPort);
    u_rx.u_counters.u_ram.flip_stored_bit(RxUpsetPort, 100);
    wait_written(2, TxUpsetPort);
    u_tx.u_counters.u_ram.flip_stored_bit(TxUpsetPort, 40);
    port_expect_faults(RxFaultBase + RxUpsetPort, TxFaultBase + TxUpsetPort, "counter word upsets");
    port_expect_error(1'b0, RxUpsetPort, "receive counter word upset");
    port_expect_error(1'b1, TxUpsetPort, "transmit counter word upset");
    rx_mode = Idle;
    tx_mode = Idle;
    step(8);
    entry = {16'd6, 16'd5, 16'd4, 16'd3, 32'd2, 32'd1};
    port_write(1'b0, RxUpsetPort, entry);
    port_write(1'b1, TxUpsetPort, '1);
    port_check(1'b0, RxUpsetPort, "a receive word written after an upset");
    port_check(1'b1, TxUpsetPort, "a transmit word cleared after an upset");

    // upsets in increment registers while they hold counts
    rx_mode   = Peak;
    peak_drop = DropNone;
    tx_mode   = Peak;
    step(NP / 2);
    u_rx.u_counters.g_word[0].g_lane[1].u_inc.flip_bit(3);
    u_tx.u_counters.g_word[0].g_lane[0].u_inc.flip_bit(0);
    port_expect_faults(RxFaultBase, TxFaultBase, "increment register upsets");
    port_expect_error(1'b0, 0, "receive increment register upset");
    port_expect_error(1'b1, 0, "transmit increment register upset");
    rx_mode = Idle;
    tx_mode = Idle;
    step(8);
    port_write(1'b0, 0, '0);
    port_write(1'b1, 0, '0);
    port_check(1'b0, 0, "a receive word written after an increment upset");
    port_check(1'b1, 0, "a transmit word cleared after an increment upset");

    // two receive words upset while the unit takes no fault: each is reported once when the
    // faults are taken again, and a write waits for its report
    rx_fault_hold = 1'b1;
    wait_written(1, 1);
    u_rx.u_counters.u_ram.flip_stored_bit(1, 5);
    wait_written(1, 2);
    u_rx.u_counters.u_ram.flip_stored_bit(2, 70);
    step(3 * NP);
    fork
      port_write(1'b0, 2, '0);
      begin
        step(2 * NP);
        rx_fault_hold = 1'b0;
      end
    join
    step(4 * NP);
    if (rx_faults.size() != 2 || rx_faults[RxFaultBase+1] != 1 || rx_faults[RxFaultBase+2] != 1)
      fail($sformatf(
           "held faults: %0d indexes reported, %0d of port 1 and %0d of port 2",
           rx_faults.size(),
           rx_faults[RxFaultBase+1],
           rx_faults[RxFaultBase+2]
           ));
    rx_faults.delete();
    port_expect_error(1'b0, 1, "a held upset");
    port_check(1'b0, 2, "a write that waited for its report");
    port_write(1'b0, 1, '0);
    port_expect_faults(-1, -1, "after the held upsets");

    step(8);
    port_check_all("at the end");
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
    wait_written(0, index);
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
    wait_written(0, index);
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
    rx_req = '0;
    tx_req = '0;
    rx_mode = Idle;
    tx_mode = Idle;
    rx_fault_hold = 1'b0;
    reset_counts = '0;
    port_idle();
    foreach (rx_model[i, j]) rx_model[i][j] = 0;
    foreach (tx_model[i, j]) tx_model[i][j] = 0;
    foreach (rx_past[i, j, k]) rx_past[i][j][k] = 0;
    foreach (tx_past[i, j, k]) tx_past[i][j][k] = 0;
    underrun_prev = '0;
    foreach (stats_model[i]) stats_model[i] = 0;
    foreach (stats_past[i, j]) stats_past[i][j] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_stats();
    test_ports();

    if (errors == 0) $display("PASS tb_counter");
    else $display("FAIL tb_counter: %0d errors", errors);
    $finish;
  end

endmodule
