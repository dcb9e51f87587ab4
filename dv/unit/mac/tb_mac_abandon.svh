  // preemptable frames abandoned before their first byte

  // Queue a preemptable frame behind hold and wait until the MAC merge has taken its first words.
  task automatic queue_waiting(int port, tx_frame p);
    int started_before = tx_started_count[port][1];
    time deadline = $time + 20_000_000;
    hold[port] = 1'b1;
    wait_core(20);
    queue_tx(port, p);
    while ($time < deadline && tx_started_count[port][1] == started_before) @(posedge clk_core);
    if (tx_started_count[port][1] == started_before)
      fail($sformatf("port %0d: frame behind hold not taken by the MAC merge", port));
    wait_core(port == PortXg ? 200 : 800);
  endtask

  // The frame must be reported withdrawn with nothing of it sent, no egress event and no errored
  // final fragment, and its copy must leave once, whole and with its own tag, after the gate opens.
  task automatic check_abandoned_whole(int port, tx_frame p, time t_queued, int events_before,
                                       int finals_before, string name);
    tx_frame copy;
    int withdrawn_before = tx_reports[port][1][ReportWithdrawn];
    int frames_before = tx_frames[port];
    time deadline = $time + 20_000_000;
    time t_open;

    // report of the abandon
    while ($time < deadline && tx_reports[port][1][ReportWithdrawn] == withdrawn_before)
      @(posedge clk_core);
    wait_core(port == PortXg ? 400 : 2000);
    if (tx_reports[port][1][ReportWithdrawn] != withdrawn_before + 1)
      fail($sformatf("port %0d %s: waiting frame not reported withdrawn", port, name));
    if (tx_model[port].errored_finals != finals_before)
      fail($sformatf("port %0d %s: errored final fragment for a frame never started", port, name));
    if (smd_packets_between(port, t_queued, $time, 1) != 0)
      fail($sformatf("port %0d %s: mPacket on the wire around the close", port, name));
    if (tx_events[port][1].size() != events_before)
      fail($sformatf("port %0d %s: %0d egress events for the abandoned frame", port, name,
                     tx_events[port][1].size() - events_before));
    tx_withdrawn_expected[port][1]++;
    if (tx_exp[port][1].size() != 0 && tx_exp[port][1][0] == p)
      void'(tx_exp[port][1].pop_front());
    else fail($sformatf("port %0d %s: abandoned frame not at the head of its FIFO", port, name));

    // resume and resend in the next window
    while (tx_cur[port][1] == p) @(posedge clk_core);
    @(negedge clk_core);
    tx_resume[port][1] = 1'b1;
    @(negedge clk_core);
    tx_resume[port][1] = 1'b0;
    wait_core(port == PortXg ? 2000 : 8000);
    hold[port] = 1'b0;
    wait_core(port == PortXg ? 2000 : 8000);
    t_open = $time;
    pre_open[port] = 1'b1;
    copy = make_tx(1, TxNormal, 64);
    copy.data = p.data;
    copy.tag = p.tag + 4'd1;
    queue_tx(port, copy);
    wait_tx_idle(port);
    if (copy.sent_time == 0 || copy.sent_time < t_open)
      fail($sformatf("port %0d %s: copy of the abandoned frame not sent after the gate opened",
                     port, name));
    if (tx_frames[port] != frames_before + 1)
      fail($sformatf("port %0d %s: %0d frames after the abandon, expected the copy alone", port,
                     name, tx_frames[port] - frames_before));
  endtask

  // Four frames in a row wait behind hold and are abandoned at the close without a link loss, so
  // a tag left in the queue by any of them shifts the tags of the copies and fills the queue.
  task automatic tx_abandon_waiting(int port);
    for (int n = 0; n < 4; n++) begin
      tx_frame p = make_tx(1, TxNormal, $urandom_range(300, 64));
      int events_before;
      int finals_before;
      time t_queued;
      wait_tx_idle(port);
      t_queued = $time;
      events_before = tx_events[port][1].size();
      finals_before = tx_model[port].errored_finals;
      queue_waiting(port, p);
      if (tx_in_frame[port])
        fail($sformatf("port %0d: frame on the wire while the preemptable frame waits", port));
      pre_open[port] = 1'b0;
      check_abandoned_whole(port, p, t_queued, events_before, finals_before,
                            $sformatf("waiting abandon %0d", n));
    end
  endtask

  // Hold and the gate of the class fall together, so the close reaches the MAC merge in the
  // transmit cycle in which the waiting frame could start.
  task automatic tx_abandon_at_release(int port);
    for (int n = 0; n < 3; n++) begin
      tx_frame p = make_tx(1, TxNormal, n == 0 ? 66 : $urandom_range(400, 64));
      int events_before;
      int finals_before;
      time t_queued;
      wait_tx_idle(port);
      t_queued = $time;
      events_before = tx_events[port][1].size();
      finals_before = tx_model[port].errored_finals;
      queue_waiting(port, p);
      @(negedge clk_core);
      hold[port] = 1'b0;
      pre_open[port] = 1'b0;
      check_abandoned_whole(port, p, t_queued, events_before, finals_before,
                            $sformatf("close at the release %0d", n));
    end
  endtask
