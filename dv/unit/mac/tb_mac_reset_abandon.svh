  // egress sfd events against the start delimiters on the wire
  time tx_sfd_times[NumPorts][$];

  always @(negedge clk_core) begin
    for (int p = 0; p < NumPorts; p++) if (rst_core_n && tx_sfd_valid[p]) tx_sfd_times[p].push_back($time);
  end

  // Every SFD and SMD-S on the wire gives one event to the core and an SMD-C gives none. The
  // window must begin and end with the port idle.
  function automatic void check_start_events(int port, time from, time to, string when);
    int events = 0;
    int starts = 0;
    int continuations = 0;
    foreach (tx_sfd_times[port][i])
    if (tx_sfd_times[port][i] >= from && tx_sfd_times[port][i] < to) events++;
    foreach (tx_log[port][i]) begin
      if (tx_log[port][i].sfd_time < from || tx_log[port][i].sfd_time >= to) continue;
      if (tx_log[port][i].code == Sfd || smd_start_index(tx_log[port][i].code) >= 0) starts++;
      else if (smd_cont_index(tx_log[port][i].code) >= 0) continuations++;
    end
    if (events != starts)
      fail($sformatf("port %0d %s: %0d egress sfd events for %0d SFD and SMD-S on the wire", port,
                     when, events, starts));
    if (continuations == 0)
      fail($sformatf("port %0d %s: no SMD-C on the wire", port, when));
    $display("port %0d %s: %0d egress sfd events, %0d SFD and SMD-S, %0d SMD-C", port, when,
             events, starts, continuations);
  endfunction

  // core reset while an abandon is on its way to the transmit MAC
  localparam int TxEvents[3] = '{EvFragmentSent, EvHold, EvAbandoned};

  // The gate of a held remainder closes and the core reset follows after a few core cycles. The
  // core drives hold low and the gate open from its reset, as the scheduler does. Whichever comes
  // first, the frame must end on the wire and both FIFOs must send again after the reset.
  task automatic tx_abandon_in_core_reset(int port, int delay, output bit abandoned);
    tx_frame p = make_tx(1, TxNormal, 1522);
    tx_frame after[2];
    int withdrawn_before = tx_reports[port][1][ReportWithdrawn];
    int aborts_at_reset[NumPorts];
    int counts_before[8];
    int model_before[8];
    int withdrawn;
    time deadline;
    string name = $sformatf("reset %0d core cycles after the close", delay);

    wait_tx_idle(port);
    snapshot(port, counts_before);
    expected_counts(port, model_before);
    queue_tx(port, p);
    wait_in_mpacket(port, 200, 1, 50_000_000);
    hold[port] = 1'b1;
    wait_core(port == PortXg ? 400 : 2000);
    if (tx_in_frame[port]) fail($sformatf("port %0d %s: remainder not held", port, name));

    // close, then reset
    for (int q = 0; q < NumPorts; q++) begin
      mark_tx_stale(q);
      tx_window[q] = 1;
      aborts_at_reset[q] = tx_aborts[q];
    end
    @(negedge clk_core);
    pre_open[port] = 1'b0;
    repeat (delay) @(negedge clk_core);
    rst_core_n = 1'b0;
    hold[port] = 1'b0;
    pre_open[port] = 1'b1;
    wait_core(100);
    for (int q = 0; q < NumPorts; q++) drop_tx_stale(q);
    @(posedge clk_core);
    rst_core_n = 1'b1;

    // one frame on each FIFO after the reset
    for (int c = 0; c < 2; c++) begin
      after[c] = make_tx(c, TxNormal, $urandom_range(300, 64));
      queue_tx(port, after[c]);
    end
    deadline = $time + (port == PortXg ? 4_000_000 : 40_000_000);
    while ($time < deadline && (after[0].sent_time == 0 || after[1].sent_time == 0))
      @(posedge clk_core);
    for (int c = 0; c < 2; c++)
    if (after[c].sent_time == 0)
      fail($sformatf("port %0d %s: frame of FIFO %0d not sent after the reset", port, name, c));
    abandoned = 0;
    if (after[0].sent_time == 0 || after[1].sent_time == 0) return;
    wait_tx_idle(port);
    for (int q = 0; q < NumPorts; q++) begin
      tx_unreported[q] += tx_aborts[q] - aborts_at_reset[q];
      tx_window[q] = 0;
    end

    // The report of an abandon taken before the clear may reach the core before its reset, and
    // the start of the abandoned frame is not reported otherwise.
    withdrawn = tx_reports[port][1][ReportWithdrawn] - withdrawn_before;
    if (withdrawn > 1)
      fail($sformatf("port %0d %s: %0d withdrawn reports for one frame", port, name, withdrawn));
    tx_withdrawn_expected[port][1] += withdrawn;
    tx_flexible[port]++;

    // Transmit events that crossed while the core was in reset are lost with its counters, so
    // the counts are taken up again from the model.
    begin
      int want[8];
      expected_counts(port, want);
      foreach (TxEvents[i]) begin
        automatic int k = TxEvents[i];
        if (mm_count[port][k] - counts_before[k] > want[k] - model_before[k])
          fail($sformatf("port %0d %s: %0d %s counted, model %0d", port, name,
                         mm_count[port][k] - counts_before[k], EvName[k],
                         want[k] - model_before[k]));
        mm_count[port][k] = want[k];
      end
      abandoned = want[EvAbandoned] != model_before[EvAbandoned];
    end
    $display("port %0d %s: remainder ended by %s", port, name,
             abandoned ? "its errored final fragment" : "an error at the reset");
  endtask

  // The sweep must reach both outcomes, so that it spans the transmit cycle in which the close
  // is first seen by the port.
  task automatic tx_abandon_in_core_reset_sweep(int port);
    int abandons = 0;
    for (int delay = 0; delay < 10; delay++) begin
      bit abandoned;
      tx_abandon_in_core_reset(port, delay, abandoned);
      abandons += int'(abandoned);
    end
    if (abandons == 0 || abandons == 10)
      fail($sformatf("port %0d: %0d of 10 phases ended the remainder by an abandon", port,
                     abandons));
  endtask
