module tb_common_fifo #(
    parameter int unsigned Depth = 8,
    parameter string Name = "fifo",
    parameter int unsigned Seed = 1,
    parameter int unsigned WrPeriod = 1876,
    parameter int unsigned RdPeriod = 1876
) (
    input  logic wr_clk,
    input  logic rd_clk,
    input  logic start,
    output logic done,
    output int   errors
);

  // monitors and models in this testbench update with blocking assignments on purpose
  // verilator lint_off BLKSEQ

  typedef struct packed {
    logic [23:0] seq;
    logic [7:0]  tag;
  } item_t;

  typedef struct {
    item_t item;
    int unsigned epoch;
  } entry_t;

  localparam int unsigned CountW = $clog2(Depth) + 1;
  localparam int unsigned Phases = 12;

  // clocks that can be stopped, changed only while low
  logic wr_run;
  logic rd_run;
  logic wr_clk_g;
  logic rd_clk_g;

  assign wr_clk_g = wr_clk && wr_run;
  assign rd_clk_g = rd_clk && rd_run;

  // reset pins, released inside through the usual synchronizer
  logic wr_pin_n;
  logic rd_pin_n;
  // verilator lint_off SYNCASYNCNET
  // the testbench watches the resets it drives
  logic wr_rst_n;
  logic rd_rst_n;
  // verilator lint_on SYNCASYNCNET

  tsn_rst_sync u_wr_rst (
      .clk    (wr_clk_g),
      .rst_n  (wr_pin_n),
      .rst_n_o(wr_rst_n)
  );

  tsn_rst_sync u_rd_rst (
      .clk    (rd_clk_g),
      .rst_n  (rd_pin_n),
      .rst_n_o(rd_rst_n)
  );

  logic wr_valid;
  logic wr_ready;
  item_t wr_data;
  logic [CountW-1:0] wr_space;
  logic wr_blocked;
  logic wr_far_rst;
  logic rd_valid;
  logic rd_ready;
  item_t rd_data;
  logic [CountW-1:0] rd_count;
  logic rd_blocked;
  logic rd_flush;
  logic [CountW-1:0] rd_flushed;

  tsn_cdc_fifo_status #(
      .T    (item_t),
      .Depth(Depth)
  ) u_dut (
      .wr_clk    (wr_clk_g),
      .wr_rst_n  (wr_rst_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_space  (wr_space),
      .wr_blocked(wr_blocked),
      .wr_far_rst(wr_far_rst),
      .rd_clk    (rd_clk_g),
      .rd_rst_n  (rd_rst_n),
      .rd_valid  (rd_valid),
      .rd_ready  (rd_ready),
      .rd_data   (rd_data),
      .rd_count  (rd_count),
      .rd_blocked(rd_blocked),
      .rd_flush  (rd_flush),
      .rd_flushed(rd_flushed)
  );

  // scoreboard
  entry_t model[$];
  int unsigned epoch;
  int unsigned next_seq;
  int unsigned writes;
  int unsigned reads;
  int unsigned wr_percent;
  int unsigned rd_percent;
  int unsigned flushes;
  int unsigned flushed_total;
  bit traffic;
  bit checking;
  bit storm;
  bit wr_doomed;
  bit rd_old_ok;
  bit expect_first;
  item_t first_item;
  bit first_known;

  task automatic fail(input string msg);
    $display("FAIL %s: %s at %0t", Name, msg, $time);
    errors++;
  endtask

  function automatic item_t make_item(input logic [23:0] seq);
    item_t item;
    item.seq = seq;
    item.tag = seq[7:0] ^ 8'h5a;
    return item;
  endfunction

  // every output of a side changes only at its own clock edge or its own reset
  realtime wr_edge;
  realtime rd_edge;
  realtime wr_rst_edge;
  realtime rd_rst_edge;

  always @(posedge wr_clk_g) wr_edge = $realtime;
  always @(posedge rd_clk_g) begin
    rd_edge = $realtime;
  end
  always @(negedge wr_rst_n) wr_rst_edge = $realtime;
  always @(negedge rd_rst_n) rd_rst_edge = $realtime;

  always @(wr_ready or wr_space or wr_blocked or wr_far_rst) begin
    if (checking && $realtime != wr_edge && $realtime != wr_rst_edge)
      fail("write side output changed between write clock edges");
  end

  always @(rd_valid or rd_data or rd_count or rd_blocked or rd_flush or rd_flushed) begin
    if (checking && $realtime != rd_edge && $realtime != rd_rst_edge)
      fail("read side output changed between read clock edges");
  end

  // write driver and push side of the model
  always @(posedge wr_clk_g) begin
    if (checking) begin
      if (wr_space > Depth[CountW-1:0]) fail($sformatf("wr_space %0d above depth", wr_space));
      if (wr_blocked && (wr_ready || wr_space != 0)) fail("write side open while blocked");
    end
    if (wr_doomed && u_dut.u_wr_handshake.clear) wr_doomed = 1'b0;
    if (wr_valid && wr_ready) begin
      entry_t e;
      e.item  = wr_data;
      e.epoch = wr_doomed ? epoch - 1 : epoch;
      model.push_back(e);
      writes++;
      if (!first_known && !wr_doomed) begin
        first_item  = wr_data;
        first_known = 1'b1;
      end
    end
    if (!wr_valid || wr_ready) begin
      if (traffic && ($urandom % 100) < wr_percent) begin
        wr_valid <= 1'b1;
        wr_data  <= make_item(24'(next_seq));
        next_seq++;
      end else begin
        wr_valid <= 1'b0;
        wr_data  <= item_t'($urandom);
      end
    end
  end

  // read driver and checker
  always @(posedge rd_clk_g) begin
    if (checking) begin
      if (rd_count > Depth[CountW-1:0]) fail($sformatf("rd_count %0d above depth", rd_count));
      if (rd_blocked && (rd_valid || rd_count != 0)) fail("read side open while blocked");
      if (!rd_valid && rd_data != '0) fail("read data not zero while nothing is valid");
    end
    if (rd_old_ok && u_dut.u_rd_handshake.clear) rd_old_ok = 1'b0;
    if (rd_flush && checking) check_flush();
    if (rd_valid && rd_ready) begin
      while (!rd_old_ok && model.size() != 0 && model[0].epoch != epoch) void'(model.pop_front());
      if (model.size() == 0) begin
        fail($sformatf("read seq %0d with nothing written", rd_data.seq));
      end else begin
        if (rd_data != model[0].item)
          fail(
              $sformatf(
              "read seq %0d tag %02x, expected seq %0d", rd_data.seq, rd_data.tag, model[0].item.seq
              ));
        if (expect_first && model[0].epoch == epoch) begin
          if (!first_known || rd_data != first_item)
            fail($sformatf("first read after reset seq %0d is not the first write", rd_data.seq));
          expect_first = 1'b0;
        end
        void'(model.pop_front());
      end
      reads++;
    end
    rd_ready <= ($urandom % 100) < rd_percent;
  end

  // entries counted by a flush: every one that was lost, which then leaves the model
  task automatic check_flush();
    int unsigned lost;
    lost = 0;
    foreach (model[i]) if (model[i].epoch != epoch) lost++;
    if (!storm && int'(rd_flushed) != lost)
      fail($sformatf("flush counted %0d entries, %0d lost", rd_flushed, lost));
    flushes++;
    flushed_total += rd_flushed;
    while (model.size() != 0 && model[0].epoch != epoch) void'(model.pop_front());
  endtask

  task automatic run_reads(input int unsigned count, input int unsigned wr_pct,
                           input int unsigned rd_pct);
    int unsigned target;
    wr_percent = wr_pct;
    rd_percent = rd_pct;
    target = reads + count;
    while (reads < target) @(posedge rd_clk);
  endtask

  // A reset starts a new epoch. Entries written before it can still be read until the read
  // side is cleared, and after a read side reset the writes taken before the write side is
  // cleared are lost with them.
  task automatic start_reset(input bit write_side);
    epoch++;
    wr_doomed = !write_side;
    rd_old_ok = write_side;
    first_known = 1'b0;
    expect_first = 1'b1;
    if (write_side) wr_pin_n = 1'b0;
    else rd_pin_n = 1'b0;
  endtask

  // The write side sees a read side reset from its second or third edge after the assertion, and
  // never sees its own reset as one.
  task automatic far_rst_check(input bit write_side);
    int unsigned edges = 0;
    #1;
    if (write_side) begin
      while (!wr_rst_n || wr_blocked) begin
        @(posedge wr_clk_g or posedge wr_far_rst);
        if (wr_far_rst) fail("read side reset seen on the write side during a write side reset");
      end
    end else begin
      while (!wr_far_rst && edges < 8) begin
        @(posedge wr_clk_g);
        #1;
        edges++;
      end
      if (edges < 2 || edges > 3)
        fail($sformatf("read side reset seen on the write side after %0d write edges", edges));
    end
  endtask

  // reset of one side at a phase of the other clock, then traffic until the first entry written
  // after the reset has been read
  task automatic side_reset(input bit write_side, input int unsigned phase, input bit short_pulse,
                            input bit stop_far);
    realtime far_period;
    int unsigned reads_before;
    far_period = write_side ? RdPeriod : WrPeriod;
    wr_percent = 100;
    rd_percent = 30;
    repeat (2 + $urandom % 4) @(posedge wr_clk);
    while (model.size() < 2) @(posedge wr_clk);

    // stop the far clock while the reset is asserted
    if (stop_far) begin
      if (write_side) begin
        @(negedge rd_clk);
        rd_run = 1'b0;
      end else begin
        @(negedge wr_clk);
        wr_run = 1'b0;
      end
    end

    if (write_side) @(posedge rd_clk);
    else @(posedge wr_clk);
    #(far_period * phase / Phases + 7);
    start_reset(write_side);
    fork
      far_rst_check(write_side);
    join_none
    if (short_pulse) begin
      #(200);
    end else begin
      repeat (3 + $urandom % 4) @(posedge (write_side ? wr_clk : rd_clk));
      #(13);
    end
    if (write_side) wr_pin_n = 1'b1;
    else rd_pin_n = 1'b1;

    // first cycle after the release: a transfer is offered and must not be taken yet
    if (write_side) begin
      @(posedge wr_rst_n);
      @(negedge wr_clk);
      if (!wr_valid || wr_ready)
        fail("write not offered, or taken, in the first cycle after reset");
    end else begin
      @(posedge rd_rst_n);
      @(negedge rd_clk);
      rd_ready = 1'b1;
      if (rd_valid) fail("entry offered in the first cycle after reset");
    end

    if (stop_far) begin
      repeat (20) @(negedge (write_side ? wr_clk : rd_clk));
      if (write_side ? wr_ready : rd_valid) fail("crossing open while the far clock is stopped");
      if (write_side) rd_run = 1'b1;
      else wr_run = 1'b1;
    end

    reads_before = reads;
    rd_percent   = 70;
    fork
      begin
        while (expect_first) @(posedge rd_clk);
      end
      begin
        repeat (2000) @(posedge rd_clk);
        fail("no traffic after reset");
      end
    join_any
    disable fork;
    run_reads(20, 60, 60);
  endtask

  // a second reset while the first handshake is still completing, swept in steps of a quarter
  // of the near clock from the moment the near side drops its request
  task automatic reset_storm(input bit write_side, input int unsigned step);
    realtime near_period;
    near_period = write_side ? WrPeriod : RdPeriod;
    wr_percent  = 100;
    rd_percent  = 50;
    run_reads(6, 100, 50);
    #(near_period / 3);
    start_reset(write_side);
    #(200);
    if (write_side) wr_pin_n = 1'b1;
    else rd_pin_n = 1'b1;
    if (write_side) wait (!u_dut.u_wr_handshake.req);
    else wait (!u_dut.u_rd_handshake.req);
    #(near_period * step / 4 + 7);
    start_reset(write_side);
    #(200);
    if (write_side) wr_pin_n = 1'b1;
    else rd_pin_n = 1'b1;
    fork
      begin
        while (expect_first) @(posedge rd_clk);
      end
      begin
        repeat (2000) @(posedge rd_clk);
        fail("no traffic after a second reset");
      end
    join_any
    disable fork;
    run_reads(10, 60, 60);
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    wr_run = 1'b1;
    rd_run = 1'b1;
    wr_pin_n = 1'b1;
    rd_pin_n = 1'b1;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    traffic = 1'b0;
    checking = 1'b0;
    storm = 1'b0;
    epoch = 0;
    wr_doomed = 1'b0;
    rd_old_ok = 1'b0;
    expect_first = 1'b0;
    first_known = 1'b1;
    next_seq = 0;
    writes = 0;
    reads = 0;
    flushes = 0;
    flushed_total = 0;
    wr_percent = 0;
    rd_percent = 0;
    #1;
    wr_pin_n = 1'b0;
    rd_pin_n = 1'b0;
    wait (start);
    process::self().srandom(Seed);
    repeat (2) @(posedge wr_clk);
    repeat (2) @(posedge rd_clk);
    checking = 1'b1;
    repeat (4) @(posedge wr_clk);
    wr_pin_n = 1'b1;
    repeat (3) @(posedge rd_clk);
    rd_pin_n = 1'b1;
    repeat (30) @(posedge wr_clk);
    repeat (30) @(posedge rd_clk);
    if (rd_valid || !wr_ready || wr_space != Depth[CountW-1:0])
      fail("not empty and ready after reset");
    traffic = 1'b1;

    // mixed rates, then writer bound and reader bound
    run_reads(400, 50, 50);
    run_reads(300, 90, 20);
    run_reads(300, 20, 95);
    run_reads(300, 100, 100);

    // each side reset at swept phases of the other clock, long and short pulses
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      side_reset(1'b1, phase, phase[0], 1'b0);
      side_reset(1'b0, phase, !phase[0], 1'b0);
    end

    // the far clock stopped during the reset
    side_reset(1'b1, 3, 1'b1, 1'b1);
    side_reset(1'b0, 5, 1'b1, 1'b1);
    side_reset(1'b1, 7, 1'b0, 1'b1);
    side_reset(1'b0, 1, 1'b0, 1'b1);

    // a reset during the release of the previous one; the two resets share one flush count
    storm = 1'b1;
    for (int unsigned step = 0; step < 24; step++) begin
      reset_storm(1'b1, step);
      reset_storm(1'b0, step);
    end
    storm = 1'b0;

    // drain
    traffic = 1'b0;
    rd_percent = 100;
    repeat (4 * Depth + 20) @(posedge rd_clk);
    repeat (4 * Depth + 20) @(posedge wr_clk);
    while (model.size() != 0 && model[0].epoch != epoch) void'(model.pop_front());
    if (model.size() != 0) fail($sformatf("%0d entries lost", model.size()));
    if (rd_valid || rd_count != 0 || wr_space != Depth[CountW-1:0]) fail("not empty after drain");
    if (flushes < Phases) fail($sformatf("only %0d flushes reported", flushes));
    $display("%s: %0d writes, %0d reads, %0d flushes of %0d entries", Name, writes, reads, flushes,
             flushed_total);
    done = 1'b1;
  end

endmodule
