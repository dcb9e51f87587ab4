  // short preemptable frames offered whole behind a frame in transmission

  // preemptable starts and end words offered behind another frame's end, seen inside the port
  time mac_pre_start_time[NumPorts] = '{default: 0};
  bit mac_end_behind[NumPorts] = '{default: 0};

  always @(negedge clk_tx[PortXg]) begin
    if (u_xg.u_mm_tx.op_valid && u_xg.u_mm_tx.op_ready && u_xg.u_mm_tx.op_start &&
        u_xg.u_mm_tx.op_preempt)
      mac_pre_start_time[PortXg] = $time;
    if (u_xg.u_mm_tx.in_valid[1] && u_xg.u_mm_tx.in_eof[1] && u_xg.u_mm_tx.eof_count_q != '0)
      mac_end_behind[PortXg] = 1;
  end

  always @(negedge clk_tx[PortG]) begin
    if (u_g.u_mm_tx.op_valid && u_g.u_mm_tx.op_ready && u_g.u_mm_tx.op_start &&
        u_g.u_mm_tx.op_preempt)
      mac_pre_start_time[PortG] = $time;
    if (u_g.u_mm_tx.in_valid[1] && u_g.u_mm_tx.in_eof[1] && u_g.u_mm_tx.eof_count_q != '0)
      mac_end_behind[PortG] = 1;
  end

  // The first frame waits behind hold until the look-ahead buffer is full, so the transmit MAC
  // offers every word of the short frame behind it, its end word included, before the first one
  // ends. Hold returns while the first frame is on the line and falls again only after the gate
  // of the class has closed, so the second frame must be abandoned unstarted.
  task automatic tx_abandon_behind(int port);
    for (int n = 0; n < 3; n++) begin
      tx_frame ahead = make_tx(1, TxNormal, n == 0 ? 123 : $urandom_range(123, 100));
      tx_frame p = make_tx(1, TxNormal, n == 0 ? 64 : $urandom_range(80, 64));
      string name = $sformatf("frame behind a frame %0d", n);
      int started_before;
      int withdrawn_before;
      int events_before;
      int finals_before;
      int frames_before;
      time deadline;
      time t_release;
      time t_close;
      time t_open;
      tx_frame copy;

      wait_tx_idle(port);
      started_before = tx_started_count[port][1];
      withdrawn_before = tx_reports[port][1][ReportWithdrawn];
      finals_before = tx_model[port].errored_finals;
      deadline = $time + 40_000_000;

      // both frames written behind hold
      hold[port] = 1'b1;
      wait_core(20);
      queue_tx(port, ahead);
      queue_tx(port, p);
      while ($time < deadline && tx_started_count[port][1] == started_before) @(posedge clk_core);
      wait_core(port == PortXg ? 200 : 800);
      if (tx_started_count[port][1] != started_before + 1)
        fail($sformatf("port %0d %s: first frame not taken alone behind hold", port, name));

      // release for the first frame only
      mac_end_behind[port] = 0;
      t_release = $time;
      @(negedge clk_core);
      hold[port] = 1'b0;
      while ($time < deadline && mac_pre_start_time[port] <= t_release) @(posedge clk_core);
      @(negedge clk_core);
      hold[port] = 1'b1;
      while ($time < deadline && (ahead.sent_time == 0 || tx_in_frame[port])) @(posedge clk_core);
      wait_core(port == PortXg ? 200 : 800);
      if (ahead.sent_time == 0)
        fail($sformatf("port %0d %s: first frame not sent", port, name));
      if (!mac_end_behind[port])
        fail($sformatf("port %0d %s: end word of the second frame not offered behind the first",
                       port, name));
      if (tx_started_count[port][1] != started_before + 2 || p.sent_time != 0 ||
          tx_in_frame[port])
        fail($sformatf("port %0d %s: second frame not taken and waiting at the close", port,
                       name));

      // close, then release hold with the gate still closed
      events_before = tx_events[port][1].size();
      frames_before = tx_frames[port];
      @(negedge clk_core);
      pre_open[port] = 1'b0;
      t_close = $time;
      wait_core(port == PortXg ? 400 : 2000);
      hold[port] = 1'b0;
      while ($time < deadline && tx_reports[port][1][ReportWithdrawn] == withdrawn_before)
        @(posedge clk_core);
      wait_core(port == PortXg ? 2000 : 8000);
      if (tx_reports[port][1][ReportWithdrawn] != withdrawn_before + 1)
        fail($sformatf("port %0d %s: waiting frame not reported withdrawn", port, name));
      if (smd_packets_between(port, t_close, $time, 1) != 0)
        fail($sformatf("port %0d %s: preemptable mPacket with the gate of its class closed", port,
                       name));
      if (tx_model[port].errored_finals != finals_before)
        fail($sformatf("port %0d %s: errored final fragment for a frame never started", port,
                       name));
      if (tx_events[port][1].size() != events_before)
        fail($sformatf("port %0d %s: %0d egress events for the abandoned frame", port, name,
                       tx_events[port][1].size() - events_before));
      if (tx_frames[port] != frames_before)
        fail($sformatf("port %0d %s: frame sent with the gate of its class closed", port, name));
      tx_withdrawn_expected[port][1]++;
      if (tx_exp[port][1].size() != 0 && tx_exp[port][1][0] == p)
        void'(tx_exp[port][1].pop_front());
      else if (p.sent_time == 0)
        fail($sformatf("port %0d %s: abandoned frame not at the head of its FIFO", port, name));

      // resume, reopen and send the copy once
      while (tx_cur[port][1] == p) @(posedge clk_core);
      @(negedge clk_core);
      tx_resume[port][1] = 1'b1;
      @(negedge clk_core);
      tx_resume[port][1] = 1'b0;
      wait_core(port == PortXg ? 2000 : 8000);
      t_open = $time;
      pre_open[port] = 1'b1;
      copy = make_tx(1, TxNormal, 64);
      copy.data = p.data;
      copy.tag = p.tag + 4'd1;
      queue_tx(port, copy);
      wait_tx_idle(port);
      if (copy.sent_time == 0 || copy.sent_time < t_open)
        fail($sformatf("port %0d %s: copy not sent after the gate opened", port, name));
      if (tx_frames[port] != frames_before + 1)
        fail($sformatf("port %0d %s: %0d frames after the abandon, expected the copy alone", port,
                       name, tx_frames[port] - frames_before));
    end
  endtask

  // Back-to-back short preemptable frames under active preemption, so every end word waits in
  // the transmit MAC until its frame has started.
  task automatic tx_preemptable_line_rate(int port, int count, output real utilization);
    int first;
    time t_start;
    wait_tx_idle(port);
    first = tx_log[port].size();
    for (int i = 0; i < count; i++)
      queue_tx(port, make_tx(1, TxNormal, $urandom_range(123, 64)));
    tx_wire_bytes[port] = 0;
    wait_tx_idle(port);

    // the span runs from the first preamble to the last end, without the gap after it
    t_start = tx_log[port][first].sfd_time - time'(7.0 * byte_ps(port));
    utilization = real'(tx_wire_bytes[port] - 12) * byte_ps(port) /
        real'(tx_log[port][$].end_time - t_start);
  endtask
