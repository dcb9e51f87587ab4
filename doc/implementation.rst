Implementation
==============

Synthesis
---------

The full build (``rtl/full.f``, top ``tsn_switch_top``) is synthesized with Yosys and its slang
front end for ASAP7, with the regular threshold voltage standard cells of the slow corner (SS
Liberty), and timed with OpenSTA at the same corner. ``make synth`` runs the whole flow into
``$(BUILD)/synth`` and prints the summary table. ``make synth-<unit>`` synthesizes one unit and
times it alone. Neither target runs in CI. The PDK is read from ``$FLOW_HOME/platforms/asap7``.

The design is synthesized unit by unit from one script (``syn/synth.tcl``), because split into
units it can be mapped two runs at a time and one unit can be mapped again alone. A flat run was
not tried. The hierarchy is kept through elaboration, and each unit under the top level
(``syn/units.txt``) is then flattened and mapped in a Yosys run of its own. The top-level glue is
mapped last with the units as black boxes. The eight 10G ports and the four 1G ports have no
parameters, so one port of each kind is synthesized and instantiated for all of them. Adders are
mapped as Kogge-Stone prefix trees (the OpenROAD flow's ``lcu_kogge_stone.v``) and abc maps for
delay against the core period.

Each unit netlist is then buffered by OpenROAD (``repair_design -buffer_gain``) with its inputs
driven by a ``BUFx2``, because abc sizes every net for a nominal load and does not see the macro
pins. Without this step the nets to tiled macros have slews of several nanoseconds. The top-level
glue is not buffered, and a unit's outputs are not buffered for the loads they meet in other
units. A unit is synthesized again only when a source or a synthesis script is newer than its
netlist.

Every unit but the glue is then timed alone (``syn/unit_sta.tcl``) against the layout
constraints (``pnr/constraint.sdc``, see Layout), which give each unit port its own delays, and
its figures go to ``$(BUILD)/synth/<unit>/unit_timing.txt``. For a port wrapper the file also
gives the worst path between the flip-flops of each of its three clocks. Once every netlist is
present, ``make synth`` links the buffered netlists into the full hierarchy and times it against
``syn/tsn_switch_top.sdc``, which covers the paths between units.

A unit that is too large for one run on a shared machine can be timed in parts.
``syn/parts.txt`` names submodules by instance path, and ``make synth-<part>`` synthesizes,
buffers and times such a submodule alone, in the same way as a unit. The full build does not use
the parts. The ports of a part have the same 30% budgets as the ports of a unit, so a path that
runs from one part into another is timed in neither of them.

Common blocks
~~~~~~~~~~~~~

Two common blocks are in the file lists but are not instantiated by the switch. ``tsn_pipe_reg``
is a valid/ready register stage that loses, doubles and reorders nothing, and no test runs it.
``tsn_clk_gate`` is a latch clock gate whose output follows ``clk`` while ``en`` or ``test_en``,
latched while ``clk`` is low, is set, and ``unit-common`` runs it.

Memories
~~~~~~~~

An array of more than 4,096 stored bits (data and check bits) is placed in PDK macros by the RAM
wrapper. The one-port wrapper ``tsn_ram_sp`` uses the fakeram macros, which have no write mask,
and ``tsn_ram_1r1w`` uses the fakeregfile macros with the write mask tied high. The macros are
tiled in rows and columns. The upper address bits select the row, and the last column carries
unused pad bits. The shape with the fewest macros is chosen, and among equal counts the one with
the fewest unused bits. SECDED encoding, error injection and decoding stay in the wrapper, and the
read latency is unchanged because the macro's output register takes the place of the wrapper's
read register. Arrays of 4,096 bits or fewer stay behavioural and are mapped to flip-flops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x stored bits
     - Macro
     - Macros
   * - cell buffer banks (4)
     - 8,192 x 288
     - ``fakeram7_2048x39``
     - 4 x 32
   * - queue records
     - 8,192 x 204
     - ``fakeregfile_128x64``
     - 256
   * - copy heads and links, queue free list (3)
     - 16,384 x 19 or 20
     - ``fakeregfile_128x64``
     - 3 x 128
   * - cell links, cell free list, cell counts (3)
     - 8,192 x 19, 19, 8
     - ``fakeregfile_128x64``
     - 3 x 64
   * - learning table ways (4)
     - 1,024 x 85
     - ``fakeregfile_128x64``
     - 4 x 16
   * - VLAN table
     - 4,096 x 34
     - ``fakeregfile_128x64``
     - 32
   * - multicast groups
     - 256 x 19
     - ``fakeregfile_128x64``
     - 2
   * - stream table ways, full and short entries (8)
     - 256 x 423 and 256 x 135
     - ``fakeregfile_128x64``
     - 4 x 14 and 4 x 6
   * - ingress record
     - 50 x 643
     - ``fakeregfile_64x64``
     - 11
   * - safety record, transmit timestamp record
     - 64 x 119 and 64 x 103
     - ``fakeregfile_64x64``
     - 2 and 2

The simulation builds use behavioural models of the macros in ``rtl/macros``, which the file
lists find through ``-y rtl/macros``, so simulation runs through the same tiling as synthesis.
Synthesis reads the Liberty views instead and treats the models as black boxes. Fault tests reach a
stored bit through the simulation-only task ``flip_stored_bit(word, bit)`` of either wrapper, which
works for arrays and tiled macros alike. The regfile model
returns the old word when a row is read and written on the same edge, which is what the 1R1W
wrapper promises. The fakeregfile Liberty view does not define that case, so it must be checked
against the real macro before tape-out.

The clock-crossing FIFOs keep their arrays in flip-flops because the macros have one clock. Two
of them exceed 4,096 bits (16 x 265 in the 10G receive path and 4 x 1,040 in the transmit path),
so the layout configuration raises the OpenROAD flow's memory limit (``SYNTH_MEMORY_MAX_BITS``)
for them.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Clock
     - Ports
     - Period
   * - ``clk_core``
     - ``clk_core``
     - 1.876 ns (533 MHz)
   * - ``xg_rx_clk0`` to ``xg_rx_clk7``, ``xg_tx_clk0`` to ``xg_tx_clk7``
     - ``xg_rx_clk[i]``, ``xg_tx_clk[i]``
     - 6.4 ns (156.25 MHz)
   * - ``g_rx_clk0`` to ``g_rx_clk3``, ``g_tx_clk0`` to ``g_tx_clk3``
     - ``g_rx_clk[i]``, ``g_tx_clk[i]``
     - 8 ns (125 MHz)

Every input and output has a delay of 30% of its clock's period, against the line clock of its
port for XGMII and GMII and against ``clk_core`` for the rest. Inputs are driven by a ``BUFx2``
and outputs carry 3.9 fF. The timing exceptions are:

* The 25 clocks form asynchronous groups. Data crosses only through the gray-coded FIFOs and the
  synchronizers in ``rtl/common``, which tolerate any phase.
* The reset and link-up inputs are false paths, because they enter only reset synchronizers and
  two-flop synchronizers.
* Recovery and removal checks are off until layout, because the reset nets are not buffered
  before placement.

The clocks are ideal and the nets have no wire load, so the slack below is optimistic by the
clock skew and the wire delay of a placed design.

Results
~~~~~~~

Measured by the make target in the second column, one unit at a time. Area is the standard
cell and macro area in square micrometres after buffering. The slack is the worst setup slack
between two flip-flops of the unit, and levels count the logic cells between them, with buffers
left out. Paths from and to the unit's ports are in ``unit_timing.txt`` but not in the table,
because their slack there follows from the 30% budget of the constraints and not from the
neighbouring unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Target
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Levels
     - Worst path
   * - ``u_frer``
     - ``make synth-frer``
     - 82,976
     - 43,940
     - 112
     - -108
     - 29
     - ``u_pipe.match_b_q[5]`` to the ``failed`` flag of ``u_pipe.stage_q[5]``
   * - ``u_safety``
     - ``make synth-safety``
     - 204,547
     - 29,848
     - 2
     - +279
     - 16
     - ``u_residence.check_queue_q[2]`` to ``u_residence.max_q[1488]``
   * - ``u_egress_sched``
     - ``make synth-egress_sched``
     - 407,552
     - 60,394
     - 0
     - -23
     - 30
     - ``u_permit.line_q[113]`` to ``u_permit.run_q[261]``
   * - ``u_egress_sched.u_copies``, the copy list alone
     - ``make synth-egress_copies``
     - 78,795
     - 10,249
     - 0
     - +304
     - 22
     - ``entry_q[1]``, the start-written flag of context 0 in slot 0, to ``release_req[11]``
   * - ``u_egress_sched.u_counters``, the transmit counters alone
     - ``make synth-egress_counters``
     - 13,090
     - 2,004
     - 0
     - +1,012
     - 10
     - ``u_counters.s2_init_q`` to ``u_counters.s3_sum_q[31]``
   * - ``u_gate.u_core_a.g_list[0].u_list``, port list of copy A
     - ``make synth-gate_port_list``
     - 16,150
     - 2,191
     - 0
     - +598
     - 20
     - ``oper_q[42]`` to ``ra_cyc_off_q[31]``
   * - ``u_gate.u_core_a.u_cycle``, cycle unit of copy A
     - ``make synth-gate_cycle``
     - 7,149
     - 905
     - 0
     - +285
     - 23
     - ``cycle_q[1]`` to ``sum_q[31]``
   * - ``u_gate.g_port[0].u_left``, time-left stage of port 0
     - ``make synth-gate_left``
     - 15,135
     - 1,967
     - 0
     - +492
     - 21
     - ``now2_q[32]`` to ``second_left_q[11]``
   * - ``u_gate.u_walk``
     - ``make synth-gate_walk``
     - 49,371
     - 6,740
     - 0
     - +352
     - 26
     - ``list_q[0]`` to ``seg_length_q[10]``
   * - ``u_psfp``
     - ``make synth-psfp``
     - 69,362
     - 19,589
     - 34
     - +196
     - 28
     - ``u_meter.wb_match_q`` to ``u_meter.wb_q[48]``
   * - ``u_bufmgr``
     - ``make synth-bufmgr``
     - 275,090
     - 701,299
     - 960
     - -43
     - 22
     - ``u_queue.done_valid_q`` to ``u_adm.queue_code_q[374]``
   * - ``u_stream_id``
     - ``make synth-stream_id``
     - 143,770
     - 41,718
     - 80
     - +452
     - 12
     - ``g_way[3].u_full.g_macro.read_row_q`` to ``g_way[0].u_full.err_single``
   * - ``u_host_rx``
     - ``make synth-host_rx``
     - 37,141
     - 5,489
     - 0
     - +178
     - 20
     - ``a_total_q[7]`` to ``crc_q[4]``
   * - ``u_host_ts``
     - ``make synth-host_ts``
     - 16,823
     - 2,881
     - 2
     - +229
     - 21
     - ``u_record.u_adjust.stage2_sec_q[1]`` to ``u_record.u_adjust.out_time[78]``
   * - ``u_time``
     - ``make synth-time``
     - 62,808
     - 9,913
     - 2
     - +283
     - 22
     - ``u_counter.out_sec_q[1]`` to ``u_counter.ptp_now[77]``
   * - ``u_ingress_arb``
     - ``make synth-ingress_arb``
     - 101,373
     - 17,532
     - 11
     - +681
     - 16
     - ``u_parser.s1_type_offset_q[2]`` to ``u_parser.s2_udp_ptp_q``
   * - ``u_fwd``
     - ``make synth-fwd``
     - 57,217
     - 35,894
     - 98
     - +509
     - 12
     - ``u_fdb.g_way[0].u_ram.g_macro.read_row_q[2]`` to ``u_fdb.g_way[0].u_ram.err_double``
   * - ``u_egress_editor``
     - ``make synth-egress_editor``
     - 200,149
     - 29,118
     - 0
     - +519
     - 14
     - ``u_in.rptr_q[0]`` to ``u_in.g_bank[2].u_bank.g_array.raw_q[237]``
   * - ``u_csr``
     - ``make synth-csr``
     - 21,546
     - 2,967
     - 0
     - +754
     - 17
     - ``u_regs.code_q[802]`` to ``u_regs.code_q[803]``
   * - 1G port, each of 4
     - ``make synth-port_g0``
     - 77,727
     - 11,517
     - 0
     - +890
     - 16
     - ``u_rx_mac.u_tally_sync.stage_q[21]`` to ``u_rx_mac.reset_frames_q[15]``
   * - 10G port, each of 8
     - ``make synth-port_xg0``
     - 102,812
     - 15,131
     - 0
     - +890
     - 16
     - ``u_rx_mac.u_tally_sync.stage_q[21]`` to ``u_rx_mac.reset_frames_q[15]``
   * - ``u_host_tx``
     - ``make synth-host_tx``
     - 32,052
     - 4,732
     - 0
     - +1,077
     - 6
     - ``rd_ptr_q[0]`` to ``m_tuser[14]``

The safety, scheduler, transmit counter, port, ingress arbiter, PSFP, buffer manager, editor,
copy list and gate rows were measured on this RTL. The other rows are of units whose own RTL has
not changed since they were measured, apart from a lint rewrite of one prefix OR in FRER with
the same logic. The whole gate unit and the top-level glue were not synthesized on this RTL, and
the whole design was not timed, so the paths between units are not measured on it.

The whole scheduler misses the period by 23 ps in the permit unit, from a line state register
(``line_q``) to a run register (``run_q``). That path was not worked on. Its worst port path,
from the read response (``rd_rsp``) into the fault register, has -115 ps under the 30% input
budget.

The buffer manager misses the period on this RTL, where it had +10 ps before the changes for
fault indexes and for the cut of a frame that finds no free cell. Its worst path returns the
cells of a finished copy to the count of its queue. The return select picks the queue by
``done_valid_q``, and the queue's codeword is read from the register array, decoded, reduced by
the cells and encoded again into the array in one cycle. Yosys merged the ``done_valid_q`` of
``u_adm`` with the register of the same name in ``u_queue``, so the path starts at the latter.
The path was not worked on.

The port rows give the core domain. The line domains of the same runs have the slack below.
The transmit paths run from the preemptable FIFO of the transmit MAC into the MAC merge.

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Period (ns)
     - Slack (ps)
     - Levels
     - Worst path
   * - 10G
     - transmit
     - 6.4
     - +4,420
     - 28
     - ``u_tx_mac.g_fifo[1].u_beat_fifo.rd_bin_q[0]`` to ``u_mm_tx.wr_ptr_q[2]``
   * - 10G
     - receive
     - 6.4
     - +4,537
     - 26
     - ``u_decoder.word_code[5]`` to ``u_mm_rx.cont_crc_q[11]``
   * - 1G
     - transmit
     - 8
     - +5,873
     - 28
     - ``u_tx_mac.g_fifo[1].u_beat_fifo.rd_gray_q[3]`` to ``u_mm_tx.ahead_q[10][20]``
   * - 1G
     - receive
     - 8
     - +6,322
     - 26
     - ``u_decoder.word_code[5]`` to ``u_mm_rx.cont_crc_q[22]``

The gate unit is timed in parts, because it does not finish in one run on the shared machine.
``make synth-gate`` was ended by the out-of-memory killer after 16 minutes in the memory passes
of Yosys, at 3.8 GB while other jobs held the rest of the 24 GB, and an earlier run was stopped
after 41 minutes in the same passes. Copy A of the list core alone (``u_gate.u_core_a``) reached
1.7 million generic cells and 10 GB and was stopped after 19 minutes, before abc. The parts are
the first port list and the cycle unit of copy A, the walk, and the time-left stage of port 0.
The list RAMs, the table access, the comparator of the two copies, the arbitration of the
shared cycle unit and the stream lists are in no part and were not timed. The copy list was
timed alone for the same reason, because the run of ``make synth-egress_sched`` on its second
change reached 406,371 cells and 4.4 GB and its timing step had not finished. On this RTL the
whole scheduler finished in 34 minutes with 4.4 GB in Yosys, and its timing step took 10 to
14 minutes.

Paths through the ports of a part meet the 30% budgets of both sides only in part. In the port
list, the event compares from ``now`` to the read address (``rd_addr``) have -88 ps, and the
walk has -13 ps from the read data (``rd_data``) into ``seg_length_q``. In the unit ``now`` and
the read data come from flip-flops and the read address meets the RAM select, so these paths
are not measured. The next event time of a list leaves the list with 282 ps to spare under
the output budget and is compared once more in the time-left stage before a register, which
takes 514 ps to spare under the input budget. The two sides add up to about 1,830 ps of the
1,876 ps period, but they were not timed together. The editor took 6 minutes with 1.3 GB of
memory, the copy list 6 minutes with 1.6 GB, and each gate part 1 to 9 minutes with 1.2 GB, on a
machine shared with other simulation and synthesis runs. On this RTL the safety unit took
8 minutes, the 10G port 9 minutes, the 1G port 26 minutes, the ingress arbiter 12 minutes, PSFP
2 minutes, the buffer manager 16 minutes and the transmit counters 1 minute, each with at most
1.5 GB in Yosys, on a machine shared with a layout
run and top-level simulations. In the earlier runs every unit used less than 3.1 GB
of memory, and the buffer manager took 19 minutes on an idle machine. The stream identification
and PSFP units took 20 minutes each, the safety unit 18 minutes, the buffer manager 26 minutes
and the FRER unit 59 minutes on a machine shared with other simulation and synthesis runs. The buffer manager
also has a path from ``requeue_req`` to ``scrub_rsp`` through the unit with -810 ps under the
input and output budgets of 30% each, which was not worked on.

The following paths were changed for timing. Each slack is between flip-flops, before and after
the change, from the netlists of the unit:

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps)
     - After (ps)
     - Change
   * - cell read request from the scheduler into the cell buffer and link RAM address pins
     - -3,277 (full design, earlier RTL)
     - +1,279 from the request port under the 30% input budget, which ends on flip-flops only
     - ``tsn_bufmgr_cells`` copies the request into one register per data bank and one for the
       link RAM in the write slot before its read slot, and the RAMs take the copies
   * - read-slot grant into the in-flight count and the in-flight fault
     - -222
     - +285
     - ``tsn_egress_contexts`` adds a granted read's beats to the in-flight count a cycle later
   * - release pick of the copy list (``u_copies.head_q`` to ``u_copies.back_q``)
     - -550
     - -178
     - ``tsn_egress_copies`` counts written frames with an adder tree and selects the releasing
       context one-hot
   * - release pick of the copy list, second change
     - -178
     - +304, copy list alone
     - ``tsn_egress_copies`` lets each context take from its own pick bit and withdrawn flag,
       forms the report count and kinds for no take, a tail take and a head take ahead of the
       take, reads the held slots from a mask kept with the head and count, and finds the lowest
       ready context by a prefix OR
   * - gate time-left stage, earliest later event (``later_q`` to ``second_q``)
     - -2,423
     - +492 for the stage, whose worst path is now the time left
     - ``tsn_gate_left`` compares every pair of candidates at once and selects the earliest
       one-hot
   * - gate list, next event time of the view (``cur_end_q`` to ``view.next_time``), under the
       30% output budget
     - -228
     - +282
     - ``tsn_gate_list`` compares the change time with the current and the cycle end side by
       side instead of with the earlier of the two
   * - gate cycle unit, seconds fold (``bit_q`` to ``fold_q``)
     - -93
     - +285 for the unit, whose worst path is now the start of the end-time sum
     - ``tsn_time_cycle`` shifts the seconds difference up a bit per fold step and folds its top
       bit, instead of selecting the bit by the step index
   * - statistics parity check into the fault register
     - -1,216
     - +190
     - ``tsn_stats`` finds the lowest failing counter one-hot instead of by a priority chain
   * - statistics counter update into its parity bit
     - -506
     - +696
     - ``tsn_stats`` takes the new parity from the low part of the sum and the carry into the
       high part
   * - FRER copy A, from the forwarding match through the recovery logic to the lost count of
       stage 3 (``u_pipe.stage_q[2]`` to ``u_pipe.stage_q[3]``)
     - -717
     - +211
     - ``tsn_frer_pipe`` compares the instance indexes for forwarding a cycle ahead, and both
       copies give the lost numbers as a vector that the commit counts with an adder tree
   * - FRER copy B into the disagreement flag of stage 5
     - -467
     - -108
     - as for copy A
   * - FRER counter word into the data pins of the counter RAM
     - -287
     - +1,334 at the RAM pins, -13 from the counter forwarding through the latent-error test
       into the fault FIFO
     - ``tsn_frer_pipe`` registers the counter RAM write and forwards the counters from one stage
       more, and tests the latent-error spread with two sums instead of a negation
   * - FRER issue slot through the port rank into the read enables of the instance RAMs
     - -205
     - +38
     - ``tsn_frer`` counts the recovery ports below the issuing one with a prefix OR and an adder
       tree instead of a chain of compares
   * - PSFP meter, from the stage 4 operation through the state forwarding to the table read
       data and the write-back state
     - -173
     - +177
     - ``tsn_psfp_meter`` compares the meters for forwarding a cycle ahead, reads the table state
       apart from the bucket arithmetic, and tells a full bucket by the sign of a sum taken one
       below
   * - safety unit, fail-safe marks from the codeword through the pick and the encoder back to
       the codeword
     - -186
     - +263, into the register of the picked word's data +298
     - ``tsn_safety_marks`` registers the picked word and writes its correction back a cycle
       later, and leaves the word out of that cycle's pick
   * - safety unit, round robin of the holding queues through the selected head and the SECDED
       encoder into the record RAM (``last_q`` to ``u_record`` array)
     - -237
     - +279 for the unit, whose worst path is now in the residence monitor
     - ``tsn_safety`` chooses the grant a cycle ahead from the ``valid_next`` flags of the
       holding queues and holds it one-hot, so the heads pass only an AND-OR select
   * - scheduler, in-flight and response checks deciding whether the counter RAM's fault is
       taken, into the counter RAM write data (``u_contexts.add_ctx_q`` to ``u_counters``)
     - -250
     - -23 for the unit, whose worst path is now in the permit unit
     - ``tsn_egress_sched`` moves the counter fault into a register of its own whenever that
       register is empty, and the response checks decide only when the held fault leaves. A
       counter fault leaves the scheduler one cycle later than before
   * - buffer manager, enqueue class register into the write enable of the copy link RAM
     - -97
     - +163, from the one-hot queue register
     - ``tsn_bufmgr_queue`` keeps the queue of the next enqueue step one-hot in a register and
       selects the state words by it

The before figures of FRER copy B, the counter word and the issue path were measured after the
forwarding matches had been moved a cycle ahead, which left copy A at -595 ps and showed them.
The other before figures are from the results table of the earlier RTL. In the netlist the
pipeline registers are one vector (``u_pipe.stage_q[0]``), and the paths above are named by the
fields of the RTL. The prefix OR of the issue rank was written with a local variable after the
FRER run, for lint, with the same logic.

The PSFP, buffer manager, FRER and safety round robin changes keep the cycle timing of every
output of their units. The FRER counter RAM is written a cycle later, which the longer counter
forwarding covers, and the copies now compare their vectors of lost numbers, which catches
every disagreement that the compare of the counts caught. The fail-safe marks correct a
single-bit error a cycle later than before. The mark output and the read data come from the
decoded words, so they do not change, and the error is reported once, in the same cycle as
before. Each forwarding match register and the one-hot enqueue queue has an assertion that
compares it with the direct compare. The safety grant is chosen from the state that the holding
queues will have in the next cycle, so every record enters the record FIFO in the same cycle as
before, and an assertion of each queue checks that state against the queue a cycle later.

The unit tests ``make unit-frer``, ``make unit-psfp``, ``make unit-bufmgr`` and ``make unit-csr``
(which contains the safety unit) pass on the RTL of those changes, and ``make lint-full`` is
clean. No unit test injects an error into the fail-safe marks. The top-level tests
``make top-frer_hazard`` and ``make top-frer_streams`` were not run on those changes, because the
top-level testbench build had not finished after an hour on the shared machine and was stopped.
After the change of the safety round robin, ``make unit-safety``, ``make unit-csr``,
``make top-fault_lines``, ``make top-safety_inject`` and ``make top-fault_campaign`` (seed 1)
pass. After the change of the scheduler's counter fault, ``make unit-egress``,
``make unit-sched``, ``make top-fault_campaign`` (seed 1, 1,000 upsets, none missed),
``make top-fault_lines``, ``make top-safety_inject``, ``make top-smoke_10g``,
``make top-latency``, ``make top-link_loss_reports``, ``make top-release_abandon``,
``make top-gate_step_permit`` and ``make top-preempt_abandon_tag`` pass at seed 1, and the other
top-level tests were not run on it.

The statistics rows above were measured on the earlier counters in flip-flops. These counters
are now counter RAMs (Counter RAMs in the safety chapter), which are timed within ``u_safety``,
``u_ingress_arb`` and the transmit counter part of the scheduler.

The copy list and statistics changes keep the function of the earlier RTL. A Yosys equivalence
check (``equiv_simple`` and ``equiv_induct``) at the formal configuration proved every register
and output equal. It left one internal signal of the copy list unproven, the withdrawn flag of
the picked copy, which the new RTL clears when no context is ready and which is not used then.
The second change of the copy list keeps every register of the first and adds the mask of held
slots, which an assertion compares with the head and count in every cycle. The releases, the
requeues and their order and cycles are unchanged, and ``make unit-sched`` (seeds 1 to 3),
``make unit-egress`` and ``make unit-gate`` pass on it, as do the top-level tests
``make top-link_loss_reports``, ``make top-release_withdraw_load``,
``make top-release_abandon_gig``, ``make top-stats_sent_withdrawn``, ``make top-gate_queued``
and ``make top-all_ports_uniform``. No equivalence proof was run on it.

The three gate changes keep the function and the cycle of every register. The two core copies,
their two-cycle stagger and their comparator are unchanged, because both copies use the changed
list and cycle unit. The time-left stage asserts that its pick is one-hot whenever a candidate is
valid and that no valid candidate is earlier than the picked time, and the list asserts that its
next event time is no later than any event it reports. ``make unit-gate`` passes on this RTL at
seeds 1 and 2, each with a transition error of -500 to +1,250 ps over 57,114 transitions, and
gave the same figures and check count on the RTL with the list and time-left changes only.
``make lint-full`` is clean. The top-level gate tests (``make top-gate_queued``,
``make top-gate_swap_past``, ``make top-gate_step_30us``) and ``make top-gig_tag_insert`` were
not run, for lack of time. No equivalence proof was run on the gate changes. The editor and the
copy list were not changed, so ``make unit-egress`` was not run.

The buffer manager in the table was synthesized before the copies of the cell read request
carried the ``keep`` attribute, and Yosys had merged them into one register, whose fanout the
buffering step then spread over a buffer tree. With the attribute the copies stay separate in
the coarse synthesis of ``tsn_bufmgr_cells``, and the full unit has not been synthesized again.

A cell read request now needs a full cycle before its read slot. The read-slot arbiter loads its
request register on the odd slots, so the request is always in place a cycle early and the read
rate is unchanged. A request that first appears in a read slot would wait for the next one. The
register between admission and enqueue of the earlier RTL is the third admission stage of
``tsn_bufmgr_adm`` now, and its load enable is buffered inside the buffer manager. From the
FRER unit's ready (``adm_out_ready``) it meets the period with 273 ps to spare under the 30%
input budget, so it was left unchanged. The copy list's release pick meets the period after its
second change, with 304 ps to spare in the copy list alone (22 levels), where it was 178 ps
short after the first. After two changes the FRER unit misses by 108 ps from the forwarding
select of copy B through the recovery logic and the compare of the copies into the ``failed``
flag of stage 5 (29 levels), and by 13 ps from the counter forwarding through the latent-error
test into the fault FIFO. Both paths start with the priority select of the youngest matching
result, which could also be resolved one-hot a cycle ahead, but that was not tried. The
copy-return path into the queue counts enters the buffer manager at ``requeue_req`` and
``deq_req``, and its slack in the whole design was not measured.

The CRC-256 of the editor is not pipelined. The worst path of the editor between flip-flops is
in its input buffer, with 519 ps to spare, so the CRC paths have at least as much.

Layout
------

``make pnr`` takes every unit through the stock OpenROAD flow in ``$FLOW_HOME`` on ASAP7, from
synthesis to a routed layout, one flow run per unit. ``make pnr-<unit>`` runs one unit, named by
its module without the ``tsn_`` prefix (``pnr-host_ts`` for ``tsn_host_ts``). Every run reads the
sources of ``rtl/full.f`` with ``TSN_CFG_LAYOUT`` defined, which selects the layout configuration
of ``rtl/layout.f``, and all units share one configuration (``pnr/config.mk``) and one constraint
file (``pnr/constraint.sdc``). The results go to ``$(BUILD)/pnr``. The target does not run in CI.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - slang (``SYNTH_HDL_FRONTEND``), ``SYNTH_ARGS = -noabc``, empty ``ADDER_MAP_FILE``
   * - Corners
     - ``WC`` for optimization, ``WC`` and ``BC`` for timing (``CORNERS``)
   * - Macros
     - the fakeram and fakeregfile LEF and Liberty views that the RAM wrappers can place
       (``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``), ``MACRO_PLACE_HALO = 10 10``,
       ``GDS_ALLOW_EMPTY = fake.*``
   * - Memory limit
     - ``SYNTH_MEMORY_MAX_BITS = 4528``, the host receive staging (4 entries of 1,132 bits), above the 10G receive FIFO of 4,240 bits
   * - Floorplan
     - 30% core utilization (20% for ``csr``), placement density 0.55

The macro halo is the platform's 10 um. A fakeregfile has its signal pins on M4 at a 96 nm pitch
along one long edge (about 290 pins on a ``fakeregfile_64x64``), and the halo leaves the router
room to fan them out. The lower utilization and density leave room for the halo and for the hold
buffers of the port paths (see Layout results). The register unit has 5,035 ports, which need a die
perimeter of 484 um at the pitch of the I/O placer, so its die is sized by the ports.

The constraint file names the clocks by port. The core units have one clock (``clk``), and the
port wrappers have ``clk_core``, ``clk_rx`` and ``clk_tx``, with the line period chosen by the
presence of XGMII ports. Every other port has a maximum delay of 30% of its clock's period and a
minimum delay of 0 against the clock of its side, so each unit may use 70% of the period between
its port and its first or last flip-flop, and hold is checked for a driving flip-flop with no
clock-to-output delay. Inputs are driven by a ``BUFx2`` and outputs carry 3.9 fF. The core reset
(``rst_n`` or ``rst_core_n``) comes from the reset synchronizer of the top level and is timed
like data, so its recovery and removal checks are part of the run. The exceptions are:

* The three clocks of a port wrapper form asynchronous groups, because data crosses between them
  only through the gray-coded FIFOs and the synchronizers.
* The line resets (``rst_rx_n``, ``rst_tx_n``) are false paths, because they enter only the
  reset synchronizers of the port wrapper.

``pnr/check_reports.py``, which ``make pnr-<unit>`` runs after the flow, reads the metrics of
global route, detailed route and the final report, the summary sections of the final timing
report and the router's DRC report. It fails on a missing report or section, on a line of a
summary section that it cannot parse, and on a run without a final database. The unit passes
with every net routed (as many nets after detailed route as after global route), no DRC
violation, and no negative setup or hold slack. OpenSTA reports the worst slack over both
corners.

Layout results
~~~~~~~~~~~~~~

The host timestamp unit passes its report check. It was run with ``make pnr-host_ts`` on eight cores shared with other
simulation and synthesis runs, at a load average of about 25. Synthesis in the flow gave 17,120
standard cells and two ``fakeregfile_64x64`` macros in 41 s, and the die is 98.4 um square. The
cell counts include the tie, tap and end cells and the buffers of each step. The slack of a step
is the worst over both corners, and the corner is named where it was read separately.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Utilization
     - Setup slack (ps)
     - Hold slack (ps)
     - Wall time
     - Peak memory
   * - floorplan
     - 18,424
     - 30.7%
     - -1,439 (no placement)
     - -8.2
     - 4 min 30 s
     - 0.40 GB
   * - placement
     - 19,328
     - 30.7%
     - +131
     - +9.0
     - 11 min 15 s
     - 0.70 GB
   * - clock tree
     - 23,361
     - 34.6%
     - +90
     - +0.06
     - 3 min 48 s
     - 0.62 GB
   * - global route
     - 23,361
     - 34.6%
     - +8.1 (WC), +422 (BC)
     - +69 (WC), +19.5 (BC)
     - 10 min 24 s
     - 0.83 GB
   * - detailed route
     - 23,361
     - 34.6%
     - not read
     - not read
     - 47 min 57 s
     - 9.1 GB
   * - fill and final report
     - 23,361
     - 34.6%
     - +29.0 (WC), +444 (BC)
     - +65.4 (WC), +14.3 (BC)
     - 2 min 5 s
     - 1.0 GB

Global route found no overflow on any layer, with 22,029 nets and at most 22.5% of the M2 capacity
used. The first pass of detailed routing took 31 min and left 4,698 violations, 3,606 of them on M2
(1,968 end-of-line keep-out, 839 to recheck, 369 shorts and 330 end-of-line) and 132 on M4, the
layer of the macro pins. The second iteration (4 min 28 s) brought them down to 434, and the fourth
to none. The whole run took 1 h 21 min, and ``pnr/check_reports.py`` passes it with every one of
the 22,029 nets routed, no DRC or antenna violation and no negative slack. With a 2 um macro halo, 40% utilization and a
density of 0.60, the same unit had left 2,632 violations after the first iteration and was stopped
after 2 h 10 min without converging. The three settings were changed together, so the share of each
in the faster convergence is not known.

The clock tree step inserts 3,749 hold buffers (9.3% of the cell area) at 2,615 endpoints. The
tree has a latency of up to 277 ps at the flip-flops, balanced against the clock pins of the
macros, while an input changes at 0 ps against the ideal clock. A path from an input port
therefore needs up to that latency in delay, and the worst one (``rst_n`` to the reset pin of
``request_q[252]``) needed 265 ps, whereas a path between flip-flops of the unit sees the latency
at both ends. How many of the buffered endpoints are fed from ports was not counted. In the
switch the driving flip-flop of the neighbouring unit sits behind a clock tree too, so most of
these buffers will not be needed. The constraints do not model the latency of the launching
clock, and the buffers stay until a budget of the top-level tree is known.

The register unit (``make pnr-csr``) has 26,355 cells and no macros after synthesis in the flow.
At 30% utilization I/O placement stopped with ``PPL-0024``, because the die perimeter of 426 um
holds 4,372 pin positions for its 5,035 ports. At 20% the die is 129.9 um square, and the run
was given two threads at low priority.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Utilization
     - Setup slack (ps)
     - Hold slack (ps)
     - Wall time
     - Peak memory
   * - floorplan
     - 28,462
     - 20.6%
     - -5,148 (no placement)
     - -1.8
     - 1 min 12 s
     - 0.46 GB
   * - placement
     - 32,388
     - 21.9%
     - +537
     - +19.1
     - 11 min 18 s
     - 0.91 GB
   * - clock tree
     - 37,528
     - 24.6%
     - +183
     - +0.12
     - 4 min 35 s
     - 0.81 GB
   * - global route
     - 37,530
     - 24.6%
     - +72.8
     - +22.1
     - 12 min
     - 1.23 GB
   * - detailed route and finish
     - 37,530
     - 24.6%
     - +59.7
     - +19.1
     - 2 h 52 min
     - 12.1 GB

Its clock tree step inserts 4,834 hold buffers, and global route routed 37,435 nets with no
overflow and at most 18.8% of the routing capacity used. The repair after global route inserts two
buffers. Detailed routing left 7,681 violations after its first iteration, 942, 602 and 10 after
the next three and none after the fifth. The wall time of that step includes about an hour in
which the run was stopped to free the cores, and the whole run took 145 min of processor time.
``pnr/check_reports.py`` passes it with all 37,441 nets routed (the 37,439 of global route and the
two of the inserted buffers), no DRC or antenna violation and no negative slack.

The host receive adapter (``make pnr-host_rx``) first stopped in synthesis on the memory limit of
the flow, which its 4 x 1,132-bit frame staging exceeds, and after the limit was raised its global
route overflowed at 30% utilization (1,630 edges over all layers at 21% average use). At 20% it
has 47,832 cells and routes with no DRC or antenna violation and hold +37.0 ps, but its setup
slack is -345.5 ps on the paths from the stream inputs into ``a_data_q`` under the input budget of
the constraints and -22.2 ps between flip-flops (``rd_ptr_q`` to ``a_user_q``), so it fails the
report check after two attempts. The check also finds 44,850 nets after detailed route against
42,648 after global route, more than the repair buffers that it counts, because the timing repair
of the global route step inserts and removes buffers as well. The run took 99 min and 16.3 GB at
most.

A run of the safety unit was stopped in global placement, because Yosys in the flow gave it
175,303 cells, far more than a single run takes in this time.
