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
        tsn_ingress_arb --> tsn_stream_id --> tsn_psfp --> tsn_fwd --> admission --> tsn_frer --> enqueue
          |  (tsn_parser)                                      tsn_bufmgr (cells, copies, queues)
          v cell writes                                             |
        cell buffer, 4 x 288-bit SECDED banks  <-- cell reads -- tsn_egress_sched --> tsn_egress_editor
                                                                                           |
        tsn_time (PTP clock, timestamps)   tsn_csr (AXI4-Lite)   tsn_safety (faults, watchdog,
                                                                   scrubber, statistics) --+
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
| Clock-domain crossings cleared by a reset handshake, receive reset discard counters | built |
| Transmit FIFO flush on link loss and transmit reset | built |
| Post-reset walk of the buffer, stream and forwarding RAMs with good check bits | built |
| Frame preemption (802.3br/802.1Qbu): MAC merge sublayer in both directions on every line port, verify with three voted copies, configuration and 802.3br counters on table port 13 | built; preemption and verify are off at reset |
| Length-aware start permits with hold, two credit-based shapers per port | built |
| Maximum SDU per port and class, usable time of each class from a walk of every committed port list, queue-head discard of copies too long for their windows with a transmission overrun count | built; checked by `unit-gate`, `unit-sched` and eight `top-gate_too_long_*` tests |
| Gate control lists (802.1Qbv): 13 port lists and 64 stream-gate lists with atomic swap at a computed change time, realignment after a clock step, two staggered copies with a comparator | built |
| Per-stream filtering and policing (802.1Qci): 256 filters, 256 two-rate meters, babbling-port isolation | built |
| FRER (802.1CB): sequence generation, replication lists, vector and match recovery in 1,024 instances with a duplicated pipeline, latent-error detection | built |
| Windowed watchdog with fail-safe forwarding, residence-time maxima, scrubber over every protected table through its owner, statistics with drops per reason, injection into the safety unit's own storage, port faults | built |
| Statistics, receive and transmit counters in parity-protected counter RAMs with increment registers, a visiting read-modify-write pipeline and poisoned words | built |
| Host port adapters (CRC appended at ingress, sideband with ingress port and time at egress), egress timestamp records on table port 11 | built |
| Release of cells on the MAC's sent report, a flush or a drop, through a walk of the link RAM | built |
| Withdrawal of frames that miss their window, abandon and resend of preempted remainders | built |

## Use

The test command, which CI runs through `.ci/run`:

```
make -j$(nproc) build/top/obj/Vtb_top build/top-formal/obj/Vtb_top
make -j$(nproc) JOBS=2 elab test formal lint
make mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds |
| `make elab` | Yosys (read_slang) elaborates each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches (`dv/unit/*`) and the top-level tests (`dv/tb`), on the full build and (`topf-*`) on the formal build |
| `make formal` | SymbiYosys proofs of the free cell pool, of FRER vector recovery and of the closed-gate rule of the permit unit, and bounded runs of cell conservation in the buffer manager (`dv/formal`), each task a pass or a failure |
| `make coverage` | line and branch coverage of the RTL merged from a test run with `COVERAGE=1` in the same build folder, against 90% (outside CI) |
| `make model` | Murphi models of the buffer release path, the MAC merge link and the FRER recovery pipeline (outside CI) |
| `make synth` | Yosys synthesis for ASAP7 and OpenSTA timing at the slow corner, per unit and of the whole design (outside CI) |
| `make pnr` | the OpenROAD flow on ASAP7 for each unit at the layout configuration, to a routed layout, and a check of its reports (outside CI) |
| `make mutants` | planted one-line faults against their catching tests |
| `make measure` | the throughput tests, the upset campaign and the timestamp sweep at full length (`measure-throughput`, `measure-upsets`, `measure-timestamps`, outside CI); the last two run in parts, three at a time with `make -j3` |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices, rumur, tshark and scapy (Python), and for
`make synth` and `make pnr` OpenROAD, OpenSTA and the OpenROAD flow with its ASAP7 platform (`$FLOW_HOME`).

`make pnr` runs every unit on its own (`make pnr-<unit>` for one, named by its module without the
`tsn_` prefix) from one configuration and one constraint file in `pnr/`, because the whole switch
is far past the 40,000 cells that one flow run takes in reasonable time and memory. Every unit is
built from the layout configuration (`rtl/layout.f`), and only the buffer manager is smaller in
it than in the full build: 512 cells (a 64 KiB buffer) and 1,024 copies instead of 8,192 cells and
16,384 copies. At full size it has about 266,000 cells and 960 macros, mostly the cell buffer and
the copy RAMs, and no other unit depends on these two sizes. The other units are laid out at their
full size, and several of them hold more than 40,000 cells (see `doc/implementation.rst`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | package, common blocks, ASAP7 macro models, port MACs, core units, top level, file lists `full.f`, `layout.f`, `formal.f` |
| `dv/` | unit testbenches, top-level testbench, C reference model, test cases, mutants |
| `doc/` | interface specification, design review, implementation |
| `model/` | Murphi models |
| `sw/` | C register header |
| `syn/` | elaboration, synthesis and timing scripts, timing constraints |
| `pnr/` | configuration, constraints and report check of the layout flow |

## Measured results

Figures from the top-level tests on the full build, seed 1. Each names the make target that
measured it.

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|
| Egress utilization, every line port at line rate | at least 99.5% | 99.998% (port 3, worst of uniform and hot-spot) | `make measure-all_ports_uniform`, `make measure-all_ports_hotspot` |
| Egress utilization, 1G ports | at least 99.5% | 100.0% (every 1G port) | `make measure-gig_ports` |
| Egress utilization, 10G and 1G ports mixed, a quarter of the streams on two ports, frames marked for preemption | at least 99.5% | 100.000% worst (port 8), 100.018% mean, in the 30 us CI window with preemption active on every line port, no drop (seed 1); the full-length run was not made on this tree | `make top-all_ports_mixed`, `make measure-all_ports_mixed` |
| Latency, 64-byte frame 10G to 10G, idle | at most 400 ns | 250.7 ns max, 247.8 ns mean | `make top-latency` |
| Latency, 64-byte frame 10G to 10G, other line ports loaded | at most 400 ns | 257.1 ns max, 249.2 ns mean | `make top-latency` |
| Latency, 64-byte frame 10G to 10G, other line ports and the host port loaded | at most 400 ns | 269.9 ns max, 252.0 ns mean | `make top-latency_host_load` |
| Gate transitions against their scheduled time | within one core cycle (1,876 ps) | -500 to +1,250 ps over 39,978 transitions; -1,000 to +1,000 ps in each top-level gate test | `make unit-gate`, `make top-gate_step_30us` and the other gate tests |
| Timestamps against the SFD time at the MII, 300 frames under 6 phase settings of every port clock (seed 1) | within 4 ns over 10,000 frames | egress 10G -1.78 to +0.84 ns (102 records), 1G -1.83 to +0.87 ns (48); ingress 10G -1.78 to +0.85 ns (99 frames), 1G -1.62 to +0.73 ns (51); the full-length run (4 parts of 2,500 frames under 25 phase settings, seeds 1 to 4) did not finish on the shared machine | `make top-timestamp_sweep`, `make measure-timestamps` |
| XGMII transmit gap, 399 random gaps | 12 bytes average | 12.000 bytes, 9 to 15 | `make unit-mac` |
| 10G transmit of back-to-back 64-byte frames | line rate | 99.98% | `make unit-mac` |
| Transmit of back-to-back preemptable frames of 64 to 123 bytes, preemption active | line rate | 99.97% on the 10G port, 99.94% on the 1G port (99.95% to 99.97% and 99.94% at seeds 1 to 3) | `make unit-mac` |
| Single-bit upsets under line-rate traffic, corrected or reported within 64 core cycles of the next use by a record of the storage's unit and index | at least 99% of 10,000 | 100.00% of the 1,000 upsets drawn by the CI version (966 used, 951 corrected, 15 reported uncorrectable, none missed, 34 overwritten before a read, none never read, none credited by time alone, no read of an unwritten word, 12 draws on unwritten words drawn again), no escaped frame, scrubber interval 1 cycle; the full-length run (2 parts of 5,000 upsets) has not been run on the current tree | `make top-fault_campaign`, `make measure-upsets` |
| CI run time, `.ci/run` on a clean clone, empty HOME, cold object cache | at most 120 min, also on 2 cores (about 30 min aimed at) | 32 min 49 s on 8 cores at commit `e26e87f` with a cold object cache, while a layout run used up to four threads at lower priority (202 min of user and 9 min of system CPU time, with the two top-level builds, elaboration, 136 unit and top-level runs of which four are listed as known, 36 formal tasks, lint and 39 mutant rows); the runs took 111 min of CPU time, 98 min of it in the top-level tests. `make test` runs the top-level tests in 18 groups, each of which simulates the 31.1 us of reset, table walk and configuration once and forks a copy of the simulator for each of its tests. Twelve tests at seed 1 gave the same logs and results in two groups as alone and used 280 s against 438 s of CPU time. The full top level and `unit-mac` are built without Verilator's scheduling of `#0` delays, where seven top-level tests and one group of six used 742 s against 904 s of CPU time side by side with the same results and logs, and six unit benches whose runs take a second or two compile at `-O0`. The run before these two changes, at commit `edf2261`, took 76 min 46 s on the same machine with more jobs beside it and 265 min of CPU time. From the 211 min of CPU time, a two-core run needs at least 106 min, inside the limit but not by much. No two-core run was made | `bash .ci/run`, `make topg-<n>` against `make top-<name>`, `make top-<name>`, `make topg-13` and `make unit-<name>` before and after the change of build flags |
| Synthesis of each unit, ASAP7 slow corner, 533 MHz core, unit alone | no negative slack | worst slack between flip-flops: FRER -108 ps (copy B's forwarding select into the comparator) and -13 ps (counter forwarding into the latent-error test), the buffer manager -43 ps (return of a copy's cells into its queue's count codeword, `make synth-bufmgr`) and the whole scheduler -23 ps (a line state register of the permit unit into its run register, `make synth-egress_sched`). On this RTL the safety unit (+279 ps, `make synth-safety`), the scheduler's copy list alone (+304 ps, `make synth-egress_copies`) and its transmit counters alone (+1,012 ps, `make synth-egress_counters`), the editor (+519 ps), the parts of the gate unit (port list +598 ps, walk +352 ps, time-left stage +492 ps, cycle unit +285 ps), PSFP (+196 ps), the ingress arbiter (+681 ps), the 10G port (core +890 ps, transmit +4,420 ps and receive +4,537 ps at 156.25 MHz, `make synth-port_xg0`) and the 1G port (core +890 ps, transmit +5,873 ps and receive +6,322 ps at 125 MHz, `make synth-port_g0`) meet it. Stream identification (+452 ps), the host adapters, time unit, register block and forwarding unit met it on RTL of theirs that has not changed since. The whole gate unit did not finish on the shared machine, the top-level glue was not synthesized on this RTL, and the whole design was not timed | `make synth-<unit>` |

The timestamp figure covers 150 egress records and the ingress times of the frames sent to the
host port, over 300 frames and 6 phase settings. The full-length upset and timestamp runs are
split into parts that `make -j3 measure-upsets measure-timestamps` runs three at a time, and
their last start did not finish (see the verification plan). The full-length throughput runs
were not run on the current design. The throughput figures were measured by the same tests at their full length before
the shorter CI versions were split off.

## Known issues

Failing tests are listed with their reasons in `dv/known_issues.txt`. They run in `make test`,
and a listed test prints `KNOWN` and does not fail the suite only while its first failing line
and its number of failing lines are those listed; any other failure fails.

| Item | Reason |
|---|---|
| Preemption | the MAC merge sublayer is built in both directions and sends and takes express frames only until software sets `preempt_enable` on table port 13. A frame in assembly when a core reset ends is not counted as an assembly error if a receive reset discards it, and the tallies of open assemblies that count it are cleared by the core reset through a reset synchronizer in the receive domain, unlike the other resets from another domain, which act there as synchronous clears; the MAC merge link is specified and model-checked (`make model`). A respond owed to the partner goes ahead of frames already permitted or taken, and a verify on the line delays them, while no permit counts either mPacket, so such a frame can end after its close (design review C-78). `unit-mac-mpacket` (the `unit-mac` bench with these cases), `top-preempt_respond_gate` and `top-preempt_respond_gate_gig` show it on both port kinds and are listed, and no change has been made. `top-preempt_enable_gate` does not reach its case on the 10G port (a write of `preempt_enable` takes effect after the short frame taken before it has started) and is listed, while its 1G twin reaches it and passes. |
| Host port adapters | a host that lets `tvalid` fall inside a frame during a core reset has the rest of that frame taken as a new frame with a good FCS (the interface specification makes keeping `tvalid` a host requirement); a frame partly delivered to the host when a reset hits ends without `tlast`; record times are whole nanoseconds; the `pcp` field of the ingress sideband is not read |
| FRER at egress | the egress R-TAG rule and sequence generation are checked at the top level by the FRER tests and in `unit-egress` |
| Per-stream policing | forwarding takes the class from the internal priority value of a stream gate, checked in `unit-fwd`; the per-port cut and red counts and the isolated bits of babbling-port isolation are plain flip-flops; `top-psfp_meters` takes each frame's arrival time from the unit's input handshake inside the design |
| Safety unit | a double-bit error in a statistics counter is not detected with one parity bit; an event is lost in the holding queue of its source when the unit finds errors on more than one use within 128 cycles and so exceeds its event budget, and the budgets were read from each unit's output stage, not proved (design review C-73); transmit crossings are not checked for port faults, and the receive crossing check has no test because no fault source reaches the crossing pointers; the editor input RAM scrub is not tested with planted errors in waiting cells |
| Fault handling target | met by the CI version and not measured at full length. The campaign credits an upset only with a record of its unit and of the index that the specification gives for its storage (Safety interface, fault indexes of protected storage), and `make top-fault_campaign` (seed 1) handles 100.00% of its 1,000 drawn upsets. `make measure-upsets` (10,000 upsets) has not been run on the current tree. A FRER record that names two RAMs of one read is credited to one upset only, so an upset in the other RAM counts as missed |
| Throughput target | met for unicast traffic within each port speed and for the mixed test at its full length (`make measure-all_ports_mixed`, 99.998% worst, no drop, from a run without active preemption); with preemption active on every line port `top-all_ports_mixed` passes in its 30 us window (100.000% worst), and the full-length run with preemption active has not been made |
| Timestamp target | met at seed 1 by `top-timestamp_sweep` (300 frames, 6 phase settings); the 10,000-frame run of `make measure-timestamps`, now in four parts, was started once and had not finished when this table was written |
| Timing | after synthesis of each unit alone FRER misses the core period after two attempts. The buffer manager misses it since its changes for fault indexes and for the cut of a frame that finds no free cell, and the whole scheduler misses it in the permit unit, and neither was worked on (figures in the measured results, `make synth-<unit>`). The gate unit (`make synth-gate`) did not finish in one run on the shared machine, so it was timed in parts (`make synth-gate_port_list`, `make synth-gate_walk`, `make synth-gate_left`, `make synth-gate_cycle`). The gate's list RAMs, table access, copy comparator, stream lists and shared cycle unit arbitration and the paths between its parts were not timed. The whole design (`make synth`) was not timed, so the paths between units are not measured (see the implementation notes) |
| RAM mapping | arrays over 4,096 bits are placed in tiled fakeram and fakeregfile macros; the clock-crossing FIFOs of 4,240 and 4,160 bits and the 4,528-bit frame staging of the host receive adapter stay in flip-flops, and the layout configuration raises the OpenROAD flow's memory limit for them |
| Layout | the host timestamp unit (`make pnr-host_ts`, 17,120 cells and two macros) passes its report check (routed with no DRC violation, setup +29.0 ps at WC, hold +14.3 ps at BC), and so does the register unit (`make pnr-csr`, 26,355 cells after synthesis and 37,530 after placement and repair, no macros, routed with no DRC or antenna violation, setup +59.7 ps, hold +19.1 ps, 145 min of processor time, 12.1 GB at most). The host receive adapter (`make pnr-host_rx`) does not pass after two attempts: at 30% utilization global route overflowed (1,630 edges), and at 20% it routes with no DRC or antenna violation and hold +37.0 ps, but setup misses by 345.5 ps on paths from the stream inputs (`s_tdata` into `a_data_q`) under the input budget of the constraints and by 22.2 ps between flip-flops (`rd_ptr_q` to `a_user_q`), and the report check also counts more nets after detailed route than global route and the recorded repair buffers account for (47,832 cells, 99 min, 16.3 GB at most). No other unit has passed. The other units were not run: the scheduler (235,236 cells), the safety unit (185,738) and the buffer manager at full size (266,472) are far past the 60,000 cells that take 18 GB in the flow, and the rest did not fit in the time on the shared machine. The port paths get up to 265 ps of hold buffering (3,749 buffers in the host timestamp unit, 4,834 in the register unit), because the constraints launch inputs from an ideal clock while the unit's own clock tree has up to 277 ps of latency |
| Gate control lists | the transmit MAC withdraws a permitted frame whose class gate it sees closed at the start. List RAM errors leave on two fault sources, and with an error in all 77 lists and a comparator disagreement in one cycle the last report leaves 42 cycles after its read (`unit-gate`). The first source shares the round robin into the record FIFO with the other units, so while another unit reports in every cycle some of its events are lost and counted |
| Closed-gate rule | the permit unit counts the other MAC's permitted frame whose start is not yet reported, recomputes every permit after a change of `preempt_active`, pushes back the preemptable estimate, which saturates, on every express start, and counts the frames still ahead on the line at each start event and the look-ahead fill of the MAC merge (`top-preempt_gate_close_gig`, `top-preempt_gate_close_10g`); an express frame permitted under the 148-byte fragment limit depends on three rules of the MAC merge sublayer after preemption stops (egress scheduling, "Change of preemption status"), which `unit-mac` checks; they have not been run in the top-level tests. The port lists run 44 ns (10G) and 60 ns (1G) ahead of the PTP time, so a frame that waits at an idle port starts within the terms of the window rule after its open. A copy of the longest length that the rule keeps leaves in the window it waits for at each phase of the open against the core clock (`top-gate_open_start_10g`, `top-gate_open_start_gig`), and the gate state that the transmit MAC checks at a start is the state at the MII when the first byte arrives (`top-gate_step_permit`). With preemption active, hold stays asserted until the express frame waiting at its open has started (`top-preempt_window_open`). The closed-gate proof keeps the preemptable remaining time and the line time from falling while hold is asserted for the gate engine or ahead of an express window and for 32 cycles after. It does not cover a hold ahead of the close of the preemptable class in transmission, during which both times fall as the specification has them |
| Withdrawal | a copy too long for every usable window of its class, or over the configured maximum SDU, is discarded at its queue head and counted as a transmission overrun; the eight top-level tests of that rule pass. A MAC in recovery after an abandon gets no dequeue from the cycle of its recovery on, also when the abandoned class is eligible again at once (`unit-sched`). No top-level test makes the class eligible in exactly the cycle of the abandon report. A remainder held at a close is abandoned and resent whole on 10G ports 1 and 2 under a set-and-hold entry (`top-release_abandon`), on a 1G port (`top-release_abandon_gig`) and behind a burst of express frames (`top-corner_gate_close_fragment`) |
| Post-reset walk | the editor input RAM, the fault-record FIFO and the transmit and host timestamp records are written before they are read and are not walked, so a scrubber must skip their unwritten entries; the counter RAMs are written from zero by the first pass of their own visit pipeline, which reads no word |
| Random initial state | Verilator 5.052 fills every entry of an array with one repeated random word under `+verilator+rand+reset+2`, so RAMs start less random than the flag suggests; `unit-bufmgr` fills its RAMs word by word through the RAM backdoor before the walk |
| Deficit idle check | the XGMII monitor of the top-level tests checks that no gap is shorter than the deficit idle count allows; a frame that starts late because it was not ready pays the deficit back, so the monitor cannot tell a late start from a ready one, and the 12-byte average of back-to-back frames is measured by `unit-mac` only |
| Formal and coverage | `make formal` proves the free cell pool at 4 cells (bounded to 20 cycles at 16 cells) and FRER vector recovery of one instance by induction. The closed-gate rule of the permit unit is proved at four ports by k-induction (depth 2, bitwuzla), one rule task and nine lemma tasks per line port, with `preempt_active` free in every cycle and the rule written from the specification in a time base of its own, including the hold rule of the permit timing. The rule and its lemmas also run as concurrent assertions at every line port in `unit-sched` and in every top-level test. The 30 tasks took 157 s of processor time in all as SymbiYosys reports it and at most 16 s each (`make -j2 formal-gate-port0 formal-gate-port1 formal-gate-port2`). Cell conservation (every cell free or owned, a release count equal to the copies that have released the cell, free plus owned equal to capacity) is checked only to a bound. In `make formal`, `formal-bufmgr-cells_bmc` and `formal-bufmgr-cells_scrub` (with scrub requests) run the cell block for 42 cycles, 10 cycles past the post-reset walk, and `formal-bufmgr-bmc` runs the whole buffer manager for 44 cycles, which ends before the first dequeue response (9 s, 35 s and 70 s of processor time as SymbiYosys reports it). Its checker also runs in `unit-bufmgr`, in the tests of the formal build (`topf-*`) and, on the cell block with random frames, releases and scrubs, in `unit-formal`. An abc pdr attempt at an unbounded proof of the cell block did not close within 18 min and is listed in `dv/known_issues.txt`. The FRER pipeline with its bypass and ordering are not proved. `make coverage` merges the line and branch data of a test run built with `COVERAGE=1`; it is not part of CI, because an instrumented `unit-frer` took 1.6 times the CPU time of the plain one in a trial, and the whole suite has not been measured with it. The cover points of the test plan are not written as covergroups |
| Repeated code | the formal gate harness repeats the port connections of the scheduler bench; the two formal harnesses of the buffer manager repeat the port connections of `unit-bufmgr` and of each other; the two port wrappers share about 100 lines of MAC instances; the two RAM wrappers share their SECDED logic and test backdoors; the eight macro models have one shape each with their own sizes; `unit-bufmgr` and `unit-ingress` each hold the same codeword check functions (`duplicates --change`); the two reopen cases of `unit-sched` share their report and release steps; `unit-safety` and `unit-csr` tie off the same unused inputs of the safety unit, and the depth table of the holding queues repeats one line shape per source; the two model unit tests (`tsn_frer_test.c`, `tsn_model_test.c`) share one check loop shape, and two request builders of `tsn_model.c` have the same shape |
| Mutant waivers | six rows are waived as equivalent: four by eqy or a Yosys equivalence proof and two without a full proof, the two allowed. The `tsn_mm_rx` row for the reset value of `pre_valid` is no longer waived, because an assertion of the receive MAC (a word without a start only inside an open frame) fails on the word that the mutant puts on the preemptable stream after a reset in `unit-mac`. The `tsn_mm_rx` row for the reset value of `ts_preempt` is proved by `dv/mutants/equiv_ts_preempt.sh`, a temporal induction in Yosys of the unit against the mutant with `ts_preempt` compared in the cycles with `ts_valid`, the only cycles in which the receive MAC reads it; with `-negative` it compares `ts_preempt` in every cycle and fails on it. An eqy run of the same pair was not used, because it proved the unmasked `ts_preempt` output equal as well. The `tsn_egress_edit_crc` row (reset value of `bad`) rests on a written argument, because an eqy run over the editor with its CRC blocks as black boxes gave 7,896 partitions and was stopped. The `tsn_egress_editor` row (`index <= BeatBytes`) rests on a partial SAT check with a written argument. The `tsn_crc32` row (`k <= 31`) left the table because the mutant does not build: slang, which the lint target and the synthesis front end use, stops on its read of `state[32]` with an index error. Row numbers are positions in the table, which lost eight rows whose lines are gone or which do not build (the last four, two guard-band lines of the permit unit, the comparator line of the gate unit and the loop over the holding registers of the safety unit, to the changes of those units) |
| CI run time | a two-core run of `.ci/run` needs at least 106 min of its 120 min limit by the CPU time of the last run (see the measured results), and has not been made. The groups of top-level tests share only the bring-up of one seed, and the tests with arguments of their own run alone. A failure during a group's bring-up is copied into the log of every test of the group. A test that waits for a delay of zero on the full top level or in `unit-mac` stops with `%Error-ZERODLY` |
| Murphi models | checked at the smallest colliding size only; the FRER model has one recovery instance and at most three operations in flight (four, checked once by hand, took 19 minutes); `bufmgr_pipe` takes about 170 s |