# Truss-TSN

Truss-TSN is a 12-port time-sensitive Ethernet switch core in SystemVerilog: eight 10G XGMII
ports, four 1G GMII ports and a 256-bit AXI4-Stream host port around a 533 MHz core with a
1 MiB shared cell buffer. Frames are stored whole, classified once at their last byte, queued as
copies on 8 class queues per port and sent by the port MACs. The FCS that arrived with a frame is
checked again on the way out.

```
 XGMII x8 / GMII x4                                                      XGMII x8 / GMII x4
  rx  --> tsn_port_xg/g (PHY decode, MAC merge, RX MAC, RX FIFO)              (TX MAC, MAC merge) --> tx
              |  cells, SFD events                                      ^  beats, permits, starts
              v                                                         |
        tsn_ingress_arb --> tsn_stream_id --> tsn_fwd --> admission --> enqueue
          |  (tsn_parser)                                   tsn_bufmgr (cells, copies, queues)
          v cell writes                                          |
        cell buffer, 4 x 288-bit SECDED banks  <-- cell reads -- tsn_egress_sched --> tsn_egress_editor
                                                                                           |
        tsn_time (PTP clock, timestamps)   tsn_csr (AXI4-Lite)   tsn_safety (fault lines) --+
```

## Features

| Feature | State |
|---|---|
| 10G XGMII receive and transmit, starts in lanes 0 and 4, deficit idle count | built |
| 1G GMII receive and transmit with rx_er and tx_er | built |
| FCS check, 1,536-byte cut of oversize and endless frames | built |
| Shared buffer of 8,192 cells with SECDED, 16,384 copy descriptors, admission limits | built |
| Learning and aging table, VLAN membership, multicast groups, flooding | built |
| Stream identification (1,024 entries, 4-way hash and 16-entry CAM) | built |
| Strict-priority egress, start permits, tag insertion and removal, FCS re-verification | built |
| PTP clock, ingress timestamp capture matched by frame tag | built |
| AXI4-Lite registers with SECDED storage and TMR access state machine | built |
| Fault lines and fault-record FIFO | built |
| Frame preemption (802.3br/802.1Qbu) | not built |
| Gate control lists (802.1Qbv), credit-based shapers | not built |
| FRER (802.1CB), per-stream filtering and policing (802.1Qci) | not built |
| Host port adapters, watchdog, scrubber, error injection, statistics | not built |

## Use

The test command, which CI runs through `.ci/run`:

```
make -j4 JOBS=2 lint elab test
make mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds |
| `make elab` | Yosys (read_slang) elaborates each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches (`dv/unit/*`) and the top-level tests (`dv/tb`) |
| `make model` | Murphi models of the buffer release path (outside CI) |
| `make mutants` | planted one-line faults against their catching tests |

Tools: Verilator 5.052, slang, Yosys with read_slang, rumur, tshark and scapy (Python).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | package, common blocks, port MACs, core units, top level, file lists `full.f`, `layout.f`, `formal.f` |
| `dv/` | unit testbenches, top-level testbench, C reference model, test cases, mutants |
| `doc/` | interface specification, design review |
| `model/` | Murphi models |
| `sw/` | C register header |
| `syn/` | elaboration script |

## Measured results

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|

## Known issues

| Item | Reason |
|---|---|
