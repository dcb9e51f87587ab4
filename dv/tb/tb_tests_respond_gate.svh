// verify and respond mPackets ahead of a class-7 frame that fills its window

localparam real RespondGateBoundNs = 1.0e6;
localparam int RespondGatePacketBytes = 72;
localparam int RespondGateAheadBytes = 24;

// byte times of t ns as the guard band converts them
function automatic int respond_gate_bytes(int port, longint t);
  return port < NumXg ? int'(t + t / 4) : int'(t / 8);
endfunction

// the longest class-7 frame that the window rule keeps for a window of U ns, permit margin 16
function automatic int respond_gate_length(int port, longint usable);
  return respond_gate_bytes(port, usable - 19) - 8 - 16 - (port < NumXg ? 15 : 2);
endfunction

// start of the one copy of a frame on the transmit line, or 0
function automatic realtime respond_gate_start(int port, longint serial);
  realtime at;
  if (closed_copies(port, serial, at) != 1) return 0;
  return at;
endfunction

// last mPacket start of a list before a frame start, or 0
function automatic realtime respond_gate_before(realtime times[$], realtime start);
  realtime last = 0;
  foreach (times[i]) if (times[i] < start) last = times[i];
  return last;
endfunction

// An mPacket is directly ahead when no more than the gap and a few idle bytes lie between its
// end and the start of the frame.
function automatic bit respond_gate_ahead(int port, realtime packet, realtime frame);
  real byte_ps = gate_check.byte_ps(port);
  if (packet == 0 || packet >= frame) return 0;
  return frame - packet <= real'(RespondGatePacketBytes + 12 + RespondGateAheadBytes) * byte_ps;
endfunction

// Every verify of the partner gets one respond, sent at the next frame boundary of the port, so
// no more than one frame starts between the end of the verify and the respond.
task automatic respond_gate_check_responds(int port, output real worst_ns);
  mm_decoder rx = mm_rx[port];
  mm_decoder tx = mm_tx[port];
  real byte_ps = gate_check.byte_ps(port);
  worst_ns = 0;
  if (tx.respond_times.size() != rx.verify_times.size())
    sb.fail($sformatf("port %0d sent %0d responds for %0d verifies received", port,
                      tx.respond_times.size(), rx.verify_times.size()));
  foreach (rx.verify_times[k]) begin
    realtime received = rx.verify_times[k] + real'(RespondGatePacketBytes) * byte_ps;
    realtime sent;
    int passed = 0;
    if (k >= tx.respond_times.size()) break;
    sent = tx.respond_times[k];
    foreach (tx_tap[port].frames[i])
      if (tx_tap[port].frames[i].t_start > received && tx_tap[port].frames[i].t_start < sent)
        passed++;
    if ((sent - received) / 1000.0 > worst_ns) worst_ns = (sent - received) / 1000.0;
    if (sent < received)
      sb.fail($sformatf("port %0d: respond %0d at %0.1f ns, before its verify ended at %0.1f ns",
                        port, k, sent / 1000.0, received / 1000.0));
    else if (passed > 1 || (sent - received) / 1000.0 > RespondGateBoundNs)
      sb.fail($sformatf("port %0d: respond %0d sent %0.1f ns after its verify ended, %0d frames started between",
                        port, k, (sent - received) / 1000.0, passed));
  end
endtask

// Class 7 is open for window ns of each cycle and closed for closed_part ns, and one class-7 frame
// at the window rule's limit waits at the head of its FIFO for each open. The first cycle of each
// half calibrates the delays, and the rounds after it sweep the start of a respond (first half,
// the partner verifies) or of the port's own verify (second half, preemption set again with
// verify_disable clear) across the start of the frame.
task automatic respond_gate(int egress, int src, longint window, longint closed_part,
                            real sweep_from, real sweep_step, int rounds);
  longint cycle = window + closed_part;
  int length = respond_gate_length(egress, window);
  real byte_ps = gate_check.byte_ps(egress);
  longint base;
  closed_entry_t e[$];
  int list_ports[$];
  longint serials[2][$];
  longint opens[2][$];
  realtime verify_sent[$];
  real start_delay;
  real respond_delay;
  real verify_delay;
  int reached[2] = '{0, 0};
  real worst_after_close[2] = '{-1.0e9, -1.0e9};
  real worst_respond;
  bit ok;

  list_ports.push_back(egress);
  closed_start((1 << egress) | (1 << src));
  merge_attach();
  e.push_back(closed_entry(8'h80, window));
  e.push_back(closed_entry(8'h7F, closed_part));
  closed_lists(list_ports, cycle, e, base);
  closed_expect_usable(egress, 0, 7, int'(window));

  for (int half = 0; half < 2; half++) begin
    for (int r = 0; r <= rounds; r++) begin
      longint open = closed_next(base, cycle, 0, closed_part - 400);
      bytes_t f = make_frame(src, 0, egress, length, 1, ExpressPcp, 1);
      real offset = sweep_from + real'(r - 1) * sweep_step;
      serials[half].push_back(frame_serial(f));
      opens[half].push_back(open);

      closed_wait_until(open - closed_part + 300);
      send_frame(src, f);

      // restart verification from the initial state
      if (half == 1 && r > 0) begin
        merge_wait_state(egress, VerifySucceeded, real'(closed_part / 2),
                         $sformatf("after own verify %0d", r));
        regs_merge_configure(egress, 0, 0, 1, 0, PreemptableClasses, ok);
        if (!ok) sb.fail($sformatf("port %0d: MAC merge configuration refused", egress));
      end

      // calibration at the middle of the closed part, the sweep against the frame start
      if (r == 0) closed_wait_until(open - closed_part / 2);
      else if (half == 0) closed_wait_until(open + longint'(start_delay + offset - respond_delay));
      else closed_wait_until(open + longint'(start_delay + offset - verify_delay));
      verify_sent.push_back($realtime);
      if (half == 0) begin
        send_mpacket(egress, mm_enc[egress].verify_packet(0));
      end else begin
        if (r == 0) begin
          partner_answers[egress] = 1;
          fork
            merge_partner(egress);
          join_none
        end
        regs_merge_configure(egress, 1, 0, 1, 0, PreemptableClasses, ok);
        if (!ok) sb.fail($sformatf("port %0d: MAC merge configuration refused", egress));
      end
      closed_wait_until(open + window + 200);

      // delays of the calibration cycle
      if (r == 0) begin
        realtime at = respond_gate_start(egress, serials[half][0]);
        if (at == 0) sb.fail($sformatf("port %0d: calibration frame not sent once", egress));
        else begin
          real delay = gate_check.ptp_at(at) - real'(open);
          if (half == 0) start_delay = delay;
          else if (delay > start_delay + 20.0 || delay < start_delay - 20.0)
            sb.fail($sformatf("port %0d: frame started %0.1f ns after the open, %0.1f ns before",
                              egress, delay, start_delay));
          if (delay > 100.0 + 32.0 * byte_ps / 1000.0)
            sb.fail($sformatf("port %0d: frame started %0.1f ns after the open, not permitted at it",
                              egress, delay));
        end
        if (half == 0 && mm_tx[egress].respond_times.size() == 1)
          respond_delay = (mm_tx[egress].respond_times[0] - verify_sent[0]) / 1000.0;
        else if (half == 1 && mm_tx[egress].verify_times.size() == 1)
          verify_delay = (mm_tx[egress].verify_times[0] - verify_sent[$]) / 1000.0;
        else sb.fail($sformatf("port %0d: no mPacket in the calibration cycle of half %0d", egress,
                               half));
        $display("port %0d: frame %0.1f ns after the open, respond %0.1f ns and own verify %0.1f ns after the request",
                 egress, start_delay, respond_delay, verify_delay);
      end
    end
  end
  wait_ns(2_000);
  drain(20_000);
  merge_wait_state(egress, VerifySucceeded, 5_000, "after the last own verify");

  // frames, and the mPacket ahead of each
  for (int half = 0; half < 2; half++)
    foreach (serials[half][r]) begin
      realtime at = respond_gate_start(egress, serials[half][r]);
      realtime packet;
      real close = real'(opens[half][r] + window);
      real end_ptp;
      if (at == 0) begin
        sb.fail($sformatf("port %0d: frame of round %0d, half %0d did not leave once", egress, r,
                          half));
        continue;
      end
      end_ptp = gate_check.ptp_at(at + real'(length + 8) * byte_ps);
      packet = half == 0 ? respond_gate_before(mm_tx[egress].respond_times, at) :
          respond_gate_before(mm_tx[egress].verify_times, at);
      if (!respond_gate_ahead(egress, packet, at)) continue;
      reached[half]++;
      if (end_ptp - close > worst_after_close[half]) worst_after_close[half] = end_ptp - close;
      $display("%s %0.1f ns ahead of a frame at %0.1f ns after the open, ending %0.1f ns from the close",
               half == 0 ? "respond" : "own verify", (at - packet) / 1000.0,
               gate_check.ptp_at(at) - real'(opens[half][r]), end_ptp - close);
    end

  respond_gate_check_responds(egress, worst_respond);
  if (mm_tx[egress].verify_times.size() != rounds + 1)
    sb.fail($sformatf("port %0d sent %0d own verifies for %0d restarts", egress,
                      mm_tx[egress].verify_times.size(), rounds + 1));
  if (reached[0] == 0)
    sb.fail($sformatf("port %0d: no respond directly ahead of a frame permitted at its open, the case is void",
                      egress));
  if (reached[1] == 0)
    sb.fail($sformatf("port %0d: no own verify directly ahead of a frame permitted at its open, the case is void",
                      egress));
  merge_protocol_checks();
  final_checks();
  core_finish($sformatf(", %0d-byte frames in %0d ns windows, %0d responds and %0d own verifies directly ahead, ends up to %0.1f and %0.1f ns from the close, responds within %0.1f ns",
                        length, window, reached[0], reached[1], worst_after_close[0],
                        worst_after_close[1], worst_respond));
endtask

task automatic test_preempt_respond_gate();
  max_cycles = core_cycles + 200_000;
  respond_gate(1, 0, 1_000, 3_000, -110.0, 8.0, 18);
endtask

task automatic test_preempt_respond_gate_gig();
  max_cycles = core_cycles + 300_000;
  respond_gate(NumXg, 0, 3_000, 3_000, -800.0, 60.0, 16);
endtask

task automatic run_respond_gate_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "preempt_respond_gate": test_preempt_respond_gate();
    "preempt_respond_gate_gig": test_preempt_respond_gate_gig();
    default: handled = 1'b0;
  endcase
endtask
