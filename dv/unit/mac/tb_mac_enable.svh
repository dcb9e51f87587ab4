  // transmit MAC merge when preemption becomes active

  // rise of active, end words taken and preemptable starts, seen inside the port
  time mac_active_rise[NumPorts] = '{default: 0};
  time mac_end_take[NumPorts] = '{default: 0};
  time mac_fifo_start[NumPorts] = '{default: 0};
  bit mac_fifo_start_smd[NumPorts] = '{default: 0};
  bit mac_enable_active_q[NumPorts] = '{default: 0};

  always @(negedge clk_tx[PortXg]) begin
    if (u_xg.u_mm_tx.active && !mac_enable_active_q[PortXg]) mac_active_rise[PortXg] = $time;
    mac_enable_active_q[PortXg] = u_xg.u_mm_tx.active;
    if (u_xg.u_mm_tx.push && u_xg.u_mm_tx.in_eof[1]) mac_end_take[PortXg] = $time;
    if (u_xg.u_mm_tx.op_valid && u_xg.u_mm_tx.op_ready && u_xg.u_mm_tx.op_start &&
        u_xg.u_mm_tx.op_fifo) begin
      mac_fifo_start[PortXg] = $time;
      mac_fifo_start_smd[PortXg] = u_xg.u_mm_tx.op_preempt;
    end
  end

  always @(negedge clk_tx[PortG]) begin
    if (u_g.u_mm_tx.active && !mac_enable_active_q[PortG]) mac_active_rise[PortG] = $time;
    mac_enable_active_q[PortG] = u_g.u_mm_tx.active;
    if (u_g.u_mm_tx.push && u_g.u_mm_tx.in_eof[1]) mac_end_take[PortG] = $time;
    if (u_g.u_mm_tx.op_valid && u_g.u_mm_tx.op_ready && u_g.u_mm_tx.op_start &&
        u_g.u_mm_tx.op_fifo) begin
      mac_fifo_start[PortG] = $time;
      mac_fifo_start_smd[PortG] = u_g.u_mm_tx.op_preempt;
    end
  end

  localparam int EnableResponds = 8;

  function automatic int responds_owed(int port);
    return port == PortXg ? int'(u_xg.u_mm_tx.responds_q) : int'(u_g.u_mm_tx.responds_q);
  endfunction

  // Preemption is left inactive, with verify_disable set or with verification in progress
  // towards a partner that does not answer.
  task automatic enable_setup(int port, bit by_verify);
    partner_mode[port] = 0;
    if (by_verify) begin
      int verifies = tx_model[port].verifies;
      time deadline = $time + 20_000_000;
      mm_configure(port, 1, 0, 0);
      while ($time < deadline && tx_model[port].verifies == verifies) @(posedge clk_core);
      wait_state(port, MmVerifyVerifying, 1_000_000, "after the first verify");
    end else begin
      mm_configure(port, 0, 1, 0);
      wait_state(port, MmVerifyDisabled, 1_000_000, "with preempt_enable clear");
    end
    wait_core(100);
    if (mm_active[port]) fail($sformatf("port %0d: preemption active before the case", port));
  endtask

  // A long express frame is on the line while verifies arrive, so the port owes a run of
  // responds, which go ahead of every frame. The preemptable frame is queued behind the express
  // frame and taken while the responds are sent, whole when it is short.
  task automatic enable_take(int port, tx_frame p, bit short_frame, string name,
                             output time taken);
    tx_frame x = make_tx(0, TxNormal, 1522);
    int started_before = tx_started_count[port][1];
    time deadline = $time + 50_000_000;
    time queued;
    wait_tx_idle(port);
    queued = $time;
    queue_tx(port, x);
    while ($time < deadline && !(tx_in_frame[port] && tx_wire_sfd[port] > queued))
      @(posedge clk_core);
    repeat (EnableResponds) queue_rx_packet(port, rx_enc[port].verify_packet(0));
    while ($time < deadline && responds_owed(port) < EnableResponds) @(posedge clk_core);
    if (responds_owed(port) < EnableResponds || x.sent_time != 0)
      fail($sformatf("port %0d %s: responds not owed while the express frame is sent", port,
                     name));

    queued = $time;
    queue_tx(port, p);
    while ($time < deadline && tx_started_count[port][1] == started_before) @(posedge clk_core);
    if (short_frame) begin
      while ($time < deadline && mac_end_take[port] < queued) @(posedge clk_core);
    end else begin
      wait_core(port == PortXg ? 40 : 300);
    end
    taken = $time;
    if (mac_fifo_start[port] > queued || responds_owed(port) == 0 || mm_active[port])
      fail($sformatf("port %0d %s: frame not taken and waiting before the activation", port,
                     name));
  endtask

  task automatic enable_activate(int port, bit by_verify, time taken, string name);
    time deadline = $time + 20_000_000;
    if (by_verify) queue_rx_packet(port, rx_enc[port].verify_packet(1));
    else mm_cfg[port].preempt_enable = 1'b1;
    while ($time < deadline && mac_active_rise[port] < taken) @(posedge clk_core);
    if (mac_active_rise[port] < taken)
      fail($sformatf("port %0d %s: preemption did not become active", port, name));
  endtask

  // A short frame taken whole before the activation leaves whole with an SFD, also with hold
  // asserted, and ends before the gate of its class closes. Hold falls after the close. The
  // look-ahead buffer holds 96 bytes, so a longer frame is not taken whole.
  task automatic tx_enable_whole(int port, bit by_verify);
    tx_frame p = make_tx(1, TxNormal, $urandom_range(96, 64));
    string name = by_verify ? "activation by verification" : "activation by preempt_enable";
    int responds = tx_model[port].responds;
    int frames_before;
    bit whole = 0;
    time taken;
    time t_hold;
    time t_close;
    time deadline;

    enable_setup(port, by_verify);
    enable_take(port, p, 1, name, taken);

    // hold ahead of or behind the activation
    if (!by_verify) begin
      @(negedge clk_core);
      hold[port] = 1'b1;
      t_hold = $time;
      wait_core(4);
    end
    enable_activate(port, by_verify, taken, name);
    if (by_verify) begin
      @(negedge clk_core);
      hold[port] = 1'b1;
      t_hold = $time;
    end

    // the close comes once the responds and the frame could have left
    deadline = $time + 20_000_000;
    while ($time < deadline && tx_model[port].responds < responds + EnableResponds)
      @(posedge clk_core);
    wait_core(p_wait(port, 200));
    @(negedge clk_core);
    pre_open[port] = 1'b0;
    t_close = $time;
    frames_before = tx_frames[port];
    wait_core(port == PortXg ? 400 : 2000);
    hold[port] = 1'b0;
    wait_core(p_wait(port, 400));

    if (mac_active_rise[port] > mac_fifo_start[port] || mac_fifo_start[port] < taken)
      fail($sformatf("port %0d %s: frame did not start after the activation", port, name));
    foreach (tx_log[port][i])
    if (tx_log[port][i].sfd_time == p.sent_time && tx_log[port][i].code == Sfd) whole = 1;
    if (p.sent_time == 0 || p.sent_time > t_close)
      fail($sformatf("port %0d %s: frame taken whole not sent ahead of the close", port, name));
    else if (!whole || mac_fifo_start_smd[port])
      fail($sformatf("port %0d %s: frame taken whole not sent whole with an SFD", port, name));
    else if (p.sent_time < t_hold)
      fail($sformatf("port %0d %s: frame sent before hold, hold not exercised", port, name));
    if (smd_packets_between(port, t_close, $time, 1) != 0 || tx_frames[port] != frames_before)
      fail($sformatf("port %0d %s: preemptable frame sent with the gate of its class closed", port,
                     name));
    if (tx_model[port].responds != responds + EnableResponds)
      fail($sformatf("port %0d %s: %0d responds to %0d verifies", port, name,
                     tx_model[port].responds - responds, EnableResponds));
    pre_open[port] = 1'b1;
    wait_tx_idle(port);
    restart_preemption(port);
  endtask

  // A longer frame has only its first words taken at the activation, so it is held and is
  // abandoned unstarted at the close like every frame taken under active preemption. A 110-byte
  // frame has no legal cut point but does not fit the look-ahead buffer either.
  task automatic tx_enable_partial(int port, int length);
    tx_frame p = make_tx(1, TxNormal, length);
    string name = "frame partly taken at the activation";
    int events_before = tx_events[port][1].size();
    int finals_before = tx_model[port].errored_finals;
    time t_queued = $time;
    time taken;

    enable_setup(port, 0);
    enable_take(port, p, 0, name, taken);
    @(negedge clk_core);
    hold[port] = 1'b1;
    wait_core(4);
    enable_activate(port, 0, taken, name);
    wait_core(p_wait(port, 8 * 84));
    @(negedge clk_core);
    pre_open[port] = 1'b0;
    check_abandoned_whole(port, p, t_queued, events_before, finals_before, name);
    restart_preemption(port);
  endtask
