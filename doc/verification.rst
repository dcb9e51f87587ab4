Verification plan
=================

The switch is verified at two levels. The hardest units have testbenches of their own, each with
an independent model of its unit written from the unit's rules. The whole switch is tested at its
ports by the top-level testbench, whose expected values come from a C transaction-level model
over DPI-C written from the interface specification. Neither model reads the RTL. Every test runs
on fixed seeds with assertions on and from random initial state (``+verilator+rand+reset+2``),
and a cycle watchdog ends a hung run as a failure. A test passes when it prints exactly one
``PASS`` line and no ``FAIL`` or assertion line (``dv/scripts/run_test.sh``).

A zero-delay simulation resolves every synchronizer in the same cycle, so a crossing whose clear
and data paths race by one cycle would pass. The ``unit-common`` build therefore defines
``TSN_SYNC_JITTER``, under which the first stage of ``tsn_sync`` takes the value of the previous
clock edge at random. No other build defines it.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Test
     - Unit
     - What it checks
   * - ``unit-common``
     - common blocks
     - SECDED over every single and double flip for four widths, both CRC blocks against a bitwise
       reference for every byte count, RAM wrappers with injection, the clock-crossing FIFO at
       four clock pairs and the pulse synchronizer at two (R-5, R-7): each side's reset at twelve
       phases of the other clock in mid-traffic, pulses shorter than the far clock period, the far
       clock stopped during the reset, a second reset during the release of the first, outputs
       changing only at their own side's clock edges, no stale, repeated or lost entry, the
       exact discard count, the read side's reset seen on the write side from its second or
       third edge, and a transfer offered in the first cycle after each release
   * - ``unit-mac``
     - port side
     - XGMII and GMII receive and transmit against the testbench's own frame list and CRC: lane 0
       and lane 4 starts, 10G starts in lane 4 of the word that ends the frame before (after its
       terminate or after data with no terminate), a control character or a terminate in place of
       data byte 0, deficit idle count, bad FCS, receive errors, runts, oversize and endless
       frames, full receive FIFO, underrun and error-mark aborts, start permits, a reset of each
       domain alone in mid-frame with a transfer in the first cycle after it, the discard counts
       of a receive reset with the core stalled, every egress SFD event with the random tag of its
       frame's first beat. The MAC merge sublayer is checked against the MAC merge decoder of the
       testbench on both ports, every continuation on the wire compared octet by octet with the
       standard form (six preamble octets, SMD-C and the fragment count): random preemptable frames of 64 to 1,522 bytes cut into mPackets
       with express frames between them at every ``add_frag_size``, received and sent back to
       back, each receive error of the error outcome table followed by a frame that must be
       reassembled, MM-1 to MM-10, hold, an abandon with its errored final fragment when
       ``pre_open`` falls while the remainder is held, four frames in a row that wait unstarted
       behind hold and are abandoned whole, each copy then sent with its own tag, three closes
       that reach the MAC merge in the transmit cycle in which hold falls for a waiting frame,
       which is abandoned whole and sent once later, one egress SFD event for every SFD and
       SMD-S on the wire and none for an SMD-C while preemption is active, a core reset placed 0
       to 9 core cycles after the close of a held remainder (both outcomes, the errored final
       fragment and the error at the reset, must occur, and a frame of each FIFO must leave after
       the reset), a frame taken under active preemption that waits behind hold while preemption
       stops and three express frames pass it, every frame around it with its own tag, three
       short frames offered whole behind a frame on the line that wait behind hold until their
       gate closes and are abandoned unstarted although hold then falls with the gate still
       closed, each copy sent once after the gate opens, short preemptable frames back to back
       under active preemption at line rate (at least 99.5% on each port), a frame of 64 to 96
       bytes taken whole while responds owed to the partner keep the line busy and preemption
       becomes active through ``preempt_enable`` or a received respond, with hold asserted before
       the close and released after it (the frame must leave whole with an SFD ahead of the
       close), frames of 110 bytes and of 124 to 600 bytes taken in part at the activation,
       which must be abandoned unstarted at the close, verification that
       succeeds, that fails
       after three verifies 1 ms apart and that restarts after a link loss in a fragment, the
       express latency against 1,522-byte preemptable frames within a minimum fragment (DR-7), the
       receive timestamps of SMD-S and SFD frames within one core cycle of each other (DR-6),
       every counter event of ``mm_events`` against the decoders, and on each FIFO of both ports a
       permitted frame whose class gate is closed at the MAC, which is withdrawn unstarted. CI
       runs it at seeds 1, 2 and 3 (``unit-mac``, ``unit-mac-seed2``, ``unit-mac-seed3``), and
       with ``+mpacket`` at seed 1 (``unit-mac-mpacket``), which adds verify and respond mPackets
       next to permitted frames (described below)
   * - ``unit-ingress``
     - arbiter, parser, stream identification
     - cell order and links, descriptor fields and parse results against the frames built by the
       testbench, express-first priority, discard until a start after a receive reset, frames
       cut when every buffer cell is owned, stream lookups with set overflow into the CAM,
       injected single and double errors, upsets planted in one copy of two ways of one set and
       read by one lookup or by a table read of another way, each reported with its own index
   * - ``unit-fwd``
     - forwarding
     - learning, moves, static entries, aging, an aging period lowered while aging is off and
       while it is on, VLAN membership and untagged sets, multicast groups, same-set learning 2,
       4 and 6 cycles apart (DR-1), table writes racing learning, injected errors
   * - ``unit-bufmgr``
     - buffer manager
     - random allocation, admission, enqueue, multicast reads, flush and admission drops against
       the testbench's model, frames two cycles apart filling one queue and one port to their
       limits, the Murphi counterexamples as directed cases, invariants every cycle
       (free plus owned equal capacity, read count never above copy count, no double free), every
       cell and descriptor free at the end of each phase (DR-3), the post-reset walk from random
       RAM contents with no port open during it and then every word of every RAM and state array
       read behind the ports and checked against the code (R-10), copies returned to the head of
       their queue under random traffic and dequeued again with their own copy descriptor, and
       the cell conservation checker of the proofs in every cycle at both sizes
   * - ``unit-egress``
     - scheduler and editor
     - every frame's bytes and FCS for unedited frames, tag and R-TAG insertion at 64 and 1,522
       bytes with and without a VLAN tag, tag and R-TAG removal with padding to 64 bytes (R-3),
       uncorrectable cells, a corrupted stored FCS, an upset forced into the shift register during
       a tag insertion and an R-TAG insertion (DR-11), strict priority, one permit per frame,
       flush on link down, read-slot order after a common open, an abandon in mid-frame with up
       to two frames behind it (copies returned newest first, each queue sending its frames whole
       and in order, no permit used and no frame started before the resume), every insertion on
       the 1G ports at the lengths where the added bytes cross a beat or a cell, with the MAC model
       starting at the thresholds of the specification (C-57), and the sent events of every port
       against the sent reports of the MAC model, host frames included (C-58)
   * - ``unit-sched``
     - scheduler permits, hold, shapers and dequeue order after a return
     - the guard band at every boundary for 64 to 1,522-byte frames at 10G and 1G (one ns less
       fails), the fragment bound of the express estimate with and without active preemption, the
       hold lead against express windows and preemptable closes, 20 random gate cycles per port in
       which every started frame must end before its close, and two shapers against a model of the
       credit-based shaper in real arithmetic (rate, high and low credit, freeze while closed),
       and the gate state of the preemptable class in transmission sent to each line port one
       cycle after random gate states, and open while no preemptable frame is in transmission,
       all under the properties of the closed-gate checker bound into the permit unit. The
       dequeue selection, MAC state and copy list run against a queue model that serves a dequeue
       ahead of a return to the same queue in one cycle. An abandon and a withdrawal each leave a
       second copy of the class queued with the gate reopening in the cycle of the report, and
       both copies must be released in order (C-48)
   * - ``unit-csr``
     - CSR, time unit, fault aggregation
     - every register's reset value and read-back, AXI4-Lite ordering cases, table command
       time-out, TMR and configuration upsets, the PTP clock from reset and against exact
       arithmetic, timestamp matching by tag with a dropped frame's event left over (DR-6), fault
       line latency, acknowledge and record overflow, both gate sources in every cycle of a
       burst and two records a cycle into a filling FIFO, scrub requests to the egress record RAM and
       the threshold RAM (a flipped bit reported and written back, an answer after 3 cycles, a
       record outside the FIFO not read, a threshold scrub cancelled by a table write)
   * - ``unit-safety``
     - event intake of the safety unit
     - every source twice in consecutive cycles, two stream identification events in a row among
       events of other sources, every source at its whole event budget from one cycle with source
       15 beside them, the same bursts with the island not reading, and one source alone after a
       clear. A model of the Safety interface checks each record's unit, class, index and time,
       the order of each source, the write into the record FIFO between 2 and 107 cycles after
       the event (exactly 2 for source 15), the class lines in the cycle after the events, the
       overflow count and level, and that a lost event is never followed by a record of its source
   * - ``unit-counter``
     - counter RAMs of the statistics, the receive counters and the transmit counters
     - every read under random events of every source equal to the testbench's count at the
       documented age of the answer, every counter of one port at the peak rate of its source for
       five visit intervals, 2,500 admission drops and 2,500 editor drops at one per two cycles,
       planted upsets in counter words, increment registers and a poison bit (one fault each, an
       error response on read until the word is written), a single and a double flip injected on
       write, and two upsets found while the unit takes no fault, reported once each when it
       does, with a write that waits for its report
   * - ``unit-merge``
     - MAC merge table port
     - reset values, read-back of random configurations and their outputs to the port and the
       scheduler, the verify time limits, every refused request, counters against random event
       pulses and a wrap, status bits, injected single and double errors in a configuration entry
       and counter parity errors found by an update and by a read, with their fault records

Top-level tests
---------------

The top-level tests run on the full build (``rtl/full.f``, 8,192 cells and 16,384 copy
descriptors) with all 25 clock domains, their phases drawn from the seed. The layout build (512
cells) is not used for them because it is not faster. Its generated C++ is as large as that of the
full build, since the RAM depth only sets array sizes, and the figures of the README are measured
on the full build.

Cases that need a small buffer run the same testbench on the formal build (two 10G ports, one 1G
port, 16 cells and 32 copy descriptors) as ``make topf-<name>``. The testbench takes its port
counts from the build, and the reference model, which has the ports of the full build, keeps the
ports that the build lacks with their links down.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top-smoke_10g``
     - learning, then one 10G port to another
   * - ``top-gig_ports``
     - the 1G ports alone at line rate, measured as below
   * - ``top-all_ports_uniform``, ``top-all_ports_hotspot``
     - every line port at line rate at once, 64 to 1,522 bytes, without oversubscription (see
       the throughput measurement below): egress utilization of at least 99.5% on every port,
       zero drops, zero underruns in the transmit counters, every frame delivered once with its
       own bytes and in order per stream (DR-9)
   * - ``top-all_ports_mixed``
     - every line port at once with traffic between the 10G and 1G ports in both directions, a
       quarter of the streams replicated to two ports by multicast groups, a quarter of the frames
       express and MAC merge configured on every port (see the throughput measurement below):
       egress utilization of at least 99.5% on every port, zero drops, every copy delivered once
       with its own bytes
   * - ``top-bad_frames``
     - bad FCS, runts, oversize and endless frames on a 10G and a 1G port: none forwarded, each
       counted, no cell lost (DR-4)
   * - ``top-reset_rx``, ``top-reset_tx``, ``top-reset_core``
     - each domain's reset alone in mid-traffic, then an access in the first cycle after it
       (DR-5)
   * - ``top-tx_reset_midframe``
     - a transmit reset and, separately, a link loss on a 10G and a 1G port while long frames are
       sent with more queued: no queued frame reaches the wire afterwards, the frame cut by the
       transmit reset never leaves whole with a valid FCS, every queued copy is released while the
       port is down (free cells and copies back to capacity), a frame offered at the release and
       later frames are delivered once
   * - ``top-release_withdraw``
     - a class-6 frame that misses its window with class-7 frames behind it on the express MAC of
       port 1: at least five withdrawals, the class-7 frames all sent before the sixth class-6
       frame, every frame delivered once and in order, free cells and copies back to capacity
   * - ``top-release_withdraw_load``
     - withdrawals on ports 1 and 2 while ports 4 and 6 load port 5 and reuse the freed cells:
       at least four withdrawals, every frame delivered once with its own bytes and in order,
       free cells and copies back to capacity (R-8)
   * - ``top-release_abandon``
     - the port-5 load of ``top-release_withdraw_load`` with preemption active on ports 1 and 2,
       and a 3,200 ns cycle on both: class 6 open for 1,200 ns, of which the last 500 ns set and
       hold, then class 7 alone for 1,000 ns and classes 0 to 5 for 1,000 ns. Two class-6 frames
       of 500 to 590 bytes fit a window counted whole, and the hold stops the second one on the
       wire, while every frame stays within the 629 bytes that the window rule keeps for the
       700 ns released part. At least one abandon on each port, every errored final fragment
       within 1,000 ns of the close and followed by an SMD-S after the next open, every abandoned
       attempt followed by a new SMD-S, no mPacket in a closed window, at least as many holds as
       abandons on each port, at least one withdrawal, every frame delivered once with its own
       bytes and in order, the transmit counters against the line, free cells and copies back to
       capacity
   * - ``top-release_abandon_gig``
     - the 1G form of the abandon on port 9 with preemption active: class 6 open for 12 us of a
       24 us cycle, three 1,100-byte class-6 frames and 64-byte express frames every 1.5 us for
       the first two cycles. At least one abandon, every errored final fragment in the closed
       part of the cycle within 2 us of the close and followed by an SMD-S after the next open,
       no class-6 mPacket in a closed window, the three frames completed once and in the order
       of their serial numbers, fragments sent, abandons and holds against the line, free cells
       and copies back to capacity (read in the buffer status entry)
   * - ``top-rx_reset_count``
     - a receive reset in mid-frame and one just after the terminate of a burst, on a 10G and a
       1G port: the cut frame is never forwarded and is counted as abandoned, burst frames are
       delivered whole at most once and none is counted twice, a frame starting in the first
       cycle after the reset ends is delivered, every cell is returned; then 16 resets on the
       10G port and 8 on the 1G port after bursts of one-cell frames, at phases swept over a core
       clock period and up to seven (10G) or three (1G) receive cycles after the last terminate,
       where every burst frame is delivered or counted exactly once as a discarded cell or an
       open frame
   * - ``top-reset_pulses``
     - receive and transmit resets of 1 ns (shorter than a core clock period), a core reset of
       3 ns (shorter than every port clock period) in mid-traffic, and a core reset while a 10G
       transmit clock and a 1G receive clock are stopped for 5 us: no stale or repeated frame
   * - ``top-first_access``
     - a core reset: AXI4-Lite read in the first cycle after it, a table command during the walk
       refused, a frame during the walk dropped, a frame and a table command as soon as
       ``init_done`` is read both taken (DR-5)
   * - ``top-random_init_walk``
     - from random initial state, after the walk, line-rate traffic, idle time and reads of
       unwritten table entries raise no corrected or uncorrectable event on the fault lines or in
       the records (R-10)
   * - ``top-phase_sweep``
     - port clock phases swept
   * - ``top-latency``
     - a 64-byte frame 10G to 10G, last byte in to first byte out, idle and with background load
       on every other line port (DR-12)
   * - ``top-latency_host_load``
     - the same 64-byte frames from port 0 to port 1, idle and while ports 2 to 11 carry uniform
       traffic, the host sends to port 0 just below its line rate and port 1 sends to the host
       back to back: at most 400 ns, every host frame delivered
   * - ``top-pcap_cases``
     - the scapy cases of ``dv/tests/cases`` through the switch, captures dissected by tshark and
       every FCS checked with zlib
   * - ``top-fdb_learn_forward``
     - flooding, learning, unicast forwarding, moves, static entries through AXI4-Lite, aging
   * - ``top-flood_multicast``
     - broadcast and multicast groups sharing cells, free cell count back to capacity
   * - ``top-vlan_filter``
     - VLAN-aware forwarding, ingress filtering, tag insertion and removal with padding (R-3)
   * - ``top-admission_limits``
     - each admission limit binding in turn
   * - ``top-copy_exhaustion``
     - copy descriptor admission (DR-3)
   * - ``topf-two_long_frames``
     - formal build with every register at its reset value: two 1,522-byte broadcasts that start
       together on the two 10G ports need 24 of the 16 cells, then a 64-byte broadcast follows.
       Neither long frame is forwarded (each is over the total cell limit) and both are counted
       under admission, a cut frame is counted as abandoned at its port without its bytes, every
       cell and copy is free again and the later frame is forwarded. Without the cut the switch
       stops and the cycle watchdog ends the run (C-67). CI runs it at seeds 1 to 3
       (``topf-two_long_frames-seed2`` and ``-seed3``), because each seed starts the small build
       from other flop values (C-71)
   * - ``top-gig_tag_insert``
     - a VLAN tag, an R-TAG and both inserted on 1G port 8, frames of 64 to 1,522 bytes that
       step over every beat boundary up to 544 bytes and the cell boundaries the edits cross,
       every copy out on every member port with its edited bytes and the port still sending
       afterwards (C-57)
   * - ``top-link_loss_reports``
     - nine link losses of a 10G port 8 to 88 bytes into the first of three queued frames, then
       16 cycles of a class-0 frame arriving too late for its window beside a class-7 frame.
       Every frame leaves exactly once and no assertion fires (C-53, C-54, C-56)
   * - ``top-stats_sent_withdrawn``
     - eight class-0 frames withdrawn at the close of a 1,000 ns window and sent in a later one,
       statistics kinds 2 and 3 equal to the frames and bytes counted at the XGMII (C-58)
   * - ``top-meter_write_inject``
     - a meter configuration write with an injected double and single error is answered without
       an error, and the fault on the next use follows the specification (C-59)
   * - ``top-core_reset_tx_idle``
     - core resets while every port sends broadcasts, every transmitter idle from the third
       transmit clock edge after the assertion apart from a frame ended with an error (C-55)
   * - ``top-preempt_wire_format``
     - the octets of every mPacket on the transmit lines of 10G port 0 and 1G port 8 compared
       with the MAC Merge sublayer form of IEEE Std 802.3, and a partner's preempted frames in
       that form received on a 10G and a 1G port (C-50)
   * - ``top-xgmii_rx_lane4``
     - starts in lane 4 of the word of a terminate in lanes 0 to 3, and after 200 to 207 bytes
       without a terminate, every good frame forwarded and the receive counters as specified
       (C-51)
   * - ``top-xgmii_rx_first_control``
     - a control character in place of data byte 0, start in lane 0 and lane 4, counted as one
       receive error each (C-52)
   * - ``top-psfp_shared_meter``
     - two filters on two 10G ports share one meter, 384 frame pairs with the second frame 0 to
       15 lane pairs behind the first and random pauses between pairs: every even spacing from
       2 to 16 cycles at the meter and a refresh between two close frames occur, the frames
       passed on each port, the red count of each filter and the committed and excess tokens read
       back at the end match the testbench's meter model (DR-1)
   * - ``top-link_down_shared``
     - a link going down while its queues hold shared cells
   * - ``top-csr_access``
     - every register through AXI4-Lite, back-to-back accesses, a read and a write of one address
       in one cycle, the first access after core reset
   * - ``top-fault_lines``
     - fault lines, acknowledge and records for events raised at the boundary
   * - ``top-port_fault``
     - a link loss while eight frames wait for a 1G port raises one stream fault of the port unit
       with the port as index within 64 cycles, and its acknowledge clears the line; a link loss
       of an idle port raises none
   * - ``top-safety_watchdog``
     - services inside the window, an early and a missed service, fail-safe left by software
   * - ``top-safety_fail_safe``
     - fail-safe after a watchdog expiry forwards only frames of marked streams, byte for byte and
       in order, ``fail_safe_drops`` against the frames the model drops, normal forwarding after
       software leaves it
   * - ``top-safety_residence``
     - per-queue maxima below the end-to-end latency seen by the testbench, a timing fault per
       copy above a threshold and none below, maxima cleared by a write, and no maximum and no
       timing fault from a frame whose ingress capture was lost (the SFD events are forced low at
       the input of the time unit while it arrives)
   * - ``top-safety_scrub_race``
     - scrub requests held on one FDB set and one stream set while software rewrites entries of
       both under traffic: every read returns the last value written and write-backs are
       cancelled; buffer manager scrubs aimed at the words traffic writes next, with cancelled
       write-backs of release counts and queue state, every frame scoreboarded and every cell and
       copy free at the end (R-6)
   * - ``top-safety_scrub_pass``
     - from random initial state, ``unscrubbed`` after reset, then one full scrub pass at an
       interval of 1 with traffic in its first 30 µs, at least one cycle per buffer manager
       request and within 2^20 cycles, with no corrected, uncorrectable or timing fault (R-10)
   * - ``top-safety_stats``
     - statistics counters against the frames the monitors saw, a parity error reported, the
       drops after the ingress arbiter (VLAN filter, admission, recovery, fail-safe) made on two
       ports each and every port's four drop counters against the model
   * - ``top-safety_inject``
     - single and double errors injected into the record RAM, the watchdog state copies, the
       mark words and the threshold RAM, each reaching its fault class
   * - ``top-timestamp_sweep``
     - 300 frames under six phase settings of every port clock (seed 1), half of them host
       frames with a timestamp request to every line port and half line frames to the host port:
       each egress record and each ingress time on the host sideband within 4 ns of the SFD time
       seen by the monitors, every miss printed
   * - ``top-ts_flush_tagged``
     - host frames with and without a timestamp request queued for port 2 and port 9, a link loss
       of port 2 and a transmit reset of port 9 while they wait, then more requests: every
       egress record on table port 11 within 8 ns of the SFD time of a frame that asked for one,
       no frame with two records, every requested frame that left whole with its record
   * - ``make measure-timestamps``
     - the same with 10,000 frames and a new phase of every port clock for each group of 100
       frames, run as parts (outside CI, see Full-length runs below)

Corner cases
------------

Each corner case of the requirements has a top-level test of its own with its own checks.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top-corner_frer_wrap_window``
     - numbers 65,528 to 7 on two vector instances with histories of 8 and 32, member B trailing
       by 3 and 12 numbers, member A losing 65,534, 65,535 and 1: each number passed exactly once,
       the lost ones from member B, at least one number before zero recovered after a number past
       zero inside the history, delivery and all counters against the model
   * - ``top-corner_swap_past``
     - first swaps of a 10G and a 1G port list with bases far behind and 700 ns behind the PTP
       time, then a swap of the running 10G list to another cycle with a base three cycles back:
       the change time is a boundary of the base, at least the lookahead after the request and
       the first such boundary, the change error count rises by one, the gates show entry 0 in
       the first core cycle whose PTP time plus lead is at the change time (within 1 ns), and no
       frame crosses a closed gate
   * - ``top-corner_ue_replicated``
     - a 1,522-byte frame multicast to two 10G ports, the second of which has preemption
       configured and takes express frames during the copy. A double-bit error is placed in the
       word of cell 8 of the frame in one cell bank, found by the writes of the frame. Each copy
       that started ends with an error mark and a bad FCS and none leaves whole, each port counts
       one egress drop once both copies have left, an uncorrectable fault is recorded, every cell and copy is free again and
       every other frame is delivered
   * - ``top-corner_gate_close_fragment``
     - class-6 frames of 1,100 bytes in 2,000 ns windows of a 10G port, preempted by a burst of
       class-7 frames so that a remainder cannot end before its gate closes: at least one
       remainder abandoned with an errored final fragment, its copy sent again from a new SMD-S,
       every frame delivered once, no class-6 mPacket while the gate of the class is closed, holds
       and abandons counted, free cells and copies back to capacity
   * - ``top-corner_link_down_shared``
     - multicast frames from two sources to four 10G ports, so that every queue of the group is
       backed up, and one of the ports losing its link while both of its classes hold copies: the
       port holds no cell 2 us later while the others still do, no frame starts on it afterwards,
       every copy of the other ports is delivered once, free cells and copies return to capacity,
       and after the link returns the port takes copies again

Closed gates at the MII
-----------------------

Every top-level run carries a closed-gate check (``dv/tb/tb_gate_check.svh``) that is written from
the gate chapters and the top-level ports alone and shares no arithmetic with the permit unit. It
watches the AXI4-Lite bus and rebuilds each port list from the writes that the gate table accepts:
admin entries, base time, cycle time, extension and length, the swap requests and the swap status
reads, the ``PCP_CLASS`` register, the default PCP of every port and the writes of the clock set
and step tables. The check stays idle until a port list is swapped, so tests without gate lists
are not affected, and it cannot be turned off.

The schedule of a list follows the list swap rules of the specification. The change time is the
base time when that lies at least the lookahead plus 30,800 ns (a computation waiting behind every
other list) past the request, and otherwise it is taken from the swap status read by the test,
after a check that it is a cycle boundary in the range the rule allows. Entries run in order from
each cycle boundary, the last one holds to the cycle end, a cycle boundary cuts the list short,
and a boundary less than the old list's extension ahead of the change time is skipped, with the
states at the end of the old cycle held until the change time. After a swap the admin entries are
those of the previous operational list.

The PTP time of an instant is rebuilt from ``ptp_now`` sampled in every core cycle. A run of
samples that advance by the increment is one linear piece, pinned to a fraction of a nanosecond
by the whole-nanosecond samples, and a piece ends only where the clock jumps. A frame is placed
on the MII from the sampling edges of the monitors. At 10G its start character lies 0.8 ns per
lane after the edge of the word that carries it, and its last byte, the last byte of the FCS or
mCRC, follows 0.8 ns per byte. At 1G every byte has its own edge, 8 ns apart.

Each frame and each mPacket is judged against the gate of its class. The class is
``pcp_class[pcp]`` with the PCP of the outer tag, or the default PCP for an untagged frame when
every port has the same one. An SMD-C mPacket takes the class of the last SMD-S on its port. Every
byte from the start character (or the first preamble byte) to the last byte must lie in an open
window of the class. A byte within one core cycle (1.875 ns) of a scheduled transition is allowed
either way, the tolerance that the gate chapter gives for transitions.

A write of the clock set or step table closes every running list. A frame on the wire at the
write belongs to the old time and is not judged. The announcement has no fixed latency in the
specification, so a frame that starts within ten core cycles, the port's lead and one more cycle
after the write's last handshake is not judged either. A frame that starts after that and before
the resume time of the last step fails. The resume time is taken as the PTP time ten core cycles
after the write plus the lookahead, less two core cycles for the unknown announcement cycle.
Errored final
fragments carry no frame bytes and are sent after a close, so they are counted and not judged, and
so are verify and respond mPackets. The host port has no MII and is not checked. The check prints
one line at the end of a run that swapped a list, with the frames judged, those left out and the
violations, and each violation fails the test with its port, class, PTP times and closed window.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top-gate_other_mac_permit``
     - a 982-byte express frame (class 7) and a 1,424-byte preemptable frame (class 6) wait at the
       heads of both TX FIFOs of 10G port 1, preemption configured but not enabled, when both
       gates open together. Class 6 stays open for 1,250 to 2,350 ns in six windows of one list.
       Both frames leave once, no byte crosses a close, the preemptable frame follows the express
       frame in its window at 2,150 and 2,350 ns and waits for its own window up to 1,850 ns, and
       at least one express frame starts within 100 ns of its open
   * - ``top-gate_step_permit``
     - a class-7 frame on 10G port 1 and on 1G port 8 in the middle of their windows, and a clock
       step of +30 us or -30 us written 60 to 460 ns after the frames have arrived, twelve steps
       in all: no frame starts while the lists realign, every frame leaves once, and on each port
       some frames start before the step and some after the lists resume
   * - ``top-gate_open_start_10g``
     - class 0 of 10G port 1 open for 400 ns of a 4,000 ns cycle at the reset margin, one copy at
       a time queued while the gate is closed, three copies of each length from 433 bytes to the
       longest that the window rule keeps (437 bytes), then one of 438 bytes: every copy kept
       leaves once, starts in the window it waited for and ends by its close, and the longer copy
       is discarded and counted as an overrun. The opens fall at three phases of the core clock,
       and each length meets more than one of them
   * - ``top-gate_open_start_gig``
     - the same on 1G port 8 with class 0 open for 2,000 ns of 8,000 ns and a permit margin of 0,
       so that three copies each of 233 to 237 bytes, the longest kept, depend on the fixed terms
       of the window rule alone
   * - ``top-preempt_window_open``
     - 1,500-byte class-0 frames fill 10G port 1 with preemption active while a 200-byte class-7
       frame waits for each of eight express windows: the express frame starts no later than one
       fragment boundary (148 byte times) after the open, and where a preemptable frame was
       preempted for it the line was idle for no more than the hold lead before it
   * - ``top-preempt_gate_close_gig``
     - 1G port 8 with preemption active and class 0 preemptable, a list with classes 0 and 7 open
       for 12,000 ns and class 7 alone for 4,000 ns: 30 class-0 frames of 300 to 1,000 bytes sent
       back to back and 90 class-7 frames of 64 to 200 bytes 1 to 4 us apart. No byte crosses a
       close, every held remainder is abandoned with an errored final fragment and sent again,
       and the MAC merge counters agree with the line. On the design whose permit unit set the
       remaining times at the start event without the line ahead, it fails at seed 1 with three
       class-0 mPackets past the close, the first one a 263-byte SMD-C mPacket that ends 231 ns
       after it.
   * - ``top-preempt_gate_close_10g``
     - the same on 10G port 1 with class 0 open for 3,000 ns of 4,000 ns: 80 class-0 frames of
       800 to 1,522 bytes and 150 class-7 frames of 64 to 200 bytes 200 to 1,200 ns apart. On the
       design without the line ahead in the remaining times, it fails at seed 1 with one 101-byte
       SMD-C mPacket that ends 8.4 ns after the close.
   * - ``top-preempt_abandon_tag``
     - 10G port 1 with preemption active and class 0 alone preemptable, classes 0 and 7 open for
       3,000 ns and class 7 alone for 1,000 ns. For 26 us, ports 0, 2 and 3 send class-0 frames
       of 64 to 123 bytes and class-7 frames of 64 to 1,522 bytes at random, about 6 Gb/s
       together, and the host port sends frames of 64 to 123 bytes of class 0 or 7 with
       ``ts_req`` set about every 4 us. Every host record (table port 11) lies within 4 ns of the
       SMD-S or SFD time at the MII of its own frame, the k-th record being that of the k-th
       requested frame on the line, and names its port and MAC. No byte crosses a close, every
       frame leaves once with its own bytes, at least one copy returns after an abandon with no
       errored final fragment, no assertion fires, and the MAC merge, host, transmit and drop
       counters agree with the line and the model. The frames started on the port (table port 3,
       select 0) must equal the frames that left whole plus one for every errored final fragment
       on the line. The unanswered requests (host counter 13) must not exceed the number of
       class-0 closes that fall between the host send of a requested class-0 frame and its start
       on the line
   * - ``top-preempt_abandon_tag_gig``
     - the same list and checks on 1G port 8 with directed traffic in eight rounds. At a class-0
       open a 160-byte express frame leaves 10G port 0, 500 ns later a class-0 host frame of 64 to
       100 bytes with ``ts_req`` follows, and an express frame of 300 to 340 bytes leaves 10G
       port 2 at 550 ns in the first round and 50 ns later in each round after it. Where the
       second express frame reaches the MAC merge after the permit of the host frame and before
       its start, the host frame is held past its close. At least one round must return its host
       frame with a resume of the FIFO and no errored final fragment and send it once in the next
       window. Sixteen class-0 frames follow, so that every tag of the rounds is given again, and
       the unanswered requests must then equal the closes crossed by the host frames
   * - ``top-preempt_stop_tag``
     - 10G port 1 with preemption active, class 0 alone preemptable and every gate open. Ports 0,
       2 and 3 send class-0 frames of 64 to 400 bytes and class-7 frames of 64 to 300 bytes at
       about 5 Gb/s together, and the host port sends frames of 64 to 200 bytes with ``ts_req``
       set about every 1 us, three in four of class 0. Ten times, after 1.1 to 2.3 us, ports 0,
       2, 3 and 4 queue two class-7 frames of 300 to 600 bytes each, a class-0 host frame with
       ``ts_req`` and a class-0 line frame follow 190 to 375 ns later, and ``preempt_enable`` is
       cleared 280 to 940 ns after them. It is set again 1.5 to 3 us after the status shows the
       stop, and not before an SMD-S has started since. Every host record lies within 4 ns of
       the SFD or SMD-S time at the MII of its own frame and names its port and the MAC of its
       class, with one record for each requested frame and no request unanswered. The test fails
       unless, after at least one stop, an express frame starts ahead of the first SMD-S, which
       belongs to a frame taken before the stop
   * - ``top-preempt_stop_tag_gig``
     - the same on 1G port 8 with three stops, class-7 bursts of 150 to 300 bytes from ports 0,
       2, 3 and 9, an eighth of the background load (ports 0, 2 and 9, a host frame about every
       8 us) and three times the durations
   * - ``top-preempt_abandon_eof``
     - 10G port 1 with preemption active and class 0 alone preemptable, classes 0 and 7 open for
       3,000 ns and class 7 alone for 1,000 ns. Ahead of each of 24 class-0 closes a class-0
       frame of 128 to 135 bytes (one byte longer each round) and a 64-byte class-0 frame from
       port 0 arrive just before a 600-byte class-7 frame from port 2, so that the MAC merge
       takes the first one and holds it while the express frame passes. A second 600-byte
       class-7 frame from port 3 reaches the MAC merge while the first class-0 frame is on the
       line and preempts it. The end word of the frame ahead is then taken after its resume with
       the look-ahead buffer full, and the end word of the short frame is offered while it is
       still there. The end of the first express frame is swept from 4.8 to 5.6 wire times of
       the frame ahead, past the hold lead, before the close. The case is reached when the MAC
       merge keeps the end word of a merged short frame in the transmit MAC because the end word
       of the frame ahead is in its look-ahead buffer (``eof_held_behind`` in ``tsn_mm_tx``,
       counted once per frame), and the test fails unless that happens at least once. No byte
       crosses a close, every start event has its SMD-S or an abandon, every frame leaves once
       with its own bytes, at least one copy returns after an abandon with no errored final
       fragment, no assertion fires, and the MAC merge counters and the transmit counter agree
       with the line
   * - ``top-preempt_abandon_eof_gig``
     - the same on 1G port 8 with classes 0 and 7 open for 12,000 ns and class 7 alone for
       4,000 ns, 64-byte frames ahead, 300-byte class-7 frames, 8 closes, and the end of the
       first express frame swept from 1.7 to 3.1 us before the close
   * - ``top-preempt_enable_gate``
     - 10G port 1 with class 0 preemptable, ``verify_disable`` set and ``preempt_enable`` clear,
       classes 0 and 7 open for 3,000 ns and class 7 alone for 1,000 ns. In each of 12 rounds a
       600-byte class-7 frame from port 2 ends on the line 250 ns before a class-0 close, a class-0
       frame of 64 to 123 bytes from port 0 reaches the port while it is on the line, so the MAC
       merge takes it behind it, and a 200-byte class-7 frame from port 3 would start 30 ns before
       that end on an idle line. The write that sets ``preempt_enable`` is swept from about 400 to
       220 ns before the close, and the bit is cleared again once the round is over. The case is
       reached when the start event of the short frame came before the activation and the frame had
       not started on the line at the close, and the test fails unless that happens at least once.
       An event counts as before the activation when it comes less than three transmit clock periods
       after the write handshake, because ``preempt_enable`` passes four synchronizer stages. No
       byte crosses a close, every frame leaves once with its own bytes, the frames started on the
       port (table port 3, select 0) equal the frames on the line plus the errored final fragments,
       no assertion fires, and the MAC merge counters agree with the line
   * - ``top-preempt_enable_gate_gig``
     - the same on 1G port 8 with classes 0 and 7 open for 12,000 ns and class 7 alone for
       4,000 ns, a 300-byte class-7 frame ending 1,800 ns before the close, the second class-7
       frame due 200 ns before that end, and the write swept from about 1,995 to 1,920 ns before
       the close
   * - ``top-preempt_respond_gate``
     - 10G port 1 with class 7 open for 1,000 ns of each 4,000 ns cycle (U reads 1,000 ns). For
       each window a 1,187-byte class-7 frame from port 0, the longest that the window rule keeps,
       waits at the head of its FIFO and is permitted at the open. A calibration cycle ahead of
       each sweep, with the mPacket in the middle of the closed part, measures the delay from the
       open to the frame start, from a verify sent by the partner to its respond, and from the
       configuration write to the port's own verify. In 18 cycles the partner's
       verify is then timed so that the respond starts 110 ns before to 26 ns after the frame
       start would be without it, in steps of 8 ns. In 18 more cycles preemption is set again with
       ``verify_disable`` clear so that the port's own verify falls in the same range, and the
       partner answers it. No byte of a class leaves while its gate is closed, each frame leaves
       once with its own bytes, each verify of the partner gets one respond with no more than one
       frame started between them and within 1 ms, each own verify leads to the succeeded state,
       and no assertion fires. The test fails as void unless a respond and an own verify each end
       no more than 24 byte times plus the gap ahead of one of the frames
   * - ``top-preempt_respond_gate_gig``
     - the same on 1G port 8 with class 7 open for 3,000 ns of each 6,000 ns cycle, 346-byte
       frames and 16 cycles of each kind, swept from 800 ns before to 100 ns after the frame start
   * - ``top-gate_too_long_edge``
     - a class-7 window of 1,000 ns on 10G port 1: U reads 1,000 ns, the 1,187-byte frame leaves,
       the 1,188-byte frame never does and is counted as one overrun, the frames behind it leave
   * - ``top-gate_too_long_wrap``
     - a class-7 window of 600 ns at the end of the cycle and 600 ns at its start: U reads
       1,200 ns, 1,437 bytes leave across the cycle end, 1,438 bytes are discarded and counted
   * - ``top-gate_too_long_swap``
     - a 1,500-byte frame waits for a 2,000 ns window when a swap shortens it to 1,000 ns: it never
       leaves, one overrun is counted, the frames behind it leave in the new windows
   * - ``top-gate_too_long_hold``
     - a set-and-hold list that opens class 6 for 2,000 ns, the first 600 ns under hold, with
       preemption active: U reads 2,000 ns and P 1,400 ns, a 1,510-byte frame (between the two
       limits) is discarded and counted, a 1,400-byte frame and the one behind them leave
   * - ``top-gate_too_long_hold_past``
     - 1G port 8 with a last entry that holds past its interval and 1G port 9 with entries longer
       than the cycle, class 0 open in every entry: U of class 0 reads 65,535 on both and the
       1,500-byte frames leave; class 7 of port 9 (U of 8,000 ns) discards a 1,000-byte frame
   * - ``top-gate_too_long_rtag``
     - a generated stream to 10G ports 1 and 2, R-TAG insertion on port 1 only, class 0 open for
       1,000 ns on both: the 1,185-byte frame leaves port 2 and is discarded and counted on port 1,
       where the R-TAG makes it 1,191 bytes, and the shorter frames leave both
   * - ``top-gate_too_long_mass``
     - eight 1,400-byte and eight 200-byte frames wait for a 2,000 ns window when a swap shortens
       it to 1,000 ns: the overrun count is eight, no long frame leaves, every short one does
   * - ``top-gate_too_long_fits_new``
     - a 1,400-byte frame waits under a list with a 1,000 ns window when a swap to a 2,000 ns
       window is requested: it leaves once, after the change time, and no overrun is counted

The tests of frames too long for their windows read the usable times (table port 10, select 7)
and the overrun counter (table port 3, select 0) of the specification. The reference model does
not discard such copies, so their egress ports are optional in the model, and every frame of these
tests is counted on the line by its serial number instead.

Results at seed 1, each test run as ``make top-<name>`` runs it or in its group of ``make test``:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``top-gate_other_mac_permit``
     - passes: all six pairs met at the open, the preemptable frame fit behind the express frame
       in the windows of 2,150 and 2,350 ns and waited in the other four, no byte on a closed gate
   * - ``top-gate_queued``
     - passes with the check on: 59 frames judged, no violation
   * - ``top-preempt_window_open``
     - passes: each of the eight express frames starts within one fragment boundary of its open,
       and no byte leaves on a closed gate
   * - ``top-gate_too_long_fits_new``
     - passes: the 1,400-byte frame leaves after the change time, no overrun counted, 23 frames
       judged without a violation
   * - ``top-preempt_gate_close_10g``
     - passes: 55 class-0 frames preempted in 90 fragments, 4 remainders abandoned, no violation
       among 353 frames and mPackets. A start event comes up to 62.7 ns before the first byte of a
       preemptable frame on an idle line and up to 211.9 ns before it behind other frames, and up
       to 30.8 ns before an express frame behind other frames (343 s of processor time)
   * - ``top-gate_too_long_edge``
     - passes: 1,187 bytes kept and 1,188 discarded in a 1,000 ns window, 27 frames judged, no
       violation
   * - ``top-gate_step_permit``
     - passes: 53 frames and mPackets judged, 15 of them on the wire at a clock step, no violation
   * - ``top-gate_step_30us``
     - passes with the check on: 64 frames judged, one on the wire at the step, no violation
   * - ``top-release_withdraw``, ``top-corner_swap_past``
     - pass with the check on: 52 and 105 frames judged, no violation
   * - ``top-gate_too_long_wrap``
     - passes: with the window across the cycle end, 1,437 bytes kept and 1,438 discarded
   * - ``top-gate_too_long_swap``, ``top-gate_too_long_hold``, ``top-gate_too_long_mass``
     - pass: the 1,500-byte frame discarded after the shortening swap, the 1,510-byte frame
       between P and U discarded, 8 copies discarded after the shortening swap, no violation
   * - ``top-gate_too_long_hold_past``
     - passes: the class open in every entry keeps its 1,500-byte frames on both 1G lists
   * - ``top-gate_too_long_rtag``
     - passes: the 1,185-byte frame is kept without and discarded with an R-TAG

The results of ``top-gate_too_long_*`` and ``top-gate_step_permit`` are those of the CI run of
``.ci/run`` at commit ``edf2261``.

``top-preempt_abandon_tag`` was run on the design before the mend of the abandon before a start,
at seeds 1 to 5. It fails at each of them, at seed 1 with the first failing line "port 1: 3 of 6
records more than 4 ns from the start of their own frame, -2.5 to 2757.1 ns", the records being
422, 516 and 2,757 ns from the SMD-S times of their own host frames. Seeds 2 and 5 fail the same
way (one record 104.5 and 926.5 ns away), seed 3 first with a record that names the express MAC
for a preemptable frame and seed 4 with 6 records for 7 requested frames. At every seed the
transmit counter of port 1 also counts one or two frames more than the line carries. Each run
took 139 to 147 s of processor time. With the mend, at seed 1, the six records lie within -2.5
to -0.7 ns of their own frames. The transmit counter, which counted 56 frames started for 55 on
the line at seed 1, now counts the start delimiters on the line, and the test passes at seed 1
(57 s of processor time).

The counter check of both abandon tests compares the frames started on the port with the frames
that left whole plus the errored final fragments at the MII. On the design before the mend, at
seed 1, ``top-preempt_abandon_tag`` failed on it alone with "port 1 transmit counter: 56 frames
started, 55 on the line (55 whole, 0 restarted)", and ``top-preempt_abandon_tag_gig`` in a form
with four rounds at fixed offsets (host frame at 500 ns, second express frame at 800 ns), where
one round abandoned its host frame, with "port 8 transmit counter: 31 frames started, 30 on the
line (30 whole, 0 restarted)". The eight-round form was not run on that design. With the mend,
at seed 1, both tests pass:

.. list-table::
   :header-rows: 1

   * - Test
     - Result at seed 1
   * - ``top-preempt_abandon_tag``
     - passes: 6 records within -2.53 to -0.73 ns, 1 return after an abandon, 0 requests
       unanswered (49 s of processor time)
   * - ``top-preempt_abandon_tag_gig``
     - passes: one of the eight rounds abandons its host frame before its start, 8 records
       within -1.11 to -0.11 ns, 1 request unanswered for 1 close crossed (75 s of processor
       time). At seeds 2 and 3 it passes with 2 and 1 rounds abandoned and as many requests
       unanswered

The earlier form of ``top-preempt_abandon_tag_gig`` sent random traffic for 60 us and reached no
abandon before a start at seed 1. Its 2 unanswered requests came from withdrawals. No FIFO was
resumed, and requested class-0 host frames waited up to 13.5 us behind express frames across
several closes. A withdrawn frame makes no SFD event, so its request stays under its tag until
the tag is given to a new frame, as the host chapter specifies.

``top-preempt_stop_tag`` and ``top-preempt_stop_tag_gig`` were run at seed 1 on the design
before the SFD events carried the FIFO of their start. The 10G test ends at 82.5 us, during its
sixth round, when the assertion at line 77 of the transmit tag queues of port 1 fires. The 1G test
reaches the case at one of its three stops, where 6 express frames pass the waiting frame, and
fails with "port 8: 3 of 10 records more than 4 ns from the start of their own frame, -11360.1 to
1750.9 ns". With the change both pass at seed 1:

.. list-table::
   :header-rows: 1

   * - Test
     - Stops passed by an express frame
     - Records
     - Offset from the SFD or SMD-S time
     - Processor time
   * - ``top-preempt_stop_tag``
     - 3 of 10 (5 to 13 express frames each)
     - 59
     - -2.53 to 0.07 ns
     - 66 s
   * - ``top-preempt_stop_tag_gig``
     - 1 of 3 (6 express frames)
     - 10
     - -1.11 to -0.11 ns
     - 77 s

Other seeds have not been run. A stop at which the class-0 frame has already started, or has not
been taken yet, leaves nothing waiting across it, so a seed can reach the case at no stop, and the
1G test then fails as void.

At 10G the look-ahead buffer of the MAC merge drains as fast as the transmit MAC fills it, and
the end word of a frame on the line is taken only once fewer than 64 bytes of it are left in the
buffer. The end word of a 64-byte frame behind it is then offered only after that end word has
left, so a frame ahead that starts on an idle line never holds the short one back. The 10G
test therefore lets the second express frame preempt the frame ahead. The end word of the frame
ahead is taken after the resume, while the buffer is full, and stays there for more cycles than
the short frame needs to offer its own. With 64-, 100-, 120- and 200-byte frames ahead and the
express frame swept from 2.5 to 6.0 wire times in 12 rounds, no end word was held at seed 1.

Both tests were run at seed 1 on the design before the mend of the short frame taken behind the
end word of another frame, with the probe replaced by the same condition on the signals of that
design (``in_valid[1]``, ``in_eof[1]``, ``eof_count_q``, ``short_frame``, ``active`` and
``link_up`` of ``tsn_mm_tx``), where it marks an end word that is taken. Every short frame so
taken waited over the close, was not abandoned and started with SMD-S after the close:

.. list-table::
   :header-rows: 1

   * - Test
     - Before the mend
     - With the mend
   * - ``top-preempt_abandon_eof``
     - fails with 5 end words taken behind the frame ahead and 5 closed-gate violations, one
       for each of these frames, the first line being "closed gate: port 1 class 0, 64 bytes
       from 125398.6 to 125455.4 ns PTP" (107 s of processor time)
     - passes with 5 end words held, the 5 frames abandoned before their start and returned, and
       no violation among 165 frames and mPackets (92 s)
   * - ``top-preempt_abandon_eof_gig``
     - fails with 7 end words taken and 7 closed-gate violations, the frames starting 1.4
       to 2.6 us after the close, the first line being "closed gate: port 8 class 0, 64 bytes from
       101574.2 to 102142.2 ns PTP" (144 s)
     - passes with 7 end words held, the 7 frames abandoned before their start and leaving once
       after the reopen, and no violation among 77 frames and mPackets (140 s)

At seed 1 a held end word led to an abandon only where it was offered within about 170 ns of the
close, so that the short frame still waited there. The sweep of 4.8 to 5.6 wire times places 5 of the 24
rounds of the 10G test there at seed 1 (136 to 168 ns). The count of held end words does not
require that any of them waits over a close. With the mend the 10G test also passes at seeds 2
and 3, with 12 and 11 end words held and 10 and 11 frames abandoned before their start (98 and
101 s). Other seeds, and the design before the mend at seeds other than 1, have not been run.

``top-preempt_enable_gate_gig`` was run at seed 1 on the design before the mend of the frame taken
whole before preemption becomes active. Four of its 12 rounds reached the case. In rounds 7 and 8
(writes 1,946 and 1,939 ns before the close) the short frame was taken 24 and 32 ns before the
write, the second express frame went ahead of it, and it left with SMD-S about 1,050 ns after the
close with class 0 still closed. The test failed with two closed-gate violations, the first line
being "FAIL preempt_enable_gate_gig seed 1: 2 errors, first: closed gate: port 8 class 0, 76 bytes
from 196030.2 to 196694.2 ns PTP" (166 s of processor time). In rounds 3 and 6 the frame was taken
in part, merged at the activation, abandoned at the close and sent once after the reopen. With the
mend the test passes at seed 1 (154 s). The frames of rounds 7 and 8 leave whole with an SFD ahead
of the second express frame and end before the close, and rounds 3 and 6 reach the case as before.

.. list-table::
   :header-rows: 1

   * - Round
     - Write before the close
     - Start event of the short frame before the close
     - Design before the mend
     - Design with the mend
   * - 0, 4, 9 to 11
     - 1,994, 1,967 and 1,934 to 1,919 ns
     - 1,971 to 1,962 ns
     - started with SMD-S before the close
     - the same
   * - 1, 2, 5
     - 1,987 to 1,960 ns
     - 1,931 to 1,898 ns
     - taken 56 to 62 ns after the write, abandoned at the close
     - the same
   * - 3
     - 1,974 ns
     - 1,962 ns
     - taken in part, abandoned at the close
     - the same
   * - 6
     - 1,953 ns
     - 1,962 ns
     - taken in part, abandoned at the close
     - the same
   * - 7, 8
     - 1,946 and 1,939 ns
     - 1,971 ns
     - taken whole, started with SMD-S after the close
     - taken whole, started with an SFD before the close

With the mend the case as the test counts it is reached only by frames taken in part, because a
frame taken whole before the activation leaves before its close. At seeds 2 and 3 no round takes a
frame in part at the activation, and the test fails as void with "no short class-0 frame taken
before preemption became active waited over a close in 12 rounds" (204 s at seed 2), while 3 and 1
short frames taken before the write leave whole with an SFD ahead of the second express frame. A
run by hand with 24 rounds (the same sweep in steps half as long, about 320 s of processor time)
reached the case in 2 rounds at seed 2 and in none at seed 3. Only seed 1 runs in ``make test``,
and the other seeds were not run on the design before the mend.

``top-preempt_enable_gate`` does not reach its case. At 10G the start event of the short frame
comes about 17 ns before its first byte on the line (269 ns before the close against 252 ns),
while a write of ``preempt_enable`` takes about 50 ns to change how the MAC merge sends a frame.
At seed 1 all 12 short frames of the sweep are taken after the write, held behind the second
express frame and abandoned at the close, before the mend and with it (100 and 91 s), and the
test fails with "no short class-0 frame taken before preemption became active waited over a
close". In a run by hand on the design before the mend, with the second express frame due 20 ns
after the end of the first and the write swept from 299 to 253 ns before the close, every short
frame left whole with an SFD 252 ns before the close. The test is listed in
``dv/known_issues.txt``.

``top-preempt_respond_gate`` and ``top-preempt_respond_gate_gig`` were run at seed 1 on the design
that sends an owed respond, or its own verify, ahead of a frame whose permit has arrived. Without
an mPacket ahead, the class-7 frame starts 17.2 ns (10G) and 18.2 ns (1G) after the open. A
respond starts 147.6 ns (10G) and 694.2 ns (1G) after the first byte of the partner's verify, and
the own verify 102.8 ns and 126.2 ns after the configuration write begins. Both tests fail on the
closed-gate check and are listed in ``dv/known_issues.txt``:

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles with an mPacket directly ahead (respond, own verify)
     - Closed-gate violations
     - Latest frame end after the close
     - Processor time
   * - ``top-preempt_respond_gate``
     - 12 of 18, 12 of 18
     - 11
     - 43.6 ns
     - 125 s
   * - ``top-preempt_respond_gate_gig``
     - 15 of 16, 14 of 16
     - 18
     - 506.2 ns
     - 150 s

The first failing line of the 10G test is "closed gate: port 1 class 7, 1187 bytes from 102323.4
to 103278.6 ns PTP", and that of the 1G test "closed gate: port 8 class 7, 346 bytes from 97070.2
to 99894.2 ns PTP". Every verify of the partner got one respond, no later than 1,032 ns (10G) and
2,994 ns (1G) after its end with at most one frame started in between, every own verify reached
the succeeded state, and no assertion fired.
At seed 2 both fail the same way, with 12 and 18 violations and frame ends up to 40.8 ns and
493.5 ns after the close.

Single-bit upset campaign
-------------------------

``make top-fault_campaign`` measures the fault handling target. A checker is bound into every
instance of the two RAM wrappers, into the CSR register block and into the blocked states and the
isolation policy of policing (``dv/tb/tb_upset.sv``). On request it flips one stored bit of one
word, check bits included, through the wrapper's backdoor, in the register or policy codeword, or
in one of the three copies of a blocked state (the bit index picks the copy). It records the first
later read of that word as its next use. A write of the word before any read removes the upset,
which is then counted as not used, and so is an upset whose word is never read in the run. A
codeword or voted state is decoded in every cycle, so its next use is the following clock edge.

While every line port carries random line-rate traffic that the model scoreboards, the test
injects one upset every 32 core cycles (``+upset_gap``) until ``+upsets`` are in. The instance,
word and bit are drawn uniformly from the seed's generator, and a word holds at most one upset at
a time. The scrubber runs with an interval of 1 cycle (``+scrub_interval``), a legal setting that
makes a pass about 2.6 times shorter than at the reset interval of 8. After the last injection the
traffic continues for 5,000 cycles (``+upset_tail``) and is then drained. The scrubber comes
back to every scrubbed word within about one pass, so it keeps running until the time of the last
completed pass and a tenth of it have gone by since the last upset, until every upset has been
read or overwritten, or at most until it has counted two more passes. Every fault acknowledge is
held high, so a class line is high in exactly the cycle after each event of its class.

Unwritten words
~~~~~~~~~~~~~~~

A word that has not been written since reset holds no state, and a draw that falls on one is
drawn again. The walk after reset writes every word of the stream, forwarding, policing, FRER,
gate, ingress arbiter, residence threshold and buffer manager RAMs. The counter RAMs of the
statistics, the receive counters and the transmit counters are written by the first pass of their
own visit pipeline, which reads no word, and that pass ends within 208 cycles of the reset, before
the campaign starts. Unwritten words are therefore found only in the storage that is not walked:

* the record RAM of the fault-record FIFO (``tsn_safety_record``), the transmit timestamp records
  of the time unit and the host timestamp records (``tsn_time_tx_record`` in ``tsn_time`` and
  ``tsn_host_ts``). A record is read only at the read pointer while the FIFO is not empty, that is
  after the write pointer has passed it, and a scrub reads only the records held in the FIFO.
* the editor input RAM (``tsn_egress_edit_in``). A beat is read only for a cell whose beats have
  been written, and a scrub request for an entry that holds no waiting cell is answered without a
  read.

The checkers count every read of a word that has not been written since reset, and the test fails
when there is one, so this rule is checked in every run. The campaign prints how many draws fell
on unwritten words, per instance.

Records and upsets
~~~~~~~~~~~~~~~~~~

An upset is handled in bound when a corrected or uncorrectable record of the unit that owns the
storage, with the index that the specification gives for that storage, has its event at most 64
core cycles after the next use. The event cycle of a record is computed from its time stamp
(1.875 ns per core cycle at the reset increment), anchored on the class line of the first record,
and every record must land on a cycle in which its class line is high. Upsets are judged in order
of use, and each takes the first record of its unit and index in bound that no earlier upset
took. An upset without such a record is missed, even when a record of its unit with another index
is in bound. Every credit is checked again from the record's side, and the number of upsets
credited with a record of another unit or index (credited by time alone) must be zero.

The index expected for each storage is the one in the table of fault indexes of protected
storage (Safety interface). The checker gives the word address of a RAM, the byte offset of a
register or the filter of a blocked state. The test takes the list or way from the instance path
and maps both with that table. A FRER record may also carry the bit of another RAM of the same
read.

The misses are printed once every record is credited. Each miss gives the instance, word, bit,
expected index, the cycle of the next use and the records and lines seen around it, with the upset
that took each record. Misses, misses with a record of the unit in bound under another index,
upsets never read and corrected or uncorrectable records that no upset took are counted per
instance or unit. Frames that the scoreboard finds wrong or corrupt are counted as escaped. The
target is taken over every upset drawn. An upset counts as handled when it was handled in bound at
its next use or overwritten before any read, and an upset that was never read counts against the
target. The test fails when fewer than 99% of the drawn upsets are handled, when an upset is
credited by time alone, when an unwritten word is read, when a scrub pass overruns or when a frame
escapes.

``make top-fault_campaign``, which ``make test`` runs, injects 1,000 upsets at seed 1.

.. list-table:: ``make top-fault_campaign``, seed 1, scrubber interval 1
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - storage instances taking upsets
     - 130
   * - upsets drawn
     - 1,000
   * - draws on unwritten words, drawn again
     - 12 (6 in the host timestamp records, 6 in the fault-record FIFO)
   * - reads of unwritten words
     - 0
   * - used
     - 966
   * - corrected
     - 951
   * - reported uncorrectable
     - 15
   * - missed
     - 0
   * - credited by time alone
     - 0
   * - overwritten before a read
     - 34
   * - never read
     - 0
   * - escaped frames
     - 0
   * - used upsets handled in bound
     - 100.00%
   * - drawn upsets handled
     - 100.00%

The test passes and misses no upset. The upset in word 68 of way 0 of the stream identification
hash RAM (index 0x0110), which a lookup reads together with an unscrubbed upset in way 3 of the
same set, is credited with a record of its own index, because the second event of the lookup
waits in the holding queue of its source (design review C-73). The stream
identification unit left 473 corrected records that no upset took, because lookups report a
corrected way on every read until a scrub writes it back, the safety unit 8 and the buffer manager
5. The log does not give the overflow count of the safety unit. The host timestamp records take
no upset in this test, because the campaign sends no host frame with a timestamp request and
their FIFO stays empty. The run simulated 533 µs and took 334 s of wall time and 317 s of
processor time on the shared machine, within the limit of 1,500 s that the test has in ``make
test``.

The run before the buffer manager and the ingress arbiter named the erring word, and before the
campaign expected the forwarding indexes, handled 89.60% of its 1,000 drawn upsets, with 104
misses under an index that did not name the word.

Full-length runs
~~~~~~~~~~~~~~~~

``make measure-upsets`` (10,000 upsets) and ``make measure-timestamps`` (10,000 frames, a new
phase of every port clock for each 100 frames) are split into parts, each an ordinary run of the
CI test with its own seed, counted up from ``SEED``. The upsets run as ``UPSET_PARTS`` parts (2
parts of 5,000 upsets by default) and the timestamps as ``TS_PARTS`` parts (4 parts of 2,500
frames under 25 phase settings). Each part has a limit of ``MEASURE_LIMIT`` seconds of processor
time (5,400 s). The parts run in parallel under ``make -j3``, and ``dv/scripts/sum_parts.py`` then
reads the totals line of every part, sums the counts, takes the extremes of the timestamp offsets
per direction and speed, and applies the rules of the CI test to the sum. A measurement passes
when every part passes and the sum meets the rules.

Both measurements were started once with ``nice -n 10`` and three parts at a time (the four
timestamp parts first), on the shared machine at a load average of 30 to 50. After 53 minutes each
of the first three timestamp parts had used about 335 s of processor time. ``make
top-timestamp_sweep`` took 269 s of processor time for its 300 frames (194 µs simulated), from
which a part of 2,500 frames is computed to need about 2,200 s. Neither measurement had finished
when these figures were written, and neither has figures yet. The upset measurement was not
started again on the current tree, because each part of 5,000 upsets needs about five times the
880 s of processor time of ``make top-fault_campaign``, which did not fit the time left on the
shared machine.

Frame preemption and FRER tests
-------------------------------

These tests are written from the feature chapters and the top-level ports. A test that must
configure its unit reports a refused
command as a failure and ends there, unless the plusarg ``+run_on`` lets it carry on to show the
checks of the traffic failing as well. The receive tests of preemption need no configuration and
fail on the traffic.

MAC merge decoder
~~~~~~~~~~~~~~~~~

The line monitors record the byte found in place of the SFD. A test that uses preemption places a
decoder (``mm_decoder`` in ``dv/tb/tb_mac_merge.svh``) between each monitor and the scoreboard. On
the receive lines it applies the receive rules of the specification to what the drivers send, so
it forwards complete frames to the model, passes partial frames that are discarded on with an error
mark and keeps the expected MAC merge counters. On the transmit lines it also flags every
violation: a frame count that does not advance by one, a wrong fragment count, a bad mCRC, a
non-final mPacket below the minimum fragment, a final mPacket below 64 bytes, an undefined SMD
code and a malformed verify or respond. It counts verifies, responds, fragments and errored final
fragments with their times, and can keep the time and frame class of every mPacket for the gate
checks. A continuation that ends with an error closes the frame in assembly, which goes on to the
scoreboard whole with its error mark. A frame received with a start code that is neither the SFD
nor a MAC merge code is discarded by the port as an undefined SMD, so the scoreboard leaves it out
of the model. A frame whose bytes reach 1,536 in assembly goes on with its first 1,536 bytes as
an oversize cut and is not counted as reassembled. The encoder (``mm_encoder``) cuts frames into mPackets at given
offsets for the receive drivers, and the drivers send any SMD code in place of the SFD
(``line_opts_t.smd``).

The mCRC of a non-final mPacket is the CRC-32 of every byte of the frame up to the end of that
mPacket, with the coefficients x15 to x0 inverted (IEEE Std 802.3, clause "MAC Merge sublayer",
the mCRC field of the mPacket format). These are the last two check bytes on the wire. Verify and
respond mPackets carry 60 zero bytes and an mCRC.

FRER model
~~~~~~~~~~

``dv/model/tsn_frer.c`` holds the recovery instances with the vector and match algorithms, the
history length and its forward limit of ``max(history_length, 2)``, take-no-sequence, the reset
timeout, latent-error detection and the eight counters, as well as sequence generation and R-TAG
insertion and removal with a new FCS. A write of the configuration resets the instance and keeps
its counters, and every reset takes the current latent difference as the base and restarts both
latent periods.

The switch model applies the egress R-TAG rule to each copy after its VLAN edit. It knows stream
handles by source address and VID (0 for an untagged frame) and numbers every frame without an
R-TAG of a generating stream from the held number of the handle. An inserted R-TAG goes after
the outer VLAN tag of the copy, or at byte 12, and a removed one leaves the copy padded to 64
bytes. Both models are checked on their own:

.. code-block:: sh

   gcc -O1 -Wall -I dv/model -o frer_test dv/model/tsn_frer_test.c dv/model/tsn_frer.c \
       dv/model/tsn_model.c && ./frer_test
   gcc -O1 -Wall -I dv/model -o model_test dv/model/tsn_model_test.c dv/model/tsn_model.c \
       dv/model/tsn_frer.c dv/model/tsn_pcap.c -lm && ./model_test

The switch model recovers a stream only when the test gives it a recovery instance, which
``top-safety_stats`` does to count recovery drops. The FRER tests mark the copies to their
recovery ports optional in the switch model and check those ports themselves. Every copy offered to an instance goes
through the FRER model in the order of arrival, and each port must deliver each number of each
stream exactly as often as the model passes it, from the member that the model names where the
order of arrival is certain.

Table entries
~~~~~~~~~~~~~

The helpers of ``dv/tb/tb_regs.svh`` write and read the entries of table port 13 (configuration in
select 0, receive counters in select 1, transmit counters and verify status in select 2) and of
table port 9 (stream entries in select 0, instance configuration in select 1, counters in selects
3 and 4, the held number in select 5 and the R-TAG rule in select 6) as the feature chapters give
them. The FRER tests leave the replication lists empty and reach the ports through static entries
of the learning table. Every byte of a recovered copy, R-TAG included, is compared with the
model's copy, and a copy that left without its R-TAG is counted under the number of the model's
copy that it matched. Member streams
are told apart by their source address, and their stream entries are placed by the key hash of
``unit-ingress`` (a key of ``{1, VID, MAC}`` in 320 bits).

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top-preempt_load``
     - long preemptable frames at line rate against sparse express frames on a 10G and a 1G
       port: every frame delivered once with the FCS it arrived with, frames preempted on both
       ports, no MAC merge violation, fragments sent and abandons counted as seen on the line
   * - ``top-preempt_latency``
     - 64-byte express frames idle and against back-to-back 1,522-byte preemptable frames on a
       10G and a 1G port. The loaded latency must stay within the idle latency plus the wire time
       of 152 bytes (a minimum fragment, the 64-byte final remainder that the preemption rule
       keeps, preamble, gap and mCRC) (DR-7)
   * - ``top-preempt_timestamp``
     - preemptable frames preempted inside their first cell by an express frame, with runts
       between, on a 10G and a 1G port, forwarded to the host port: the timestamp of every host
       frame within 4 ns of the PTP time of the SFD or SMD-S of the same frame at the MII (DR-6)
   * - ``top-preempt_verify``
     - verification through table port 13 with a verify time of 1 ms on 10G port 0 (responding
       partner), 10G port 1 (``verify_disable`` set) and 1G port 8 (silent partner). Port 0 sends
       one verify and reads succeeded and active, port 1 sends none and reads disabled and active,
       and port 8 sends one and reads verifying and not active. Ports 0 and 1 preempt while port 8
       sends its preemptable frames whole. A link loss in the middle of a preempted frame on
       port 0 reads initial, and the link's return brings one new verify, succeeded and
       preemption again. Port 8 then reads initial once ``preempt_enable`` is cleared, and
       disabled and preempting once it is set again with ``verify_disable``
   * - ``top-preempt_reassembly``
     - mPackets with a bad mCRC, a wrong fragment count, a missing continuation, a missing final
       mPacket, an undefined SMD-S or SMD-C, an express frame with an undefined SFD, a
       continuation that joins two frames and an errored final fragment followed by a copy without
       its SMD-S, between frames preempted five times, on a 10G and a 1G port, then a verify: the
       MAC merge counters against the decoder, the receive counters against the model and one
       respond (MM-1 to MM-6, MM-10)
   * - ``top-preempt_rx_errors``
     - with preemption active on 10G port 4 and 1G port 9, a continuation with a wrong fragment
       count, continuations without their SMD-S, an SMD-S while a frame is in assembly, a
       continuation with a bad mCRC and a frame of 1,600 to 1,700 bytes in three good mPackets,
       each alone and each with express frames before, between and after its mPackets, and a
       good frame in two mPackets after every case: the four receive counters of table port 13
       read after each case against the counts of the case, the receive counters of the port
       against the model, every express frame and every later frame delivered, none of the
       damaged or cut frames forwarded, free cells and copies back to capacity
   * - ``top-preempt_counters``
     - preemption active on 10G port 0 and 1G port 8, each with a list whose first entry sets and
       holds (800 ns of 4 us, 4 us of 20 us): long preemptable and sparse express frames out of
       both ports, good mPackets of two to six pieces and the five receive cases of
       ``top-preempt_rx_errors`` into them. Assembly errors, SMD errors, reassembled frames and
       fragments received against the receive decoder, fragments sent and abandons against the
       transmit decoder, and holds, read in the released part of a cycle, against one rising
       edge per cycle from the change time of the list
   * - ``top-frer_streams``
     - 512 recovered streams, each received on two ports, and a quarter of them recovered on a
       second egress port, on 640 instances spread over the table (stream 0 wraps from instance
       1,023 to 0): every number once per port, counters of sampled instances (R-11), the
       received R-TAG kept by the insert rule of one port and removed by the strip rule of the
       other
   * - ``top-frer_members``
     - two member streams with their own stream handles on a 10G and a 1G port with losses,
       swaps, jumps ahead of the history and tagless frames, recovered by a vector instance and a
       match instance with take-no-sequence: delivery and all counters against the model, the
       R-TAG removed on the port of the match instance
   * - ``top-frer_wrap``
     - numbers 65,528 to 7 on histories of 1, 2, 4 and 32 with member B trailing by 0 to 3
       numbers: delivery and all counters against the model (FR-5), then a generating stream
       from a held number of 65,530 on a port with the insert rule: every copy with its R-TAG
       (after a priority tag for some), a frame with its own R-TAG kept, and the held number
       read back
   * - ``top-frer_hazard``
     - copies of one number from two members 0 to 15 lane pairs apart, and the FR-1 pattern at
       eight distances, under six phases: every number once on the port with its R-TAG removed
       (DR-1, FR-1 to FR-3)
   * - ``top-frer_admission``
     - member A while the queue of one of two recovery ports is at its limit, member B after it
       drained: each number once per port, from member B on the port that refused member A, the
       R-TAG removed on the other port (DR-2, R-2, FR-4)
   * - ``top-frer_latent``
     - both members for 1 ms, then one member alone for 2 ms with a latent-error period of 1 ms:
       no stream fault before and a stream fault of the FRER unit with the instance index after

The failure of verification (MM-7) is checked in ``unit-mac`` only, on its 1G port, because it
takes three verify times of at least 1 ms each, about 1,500 s of CPU time at the top level. The
bench requires three verifies 0.99 to 1.01 ms apart, the state verifying until 200 ns before the
third timer expires and failed within 10 us after it, no further verify in the next 1.2 ms, and
no SMD-S while verifying or failed, with an express frame queued after each 1,522-byte
preemptable frame. ``top-preempt_verify`` checks the first verify time of a silent partner.

The mPacket case of ``unit-mac`` places the close of a permitted frame's gate at the MII where
the permit rule of egress scheduling allows it, with a permit margin of 16 bytes. A frame of *L*
bytes permitted while a 1,522-byte express frame is on the wire must end within *L* + 36 byte
times of the end of that frame, which covers the gap, the preamble and the margin. It is an
express frame, or a preemptable frame while preemption is not active, and a verify of the
partner has arrived before its permit, so a respond is owed. A frame permitted on an idle line
must end within the gate lead of the port (44 ns at 10G, 60 ns at 1G) and *L* + 24 byte times
of its permit. A control frame with no mPacket near it is checked against that bound first, and
then a frame is permitted in the core cycle after the port takes its own verify. Under express
frames of 1,522 bytes that are sent back to back for more than 1 ms after a verify arrives, the
respond must start within 1 ms, the shortest verify time of a partner. Each check runs on both
ports.

Each receive case of ``top-preempt_rx_errors`` adds the counts below, which follow from the
receive rules of frame preemption in the interface specification. The good frame in two mPackets
that follows every case adds one reassembled frame and one fragment received to them.

.. list-table::
   :header-rows: 1
   :widths: 16 36 12 12 12 12

   * - Case
     - mPackets sent
     - Assembly errors
     - SMD errors
     - Reassembled
     - Fragments received
   * - ``RxBadCount``
     - SMD-S, continuation with count 0, continuation with count 0 again
     - 1
     - 0
     - 0
     - 2
   * - ``RxNoStart``
     - continuations with counts 0 and 1 of a frame whose SMD-S is left out
     - 0
     - 2
     - 0
     - 0
   * - ``RxStartInStart``
     - SMD-S of one frame, then another frame in three mPackets
     - 1
     - 0
     - 1
     - 2
   * - ``RxBadMcrc``
     - SMD-S, continuation with count 0 and a bad mCRC, continuation with count 1
     - 1
     - 1
     - 0
     - 1
   * - ``RxCut``
     - a frame of 1,600 to 1,700 bytes in three good mPackets, counted as an oversize cut in the
       receive counters of the port
     - 0
     - 0
     - 0
     - 2

Results at seed 1, each test run as ``make top-<name>`` runs it, on a machine busy with other
builds:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``top-preempt_rx_errors``
     - passes: 10 cases on each port, every case counted as the table above gives, 6 assembly
       errors, 6 SMD errors and 12 reassembled frames on each port (365 s of processor time,
       189 us simulated)
   * - ``top-preempt_counters``
     - passes: 56 frames preempted and 85 fragments sent on 10G port 0, 7 and 15 on 1G port 8,
       34 and 32 fragments received, every counter equal to the testbench's (368 s, 194 us)
   * - ``top-release_abandon_gig``
     - passes: 2 abandons, each errored final fragment in the closed part of the cycle and
       followed by a resend after the next open, no violation of the closed-gate check among 36
       frames (394 s, 204 us)

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks below. Each harness in ``dv/formal`` instantiates one
unit, constrains its inputs to what the surrounding logic can send, and keeps a shadow of the state
that the property speaks about. The unit itself is read with its concurrent assertions ignored,
because the formal front end takes only immediate assertions, and the harness properties are
written twice: as immediate assertions for the proof and as concurrent assertions that
``unit-formal`` runs in Verilator under random legal stimulus. The closed-gate checker
(``tsn_formal_gate_rule``) is the exception: ``dv/formal/tsn_formal_gate_bind.sv`` binds it into
the permit unit. Both ``unit-sched`` and the top-level testbench list that file, so its concurrent
assertions run at every line port in the scheduler bench at every seed, in every top-level test of
the full build and in the tests of the formal build. There every group of the proof is asserted
and none is assumed. The top-level tests also check the rule at the MII with the testbench's own
gate model (``tb_gate_check``). The cell conservation checker of the buffer manager
(``tsn_formal_bufmgr_check``) is bound the same way, into ``tsn_bufmgr`` in ``unit-bufmgr`` and in
its proof. Its harnesses reach into the unit, so the unit and the harness are read together with
their concurrent assertions ignored, and the immediate properties sit in two small modules
(``tsn_formal_props.sv``) read on their own. A task that ends in anything but a pass, including a
timeout after ``FORMAL_TIMEOUT`` (600 s), fails the target.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and size
     - Properties
     - Result
   * - ``formal-pool-prove4``
     - free cell pool (``tsn_bufmgr_pool``), 4 cells
     - a cell is never handed out while owned, free plus owned equals capacity, a free cell is
       offered within 4 cycles, no ECC error in the pool RAM
     - proved (abc pdr)
   * - ``formal-pool-bmc16``
     - free cell pool, 16 cells
     - the same
     - bounded, depth 20 cycles
   * - ``formal-recover-prove``
     - vector recovery of one instance (``tsn_frer_recover``) with its state fed back, any
       history length, any sequence numbers, timer visits and resets
     - a watched number passes at most once while it stays in the history window between
       recovery resets, a number in the window that has not passed is never discarded, and the
       number is recorded in the history exactly while it counts as passed
     - proved (k-induction, depth 4)
   * - ``formal-gate-port0``, ``formal-gate-port1``, ``formal-gate-port2``, each with nine
       lemma tasks ``formal-gate-port<n>_<lemma>``
     - start permits of the permit unit (``tsn_egress_permit``) at four ports, one line port per
       task family (two 10G, one 1G) with the inputs of the other ports tied to zero
     - the closed-gate rule and its lemmas below
     - proved (k-induction, depth 2, bitwuzla)
   * - ``formal-bufmgr-cells_bmc``
     - cell block of the buffer manager (``tsn_bufmgr_cells``: free cell pool, link and release
       count RAMs, release walk, drop port) at 16 cells, with frame slots in place of admission
       and the queues
     - cell conservation (below)
     - bounded, depth 42 cycles
   * - ``formal-bufmgr-cells_scrub``
     - the same, with scrub requests on the link, release count and free cell FIFO RAMs
     - cell conservation (below)
     - bounded, depth 42 cycles
   * - ``formal-bufmgr-bmc``
     - whole buffer manager (``tsn_bufmgr``) at the formal build: 4 ports, 32 queues, 16 cells, 32
       copy descriptors
     - cell conservation (below)
     - bounded, depth 44 cycles

The number is free, so the proofs cover a window that straddles zero. A number that has fallen
behind the window is rogue until the counter wraps back to it, and it may then pass again, as the
vector recovery algorithm of IEEE 802.1CB allows.

Closed-gate rule
~~~~~~~~~~~~~~~~

The checker writes the rule from "Guard band" and "Permit timing" under egress scheduling in a
time base of its own and takes no term of the unit's estimate. A tick is 25 ps at 10G and 125 ps
at 1G, so that a byte time (800 ps and 8,000 ps) and the core cycle of 1.875 ns are whole numbers
of ticks.

Every ``gate_left`` sample is taken as a promise that the class stays open that long at the MAC
for a permit that leaves the core in that cycle. The promise of a class is the largest of these,
and it is aged every cycle by 1.9 ns at 10G and 2.0 ns at 1G, which is more than the 1.876 ns
cycle of 533 MHz. A closed class has a ``gate_left`` of 0 and therefore no promise. The checker
keeps the wire time left of each MAC and of the whole line, each falling by 1.875 ns every cycle.
The preemptable MAC's time and the line time stop falling while hold is asserted for the gate
engine or ahead of an express window, and for 32 cycles after, so that 32 cycles after the last
cycle of such a hold they still have the value of that cycle. The checker finds that hold from
the unit's inputs as the specification describes it under "Hold": ``gate_hold``, or with
preemption active an express class whose gate is closed and opens within the hold lead less the
express lag (30 bytes at 10G, 4 at 1G), the 16 cycles after that lead while the express MAC has a
frame waiting, and an express frame permitted in either until its start event or a revoke. The
time to open and the gate state are taken three cycles ahead of the hold output. The
specification gives no cycle for the preemption status, the class table and the hold lead, and
the checker takes them in the cycle in which the unit does. A hold ahead of the close of the
preemptable class in transmission is not one of these, and the times fall during it as the
specification has them.
At a start event an express frame gets its length plus 20 bytes of preamble and gap, plus the
line time up to 80 bytes, and the line grows by the same wire time. A preemptable frame gets its
wire time after the larger of the line time and the look-ahead fill (96 bytes at 10G, 16 at 1G),
and the line takes that value. An express start while a preemptable frame is counted adds the
express frame's wire time and 24 bytes to that frame and to the line, up to 16,383 bytes.

The latest start of a frame permitted in a cycle is the larger wire time left of the two MACs,
for the preemptable MAC under active preemption at least the look-ahead fill, plus the whole wire
time of the other MAC's unused permit, and 24 bytes more for the preemptable MAC when there is
such a permit. Under the fragment limit the express MAC takes the smaller of
that start and the start with the preemptable frame cut at 148 bytes, because sending every frame
whole is always an upper bound. The latest end adds the preamble, the length and the read slack
*R* while the start threshold is not written. The margin *M* and the stage term *S* are not
counted, and the margin is free in the proof, so the rule holds at a margin of 0. The host port is
not checked, because its stream has backpressure.

.. list-table::
   :header-rows: 1

   * - Property
     - Holds
   * - ``rule_open``
     - a permit is sent only while the promise of its class is longer than one aging step, so the
       gate of the class is open when the permit reaches the MAC
   * - ``rule_end``
     - the latest end of a permitted frame is within the promise of its class, aged once more for
       the cycle in which the permit leaves the core

Gate states, times left, frame lengths, start events, margins and preemption are free inputs.
The harness assumes only what the scheduler and the MAC guarantee, and each assumption is also a
concurrent assertion in ``tsn_egress_sched`` or the permit unit, the third in ``tsn_tx_mac``
(a frame starts only with a token):

* a permit goes to the frame at the head of the shadow when ``fits`` is set, and the head is
  cleared in the next cycle
* a MAC is permitted only while it holds no unused permit
* every start event uses a permit
* the head keeps its class and length while it waits, and its start threshold once written stays
  written

The times left and the preemption status may change in any cycle, including between the
computation of a permit and its issue.

Lemmas
~~~~~~

The induction closes at depth 2 with the lemmas below, which link the unit's state to the model.
Each lemma task proves its own group and assumes only groups that the tasks before it prove, so
the tasks together prove the rule. Each lemma is also a concurrent assertion in ``unit-sched``
and in the top-level tests.

.. list-table::
   :header-rows: 1

   * - Task
     - Lemmas
     - Assumes
   * - ``hold``
     - the checker's hold state agrees with the unit's: the gate states and times to open on
       their way to the hold, the lead less the express lag, the cycles left after a lead, the
       express permit of a window and the count of cycles after a hold
     - none
   * - ``state``
     - the unit's remaining times and line time (1/256 byte times) cover the model's, the unused
       permits, their lengths and the fragment limit counters agree, each sampled time left stays
       within the promise aged by the cycles since it was sampled, and the stages stay inside
       their ranges
     - ``hold``
   * - ``part``
     - the unit's express estimate, split into its latest start and its narrow terms, covers the
       model's (the other MAC's permit goes with the narrow terms unless the unit applies the
       fragment limit)
     - ``state``
   * - ``above0``, ``above1``
     - the unit's latest start and narrow terms, as computed now for the express and the
       preemptable MAC, cover the latest end plus *S*
     - ``state``, and ``part`` for ``above0``
   * - ``falls``
     - the latest end of a waiting frame does not grow while no start event, permit, head change
       or status change occurs
     - ``state``
   * - ``read``, ``sum``, ``fits``
     - each register of the three-cycle check still covers the latest end plus *S*, and its time
       left the promise, once its inputs were taken after the last such event
     - every task above it but ``hold``
   * - the rule task
     - ``rule_open`` and ``rule_end``
     - every lemma but ``hold``

.. list-table:: Processor time of the closed-gate tasks as SymbiYosys reports it, ``make -j2 formal-gate-port0 formal-gate-port1 formal-gate-port2``
   :header-rows: 1

   * - Port
     - Longest task
     - All ten tasks
   * - 0 (10G)
     - 13 s (``state``)
     - 54 s
   * - 1 (10G)
     - 12 s (``falls``)
     - 50 s
   * - 2 (1G)
     - 16 s (``falls``)
     - 53 s

The whole run took 366 s of wall-clock time and 185 s of processor time on the shared machine
under a load of about 20. With yices in place of bitwuzla, ``falls`` and the estimate lemma of
both MACs in one group had not ended after 3 minutes each when they were stopped, and with
bitwuzla a single task with every group asserted had not ended after 2 minutes. With the hold
state in the ``state`` group, ``above1`` of ports 0 and 1 had not ended at the 600 s limit, and
the hold state was therefore given its own task.

A planted fault that lets the unit's preemptable remaining time and line time fall during a
hold, run by hand, fails the induction of ``formal-gate-port0_state``, and a bounded run of that
task fails in step 8 with the model's wire time above the unit's.

A planted stage term *S* of 5 instead of 15 on the 10G ports fails ``rule_end`` in a bounded run
of the port 0 rule task with no lemma assumed, in step 5. The mutant of the fragment limit in the
mutant table (``m == 0`` made ``m != 0``) fails the induction of ``formal-gate-port0_part``. A
bounded run of its rule task with no lemma assumed had passed 7 steps when it was stopped, which
is fewer than the 8 cycles of active preemption that the fragment limit needs.

The other MAC's permitted frame whose start has not been reported is counted in the latest start,
so the case of a 982-byte express frame permitted one cycle ahead of a 1,424-byte preemptable
frame on an idle 10G port is covered by the rule.

Cell conservation
~~~~~~~~~~~~~~~~~

The checker keeps a shadow of every cell and of every frame. A cell is owned from the cycle it is
written until it is pushed into the free cell FIFO, and it joins the frame of the cell named by
``cell_wr_link_prev``. A frame is named by a tag that it keeps while it owns a cell, and not by
its head cell, because the last copy frees the head cell in its first step and a new frame can take
that cell before the walk ends. A frame holds its cells while it is written and until it is
enqueued or dropped, and then through every copy that is queued or dequeued and not yet released.
Its copy count is the number of ports in the mask it is enqueued with. The checker counts the
release steps on every cell. Every event comes from the ports of the buffer manager except the
release steps, the pushes into the free cell FIFO and the idle state of the drop and release paths.

.. list-table::
   :header-rows: 1

   * - Property
     - Holds
   * - ``alloc_free``
     - a cell is written only while it is free
   * - ``push_owned``, ``push_unheld``, ``push_walked``
     - a cell is pushed into the free cell FIFO only while it is owned, only when no frame, queued
       copy or dequeued copy holds it any more, and only after as many release steps as its frame
       has copies (none for a dropped frame)
   * - ``step_owned``
     - a release step is of an owned cell whose frame has had more copies released than there
       were steps on the cell
   * - ``step_count``
     - the release count that a step takes, read or bypassed, equals the number of earlier steps
       on the cell since it was written
   * - ``step_frees``
     - a step frees its cell exactly when it is the step of the last copy
   * - ``deq_queued``
     - a dequeued copy belongs to a frame with a queued copy, and its record gives that frame's
       cell and copy counts
   * - ``release_held``, ``requeue_held``
     - every release and every return to a queue is of a dequeued copy, a rule of the scheduler
   * - ``total``
     - the free cell count plus the owned cells equals the 16 cells of the buffer
   * - ``settled``
     - while no dropped frame waits and no release waits or walks, every owned cell belongs to a
       frame that still holds it

In simulation the checker is bound into both buffer managers of ``unit-bufmgr`` (formal and layout
sizes) and into the buffer manager of the top-level tests on the formal build, and ``unit-formal``
drives the cell block harness for 200,000 cycles with random frames, drops, releases and scrubs.
It is not bound in the full build, whose 8,192 cells it would scan every cycle. After an uncorrectable error in the link, release count, free cell FIFO
or queue RAMs the checker stops until the next reset, because such an error may lose cells by
design. Errors in the data banks and the admission counts leave it on. At the end of a run it
prints what it checked.

.. list-table:: Checks made in simulation at seed 1
   :header-rows: 1

   * - Test
     - Release steps
     - Returned cells
     - Dequeued copies
   * - ``unit-bufmgr``, formal size
     - 16,669
     - 15,712
     - 7,680
   * - ``unit-bufmgr``, layout size
     - 40,664
     - 13,297
     - 7,584
   * - ``unit-formal``, cell block
     - 85,697
     - 42,736
     - 18,137
   * - ``topf-two_long_frames``, also at seeds 2 and 3
     - 2
     - 17
     - 2

The whole-unit harness writes one frame at a time and offers it to admission with any drop reason,
class and port mask, and it may write the next frame while one waits. A frame cut at its first cell
has no cell and is always dropped. An admitted frame waits in one register, where any of its copies
can be removed as FRER does. Up to two dequeued copies are held, and each is released or returned
to its queue once, with the cell and copy counts of the record read at dequeue. Cell reads of any
cell and the admission limits are free in every cycle. Every request is held with its data until it
is taken, and a queue is dequeued only while ``queue_nonempty`` shows it. Scrub requests are off in
the task, because the error flags of the bank scrub pull the four data banks into the model. The
cell block harness ends a frame into a drop, whose cells it returns through the drop port, or into
one of three slots with one to four copies, whose release requests it sends in any order. It reads
no cell. In ``formal-bufmgr-cells_scrub`` it sends one scrub request at a time to any word of the
link, release count or free cell FIFO RAM, held until taken. Both environments are narrower than
the interface allows, because the ingress writes the frames of several sources interleaved and
FRER and the scheduler hold more frames and copies than one register and two slots. The table
port is left idle.

The post-reset walk takes 32 cycles with every port closed, so the first cell is written in cycle
33. Within 42 cycles the cell block harness writes, drops and releases frames of a few cells, and
two steps on one cell can follow each other (the count bypass). Within 44 cycles the whole unit
can admit, drop and enqueue frames, return the cells of frames dropped at admission and link
copies onto queues. A dequeue response comes no earlier than cycle 46, so the whole-unit task
checks no release.

.. list-table:: Bounded runs, as SymbiYosys reports them on the shared machine under a load of about 20
   :header-rows: 1

   * - Target
     - Engine
     - Time
   * - ``make formal-bufmgr-cells_bmc``
     - yices, depth 42
     - 8 s wall-clock, 9 s of processor time
   * - ``make formal-bufmgr-cells_scrub``
     - yices, depth 42
     - 31 s wall-clock, 35 s of processor time
   * - ``make formal-bufmgr-bmc``
     - abc bmc3, depth 44
     - 67 s wall-clock, 70 s of processor time

An earlier run of the whole-unit task, which had 18% of a processor, took 455 s of wall-clock time,
within 150 s of the 600-s limit of a formal task.

Each step beyond these depths costs several times the one before. On the cell block, abc bmc3
passed step 42 after 32 s and had not finished step 43 two minutes later, yices passed steps 0 to
43 in 51 s and had not finished step 44 within another 50 s, and btormc passed bound 44 after
about 8 min. On the whole unit with scrub requests on, yices passed steps 0 to 46 in 6 min and had
not finished step 47 after 8 more minutes, and abc bmc3 with scrubs off passed step 45 after 304 s.
No bound therefore reaches a cell freed and taken again, which comes only from the free cell FIFO
once the 16 cells never used have been taken.

A planted fault in a copy of ``tsn_bufmgr_release`` that writes back the count it read, without
the increment, for a step that does not free its cell fails ``formal-bufmgr-cells_bmc`` and
``formal-bufmgr-cells_scrub`` in step 41 on ``step_count``. In simulation it fails ``unit-formal``
and ``unit-bufmgr`` at their first such step on ``step_count_check``. A planted fault in a copy
of ``tsn_bufmgr_drop`` that ends the return of a dropped frame one cell early fails
``formal-bufmgr-bmc`` in step 42 on ``settled``.

The attempt at an unbounded proof of the cell block with abc pdr (task ``cells_prove``, outside CI
and listed in the known issues) was run by hand without a time limit. It had proved one of the
twelve properties (the harness returns no copy to a queue, so ``requeue_held`` holds there
trivially) and reached frame 47 when it was stopped after 18 min of wall-clock time and
476 s of processor time. No induction invariant has been written for the free cell FIFO, the link
chains or the release counts.

Not proved yet: cell conservation beyond the bounds above (releases, returns to a queue and the
reuse of freed cells in the whole unit, and frames, walks and scrub races longer than the bounds
reach), the FRER pipeline with its hazard bypass and the staggered second copy, and the ordering
property. The pool proof of ``formal-pool-prove4`` with abc pdr at 8 and at 16 cells, run by hand
on the loaded machine, had not ended when it was stopped after 900 s (673 s of
processor time) and after 1,200 s of wall-clock time. A mutant of each proved unit (the pool's write pointer held, the recovery's
history test removed, its rogue test removed) was run against its task by hand and failed it.

Release path models
-------------------

Two Murphi models of the buffer manager's release path are checked by ``make model`` (rumur,
outside CI), each at the smallest size at which its hazards collide. The message model handles
each message as one atomic step of its owner. Frames are written into cells and enqueued with one
copy per port of their mask, and copies are dequeued into a TX FIFO, read cell by cell, started,
sent or aborted, flushed, dropped, withdrawn, abandoned and released by the walk of RP-3. The
pipeline model fires one rule per core cycle. It runs the release walk with the count and link
RAMs and the bypass on requests that carry both counts, lets copies read their cells and ask for
release after the last read, allocates cells from the free cell FIFO in the write slots and returns
the cells of dropped frames one per cycle.

Both models check ownership (every read and every release step is of a cell that its copy owns),
no leak (the release count of a cell plus the copies still holding it equals its copy count, and a
frame whose copies have all asked for release has a walk under way), no double free, a zero release
count in every free cell, and deadlock (the message model only, because a cycle of the pipeline
model can always be taken). The message model also checks order: the TX FIFO followed
by the queue holds the copies of a port in enqueue order. ``make -C model variants`` builds each
model again with one decision left out at a time and requires a counterexample from each. The
figures below were measured by ``make model`` on a shared machine.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time, two threads
   * - ``bufmgr_msg``
     - 3 cells, 2 frames of up to 2 cells, 2 ports, 2 copy descriptors, TX FIFOs of 2
     - 31,198
     - 6 s
   * - ``bufmgr_pipe``
     - 3 cells, 2 frames of up to 2 cells, up to 2 copies, 2 pending release requests
     - 848,232
     - 18 s to 52 s

The models leave out what the release point does not change. The message model has no admission
limits or reservations, no copies removed before enqueue, no admission drops, one queue per port
and one MAC per port. A frame takes any free cell, which covers every order of the free cell FIFO.
Reads are atomic, and RP-1 is taken as given here because the pipeline model checks it. An abandonment is decided in one step with the
MAC, so a MAC report that crosses an abandonment of the same frame is not modeled. RAM errors and
scrubbing are not modeled. Freed link
and descriptor words are left undefined to keep the state space small, so a later read of one fails
as a read of an undefined value. What the pipeline model leaves out, and its counterexamples, are
given with the release rules in the interface specification (section "Release walk model").

Each counterexample is a directed case for ``unit-bufmgr``. The cases need the release request and
are written with it.

.. list-table::
   :header-rows: 1

   * - Rule left out
     - Counterexample
     - ``unit-bufmgr`` case
   * - RP-2
     - A one-cell frame with one copy starts and is sent, and a flush arrives while the MAC's
       report is on its way. The flush releases the copy and the report releases it again.
     - link down in the cycle of a sent report; every cell freed once and every count back to
       idle
   * - RP-4
     - A two-cell frame with one copy is flushed. The first step frees the head cell, the next
       frame takes it and is enqueued with one cell, and the second step takes the cell count of the
       new frame from the rewritten descriptor, so the walk runs past the last cell.
     - release of a two-cell frame whose head cell is taken by a one-cell frame that is enqueued
       before the second step
   * - RP-5
     - As for RP-4, but the next frame takes the freed head cell and then a second cell, so the
       link of the freed cell now points into the new frame, and a walk that reads the link one
       step late releases a cell of the new frame.
     - as above with a two-cell frame taking the freed head cell
   * - RP-6
     - Message model: a freed cell keeps its release count and the next frame that takes it starts
       with a count that is not zero. Pipeline model: an allocation that zeroes the count collides
       with a release step on the one write port.
     - a cell freed by a release and allocated in the next write slot, released again with the
       right copy count
   * - RP-7
     - A one-cell frame with two copies is released by two requests back to back. The second
       step reads the count before the first step's write and the cell is never freed.
     - two release requests of one one-cell frame in consecutive release slots
   * - RP-8
     - An admission drop returns a cell in the cycle in which a release frees another cell, and
       the free cell FIFO gets two pushes.
     - an admission drop in the cycle in which a release frees a cell
   * - RP-10
     - Two copies in a TX FIFO are withdrawn and return to their queue in reverse order.
     - withdrawal of two unstarted copies, dequeued again in their original order

Build flow
----------

Every testbench is a Verilator binary built by ``make`` into the build folder (``BUILD``, default
``build``). A unit test builds and runs its own binary. The top-level binary is built once, and
every ``top-<name>`` target runs it with ``+test=<name>``, so ``make -j`` runs the top-level tests
in parallel on one build.

``make test`` runs the top-level tests in ``TOP_GROUPS`` groups (18), dealt out in the order of
``TOP_TESTS``, so the groups take about equal time and each holds some long and some short tests.
A group (``make topg-<n>``) starts the binary once with ``+plan``. The binary brings the switch up
as for any test and then calls ``tsn_tb_fork_plan`` (``dv/tb/tsn_tb_fork.c``), which forks one
copy of the process per test, one after another, and waits for each. A copy takes its test name
and output folder from the plan, writes its own log and runs its test from the state that a run
of its own would have at that point, with the same clock phases, random start values, model state
and random streams. Its log starts with the output of the bring-up, so it differs from the log of
a run of its own only in the header line that names the group. The copy gets its test's limit of
processor time (``setrlimit``) and a wall-clock limit four times as long (``alarm``), and
``run_test.sh --result`` judges every log exactly as it judges a run of its own.

A test whose ``TOP_ARGS_<name>`` sets plusargs (the throughput tests and the upset campaign) runs
alone within its group, because the testbench reads some of them before the bring-up. So does
every test under ``COVERAGE=1``, whose coverage file is named on its command line. The group
collects each test's limit and arguments by running ``make top-<name> PLAN=<file>``, which then
appends the test to the plan instead of running it, so the lists of limits and arguments stay in
one place.

The test tasks of ``dv/tb/tb_tests.svh`` and ``dv/tb/tb_tests_core.svh`` are included inside the
class ``test_set`` of ``tb_top``, and ``tb_top`` calls ``run_test`` on one object of it. Verilator
inlines every task and function of a module into its caller, which made all tests one coroutine
that a single compiler process took many minutes to compile. As class methods the tests stay
separate functions, which the compiler takes in parallel and in far less time. A new test file is
included inside ``test_set`` next to the others and must hold only declarations that a class can
hold (tasks, functions, classes, types, parameters and variables).

The unit testbenches of the ingress and the buffer manager follow the same rule. Their phases,
and the helpers that only the phases call, are methods of a class ``test_set``, and the
``initial`` block calls them in order. A helper that a clocked process also calls stays in the
module. A blocking write into DUT state (an injected bit error) is refused by Verilator inside a
class method, so ``ecc_case`` of the buffer manager stays a module task. The other unit
testbenches still run their phases in one ``initial`` block.

The generated C++ is compiled with ``-O1`` for the evaluation code and ``-O0`` for constructors and
other code that runs once (the ``OPT_FAST`` and ``OPT_SLOW`` variables of Verilator's makefile).
The unit benches of ``QUICK_UNITS``, whose builds cost far more than their runs, compile the
evaluation code at ``-O0`` as well, and so do the rebuilds of their mutants (see "Build flags").
The full top level and ``unit-mac`` are built with ``--no-sched-zero-delay`` (see "Zero
delays"). When ccache is installed it is used with one cache per build folder (``BUILD/ccache``)
unless ``CCACHE_DIR`` is set. Every file that Verilator generates includes its precompiled header,
and ccache only caches such a compile with the sloppiness ``pch_defines,time_macros``, which the
makefile sets. With it, a build of ``unit-sched`` in a fresh copy of the checkout found every one
of its 19 compiles in the cache, the precompiled headers included, and took 7 s before the run.
Only paths inside the checkout are rewritten as relative paths (``CCACHE_BASEDIR`` is the
checkout). A base of ``/`` would also rewrite the Verilator include path, whose relative form
depends on the depth of the build folder, so a mutant copy would miss every object of the clean
build. Every build uses ``--output-groups 0``. Verilator otherwise concatenates its C++ files into
one file per build job, so the largest group sets the build time and a change in one module changes
the file that also holds most of the unchanged ones.

CI runs ``.ci/run``, which installs the missing tools and then runs:

.. code-block:: sh

   make -j$(nproc) build/top/obj/Vtb_top build/top-formal/obj/Vtb_top
   make -j$(nproc) JOBS=2 elab test formal lint
   make mutants

The two top-level builds run alone first, with one compile job per core. The second make starts its
jobs in the order of its goals and their prerequisites. ``make elab`` is one job that checks the
three builds one after another and keeps one core busy for about ten minutes, so it starts first.
``make test``
then starts the upset campaign, ``unit-gate``, the 18 groups of top-level tests, the other unit
benches and the tests on the formal build. The formal tasks and lint come last.

The mutant runner runs ``MUTANT_JOBS`` mutants at once (half the cores, at least two), each
building its unit test with ``JOBS=2`` in its own copy. It takes the rows test by test in the order
of ``MUTANT_TESTS``, which puts the unit benches with the longest build and run first. ``make
mutants`` shares the ccache of the build folder, so after ``make test`` a mutant build compiles
only the files of the mutated module and the few generated files that refer to every module.
Verilation and the test run are repeated for every mutant.

Note that ``+verilator+rand+reset+2`` gives every entry of an unpacked array the same random start
value, so a RAM starts with one word repeated and not with random words. The buffer manager
testbench writes a random word into every RAM entry before its post-reset walk, because its check
that the RAMs start with bad check bits otherwise depends on the seed and on how Verilator names
the module scope.

A flop with an asynchronous reset takes its reset value in simulation only at a falling edge of
its reset or at a clock edge while the reset is low. Behind a reset synchronizer whose output
starts low, no falling edge comes, and the flop drives its random start value until the first
clock edge of its domain. The top-level testbench therefore starts its transmit monitors after
the first edge of each transmit clock, because a sample at that edge would show the start value
of the MII outputs, which the reset holds at idle in silicon.

Run time
--------

CI is stopped after 120 minutes and must also finish on a machine with two cores, where the CPU
time of the suite sets its run time. The top-level testbench simulates about 1.1 us per second of
CPU time (12,004 us in 11,072 s over the 87 top-level runs of the 8-core run below). The reset,
the table walk and the configuration take 31.1 us of simulated time before a test starts (seed
1), and in ``make test`` they are simulated once per group. A test is kept to the simulated time
that its checks need. The throughput
tests, the upset campaign and the timestamp sweep run at full length only in the ``measure-*``
targets.

Every test has a cycle watchdog, and ``run_test.sh`` stops a run at its limit of processor time
(``TEST_TIMEOUT``) or at four times that limit in wall-clock time. A run stopped at either limit
fails, also when the test is listed in ``dv/known_issues.txt``, because the listed reason is then
not what ended it. A listed test passes the suite only while it fails exactly as its line gives
it: the first failing line (``FAIL``, ``%Error``, ``%Fatal`` or a failed assertion) contains the
listed text, which includes the seed and the test's own error count, and the log holds the listed
number of failing lines (``dv/scripts/known_issue.sh``). Any other failure of a listed test fails
the suite, so a new failure that changes its first failing line or its error count is not hidden. A listed formal task must
end with the listed text in its ``DONE`` line.

The limit is 480 s by default, 1,500 s for ``top-fault_campaign``, ``top-safety_scrub_pass`` and
``top-preempt_gate_close_gig``, and 900 s for ``unit-gate``, ``top-gate_step_permit``,
``top-preempt_latency``, ``top-preempt_reassembly``, ``top-preempt_timestamp``,
``top-preempt_rx_errors``, ``top-preempt_counters``, ``top-frer_streams``, ``top-release_abandon``,
``top-release_abandon_gig`` and ``top-preempt_gate_close_10g`` (the Makefile holds the list). It is a limit on processor time
because a loaded machine stretches the wall-clock time of passing tests far more than their CPU
time. One hung test therefore costs at most 1,500 s of one core. A formal task is stopped after
``FORMAL_TIMEOUT`` (600 s), or after ``FORMAL_KNOWN_TIMEOUT`` (60 s) while it is listed in
``dv/known_issues.txt``. The result line of every test gives its wall-clock time, CPU time and
simulated time.

Measured run time
~~~~~~~~~~~~~~~~~

Two runs of ``.ci/run`` on a clean clone with an empty HOME and a cold object cache give the
figures of this section.

The 8-core run at commit ``6c921b3`` ran eight jobs at a time with the machine otherwise almost
idle. It ran the build, elaboration, tests and formal tasks in 37 min 16 s and stopped on a lint
warning of the formal build. Lint, the unit test runs that had not finished and the mutants
(11 min 50 s) then ran in the same clone at commit ``1483d31``, which fixed the warning, and their
figures are counted with the run. Every core was busy for most of the run, so the CPU times are
those of a fully loaded machine, where the eight simulations share one 8 MB cache.

The two-core run at commit ``c67fda5`` (``taskset -c 6,7 bash .ci/run``) shared the machine with
other builds and simulations on the other six cores, at a load average of 25 to 38, with all 23 GB
of memory in use at times. Its top-level build took 901 s. The elaboration checks of the full and
the layout build then started together, reached the ``check`` pass within three minutes and were
both stopped by the out-of-memory killer 17 minutes later, which ended the run with status 2 after
2,095 s. No test of that run started, so the two-core time of the whole suite is not measured.

.. list-table:: Parts of ``.ci/run``, measured
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Wall clock
     - CPU
     - Run
   * - top-level build, 8 jobs (Verilator conversion 85 s, C++ 168 s)
     - 265 s
     - not measured
     - 8 cores
   * - top-level build, 2 jobs (conversion 93 s, C++ 792 s)
     - 901 s
     - not measured
     - 2 cores, loaded
   * - unit bench builds other than ``unit-mac``, 2 jobs each
     - 1,017 s in all (``unit-gate`` 283 s)
     - not measured
     - 8 cores
   * - 87 top-level test runs
     - 11,147 s in all
     - 11,072 s in all
     - 8 cores
   * - 19 unit test runs (``unit-mac`` and ``unit-sched`` at three seeds)
     - 729 s in all
     - 731 s in all
     - 8 cores
   * - ``elab-full``, ``elab-layout``, ``elab-formal`` (peak memory 5.6, 5.1 and 3.5 GB)
     - 232 s, 217 s, 137 s
     - 256 s, 238 s, 145 s
     - 8 cores
   * - formal tasks that pass (``pool-prove4``, ``pool-bmc16``, ``recover-prove``)
     - 19 s, 28 s, 3 s
     - not measured
     - 8 cores
   * - formal tasks that are listed (``gate-port0`` to ``gate-port2``), to their limit
     - 300 s each
     - about 300 s each
     - 8 cores
   * - mutants, 4 at once (40 rows)
     - 710 s (2,783 s of mutant time)
     - not measured
     - 8 cores

Of the 2,783 s of mutant time, 834 s are test runs and 1,949 s the copy, Verilation and build of
the unit bench. A mutant rebuild with the cache of the clean build compiles only the files that
hold the mutated logic. The mutant of ``tsn_ram_1r1w`` (row 8) rebuilt ``unit-common`` in 8 s of
CPU time, with 21 of its 22 compiles found in the cache, against 85 s for the cold build, and the
mutant of ``tsn_egress_edit_mon`` (row 4) rebuilt ``unit-egress`` in 22 s, with 33 of 35 found,
against 193 s. Most of the rebuild is then Verilator's conversion (about 15 s for
``unit-egress``), which no cache holds.

The largest top-level tests of the 8-core run, by CPU time:

.. list-table:: Largest top-level tests, 8-core run at ``6c921b3``, seed 1
   :header-rows: 1
   :widths: 52 24 24

   * - Test
     - CPU
     - Simulated
   * - ``top-fault_campaign`` (listed, 1,000 upsets)
     - 518 s
     - 559 us
   * - ``top-preempt_latency``
     - 497 s
     - 563 us
   * - ``top-safety_scrub_pass``
     - 461 s
     - 479 us
   * - ``top-gate_step_permit`` (listed)
     - 375 s
     - 414 us
   * - ``top-preempt_reassembly``
     - 363 s
     - 403 us
   * - ``top-frer_streams``
     - 314 s
     - 327 us
   * - ``top-release_abandon`` (listed)
     - 312 s
     - 345 us
   * - ``top-preempt_timestamp``
     - 267 s
     - 289 us
   * - ``top-reset_pulses``
     - 245 s
     - 276 us
   * - 11 tests from ``top-psfp_shared_meter`` to ``top-random_init_walk``
     - 159 s to 220 s, 2,160 s in all
     - 153 us to 243 us
   * - the other 67 top-level tests
     - 29 s to 148 s, 5,560 s in all
     - 33 us to 155 us

Elaboration checks
~~~~~~~~~~~~~~~~~~

Each elaboration check reads its build with ``read_slang``, which elaborates the hierarchy into one
flat module, lowers the processes, checks that the clock gate model holds the only latch and runs
``opt_clean`` and ``check``. In the 8-core run ``check`` took 36% to 43% of each run and
``opt_clean`` 20% to 23%, and the front end with its process lowering most of the rest. The formal
build has 202,595 cells after ``opt_clean``. The cost of ``check`` is in its search for loops, which
copies the whole port of a cell for every pair of bits it follows, so its time grows with the
product of the port widths. Two kinds of cell dominate: 43 multiplexers of more than 1,024 bits (up
to 10,268 bits, in the gate list units) and 681 asynchronous read ports whose addresses are 32 bits
wide because their index is an ``int``, some of them 1,117 bits wide (the stage registers of the
FRER pipeline). Dropping the address bits of each read port above its depth, as synthesis does
(``wreduce`` on the read ports), and splitting every multiplexer of 256 bits or more into one cell
per bit (``simplemap``) before ``check`` adds or removes no driver, load or path between two wires.
With the formal build saved after ``opt_clean`` and both runs made side by side on the loaded
machine, ``check`` took 69 s of CPU time without the two steps and 49 s with them, and the steps 5
s. The whole ``elab-formal`` passed with them in 162 s of CPU time, against 181 s without them in an
earlier run on the same loaded machine, but its peak memory grew from 3.5 GB to 4.1 GB, and
``elab-full`` passed with them in 313 s at a peak of 7.1 GB, against 256 s and 5.6 GB in the 8-core
run. The steps save at most a few percent of the CPU time of the suite and make the full build too
large for a machine with 8 GB, so ``syn/elab.tcl`` does not use them. ``read_slang`` with
``--best-effort-hierarchy`` was not faster on the formal build either.

The full and the layout build each take over 5 GB while they are checked (5.6 GB and 5.1 GB in the
8-core run), and two at once stopped the two-core run, so ``make elab`` runs the three builds one
after another as one job. On two cores the other core runs tests meanwhile.

Shortened tests
~~~~~~~~~~~~~~~

The tests below were shortened in simulated time and check the same rules as before. The gate
step tests send 12 frames of 800 bytes at 10G and 5 of 150 bytes at 1G and step the clock 4 us
after the first one, which still leaves frames of the class queued across the step on both ports,
and they now fail if either port sends none after the lists have realigned.
``top-frer_latent`` runs the PTP clock at 250 ns per core cycle, so a timer millisecond takes 4,000
cycles (7.5 us), nearly four times the walk of the 1,024 instances. It sends the member copies of
a number 0.3 us apart and the next number 0.4 us later, about ten numbers in each millisecond
against a latent difference of 4. ``top-frer_admission``
sends member B once the cell count of the full port has returned to zero and waits for its copy,
instead of fixed waits of 80 us and 20 us, and fails if the port does not drain in 80 us.
``top-frer_members`` waits 200 ns after a 10G copy, because a 1G copy that follows it spends at
least 576 ns on the wire, and keeps 600 ns after a 1G copy. The receive and transmit reset cases
send their frames after the release at 1G with at most 263 and 363 bytes, because a frame of up to
1,522 bytes there only adds wire time.

The figures before are those of the 8-core run at commit ``5dc04c3``, at a load average of 25 to
40. The figures after come from the same seed, with the nine tests run together on the same
machine under a similar load, and every one of them passed with the same frame counts and
results where it prints them. The loads differed over the evening, so CPU times within a tenth of
each other are within their noise, while the simulated times are exact.

.. list-table:: Shortened tests, seed 1 (CPU time on the loaded 8-core machine)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test
     - Simulated before
     - Simulated after
     - CPU before
     - CPU after
   * - ``top-gate_step_1s``
     - 120 us
     - 101 us
     - 139 s
     - 123 s
   * - ``top-gate_step_back_1s``
     - 119 us
     - 99 us
     - 121 s
     - 124 s
   * - ``top-gate_step_30us``
     - 121 us
     - 102 us
     - 155 s
     - 121 s
   * - ``top-gate_step_back_30us``
     - 121 us
     - 102 us
     - 153 s
     - 122 s
   * - ``top-frer_admission``
     - 457 us
     - 210 us
     - 580 s
     - 249 s
   * - ``top-frer_latent``
     - 146 us
     - 79 us
     - 176 s
     - 96 s
   * - ``top-frer_members``
     - 164 us
     - 139 us
     - 192 s
     - 170 s
   * - ``top-rx_reset_count``
     - 286 us
     - 204 us
     - 338 s
     - 247 s
   * - ``top-tx_reset_midframe``
     - 161 us
     - 131 us
     - 167 s
     - 160 s

``top-preempt_latency`` sends its ten idle express frames 1.5 us to 3 us apart on both ports. A
64-byte frame clears an idle port of either speed well within that, so the wait of 15 us to 30 us
between the idle 1G frames only added wire-idle time. Under load at 1G the express frames are 8 us
to 16 us apart, so all six fall inside the 98 us of the eight long frames, where before the last
ones could arrive after the long frames had ended. ``top-preempt_reassembly`` sends its good frame
in six pieces before every third damage, so the fragment count still wraps on both ports in
each round, and in two pieces before the others, which leaves every damage case and its count
unchanged.

.. list-table:: Tests shortened in this version, seed 1
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test
     - Simulated before
     - Simulated after
     - CPU before
     - CPU after
   * - ``top-preempt_latency``
     - 563 us
     - 301 us
     - 497 s
     - 450 s
   * - ``top-preempt_reassembly``
     - 403 us
     - 307 us
     - 363 s
     - 463 s

The figures before are those of the 8-core run at ``6c921b3``. The figures after come from runs on
the same machine at a load average of 22 to 30, where a test used about 1.6 times the CPU time of
the 8-core run (``top-host_reset`` at seed 3 took 225 s against 141 s at seed 1), so only the
simulated times compare. Both tests passed.

Build flags
~~~~~~~~~~~

With ``-O2`` for the evaluation code the build of ``unit-gate`` took about five times as long and
its run used 13% less CPU time, and with ``-O0`` the build of ``unit-egress`` used 40% less CPU
time and its run eight times as much. Applied to the top-level build, 13% of the 11,072 s of
top-level tests is about 1,400 s, while its C++ compile took 792 s with two jobs at ``-O1`` in the
two-core run, so about 1,600 s of CPU time, and five times that would cost about 6,000 s more.
Neither level therefore pays on the suite, and the evaluation code stays at ``-O1``. The
top-level build is 255 C++ files of 196 MB. The flattened module ``tb_top``, design and testbench
together, holds most of it, and the test class is too small for a lower level to shorten the
build noticeably. On the top-level build ``-O2`` is far worse than on ``unit-gate``. Its largest
file, one function of 61,156 lines with the core logic that Verilator evaluates in the active
region, took 458 s to compile at ``-O2`` against 22 s at ``-O1``, of which 323 s went to alias
statement walking and 109 s to partial redundancy elimination (``-ftime-report``). A second file
of 2.2 MB took 20 s against 18 s, and the file of the trigger evaluation 21 s against 14 s. The
largest file stays far slower at ``-O2`` without the two passes: 243 s with ``-fno-tree-pre``,
and more than 140 s both with ``-fno-tree-pre -fno-strict-aliasing`` and with
``--param=sccvn-max-alias-queries-per-access=100``, where the compiles were stopped. The build
holds four such files (56,601 to 61,156 lines in one function). With ``-fno-tree-pre`` they alone
would add about 15 min of CPU time to the full build, against about 30 min that the top-level
tests would save if they ran 13% faster as ``unit-gate`` did. The formal build was not compiled
at ``-O2``, and the run time of a top-level test at ``-O2`` was not measured, so the variant is
not taken.

The opposite holds for the unit benches whose runs take a second or two, where the build is most
of the cost. Each bench below was built cold (no cache, one compile job) at ``-O1`` and at
``-O0`` side by side on the loaded machine and run at seed 1, and every run passed. The benches
that gain (``QUICK_UNITS``: ``csr``, ``common``, ``host``, ``merge``, ``ingress`` and
``safety``) compile their evaluation code at ``-O0``, which saves about 77 s of CPU time per
clean build of the six. The others stay at ``-O1``, because their runs lose more than their builds
gain.

.. list-table:: Unit bench builds and runs at ``-O1`` and ``-O0``, CPU time, seed 1
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Bench
     - Build ``-O1``
     - Build ``-O0``
     - Run ``-O1``
     - Run ``-O0``
   * - ``unit-csr``
     - 126 s
     - 79 s
     - 0.4 s
     - 4.5 s
   * - ``unit-common``
     - 61 s
     - 45 s
     - 0.9 s
     - 3.1 s
   * - ``unit-ingress``
     - 73 s
     - 60 s
     - 0.2 s
     - 1.9 s
   * - ``unit-safety``
     - 57 s
     - 51 s
     - 0.0 s
     - 0.1 s
   * - ``unit-merge``
     - 25 s
     - 22 s
     - 0.0 s
     - 0.1 s
   * - ``unit-host``
     - 16 s
     - 14 s
     - 0.1 s
     - 0.9 s
   * - ``unit-fwd``
     - 43 s
     - 34 s
     - 1.1 s
     - 12 s
   * - ``unit-frer``
     - 35 s
     - 34 s
     - 0.2 s
     - 3.3 s
   * - ``unit-psfp``
     - 41 s
     - 38 s
     - 0.8 s
     - 5.1 s
   * - ``unit-formal``
     - 9.8 s
     - 9.7 s
     - 0.1 s
     - 1.0 s

Profiles of ``top-gate_step_permit`` and ``top-safety_scrub_pass`` (``perf record`` at 250 Hz over
their whole runs, seed 1) agree within 0.5% on every part.

.. list-table:: CPU time of a top-level test by part
   :header-rows: 1
   :widths: 70 30

   * - Part
     - Share
   * - design logic of the flattened module evaluated in the active region
     - 30%
   * - design logic of the flattened module in the NBA region
     - 22%
   * - evaluation of triggers
     - 9.5%
   * - sampled values for concurrent assertions
     - 9%
   * - 10G port wrappers, every region
     - 8.5%
   * - clock and test coroutines and the coroutine scheduler
     - 7%
   * - dispatch of the active and NBA regions
     - 6%
   * - runtime library, assertion control and copies
     - 4%
   * - line drivers and monitors of the testbench
     - 3.5%
   * - closed-gate check
     - 0.4%
   * - C model through DPI
     - under 0.1%

Triggers and sampled values are evaluated at every time step, whether or not a clock rises in it.
The sampling copies 6,372 words of design state, about a third of them for the per-list
assertions of the two gate copies and two fifths for the four 1G port wrappers. The 25 clocks
with phases drawn from the seed gave about eight time steps per nanosecond in this profile, and
the core clock rose in one of every 15 of them. The falling edges of the port clocks made about
3.5 of the eight, although the design and the line drivers and monitors use only their rising
edges, which led to the clock generation below.

Clock generation
~~~~~~~~~~~~~~~~

One process of ``tb_top`` generates all 25 clocks. Every rising edge is placed where a clock of
50% duty cycle with the phase drawn from the seed places it, and a shift of the phase sweep
delays the rise after the fall at which it is taken. A port clock falls at the first core clock
edge at or after the middle of its period, so it is high for 50% to 65% of the period at 10G and
50% to 62% at 1G. Its falling edge then shares the time step of a core clock edge. The design
uses only the rising edges of the port clocks (the first-stage model of ``tsn_sync`` that draws
at the falling edge is built only into ``unit-common``), and so do the line drivers and
monitors. The upset injectors act at falling edges of the core clock, on which every RAM runs. The
tests that wait for a falling edge of a port clock queue a frame there for its next rising edge. The top-level testbench now has at most 4.6 time steps per nanosecond.

Each pair of runs below used one binary with the 25 clock processes (this tree before the
change) and one with the single process, at seed 1, side by side on the shared 8-core machine at
a load average of 20 to 30 (under 10 for ``top-reset_rx``). Both runs of every pair printed the
same lines apart from Verilator's own report, except that ``top-reset_rx`` gives the end of its
two receive resets, taken at a falling edge, 0.2 ns and 0.7 ns later, with the same frame counts.
The other top-level tests, among them the phase sweep, and the formal top level were not run
with the single process.

.. list-table:: CPU time with separate and with merged clock processes, seed 1
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Simulated
     - CPU, 25 processes
     - CPU, one process
   * - ``top-smoke_10g``
     - 49 us
     - 75 s
     - 64 s
   * - ``top-latency``
     - 142 us
     - 207 s
     - 180 s
   * - ``top-all_ports_mixed``
     - 149 us
     - 212 s
     - 184 s
   * - ``top-preempt_latency``
     - 301 us
     - 342 s
     - 298 s
   * - ``top-reset_rx``
     - 111 us
     - 86 s
     - 63 s

One build of the top-level testbench serves every top-level test, and each unit bench has one
build for its test and its mutants. The precompiled header takes in the header of the test class,
and Verilator rewrites every generated file on each run, so a change to a test recompiles the
whole top-level build unless ccache finds the unchanged files. After a change to two test tasks of
``dv/tb/tb_tests_preempt.svh`` it found them, and the rebuild took 496 s on the loaded machine,
384 s of Verilator's conversion and 57 s of C++ with three jobs.

Zero delays
~~~~~~~~~~~

Verilator 5.046 and later run a ``#0`` delay in the inactive region of its time step, as the
standard gives it. A build in which some delay is computed at run time keeps that region in every
time step (warning ``ZERODLY``) and pays for it in every step, whether or not a ``#0`` ever runs.
The full top-level build and ``unit-mac`` are built with ``--no-sched-zero-delay``, which leaves
the region out. A delay of zero that runs anyway then stops the simulation with
``%Error-ZERODLY``, so it fails the test and cannot change its result unseen. The formal top
level and the other unit benches keep the region, because their runs are short.

The top-level testbench computes eleven delays, and three of them could be zero: the waits of
``wait_ns`` (a random gap of zero, or no wait after a frame longer than 1,518 bytes in
``top-host_to_line``), the reset phase of 0 ps after a core clock edge in
``top-rx_reset_count`` and the wait for the aging sweep in ``top-fdb_learn_forward``, which now
calls ``wait_ns``. A wait that rounds to zero is skipped. The two other waits that could be zero
were already skipped at zero, the clock process always waits for a later edge, and the reset
pulses and the measurement windows of the throughput tests are longer than zero. Built with the
option but without the skips, ``top-rx_reset_count`` stopped at its reset of phase 0 ps.

Each pair below ran side by side at seed 1 on the loaded 8-core machine, one run from a copy of
the tree before the change and one from this tree (``make top-<name>``). Every pair gave the same
result and the same log apart from Verilator's report.

.. list-table:: CPU time with and without the scheduling of ``#0``, seed 1
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Result
     - CPU, with
     - CPU, without
   * - ``top-latency``
     - pass
     - 117 s
     - 88 s
   * - ``top-host_to_line``
     - pass
     - 35 s
     - 29 s
   * - ``top-fdb_learn_forward``
     - pass
     - 42 s
     - 34 s
   * - ``top-smoke_10g``
     - pass
     - 34 s
     - 28 s
   * - ``top-preempt_abandon_tag``
     - pass
     - 61 s
     - 49 s
   * - ``top-preempt_stop_tag``
     - pass
     - 85 s
     - 69 s
   * - ``top-preempt_abandon_eof``
     - listed, fails as listed
     - 80 s
     - 67 s
   * - ``make topg-13`` (six tests and their bring-up)
     - six pass
     - 450 s
     - 378 s
   * - ``unit-mac``
     - pass
     - 106 s
     - 76 s
   * - ``unit-mac`` at seed 2
     - pass
     - 118 s
     - 83 s
   * - ``unit-mac`` at seed 3
     - pass
     - 103 s
     - 79 s

The run of ``top-latency`` without the region was made before the skips, which it does not reach.
``make topg-13`` runs ``top-rx_reset_count``, ``top-safety_stats``, ``top-pcap_cases``,
``top-corner_frer_wrap_window``, ``top-gate_too_long_mass`` and ``top-preempt_abandon_tag_gig``,
and the 25 capture and frame list files of ``top-pcap_cases`` were the same byte for byte. In all,
the top-level pairs used 18% less CPU time without the region (742 s against 904 s). ``unit-mac``
was built from the same sources in two folders, with ``--no-sched-zero-delay`` added to one, and
both binaries were run side by side at each seed. Its two computed delays (a hold time and the rest
of a 3 ms window) are never zero.

With these builds the mutant rows of ``unit-mac``, ``unit-common`` and ``unit-csr`` (22 rows,
``taskset -c 2,3 dv/mutants/run.sh unit-mac unit-common unit-csr``) gave the results of the
table: 19 killed by their own tests and the three waived rows passing.
``make topg-12`` and ``make topg-18`` were also run on this tree alone, and their 11 tests
passed. The other 82 top-level tests were not run without the region.

Shared bring-up
~~~~~~~~~~~~~~~

The reset, the walk of the copy descriptor table and the configuration are the same in every
top-level test of one seed, and at 31.1 us they are a quarter to two thirds of the simulated time
of most tests. ``make test`` therefore simulates them once per group of tests (see "Build flow").
Verilator's ``--savable`` would serve the same purpose, but it refuses ``--timing``, and it would
not hold the state of the C model either. A forked copy holds both, because it is the whole
process.

Twelve tests were run at seed 1 as ``make top-<name>`` runs them and as two groups
(``make topg-1 TOP_GROUPS=1 TOP_TESTS="..."``) of six, each group side by side with the six runs
of its own on the 8-core machine at a load average of 7 to 20. Every grouped test gave the result
of its run of its own, and its log matched line for line apart from the header lines and
Verilator's report of wall-clock time, CPU time and allocated memory. The capture files and expected frame lists of ``pcap_cases``,
``host_to_line``, ``ts_flush_tagged``, ``first_access``, ``psfp_ipv`` and ``flood_multicast``
were the same byte for byte. The bring-up took 12 s to 16 s of CPU time in each group.

.. list-table:: CPU time of tests alone and in a group, seed 1
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test
     - Simulated
     - Result
     - CPU alone
     - CPU in group
   * - ``top-smoke_10g``
     - 49 us
     - pass
     - 22 s
     - 8 s
   * - ``top-csr_access``
     - 66 us
     - pass
     - 32 s
     - 16 s
   * - ``top-vlan_filter``
     - 43 us
     - pass
     - 25 s
     - 10 s
   * - ``top-fdb_learn_forward``
     - 63 us
     - pass
     - 34 s
     - 16 s
   * - ``top-gate_queued``
     - 90 us
     - pass
     - 47 s
     - 30 s
   * - ``top-preempt_abandon_tag``
     - 101 us
     - listed, fails as listed
     - 52 s
     - 40 s
   * - bring-up of the first group
     - 31 us
     -
     -
     - 12 s
   * - ``top-pcap_cases``
     - 83 us
     - pass
     - 43 s
     - 26 s
   * - ``top-host_to_line``
     - 57 us
     - pass
     - 25 s
     - 11 s
   * - ``top-ts_flush_tagged``
     - 67 us
     - pass
     - 34 s
     - 17 s
   * - ``top-first_access``
     - 68 us
     - pass
     - 33 s
     - 19 s
   * - ``top-psfp_ipv``
     - 111 us
     - pass
     - 52 s
     - 36 s
   * - ``top-flood_multicast``
     - 80 us
     - pass
     - 39 s
     - 23 s
   * - bring-up of the second group
     - 31 us
     -
     -
     - 16 s
   * - total
     -
     -
     - 438 s
     - 280 s

Four of the 18 groups of ``make test`` were run at seed 1 on this tree.

.. list-table:: Groups of ``make test``, seed 1
   :header-rows: 1
   :widths: 20 60 20

   * - Target
     - Tests and result
     - CPU
   * - ``make topg-13``
     - ``rx_reset_count``, ``safety_stats``, ``pcap_cases``, ``corner_frer_wrap_window`` and
       ``gate_too_long_mass`` pass, ``preempt_abandon_tag_gig`` fails as listed
     - 417 s
   * - ``make topg-14``
     - ``bad_frames``, ``flood_multicast``, ``host_to_line``, ``gate_too_long_fits_new`` pass,
       and ``all_ports_hotspot``, run alone for its arguments, passes
     - 251 s
   * - ``make topg-17``
     - ``frer_wrap``, ``reset_rx``, ``port_fault``, ``smoke_10g`` and ``preempt_rx_errors`` pass
     - 306 s
   * - ``make topg-18``
     - ``preempt_verify``, ``reset_tx``, ``psfp_max_sdu``, ``host_from_line`` and
       ``gig_tag_insert`` pass
     - 249 s

The other 14 groups were not run.

The twelve tests used 36% less CPU time in groups. Of the 105 tests of ``TOP_TESTS``, the four
throughput tests run alone, and the other 101 share 18 bring-ups, so ``make test`` simulates 83
bring-ups (2,581 us) fewer. At the rate of the 8-core run at ``6c921b3`` (0.92 s of CPU time per
simulated us) that is about 40 min of CPU time. The long tests gain less in proportion than the
twelve above, and the suite as a whole was not run in groups.

The copy forked for a test shares the memory pages of the bring-up until it writes them. A copy
of ``top-smoke_10g`` reported 23 MB allocated, and a group peaked at 155 MB resident, so memory
sets no limit on the groups.

Expected run time on two cores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole suite has not run on two cores. There each make of ``.ci/run`` keeps both cores busy
until its last jobs, so the run takes about half of the CPU time of the suite, plus the time in
which one core waits for the last job of each make. The 8-core run of ``.ci/run`` at ``edf2261``
(clean clone, empty HOME, cold object cache) used 265 min of CPU time on the shared machine,
255 min of user and 10 min of system time. The top-level tests took 135 min of it, their 18
bring-ups about 4 min and the unit test runs 14 min, and the rest went to the builds, the
elaboration checks, the formal tasks, lint and the mutants. The changes made after that run save
the CPU time below, at the rates measured in "Zero delays" and "Build flags".

.. list-table:: CPU time of ``.ci/run`` after ``edf2261``, expected
   :header-rows: 1
   :widths: 60 20 20

   * - Part
     - At ``edf2261``
     - Saved
   * - top-level tests and bring-ups, built without the scheduling of ``#0`` (18%)
     - 139 min
     - 25 min
   * - ``unit-mac`` at three seeds and its two waived mutant rows, which run the whole bench
       (30 s each)
     - 9 min
     - 2.5 min
   * - clean builds of the six unit benches of ``QUICK_UNITS`` at ``-O0``
     - not split
     - 1.3 min
   * - total
     - 265 min
     - about 29 min

The next 8-core run of ``.ci/run``, at ``e26e87f`` with these changes and a layout run beside it,
used 211 min of CPU time (202 min of user and 9 min of system time), 54 min less than at
``edf2261`` rather than the 29 min expected, and took 32 min 49 s. Its top-level tests took 98 min.
A two-core run therefore needs at least 106 min (half of 211 min), plus a few minutes at the end of
each make, inside the limit of 120 min but not well inside it. The order of
the jobs is unchanged. The longest single jobs (``make elab`` at about 11 min of CPU time and
``top-fault_campaign`` at about 9 min) start first, so each make ends on short jobs. The CPU times
are those of the loaded 8-core machine, where a test took up to 1.6 times the CPU time of a quieter
run (see "Shortened tests"), so an idle two-core machine should take less, but no two-core run was
made to show it. The largest parts left are the top-level tests (98 min of CPU time in that run), the
mutants and the builds of the two top levels and the unit benches. The runtime library compiled at
``-O2`` instead of ``-O1`` (``OPT_GLOBAL``) left the CPU time of ``top-smoke_10g``,
``top-gate_queued`` and ``top-csr_access`` unchanged (25 s, 42 s to 43 s and 31 s, side by side),
so it is not used. Two extra seeds of the five reset tests, run from the same build the way
``unit-mac`` runs at three seeds, would cost about 720 s of CPU time per seed, so they are not
added to CI while the two-core time is at the limit.

The mutant runner was also measured with the run of each mutant stopped at the first failing line
of its test, which then decides the result. For the 11 rows of ``unit-mac``, ``unit-sched`` and
``unit-gate`` (one mutant at a time, one build job) the rows took 973 s of CPU time, 551 s of it in
test runs and 422 s in the copies, Verilator runs and builds. The stop saved little, because the
killed mutants of ``unit-mac`` already end within 36 s at an assertion or at its limit of ten
errors, the gate bench reports its errors only at the end of the run, and the waived rows run the
whole bench. The runner therefore still runs every test to its end.

At commit ``c67fda5`` on the loaded 8-core machine, ``top-host_reset`` passed at seed 3 (225 s of
CPU time, 147 us). The four frames from before the core reset that the 1G ports sent whole ended 143
ns to 155 ns after the reset, well inside the 165 transmit clock edges (1,320 ns) that the bound of
20 words of 8 bytes in the interface specification gives a 1G port, so neither the design nor that
bound was wrong there. ``top-reset_rx`` (156 s, 106 us) and ``top-reset_core`` (222 s, 141 us) also
passed at seed 3 on this version, and ``top-reset_pulses`` (438 s, 285 us) as well. ``top-reset_tx``
at seed 3 and the five reset tests at seed 2 were not run for lack of time on the shared machine.

Throughput measurement
----------------------

The ports of each speed send to each other in bursts of equal wire length (8,000 bytes at 10G,
4,000 bytes at 1G). Within a burst every source sends back to back with the 12-byte average gap,
and the sources map onto the destinations as a permutation without fixed points. The frame
lengths are drawn per port from 64 to 1,522 bytes, and the last frame of a burst is sized so that
every source fills the burst exactly. Every egress therefore receives exactly its line rate, and
an idle egress wire can only come from the switch. The permutation of a burst is drawn at random
for the uniform pattern. For the hot-spot pattern every output takes half the bursts from its
neighbouring input, which is the unbalanced pattern that keeps every port at its rate. The first
frame of every port is 1,522 bytes long, so the egress lag of store and forward settles at once.
These patterns keep traffic within each port speed.

The mixed pattern of ``top-all_ports_mixed`` runs bursts of 12.8 us on every port (16,000 wire
bytes at 10G and 1,600 at 1G). For every burst each port takes one role of a fixed plan, drawn at
random per burst. Of the 16 streams of the plan, 4 go to two ports through a multicast group, 6
cross between the speeds and the rest stay within one speed. Every egress role receives exactly
its line rate, and sources whose plan leaves spare time idle for it, so only the egress side is
held to the line rate. A 10G egress that merges a 1G source with a 10G source needs a standing
backlog to stay busy, so in the first burst the unicast streams to 10G ports are also sent to a
second port and the streams to 1G ports are twice as long. ``make measure-throughput`` measures
a window of 150 us after 40 us, and ``make test`` a window of 30 us after 30 us. At seed 1,
``make measure-all_ports_mixed`` measured a worst egress utilization of 99.998% (port 0) with no
drop and every copy delivered, while the MAC merge configuration of every port was refused.

A port is busy for the start or preamble, the SFD, the frame and the 12-byte average gap of every
frame. Utilization is the busy time inside a steady-state window, including parts of frames at its
edges, divided by the window length. ``make measure-throughput`` measures a window of 150 us that
starts after 25 us of traffic (250 us after 65 us for the 1G ports alone). In ``make test`` the
same tests check the same rules in a window of 30 us after 15 us of traffic (80 us after 35 us
for the 1G ports, ``+run_us`` and ``+warm_us``). The offered load is measured in the same way at
the receive side and must be at least 99.9%.

Planned tests
-------------

These tests are not written yet, or wait for frame preemption.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - DR-10
     - a long frame just before the change time of a list swap (swaps with past base times are
       covered by ``top-gate_swap_past`` and ``top-corner_swap_past``)
   * - R-1
     - a list swap keeping a held remainder's class closed
   * - R-8
     - abandonment under load at the top level with every frame leaving with its own bytes
   * - MM-1 to MM-10
     - the directed MAC merge cases of the link model in ``unit-mac``, and at the top level MM-1,
       MM-8 and MM-10
   * - FR-6
     - the timer visit a few cycles after a pass, at the top level
