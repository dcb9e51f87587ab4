  // egress tags across a stop of preemption

  // A preemptable frame taken under active preemption waits behind hold while preemption stops,
  // and express frames pass it. Tags are set apart so that an event matched to the wrong frame
  // or an event one frame late fails in tx_check.
  task automatic tx_stop_waiting_tags(int port);
    tx_frame p = make_tx(1, TxNormal, $urandom_range(400, 64));
    tx_frame x[3];
    tx_frame after[6];
    time stopped;
    time deadline;
    int checked = tx_ts_checked[port];
    bit smd_start = 0;

    wait_tx_idle(port);
    queue_waiting(port, p);
    stop_preemption(port, stopped);

    // express frames pass the waiting frame
    foreach (x[n]) begin
      x[n] = make_tx(0, TxNormal, $urandom_range(300, 64));
      x[n].tag = p.tag + 4'(n + 1);
      queue_tx(port, x[n]);
    end
    deadline = $time + 50_000_000;
    while ($time < deadline && x[$size(x)-1].sent_time == 0) @(posedge clk_core);
    wait_core(20);
    hold[port] = 1'b0;

    // both FIFOs after the waiting frame
    foreach (after[n]) begin
      after[n] = make_tx(n % 2, TxNormal, $urandom_range(200, 64));
      after[n].tag = p.tag + 4'(n + 4);
      queue_tx(port, after[n]);
    end
    wait_tx_idle(port);

    foreach (x[n])
    if (x[n].sent_time == 0 || p.sent_time == 0 || x[n].sent_time > p.sent_time)
      fail($sformatf("port %0d: express frame %0d did not pass the waiting preemptable frame",
                     port, n));
    foreach (tx_log[port][i])
    if (tx_log[port][i].sfd_time == p.sent_time && smd_start_index(tx_log[port][i].code) >= 0)
      smd_start = 1;
    if (p.sent_time <= stopped || !smd_start)
      fail($sformatf("port %0d: waiting frame not sent with SMD-S after the stop", port));
    foreach (after[n])
    if (after[n].sent_time == 0) fail($sformatf("port %0d: frame %0d after the stop not sent", port, n));
    if (tx_ts_checked[port] - checked != $size(x) + $size(after) + 1)
      fail($sformatf("port %0d: %0d egress events matched across the stop, expected %0d", port,
                     tx_ts_checked[port] - checked, $size(x) + $size(after) + 1));
    restart_preemption(port);
  endtask
