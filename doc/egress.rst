Egress scheduling
-----------------

Gates are enforced at the MAC. The scheduler keeps a shadow of the frames in each TX FIFO and
sends a start permit for the frame at the head only when that frame can start and end inside the
window of its class. A permit is a token for one frame. The gate engine drives the gate states
ahead of the MII by a lead that covers most of the delay from a permit to the first byte of its
frame at the MII (see "Timing" under gate control lists), and the guard band covers the rest. Selection keeps strict priority between the
eligible classes. A class is eligible when it has a queued copy, its gate is open or opens within
1,024 ns, and its credit-based shapers allow it.

Gate engine interface
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``gate_open``
     - 13 x 8
     - gate state of each class
   * - ``gate_left``
     - 13 x 8 x 16
     - time until the open gate of the class closes, in ns, saturating at 65,535
   * - ``gate_opens``
     - 13 x 8 x 16
     - time until the closed gate of the class opens, in ns, saturating at 65,535
   * - ``gate_hold``
     - 13
     - set-and-hold request of the port's gate control list
   * - ``hold``
     - 13
     - hold request to the MAC merge sublayer
   * - ``pre_open``
     - 13
     - gate state of the class of the preemptable frame in transmission, to the MAC merge
       sublayer
   * - ``class_preempt``
     - 13 x 8
     - preemption status of each class, from the MAC merge configuration (table port 13)
   * - ``preempt_active``
     - 13
     - preemption active on the port, from the MAC merge of the port

Both times look across a pending list change into the admin list. A saturated ``gate_left`` is
taken as a close beyond every frame. ``gate_opens`` is the gate engine's ``gate_until_open``
output. The host port's inputs come from its own gate control list, which runs without a lead.

Guard band
~~~~~~~~~~

A frame at the head of a TX FIFO gets its permit when its gate is open and

   *A* + *L* + 8 + *M* + *S* + *R* <= *B*

where every term is in byte times of the port:

.. list-table::
   :header-rows: 1

   * - Term
     - Value
   * - *B*
     - ``gate_left`` of the frame's class *t* in bytes, *t* + *t* / 4 at 10G and *t* / 8 at 1G,
       each division rounded down
   * - *A*
     - latest start of the frame, rounded up (see "Permit timing")
   * - *L*
     - frame length with FCS, after the editor's tag changes and padding to 64 bytes
   * - 8
     - preamble and start delimiter
   * - *M*
     - permit margin of the port, 16 after reset (table select 2)
   * - *S*
     - 15 at 10G and 2 at 1G, for the six core cycles from the sampled ``gate_left`` to the permit
       leaving the core
   * - *R*
     - 0 once the MAC's start threshold of the frame (below) or the whole frame is written, else
       640 at 10G and 64 at 1G for the rest of the read path

The rule is the same for express frames and for preemptable frames, with or without active
preemption. A preemptable frame is counted whole, without the holds and express frames that may
interrupt it. If these leave part of it unsent when its gate closes, the remainder is abandoned as
described in "Frame preemption".

The start threshold is 8 beats in the 16-beat TX FIFOs of the 10G ports and the host port, and 4
beats in the 8-beat TX FIFOs of the 1G ports. It follows from the read arbiter, which issues a
cell read only when the FIFO has room for every beat that the read reserves. A cell that is not
the last of its frame reserves 4 beats, and the last cell reserves every output beat left, which
is 5 when an inserted VLAN tag or R-TAG, or both, carries the frame past a beat boundary. The MAC
frees no room before it starts, so the threshold must be written before a read can wait for room.
With bytes added, *k* cells write 4\ *k* beats, and the next read can wait once 4\ *k* + 5 > *D*
for a FIFO of *D* beats. With a tag removed, *k* cells write 4\ *k* - 1 beats and keep one more
reserved, and the next read can wait once 4\ *k* + 4 > *D*. With *k* counted from 1, the
threshold is therefore the smallest of 8, of 4\ *k* for the smallest *k* with 4\ *k* + 5 > *D*,
and of 4\ *k* - 1 for the smallest *k* with 4\ *k* + 4 > *D*.

Permit timing
~~~~~~~~~~~~~

A MAC has at most one frame in its TX FIFO waiting for a permit, besides a withdrawn frame that
the MAC has not yet discarded, and at most one unused permit. The next permit is sent once the MAC
reports the start of the frame ahead, so it is normally issued while that frame is on the wire.
The latest start *A* is then the remaining wire time of the frames in progress on the port, taken
from their start events:

* for either MAC, the remaining time of its own frame, gap included
* for the express MAC, also the remaining time of the preemptable frame, limited to 148 bytes
  (its next fragment boundary) while the fragment limit applies
* for the preemptable MAC, also the remaining time of the express frame

The fragment limit applies once preemption has been active for 8 cycles, and only to a
preemptable frame whose start event arrived after that point, or while no preemptable frame is
counted. A frame that started while preemption was inactive is counted whole, because it can
leave whole, and the 8 cycles cover a start event that reaches the core later than the status
change that followed it.

The other MAC of the port can hold a permit whose start has not been reported yet. Its frame may
reach the wire first, so it is counted as well:

* for either MAC without active preemption, and for the preemptable MAC always, the larger of the
  two remaining times above plus the whole wire time of the permitted frame (*L* + 20)
* for the preemptable MAC, another 24 bytes, because the permitted express frame can interrupt
  the MAC's own frame in progress
* for the express MAC under the fragment limit, 148 bytes in place of the preemptable frame's
  remaining time

A permit stops counting when its start event arrives, or when a flush or the end of a recovery
drops it from the FIFO. When both MACs of a port could be permitted in the same cycle, only the
express MAC is, so that each permit is counted by the other MAC.

A start event comes when the MAC merge sublayer takes the first word of the frame, which can be
well before its first byte reaches the MII. The sublayer takes a frame while the words ahead of it
are still in its packer and encoder, and a preemptable frame while an express frame or the end of
the previous preemptable frame is still on the wire. Under active preemption it starts a
preemptable frame only once its look-ahead buffer has filled. The unit therefore also keeps a line
time, the remaining time until every frame whose start event has come has left the wire, and sets
the remaining time at a start event as follows:

* express frame: its wire time (*L* + 20) plus the line time, at most 80 bytes. The line time
  grows by the same wire time, and by 24 bytes more while a preemptable frame is counted.
* preemptable frame: its wire time plus the larger of the line time and the look-ahead fill (96
  bytes at 10G, 16 at 1G). The line time takes the same value.

While preemption is active, the latest start *A* of the preemptable MAC is at least the look-ahead
fill.

An express frame that starts while a preemptable frame is still counted adds its own wire time
and 24 bytes of resume overhead to the preemptable frame's remaining time. This is done whatever
the preemption status, because the MAC merge sublayer acts on a status change before the core
sees it. That remaining time and the line time saturate at 16,383 bytes, which is far above the
real remainder of a preemptable frame with an express frame ahead of it. While hold is asserted
for the gate engine or ahead of an express window, and for 32 core cycles after, neither the
preemptable remaining time nor the line time falls, because a held preemptable frame does not move
and the release reaches the MAC merge sublayer after it leaves the core. Remaining times fall by
600/256 bytes per core cycle at 10G and 60/256 at 1G, slightly slower than the wire, so they are
never underestimated. The check is pipelined over three cycles, and its result is used three cycles after the
head frame changed, a permit was sent on the port, a start event arrived or the preemption status
of the port changed. A permit is therefore never computed from a status that has since changed.

Change of preemption status
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Preemption stops on a port when ``preempt_enable`` is cleared, ``verify_disable`` is cleared in
the disabled state, or the link goes down. The permits computed after the core sees the change
count every preemptable frame whole. An express frame already permitted under the fragment limit
can still be waiting, or on the wire behind a preemptable frame, so the transmit MAC and its MAC
merge sublayer must keep that limit true after preemption stops:

* a preemptable frame that started with SMD-S is still preempted at its legal points for waiting
  express frames and for hold until its last mPacket, although no new frame is started with SMD-S
* for 32 core cycles (60 ns) after preemption stops, no preemptable frame is started, which covers
  the status synchronizer, the three-cycle check and the permit crossing
* while preemption is not active, an express frame that holds its permit is started ahead of a
  preemptable frame that has not started

A link loss flushes both FIFOs, so it needs none of these. The MAC merge sublayer follows the
three rules as described under "Configuration changes" in "Frame preemption". The start of
preemption needs no help from the MAC, because a frame that started before it is counted whole as
described under "Permit timing". The MAC merge sublayer sends a frame that it took whole before
the start as it was taken, and abandons a frame taken only in part at its close as it abandons
every merged frame that has not started.

Withdrawal
~~~~~~~~~~

The scheduler notes, for the frame that waits for its permit, whether the gate of its class has
been open since the frame was selected. A frame whose gate was open and is now closed is withdrawn
once the MAC holds no unused permit. The scheduler then pulses ``tx_withdraw`` for the FIFO, sends
no permit to it until the MAC reports ``ReportWithdrawn``, and gives the frame's wire time back to
the wire estimate. Selection skips the frame's queue until its copy has returned. The copy is
returned by the copy list of the context in place of a release, through the return port of the
buffer manager.

An abandon is recognized by a count, per FIFO, of the permits sent and not yet matched by a
report. A ``ReportWithdrawn`` that arrives while the count is not zero belongs to a started frame.
The scheduler then holds the MAC in recovery: no selection, no permit and no withdrawal for it. The
copy list keeps the released frames ahead of the abandoned one in order, and returns or releases
the rest from its newest entry once every frame written to the FIFO has been reported and no copy
of the context is being dequeued or read. The recovery flag masks the dequeue request of the
context at the round robin as well, because the registered selection state lags the report by a
cycle and would otherwise dequeue the copy behind the abandoned one. When the list is empty and no return is waiting at the
buffer manager, the scheduler pulses ``tx_resume``, clears the permit count and the permit tokens
of the FIFO, and selects for the MAC again 15 cycles later.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tx_withdraw``
     - 13 x 2
     - withdraw pulse per TX FIFO, never for the host port
   * - ``tx_resume``
     - 13 x 2
     - end of the recovery after an abandon, never for the host port
   * - ``tx_can_withdraw``
     - 13
     - ports whose transmit MAC takes withdrawals (the top level sets every line port)
   * - ``requeue_valid``, ``requeue_ready``, ``requeue_req``
     - 1, 1, ``release_req_t``
     - return of a copy to the head of its queue, held until ``requeue_ready``

Wire estimate
~~~~~~~~~~~~~

Selection keeps one wire estimate per MAC, in core cycles until the MAC is idle. A frame is
selected for a MAC when that MAC has no frame waiting for a permit and its estimate is within 512
cycles. An express frame adds its wire time to both estimates. A preemptable frame adds its wire
time to the preemptable estimate and, while preemption is active, only one 148-byte fragment to
the express estimate. An express frame is therefore selected as if the preemptable frame in
progress ended at its next fragment boundary.

Hold
~~~~

``hold`` is asserted when the gate engine asserts ``gate_hold``, and while preemption is active
on the port in two more cases:

* the gate of an express class is closed and opens within the hold lead of the port, less the
  express lag (30 bytes at 10G, 4 at 1G)
* the remainder of the preemptable frame in progress would not end before the gate of its class
  closes, and that close is within the hold lead

The hold lead is set per port in bytes (table select 2, 160 after reset). It must cover the
longest non-preemptable remainder of the MAC merge with its overhead, which grows with
``add_frag_size``, and the three core cycles from the sampled time to the output. The lead is
counted back from the first byte of the express frame, not from the scheduled open. That byte
reaches the MII later than the open by the delay of its permit, less the shorter delay of hold
to the MAC merge sublayer, and the express lag stands for that difference. Without it the line
would be idle for longer than the lead ahead of the express frame.

The first case does not end when the express window opens. An express frame waiting at the open
gets its permit a few core cycles after its gate opens, and its permit needs about 40 ns more to
reach the MAC merge sublayer. Released at the open, hold would let the preemptable frame resume
for at least one more fragment ahead of the express frame. Hold therefore stays asserted for 16
core cycles after the lead ends while the express MAC has a frame waiting for its permit. An
express frame permitted during the lead or these 16 cycles keeps hold asserted until its start
event. An express permit at any other time does not assert hold.

``pre_open`` is the state of the gate of the class of the last preemptable frame started on the
port, taken from ``gate_open`` and registered, so it reaches the port one core cycle after the
gate states. It is 1 while no preemptable frame is in transmission, that is from the report of a
preemptable frame until the next start event of the preemptable FIFO. A report counts only while
the FIFO has a permitted frame that is not yet reported, since only a started frame is reported
then. The count of frames in transmission is cleared by a flush and at the end of an abandon. The
host port has no MAC merge, and its ``pre_open`` is always 1.

Credit-based shapers
~~~~~~~~~~~~~~~~~~~~

Each port has two credit-based shapers as defined by IEEE 802.1Q, and each can be assigned to any
class. Credit is kept in bytes with 16 fraction bits and changes every core cycle:

.. list-table::
   :header-rows: 1

   * - Condition
     - Credit change
   * - a frame of the class is on the wire
     - add the send slope, not below the low credit
   * - else a copy is queued or the credit is negative, and the gate is open
     - add the idle slope, not above the high credit
   * - else no copy is queued and the credit is positive
     - set to zero
   * - else (gate closed)
     - none

A frame is counted on the wire for its wire time in core cycles from its selection. A shaper that
is disabled or assigned to another class stops counting the frame on the wire, which belongs to
the old class. The class is eligible while the credit is zero or positive, and a class with two
shapers needs both. Slopes are
in bytes per core cycle of 1.876 ns. The idle slope for a reserved rate of *r* bit/s is
*r* x 1.876e-9 / 8, and the send slope is the idle slope minus the port rate (2.345 bytes per
cycle at 10G and 0.2345 at 1G).

Frames too long for their windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule is given in the section of that name under transmit and scheduling. The scheduler
applies it in ``tsn_egress_overrun``. For every port, class and kind of usable time (usable and
preemptable, operational and admin list) the longest egress length kept is computed in three
register stages from the gate unit's ``gate_window`` and the port timing: the time less 19 ns,
the byte times, and the difference from the fixed part of the guard band. The copy is judged one
cycle ahead of the end of the length pipeline, from the egress length of the fourth stage, and
the verdict is registered with the frame. A copy found too long takes the path of a copy
dequeued for a port that is down: its cells are read with discard, nothing is written to the TX
FIFO, no permit is counted for it, and the copy list releases it once its reads are done. The
next copy of the queue can be selected as soon as the context is free.

The guard band terms that the test shares with ``tsn_egress_permit`` are kept in
``tsn_egress_pkg`` (``guard_bytes`` and the ``Guard`` constants), because the permit unit is kept
as it is. The two must be changed together.

Table port 3
~~~~~~~~~~~~

Select 0 holds the transmit counters described under "Tables". Entries of selects 1 to 3 are
read and written whole. An index out of range gives an error response.

.. list-table:: Shaper, select 1, index = port x 2 + shaper
   :header-rows: 1

   * - Bits
     - Field
     - Reset
   * - 0
     - enable
     - 0
   * - 3:1
     - class
     - 0
   * - 23:4
     - idle slope, unsigned, 16 fraction bits
     - 0
   * - 43:24
     - send slope, two's complement, 16 fraction bits
     - 0
   * - 59:44
     - high credit in bytes, unsigned
     - 0
   * - 75:60
     - low credit in bytes, two's complement
     - 0
   * - 127:94
     - credit, two's complement, 16 fraction bits (read only)
     - 0

.. list-table:: Port timing, select 2, index = port
   :header-rows: 1

   * - Bits
     - Field
     - Reset
   * - 7:0
     - permit margin *M* in bytes
     - 16
   * - 25:16
     - hold lead in bytes
     - 160

A disabled shaper keeps its credit at zero. The configuration is held in flip-flops without
SECDED.

Results
~~~~~~~

Measured by ``make unit-sched`` with seed 1. The share is the wire time of the shaped class over
the run, against the idle slope as a share of the port rate. CI also runs the bench at seeds 2 and
3 (``make unit-sched-seed2`` and ``unit-sched-seed3``), which pass the same checks, and seed 5
passed in a run by hand.

.. list-table::
   :header-rows: 1

   * - Check
     - Design
     - Model or limit
   * - shaper share, 10G, idle slope 0.25
     - 0.2506
     - 0.2506
   * - shaper share, 1G, idle slope 0.5
     - 0.5041
     - 0.5041
   * - hold ahead of an express window, 10G, lead 160 and 400 bytes
     - 98.6 and 290.6 ns
     - 104 and 296 ns
   * - hold ahead of an express window, 1G, lead 160 and 400 bytes
     - 1,250.1 and 3,170.1 ns
     - 1,248 and 3,168 ns
   * - frames started in 20 random gate cycles, 10G and 1G
     - 66 and 29, none past its close
     - no frame past its close
   * - copies judged as too long for their windows or their maximum SDU, random limits, lists and
       margins on a 10G, a 1G and the host port
     - 7,216 judged, 3,461 discarded, no verdict differing from the model
     - the model of the interface specification
   * - longest copy kept and shortest copy discarded, 10G and 1G, four usable times each, offered
       to the permit unit with the time left of the window start
     - the longest kept gets its permit, the shortest discarded does not
     - the same
