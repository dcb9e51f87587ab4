// register access of tb_top, offsets from the register chapter (prefix Csr, csr_)

localparam bit [15:0] CsrId = 16'h0000;
localparam bit [15:0] CsrVersion = 16'h0004;
localparam bit [15:0] CsrScratch = 16'h0008;
localparam bit [15:0] CsrStatus = 16'h000C;
localparam bit [15:0] CsrNumCells = 16'h0010;
localparam bit [15:0] CsrNumCopies = 16'h0014;
localparam bit [15:0] CsrSwitchCtrl = 16'h0100;
localparam bit [15:0] CsrPcpClass = 16'h0104;
localparam bit [15:0] CsrAgePeriod = 16'h0108;
localparam bit [15:0] CsrQueueCellLimit = 16'h0200;
localparam bit [15:0] CsrPortCellLimit = 16'h0204;
localparam bit [15:0] CsrTotalCellLimit = 16'h0208;
localparam bit [15:0] CsrCopyReserve = 16'h020C;
localparam bit [15:0] CsrPortCtrl = 16'h0400;
localparam bit [15:0] CsrTblCmd = 16'h0804;
localparam bit [31:0] CsrIdValue = 32'h5453_4E00;
localparam int unsigned CsrAgePeriodReset = 533_333;

function automatic bit [31:0] csr_port_ctrl(bit enable, bit learn, bit ingress_filter, int pcp,
                                            int pvid);
  return {4'h0, 12'(pvid), 9'h0, 3'(pcp), 1'b0, ingress_filter, learn, enable};
endfunction

task automatic csr_write(bit [15:0] addr, bit [31:0] value);
  bit [1:0] resp;
  csr.write(addr, value, resp);
  if (resp != 2'b00) sb.fail($sformatf("write of 0x%04h answered %0d", addr, resp));
endtask

task automatic csr_read(bit [15:0] addr, output bit [31:0] value);
  bit [1:0] resp;
  csr.read(addr, value, resp);
  if (resp != 2'b00) sb.fail($sformatf("read of 0x%04h answered %0d", addr, resp));
endtask

task automatic csr_expect(bit [15:0] addr, bit [31:0] want, string what);
  bit [31:0] value;
  csr_read(addr, value);
  if (value != want)
    sb.fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, addr, value, want));
endtask

// init_done after the table walk
task automatic regs_wait_ready();
  bit [31:0] status;
  realtime t0 = $realtime;
  for (int k = 0; k < 10000; k++) begin
    csr_read(CsrStatus, status);
    if (status[0]) break;
    wait_ns(200);
  end
  if (!status[0]) sb.fail("init_done never rose");
  else if (verbose > 0)
    $display("[%0t] init_done after %0.1f us", $realtime, ($realtime - t0) / 1.0e6);
endtask

// reset values as the register chapter gives them, and the model to match
task automatic regs_configure();
  bit [31:0] value;
  int total_reset = Cfg.num_cells > 400 ? Cfg.num_cells - 400 : Cfg.num_cells / 2;
  csr_expect(CsrId, CsrIdValue, "identifier");
  csr_expect(CsrVersion, {8'h01, 8'h00, 8'(NumLine), 8'(NumXg)}, "version");
  csr_expect(CsrNumCells, Cfg.num_cells, "cells");
  csr_expect(CsrNumCopies, Cfg.num_copies, "copies");
  csr_expect(CsrSwitchCtrl, 32'h2, "switch control reset value");
  csr_expect(CsrPcpClass, 32'h00FA_C688, "pcp to class reset value");
  csr_expect(CsrAgePeriod, CsrAgePeriodReset, "age period reset value");
  csr_expect(CsrTotalCellLimit, total_reset, "total cell limit reset value");
  for (int p = 0; p < NumLine; p++)
    csr_expect(CsrPortCtrl + 16'(4 * p), 32'h0001_0003, "port control reset value");
  csr_expect(CsrPortCtrl + 16'(4 * HostPort), 32'h0001_0002, "host port control reset value");
  for (int p = 0; p < NumLine; p++) tsn_dpi_set_port(p, 1, 1, 0, 1, 0);
  tsn_dpi_set_port(HostPort, host_enable, 1, 0, 1, 0);
  // the model has the ports of the full build, and those that this build lacks are down
  for (int p = HostPort + 1; p < MaxPorts; p++) tsn_dpi_set_link(p, 0);
  if (host_enable != 0) csr_write(CsrPortCtrl + 16'(4 * HostPort), csr_port_ctrl(1, 1, 0, 0, 1));
  tsn_dpi_set_aging(1, CsrAgePeriodReset);
  for (int pcp = 0; pcp < 8; pcp++) tsn_dpi_set_pcp_class(pcp, pcp);
  csr_write(CsrScratch, 32'hA5A5_0000 | 32'(seed & 16'hFFFF));
  csr_read(CsrScratch, value);
  if (value != (32'hA5A5_0000 | 32'(seed & 16'hFFFF))) sb.fail("scratch register");
endtask

// a read in the first cycle after the core reset ends; registers are back at reset values
task automatic regs_first_access();
  bit [31:0] value;
  bit [1:0] resp;
  int edges;
  int handshake = -1;
  int response = -1;
  fork
    while (response < 0 && edges < 64) begin
      @(posedge clk_core);
      edges++;
      if (handshake < 0 && axil.arvalid && axil.arready) handshake = edges;
      else if (handshake >= 0 && axil.rvalid) response = edges;
    end
    csr.read(CsrScratch, value, resp);
  join
  if (resp != 2'b00 || value != 0)
    sb.fail($sformatf("first read after the core reset: scratch 0x%08h response %0d", value, resp));
  // the release passes the two-stage synchronizer, so the handshake is at edge 2, 3 or 4
  if (handshake < 2 || handshake > 4)
    sb.fail($sformatf(
            "first read after the core reset: AR handshake at clock edge %0d after the release",
            handshake
            ));
  if (response != handshake + 4)
    sb.fail($sformatf(
            "first read after the core reset: rvalid %0d cycles after the AR handshake, expected 4",
            response - handshake
            ));
  if (verbose > 0)
    $display(
        "[%0t] first read after the core reset: AR at edge %0d, rvalid at edge %0d",
        $realtime,
        handshake,
        response
    );
endtask

// ready and valid signals while the core reset is asserted, sampled at a clock edge
function automatic void regs_check_reset_outputs();
  if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid)
    sb.fail($sformatf(
            "in core reset: awready %0b wready %0b arready %0b bvalid %0b rvalid %0b",
            axil.awready,
            axil.wready,
            axil.arready,
            axil.bvalid,
            axil.rvalid
            ));
endfunction

// table window
localparam bit [15:0] CsrTblAddr = 16'h0800;
localparam bit [15:0] CsrTblData = 16'h0810;
localparam bit [31:0] CsrTblStart = 32'h1;
localparam bit [31:0] CsrTblWriteCmd = 32'h2;
localparam bit [31:0] CsrTblBusy = 32'h1;
localparam bit [31:0] CsrTblDone = 32'h2;
localparam bit [31:0] CsrTblError = 32'h4;
localparam bit [31:0] CsrTblTimeout = 32'h8;
localparam int RegsTblBuffer = 2;
localparam int RegsTblEgress = 3;
localparam int RegsTblArbiter = 7;
localparam int RegsDropEmpty = 0;
localparam int RegsDropRxError = 1;
localparam int RegsDropLength = 2;
localparam int RegsDropFiltered = 3;
localparam int RegsDropAdmission = 4;
localparam int RegsDropRecovery = 5;
localparam int RegsDropAbandoned = 6;
localparam int RegsDropWithdrawn = 7;

// frames a test sent that may be counted as abandoned (a start without the previous end)
int regs_abandon_allowed[NumLine + 1];

// frames whose remainder was abandoned after their start, each started again when it is resent
int regs_tx_restarts[NumLine + 1];

task automatic regs_table_read(input int port, input int select, input int index,
                               output bit [127:0] entry, output bit ok);
  bit [31:0] status;
  int polls;
  entry = '0;
  ok = 0;
  do begin
    csr_read(CsrTblCmd, status);
    polls++;
  end while ((status & CsrTblBusy) != 0 && polls < 2000);
  csr_write(CsrTblAddr, (32'(port) << 24) | (32'(select) << 16) | 32'(index & 16'hFFFF));
  csr_write(CsrTblCmd, CsrTblStart);
  polls = 0;
  do begin
    csr_read(CsrTblCmd, status);
    polls++;
  end while ((status & CsrTblBusy) != 0 && polls < 2000);
  if ((status & (CsrTblBusy | CsrTblError | CsrTblTimeout)) != 0 || (status & CsrTblDone) == 0) begin
    sb.fail($sformatf(
            "table read port %0d select %0d index %0d: TBL_CMD 0x%08h", port, select, index, status
            ));
    return;
  end
  for (int n = 0; n < 4; n++) csr_read(CsrTblData + 16'(4 * n), entry[32*n+:32]);
  ok = 1;
endtask

// receive and transmit counters against the model's counts since the last reset
task automatic regs_check_counters();
  bit [127:0] e;
  bit ok;
  for (int p = 0; p <= NumLine; p++) begin
    longint passed = tsn_dpi_counter(
        p, CntRxOk
    ) + tsn_dpi_counter(
        p, CntRxFilter
    ) + tsn_dpi_counter(
        p, CntRxAdmission
    );
    longint errored = tsn_dpi_counter(
        p, CntRxFcs
    ) + tsn_dpi_counter(
        p, CntRxError
    ) + tsn_dpi_counter(
        p, CntRxCut
    );
    longint length = tsn_dpi_counter(p, CntRxLength);
    longint sent = tsn_dpi_counter(p, CntTxOk) + tsn_dpi_counter(p, CntTxError);
    regs_table_read(RegsTblArbiter, 0, p, e, ok);
    if (ok && (e[31:0] != 32'(passed) || e[63:32] != 32'(sb.rx_passed_bytes[p]) ||
               e[79:64] != 16'(errored) || e[95:80] != 16'(length) || e[111:96] != 0 ||
               int'(e[127:112]) > regs_abandon_allowed[p]))
      sb.fail($sformatf(
              {
                "port %0d receive counters: %0d frames, %0d bytes, %0d errors, %0d length, ",
                "%0d disabled, %0d abandoned; model %0d, %0d, %0d, %0d, 0, at most %0d"
              },
              p,
              e[31:0],
              e[63:32],
              e[79:64],
              e[95:80],
              e[111:96],
              e[127:112],
              passed,
              sb.rx_passed_bytes[p],
              errored,
              length,
              regs_abandon_allowed[p]
              ));
    regs_table_read(RegsTblEgress, 0, p, e, ok);
    if (ok && e[31:0] != 32'(sent + regs_tx_restarts[p]))
      sb.fail($sformatf(
              "port %0d transmit counter: %0d frames started, %0d on the line (%0d whole, %0d restarted)",
              p, e[31:0], sent + regs_tx_restarts[p], sent, regs_tx_restarts[p]));
  end
endtask

// resets: 0 none, 1 receive, 2 transmit, 3 core (the counters restart with the core)
task automatic regs_check_no_loss(int resets = 0);
  bit [127:0] e;
  bit ok;
  longint drops[8];
  longint filtered, errored, length, admission;
  int abandon_allowed;
  regs_table_read(RegsTblBuffer, 0, 0, e, ok);
  if (ok && (e[15:0] != 16'(Cfg.num_cells) || e[31:16] != 16'(Cfg.num_copies) || e[47:32] != 0 ||
             e[63:48] != 0 || !e[64]))
    sb.fail($sformatf(
            {
              "idle buffer status: %0d free cells, %0d free copies, %0d cells in use, ",
              "%0d copies reserved, drops returned %0b; expected %0d, %0d, 0, 0, 1"
            },
            e[15:0],
            e[31:16],
            e[47:32],
            e[63:48],
            e[64],
            Cfg.num_cells,
            Cfg.num_copies
            ));
  for (int r = 0; r < 8; r++) begin
    regs_table_read(RegsTblBuffer, 2, r, e, ok);
    drops[r] = ok ? longint'(e[31:0]) : -1;
  end
  for (int p = 0; p <= NumLine; p++) begin
    filtered += tsn_dpi_counter(p, CntRxFilter);
    errored += tsn_dpi_counter(
        p, CntRxFcs
    ) + tsn_dpi_counter(
        p, CntRxError
    ) + tsn_dpi_counter(
        p, CntRxCut
    );
    length += tsn_dpi_counter(p, CntRxLength);
    admission += tsn_dpi_counter(p, CntRxAdmission);
    abandon_allowed += regs_abandon_allowed[p];
  end
  if (drops[RegsDropAdmission] != admission)
    sb.fail($sformatf(
            "%0d frames dropped by admission, model %0d", drops[RegsDropAdmission], admission));
  // frames dropped before the buffer never reach these counters, so the model is an upper bound
  if (drops[RegsDropRxError] > errored || drops[RegsDropLength] > length)
    sb.fail($sformatf(
            "buffer drops: %0d receive error, %0d length; model at most %0d, %0d",
            drops[RegsDropRxError],
            drops[RegsDropLength],
            errored,
            length
            ));
  if (resets == 0) begin
    if (drops[RegsDropEmpty] + drops[RegsDropFiltered] != filtered)
      sb.fail($sformatf(
              "buffer drops: %0d empty egress set, %0d filtered; model %0d in all",
              drops[RegsDropEmpty],
              drops[RegsDropFiltered],
              filtered
              ));
    if (drops[RegsDropRecovery] != 0 || drops[RegsDropWithdrawn] != 0 ||
        drops[RegsDropAbandoned] > abandon_allowed)
      sb.fail($sformatf(
              "buffer drops without a reset: %0d recovery, %0d abandoned, %0d withdrawn",
              drops[RegsDropRecovery],
              drops[RegsDropAbandoned],
              drops[RegsDropWithdrawn]
              ));
  end
  for (int p = 0; p <= NumLine; p++) begin
    regs_table_read(RegsTblEgress, 0, p, e, ok);
    if (!ok) continue;
    if (resets != 2 && e[63:32] != 0)
      sb.fail($sformatf("port %0d: %0d transmit underruns", p, e[63:32]));
    if (e[95:64] != 0)
      sb.fail($sformatf("port %0d: %0d frames dropped by the editor", p, e[95:64]));
  end
endtask

task automatic regs_table_write(input int port, input int select, input int index,
                                input bit [127:0] entry, output bit ok);
  bit [31:0] status;
  int polls;
  ok = 0;
  do begin
    csr_read(CsrTblCmd, status);
    polls++;
  end while ((status & CsrTblBusy) != 0 && polls < 2000);
  for (int n = 0; n < 4; n++) csr_write(CsrTblData + 16'(4 * n), entry[32*n+:32]);
  csr_write(CsrTblAddr, (32'(port) << 24) | (32'(select) << 16) | 32'(index & 16'hFFFF));
  csr_write(CsrTblCmd, CsrTblStart | CsrTblWriteCmd);
  polls = 0;
  do begin
    csr_read(CsrTblCmd, status);
    polls++;
  end while ((status & CsrTblBusy) != 0 && polls < 2000);
  if ((status & (CsrTblBusy | CsrTblError | CsrTblTimeout)) != 0 || (status & CsrTblDone) == 0) begin
    sb.fail($sformatf(
            "table write port %0d select %0d index %0d: TBL_CMD 0x%08h", port, select, index, status
            ));
    return;
  end
  ok = 1;
endtask

// MAC merge (table port 13), one entry per line port
localparam int RegsTblMerge = 13;
localparam int MergeConfig = 0;
localparam int MergeReceiveCounters = 1;
localparam int MergeTransmitCounters = 2;
localparam int VerifyDisabled = 0;
localparam int VerifyInitial = 1;
localparam int VerifyVerifying = 2;
localparam int VerifySucceeded = 3;
localparam int VerifyFailed = 4;

typedef struct {
  int assembly_errors;
  int smd_errors;
  int reassembled;
  int fragments_received;
  int fragments_sent;
  int holds;
  int abandoned;
} merge_counters_t;

function automatic bit [127:0] merge_config(bit preempt_enable, bit verify_disable, int verify_time,
                                            int add_frag_size, bit [7:0] preemptable_classes);
  bit [127:0] e = '0;
  e[0] = preempt_enable;
  e[1] = verify_disable;
  e[15:8] = 8'(verify_time);
  e[17:16] = 2'(add_frag_size);
  e[31:24] = preemptable_classes;
  return e;
endfunction

task automatic regs_merge_configure(input int port, input bit preempt_enable,
                                    input bit verify_disable, input int verify_time,
                                    input int add_frag_size, input bit [7:0] preemptable_classes,
                                    output bit ok);
  regs_table_write(RegsTblMerge, MergeConfig, port,
                   merge_config(preempt_enable, verify_disable, verify_time, add_frag_size,
                                preemptable_classes), ok);
endtask

task automatic regs_merge_status(input int port, output int state, output bit active, output bit ok);
  bit [127:0] e;
  regs_table_read(RegsTblMerge, MergeTransmitCounters, port, e, ok);
  state = int'(e[98:96]);
  active = e[99];
endtask

task automatic regs_merge_counters(input int port, output merge_counters_t c, output bit ok);
  bit [127:0] e;
  bit ok_transmit;
  regs_table_read(RegsTblMerge, MergeReceiveCounters, port, e, ok);
  c.assembly_errors = int'(e[31:0]);
  c.smd_errors = int'(e[63:32]);
  c.reassembled = int'(e[95:64]);
  c.fragments_received = int'(e[127:96]);
  regs_table_read(RegsTblMerge, MergeTransmitCounters, port, e, ok_transmit);
  c.fragments_sent = int'(e[31:0]);
  c.holds = int'(e[63:32]);
  c.abandoned = int'(e[95:64]);
  ok &= ok_transmit;
endtask

// FRER (table port 9): stream entries, instances, counters
localparam int RegsTblFrer = 9;
localparam int FrerStream = 0;
localparam int FrerInstance = 1;
localparam int FrerCountersLow = 3;
localparam int FrerCountersHigh = 4;

typedef struct {
  bit enable;
  int algorithm;
  int history_length;
  int reset_msec;
  bit take_no_sequence;
  bit latent_enable;
  int latent_paths;
  int latent_difference;
  int latent_period_msec;
  int latent_reset_msec;
} frer_config_t;

function automatic frer_config_t frer_default(int algorithm = 0, int history_length = 8);
  frer_config_t c;
  c.enable = 1;
  c.algorithm = algorithm;
  c.history_length = history_length;
  c.reset_msec = 0;
  c.take_no_sequence = 0;
  c.latent_enable = 0;
  c.latent_paths = 2;
  c.latent_difference = 0;
  c.latent_period_msec = 0;
  c.latent_reset_msec = 0;
  return c;
endfunction

// the instance in the switch and in the model
task automatic regs_frer_instance(input int recovery, input frer_config_t c, output bit ok);
  bit [127:0] e = '0;
  e[0] = c.enable;
  e[1] = c.algorithm[0];
  e[7:2] = 6'(c.history_length);
  e[23:8] = 16'(c.reset_msec);
  e[24] = c.take_no_sequence;
  e[25] = c.latent_enable;
  e[29:26] = 4'(c.latent_paths);
  e[61:30] = 32'(c.latent_difference);
  e[77:62] = 16'(c.latent_period_msec);
  e[93:78] = 16'(c.latent_reset_msec);
  tsn_dpi_frer_configure(recovery, c.enable, c.algorithm, c.history_length, c.reset_msec,
                         c.take_no_sequence, c.latent_enable, c.latent_paths, c.latent_difference,
                         c.latent_period_msec, c.latent_reset_msec);
  regs_table_write(RegsTblFrer, FrerInstance, recovery, e, ok);
endtask

// recovery ports of a stream handle; the instance of port p is first_instance plus the number of
// recovery ports below p
task automatic regs_frer_stream(input int handle, input int recovery_ports, input int first_instance,
                                output bit ok);
  bit [127:0] e = '0;
  e[26:14] = 13'(recovery_ports);
  e[36:27] = 10'(first_instance);
  regs_table_write(RegsTblFrer, FrerStream, handle, e, ok);
endtask

task automatic regs_frer_counters(input int recovery, output int c[8], output bit ok);
  bit [127:0] low, high;
  bit ok_high;
  regs_table_read(RegsTblFrer, FrerCountersLow, recovery, low, ok);
  regs_table_read(RegsTblFrer, FrerCountersHigh, recovery, high, ok_high);
  for (int n = 0; n < 4; n++) begin
    c[n] = int'(low[32*n+:32]);
    c[4+n] = int'(high[32*n+:32]);
  end
  ok &= ok_high;
endtask

// stream identification (table port 0), source MAC and VLAN, at a given index
task automatic regs_stream_entry(input int index, input longint mac, input int vid, input int handle,
                                 output bit ok);
  bit [127:0] e = '0;
  bit ok_more;
  e[0] = 1;
  e[2:1] = 2'd1;
  e[13:4] = 10'(handle);
  e[25:14] = 12'(vid);
  e[73:26] = 48'(mac);
  regs_table_write(0, 0, index, e, ok);
  regs_table_write(0, 1, index, '0, ok_more);
  ok &= ok_more;
  regs_table_write(0, 2, index, '0, ok_more);
  ok &= ok_more;
endtask

// set of a source MAC and VLAN key: CRC-16 (0x1021) of the 320-bit key folded to eight bits
function automatic int stream_set(longint mac, int vid);
  bit [319:0] key = 320'({2'd1, 12'(vid), 48'(mac)});
  bit [15:0] crc = '0;
  bit [7:0] set = '0;
  for (int i = 319; i >= 0; i--) begin
    bit feedback = crc[15] ^ key[i];
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= 16'h1021;
  end
  for (int b = 0; b < 16; b++) set[b%8] ^= crc[b];
  return int'(set);
endfunction
