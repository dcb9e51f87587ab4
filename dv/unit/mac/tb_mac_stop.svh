  // transmit MAC merge after preemption stops

  // status of the MAC merge and first words of preemptable frames taken, seen inside the port
  localparam time StopQuiet = 64 * CoreHalf;

  time mac_stop_time[NumPorts] = '{default: 0};
  time mac_pre_take_time[NumPorts] = '{default: 0};
  bit mac_active_q[NumPorts] = '{default: 0};

  always @(posedge clk_tx[PortXg]) begin
    if (mac_active_q[PortXg] && !u_xg.u_mm_tx.active) mac_stop_time[PortXg] = $time;
    mac_active_q[PortXg] = u_xg.u_mm_tx.active;
    if (u_xg.u_mm_tx.push && u_xg.u_mm_tx.in_sof[1]) mac_pre_take_time[PortXg] = $time;
  end

  always @(posedge clk_tx[PortG]) begin
    if (mac_active_q[PortG] && !u_g.u_mm_tx.active) mac_stop_time[PortG] = $time;
    mac_active_q[PortG] = u_g.u_mm_tx.active;
    if (u_g.u_mm_tx.push && u_g.u_mm_tx.in_sof[1]) mac_pre_take_time[PortG] = $time;
  end

  task automatic stop_preemption(int port, output time stopped);
    time deadline = $time + 2_000_000;
    time earlier = mac_stop_time[port];
    mm_cfg[port].preempt_enable = 1'b0;
    while (mac_stop_time[port] == earlier && $time < deadline) @(posedge clk_core);
    if (mac_stop_time[port] == earlier) fail($sformatf("port %0d: preemption did not stop", port));
    stopped = mac_stop_time[port];
  endtask

  task automatic restart_preemption(int port);
    mm_configure(port, 1, 1, 0);
    wait_state(port, MmVerifyDisabled, 1_000_000, "disabled");
    wait_active(port, 10_000_000);
  endtask

  // A frame that started with SMD-S is still preempted for express frames after the stop, and
  // the frame behind it leaves whole with an SFD.
  task automatic tx_stop_in_frame(int port);
    tx_frame p = make_tx(1, TxNormal, 1522);
    tx_frame q = make_tx(1, TxNormal, 300);
    tx_frame x[2];
    time stopped;
    int preempted_before = tx_model[port].preempted;
    int starts = 0;
    int whole_after = 0;
    time queued = $time;
    time deadline = $time + 50_000_000;
    queue_tx(port, p);
    while ($time < deadline && !(tx_in_frame[port] && tx_wire_sfd[port] > queued &&
                                 smd_start_index(tx_wire_code[port]) >= 0 &&
                                 $time > tx_wire_sfd[port] + time'(200.0 * byte_ps(port))))
      @(posedge clk_core);
    if ($time >= deadline) fail($sformatf("port %0d: first mPacket not on the wire", port));
    stop_preemption(port, stopped);
    foreach (x[n]) begin
      x[n] = make_tx(0, TxNormal, $urandom_range(200, 64));
      queue_tx(port, x[n]);
    end
    queue_tx(port, q);
    wait_tx_idle(port);

    if (tx_model[port].preempted != preempted_before + 1)
      fail($sformatf("port %0d: frame started with SMD-S not preempted after the stop", port));
    foreach (x[n])
    if (x[n].sent_time == 0 || q.sent_time == 0 || x[n].sent_time > q.sent_time)
      fail($sformatf("port %0d: express frame %0d not sent ahead of the next preemptable frame",
                     port, n));
    foreach (tx_log[port][i]) begin
      wire_packet_t w = tx_log[port][i];
      if (w.sfd_time <= stopped) continue;
      if (smd_start_index(w.code) >= 0) starts++;
      if (w.code == Sfd && w.sfd_time == q.sent_time) whole_after++;
    end
    if (starts != 0) fail($sformatf("port %0d: %0d SMD-S after preemption stopped", port, starts));
    if (whole_after != 1)
      fail($sformatf("port %0d: preemptable frame after the stop not sent whole", port));
    restart_preemption(port);
  endtask

  // No preemptable frame is taken within 32 core cycles of the stop, also when its permit
  // arrives at once.
  task automatic tx_stop_quiet(int port);
    tx_frame p = make_tx(1, TxNormal, 200);
    time stopped;
    wait_tx_idle(port);
    p.permit_hold = 1 << 30;
    queue_tx(port, p);
    while (tx_todo[port].size() != 0 || tx_cur[port][1] != null) @(posedge clk_core);
    wait_core(20);
    stop_preemption(port, stopped);
    p.permit_due = core_cycle;
    wait_tx_idle(port);
    if (p.sent_time == 0) fail($sformatf("port %0d: frame permitted at the stop not sent", port));
    else if (mac_pre_take_time[port] < stopped + StopQuiet)
      fail($sformatf("port %0d: preemptable frame taken %0d ps after preemption stopped", port,
                     mac_pre_take_time[port] - stopped));
    $display("port %0d: preemptable frame taken %0d ps after preemption stopped", port,
             mac_pre_take_time[port] - stopped);
    restart_preemption(port);
  endtask

  // While preemption is not active, an express frame that holds its permit starts ahead of a
  // preemptable frame that is ready, also when its own bytes arrive later.
  task automatic tx_stop_express_first(int port);
    tx_frame x = make_tx(0, TxNormal, $urandom_range(300, 64));
    tx_frame p = make_tx(1, TxNormal, $urandom_range(600, 64));
    time stopped;
    wait_tx_idle(port);
    stop_preemption(port, stopped);
    wait_core(100);
    x.stall_beat = 0;
    x.stall_cycles = 400;
    p.permit_hold = 60;
    queue_tx(port, x);
    queue_tx(port, p);
    wait_tx_idle(port);
    if (x.sent_time == 0 || p.sent_time == 0)
      fail($sformatf("port %0d: frames not sent without preemption", port));
    else if (p.sent_time < x.sent_time)
      fail($sformatf("port %0d: preemptable frame started ahead of a permitted express frame",
                     port));
    restart_preemption(port);
  endtask
