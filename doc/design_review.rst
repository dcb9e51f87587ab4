Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who
received only the requirements and the architecture. They worked concrete cases through it
(operations meeting on one state, full queues, errors and resets in mid-operation) and recomputed
its budgets. A second reading of the plan against the requirements added the cases R-1 to R-6,
and a reading of the corrected plan added R-7 to R-11. A reading of the later sections on counters and on frames too long for their windows added N-1 to N-6. Each row below gives the failing case,
its severity, the fix in the design and the test that covers it. A row whose test does not exist yet says so, and the test is listed in the known
issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - DR-1
     - Two member streams with different stream handles share one FRER recovery entry. Sequence
       number 7 arrives on two ports a few cycles apart, the second read of the entry comes before
       the first commit, and a hazard check on the stream handle lets 7 pass twice. Two streams on
       one meter lose a token deduction the same way, and two learning frames in one bucket lose
       an update.
     - critical
     - Hazard checks compare the table index (recovery entry, meter, learning set) over the
       whole read-to-commit window, including the lag of the second FRER copy.
     - Learning set: ``unit-fwd`` (same-set learning 2, 4 and 6 cycles apart). Meters:
       ``unit-psfp`` (two streams on one meter 2 to 16 cycles apart, bucket read back against the
       model) and ``top-psfp_shared_meter`` (two filters on two ports sharing one meter, frames 2
       to 16 cycles apart at the meter and across its refresh, tokens read back against the
       testbench's model). FRER: ``unit-frer`` (member copies 1 to 16 cycles apart on one
       instance, across the sequence wrap, history 1 to 32, and a run with the forwarding window
       cut to three cycles that fails) and ``top-frer_hazard`` (member copies 0 to 15 lane pairs
       apart on one recovery entry).
   * - DR-2
     - Recovery records sequence number 100 from port 1, then admission drops the frame on a
       full queue. The copy from port 2 arrives later and is eliminated, so 100 is lost although
       a member delivered it.
     - critical
     - Admission with reservation comes before recovery. A frame with no admitted copy never
       touches the recovery state, and a discarded frame returns its reservation.
     - ``unit-frer`` (a copy not admitted for one port, supplied later by the other member).
       The top-level test with a real queue at its limit is not in the suite yet.
   * - DR-3
     - With as many copy descriptors as cells and admission on cells only, 64-byte broadcast
       into closed gates runs the descriptor pool dry with most cells free, and the next enqueue
       overwrites a live descriptor.
     - critical
     - 16,384 copy descriptors with their own SECDED free FIFO. Admission also checks free
       descriptors.
     - ``unit-bufmgr`` (descriptor exhaustion against the model). Top-level broadcast into
       closed gates waits for the gate engine.
   * - DR-4
     - A 2,000-byte frame takes 16 cells but the pending cell list holds 12, so four cells leak
       per frame, and an endless frame takes every cell.
     - critical
     - The receive MAC cuts a frame at 1,536 bytes with an error status and discards the rest up
       to the next start. The cut counts toward babbling-port isolation.
     - ``unit-mac`` and ``top-bad_frames`` (oversize and endless frames on a 10G and a 1G port,
       free cell count back to capacity).
   * - DR-5
     - A core reset alone clears the RX FIFO read pointer while the write pointer stays, so the
       core pops stale beats after reset and forwards an old frame with a valid FCS. A receive
       reset alone does the same the other way.
     - critical
     - A reset on either side of a crossing resets both sides, and the crossing stays empty and
       not ready until both are released. The core discards a source's cells until a frame start.
     - ``unit-common`` (one-sided resets of the crossing), ``top-reset_rx``, ``top-reset_tx`` and
       ``top-reset_core``.
   * - DR-6
     - A preemptable frame is preempted within its first cell and an express frame's SFD queues a
       second timestamp. The express frame takes the preemptable frame's timestamp. A frame
       dropped in the port domain shifts every later timestamp by one.
     - major
     - Timestamp events carry the stream and a 4-bit frame tag that also rides on the first
       cell. One capture FIFO per port and stream, matched by tag.
     - ``unit-csr`` (tag match with a dropped frame's event left over). The top-level test with
       preemption waits for the MAC merge sublayer.
   * - DR-7
     - One wire estimate per port ignores preemption, so an express frame waits for the
       estimated end of a 1,522-byte preemptable frame.
     - major
     - One wire estimate per MAC. The express estimate ends a preemptable frame at its next
       fragment boundary, and interleaved express frames push the preemptable estimate back.
     - Not written yet (preemption not built).
   * - DR-8
     - The read path from selection to the TX FIFO varies by up to about 190 ns. With gates
       enforced at selection, an idle port sends before its gate opens or a frame crosses the
       close.
     - major
     - Gates are enforced at the MAC with synchronized gate states and a start permit per frame.
       The gate engine runs ahead by the fixed crossing latency.
     - ``unit-gate`` (transitions against a model of the lists, within one core cycle),
       ``unit-sched`` (guard band and permit timing), and the top-level gate tests
       ``top-gate_queued`` and ``top-gate_idle_open``, which check every byte on the MII against
       the gate states.
   * - DR-9
     - With 8-beat 10G TX FIFOs, a common gate open with eight 10G ports and host load makes the
       last context wait longer than its slack, and its frame underruns.
     - critical
     - 16-beat TX FIFOs on 10G ports, start at two cells or the whole frame, read slots to the
       context closest to underrun with express first and the host last, paced to the editor.
     - ``top-all_ports_uniform`` and ``top-all_ports_hotspot`` read the underrun counters. The
       common gate open waits for the gate engine.
   * - DR-10
     - A list swap with its base time in the past needs 50 to 70 cycles per list, and many lists
       swapping together can finish after the boundary, so a long frame crosses a gate that the
       new list closes.
     - major
     - The change time is the first boundary at least a fixed lookahead from now. Guard bands
       and hold look across the change time into the admin list.
     - ``unit-gate`` (base time in the past, next boundary inside the lookahead, all 77 lists
       swapping together) and ``top-gate_swap_past`` and ``top-gate_swap_all``.
   * - DR-11
     - The new FCS of an edited frame computed over the shifter output lets an upset in the
       shifter leave as a frame with a valid FCS.
     - major
     - The new FCS is computed from the unshifted buffered bytes with the inserted bytes fed in
       at their position.
     - ``unit-egress`` (upset forced into the shift register during a tag insertion).
   * - DR-12
     - With every other port loaded, round-robin ingress and read arbitration take a 64-byte
       express frame to 410 to 440 ns.
     - minor
     - Express sources ahead of preemptable ones and the host last, in the ingress arbiter and in
       the read-slot arbiter.
     - ``top-latency`` (idle and with background load on every other line port). Host load waits
       for the host port adapter.
   * - R-1
     - A frame whose gate closes before it starts waits at the head of its TX FIFO without a
       permit, and nothing can pass it, so every other class of that MAC loses its window. A held
       preemptable remainder blocks the other preemptable classes the same way, for good if a
       list swap leaves its gate closed.
     - critical
     - A copy keeps its cells until the MAC reports it sent, flushed or dropped (R-8). A frame
       that waits for its permit when its window closes is withdrawn, and its copy returns to
       the head of its queue. An abandoned remainder returns to its queue with every frame behind
       it in the FIFO, newest first, and is sent again whole. The MAC merge sublayer does not
       raise the abandon yet.
     - ``top-release_withdraw`` (a class-6 frame misses its window with class-7 frames behind it
       on the express MAC, the class-7 frames leave in their own window, every frame once and in
       order, free cells and copies back to capacity), ``top-release_withdraw_load``,
       ``unit-egress`` (abandon in mid-frame with up to two frames behind it, each queue sending
       its frames whole and in order) and ``unit-bufmgr`` (copies returned to their queue head
       under random traffic). Not written: a list swap that keeps the class of a held remainder
       closed, which waits for the MAC merge sublayer.
   * - R-2
     - A recovered stream goes to ports 1 and 2. Sequence number 100 is admitted only to port 1,
       recovery records 100, and the copy of member B for port 2 is discarded later as a
       duplicate, so port 2 never sends 100.
     - critical
     - Recovery is kept per stream and egress port, a number is recorded only for the ports that
       admitted the frame, and a later member's frame supplies the ports that still lack it.
     - ``unit-frer`` (case FR-4). The top-level test (port 2 above its queue limit for member A's
       frame and below it for member B's frame) is not in the suite yet.
   * - R-3
     - A 64-byte frame with a VLAN tag and an R-TAG leaves with 54 bytes when both are removed (60
       with the VLAN tag alone), and the next receiver discards it.
     - major
     - An edited frame shorter than 64 bytes is padded with zero bytes before its FCS to 64
       bytes, the padding is covered by the new FCS, and wire time uses the padded length.
     - ``unit-egress`` (tag removal from a 64-byte frame). R-TAG removal at the top level waits
       for the FRER egress rules.
   * - R-4
     - Software steps the PTP clock back by one second. The gate engine still waits for the
       transition it computed from the old time, so class 7 stays closed for about one second.
     - major
     - A clock step realigns every gate control list from its base time, in the way R-9 sets
       out.
     - ``unit-gate`` (steps of +1 s and -1 s against the list model) and ``top-gate_step_1s``
       and ``top-gate_step_back_1s``.
   * - R-5
     - A port reset asserted in mid-traffic resets the core side of its crossing asynchronously.
       The shared ingress arbiter samples a valid or data bit that changes in mid-cycle and can
       corrupt another port's frame.
     - critical
     - Another domain's reset reaches a side only as a synchronous clear from a handshake. The
       clear blocks every output of the side in its first cycle, then clears the side's pointers.
       The pointer synchronizers are one stage longer than the clear path, and read data is zero
       while nothing is valid.
     - ``unit-common`` (resets at twelve phases of the other clock, every output checked against
       its own clock edges, with a synchronizer model that resolves late at random),
       ``top-reset_rx``, ``top-reset_tx`` and ``top-reset_core``.
   * - R-6
     - The scrubber reads a read count of 0 and corrects it, a copy then writes 1, and the
       scrubber writes back 0, so the cell is never freed. The same race restores an old queue
       tail.
     - major
     - Each table is scrubbed by its owner in its own pipeline under its hazard checks, and the
       write-back is cancelled when the entry was written in the meantime. Built for the stream
       table, the forwarding table and every protected RAM and register of the buffer manager.
     - ``top-safety_scrub_race`` races the scrubber against rewrites of stream and forwarding
       entries, and holds buffer manager scrubs on the cell about to be written, the link of the
       last written cell, the release count a release step has just read, the next copy
       descriptor and the queue being dequeued, under traffic, with every cell and copy back at
       the end. ``unit-bufmgr`` (``scrub race``) aims scrubs at every buffer manager table
       under random multicast traffic and requires a cancelled write-back on each.
   * - R-7
     - A 3 ns core reset pulse is missed by a 1G transmit domain that samples it through a plain
       synchronizer, or by a port whose clock is stopped. The pointers go out of step and the MAC
       replays a stale frame with a valid FCS.
     - critical
     - The reset sets a request that the far side captures with a reset synchronizer, then passes
       through a level synchronizer. The far side acknowledges once its pointers are clear, and
       both sides stay blocked until the request and the acknowledge have both fallen.
     - ``unit-common`` (reset pulses of 200 ps, the far clock stopped during the reset, a second
       reset during the release of the first, then traffic with no stale or lost entry).
   * - R-8
     - Cells are freed when they are read. The only cell of a 64-byte frame is freed by its read,
       the frame is then withdrawn, the cell goes to frame G, and the resent copy leaves the port
       of frame F with the bytes and valid FCS of G.
     - critical
     - Cells are released on the sent report of the MAC, on a flush or on a drop, never on a
       read, and the release walks the link list (rules RP-1 to RP-10 of the specification).
     - ``make model`` (``bufmgr_msg`` and ``bufmgr_pipe`` for the new release point, and
       ``make -C model variants``, in which each rule left out gives a counterexample), the
       ``unit-bufmgr`` and ``unit-egress`` cases of those counterexamples, and
       ``top-tx_reset_midframe`` (every copy of a port held in transmit reset released), and
       ``top-release_withdraw_load`` (withdrawals on two ports while other ports reuse the freed
       cells, every frame leaving with its own bytes, free cells and copies back to capacity).
   * - R-9
     - A clock step realigned at the next cycle boundary freezes the gates for up to a whole
       cycle. After a step of -30 µs, class 7 stays open about 900 µs past its close.
     - major
     - During realignment every gate is closed and hold is asserted. The engine walks to the
       entry that holds the new time (at most 256 entries) and resumes there, within the
       lookahead.
     - ``unit-gate`` (steps of +30 µs and -30 µs, a second -30 µs step after all lists swapped)
       and ``top-gate_step_30us`` and ``top-gate_step_back_30us``.
   * - R-10
     - The scrubber reads RAM words that were never written (copy descriptors above the
       never-used counter, unused free FIFO slots). Most random words decode as uncorrectable,
       so the fault island sees false faults after power-up.
     - major
     - The walk after reset writes every word of the buffer manager's RAMs (cell banks through
       their write slots, links, release counts, free FIFOs, frame and copy descriptors), the
       ingress record RAM, the stream tables and the forwarding tables with good check bits, and
       no frame or table access is taken until it ends. The editor input RAM, the fault-record
       FIFO and the transmit timestamp record are written before they are read and are not
       walked, so a scrubber that reads them must skip unwritten entries.
     - ``unit-bufmgr`` and ``unit-ingress`` (random RAM contents before reset, every word checked
       after the walk), ``top-random_init_walk`` (no corrected or uncorrectable event after the
       walk under traffic) and ``top-safety_scrub_pass`` (a whole pass over the stream, FDB and
       buffer manager tables from random initial state under traffic, with no corrected,
       uncorrectable or timing fault).
   * - R-11
     - 512 recovery instances cannot recover 512 streams when some of them are recovered on two
       ports.
     - major
     - 1,024 recovery instances with SECDED, and up to two recovery ports for each of 512
       streams.
     - ``unit-frer`` exercises instances on two ports per stream. The top-level test with 512
       recovered streams is not in the suite yet.
   * - N-1
     - A preemptable class-2 window of 3 us holds the line for its first 2 us (set-and-hold). A
       1,500-byte frame that fits when holds are not counted gets its permit, is abandoned at
       every close and stalls the class.
     - major
     - For a preemptable class with active preemption the usable time is the open time with hold
       released, less the hold lead and one fragment overhead per hold, and the scheduler picks
       it by the verify status.
     - ``unit-gate`` (walk results against the bench model), ``top-gate_too_long_hold`` (listed
       as a known issue).
   * - N-2
     - A 10 us cycle whose last entry holds until the cycle ends: joining entry intervals gives
       0.5 us and discards frames that fit the real 8 us window, and entries past the cycle
       time report a window that never runs.
     - major
     - The walk follows the executed cycle: entries clipped at the cycle time, the last executed
       entry extended to the end, a class never closed unbounded.
     - ``unit-gate``, ``top-gate_too_long_hold_past`` and ``top-gate_too_long_wrap`` (listed as
       known issues).
   * - N-3
     - A 1,200-byte stored frame leaves as 1,206 bytes with an inserted R-TAG. Compared by its
       stored length it passes, but its permit never fits, so the class stalls on that port.
     - major
     - Each copy is compared at its queue head by its egress length from the guard band's own
       length function, and the maximum SDU is converted to the same basis.
     - ``unit-sched`` (verdicts against the bench model), ``top-gate_too_long_rtag`` (listed as
       a known issue).
   * - N-4
     - A swap makes 2,000 queued copies too long. They are discarded at about one per two
       cycles, and an increment register sized for the line rate overflows and loses counts.
     - major
     - Each increment register is as wide as the most its source can give in a visit interval,
       and an assertion checks that none overflows.
     - ``unit-counter`` (2,500 drops at one per two cycles on the statistics and transmit
       counters), ``top-gate_too_long_mass`` (listed as a known issue).
   * - N-5
     - A long frame reaches its queue head just before a swap that lengthens its window. Judged
       by the old list it is discarded, and with FRER the other member's copy is then
       eliminated, so the number is lost.
     - minor
     - While a swap is pending only a copy too long for both lists is discarded, and from the
       change time the new list alone decides.
     - ``unit-sched``, ``top-gate_too_long_fits_new``.
   * - N-6
     - A counter word with bad parity is reported, then written back with its increment and
       fresh parity, and later reads return a wrong count as good. A flip in an increment
       register is never seen.
     - minor
     - A bad word is written back poisoned and a table read answers with an error until software
       writes the counter. Increment registers carry parity that is checked at the visit.
     - ``unit-counter`` (planted word, increment and poison upsets: one report each, an error on
       read, cleared by a write).

Code review of the landed units
-------------------------------

A code review of the landed gates, policing, FRER, safety unit and host port, with one run of the
whole suite, gave the rows below. Rows C-1 to C-5 are defects or test faults seen in the suite,
C-6 to C-17 are findings from reading the design and its tests. Rows C-18 to C-20 give the causes
of C-6 to C-8. Rows C-32 and C-33 come from runs of the closed-gate proof, C-34 to C-44 from the
MAC merge integration, the closed-gate check at the MII, the scheduler bench at more seeds, the
gate unit and the fault campaign matched by index, C-45 to C-49 from preemption at the top level,
C-50 to C-59 from the wire formats of the port MACs against the MAC Merge sublayer clause and the
XGMII receive rules and from the transmit, statistics and table tests, C-60 to C-67 from the
closed-gate check with preemption active, the gate lead and the formal build, C-68 to C-71
from the window rule at each phase of the open, the gate fault bound, the replicated
uncorrectable frame and the start of the formal build, C-72 from the abandon of a
preemptable frame before its start, C-73 from the one miss of the fault campaign, C-74 from a
short preemptable frame taken whole behind another frame or before preemption becomes active,
C-75 from the egress tags of express frames that pass a preemptable frame after preemption
stops, C-76 and C-77 from the transmit count of a frame abandoned before its start and from an
abandon that reaches the transmit MAC while a core reset clears its crossings, C-78 from verify
and respond mPackets sent ahead of permitted frames, and C-79 from the synthesis of the safety
unit's holding queues.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - C-1
     - A host frame whose ``tvalid`` is high in the first cycle after a core reset is dropped up
       to its ``tlast``, although it started after the reset.
     - major
     - The host ingress adapter drops after a reset only a frame that was offered, with
       ``tvalid`` held high, when the reset came (interface specification, host port reset).
     - ``unit-host`` (frames started during a reset and in the first cycle after it arrive whole,
       drops counted against frames offered across a reset).
   * - C-2
     - ``top-psfp_ipv`` ended 21 µs after its last frame, while six broadcasts of up to 1,522
       bytes were still queued on each 1G port, and reported a frame as never sent.
     - minor (test)
     - The test waits for the model's pending frames to drain, up to 100 µs.
     - ``top-psfp_ipv``.
   * - C-3
     - ``top-frer_latent`` needed 3 ms of simulated time and never ended inside its limit.
     - minor (test)
     - The PTP clock runs at 100 ns a core cycle through its increment register, so the
       recovery timers and the latent-error period of 1 ms pass in 18.75 µs each.
     - ``top-frer_latent``.
   * - C-4
     - The clock-step and queued gate tests never ended inside their limit, so no byte on the MII
       was checked against the gates around a step.
     - major (test)
     - Gate cycles of 4 to 5 µs from bases just past the lookahead, gates sampled against the
       schedule every 8 cycles, all gates closed while the lists realign, and a guard band sweep
       that must straddle the close at 10G and 1G.
     - ``top-gate_queued``, ``top-gate_idle_open``, ``top-gate_swap_past``,
       ``top-gate_swap_all`` and the four ``top-gate_step`` tests.
   * - C-5
     - ``top-timestamp_sweep`` accepted a spread of 8 ns and never compared a timestamp with the
       SFD time, while egress timestamps led it by 25 to 33 ns. The lane term was subtracted with
       the wrong sign.
     - major
     - The SFD time and the offset are defined in the interface specification from the port
       pipeline, the crossing and the lane, and the lane term is added back. The test holds every
       egress record and every ingress time on the host sideband to 4 ns of the SFD time.
     - ``top-timestamp_sweep`` (300 frames, 6 phase settings) and ``unit-csr``. The 10,000-frame
       run (``make measure-timestamps``) has not been run.
   * - C-6
     - ``top-host_directed``: port 2 sends a 145-byte frame with a good FCS that the testbench
       never sent.
     - critical
     - A testbench fault, see C-18 and C-19.
     - ``top-host_directed``.
   * - C-7
     - ``top-host_backpressure``: 40 line frames delivered where 34 were expected while the host
       held ``tready`` low.
     - major
     - A test fault, see C-19.
     - ``top-host_backpressure``.
   * - C-8
     - ``top-host_reset``: a frame expected after a core reset in mid-traffic never leaves.
     - critical
     - A test fault, see C-20.
     - ``top-host_reset``.
   * - C-9
     - Egress timestamp requests are matched to SFD events in order per TX FIFO, so a flush shifts
       every later record onto the wrong frame.
     - major
     - Not built: each request and event is to carry a tag, as the ingress capture does.
     - Not written yet.
   * - C-10
     - ``top-reset_pulses`` forwards a frame received during a core reset after the walk at
       seeds 2, 4 and 5.
     - critical
     - Found and fixed, see C-21. Cutting every frame whose delimiter falls within ten receive
       cycles after the crossing reopens was tried first and taken back, because it also cut a
       frame that started after the reset (``top-first_access``).
     - See C-21.
   * - C-11
     - Receive reset counts miss a complete frame that is still in the crossing less than three
       core cycles after it entered.
     - minor
     - Fixed, see C-22.
     - See C-22.
   * - C-12
     - The isolation policy registers of policing and the 256 blocked-due-to-oversize bits are
       plain flip-flops, so an upset there is neither corrected nor reported.
     - major
     - Fixed as C-27.
     - See C-27.
   * - C-13
     - The scrubber walks only the stream hash ways and the forwarding table, so upsets in the
       buffer manager, gate, policing and FRER tables wait for traffic to read them, and the
       release-count and queue-pointer race of R-6 is never exercised.
     - major
     - The owner ports are built as C-28. The scrubber and the buffer manager owner are not
       changed yet.
     - See C-28.
   * - C-14
     - The residence-time monitor takes a frame's ingress timestamp, which has no valid flag, so a
       frame whose capture was lost reports a wrong residence time.
     - minor
     - Not built.
     - Not written yet.
   * - C-15
     - Link-word reads whose data the buffer manager discards do not report a check-bit error,
       which leaves most of the misses of the upset campaign; the gate list RAMs have no fault
       source in the campaign.
     - major
     - Not built.
     - ``top-fault_campaign`` (listed as a known issue).
   * - C-16
     - Drops after the ingress arbiter (VLAN filter, admission, recovery, fail-safe) are counted
       only as received frames, and the model has no R-TAG rule, so the egress R-TAG bytes are not
       checked at the top level.
     - minor
     - The model has the R-TAG rule and per-stream sequence generation. The statistics counters
       are not changed yet.
     - ``tsn_model_test`` and ``tsn_frer_test`` (model unit tests). The top-level R-TAG checks and
       the drop counters are not written yet.
   * - C-17
     - The scheduler had an external shaper input that the top level tied to ones and that was
       only ANDed with its own shapers.
     - minor
     - The input is removed.
     - ``unit-sched`` and ``unit-egress`` (shapers against the model), ``top-latency``.
   * - C-18
     - The host stream source of the top-level testbench drove the first beat of a frame in the
       time step of a core clock edge and counted it as taken at that edge, while the design
       sampled ``host_rx_tvalid`` low there. The design took the second beat as the first, so the
       frame lost its first 32 bytes and left with a good FCS over the rest. In
       ``top-host_directed`` the 1,800 ns between frames is exactly 960 core cycles.
     - major (test)
     - The source starts a frame only on a clock edge it has waited for. The host ingress adapter
       was not at fault.
     - ``top-host_directed``, in which every frame after the first is started on a clock edge,
       and the stream case of the BFM bench ``tb_bfm``, which no make target runs.
   * - C-19
     - ``top-host_backpressure`` counted every frame that ports 1 and 9 sent while the host held
       ``tready`` low. Six of the 40 were learning broadcasts still queued on the 1G port 9 from
       before the hold. No frame was sent twice. ``top-host_directed`` counted its frames on the
       1G ports in the same way.
     - minor (test)
     - Both tests let the learning broadcasts leave first. ``top-host_backpressure`` counts the
       frames of ports 2 and 8 by their model identity, and a frame sent twice fails in the
       scoreboard.
     - ``top-host_backpressure`` and ``top-host_directed``.
   * - C-20
     - ``top-host_reset`` never stopped its host sender, because Verilator hands a local variable
       that a forked process only reads to that process as a copy. The host port kept taking
       frames until the cycle watchdog, and the frame still expected was the one in flight.
     - major (test)
     - The stop flag and the sender count are testbench variables, two processes that send host
       frames take turns, and a host frame first offered during the reset is expected whole. The
       test checks the count of frames discarded after the reset (counter 3).
     - ``top-host_reset``, and ``unit-host`` for a frame whose ``tvalid`` rose half a cycle
       before the reset.
   * - C-21
     - ``top-reset_pulses`` forwarded frames that were on a 1G line when a 3 ns core reset came
       (seed 5: port 11, 284 bytes, SFD 551 ns before the reset). The receive MAC dropped only
       the cells offered while its crossing was blocked and kept a frame whose first cell was
       complete only after the crossing opened again, which at 1G is up to 1 µs after its start.
     - critical
     - The receive MAC cuts whole every frame whose SFD event falls within its hold of the core
       reset, or that is open at the MAC when the hold starts. The interface specification gives
       the rule at the MII, and the scoreboard judges a frame by its SFD instead of its preamble,
       with a window after the release in which a frame may be cut or received. Seed 2 then
       stopped at an assertion of the copy lists, because a 1G frame cut by the core reset left
       its abort word only after the transmit crossing had opened again and was reported. The
       transmit MAC no longer reports a frame that was in progress when a crossing block began.
     - ``unit-mac`` (a 3 ns core reset inside a frame on each port, fails without the change),
       ``unit-common`` (timing of the hold), ``top-reset_pulses`` at seeds 1 to 6,
       ``top-first_access``.
   * - C-22
     - Receive reset counts missed cells written into the crossing and frames started less than
       three core cycles before the reset, because the write side's own reset cleared the
       pointer and the open flags before the core had seen them.
     - minor
     - The write side keeps tallies of its writes and of its frame starts and ends that its own
       reset does not clear, and the core takes the counts from them three cycles after its side
       of the crossing is blocked.
     - ``unit-common`` (the flush count is checked exactly at every reset phase, fails against
       the old count), ``top-rx_reset_count`` (reset phase swept over a core period).
   * - C-23
     - ``fault[UnitPort]`` was tied to zero, so a link loss with queued copies and an upset in a
       receive crossing never reached the island.
     - major
     - The port fault source raises a stream fault for a link loss while a class queue of the
       port holds a copy and an uncorrectable fault when a receive crossing shows more entries
       than its depth, both with the port number as index. Transmit crossings are not checked,
       and MAC merge assembly errors are not reported yet.
     - ``top-port_fault`` (class line, acknowledge and record of a link loss, no event for an
       idle port). The crossing check has no test, because no fault source reaches the crossing
       pointers.
   * - C-24
     - The scrubber served two owners with one table each. The buffer manager's RAMs, of which
       the cell banks alone have 8,192 rows, were never scrubbed, and ``unscrubbed`` named ten
       tables without following what was connected.
     - major
     - One request port per scrub owner in the order of ``scrub_owner_e``, each owner walked
       table by table through ``table_sel`` with its own entry counts, and one ``unscrubbed``
       bit per owner. The interval runs from request to request and is 8 after reset, so a full
       pass is at least 590,656 cycles.
     - ``top-safety_scrub_pass`` (``unscrubbed`` after reset, a whole pass at an interval of 1
       in 236,165 cycles, within 2^20).
   * - C-25
     - A scrub write-back of a buffer manager word could put back an older release count, link,
       copy pointer or queue state written between the scrub read and the write-back.
     - major
     - Every buffer manager table is scrubbed in the buffer manager's own pipeline in an idle
       slot of the RAM's ports, and the write-back is dropped when the datapath wrote the word
       since the scrub read.
     - ``unit-bufmgr`` (``scrub correct``: single errors written back corrected and double errors
       left and reported again, ``scrub race``: a cancelled write-back on every table under
       multicast traffic, caught by the scoreboard when the cancel is removed) and
       ``top-safety_scrub_race`` (1,159 release-count and 730 queue-state write-backs cancelled
       under traffic at seed 1).
   * - C-26
     - A link word of a last cell, a next pointer of the last copy on a queue and an empty
       queue's tail were read without reporting their check-bit errors, which gave most misses
       of the upset campaign.
     - major
     - Every read reports the errors it finds, whether its data is used or not. The post-reset
       walk gives every word good check bits, so no false error follows.
     - ``top-fault_campaign`` (seed 1: 221 used upsets, none missed).
   * - C-27
     - An upset in the isolation policy (enable mask, thresholds, window) silently changes which
       ports can be isolated and when, and an upset in a blocked state blocks a filter or
       releases it. Neither is seen by the island.
     - major
     - The policy is one SECDED codeword decoded and repaired in every cycle, and the blocked
       states are three copies voted in every cycle. Both report through the fault events of
       the policing unit, and the table writes inject errors into them.
     - ``unit-psfp`` (a single error in the policy is corrected and reported once and the
       corrected policy isolates a port, a double error answers reads with an error and is
       reported once, upsets of two blocked states are outvoted and reported once each).
   * - C-28
     - Only the stream hash ways and the FDB take scrub requests, so the gate lists, policing,
       FRER, stream CAM, VLAN and group tables, configuration registers and arbiter records are
       checked only when traffic reads them, and an upset in a word that is rarely read stays
       there.
     - major
     - Every one of these owners has a scrub port that reads, corrects and writes back in its
       own pipeline under its hazard checks and cancels the write-back when the entry was written
       in between. The editor input RAM scrubs only entries that hold a waiting cell. The
       ports are not connected at the top level yet.
     - ``unit-gate``, ``unit-frer``, ``unit-psfp``, ``unit-csr``, ``unit-ingress`` (stream CAM
       and arbiter records) and ``unit-fwd``: a clean pass reports nothing, a planted single
       error is written back and reported once, a double error is reported, and a table write
       or frame in the window cancels the write-back. ``unit-egress`` scrubs the editor input
       RAM under traffic and checks that a free entry is not read. Planted errors in waiting
       editor cells are not tested.
   * - C-29
     - A frame dropped after the ingress arbiter by the VLAN ingress filter, admission, recovery
       or fail-safe showed only as received in the statistics, so the drops of a port could not
       be read by reason (C-16).
     - minor
     - Statistics kinds 9 to 12 count these drops against the ingress port. Forwarding reports
       VLAN filter and fail-safe drops by port, the buffer manager its admission drops, and the
       recovery drop is taken from the enqueue descriptor.
     - ``top-safety_stats`` (each kind made on two ports, the four kinds of every line port
       compared with the model).
   * - C-30
     - Requests were matched to SFD events in write order per TX FIFO, and a flush marker or a
       transmit reset emptied the queue (C-9). A frame that leaves its FIFO without an SFD event
       while its request stays queued (a withdrawal, an abandoned preempted remainder), or a frame
       ahead of a marker that starts after the marker has emptied the queue, moves every later
       record of the FIFO onto another frame. Found by reasoning, not seen in a test.
     - major
     - The record side numbers the frames of each TX FIFO and puts the number on the first beat.
       The MAC returns it with the SFD event, and the request is kept under that tag.
     - ``top-ts_flush_tagged`` (a link loss on port 2 and a transmit reset on port 9 with
       requested frames queued, then more requests; every record is held against the frame whose
       SFD time it carries), ``unit-mac`` (every SFD event returns the tag of its first beat).
       ``top-ts_flush_tagged`` was not run on the old matching.
   * - C-31
     - A frame whose ingress capture was lost had no timestamp, but the residence monitor took
       the time left in the oldest capture slot of its port as the frame's own, which gave a
       wrong residence and could raise a false timing fault (C-14).
     - minor
     - The frame record carries the valid flag of the ingress timestamp, and the monitor skips
       copies without one.
     - ``top-safety_residence`` (the SFD events are forced off the time unit while one of three
       frames arrives, and only the other two cross the 1 ns threshold).
   * - C-32
     - A permit on one MAC of a port counts only the frames whose start has been reported. On a
       10G port without preemption a 982-byte express frame is permitted, and one cycle later a
       1,424-byte preemptable frame with 2,087 bytes of open time. If the express frame starts
       first, the preemptable frame ends about 350 byte times after its gate closes.
     - major
     - The permit unit counts the other MAC's permitted but unreported frame in the latest start
       of each permit, and the express MAC wins when both could be permitted in one cycle.
     - ``top-gate_other_mac_permit`` (six pairs around a close on a 10G port without preemption,
       checked at the MII by the testbench's own gate model). It was not run on the unfixed
       design.
   * - C-33
     - Software clears ``preempt_enable`` while an express frame holds a permit that counted a
       preemptable frame in progress as one 148-byte fragment. The express frame then waits for
       the whole preemptable frame and can end after its gate closes.
     - minor
     - Any change of ``preempt_active`` restarts the settling check of the permit unit and blocks
       permits in that cycle, and the 148-byte limit applies only to preemptable frames started
       after preemption has been active for 8 cycles. The MAC side of the rule (no preemptable
       start for 32 core cycles after preemption stops) is not built, so the software rule of
       the MAC merge configuration still applies.
     - ``formal-gate-port0`` to ``formal-gate-port2`` prove the rule for every permit with
       ``preempt_active`` free in every cycle. They take the fragment limit as a promise of the
       MAC, so the MAC side is not covered.
   * - C-34
     - The MAC merge counter check of ``unit-mac`` declared its event vector with an initializer
       inside an ``always`` block, which runs once, so the check saw one random value in every
       cycle and every counter comparison failed (test fault).
     - minor
     - The vector is declared ``automatic``.
     - ``unit-mac`` (counter events against the decoders of the testbench).
   * - C-35
     - The transmit packer of the MAC merge took every word through two run stages, so an
       express frame left two transmit cycles later than through the express-only path and the
       64-byte latency rose from 250.7 to 263.5 ns.
     - minor
     - A whole express or unfragmented frame bypasses the run stages while they are empty, and a
       word waits while the output is stalled, so the stream stays gapless.
     - ``top-latency`` (250.7 ns idle again), ``unit-mac`` (transmit gap 12.000 bytes on
       average).
   * - C-36
     - After a core reset a frame whose last word had left the transmit MAC could still be held
       by the MAC merge sublayer for up to 20 words, longer than the testbench allowed, and the
       specification gave no bound at the MII.
     - minor
     - The specification states the bound of 20 words behind the transmit MAC, and the reset
       tests and ``top-first_access`` judge stale frames by it.
     - ``top-reset_pulses``, ``top-reset_core``, ``top-host_reset``, ``top-first_access``.
   * - C-37
     - The transmit MAC did not check the synchronized gate of a frame's class at its start, so a
       permit granted in the last cycles before a clock step could start a frame while the lists
       realign.
     - major
     - The permit carries its class. A frame whose class gate the MAC sees closed at the start is
       withdrawn unstarted like one that missed its window.
     - ``unit-mac`` (each FIFO of both ports, permit granted and gate closed before the start).
       The start check met the MII too early for a step until C-66.
   * - C-38
     - A shaper kept counting a frame on the wire after it was disabled or moved to another class,
       so the new class was charged the send slope (``unit-sched`` seed 2: credit 17.9 where the
       high credit of 500 was expected).
     - major
     - The shaper clears its frame on the wire when it is disabled or its class changes.
     - ``unit-sched`` at seeds 1, 2 and 3 (a fixed case of the bench catches it at every seed).
   * - C-39
     - Two gate lists reading words with single-bit errors in one cycle reported only the lower
       list, and an error in the first cycle of a comparator disagreement was dropped.
     - major
     - A pending flag per list holds each error until it is reported, a disagreement first.
       Many lists in error at once are reported within 64 cycles as C-69 gives.
     - ``unit-gate`` (errors planted in two lists of one cycle and in a disagreement cycle).
   * - C-40
     - A copy longer than every usable window of its class never got a permit and held its queue,
       and with it every copy behind it.
     - major
     - The usable time of each class is found by a walk of each committed list, the configured
       maximum SDU is checked, and a copy that would fail the permit test at the start of the
       longest usable window is discarded at the queue head and counted as a transmission
       overrun.
     - ``unit-gate`` (walk results against the bench model), ``unit-sched`` (3,461 of 7,216
       copies discarded, no verdict apart from the model), ``top-gate_too_long_*`` (written from
       the specification; see the known issues for their state).
   * - C-41
     - A frame permitted at the open of its window starts 55 to 61 ns after the open at the MII,
       which the permit margin does not cover, so a frame that just fits ends after the close
       (10G port 1, class 7: a 1,188-byte frame in a 1,000 ns window ended 12.4 ns late).
     - major
     - Fixed as C-65 gives.
     - ``top-gate_too_long_wrap``, ``top-gate_too_long_edge``.
   * - C-42
     - With preemption active, an express frame started 145 ns after the scheduled open of its
       window, more than one fragment boundary (118.4 ns at 10G), after a preempted frame.
     - major
     - Hold fell when the express gate opened, about 40 ns before the express frame's permit
       reached the MAC merge sublayer, so the preemptable frame resumed for another fragment
       ahead of it. Hold now lasts until the waiting express frame has started. Held that long,
       hold started too early for the line to be idle no longer than the hold lead (141.6 to
       151.2 ns against 128 ns), so the lead is counted back from the express frame's first byte
       by a fixed express lag (30 bytes at 10G, 4 at 1G).
     - ``top-preempt_window_open`` (seed 1, all 8 express frames at the open after a preemption), ``unit-sched`` (hold rise). With this change ``top-preempt_counters`` counts more holds than one a cycle and is listed as a known issue.
   * - C-43
     - The buffer manager reports a RAM error with the number of the RAM, not the word, and the
       VLAN table, the group table and the ingress arbiter records report indexes that the
       specification does not give, so the fault campaign cannot match those records to their
       upsets.
     - major
     - The buffer manager registers each RAM error with the address of the read and reports the
       cell, copy, FIFO position, queue or port, and the ingress arbiter reports the frame record
       address. The VLAN and group table indexes (0x4000 + VID, 0x8000 + group) are now given in
       the table of fault indexes (Safety interface), together with those of the counter RAMs.
     - ``unit-bufmgr`` and ``unit-ingress`` (index of each planted error), ``top-fault_campaign``
       (upsets matched by unit and index, 99.90% of 1,000 upsets handled, one miss).
   * - C-44
     - The counter RAMs of the statistics, the receive counters and the transmit counters read
       every word in the first visit pass after reset before writing it, so 234 reads in
       ``top-fault_campaign`` returned words not written since reset. The values were discarded,
       but a read before the first write breaks the rule of the post-reset walk.
     - minor
     - The first pass reads no word and writes every word from zero.
     - ``top-fault_campaign`` (counts the reads of unwritten words in every RAM, none),
       ``unit-counter``.
   * - C-45
     - The XGMII monitor of the top-level tests took every gap of up to 15 bytes as back to back
       and failed a run whose gaps summed to more than 3 bytes over 12 bytes a gap. A continuation
       mPacket can start one word after the earliest point because the packer holds its preamble
       for the first run, so a test with preemption active could fail without any gap shorter than
       the deficit idle count allows (``top-preempt_load``, ``top-all_ports_mixed``).
     - minor
     - The monitor keeps the deficit idle count of the transmitter and fails a gap that would take
       it past 3 bytes. A longer gap pays the deficit back and leaves no credit.
     - ``top-preempt_load``, ``top-all_ports_mixed`` (both pass at seed 1 with preemption
       active).
   * - C-46
     - After preemption stopped, the MAC merge stopped preempting a frame that had started with
       SMD-S, started preemptable frames at once and let a ready preemptable frame go ahead of an
       express frame that held its permit, so an express frame permitted under the fragment limit
       could wait for a whole preemptable frame.
     - major
     - A frame started with SMD-S is still cut for express frames and hold, a frame taken while
       preemption was active leaves with SMD-S, no preemptable frame is taken for 32 core cycles
       after the stop, and none is taken while the express FIFO holds a permit and preemption is
       not active.
     - ``unit-mac`` (one case for each rule on both ports, each failing without its rule).
   * - C-47
     - The abandon test offered class-6 frames of 1,025 to 1,100 bytes on its two 10G ports with
       active preemption. The window rule discards a preemptable copy over 1,004 bytes in a
       1,000 ns window at the reset hold lead and permit margin, so the first four class-6 copies
       of port 2 and the last three of port 1 are too long, and the reference model, which
       expected every frame, took each later class-6 frame of port 2 as overtaking the first four.
       With every frame at or below 1,000 bytes and no other change, the test delivered every
       frame in order with every cell back, but abandoned nothing, because one frame per window
       ends before the hold ahead of the class-7 window.
     - minor
     - The test sends class-6 frames in pairs of a long frame (760 or 740 bytes) and a short one
       of growing length (220 to 510 bytes), so that the second frame of a window is held and
       abandoned at the close. The scheduler was not changed.
     - ``top-release_abandon`` (seeds 1 to 3).
   * - C-48
     - In the cycle after a MAC reports an abandon, the dequeue selection still acts on the state
       of the cycle before, so it can dequeue for that MAC while the copy list already returns the
       abandoned copy. If the abandoned class is eligible again then (its gate open or opening
       soon) and the buffer manager serves the dequeue first, the copy behind the abandoned one
       is taken and later returned ahead of it.
     - major
     - Fixed. The dequeue selection masks the requests of every context in recovery with the
       recovery flag ahead of the round robin, so no dequeue is granted for the MAC from the first
       cycle of its recovery. Assertions check that no dequeue is loaded for a context in
       recovery and that a dequeue and a return never wait for the same queue outside a flush. A
       withdrawal was checked by reasoning and in the bench. Its queue is masked from the cycle
       after the withdraw pulse until the return is accepted, and the MAC is blocked by its
       waiting frame before that, so it has no such cycle. A flush at link loss releases every
       copy of the port, so the order of a return there does not reach the wire.
     - ``unit-sched`` (seeds 1 to 3): an abandon report with the class gate reopening in the same
       cycle and a second copy of that class queued, against a queue model that serves the
       dequeue ahead of the return. Without the mask the bench returns copy 2 ahead of copy 1. A
       withdrawal under the same timing is checked too. No top-level test reaches the cycle,
       because it needs the class to become eligible exactly in the cycle of the report.
   * - C-49
     - A receive reset with a preemptable frame in assembly discards the frame, and the receiver
       raises no assembly error pulse because it is itself in reset. The specification has the
       core count this assembly error, but the counter block counts only the pulses of the port,
       so the assembly error counter of table port 13 misses it.
     - minor
     - Fixed. The receiver marks each start and end of an assembly in two toggles that only a
       core reset clears. The port (``tsn_mm_rx_reset``) reads them four core cycles after its
       receive crossing reports the reset and counts a frame still open as one assembly error.
     - ``unit-mac`` (MM-13 on both ports: one assembly error, an SMD error for each of the two
       continuations and the next frame reassembled, against the counter events of the port).
   * - C-50
     - A continuation mPacket left both port kinds with seven preamble octets ahead of SMD-C and
       the fragment count after it, nine octets before its data, so a partner with a standard MAC
       merge read the preamble octet in the SMD position and dropped every continuation. The 10G
       decoder took the SMD from lane 7 only, so it read the fragment count of a standard
       continuation as an SMD-S code and no preempted frame of such a partner was received.
     - critical
     - The packer puts SMD-C and the fragment count into the preamble word of a continuation, so
       it has six preamble octets. The 10G decoder reads an SMD-C in the seventh octet as a
       continuation and hands on the fragment count as its first byte, as the 1G decoder does.
     - ``top-preempt_wire_format``, ``unit-mac`` (every continuation on both ports compared octet
       by octet with the standard form, and the receive cases sent in the standard form on both
       ports).
   * - C-51
     - The 10G decoder looked for a start only while no frame was open. A start in lane 4 of the
       word that ended a frame aligned to lane 0, after its terminate or after data with no
       terminate, was not seen, and that frame was lost uncounted.
     - major
     - A start in lane 4 is taken while a frame aligned to lane 0 is open, because the start
       character ends that frame in the same word.
     - ``top-xgmii_rx_lane4``, ``unit-mac`` (10G starts in lane 4 behind a terminate in lanes 0 to
       3 and behind 200 to 207 bytes with no terminate, and starts behind frames of either
       alignment).
   * - C-52
     - A 10G frame that ended in the lane of its first byte, by a control character or a
       terminate there, left the decoder without a word, so it was dropped and counted nowhere.
     - minor
     - Such a frame leaves the decoder as one byte with an error, so it is counted as a receive
       error.
     - ``top-xgmii_rx_first_control``, ``unit-mac`` (0x9C and a terminate in place of data byte 0,
       start in lane 0 and in lane 4).
   * - C-53
     - A link loss while one context of a port reads the cells of a flushed copy as discards. The
       flush marker of another context goes out in the cycle in which a discarded cell returns,
       and the returned cell overwrites the marker in the editor record register. The editor
       then writes a first beat for the flushed copy, whose cells were all read as discards, and
       the copy list releases that copy without a report. The MAC's report for the stray frame is
       left over, every later report of the FIFO is matched with the copy after its own, and the
       marker of the other context is lost.
     - critical
     - A flush marker is sent only in a cycle in which no cell read returns. Assertions check
       that every editor record of a frame comes from a data read, that every first beat
       written belongs to a held copy whose cells went to the editor, and the scheduler no longer
       takes the start of a flush marker for the first beat of a frame.
     - ``unit-egress`` (two ports lose their link 0 to 23 cycles apart, every context gets its
       marker), ``top-link_loss_reports``.
   * - C-54
     - At a flush the transmit MAC drops the offer of a first word that the MAC merge has not
       taken, and the assertion that every offer stays until it is taken fires. Keeping the offer
       would start a frame read before the link loss after its marker.
     - minor
     - The MAC still takes the offer back. The assertion states the rule that the MAC merge
       relies on: the words of a started frame stay offered until they are taken, and a first
       word is taken back only at a flush or a closed gate.
     - ``top-link_loss_reports``, ``unit-mac``.
   * - C-55
     - A 1G port whose MAC merge has taken the first word of a frame, with its preamble waiting
       for the inter-packet gap, when a core reset clears the transmit MAC or a flush ends the
       frame. The frame starts on the MII after the clear and ends with an error, up to nine
       transmit clock edges after the reset.
     - major
     - The MAC merge drops a frame whose error end reaches it before the encoder has taken its
       preamble, including a preemptable frame whose error end is already in the look-ahead
       buffer, and the transmit MAC takes the frame's tag out of its queue.
     - ``top-core_reset_tx_idle``.
   * - C-56
     - A link loss 8 to 88 bytes into a 10G frame, with two frames behind it in the FIFO. The
       flush cuts the frame while its first beat is still being sent, the discard state stops at
       the start bit of that beat and returns to idle, and the flush then discards the beat as the
       start of another frame. The MAC reports the frame aborted and then discarded, so one report
       of the FIFO is left over and every later report is matched with the copy after its own. A
       withdrawn frame that is matched with a wrong report then leaves twice.
     - critical
     - A cut in the first beat (flush, underrun or abandon) pops that beat with the cut.
     - ``top-link_loss_reports``.
   * - C-57
     - A 1G port stopped for good at a two-cell frame that an inserted VLAN tag or R-TAG took past
       eight beats (253 to 256 bytes with a tag, 251 to 256 with an R-TAG, 247 to 256 with both).
       Its 8-beat TX FIFO started a frame at 7 beats, and the read arbiter reserved all 5 remaining
       beats for the last cell, which found only 4 free after the first cell.
     - critical
     - The start threshold of a TX FIFO is computed from its depth (``tx_start_beats``) for the MAC
       and the scheduler, so that it is written before any cell read can wait for room, with bytes
       added or removed. It is 8 beats at a depth of 16 and 4 beats at a depth of 8.
     - ``top-gig_tag_insert``, ``unit-egress`` (a VLAN tag, an R-TAG and both inserted on the 1G
       ports at 118 to 130, 244 to 258, 372 to 386, 1,512 and 1,522 bytes, every copy out).
   * - C-58
     - Statistics kinds 2 and 3 counted a copy when the scheduler selected it for a MAC, so a copy
       withdrawn at a gate close counted at every selection and an aborted copy counted as well
       (11 frames for 8 on the wire in eight cycles of a 1,000 ns window).
     - major
     - ``tsn_egress_sent`` keeps the length of every frame whose first beat was written to a TX
       FIFO, in the order of the reports, and counts it at its ``ReportSent``. The host port
       counts a frame at its last beat without an error. The shapers keep the selection event.
     - ``top-stats_sent_withdrawn``, ``unit-egress`` (sent events against the reports of the MAC
       model, with withdrawals, abandons, link losses and transmit resets), ``unit-counter`` (two
       frames a cycle on a port).
   * - C-59
     - A write of a meter configuration with an injected double error was answered with an error,
       although the entry was stored, because the answer came from the check of the word read
       back for the restart of the meter.
     - minor
     - A write of a meter's configuration or state is answered without an error. Reads keep the
       check.
     - ``unit-psfp`` (meter writes with a double and a single error injected, then read back).
   * - C-60
     - The permit unit set a MAC's remaining time to the frame's own wire time at its start event,
       which comes when the MAC merge sublayer takes the first word. A preemptable frame taken
       while an express frame is on the wire, or behind the end of the previous preemptable
       frame, starts later, and under active preemption it also waits for its look-ahead buffer.
       On a 1G port an 895-byte class-0 frame was taken about 700 ns before its first byte
       reached the GMII, and the next class-0 frame, permitted on the short estimate, ended 67 ns
       after the class-0 close, neither held nor abandoned.
     - major
     - The unit keeps a line time of every started frame. A preemptable frame's remaining time is
       its wire time after the larger of the line time and the look-ahead fill (96 bytes at 10G,
       16 at 1G), and the latest start of the preemptable MAC is at least the fill under active
       preemption. The closed-gate rule of the proofs models the line and the fill.
     - ``top-preempt_gate_close_gig``, ``top-preempt_gate_close_10g``, ``formal-gate-port0`` to
       ``formal-gate-port2``.
   * - C-61
     - An express frame is taken when the MAC merge sublayer has passed on the mPacket or frame
       ahead of it, which is then still in the packer and encoder. Its remaining time left out
       that tail, so the permit of the next frame could count it as ending early.
     - major
     - An express frame's remaining time adds the line time, at most 80 bytes.
     - ``top-preempt_gate_close_gig``, ``top-preempt_gate_close_10g`` (start event to MII delays
       in the result line), ``formal-gate-port0`` to ``formal-gate-port2``.
   * - C-62
     - The remaining time of a preemptable frame kept falling while hold stopped it, so a frame
       held ahead of an express window or by a set-and-hold list ended later than counted.
     - major
     - The preemptable remaining time and the line time stand still while hold is asserted for
       the gate engine or an express window, and for 32 core cycles after its release.
     - None fails without it. ``top-preempt_window_open`` and ``top-preempt_counters`` run with
       it.
   * - C-63
     - A preemptable frame taken by the MAC merge sublayer under active preemption but held or
       queued behind express frames when its gate closes was started after the close, because
       only a remainder between mPackets was abandoned.
     - major
     - Such a frame is abandoned without an errored final fragment and is not counted as an
       abandoned remainder. The MAC merge keeps the end word of a frame in the transmit MAC until
       the frame has started, so that the abandon still reaches it.
     - ``top-preempt_gate_close_gig``, ``top-preempt_gate_close_10g``.
   * - C-64
     - Hold was asserted from every express permit to its start event while preemption was
       active, not only for the express frame waiting at the open of an express window, so the
       hold count of table port 13 grew by one for every express frame permitted while hold was
       low (99 against 35 on 10G port 0 and 19 against 7 on 1G port 8 in
       ``top-preempt_counters``). The hold counter counts every rise of the hold request, as
       aMACMergeHoldCount of IEEE 802.3 does, so the count followed the signal and the signal
       broke the hold rules of egress scheduling.
     - minor
     - Hold stays on until the start event only for an express frame permitted during the lead
       of an express window or the 16 cycles after it.
     - ``top-preempt_counters``.
   * - C-65
     - A frame permitted at the open of its window started 47 to 61 ns after the open at the MII,
       more than the 18 ns, the permit margin and the stage term of the window rule allow, so a
       copy of the longest length kept ended after the close (10G, class 0 open 400 ns of
       4,000 ns: a 435-byte copy ended 2.8 ns late, and a 1,438-byte copy in a window across the
       cycle end 3.6 ns late).
     - major
     - The port lists ran ahead of the PTP time by 13 ns at 10G and 16 ns at 1G, which covered
       the gate state synchronizer of the transmit MAC only. The permit takes a longer crossing
       (a toggle and three synchronizer stages, then the token register) and its frame then
       passes the output pipeline of the MAC and the MAC merge sublayer. The lead is now 44 ns at
       10G and 60 ns at 1G, shorter than a permit sent at an open takes to the MII and longer
       than the synchronizer and the output pipeline, and the terms of the window rule are
       unchanged.
     - ``top-gate_open_start_10g``, ``top-gate_open_start_gig``, ``top-gate_too_long_wrap``.
   * - C-66
     - A permit sent 28 ns before the gate unit closed every gate for a clock step started a
       64-byte frame on a 1G port 41.7 ns after the write of the step, after its gate had closed
       at the MII.
     - major
     - The MAC checked the gate state at the start of the frame, but that state led the MII by
       its synchronizer only, and the first byte reaches the MII several transmit cycles after
       the start. The lead of C-65 also covers the output pipeline, so the MAC never starts a
       frame whose gate is closed at the MII when its first byte gets there.
     - ``top-gate_step_permit`` (steps of +30 µs and -30 µs with permits in the last cycles
       before each), ``unit-gate`` (transitions at the new leads).
   * - C-67
     - In the formal build with every register at its reset value, two 1,522-byte broadcasts
       that start together on ports 0 and 1 take eight cells each, which are all 16 cells. Each
       then waits at the write slot for its ninth cell, and no queued copy exists to free one, so
       the switch stops for good with every cell in use.
     - critical
     - A cell that arrives while every cell is owned is not stored. Its frame is cut and dropped
       with the cells it has written, counted under admission in the buffer's drop counters and as
       abandoned at its port, and the rest of the frame is discarded, so no frame in progress waits
       while every cell is owned.
     - ``topf-two_long_frames`` (the case, then a 64-byte frame: both long frames dropped and
       counted, every cell and copy free again, the later frame forwarded) and ``unit-ingress``
       (cuts at the third cell and at the first cell of a long and of a one-cell frame, the next
       frames of the source whole).
   * - C-68
     - On 10G port 1 with class 0 open for 400 ns of a 4,000 ns cycle, a 438-byte copy, the
       longest that the window rule kept for that window, missed the window it waited for and
       left one cycle later (4,014.8 ns after the open). Its permit saw at most 381 ns left,
       and the 18 ns of the rule assumed 382 ns, so the rule kept one byte time more than the
       permit granted.
     - minor
     - ``gate_left`` is counted from the gate unit's time in whole nanoseconds one core cycle
       after the list has changed its state. That time is 1 to 3 ns past the open, depending on
       the phase of the open against the core clock, so the first ``gate_left`` of a window is
       17 to 19 ns short of *U*. The window rule now takes 19 ns off *U* for both the usable and
       the preemptable time, and every copy that it keeps fits the first ``gate_left`` of its
       window at every phase. The longest copy kept is one byte shorter where the byte times of
       *U* - 19 round below those of *U* - 18 (437 bytes for 400 ns and 1,187 bytes for
       1,000 ns at 10G, unchanged for the 1G rows of the table).
     - ``top-gate_open_start_10g`` (three copies each of 433 to 437 bytes, so that each length
       meets more than one of the three phases of the open), ``top-gate_open_start_gig``,
       ``top-gate_too_long_edge``, ``top-gate_too_long_wrap`` and ``unit-sched`` (the longest
       copy kept and one byte more at the worst first ``gate_left``).
   * - C-69
     - With a single-bit error in all 77 gate lists read in one cycle, 15 lists were reported
       more than 64 cycles after the read (``unit-gate`` seed 1: list 1 flagged in cycle
       730,010 not reported within 64 cycles), and with a comparator disagreement the last
       report left 81 cycles after its read.
     - major
     - The gate unit had one fault output and the record FIFO took one record per cycle. Lists 0
       to 38 and the disagreements are now reported on the unit's own source and lists 39 to 76
       on a second source, each round robin. The safety unit writes that source into the record
       FIFO on a port of its own, and the FIFO keeps even and odd positions in two RAM banks, so
       two records can be written per cycle. The last report leaves at most 43 cycles after its
       read.
     - ``unit-gate`` (errors planted in all 77 lists of one cycle, then a disagreement in such a
       cycle), ``unit-csr`` (both gate sources in every cycle of a burst, none lost, and two
       records a cycle into a filling FIFO).
   * - C-70
     - ``top-corner_ue_replicated`` reported that the preempted copy on port 2 of a frame with an
       uncorrectable cell was neither ended with an error nor counted as an egress drop. The
       design had done both. The editor ended the copy with an error beat and counted the drop,
       and the MAC merge sent the final mPacket with an error code and a bad FCS, but about 300 ns
       after the test had read the counters and the transmitted frames. The express frames were
       sent by a process that the test did not wait for, so the drain saw no pending frame and
       ended after 1 µs.
     - minor (test)
     - The test waits for its express frames to be sent and then for a copy of the frame on both
       ports, up to 20 µs, before it checks the outcome.
     - ``top-corner_ue_replicated`` (seeds 1 and 2).
   * - C-71
     - ``topf-two_long_frames`` failed at seeds 3, 7, 10 and 14 with a 0-byte errored frame on 1G
       port 2 about 14 ns into the run, and on the full build ``smoke_10g`` at seed 9 saw a start
       character in lane 2 of 10G port 1 at 3.3 ns. Both came from the sample that the transmit
       monitors took at the first edge of their clock. In simulation a flop behind a reset
       synchronizer whose stages start low sees no falling reset edge, so it drives its random
       start value until that edge, while in silicon the asserted reset holds it at idle.
     - minor (test)
     - The transmit monitors of the top-level testbench start after the first edge of their
       clock. Frames that start on any later edge, also during the reset, are still checked. The
       design was not at fault.
     - ``topf-two_long_frames`` at seeds 1 to 3 (seed 3 failed before the change) and
       ``top-smoke_10g`` at seed 9.
   * - C-72
     - A preemptable frame that the MAC merge had taken but not started, waiting behind hold or an
       express frame, was abandoned at the close of its gate with its tag left in the tag queue
       of the preemptable FIFO. Every later SMD-S event of that FIFO then carried the tag of the
       frame before it, so host timestamp records held the SMD-S time of another frame, and after
       four such abandons without a link loss the next start found the queue full
       (``start[f] |-> keep`` in ``tsn_tx_tags``). When the close reached the MAC merge in the
       transmit cycle in which hold fell, the frame was started and abandoned at once. A short
       SMD-S mPacket then ended with an error after the close, and the frame was never sent
       while its copy was released.
     - major
     - ``tsn_mm_tx`` raises ``unsent`` for the preemptable FIFO at an abandon without a held
       remainder, so the frame's tag leaves the queue, and it starts no preemptable frame in the
       cycle in which an abandon is decided. Both port kinds share the change. Assertions check
       that a preemptable start never falls in the cycle of an abandon and that an unsent frame
       always finds a tag of its FIFO waiting.
     - ``unit-mac`` at seeds 1 to 3 (on the 10G and the 1G port, four frames in a row abandoned
       while they wait behind hold, each copy sent with its own tag, and three closes in the
       cycle in which hold falls, each frame abandoned whole and sent once later) and
       ``top-preempt_abandon_tag`` (its records pass, and its transmit count since C-76).
       Before the change, at seed 1 on each port, the first case failed at the first copy,
       whose SMD-S event carried the tag of the abandoned frame, and then at
       ``start[f] |-> keep``, and the second case at the assertion of ``tsn_mm_tx_pack`` that
       every word inside a packet is emitted.
   * - C-73
     - In ``top-fault_campaign`` (seed 1) an upset in word 68 of way 0 of the stream
       identification hash RAM was read by a lookup that also read an earlier, not yet scrubbed
       upset in way 3 of the same set, and only the record of way 3 (index 0x0113) reached the
       record FIFO. The unit sends the two events of such a lookup on its one source in
       consecutive cycles. The safety unit holds one event per source, so the second is lost when
       the round robin serves another unit's holding register in that cycle, and it is counted by
       the overflow counter. The register reference allowed this loss. The stream identification
       unit reports the right way and both ways, and the campaign credits by the indexes of the
       specification. The cause was found by reading the RTL, and the run that would trace the
       lost event was not made.
     - minor
     - Every source now has a holding queue as deep as its event budget (Safety interface, event
       budgets), and the round robin serves the queue heads. While the sources keep their budgets
       no event is lost in a queue, and each is written into the record FIFO within 107 cycles of
       its event, or 67 without the burst of the gate unit. An assertion flags an event that finds
       its queue full. The budgets were read from the output stage of each unit, one use of its
       storage, and a unit that finds errors on several uses within 128 cycles can exceed its
       budget.
     - ``unit-safety`` (every source twice in consecutive cycles, two lookups in a row among
       other sources, every source at its whole budget from one cycle, the same with the island
       not reading, one source alone, each against the budgets, the write bound and the class
       lines). Before the change its first case failed at ``FAIL 146: two events of every source:
       overflow count 14 flag 1, expected 0``. ``top-fault_campaign`` (seed 1) misses no upset,
       and ``unit-ingress`` (upsets planted in copy B of ways 0 and 3 of one set, one lookup: both
       indexes reported) passes.
   * - C-74
     - A short preemptable frame whose words the transmit MAC offered while the end word of the
       frame ahead was still in the look-ahead buffer was taken whole, its end word included,
       before it started. The abandon of a frame not yet started requires that no end word is in
       the buffer, so when the frame then waited behind hold and express frames past the close of
       its class it was not abandoned, and it started with SMD-S once hold fell with the gate
       still closed. The top-level traffic of the report showed it at 1 of 32 seeds on a 10G and
       on a 1G port.
     - major
     - ``tsn_mm_tx`` takes the end word of a frame behind the end of another one only while the
       frame being taken is not merged, the rule it already applied to the first frame in the
       buffer. A frame whose first word was taken under active preemption, or whose end word is
       offered while preemption is active, keeps that word in the transmit MAC until it starts,
       so the abandon reaches it. Both port kinds share the change. Assertions check that no
       preemptable frame starts while ``pre_open`` is low and that an unstarted frame taken under
       active preemption has no end word in the buffer. A short frame taken whole while
       preemption was not active was still treated as merged once preemption became active
       before its start, so hold delayed it past its close. ``tsn_mm_tx`` now treats a frame
       whose first word was taken while preemption was not active as merged only while its end
       word is still in the transmit MAC. Such a frame taken whole leaves whole with an SFD and
       is not held, which its permit, counted whole, allows. A frame taken in part is merged at
       the activation and abandoned at its close. An assertion checks that no frame starts with
       SMD-S while its end word is in the buffer.
     - ``unit-mac`` at seeds 1 to 3 (on the 10G and the 1G port, three short frames offered whole
       behind a frame on the line, each abandoned unstarted at the close although hold falls with
       the gate still closed, and short preemptable frames back to back at 99.95% on the 10G port
       and 99.94% on the 1G port). Before the change, at seed 1, the assertion on the end word
       fired in the first case on the 10G port, and with assertions off every case on both ports
       failed with the frame not withdrawn and an SMD-S mPacket in the closed window, while the
       back-to-back figures were the same. After the change ``top-release_abandon``,
       ``top-release_abandon_gig``, ``top-corner_gate_close_fragment``,
       ``top-preempt_gate_close_10g``, ``top-preempt_gate_close_gig`` and
       ``top-preempt_latency`` pass at seed 1, and ``top-preempt_abandon_tag`` fails on its listed
       line alone. ``top-preempt_abandon_eof_gig`` (seed 1), which had 7 closed-gate violations
       before the change, passes after it with 7 frames taken behind the frame ahead, each
       abandoned at the close and returned. For the activation, ``unit-mac`` at seeds 1 to 3 (on
       each port, a frame of 64 to 96 bytes taken whole while eight responds owed to the partner
       keep the line busy, preemption made active by ``preempt_enable`` with hold asserted before
       it and by a received respond with hold asserted after it, the close placed after the frame
       could have left and hold released after the close, and frames of 110 and of 124 to 600
       bytes taken in part, each abandoned unstarted at the close). Before the change, at seed 1,
       the new assertion fired in the first of these cases on the 10G port, and with assertions
       off (run from the MAC merge cases on, ``+mm_only``) the four cases of a frame taken whole
       failed on both ports with the frame sent with SMD-S after the close. After it
       ``unit-mac`` passes at seeds 1 to 3, with short preemptable frames back to back at 99.95%
       to 99.97% on the 10G port and 99.94% on the 1G port, and
       ``top-preempt_abandon_eof_gig``, ``top-preempt_abandon_tag``, ``top-preempt_stop_tag``,
       ``top-release_abandon``, ``top-preempt_gate_close_10g``, ``top-preempt_verify`` and
       ``top-preempt_latency`` pass at seed 1. Both ``top-preempt_abandon_eof`` tests count the
       cycles in which the MAC merge holds back the end word of a merged short frame behind the
       end word of the frame ahead (``eof_held_behind``, with a cover property) and fail without
       one. The 10G test holds 5 end words at seed 1, each frame abandoned at its close, and had 5
       closed-gate violations on the design before the change (first line "closed gate: port 1
       class 0, 64 bytes from 125398.6 to 125455.4 ns PTP"). ``top-preempt_enable_gate_gig``
       failed on the design before the activation change with 2 closed-gate violations at seed 1
       and passes after it.
   * - C-75
     - After preemption stopped, a preemptable frame that the MAC merge had taken under active
       preemption still waited, and express frames passed it as the rules of a configuration
       change require. The SFD event of the first express frame was given to the preemptable FIFO,
       because the tag matching gave an SFD event outside active preemption to the FIFO whose
       waiting frame started first. It took the tag of the waiting frame, and every later event of
       both FIFOs carried the tag of the frame before it until a link loss, so host timestamp
       records went to the wrong frames.
     - major
     - ``tsn_mm_tx`` marks every start with the FIFO its first word was taken from. The packer
       and both encoders carry the mark to the SFD event, and ``tsn_tx_tags`` pops the queue of
       the FIFO the event names. Both port kinds share the change. Assertions check that every
       SFD and SMD-S event finds a tag waiting in its FIFO and that the FIFO of every start is the
       FIFO of its first word.
     - ``unit-mac`` at seeds 1 to 3 (on the 10G and the 1G port, a preemptable frame taken under
       active preemption waits behind hold while preemption stops, three express frames pass it,
       and it leaves with SMD-S, followed by frames of both FIFOs, each event checked against its
       own frame's tag). Before the change, at seed 1 on each port, the first express frame
       found no event with its tag. ``top-preempt_stop_tag`` (59 records within -2.53 to
       0.07 ns, 3 of 10 stops passed by an express frame) and ``top-preempt_stop_tag_gig`` (10
       records, 1 of 3 stops passed) pass at seed 1. After the change, ``top-preempt_timestamp``,
       ``top-host_ts_record``, ``top-timestamp_sweep``, ``top-ts_flush_tagged`` and
       ``top-preempt_latency`` pass at seed 1, and ``top-preempt_abandon_tag`` fails on its
       listed line only.
   * - C-76
     - The frames started on a port (table port 3, select 0) were counted from ``tx_started`` of
       the transmit MAC, which is raised when the MAC merge takes the first word of a frame. A
       preemptable frame abandoned after that but before its first byte was counted, and counted
       again when its copy was sent, so the count was one too high for each such abandon
       (``top-preempt_abandon_tag``, seed 1, 56 counted for 55 frames seen on the port).
     - minor
     - ``tsn_egress_sched`` counts the start events of the line ports (``tx_sfd_valid``, one for
       every SFD and SMD-S that leaves the encoder) and the starts of the host adapter.
       ``tx_started`` still retires the scheduler's shadow of the TX FIFOs. The events cross in a
       four-entry FIFO whose slots free faster than starts can follow one another on either port
       kind, and they are lost only in a reset of the port or the core.
     - ``top-preempt_abandon_tag`` (counter against the frames seen on the port), ``unit-mac``
       (one event for every SFD and SMD-S on the wire and none for an SMD-C, at every
       ``add_frag_size``, with hold and abandons, on both ports), ``unit-egress``.
   * - C-77
     - An abandon that reached the transmit MAC while a core reset cleared its crossings was
       ignored there. The MAC merge had by then sent the errored final fragment and let the
       frame go, so it never took the abort word that the MAC kept offering. After the reset
       the MAC offered the first word of the next preemptable frame as a word inside the old
       frame, which the MAC merge took as the start of nothing (``unit-mac``, seed 1, assertion
       of ``tsn_mm_tx`` that an idle buffer head is a frame start, in the sweep of the 10G
       port). With the sweep of the 1G port run first, the new assertion of the transmit MAC
       failed at a delay of 2 core cycles.
     - major
     - The transmit MAC carries out an abandon also during the clear, leaving the frame for its
       discard state, and reports nothing for it because the core counts the FIFO lost. An
       assertion checks that every abandon that finds the preemptable FIFO in a frame leaves it.
     - ``unit-mac`` at seeds 1 to 3 (a core reset 0 to 9 core cycles after the close of a held
       remainder, on both ports, a frame of each FIFO sent after every reset). At seeds 1 to 3
       the remainder ends with an error at the reset for delays of 0 to 1 or 0 to 2 core cycles
       and with its errored final fragment for the longer ones, on both ports.
   * - C-78
     - ``tsn_mm_tx`` sends an owed respond mPacket ahead of every frame at a frame boundary,
       also ahead of an express frame whose permit has arrived and of a preemptable frame that
       it has taken and reported started, and a frame permitted while its own verify mPacket is
       on the line waits for it. A verify or respond occupies 84 byte times with its gap, and the
       permit unit does not count it. An express frame, or a preemptable frame while preemption
       is not active, that is permitted near the end of its window can therefore end after its
       close by up to 84 byte times less the permit margin (16 bytes after reset) while the
       partner or the port verifies.
     - major
     - No change. Holding a verify or respond back in the MAC merge while a frame of either
       FIFO holds its permit or waits unstarted in the look-ahead buffer is not enough, because
       a permit can reach the MAC while an mPacket that left on an idle line is still being
       sent, and under back-to-back permitted frames such a hold keeps a respond back for as
       long as the frames flow. The scheduler must therefore learn of an mPacket before it is
       sent, for example through a request of the MAC merge that stops the permits of the port
       until the mPacket has started and is counted in the line time, or count one mPacket in
       the guard band and the window rule while the MAC merge sends at most one between two
       frames. A permit margin of at least 84 bytes per mPacket keeps the rule at the cost of
       that much of every window.
     - ``unit-mac-mpacket`` (the ``unit-mac`` bench with ``+mpacket``; seeds 1 to 3 were run),
       on both ports: an express frame and a preemptable frame
       sent whole, each permitted while a 1,522-byte express frame is on the wire and a verify
       of the partner is owed a respond, and a frame permitted in the core cycle after the port
       takes its own verify on an idle line, each against the close at the MII that the permit
       rule allows. All six close checks fail. On the 10G port the frames end 59 to 64 ns after
       the close behind a respond and 31 to 36 ns behind the own verify, and on the 1G port 526
       to 546 ns after it. The case is listed in the known issues. The respond to a verify received
       during back-to-back 1,522-byte express frames leaves within 1 ms. ``unit-mac`` itself runs
       without these cases and passes.
   * - C-79
     - After the holding queues were added, ``make synth-safety`` missed the core period by 237 ps
       between flip-flops (26 levels). The round robin over the 17 queue heads started at
       ``last_q``, and its grant selected one of the 104-bit heads, which passed through the
       SECDED encoder of the record RAM into its flip-flop array in the same cycle.
     - major
     - The grant of each cycle is chosen one cycle ahead and held one-hot in ``grant_q``. Every
       holding queue reports whether it will hold a record in the next cycle (``valid_next``),
       and the round robin works on those flags, so only a one-hot AND-OR select lies between the
       queue heads and the record RAM. The writes into the record FIFO fall in the same cycles as
       before, so the write bounds of the event budgets are unchanged. Assertions check that the
       grant is one-hot and names a queue that holds a record, and that ``valid_next`` agrees
       with the queue in the next cycle.
     - ``make synth-safety`` (+279 ps between flip-flops, now in the residence monitor).
       ``unit-safety``, whose 266 writes into the record FIFO
       (cycle, port and record) are the same before and after the change, ``unit-csr``,
       ``top-fault_lines``, ``top-safety_inject`` and ``top-fault_campaign`` (seed 1).
