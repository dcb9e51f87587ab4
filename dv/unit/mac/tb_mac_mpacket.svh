  // verify and respond mPackets against the close of a permitted frame

  localparam int PermitMargin = 16;
  localparam int PreambleBytes = 8;
  localparam int GapBytes = 12;

  // the gate engine runs the lists of a port ahead of the MII by this much
  function automatic time gate_lead(int port);
    return port == PortXg ? 44_000 : 60_000;
  endfunction

  function automatic time wire_end(int port, time sfd_time);
    foreach (tx_log[port][i]) if (tx_log[port][i].sfd_time == sfd_time) return tx_log[port][i].end_time;
    return 0;
  endfunction

  function automatic time bytes_ps(int port, int bytes);
    return time'(real'(bytes) * byte_ps(port));
  endfunction

  task automatic wait_sent(int port, tx_frame f, time limit);
    time deadline = $time + limit;
    while ($time < deadline && f.sent_time == 0) @(posedge clk_core);
  endtask

  // The frame is permitted while a long express frame is on the wire, with a verify from the
  // partner received during it. The permit rule puts the close of its gate at the MII no earlier
  // than its own wire time and the margin after the end of the frame ahead, so a respond sent
  // between the two frames makes it end past the close.
  task automatic mpacket_partner(int port, int fifo);
    tx_frame x = make_tx(0, TxNormal, 1522);
    tx_frame f = make_tx(fifo, TxNormal, $urandom_range(300, 64));
    string name = fifo == 0 ? "express frame" : "preemptable frame sent whole";
    int responds = tx_model[port].responds;
    time deadline = $time + 50_000_000;
    time queued;
    time x_end;
    time f_end;
    time close;

    wait_tx_idle(port);
    queued = $time;
    queue_tx(port, x);
    while ($time < deadline && !(tx_in_frame[port] && tx_wire_sfd[port] > queued))
      @(posedge clk_core);
    queue_rx_packet(port, rx_enc[port].verify_packet(0));
    while ($time < deadline && responds_owed(port) == 0) @(posedge clk_core);
    queue_tx(port, f);

    wait_sent(port, f, 50_000_000);
    while ($time < deadline && tx_model[port].responds == responds) @(posedge clk_core);
    wait_tx_idle(port);
    x_end = wire_end(port, x.sent_time);
    f_end = wire_end(port, f.sent_time);
    if (x_end == 0 || f_end == 0) begin
      fail($sformatf("port %0d %s: frames not found on the wire", port, name));
      return;
    end
    if (f.permit_time == 0 || f.permit_time > x_end - bytes_ps(port, 200))
      fail($sformatf("port %0d %s: permit not held while the frame ahead was sent, the case is void",
                     port, name));
    close = x_end + bytes_ps(port, GapBytes + PreambleBytes + f.data.size() + PermitMargin);
    if (f_end > close)
      fail($sformatf("port %0d %s with a respond owed: %0d-byte frame ends %0d ps after the close of its gate at the MII",
                     port, name, f.data.size(), f_end - close));
    if (tx_model[port].responds != responds + 1)
      fail($sformatf("port %0d %s: %0d responds to one verify", port, name,
                     tx_model[port].responds - responds));
  endtask

  // On an idle line the close is no earlier than the lead, the frame's own bytes and the margin
  // after its permit. A control frame shows that the bound holds without an mPacket, then a frame
  // is permitted in the cycle after the port takes its own verify.
  function automatic void check_idle_close(int port, tx_frame f, string name);
    time f_end = wire_end(port, f.sent_time);
    time close = f.permit_time + gate_lead(port) +
        bytes_ps(port, PreambleBytes + f.data.size() + PermitMargin);
    if (f.sent_time == 0 || f_end == 0) fail($sformatf("port %0d %s: frame not sent", port, name));
    else if (f_end > close)
      fail($sformatf("port %0d %s: %0d-byte frame ends %0d ps after the close of its gate at the MII",
                     port, name, f.data.size(), f_end - close));
  endfunction

  task automatic mpacket_own_verify(int port);
    tx_frame control = make_tx(0, TxNormal, $urandom_range(300, 64));
    tx_frame f = make_tx(0, TxNormal, $urandom_range(300, 64));
    int verifies;
    time deadline;

    enable_setup(port, 1);
    verifies = tx_model[port].verifies;
    queue_tx(port, control);
    wait_tx_idle(port);
    check_idle_close(port, control, "control frame");

    f.permit_hold = 1 << 30;
    queue_tx(port, f);
    deadline = $time + 64'd1_500_000_000;
    while ($time < deadline && !(port == PortXg ? u_xg.u_mm_tx.verify_sent : u_g.u_mm_tx.verify_sent))
      @(posedge clk_core);
    if ($time >= deadline) begin
      fail($sformatf("port %0d: no verify sent within the verify time", port));
      f.permit_due = core_cycle;
    end else begin
      @(negedge clk_core);
      f.permit_due = core_cycle;
    end
    wait_sent(port, f, 10_000_000);
    wait_tx_idle(port);
    if (tx_model[port].verifies != verifies + 1)
      fail($sformatf("port %0d: %0d verifies around the permitted frame, expected 1", port,
                     tx_model[port].verifies - verifies));
    check_idle_close(port, f, "frame permitted as the own verify starts");
  endtask

  // A verify arrives while express frames are sent back to back, each permitted while the one
  // ahead is on the wire. The respond must leave within the shortest verify time of a partner,
  // while the frames still flow.
  task automatic mpacket_saturated(int port);
    int count = port == PortXg ? 1000 : 120;
    tx_frame frames[$];
    int responds = tx_model[port].responds;
    time deadline = $time + 64'd3_000_000_000;
    time owed;
    time answered;
    time last_start;

    wait_tx_idle(port);
    for (int n = 0; n < count; n++) begin
      frames.push_back(make_tx(0, TxNormal, 1522));
      queue_tx(port, frames[n]);
    end
    while ($time < deadline && frames[20].sent_time == 0) @(posedge clk_core);
    queue_rx_packet(port, rx_enc[port].verify_packet(0));
    while ($time < deadline && responds_owed(port) == 0) @(posedge clk_core);
    owed = $time;
    while ($time < deadline && tx_model[port].responds == responds) @(posedge clk_core);
    wait_tx_idle(port);
    last_start = frames[count-1].sent_time;
    if (tx_model[port].responds != responds + 1) begin
      fail($sformatf("port %0d: %0d responds under back-to-back frames", port,
                     tx_model[port].responds - responds));
      return;
    end
    answered = time'(tx_model[port].respond_times[$]);
    if (last_start < owed + 64'd1_000_000_000 * VerifyTimeMs)
      fail($sformatf("port %0d: back-to-back frames ended before the verify time, the case is void",
                     port));
    if (answered > owed + 64'd1_000_000_000 * VerifyTimeMs)
      fail($sformatf("port %0d: respond sent %0d ns after its verify under back-to-back frames",
                     port, (answered - owed) / 1000));
  endtask

  task automatic tx_mpacket_window(int port);
    mm_configure(port, 0, 1, 0);
    wait_state(port, MmVerifyDisabled, 1_000_000, "with preempt_enable clear");
    mpacket_partner(port, 0);
    mpacket_partner(port, 1);
    mpacket_own_verify(port);
    restart_preemption(port);
    mpacket_saturated(port);
  endtask
