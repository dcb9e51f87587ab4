// egress timestamp records across flushes of a TX FIFO

// A record is taken for the frame whose SFD time at the MII is within this distance. Frames on
// one port start at least 67 ns apart, and the records are in whole nanoseconds.
localparam real TsAttributeNs = 8.0;

bit ts_asked[longint];

function automatic real ts_distance(real a, real b);
  return a > b ? a - b : b - a;
endfunction

// Host frames with and without a request queue up for one port, which is flushed by a link loss
// or a transmit reset while they wait. Once it is back, more frames follow.
task automatic ts_flush_round(int port, bit by_link);
  string what = $sformatf("%s of port %0d", by_link ? "link loss" : "transmit reset", port);
  int short_len = port < NumXg ? 100 : 70;
  int long_len = port < NumXg ? 500 : 160;
  realtime t0;

  for (int k = 0; k < 14; k++) begin
    bit [16:0] user = '0;
    bytes_t b = host_payload(HostPort, 0, port, short_len + rand_below(long_len - short_len));
    user[HostUserTs] = k % 4 != 3;
    ts_asked[frame_serial(b)] = user[HostUserTs];
    host_send(b, user);
  end
  wait_new_start(port, 20_000);
  wait_ns(port < NumXg ? 150 : 1_500);

  t0 = $realtime;
  $display("[%0t] %s with timestamped frames queued", t0, what);
  if (by_link) drive_link(port, 0);
  else drive_tx_reset(port, 0);
  tsn_dpi_release_port(port);
  sb.err_ok_from[port] = t0 - 20_000_000.0;
  sb.err_ok_to[port] = t0 + 1_000_000.0;
  wait_tx_quiet(port, 15_000);
  tsn_dpi_forbid_port(port);
  tsn_dpi_set_link(port, 0);
  wait_idle_buffer({what, ", port still down"}, 30_000);

  if (by_link) drive_link(port, 1);
  else drive_tx_reset(port, 1);
  tsn_dpi_set_link(port, 1);
  wait_ns(2_000);
  for (int k = 0; k < 10; k++) begin
    bit [16:0] user = '0;
    bytes_t b = host_payload(HostPort, 0, port, short_len + rand_below(long_len - short_len));
    user[HostUserTs] = k % 3 != 2;
    ts_asked[frame_serial(b)] = user[HostUserTs];
    host_send(b, user);
  end
  drain(30_000);
endtask

task automatic test_ts_flush_tagged();
  int ports[2] = '{2, NumXg + 1};
  bit [127:0] e;
  entry_t te;
  longint c0;
  bit ok;
  int records = 0;
  int matched = 0;
  int whole = 0;
  int missing = 0;
  bit taken[int][int];
  max_cycles = core_cycles + 400_000;
  core_setup();
  taps_keep(1);
  fork
    table_handshake_watch();
  join_none
  clock_read(clock_map_ptp, c0, te);
  clock_map_sim = table_handshake_at / 1000.0 + 2.0 * 1.875;
  host_on();
  learn_stations(1);
  host_learn();
  drain(5_000);
  do regs_table_read(TblHost, HostTblRecord, 0, e, ok); while (ok && e[127]);
  taps_keep(1);
  ts_asked.delete();

  ts_flush_round(ports[0], 1);
  ts_flush_round(ports[1], 0);

  // every record against the frame whose SFD it was taken from
  forever begin
    int port;
    int index = -1;
    real ts;
    regs_table_read(TblHost, HostTblRecord, 0, e, ok);
    if (!ok) begin
      sb.fail("a record read ended with an error");
      break;
    end
    if (!e[127]) break;
    records++;
    port = int'(e[88:85]);
    ts = real'(e[79:32]) * 1.0e9 + real'(e[31:0]);
    if (port != ports[0] && port != ports[1]) begin
      sb.fail($sformatf("record %0d names port %0d", records, port));
      continue;
    end
    foreach (tx_tap[port].frames[i])
      if (ts_distance(ts, clock_at(mii_sfd_ns(port, tx_tap[port].frames[i]))) < TsAttributeNs)
        index = i;
    if (index < 0) begin
      sb.fail($sformatf("record %0d of port %0d at %0.1f ns matches no frame start", records, port,
                        ts));
    end else begin
      longint serial = frame_serial(tx_tap[port].frames[index].data);
      if (!ts_asked.exists(serial) || !ts_asked[serial])
        sb.fail($sformatf("record %0d of port %0d belongs to frame %0d, which asked for none",
                          records, port, serial));
      else if (taken.exists(port) && taken[port].exists(index))
        sb.fail($sformatf("frame %0d of port %0d has a second record", serial, port));
      else matched++;
      taken[port][index] = 1;
    end
  end

  // every requested frame that left whole has its record
  for (int slot = 0; slot < 2; slot++) begin
    int port = ports[slot];
    foreach (tx_tap[port].frames[i]) begin
      tb_frame f = tx_tap[port].frames[i];
      longint serial = frame_serial(f.data);
      if (f.err || f.no_end || !ts_asked.exists(serial) || !ts_asked[serial]) continue;
      whole++;
      if (!taken.exists(port) || !taken[port].exists(i)) begin
        missing++;
        sb.fail($sformatf("frame %0d left port %0d whole without a record", serial, port));
      end
    end
  end
  if (whole == 0) sb.fail("no requested frame left whole, the case is void");
  host_expect_counter(HostCntRecordsLost, 0, "records lost");
  final_checks();
  core_finish($sformatf(", %0d records, %0d matched, %0d requested frames sent whole, %0d without a record",
                        records, matched, whole, missing));
endtask

task automatic run_ts_test(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "ts_flush_tagged": test_ts_flush_tagged();
    default: handled = 1'b0;
  endcase
endtask
