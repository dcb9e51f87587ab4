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
  if (value != want) sb.fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, addr, value, want));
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
  if (host_enable != 0)
    csr_write(CsrPortCtrl + 16'(4 * HostPort), csr_port_ctrl(1, 1, 0, 0, 1));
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
  realtime t0 = $realtime;
  csr.read(CsrScratch, value, resp);
  if (resp != 2'b00 || value != 0)
    sb.fail($sformatf("first read after the core reset: scratch 0x%08h response %0d", value, resp));
  if (($realtime - t0) > 10 * CorePs)
    sb.fail($sformatf("first read after the core reset took %0.1f ns", ($realtime - t0) / 1000.0));
endtask

// the tables that hold the counters and the free cell count are not specified yet
function automatic bit counters_specified();
  return 0;
endfunction

task automatic regs_check_counters();
  if (counters_specified()) return;
  if ($test$plusargs("no_counters"))
    $display("note: receive counters not checked, their table layout is not specified");
  else sb.fail("receive counters cannot be read: their table layout is not specified");
endtask

task automatic regs_check_no_loss();
  if (counters_specified()) return;
  if ($test$plusargs("no_counters"))
    $display("note: free cells, drops and underruns not checked, their table layout is not specified");
  else sb.fail("free cells, drop and underrun counters cannot be read: table layout not specified");
endtask
