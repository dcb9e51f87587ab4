Gate control lists
-----------------

The gate unit (``tsn_gate``) runs 77 gate control lists as defined in the scheduled traffic clause
of IEEE 802.1Q: one for each of the 13 ports (host included) and one for each of the 64 PSFP stream
gates. Each list has an admin copy, which software writes, and an operational copy, which the list
engine executes. Both copies of a list are held in one SECDED RAM as two banks, and a list swap
exchanges the roles of the banks in one cycle. Table writes only ever reach the admin bank, so
software never changes the operational list directly.

A list is a cycle of entries. Each entry holds the gate states, an interval and an operation. The
entries are executed in order from the start of each cycle, and each lasts its interval. When the
intervals add up to less than the cycle time, the states of the last entry stay until the cycle
ends. When they add up to more, the cycle end cuts the list short and entry 0 starts again.

Before the first swap a list has no operational list, and its gates are all open (stream gates
open with no internal priority value). This is the state after reset.

List entries
~~~~~~~~~~~~

Port lists have 256 entries. Stream gate lists have 32 entries.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``interval``
     - duration of the entry in ns, 64 to 1,000,000,000
   * - 39:32
     - ``states``
     - gate state of each class, 1 is open; a stream gate uses bit 32 only
   * - 41:40
     - ``op``
     - 0 set, 1 set and hold, 2 set and release; 3 is refused
   * - 45:42
     - ``ipv``
     - stream gates only, bit 45 marks a valid internal priority value in bits 44:42

Set and hold asserts the port's hold request from the start of the entry, set and release
removes it, and set leaves it as it was. Port lists ignore ``ipv`` and stream gate lists ignore
``op``.

Table port
~~~~~~~~~~

The lists are reached through table port 10 (``TblGate``). For every select,
``index[14:8]`` is the list number: 0 to 12 for the ports in port order, 13 to 76 for stream
gates 0 to 63. ``index[7:0]`` is the entry number and ``index[15]`` must be 0. A request with a
list, entry or select out of range, or a write with a field out of range, is answered with an
error and changes nothing.

.. list-table::
   :header-rows: 1

   * - Select
     - Access
     - Data
   * - 0, admin entry
     - read, write
     - one entry in the layout above; ``wdata[127:126]`` is the error injection field of the RAM
       write
   * - 1, operational entry
     - read
     - one entry of the operational list
   * - 2, admin base time
     - read, write
     - ``[29:0]`` nanoseconds (below 10^9), ``[79:32]`` seconds
   * - 3, admin cycle
     - read, write
     - ``[31:0]`` cycle time in ns, 64 to 10^9; ``[63:32]`` cycle time extension in ns, at most
       10^9; ``[72:64]`` list length, 1 to the number of entries
   * - 4, swap
     - read, write
     - a write requests a swap with the admin list as it stands; a read returns the status below
   * - 5, operational base time
     - read
     - as select 2, for the operational list
   * - 6, operational cycle
     - read
     - as select 3, for the operational list
   * - 7, usable times
     - read
     - port lists only, ``index[1:0]`` picks the usable or preemptable times of the operational
       list or of the admin list of the pending swap (see "Usable times")

.. list-table:: Swap status (select 4, read)
   :header-rows: 1

   * - Bits
     - Field
   * - 29:0, 79:32
     - change time, nanoseconds and seconds
   * - 80
     - config pending
   * - 81
     - change time valid
   * - 82
     - operational list running
   * - 83
     - realigning after a clock step
   * - 84
     - walk of the pending admin list ended
   * - 85
     - operational list has usable times
   * - 95:88
     - change error count, saturating at 255
   * - 96
     - bank holding the operational list

While a swap is pending, writes of the list's admin entries, base time and cycle, and a second
swap request, are refused. A swap request is refused while the admin cycle time is 0, which is
its value after reset.

After a swap the admin bank holds the previous operational list, not a copy of the new one.
Software must write the whole admin list (entries, base time and cycle) before the next swap
request.

List swap
~~~~~~~~~

A swap request takes the admin base time, cycle time, extension and length as they are when the
request is written. The config change time is then computed by the shared cycle arithmetic in the
time unit (``tsn_time_cycle``):

* When the admin base time is at least the lookahead of 16,384 ns ahead of the time at which the
  computation starts, the change time is the base time.
* Otherwise the change time is the first base time plus a whole number of admin cycle times that
  is at least the lookahead ahead, and the change error count of the list is incremented.

The arithmetic handles one list at a time. It takes about 85 cycles for a list and never uses a
divide, because it folds the seconds into the remainder bit by bit with one restoring step per
cycle. The time it starts from is taken when it starts, so a request that waits behind the other
76 lists still gets a change time in the future.

At the change time the admin list becomes the operational list in one cycle, and its entry 0
starts. The change time is also where guard bands look across, because ``gate_next`` and
``gate_left`` already show the admin list's first entry while the swap is pending.

If the operational list reaches a cycle boundary at which the change time is less than the
operational cycle time extension away, that boundary is skipped. The states at the end of the
old cycle then last until the change time. Otherwise the old list restarts at its boundaries and
is cut short at the change time.

Usable times
~~~~~~~~~~~~

A swap request on a port list (the 13 port lists, host included) also queues a walk of its admin
list, which finds the usable time and the preemptable usable time of each class as the interface
specification defines them under "Frames too long for their windows". The scheduler uses them to
discard copies that could never get a start permit.

One walk runs at a time, lowest list first. It reads the admin bank entry by entry in the cycles
in which neither the list engine nor a table read uses that list's RAM, and ahead of the scrubber,
so it never delays a list event. Two reads can be in flight. Each entry read back becomes a segment
of the executed cycle by one subtraction from the time left in the cycle, and the walk stops at
the entry that reaches the cycle end or at the last entry of the list. Per class, the next stage
adds each open segment to the one after it, and follows the runs that are open with the hold
released. The hold at the start of the cycle is only known from the last hold operation, so the
runs are kept for both starting holds and the right one is taken at the end. All sums saturate
at 65,535 ns. A walk of *n* entries takes about *n* + 6 cycles when the RAM is free.

The result of the admin list is kept until the change time and then becomes the result of the
operational list. A walk whose list swaps before it ends, or that reads an uncorrectable word,
gives no result, and the list then has no usable times until its next swap. The result also
records the classes that are open in every executed segment. While the operational list and,
during a pending swap, the admin list both keep a class open everywhere, ``gate_left`` of that
class is 65,535 (no close) instead of the time to the second list event, because that class's
gate never closes. In the same way ``gate_until_open`` of a class that is closed in every segment
is 65,535, so that the scheduler never selects a copy for a gate that does not open. Both masks
take the AND with their values of the last four cycles, so that a swap to a list that changes
the class can never be missed.

.. list-table:: Usable times, select 7, read only
   :header-rows: 1

   * - ``index[1:0]``
     - Data, class *c* in bits 16 *c* + 15 : 16 *c*
   * - 0
     - usable time of the operational list
   * - 1
     - preemptable usable time of the operational list
   * - 2
     - usable time of the pending admin list
   * - 3
     - preemptable usable time of the pending admin list

Timing
~~~~~~

A line port acts on its gate states later than the core. The transmit MAC sees them through its
two-stage synchronizer and checks the gate of a frame's class when it starts the frame, whose first
byte then passes the output pipeline of the MAC and the MAC merge sublayer. A start permit sent
when a gate opens reaches the MAC through a longer crossing. The port lists therefore run ahead of
the PTP time by a lead, and the engine also makes up its own four-cycle pipeline from the
programmed clock increment.

.. list-table::
   :header-rows: 1

   * - Lists
     - Lead
   * - 10G ports
     - 44 ns
   * - 1G ports
     - 60 ns
   * - host port, stream gates
     - 0

The lead is longer than the synchronizer and the output pipeline together (at most 27 ns at 10G
and 40 ns at 1G), so the state that the MAC reads when it starts a frame is the state at the MII
when the frame's first byte arrives there. It is shorter than the delay from a gate opening in the
core to the first byte of a frame permitted for it (at least about 57 ns at 10G and 76 ns at 1G),
so no frame starts before its open. A frame that waits at an idle port starts at the MII about 13
to 21 ns after the open at 10G and 16 to 24 ns at 1G, which the 19 ns and the stage term of the
window rule cover.

An output of a list changes in the first core cycle whose PTP time plus the lead is at or past the
scheduled time of the transition. The difference between the PTP time plus lead in that cycle and
the scheduled time must lie between -1 ns and one core cycle. The unit testbench (``make
unit-gate``) checks this for every transition of every list against a schedule it computes
itself, and the top-level gate tests check it at ``u_gate`` in the core.

Two list events must be at least 64 ns apart, which the interval and cycle limits above ensure
inside one list. A cycle boundary or a change time that cuts an entry short is applied on time
however short the cut entry is.

Clock steps
~~~~~~~~~~~

A write to the clock set or the clock step table of the time unit is announced to the gate unit.
From the announcement every running list closes all its gates (stream gate lists included) and
asserts hold. Eight cycles later, when the new time has settled, the resume time is taken as the
new time plus the lookahead, and each running list then:

1. gets the offset of the resume time into its cycle from the shared arithmetic, counted from the
   operational base time (a time before the base time gives an offset counted backwards),
2. reads its entries from entry 0, one a cycle, until the entry that holds the offset,
3. keeps its gates closed until the resume time, and resumes in that entry.

Transitions that a forward step skips are not replayed. The hold request after the step is taken
from the set and hold or set and release operations of the entries up to the resume entry, and is
released if there is none. Realignments are served ahead of change times, so all 77 lists resume
at the resume time. A pending swap has its change time computed again from the new time, and the
swap waits for it. The swap status shows the change time as not valid until then, which can take
up to 15,400 cycles (77 realignments and 77 change times of at most 100 cycles each).

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gate_open``
     - 8 per port
     - gate state of each class
   * - ``gate_next``
     - 8 per port
     - gate states after the next list event (entry change, cycle start or change time)
   * - ``gate_hold``
     - 1 per port
     - hold request, from the list operations and during realignment
   * - ``gate_left``
     - 16 per class
     - for an open class, ns until its gate may close, 0 for a closed class, ``'1`` when no
       close is known
   * - ``gate_until_open``
     - 16 per class
     - for a closed class, ns until its gate may open, 0 for an open class or when unknown,
       65,535 for a class that never opens
   * - ``stream_gate_open``
     - 1 per stream gate
     - gate state of the stream gate
   * - ``stream_gate_ipv``
     - 4 per stream gate
     - bit 3 marks a valid internal priority value in bits 2:0
   * - ``gate_window``
     - 1 per port
     - pending flag and the walk results of the operational and the admin list, with their valid
       flags (``gate_window_t``)

``gate_left`` and ``gate_until_open`` are lower bounds for the scheduler's guard band and for
hold ahead of express windows. They look at most two list events ahead, including across a pending
change time into the admin list, and they are counted at the MII, so they already include the
lead. They are made 16 ns shorter than computed because they lag the states by four cycles.
``stream_gate_open`` and ``stream_gate_ipv`` change together in one cycle and are valid in every
cycle after reset.

Protection
~~~~~~~~~~

The list engines run as two copies. Copy B gets every input two cycles after copy A, including
the RAM read data, and copy A drives the outputs. A comparator checks the gate states, hold, list
flags and RAM reads of every list every cycle, and the first cycle of a disagreement raises a
timing fault on ``fault[UnitGate]`` with the list number as index. The comparison starts in the
third cycle after reset, the first in which the delayed copy A state exists. An uncorrectable
error in a table read also answers the read with an error. After reset the unit writes every RAM
word with good check bits (512 cycles) and refuses table requests until then.

A corrected or uncorrectable error in any read of a list RAM (list engine, walk, table read or
scrub) raises a corrected or uncorrectable fault with the list number. Up to 77 lists can read in
one cycle, so each list has a pending flag that holds its error until it is reported. Another
error of the same list joins the waiting one, and an uncorrectable error makes the report
uncorrectable. The unit has two fault outputs, each with one report per cycle. Lists 0 to 38 and
the disagreements are reported on ``fault[UnitGate]``, and lists 39 to 76 on the second output,
which is fault source 15 of the safety unit. The first cycle of a disagreement is reported at
once, and otherwise the lists of each output with a pending flag are reported in turn, round
robin. A fault leaves two cycles after the cycle in which the RAM shows the error, four cycles
after the read, when no other list of its output waits. Each other list that waits ahead of it
adds one cycle. With an error in all 77 lists in one cycle and a disagreement, the last report
leaves 43 cycles after its read, so every report is within 64 cycles of the read.

The admin base time, cycle time, extension and length are held in flip-flops without SECDED, and
so are the operational copies inside each engine copy (the comparator covers the latter).

Results
~~~~~~~

Measured by ``make unit-gate`` with seed 1, over the swap, extension, clock step (+30 us, -30 us,
+1 s, -1 s, and -30 us again with all 77 lists running), walk, comparator and RAM error cases.
The testbench clock runs at 1.875 ns a cycle. The walk results of every port list swap are read
back while the swap is pending, and those of six hand-made lists again once they run, and are
compared with a model of the rule in the testbench. Every RAM error flag is followed to a report
of its list. The RAM error case plants a single-bit error in the same entry of two stream gate
lists that run one schedule, so that both engines read it in the same cycle, and then forces a
comparator disagreement in such a cycle. A last case does the same with all 77 lists, the port
lists shifted by their lead.

.. list-table::
   :header-rows: 1

   * - Check
     - Design
     - Limit
   * - transitions measured
     - 57,114
     - at least 1,000
   * - transition error against the schedule
     - -500 to +1,250 ps
     - -1,000 ps to one core cycle
   * - timing faults before the comparator test
     - 0
     - 0
   * - walk results checked against the model
     - 61, none differing
     - at least 20
   * - ``gate_left`` of a class open in every entry, once open for eight cycles
     - 65,535 in every sample
     - 65,535
   * - RAM error flags and their reports
     - 440 flags, 440 reports, at most 40 cycles from flag to report
     - every flag reported within 62 cycles (64 from the read)
