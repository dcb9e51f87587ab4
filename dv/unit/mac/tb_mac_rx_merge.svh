  // ---------------------------------------------------------------- MAC merge receive cases

  // MAC merge counters of table port 13, fed by the events of the two ports
  localparam int LinePorts = line_ports(CfgDefault);
  localparam bit [3:0] SelReceive = 4'd1;
  localparam bit [3:0] SelTransmit = 4'd2;

  tbl_req_t mm_tbl_req = '0;
  tbl_rsp_t mm_tbl_rsp;
  mm_events_t [LinePorts-1:0] mm_events_all;
  verify_state_e [LinePorts-1:0] mm_state_all;
  logic [LinePorts-1:0] mm_active_all;
  mm_cfg_t [LinePorts-1:0] mm_table_cfg;
  logic [LinePorts-1:0][NumClasses-1:0] mm_table_classes;
  fault_t mm_table_fault;

  always_comb begin
    mm_events_all = '0;
    mm_state_all  = '{default: MmVerifyDisabled};
    mm_active_all = '0;
    for (int p = 0; p < NumPorts; p++) begin
      mm_events_all[p] = mm_events[p];
      mm_state_all[p]  = mm_state[p];
      mm_active_all[p] = mm_active[p];
    end
  end

  tsn_mm_regs u_mm_regs (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .tbl_req      (mm_tbl_req),
      .tbl_rsp      (mm_tbl_rsp),
      .mm_cfg       (mm_table_cfg),
      .class_preempt(mm_table_classes),
      .mm_state     (mm_state_all),
      .mm_active    (mm_active_all),
      .mm_events    (mm_events_all),
      .fault        (mm_table_fault)
  );

  // The table counters start at the last core reset, so the events counted before it are kept
  // as a base.
  int mm_table_base[NumPorts][8] = '{default: 0};

  always @(posedge rst_core_n) begin
    for (int p = 0; p < NumPorts; p++) for (int k = 0; k < 8; k++) mm_table_base[p][k] = mm_count[p][k];
  end

  always @(negedge clk_core) begin
    if (rst_core_n && mm_table_fault.valid)
      fail($sformatf("MAC merge table fault, index 0x%04h", mm_table_fault.index));
  end

  task automatic mm_table_read(int port, bit [3:0] sel, output bit [127:0] data);
    @(negedge clk_core);
    mm_tbl_req = '{valid: 1'b1, write: 1'b0, table_sel: sel, index: 16'(port), wdata: '0};
    @(negedge clk_core);
    mm_tbl_req = '0;
    if (!mm_tbl_rsp.valid || mm_tbl_rsp.error)
      fail($sformatf("port %0d: MAC merge table read of select %0d, valid %0b error %0b", port, sel,
                     mm_tbl_rsp.valid, mm_tbl_rsp.error));
    data = mm_tbl_rsp.rdata;
  endtask

  function automatic int spec_state(verify_state_e state);
    case (state)
      MmVerifyDisabled: return 0;
      MmVerifyInitial: return 1;
      MmVerifyVerifying: return 2;
      MmVerifySucceeded: return 3;
      default: return 4;
    endcase
  endfunction

  // counters and status read from the table against the models, once the port is quiet
  task automatic check_mm_table(int port, string when);
    bit [127:0] receive;
    bit [127:0] transmit;
    int want[8];
    int got[7];
    expected_counts(port, want);
    mm_table_read(port, SelReceive, receive);
    mm_table_read(port, SelTransmit, transmit);
    for (int k = 0; k < 4; k++) got[k] = int'(receive[32*k+:32]);
    for (int k = 0; k < 3; k++) got[EvFragmentSent+k] = int'(transmit[32*k+:32]);
    for (int k = 0; k < 7; k++)
    if (got[k] != want[k] - mm_table_base[port][k])
      fail($sformatf("port %0d %s: table port 13 shows %0d %s, model %0d", port, when, got[k],
                     EvName[k], want[k] - mm_table_base[port][k]));
    if (int'(transmit[98:96]) != spec_state(mm_state[port]) || transmit[99] != mm_active[port] ||
        transmit[127:100] != '0)
      fail($sformatf("port %0d %s: table status 0x%0h, verify state %s active %0b", port, when,
                     transmit[127:96], mm_state[port].name(), mm_active[port]));
  endtask

  // expected frames of the preemptable stream
  // A frame longer than CutBytes leaves cut at CutBytes and is not counted as reassembled. A
  // discarded partial frame of eight bytes or more has started on the stream and must end there.
  int rx_long_reassembled[NumPorts] = '{default: 0};
  int rx_reassembled_seen[NumPorts] = '{default: 0};

  function automatic void rx_expect_stream(int port, tb_frame t, rx_frame e);
    bit completed = rx_model[port].reassembled != rx_reassembled_seen[port];
    rx_reassembled_seen[port] = rx_model[port].reassembled;
    if (e.kind == KindPartial && t.data.size() >= 8) e.optional = 0;
    if (t.data.size() <= CutBytes) return;
    e.kind = KindOver;
    e.optional = 0;
    rx_expected_cuts[port]++;
    if (completed && !t.err) rx_long_reassembled[port]++;
  endfunction

  function automatic int rx_long_count(int port);
    return rx_long_reassembled[port];
  endfunction

  function automatic rx_frame queue_rx_part(int port, mm_packet m);
    rx_frame f = new();
    f.kind = KindPacket;
    f.err_pos = -1;
    f.code = m.smd;
    f.data = m.data;
    queue_rx(port, f);
    return f;
  endfunction

  function automatic void split_at(int port, int length, int cuts[$], ref mm_packet parts[$]);
    bytes_t data = random_frame(length);
    parts.delete();
    rx_enc[port].split(data, cuts, parts);
  endfunction

  // frames at and past CutBytes, completed, failed and discarded after the cut
  task automatic rx_long_frames(int port);
    int earlier[8];
    mm_packet a[$];
    int n;

    snapshot(port, earlier);
    split_at(port, CutBytes, '{700}, a);
    queue_rx_packet(port, a[0]);
    queue_express(port, 64);
    queue_rx_packet(port, a[1]);
    wait_rx_idle(port);
    check_case(port, "frame of CutBytes", earlier, 0, 0, 1, 1);

    snapshot(port, earlier);
    split_at(port, CutBytes + 1, '{700}, a);
    queue_rx_packet(port, a[0]);
    queue_express(port, 64);
    queue_rx_packet(port, a[1]);
    rx_good_frame(port);
    wait_rx_idle(port);
    check_case(port, "frame one byte over CutBytes", earlier, 0, 0, 1, 2);

    snapshot(port, earlier);
    split_at(port, 1800, '{600, 1200}, a);
    foreach (a[k]) begin
      queue_rx_packet(port, a[k]);
      if (k < 2) queue_express(port, 100);
    end
    rx_good_frame(port);
    wait_rx_idle(port);
    check_case(port, "long frame", earlier, 0, 0, 1, 3);

    snapshot(port, earlier);
    split_at(port, 1800, '{600, 1200}, a);
    n = a[2].data.size();
    a[2].data[n-1] ^= 8'h10;
    foreach (a[k]) queue_rx_packet(port, a[k]);
    rx_good_frame(port);
    wait_rx_idle(port);
    check_case(port, "long frame with a bad FCS", earlier, 1, 0, 1, 3);

    // the partial frame holds 1,600 bytes when the wrong count discards it
    snapshot(port, earlier);
    split_at(port, 2400, '{800, 1600, 2000}, a);
    queue_rx_packet(port, a[0]);
    queue_rx_packet(port, a[1]);
    queue_rx_packet(port, a[3]);
    rx_good_frame(port);
    wait_rx_idle(port);
    check_case(port, "long frame with a lost continuation", earlier, 1, 0, 1, 3);

    if (rx_cuts[port] != rx_expected_cuts[port])
      fail($sformatf("port %0d: %0d cut events after the long frames, expected %0d", port,
                     rx_cuts[port], rx_expected_cuts[port]));
  endtask

  // The link falls while a continuation is on the wire and rises after it. An express frame sent
  // while the link is down passes.
  task automatic rx_link_loss_in_fragment(int port);
    int earlier[8];
    mm_packet a[$];
    rx_frame middle;
    time into = port == PortXg ? 200_000 : 2_000_000;

    snapshot(port, earlier);
    split_at(port, 1400, '{300, 1000}, a);
    queue_rx_packet(port, a[0]);
    middle = queue_rx_part(port, a[1]);
    queue_express(port, 64);
    while (middle.sfd_time == 0 || $time < middle.sfd_time + into) @(posedge clk_core);
    lose_link(port);
    restore_link(port);
    wait_rx_idle(port);
    queue_rx_packet(port, a[2]);
    rx_good_frame(port);
    wait_rx_idle(port);
    check_case(port, "link loss in a continuation", earlier, 1, 1, 1, 2);
  endtask

  // A receive reset with a frame in assembly clears it without a pulse of the receiver. The port
  // counts the assembly error on the core side, and the continuations after the reset find no
  // frame in assembly.
  task automatic rx_reset_in_assembly(int port);
    int earlier[8];
    mm_packet a[$];
    bytes_t data;

    snapshot(port, earlier);
    split_frame(port, 64 * 6 + 50, 3, 64, a, data);
    queue_rx_packet(port, a[0]);
    wait_rx_idle(port);
    rst_rx_n[port] = 1'b0;
    rx_seq[port] = 0;
    rx_tag_known[port] = 0;
    wait_core(20);
    rst_rx_n[port] = 1'b1;
    wait_core(200);
    clear_rx_events(port);
    rx_model[port].link_loss();
    for (int k = 1; k < 3; k++) queue_rx_packet(port, a[k]);
    queue_express(port, 64);
    rx_good_frame(port);
    wait_rx_idle(port);
    check_case(port, "receive reset in assembly", earlier, 1, 2, 1, 1);
  endtask

  task automatic rx_merge_cases(int port);
    rx_long_frames(port);
    rx_link_loss_in_fragment(port);
    rx_reset_in_assembly(port);
    check_mm_counts(port, "after the receive merge cases");
  endtask
