module tb_frer;

  import tsn_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned NumPorts = num_ports(Cfg);
  localparam longint unsigned WatchdogCycles = 3_000_000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  frame_desc_t in_desc;
  logic out_valid;
  logic out_ready;
  frame_desc_t out_desc;
  logic repl_re;
  logic [StreamW-1:0] repl_stream;
  logic [MaxPorts-1:0] repl_ports;
  logic [PtpW-1:0] ptp_now;
  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  fault_t fault;
  logic init_done;
  scrub_req_t scrub_req;
  scrub_rsp_t scrub_rsp;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  tsn_frer #(
      .Cfg(Cfg)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_desc    (in_desc),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_desc   (out_desc),
      .repl_re    (repl_re),
      .repl_stream(repl_stream),
      .repl_ports (repl_ports),
      .ptp_now    (ptp_now),
      .tbl_req    (tbl_req),
      .tbl_rsp    (tbl_rsp),
      .fault      (fault),
      .init_done  (init_done),
      .scrub_req  (scrub_req),
      .scrub_rsp  (scrub_rsp)
  );

  // recovery of one instance as IEEE 802.1CB describes it, with the history as a list of flags
  class recovery_model;
    bit enable;
    bit match;
    int history_length;
    bit take_no_sequence;
    bit take_any = 1'b1;
    int recov_seq;
    bit seen[$];
    longint unsigned count[8];

    function void configure(bit en, bit use_match, int length, bit no_seq);
      enable = en;
      match = use_match;
      history_length = length;
      take_no_sequence = no_seq;
      reset();
    endfunction

    function void reset();
      take_any = 1'b1;
      seen.delete();
    endfunction

    // distance of seq ahead of the recovered number, -32768 to 32767
    function int distance(int seq);
      int d;
      d = (seq - recov_seq) & 16'hffff;
      if (d >= 32768) d -= 65536;
      return d;
    endfunction

    function bit frame(bit has_seq, int seq);
      int d;
      int limit;
      if (!enable) return 1'b1;
      if (!has_seq) begin
        count[5]++;
        return take_no_sequence;
      end
      if (take_any) begin
        take_any  = 1'b0;
        recov_seq = seq;
        seen.delete();
        seen.push_back(1'b1);
        count[0]++;
        return 1'b1;
      end
      d = distance(seq);
      if (match) begin
        if (d == 0) begin
          count[1]++;
          return 1'b0;
        end
        if (d != 1) count[2]++;
        recov_seq = seq;
        count[0]++;
        return 1'b1;
      end
      // a history of one still takes the next number
      limit = (history_length < 2) ? 2 : history_length;
      if (d >= limit || d <= -history_length) begin
        count[3]++;
        return 1'b0;
      end
      while (seen.size() < history_length) seen.push_back(1'b0);
      if (d <= 0) begin
        if (seen[-d]) begin
          count[1]++;
          return 1'b0;
        end
        seen[-d] = 1'b1;
        count[0]++;
        count[2]++;
        return 1'b1;
      end
      for (int k = 0; k < d; k++) begin
        if (!seen[history_length-1]) count[4]++;
        void'(seen.pop_back());
        seen.push_front(1'b0);
      end
      seen[0]   = 1'b1;
      recov_seq = seq;
      count[0]++;
      if (d != 1) count[2]++;
      return 1'b1;
    endfunction
  endclass

  typedef struct {
    logic [MaxPorts-1:0] ports;
    int first;
    bit generate_seq;
  } stream_entry_t;

  typedef struct {
    logic [MaxPorts-1:0] admit;
    drop_e drop;
    bit check_seq;
    bit seq_valid;
    int seq;
    logic [MaxPorts-1:0] insert;
  } expect_t;

  longint unsigned cycle;
  int errors;
  int frames_checked;
  expect_t expected[$];
  fault_t fault_log[$];
  int ns_per_cycle;
  tsn_frer_pkg::inst_state_t forced_state;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ptp_now[29:0] <= (ptp_now[29:0] + 30'(ns_per_cycle)) % 30'd1_000_000_000;
    if (fault.valid) fault_log.push_back(fault);
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // scrub requests taken and answered, sampled at the clock edge
  int scrub_takes;
  int scrub_dones;
  longint scrub_take_cycle;
  longint scrub_done_cycle;
  bit scrub_done_cancelled;

  initial begin
    scrub_takes = 0;
    scrub_dones = 0;
  end

  always @(posedge clk) begin
    if (rst_n && scrub_req.valid && scrub_rsp.ready) begin
      scrub_takes++;
      scrub_take_cycle = longint'(cycle);
    end
    if (rst_n && scrub_rsp.done) begin
      scrub_dones++;
      scrub_done_cycle = longint'(cycle);
      scrub_done_cancelled = scrub_rsp.cancelled;
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("FAIL: %s (cycle %0d)", msg, cycle);
  endfunction

  // output check against the model, in frame order
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        fail("frame out with none expected");
      end else begin
        expect_t e;
        e = expected.pop_front();
        frames_checked++;
        if (out_desc.admit_mask != e.admit || out_desc.drop != e.drop) begin
          fail($sformatf(
               "frame %0d: ports %h drop %0d, expected %h drop %0d",
               frames_checked,
               out_desc.admit_mask,
               out_desc.drop,
               e.admit,
               e.drop
               ));
        end
        if (e.check_seq && (out_desc.seq_valid != e.seq_valid ||
            (e.seq_valid && out_desc.parse.seq != 16'(e.seq)) ||
            out_desc.rtag_insert_mask != e.insert)) begin
          fail($sformatf(
               "frame %0d: sequence %0d/%0d insert %h, expected %0d/%0d insert %h",
               frames_checked,
               out_desc.seq_valid,
               out_desc.parse.seq,
               out_desc.rtag_insert_mask,
               e.seq_valid,
               e.seq,
               e.insert
               ));
        end
      end
    end
  end

  class frer_tests;
    recovery_model model[int];
    stream_entry_t streams[int];
    int gen_next[int];
    logic [1:0] rule[int];

    task automatic tick(int n = 1);
      repeat (n) @(posedge clk);
    endtask

    task automatic table_access(bit write, int sel, int index, logic [127:0] wdata,
                                output logic [127:0] rdata, output bit error);
      @(negedge clk);
      tbl_req.valid = 1'b1;
      tbl_req.write = write;
      tbl_req.table_sel = 4'(sel);
      tbl_req.index = 16'(index);
      tbl_req.wdata = wdata;
      @(negedge clk);
      tbl_req = '0;
      while (!tbl_rsp.valid) @(negedge clk);
      rdata = tbl_rsp.rdata;
      error = tbl_rsp.error;
    endtask

    task automatic table_write(int sel, int index, logic [127:0] wdata);
      logic [127:0] rdata;
      bit error;
      table_access(1'b1, sel, index, wdata, rdata, error);
      if (error) fail($sformatf("table write select %0d index %0d refused", sel, index));
    endtask

    task automatic table_read(int sel, int index, output logic [127:0] rdata);
      bit error;
      table_access(1'b0, sel, index, '0, rdata, error);
      if (error) fail($sformatf("table read select %0d index %0d refused", sel, index));
    endtask

    // stream entry: replication list, generation flag, recovery ports, first instance
    task automatic set_stream(int stream, logic [MaxPorts-1:0] ports, int first,
                              bit generate_seq = 1'b0, logic [MaxPorts-1:0] repl = '0);
      logic [127:0] w;
      w = '0;
      w[12:0] = repl;
      w[13] = generate_seq;
      w[26:14] = ports;
      w[36:27] = 10'(first);
      table_write(0, stream, w);
      streams[stream] = '{ports: ports, first: first, generate_seq: generate_seq};
      if (!gen_next.exists(stream)) gen_next[stream] = 0;
    endtask

    task automatic set_instance(int index, bit match, int length, int reset_msec = 0,
                                bit no_seq = 1'b0, bit latent = 1'b0, int paths = 2,
                                int difference = 0, int period = 0, int latent_reset = 0);
      logic [127:0] w;
      w = '0;
      w[0] = 1'b1;
      w[1] = match;
      w[7:2] = 6'(length);
      w[23:8] = 16'(reset_msec);
      w[24] = no_seq;
      w[25] = latent;
      w[29:26] = 4'(paths);
      w[61:30] = 32'(difference);
      w[77:62] = 16'(period);
      w[93:78] = 16'(latent_reset);
      table_write(1, index, w);
      if (!model.exists(index)) model[index] = new();
      model[index].configure(1'b1, match, length, no_seq);
    endtask

    function automatic int instance_of(int stream, int port);
      int rank;
      rank = 0;
      for (int p = 0; p < port; p++) rank += int'(streams[stream].ports[p]);
      return (streams[stream].first + rank) % 1024;
    endfunction

    // one frame into the unit; gap counts cycles from its acceptance to the next frame
    task automatic send(int stream, logic [MaxPorts-1:0] admit, bit has_seq, int seq, int gap = 2,
                        bit check_seq = 1'b0);
      frame_desc_t d;
      expect_t e;
      bit generated;
      d = '0;
      d.stream_valid = 1'b1;
      d.stream = StreamW'(stream);
      d.admit_mask = admit;
      d.port_mask = admit;
      d.parse.rtag_valid = has_seq;
      d.parse.seq = 16'(seq);
      d.in_port = 4'd0;
      e.admit = admit;
      e.check_seq = check_seq;
      e.seq_valid = has_seq;
      e.seq = seq;
      e.insert = '0;
      generated = streams.exists(stream) && streams[stream].generate_seq && !has_seq;
      if (generated) begin
        e.seq_valid = 1'b1;
        e.seq = gen_next[stream];
        gen_next[stream] = (gen_next[stream] + 1) & 16'hffff;
        for (int p = 0; p < MaxPorts; p++) e.insert[p] = rule.exists(p) && rule[p] == 2'd2;
      end
      if (streams.exists(stream)) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (admit[p] && streams[stream].ports[p]) begin
            int inst;
            inst = instance_of(stream, p);
            if (model.exists(inst) && !model[inst].frame(e.seq_valid, e.seq)) e.admit[p] = 1'b0;
          end
        end
      end
      e.drop = (e.admit == '0) ? DropFrer : DropNone;
      expected.push_back(e);
      @(negedge clk);
      in_valid = 1'b1;
      in_desc  = d;
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      @(negedge clk);
      in_valid = 1'b0;
      in_desc  = '0;
      if (gap > 2) tick(gap - 2);
    endtask

    task automatic drain();
      int waited;
      waited = 0;
      while (expected.size() != 0 && waited < 2000) begin
        tick();
        waited++;
      end
      tick(20);
      if (expected.size() != 0) fail($sformatf("%0d frames never came out", expected.size()));
    endtask

    task automatic check_counters(int index, string label);
      logic [127:0] low;
      logic [127:0] high;
      longint unsigned got[8];
      table_read(3, index, low);
      table_read(4, index, high);
      for (int k = 0; k < 4; k++) begin
        got[k]   = low[32*k+:32];
        got[k+4] = high[32*k+:32];
      end
      for (int k = 0; k < 6; k++) begin
        if (got[k] != (model[index].count[k] & 32'hffff_ffff)) begin
          fail($sformatf(
               "%s: instance %0d counter %0d is %0d, expected %0d",
               label,
               index,
               k,
               got[k],
               model[index].count[k]
               ));
        end
      end
    endtask

    // members A and B of one stream, both recovered on ports 1 and 2
    task automatic member_pair(int a, int b, int first, bit match, int length);
      set_stream(a, 13'b110, first);
      set_stream(b, 13'b110, first);
      set_instance(first, match, length);
      set_instance(first + 1, match, length);
    endtask

    // random member traffic with losses, repeats and reordering
    task automatic test_random_members();
      int next_a;
      int next_b;
      member_pair(10, 11, 100, 1'b0, 8);
      next_a = 0;
      next_b = 0;
      for (int n = 0; n < 1500; n++) begin
        int pick;
        pick = $urandom_range(0, 9);
        if (pick < 4) begin
          send(10, 13'b110, 1'b1, next_a, $urandom_range(2, 6));
          next_a = (next_a + ($urandom_range(0, 5) == 0 ? 2 : 1)) & 16'hffff;
        end else if (pick < 8) begin
          send(11, ($urandom_range(0, 4) == 0) ? 13'b010 : 13'b110, 1'b1, next_b, $urandom_range(
               2, 4));
          next_b = (next_b + ($urandom_range(0, 5) == 0 ? 2 : 1)) & 16'hffff;
        end else if (pick == 8) begin
          send(11, 13'b110, 1'b1, (next_a - $urandom_range(1, 10)) & 16'hffff, 2);
        end else begin
          send(10, 13'b100, 1'b1, (next_b + $urandom_range(0, 12)) & 16'hffff, 2);
        end
        if (n % 300 == 299) next_a = (next_a + 40) & 16'hffff;
      end
      drain();
      check_counters(100, "random members");
      check_counters(101, "random members");
    endtask

    // member copies d cycles apart on one instance, numbers through the wrap, several lengths
    task automatic test_distance();
      int lengths[4] = '{1, 2, 4, 32};
      foreach (lengths[i]) begin
        int first;
        first = 200 + 4 * i;
        member_pair(20 + 2 * i, 21 + 2 * i, first, 1'b0, lengths[i]);
        for (int d = 2; d <= 16; d += 2) begin
          for (int k = 0; k < 4; k++) begin
            int s;
            s = (65534 + k) & 16'hffff;
            send(20 + 2 * i, 13'b110, 1'b1, s, d);
            send(21 + 2 * i, 13'b110, 1'b1, s, 2);
          end
          // member B on port 2 only meets member A d - 1 cycles after it
          for (int k = 0; k < 4; k++) begin
            int s;
            s = (65534 + k) & 16'hffff;
            send(20 + 2 * i, 13'b110, 1'b1, s, d);
            send(21 + 2 * i, 13'b100, 1'b1, s, 2);
          end
          // wait for the window to empty and restart from take-any
          tick(20);
          table_write(2, first, '0);
          table_write(2, first + 1, '0);
          model[first].reset();
          model[first+1].reset();
        end
        drain();
        check_counters(first, $sformatf("distance, history %0d", lengths[i]));
      end
    endtask

    // consecutive operations on one instance: the second port of a frame, then the first of
    // the next
    task automatic test_back_to_back();
      member_pair(40, 41, 300, 1'b0, 4);
      for (int n = 0; n < 200; n++) begin
        int s;
        s = (n * 3) & 16'hffff;
        send(40, 13'b110, 1'b1, s, 2);
        send(41, 13'b100, 1'b1, (s + 16'hffff) & 16'hffff, 2);
        send(41, 13'b100, 1'b1, s, 2);
      end
      drain();
      check_counters(301, "back to back");
    endtask

    // a copy not admitted for port 2 leaves its number unrecorded there
    task automatic test_not_admitted();
      member_pair(50, 51, 320, 1'b0, 16);
      for (int n = 0; n < 50; n++) begin
        send(50, (n % 3 == 0) ? 13'b010 : 13'b110, 1'b1, 100 + n, $urandom_range(2, 8));
        send(51, 13'b110, 1'b1, 100 + n, $urandom_range(2, 8));
      end
      drain();
      check_counters(320, "not admitted");
      check_counters(321, "not admitted");
    endtask

    task automatic test_match();
      member_pair(60, 61, 340, 1'b1, 0);
      for (int n = 0; n < 300; n++) begin
        send(60, 13'b110, 1'b1, n + (n % 7 == 0 ? 2 : 0), $urandom_range(2, 5));
        send(61, 13'b110, 1'b1, n, $urandom_range(2, 5));
      end
      drain();
      check_counters(340, "match");
    endtask

    task automatic test_tagless();
      set_stream(70, 13'b110, 360);
      set_instance(360, 1'b0, 4, 0, 1'b1);
      set_instance(361, 1'b0, 4, 0, 1'b0);
      for (int n = 0; n < 20; n++) send(70, 13'b110, n % 2, n, 3);
      drain();
      check_counters(360, "tagless");
      check_counters(361, "tagless");
    endtask

    // generated numbers on back-to-back frames of one stream, and the wrap
    task automatic test_generation();
      logic [127:0] r;
      table_write(6, 3, 128'd2);
      table_write(6, 4, 128'd1);
      rule[3] = 2'd2;
      rule[4] = 2'd1;
      set_stream(80, '0, 0, 1'b1);
      set_stream(81, '0, 0, 1'b1);
      for (int n = 0; n < 40; n++) send(80 + (n / 10) % 2, 13'b11000, 1'b0, 0, 2, 1'b1);
      table_write(5, 80, 128'd65534);
      gen_next[80] = 65534;
      for (int n = 0; n < 6; n++) send(80, 13'b11000, 1'b0, 0, 2, 1'b1);
      send(80, 13'b11000, 1'b1, 777, 2, 1'b1);
      drain();
      table_read(5, 80, r);
      if (r[15:0] != 16'(gen_next[80])) fail($sformatf("generation counter reads %0d", r[15:0]));
    endtask

    // replication list lookup for the forwarding unit, with lookups every other cycle
    task automatic test_replication();
      logic [MaxPorts-1:0] lists[8];
      for (int s = 0; s < 8; s++) begin
        lists[s] = 13'($urandom) & 13'h1fff;
        set_stream(500 + s, '0, 0, 1'b0, lists[s]);
      end
      for (int s = 0; s < 8; s++) begin
        @(negedge clk);
        repl_re = 1'b1;
        repl_stream = StreamW'(500 + s);
        @(negedge clk);
        repl_re = 1'b0;
        @(negedge clk);
        if (repl_ports != lists[s])
          fail($sformatf(
               "replication list of stream %0d is %h, expected %h", 500 + s, repl_ports, lists[s]));
      end
    endtask

    // a copy passes one millisecond before the timeout; timer visits then reset the instance
    task automatic test_timeout();
      logic [127:0] r;
      int resets;
      member_pair(90, 91, 400, 1'b0, 4);
      set_instance(400, 1'b0, 4, 3);
      ns_per_cycle = 250;
      send(90, 13'b010, 1'b1, 5, 2);
      send(91, 13'b010, 1'b1, 5, 2);
      drain();
      // four milliseconds at 4,000 cycles each
      tick(17000);
      table_read(2, 400, r);
      if (!r[48]) fail("instance not reset by the timeout");
      table_read(4, 400, r);
      resets = r[95:64];
      if (resets != 1) fail($sformatf("%0d timeout resets counted, expected 1", resets));
      model[400].reset();
      send(91, 13'b010, 1'b1, 5, 2);
      drain();
      ns_per_cycle = 0;
    endtask

    // one member path lost: the difference drifts from its base and a stream fault follows
    task automatic test_latent();
      logic [127:0] r;
      bit seen_fault;
      member_pair(95, 96, 420, 1'b0, 8);
      set_instance(420, 1'b0, 8, 0, 1'b0, 1'b1, 2, 3, 2, 50);
      fault_log.delete();
      ns_per_cycle = 250;
      for (int n = 0; n < 30; n++) send(95, 13'b010, 1'b1, n, 300);
      drain();
      tick(9000);
      ns_per_cycle = 0;
      seen_fault   = 1'b0;
      foreach (fault_log[i]) begin
        if (fault_log[i].fault_class == FaultStream && fault_log[i].index == 16'd420)
          seen_fault = 1'b1;
      end
      if (!seen_fault) fail("no stream fault for the latent error");
      table_read(7, 420, r);
      if ($signed(r[31:0]) != 30) fail($sformatf("latent difference %0d, expected 30", r[31:0]));
      check_counters(420, "latent");
    endtask

    // copy B forced to a different result: the copy is discarded and the instance restarts
    task automatic test_disagree();
      bit seen_fault;
      member_pair(98, 99, 440, 1'b0, 8);
      for (int n = 0; n < 5; n++) send(98, 13'b010, 1'b1, n, 4);
      drain();
      fault_log.delete();
      fork
        begin
          while (!(dut.u_pipe.valid_q[4] && dut.u_pipe.stage_q[4].op.entry == 10'd440))
          @(negedge clk);
          forced_state = dut.u_pipe.next_b;
          forced_state.recov_seq = forced_state.recov_seq ^ 16'h1;
          force dut.u_pipe.next_b = forced_state;
          @(negedge clk);
          release dut.u_pipe.next_b;
        end
        begin
          expect_t e;
          send(98, 13'b010, 1'b1, 5, 2);
          // the forced copy leaves without port 1
          e = expected.pop_back();
          e.admit = '0;
          e.drop = DropFrer;
          expected.push_back(e);
        end
      join
      model[440].reset();
      drain();
      send(99, 13'b010, 1'b1, 3, 2);
      drain();
      seen_fault = 1'b0;
      foreach (fault_log[i]) begin
        if (fault_log[i].fault_class == FaultStream && fault_log[i].index == 16'd440)
          seen_fault = 1'b1;
      end
      if (!seen_fault) fail("no stream fault for the disagreement");
    endtask

    task automatic test_clear();
      logic [127:0] r;
      table_write(3, 100, '0);
      table_read(3, 100, r);
      if (r != '0) fail("counters not cleared");
      for (int k = 0; k < 4; k++) model[100].count[k] = 0;
      check_counters(100, "clear");
    endtask

    // one scrub request, answered three cycles after it is taken for streams and counters and
    // six cycles after for recovery instances
    task automatic scrub(int table_sel, int index, output bit cancelled);
      int latency;
      int takes;
      int dones;
      latency = (table_sel == 2) ? 6 : 3;
      takes = scrub_takes;
      dones = scrub_dones;
      @(negedge clk);
      scrub_req.valid = 1'b1;
      scrub_req.table_sel = 4'(table_sel);
      scrub_req.index = 16'(index);
      @(negedge clk);
      while (scrub_takes == takes) @(negedge clk);
      scrub_req = '0;
      while (scrub_dones == dones) @(negedge clk);
      if (scrub_done_cycle - scrub_take_cycle != longint'(latency))
        fail($sformatf("scrub %0d/%0d answered %0d cycles after it was taken", table_sel, index,
                       scrub_done_cycle - scrub_take_cycle));
      cancelled = scrub_done_cancelled;
    endtask

    function automatic int faults_of(int first, fault_class_e fault_class, int index);
      int n;
      n = 0;
      for (int i = first; i < fault_log.size(); i++) begin
        if (fault_log[i].fault_class == fault_class && int'(fault_log[i].index) == index) n++;
      end
      return n;
    endfunction

    task automatic expect_faults(string what, int first, int total, fault_class_e fault_class,
                                 int index, int count);
      tick(12);
      if (fault_log.size() - first != total || faults_of(first, fault_class, index) != count)
        fail($sformatf("%s: %0d faults, %0d of class %0d index %h, expected %0d and %0d", what,
                       fault_log.size() - first, faults_of(first, fault_class, index),
                       fault_class, index, total, count));
    endtask

    task automatic test_scrub();
      bit cancelled;
      int first;
      logic [127:0] r;
      // a pass over the three tables finds nothing and cancels nothing
      first = fault_log.size();
      for (int table_sel = 0; table_sel < 3; table_sel++) begin
        for (int i = 0; i < 1024; i++) begin
          scrub(table_sel, i, cancelled);
          if (cancelled) fail($sformatf("clean scrub %0d/%0d cancelled", table_sel, i));
        end
      end
      expect_faults("clean pass", first, 0, FaultCorrected, 0, 0);

      // single errors are corrected, written back and reported once
      member_pair(110, 111, 700, 1'b0, 8);
      for (int n = 0; n < 6; n++) send(110 + n % 2, 13'b110, 1'b1, n, 3);
      drain();
      first = fault_log.size();
      dut.u_pipe.u_state_ram.flip_stored_bit(700, 3);
      dut.u_pipe.u_cfg_ram.flip_stored_bit(701, 1);
      dut.u_stream_ram.flip_stored_bit(110, 2);
      dut.u_repl_ram.flip_stored_bit(111, 0);
      dut.u_seq_ram.flip_stored_bit(112, 5);
      scrub(2, 700, cancelled);
      if (cancelled) fail("scrub of instance 700 cancelled");
      scrub(2, 701, cancelled);
      if (cancelled) fail("scrub of instance 701 cancelled");
      scrub(0, 110, cancelled);
      if (cancelled) fail("scrub of stream 110 cancelled");
      scrub(0, 111, cancelled);
      if (cancelled) fail("scrub of stream 111 cancelled");
      scrub(1, 112, cancelled);
      if (cancelled) fail("scrub of counter 112 cancelled");
      expect_faults("single errors", first, 5, FaultCorrected, 'h4000 | 'h0400 | 700, 1);
      if (faults_of(first, FaultCorrected, 'h4000 | 'h0800 | 701) != 1 ||
          faults_of(first, FaultCorrected, 'h8000 | 'h0800 | 110) != 1 ||
          faults_of(first, FaultCorrected, 'h8000 | 'h0400 | 111) != 1 ||
          faults_of(first, FaultCorrected, 'h8000 | 'h1000 | 112) != 1)
        fail("single errors not reported with their table and index");
      first = fault_log.size();
      scrub(2, 700, cancelled);
      scrub(2, 701, cancelled);
      scrub(0, 110, cancelled);
      scrub(0, 111, cancelled);
      scrub(1, 112, cancelled);
      expect_faults("second scrub of the corrected words", first, 0, FaultCorrected, 0, 0);
      for (int n = 6; n < 12; n++) send(110 + n % 2, 13'b110, 1'b1, n, 3);
      drain();
      check_counters(700, "scrubbed");
      table_read(1, 701, r);
      if (r[0] !== 1'b1 || r[7:2] != 6'd8) fail("configuration of instance 701 not restored");

      // a double error in a recovery state restarts the instance
      first = fault_log.size();
      dut.u_pipe.u_state_ram.flip_stored_bit(700, 3);
      dut.u_pipe.u_state_ram.flip_stored_bit(700, 4);
      scrub(2, 700, cancelled);
      if (!cancelled) fail("scrub of a double error not cancelled");
      // the word is read by the scrub and again by the reset that follows the failed commit
      expect_faults("double error", first, 3, FaultUncorrectable, 'h4000 | 'h0400 | 700, 2);
      if (faults_of(first, FaultStream, 700) != 1) begin
        fail("double error raised no stream fault");
        for (int i = first; i < fault_log.size(); i++)
          $display("  fault class %0d index %h", fault_log[i].fault_class, fault_log[i].index);
      end
      model[700].reset();
      first = fault_log.size();
      for (int n = 12; n < 16; n++) send(110 + n % 2, 13'b110, 1'b1, n, 3);
      drain();
      expect_faults("frames after the reset", first, 0, FaultCorrected, 0, 0);

      // a table write between read and write-back cancels the write-back
      first = fault_log.size();
      dut.u_stream_ram.flip_stored_bit(113, 2);
      fork
        scrub(0, 113, cancelled);
        begin
          @(negedge clk);
          tbl_req.valid = 1'b1;
          tbl_req.write = 1'b1;
          tbl_req.table_sel = 4'd0;
          tbl_req.index = 16'd113;
          tbl_req.wdata = 128'h5;
          @(negedge clk);
          tbl_req = '0;
        end
      join
      if (!cancelled) fail("scrub with a table write in its window not cancelled");
      tick(4);
      table_read(0, 113, r);
      if (r[36:0] != 37'h5) fail($sformatf("stream 113 reads %h after the cancelled scrub", r));

      // a generated number between read and write-back cancels the write-back
      dut.u_seq_ram.flip_stored_bit(80, 7);
      fork
        send(80, 13'b11000, 1'b0, 0, 2, 1'b1);
        begin
          @(negedge clk);
          scrub(1, 80, cancelled);
        end
      join
      if (!cancelled) fail("scrub with a generated number in its window not cancelled");
      for (int n = 0; n < 4; n++) send(80, 13'b11000, 1'b0, 0, 2, 1'b1);
      drain();
      table_read(5, 80, r);
      if (r[15:0] != 16'(gen_next[80])) fail($sformatf("generation counter reads %0d", r[15:0]));
    endtask

    task automatic run();
      test_random_members();
      test_distance();
      test_back_to_back();
      test_not_admitted();
      test_match();
      test_tagless();
      test_generation();
      test_replication();
      test_timeout();
      test_latent();
      test_disagree();
      test_clear();
      test_scrub();
    endtask
  endclass

  initial begin
    frer_tests tests;
    in_valid = 1'b0;
    in_desc = '0;
    out_ready = 1'b1;
    repl_re = 1'b0;
    repl_stream = '0;
    ptp_now = '0;
    tbl_req = '0;
    scrub_req = '0;
    ns_per_cycle = 0;
    cycle = 0;
    errors = 0;
    frames_checked = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    tests = new();
    tests.run();
    if (errors == 0) begin
      $display("PASS: tb_frer %0d frames checked, %0d fault events", frames_checked,
               fault_log.size());
    end else begin
      $display("FAIL: tb_frer %0d errors", errors);
    end
    $finish;
  end

endmodule
