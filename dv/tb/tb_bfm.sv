`timescale 1ps / 1ps

// register file behind the AXI4-Lite master, with random ready delays
module tb_bfm_regfile (
    input logic clk,
    input logic rst_n,
    tsn_axil_if bus
);
  localparam int NumRegs = 16;

  logic [NumRegs-1:0][31:0] regs;
  logic [15:0] aw_addr;
  logic aw_held;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  logic w_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs <= '0;
      aw_held <= 0;
      w_held <= 0;
      bus.awready <= 0;
      bus.wready <= 0;
      bus.bvalid <= 0;
      bus.bresp <= 0;
      bus.arready <= 0;
      bus.rvalid <= 0;
      bus.rresp <= 0;
      bus.rdata <= 0;
    end else begin
      logic [NumRegs-1:0][31:0] next;
      next = regs;
      bus.awready <= !aw_held && ($urandom % 4 != 0);
      bus.wready <= !w_held && ($urandom % 4 != 0);
      bus.arready <= !bus.rvalid && ($urandom % 4 != 0);
      if (bus.awvalid && bus.awready) begin
        aw_addr <= bus.awaddr;
        aw_held <= 1;
        bus.awready <= 0;
      end
      if (bus.wvalid && bus.wready) begin
        w_data <= bus.wdata;
        w_strb <= bus.wstrb;
        w_held <= 1;
        bus.wready <= 0;
      end
      if (bus.bvalid && bus.bready) bus.bvalid <= 0;
      if (aw_held && w_held && !bus.bvalid) begin
        if (aw_addr[15:2] < NumRegs) begin
          for (int b = 0; b < 4; b++) if (w_strb[b]) next[aw_addr[5:2]][8*b+:8] = w_data[8*b+:8];
          bus.bresp <= 2'b00;
        end else begin
          bus.bresp <= 2'b10;
        end
        bus.bvalid <= 1;
        aw_held <= 0;
        w_held <= 0;
      end
      // the write of this cycle is visible to a read of the same cycle
      if (bus.rvalid && bus.rready) bus.rvalid <= 0;
      if (bus.arvalid && bus.arready) begin
        bus.rvalid <= 1;
        bus.rdata <= bus.araddr[15:2] < NumRegs ? next[bus.araddr[5:2]] : 32'hDEAD_BEEF;
        bus.rresp <= bus.araddr[15:2] < NumRegs ? 2'b00 : 2'b10;
        bus.arready <= 0;
      end
      regs <= next;
    end
  end
endmodule

module tb_bfm;
  import tsn_tb_pkg::*;

  logic xg_clk = 0;
  logic g_clk = 0;
  logic core_clk = 0;
  logic rst_n = 0;
  int errors;

  always #3200 xg_clk = ~xg_clk;
  always #4000 g_clk = ~g_clk;
  always #937 core_clk = ~core_clk;

  tsn_xgmii_if xg (.clk(xg_clk));
  tsn_xgmii_if mx (.clk(xg_clk));
  tsn_gmii_if gm (.clk(g_clk));
  tsn_axil_if axil (.clk(core_clk));
  tsn_axis_if axis (.clk(core_clk));

  tb_bfm_regfile regfile (
      .clk(core_clk),
      .rst_n(rst_n),
      .bus(axil)
  );

  initial begin
    #2000000000;
    $display("FAIL tb_bfm watchdog");
    $finish;
  end

  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      $display("FAIL check: %s", what);
    end
  endtask

  function automatic bytes_t make(int len, int seed);
    bytes_t b;
    for (int i = 0; i < len - 4; i++) b.push_back(8'(i * 13 + seed));
    to_dpi(b);
    tsn_dpi_fcs_append(dpi_buf, len - 4);
    return from_dpi(len);
  endfunction

  task automatic test_xgmii();
    frame_list got = new();
    xgmii_driver drv = new(xg);
    xgmii_monitor mon = new(xg, 0, got);
    bytes_t sent[$];
    line_opts_t opts[$];
    realtime t0, t1;
    longint unsigned wire_bytes;
    fork
      drv.run();
      mon.run();
    join_none
    repeat (4) @(posedge xg_clk);

    // back-to-back random frames at line rate
    tsn_dpi_gen_init(5, PatUniform, 4, 64, 1522);
    t0 = $realtime;
    for (int k = 0; k < 200; k++) begin
      int n = tsn_dpi_gen_frame(k % 8, dpi_buf);
      bytes_t b = from_dpi(n);
      line_opts_t o = default_opts();
      sent.push_back(b);
      opts.push_back(o);
      wire_bytes += longint'(n) + 20;
      drv.send(b, o);
    end
    drv.idle_until_empty();
    repeat (4) @(posedge xg_clk);
    check(got.frames.size() == 200, $sformatf("xgmii frames %0d", got.frames.size()));
    t1 = got.frames[got.frames.size()-1].t_end;
    for (int k = 0; k < got.frames.size() && k < 200; k++) begin
      tb_frame f = got.frames[k];
      check(f.data == sent[k] && !f.err && !f.bad_preamble && !f.cut,
            $sformatf("xgmii frame %0d: %s", k, f.describe()));
      check(f.start_lane == 0 || f.start_lane == 4, "start lane");
      if (k > 0) check(f.gap_before >= 9 && f.gap_before <= 15, $sformatf("gap %0d", f.gap_before));
    end
    check(mon.dic_violations == 0, $sformatf("deficit idle violations %0d", mon.dic_violations));
    check(mon.min_gap == 9, $sformatf("min gap %0d", mon.min_gap));
    // line rate within the last word
    begin
      real used = real'(wire_bytes) * 0.8e3;
      real took = t1 - t0;
      $display("xgmii: %0d frames, %0d wire bytes in %0.1f ns (%0.4f of line rate), gaps %0d..%0d",
               got.frames.size(), wire_bytes, took / 1000.0, used / took, mon.min_gap, mon.max_gap);
      check(used / took > 0.999 && used / took <= 1.0001, "xgmii line rate");
    end

    // forced lanes, errors, lengths, endless
    got.frames.delete();
    sent.delete();
    opts.delete();
    for (int k = 0; k < 10; k++) begin
      line_opts_t o = default_opts();
      bytes_t b;
      case (k)
        0: begin
          o.start_lane = 4;
          o.min_gap = 1;
          b = make(64, k);
        end
        1: b = make(65, k);
        2: begin
          o.error_at = 30;
          b = make(100, k);
        end
        3: begin
          o.control_at = 70;
          b = make(100, k);
        end
        4: begin
          b = make(100, k);
          b[50] ^= 8'h01;
        end
        5: b = make(40, k);
        6: b = make(2000, k);
        7: begin
          o.no_terminate = 1;
          b = make(5000, k);
        end
        8: begin
          o.bad_preamble = 1;
          b = make(80, k);
        end
        default: begin
          o.start_lane = 0;
          b = make(1522, k);
        end
      endcase
      sent.push_back(b);
      opts.push_back(o);
      drv.send(b, o);
    end
    drv.idle_until_empty();
    repeat (4) @(posedge xg_clk);
    check(got.frames.size() == 10, $sformatf("xgmii special frames %0d", got.frames.size()));
    if (got.frames.size() == 10) begin
      check(got.frames[0].start_lane == 4 && got.frames[0].data == sent[0], "lane 4 start");
      check(got.frames[1].data == sent[1] && got.frames[1].gap_before >= 5 &&
                got.frames[1].gap_before <= 8, $sformatf(
            "minimum gap %0d", got.frames[1].gap_before));
      check(got.frames[2].err && got.frames[2].wire_len == 99, "error character");
      check(got.frames[3].err && got.frames[3].wire_len == 99, "other control character");
      check(!got.frames[4].err && got.frames[4].data == sent[4], "bad fcs carried");
      to_dpi(got.frames[4].data);
      check(tsn_dpi_fcs_ok(dpi_buf, 100) == 0, "fcs detected as bad");
      check(got.frames[5].wire_len == 40 && !got.frames[5].cut, "runt");
      check(got.frames[6].cut && got.frames[6].wire_len == 2000 && !got.frames[6].err, "oversize");
      check(got.frames[7].cut && got.frames[7].no_end && got.frames[7].wire_len >= 5000,
            $sformatf("endless %s", got.frames[7].describe()));
      check(got.frames[8].bad_preamble && got.frames[8].data == sent[8], "bad preamble");
      check(got.frames[9].start_lane == 0 && got.frames[9].data == sent[9], "max frame");
    end
    check(mon.lane_violations == 0 && mon.data_outside == 0 && mon.odd_chars == 0,
          "xgmii idle stream");
  endtask

  task automatic test_gmii();
    frame_list got = new();
    gmii_driver drv = new(gm);
    gmii_monitor mon = new(gm, 8, got);
    bytes_t sent[$];
    fork
      drv.run();
      mon.run();
    join_none
    repeat (4) @(posedge g_clk);
    for (int k = 0; k < 20; k++) begin
      line_opts_t o = default_opts();
      bytes_t b = make(64 + k * 70, k);
      if (k == 5) o.error_at = 10;
      if (k == 6) o.bad_preamble = 1;
      sent.push_back(b);
      drv.send(b, o);
    end
    drv.idle_until_empty();
    repeat (4) @(posedge g_clk);
    check(got.frames.size() == 20, $sformatf("gmii frames %0d", got.frames.size()));
    for (int k = 0; k < got.frames.size(); k++) begin
      tb_frame f = got.frames[k];
      check(f.data == sent[k], $sformatf("gmii frame %0d bytes", k));
      check(f.err == (k == 5), $sformatf("gmii frame %0d rx_er", k));
      check(f.bad_preamble == (k == 6), $sformatf("gmii frame %0d preamble", k));
      if (k > 0) check(f.gap_before == 12, $sformatf("gmii gap %0d", f.gap_before));
    end
  endtask

  // mPackets through the line driver, the monitor and the MAC merge decoder
  task automatic send_packets(xgmii_driver drv, mm_packet parts[$], int skip = -1);
    foreach (parts[k]) begin
      line_opts_t o = default_opts();
      if (k == skip) continue;
      o.smd = parts[k].smd;
      drv.send(parts[k].data, o);
    end
  endtask

  task automatic test_merge();
    frame_list got = new();
    frame_list sent_wire = new();
    xgmii_driver drv = new(mx);
    mm_decoder rx = new(got, 0, 0);
    mm_decoder tx = new(sent_wire, 0, 1);
    xgmii_monitor mon = new(mx, 0, rx);
    mm_encoder enc = new();
    mm_packet parts[$];
    bytes_t frames[$];
    int cuts[$];
    int bad_before;
    fork
      drv.run();
      mon.run();
    join_none
    repeat (4) @(posedge xg_clk);

    // a frame preempted five times, an express frame between every two mPackets
    frames.push_back(make(700, 1));
    cuts = '{100, 200, 300, 400, 500};
    enc.split(frames[0], cuts, parts);
    foreach (parts[k]) begin
      line_opts_t o = default_opts();
      o.smd = parts[k].smd;
      drv.send(parts[k].data, o);
      if (k < 5) begin
        bytes_t x = make(64 + k, 10 + k);
        frames.push_back(x);
        drv.send(x, default_opts());
      end
    end
    drv.idle_until_empty();
    repeat (4) @(posedge xg_clk);
    check(got.frames.size() == 6, $sformatf("merge: %0d frames out, expected 6", got.frames.size()));
    if (got.frames.size() == 6) begin
      for (int k = 0; k < 5; k++) check(got.frames[k].data == frames[k+1], "merge: express frame");
      check(got.frames[5].data == frames[0] && !got.frames[5].err, "merge: reassembled frame");
    end
    check(rx.reassembled == 1 && rx.fragments_received == 5 && rx.assembly_errors == 0 &&
          rx.smd_errors == 0, "merge: counters of a good frame");

    // errors of the receive table, one per frame, counted as the specification gives them
    got.frames.delete();
    parts.delete();
    enc.split(make(300, 2), '{100, 200}, parts);
    parts[1].data[50] ^= 8'h01;
    send_packets(drv, parts);
    parts.delete();
    enc.split(make(300, 3), '{100, 200}, parts);
    parts[1].data[0] = FragCount[2];
    send_packets(drv, parts);
    parts.delete();
    enc.split(make(300, 4), '{100, 200}, parts);
    send_packets(drv, parts, 1);
    parts.delete();
    enc.split(make(300, 5), '{100, 200}, parts);
    send_packets(drv, parts, 2);
    parts.delete();
    enc.split(make(300, 6), '{100}, parts);
    parts[0].smd = 8'hA5;
    send_packets(drv, parts);
    parts.delete();
    enc.split(make(300, 7), '{150}, parts);
    send_packets(drv, parts);
    drv.idle_until_empty();
    repeat (4) @(posedge xg_clk);
    // bad mCRC: assembly error, the rest orphaned; wrong count: assembly error, the rest
    // orphaned; missing continuation: assembly error on the next; missing final: the frame is
    // kept through the undefined SMD-S that follows, then the wrong count of its continuation
    check(rx.assembly_errors == 4, $sformatf("merge: %0d assembly errors, expected 4", rx.assembly_errors));
    check(rx.smd_errors == 3, $sformatf("merge: %0d SMD errors, expected 3", rx.smd_errors));
    check(rx.reassembled == 2, $sformatf("merge: %0d reassembled, expected 2", rx.reassembled));
    check(got.frames.size() == 5 && got.frames[4].data.size() == 300 && !got.frames[4].err,
          $sformatf("merge: %0d frames after the errors, the last one good", got.frames.size()));

    // the transmit checks flag every violation
    mon.sink = tx;
    parts.delete();
    enc.split(make(300, 8), '{30, 200}, parts);
    send_packets(drv, parts);
    parts.delete();
    enc.frame_count = 2;
    enc.split(make(300, 9), '{100, 250}, parts);
    send_packets(drv, parts);
    drv.idle_until_empty();
    repeat (4) @(posedge xg_clk);
    check(tx.violations == 3, $sformatf("merge: %0d transmit violations, expected 3 (%s)", tx.violations,
                                        tx.first_violation));

    // verify and respond
    mon.sink = rx;
    bad_before = rx.bad_checks;
    parts.delete();
    parts.push_back(enc.verify_packet(0));
    send_packets(drv, parts);
    drv.idle_until_empty();
    repeat (4) @(posedge xg_clk);
    check(rx.verifies == 1 && rx.bad_checks == bad_before, "merge: verify recognized");
  endtask

  task automatic test_axil();
    axil_master m = new(axil);
    bit [31:0] model[16];
    bit [31:0] data;
    bit [1:0] resp, bresp;
    m.init();
    @(posedge core_clk);
    for (int k = 0; k < 200; k++) begin
      int a = $urandom % 16;
      if ($urandom % 2) begin
        bit [31:0] v = $urandom;
        bit [3:0] strb = 4'($urandom);
        m.write(16'(a * 4), v, resp, strb);
        for (int b = 0; b < 4; b++) if (strb[b]) model[a][8*b+:8] = v[8*b+:8];
        check(resp == 0, "write response");
      end else begin
        m.read(16'(a * 4), data, resp);
        check(resp == 0 && data == model[a], $sformatf("read %0d: %h want %h", a, data, model[a]));
      end
    end
    m.write(16'h0100, 1, resp);
    check(resp == 2'b10, "write outside the map answers SLVERR");
    m.read(16'h0100, data, resp);
    check(resp == 2'b10, "read outside the map answers SLVERR");
    m.write_and_read(16'h0008, 32'h1234_5678, 16'h0008, data, bresp, resp);
    check(bresp == 0 && resp == 0, "same cycle responses");
    check(m.errors == 0, "axil timeouts");
  endtask

  task automatic test_axis();
    frame_list got = new();
    axis_source src = new(axis);
    axis_sink snk = new(axis, 12, got);
    bytes_t sent[$];
    src.init();
    src.valid_percent = 70;
    snk.ready_percent = 60;
    fork
      snk.run();
    join_none
    @(posedge core_clk);
    for (int k = 0; k < 40; k++) begin
      bytes_t b = make(60 + ($urandom % 1460), k);
      sent.push_back(b);
      src.send(b, 128'(k));
    end
    // sends that begin whole clock periods after the last edge
    src.valid_percent = 100;
    for (int k = 40; k < 50; k++) begin
      bytes_t b = make(60 + ($urandom % 200), k);
      sent.push_back(b);
      #(1874 * (1 + k % 3));
      src.send(b, 128'(k));
    end
    repeat (20) @(posedge core_clk);
    check(got.frames.size() == 50, $sformatf("axis frames %0d", got.frames.size()));
    for (int k = 0; k < got.frames.size(); k++)
      check(got.frames[k].data == sent[k], $sformatf("axis frame %0d", k));
    check(snk.keep_violations == 0 && snk.stability_violations == 0, "axis protocol");
  endtask

  initial begin
    repeat (3) @(posedge core_clk);
    rst_n = 1;
    fork
      test_xgmii();
      test_gmii();
      test_axil();
      test_axis();
      test_merge();
    join
    if (errors == 0) $display("PASS tb_bfm");
    else $display("FAIL tb_bfm: %0d checks failed", errors);
    $finish;
  end
endmodule
