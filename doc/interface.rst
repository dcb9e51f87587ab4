Truss-TSN interface specification
=================================

Truss-TSN is a store-and-forward Ethernet switch with twelve line ports and a host port. Frames are
received by the port MACs, cross into one core clock domain, are written into a shared buffer of
128-byte cells and are classified once their last byte has arrived. Each copy of a frame that is
to leave on a port is queued on one of eight class queues of that port and is sent by the port's
transmit MAC. This document states what is seen at the block's ports and registers. It is the
reference for the transaction-level model and for every test.

Terms
-----

A *frame* is the byte sequence from the first byte of the destination address to the last byte of
the frame check sequence (FCS). Its *length* counts those bytes. The preamble and SFD are not part
of a frame. Byte 0 of a frame is the first destination address byte. On every bus of the block
byte *n* of a word is carried in bits ``8n+7:8n``.

Ports are numbered 0 to 7 for the 10G ports, 8 to 11 for the 1G ports and 12 for the host port.
A build with fewer ports numbers its 10G ports first, then its 1G ports, then the host port (formal
build: 0 and 1, 2, host 3), and ``PORT_CTRL`` and every per-port index follow these numbers.
Classes are numbered 0 to 7, and class 7 has the highest priority. The queue of port *p* and class
*c* is number ``8p + c``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Frequency
   * - core
     - ``clk_core``
     - ``rst_core_n``
     - 533.33 MHz
   * - 10G receive, per port
     - ``xg_rx_clk[i]``
     - ``xg_rx_rst_n[i]``
     - 156.25 MHz
   * - 10G transmit, per port
     - ``xg_tx_clk[i]``
     - ``xg_tx_rst_n[i]``
     - 156.25 MHz
   * - 1G receive, per port
     - ``g_rx_clk[i]``
     - ``g_rx_rst_n[i]``
     - 125 MHz
   * - 1G transmit, per port
     - ``g_tx_clk[i]``
     - ``g_tx_rst_n[i]``
     - 125 MHz

All clocks are unrelated. Every reset is active low, may be asserted asynchronously and is
released inside the block through a two-stage synchronizer. The host port, AXI4-Lite and the
safety-island interface are in the core domain.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Domain
     - Description
   * - ``xgmii_rxd[i]``, ``xgmii_rxc[i]``
     - in
     - 64, 8
     - 10G receive
     - XGMII receive data and control, lane *n* in bits ``8n+7:8n`` and control bit *n*
   * - ``xgmii_txd[i]``, ``xgmii_txc[i]``
     - out
     - 64, 8
     - 10G transmit
     - XGMII transmit data and control
   * - ``xg_link_up[i]``
     - in
     - 1
     - asynchronous
     - link status of 10G port *i*
   * - ``gmii_rxd[i]``, ``gmii_rx_dv[i]``, ``gmii_rx_er[i]``
     - in
     - 8, 1, 1
     - 1G receive
     - GMII receive
   * - ``gmii_txd[i]``, ``gmii_tx_en[i]``, ``gmii_tx_er[i]``
     - out
     - 8, 1, 1
     - 1G transmit
     - GMII transmit
   * - ``g_link_up[i]``
     - in
     - 1
     - asynchronous
     - link status of 1G port *i* (port 8 + *i*)
   * - ``host_rx_t*``
     - in
     - 256 data, 32 keep
     - core
     - AXI4-Stream frames from the host, without FCS; ``tuser`` is ``host_rx_user_t``; after a
       core reset only a frame offered when the reset came is discarded (Host port, Reset)
   * - ``host_tx_t*``
     - out
     - 256 data, 32 keep
     - core
     - AXI4-Stream frames to the host, with FCS; ``tuser`` is ``host_tx_user_t``
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - core
     - AXI4-Lite slave for registers and tables
   * - ``wdg_service``
     - in
     - 1
     - core
     - watchdog service strobe from the safety island
   * - ``fault_ack``
     - in
     - 5
     - core
     - acknowledge per fault class
   * - ``fault_line``
     - out
     - 5
     - core
     - fault line per class: corrected (0), uncorrectable (1), timing (2), stream (3), watchdog (4)
   * - ``fault_rec_valid``, ``fault_rec_ready``, ``fault_rec``
     - out, in, out
     - 1, 1, 104
     - core
     - fault-record FIFO read port (``fault_rec_t``)
   * - ``port_isolated``
     - out
     - 12
     - core
     - isolation status of each line port

The struct types named above are defined in the package ``tsn_pkg`` (``rtl/pkg/tsn_pkg.sv``), which
is part of this specification.

Receive
-------

XGMII
~~~~~

A frame starts with the start control character (``0xFB``) in lane 0 or lane 4, followed by six
preamble bytes ``0x55`` and the SFD ``0xD5``. It ends at the terminate control character (``0xFD``),
which may be in any lane. A frame is received with an error if an error control character
(``0xFE``) or any other control character appears before the terminate, or if a preamble byte is
not ``0x55``. A frame with no byte between the SFD and its terminate is received with an error as
well. Idle (``0x07``) is expected between frames. There is no minimum inter-packet gap on
receive beyond the start and terminate characters, and back-to-back frames at the XGMII minimum
of five idle bytes plus the deficit idle count are received without loss. A start may follow the
terminate in the same word, and a start in a frame that has not ended ends that frame with an
error and begins the next one.

GMII
~~~~

A frame is the bytes with ``gmii_rx_dv`` high after the preamble and SFD (``0xD5``). ``gmii_rx_er``
high in any byte with ``gmii_rx_dv`` marks the frame errored. The first byte with ``gmii_rx_dv``
that is not ``0x55`` is the delimiter, so the preamble may be short.

Checks and drops
~~~~~~~~~~~~~~~~

Every received frame is checked, and is discarded without being forwarded when any of the
following holds. Each discard is counted by reason in the receive counters of the port.

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason counted
   * - the FCS does not match
     - FCS error
   * - a receive error (XGMII error or control character, GMII ``rx_er``, an XGMII preamble byte
       other than ``0x55``)
     - receive error
   * - the delimiter is neither the SFD nor a defined SMD code (on GMII a wrong preamble byte is
       such a delimiter)
     - SMD error of the MAC merge counters (table port 13, select 1), not a receive error
   * - length below 64 bytes
     - length
   * - length 1,523 to 1,535 bytes
     - length
   * - 1,536 bytes reached without the frame ending
     - oversize cut
   * - the port is disabled (``port_enable``)
     - filtered
   * - the buffer's admission refuses every copy
     - admission

A frame that reaches 1,536 bytes without an end is cut there. The remainder of that frame, up to
the next start, is discarded, so an endless frame never holds more than twelve cells. Each cut is
also counted toward babbling-port isolation.

A frame dropped by these checks updates no learning entry and uses no queue.

Forwarding
----------

Every frame that passes the receive checks is forwarded by its destination address (DA).

VLAN-unaware mode
~~~~~~~~~~~~~~~~~

With ``vlan_aware`` clear (the reset value), tags are not interpreted for membership. Every
enabled port is a member, and frames leave with exactly the bytes they arrived with. The VID used
for learning and lookups is zero.

VLAN-aware mode
~~~~~~~~~~~~~~~

With ``vlan_aware`` set, the frame's VID is the VID of its outer tag (TPID ``0x8100`` or
``0x88A8``). An untagged or priority-tagged frame (VID 0) takes the port VID (``pvid``) of its
ingress port. The priority is the PCP of the outer tag, or the port's ``default_pcp`` for an
untagged frame. The VLAN table entry of the VID gives the member set and the untagged set. With
``ingress_filter`` set on the ingress port, a frame whose ingress port is not a member is dropped
(filtered). The egress set is restricted to the member set. On egress, a frame that arrived tagged
leaves untagged on ports in the untagged set, and a frame that arrived untagged leaves with a tag
(TPID ``0x8100``, the frame's PCP, DEI 0, the frame's VID) on ports outside the untagged set. A
VID whose entry is not valid has no members.

Destination
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Destination address
     - Egress set before restriction
   * - unicast, learned or static entry for (DA, VID)
     - the entry's port
   * - unicast, no entry
     - flood
   * - broadcast
     - flood
   * - multicast with a static group entry for (DA, VID)
     - the group's port mask
   * - multicast without an entry
     - flood

The flood set is every enabled line port with its link up, and the host port when it is enabled.
The egress set never contains the ingress port, a disabled port or a port whose link is down or
whose transmit domain is in reset. A unicast frame whose entry points to its ingress port has
an empty egress set. A frame with an empty egress set is discarded and counted under drop reason 0
(empty egress set).

Learning and aging
~~~~~~~~~~~~~~~~~~

For each frame that passes the receive checks, policing and the VLAN ingress filter, whose ingress
port has ``learn_enable`` set and whose source address (SA) is
unicast, the entry for (SA, VID) is created or refreshed with the ingress port. An existing dynamic
entry on another port moves to the ingress port. Static entries are never changed by learning and
never age. Such a frame learns even when it is then dropped for an empty egress set, in fail-safe,
by admission or by recovery. Direct host frames and frames dropped before forwarding do not learn.
The table holds
4,096 entries in 1,024 sets of four. A new address takes the lowest free way of its set, else the
lowest dynamic way that has not been refreshed since the last aging visit, else the lowest
dynamic way. A set of four static entries learns nothing. Frames are classified in the order of
their last bytes, and a frame is forwarded by every entry that an earlier frame learned.

The set of a key is a fold of the 60-bit key {VID, MAC}: bit *i* of the 10-bit set index is the
XOR of the key bits whose position modulo 10 is *i* (the VID is 0 in VLAN-unaware mode, and the
first octet of the MAC is in key bits 47:40).

Aging is a sweep over the sets that visits one set every ``age_period`` core cycles while
``age_enable`` is set (a visit waits for an idle table slot). A dynamic entry that has not been
refreshed since the sweep's previous visit of its set is removed. An entry is therefore removed
between one and two sweep periods after its last refresh, where a sweep period is
``1024 * age_period`` core cycles. An aging visit also writes back the corrected words of its set.

The visit timer restarts whenever ``age_enable`` is clear, and the first visit is due in the first
cycle in which the unit sees ``age_enable`` set. The sweep itself continues from the set after the
last one visited. A new ``age_period`` applies at once. When it is lowered below the cycles still
to wait, the next visit is due ``age_period`` cycles after the unit sees the new value, so a
lowered period never waits out the remainder of the old one.

Class
~~~~~

The class of a frame is ``pcp_class[pcp]``, with the PCP as given above. In VLAN-unaware mode the PCP
is that of the outer tag, or ``default_pcp`` of the ingress port for an untagged frame.

Buffer and admission
--------------------

The buffer holds 8,192 cells of 128 bytes. A frame of length *L* uses ``ceil(L / 128)`` cells,
shared by all its copies. Up to 16,384 copies can be queued. Admission decides for each port of the
egress set whether a copy is queued, using the limits below. The counts include every copy that
has been admitted and not yet completely sent or flushed.

.. list-table::
   :header-rows: 1

   * - Check, for a frame of *n* cells
     - A copy to queue *q* on port *p* is admitted if
   * - queue
     - cells of queue *q* + *n* <= ``queue_cell_limit``
   * - port
     - cells of port *p* + *n* <= ``port_cell_limit``
   * - buffer
     - cells in use, including the frame's own, <= ``total_cell_limit`` (else no copy of the
       frame is admitted)
   * - copy descriptors
     - copies passing the queue and port checks <= free copy descriptors - reserved -
       ``copy_reserve`` (else no copy of the frame is admitted)

The checks of a frame see the counts of every frame admitted before it. A frame with no admitted
copy is discarded and counted in the buffer's drop counters. A copy that is not admitted while
others are is not counted.

A frame takes its cells as it arrives, before admission. A cell that arrives while every cell of
the buffer is owned is not stored, and its frame is cut there and dropped. The cells the frame has
written return to the free pool, and the rest of the frame is discarded up to its end. A cut frame
is counted under admission in the buffer's drop counters and as abandoned at its port (receive
counters and statistics).

Release of cells
~~~~~~~~~~~~~~~~

A queued copy holds every cell of its frame and its copy descriptor until it is released. A cell
is free again when every copy of its frame has released it. A copy is released exactly once, for
one of these reasons:

- the transmit MAC reports the copy's frame sent completely;
- the MAC reports the frame aborted after it started (link down, transmit reset, underrun or an
  error end);
- the copy is flushed before it started (link down, transmit reset);
- the copy is dropped before it started (an uncorrectable cell or an FCS mismatch).

Reading a cell never releases it. A copy that is withdrawn from a TX FIFO, or abandoned in the
middle of its frame, keeps its cells. It returns to the head of its queue together with every
unstarted copy behind it in the same FIFO, in their original order, and is read again from its
head cell (section "Withdrawal and abandon"). A dropped frame that was never queued (bad FCS,
length, filtering, admission) returns its cells from its pending cell list, without a release.

The scheduler keeps, for each TX FIFO, the copies it has taken from the queues in the order it
took them, up to eight. A context with eight copies held takes no further copy. The transmit MAC
reports every frame whose first beat entered its FIFO exactly once, when the frame leaves the
FIFO, through a clock-crossing FIFO of eight entries. Reports of one FIFO arrive in the order in
which the frames were written, so the scheduler matches each report with the oldest copy whose
first beat it saw written and has not yet matched. Only a copy whose cells were read for the
editor can have a first beat in the FIFO. A flush marker is a beat of its own, never written in
place of a beat of a frame, and gets no report. A copy is released as follows:

.. list-table::
   :header-rows: 1

   * - Copy
     - Released
   * - every cell read as a discard (flushed at dequeue or while read), no beat sent to the editor
     - after its last read returns
   * - beats edited, but the editor wrote no first beat (dropped before its start)
     - at the editor's end of frame
   * - first beat written to the FIFO
     - at the MAC's report, and not before the editor's end of frame
   * - first beat written, and the FIFO then cleared by a transmit reset
     - at the editor's end of frame, without a report
   * - any copy of the host port, which has no MAC yet
     - at the editor's end of frame

.. list-table::
   :header-rows: 1

   * - Report (``tx_report_e``)
     - Frame
   * - ``ReportSent``
     - sent completely
   * - ``ReportAborted``
     - started and ended with an error (underrun, error beat, flush marker)
   * - ``ReportDiscarded``
     - dropped unstarted (error on its first beat, or ahead of a flush marker)
   * - ``ReportWithdrawn``
     - withdrawn unstarted or abandoned after its start, for return to its queue

While the beat crossing of a FIFO is cleared by a transmit reset, the MAC asserts ``tx_lost``
for that FIFO and drops its reports. Every held copy whose first beat was written before then
is treated as lost and released without a report, because its frame left the FIFO with the
clear. Reports that arrive afterwards belong to frames written after the clear.

While a transmit reset is held, the crossing stays cleared and ``tx_lost`` stays asserted, so
every copy of the port is released without a report. A copy whose frame the editor has open when
the reset starts is released once the flush marker written at the start of the reset has closed
that frame. The copies behind it and the queued copies, which are flushed at dequeue, follow in
order, so the free cell count returns to its idle value while the reset is still held.

The release path follows these rules. Leaving out any one of RP-1, RP-2, RP-4 to RP-8 or RP-10
makes a model of the release path fail (verification plan, "Release path models").

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - Rule
     - Release path
   * - RP-1
     - The scheduler sends one release request per copy (``release_req_t``: the copy, its queue
       and its head cell), and only when no read of the copy is outstanding and none will be
       issued.
   * - RP-2
     - A frame that has started is released only by the MAC's report of that frame (sent or
       aborted), never by a flush. A flush releases the queued copies and the unstarted copies of
       the TX FIFOs. Otherwise a flush that crosses a report on its way releases the copy twice.
   * - RP-3
     - The release walk handles one copy at a time. It releases one cell per release slot, from
       the head cell along the link RAM. Release slots are the write-slot cycles (even cycles),
       because the link RAM read port serves cell reads in the read slots.
   * - RP-4
     - The walk takes the cell count and the copy count once, at its start, and keeps both to its
       end. They come with the request (``num_cells``, ``copy_count``), which the scheduler took
       from the frame descriptor at dequeue while the copy held the head cell. The last copy
       frees the head cell in its first step, and the next frame to take that cell rewrites the
       descriptor.
   * - RP-5
     - Each step reads the release count and the link of its cell in the same slot. The next cell
       is then known before the cell can be freed, taken by a new frame and have its link
       rewritten.
   * - RP-6
     - A step increments the release count of its cell. The step that makes it equal to the copy
       count frees the cell and writes the count back to zero. Allocation does not write the
       release count, because steps write it in the same cycles. The post-reset walk and the
       freeing step leave every free cell with a count of zero.
   * - RP-7
     - The count read of a step misses the write of the step in the previous release slot, so a
       step of the same cell takes the count from the previous step. This happens when two copies
       of a one-cell frame are released back to back.
   * - RP-8
     - A step that frees a cell has the write port of the free cell FIFO. A cell of a dropped frame
       waits for a slot in which no cell is freed.
   * - RP-9
     - The copy descriptor and the copy's queue and port cell counts are returned after the walk's
       last step.
   * - RP-10
     - Copies withdrawn or abandoned together return to the head of their queues in the order in
       which they were dequeued. A withdrawn copy returns alone. The copies of an abandon return
       newest first, so that copies of one queue reach its head in their original order.

Release walk model
~~~~~~~~~~~~~~~~~~

The pipeline model of the release path (``bufmgr_pipe``, checked by ``make model``) fires one
rule per core cycle. A request carries the head cell and both counts. The walk issues the count and
link reads of one cell in a release slot and executes the step in the next release slot, where it
issues the next cell from the link it read. The count bypass of RP-7, the zero write at free, the
free cell FIFO in its true order and the drop walker that yields to a freeing step are modeled as
built. Copies read their cells through the link RAM, and a copy asks once for its release, for its
MAC's report, a flush or a drop, after its last read. The model checks that every read and every
release step is of a cell its frame still owns, that every cell is either owned or in the free
FIFO exactly once, that every free cell has a count of zero, that a frame whose copies have all
asked for release has a walk under way until its last cell is free. A cycle can always be
taken, so the deadlock check of the checker proves nothing here.

With every rule kept the model finds no error at 3 cells, 2 frames of up to 2 cells, up to 2
copies and 2 pending requests. Each rule left out gives the counterexample below, and each
counterexample is a directed case.

.. list-table::
   :header-rows: 1

   * - Rule left out
     - Counterexample
     - Test
   * - RP-1 (release after the last read)
     - A copy asks for its release before reading. The walk frees the cell, and the copy then reads
       a freed cell.
     - ``unit-egress``, link loss and transmit reset while a copy is half read, release request
       checked against the copy's reads
   * - RP-6 (zero at free)
     - The allocation that would zero the count collides with a release step on the count RAM
       write port.
     - ``unit-bufmgr``, a cell freed by a walk and taken by a new frame while the walk runs,
       released again with the new frame's copy count
   * - RP-7 (count bypass)
     - Two copies of a one-cell frame are released back to back. The second step reads the count
       before the first step's write, and the cell is never freed.
     - ``unit-bufmgr``, bypass
   * - RP-8 (freeing step first)
     - A dropped frame's cell and a freed cell are pushed into the free cell FIFO in one cycle.
     - ``unit-bufmgr``, random traffic with a drop push held behind a freeing step

The model leaves out the queues, the copy descriptors, the copy order within a context and the
reason for a release, which the message model covers. Cell reads are atomic steps between cycles,
because the link words of a linked frame do not change until the frame is freed. Reads of the
data banks, the frame descriptor, RAM errors, scrubbing and the post-reset walk are not modeled,
and the model starts with every count at zero and every cell in the free FIFO in order.

Transmit and scheduling
-----------------------

Each port transmits from its eight class queues in strict priority. Between frames the highest
class with a queued copy is sent next. Frames of one class on one port leave in the order in which
their last bytes arrived. A frame is sent with the bytes it arrived with, except for the tag edits
of VLAN-aware mode.

An edited frame gets a new FCS. The original FCS is checked over the buffered bytes for every
frame, edited or not. A frame that fails that check, or hits an uncorrectable buffer error, is
not sent if none of its bytes has left yet, and otherwise ends with an error (XGMII ``/E/`` in place
of the terminate, GMII ``tx_er``) and an FCS that does not match. Either way it is counted as an
egress drop and raises an uncorrectable fault. An edited frame shorter than 64 bytes is padded with
zero bytes before its FCS to 64 bytes.

On XGMII a frame starts in lane 0 or lane 4 with ``0xFB``, six ``0x55`` and ``0xD5``. The gap between
frames follows the deficit idle count, so that the average gap is 12 bytes and no gap is shorter
than 9 bytes. On GMII the gap is 12 bytes and the preamble is seven ``0x55`` and ``0xD5``.

The transmit MAC starts a frame when its start threshold (8 beats on the 10G ports, 4 on the 1G
ports, see "Guard band" under egress scheduling) or the whole frame is in its FIFO, so a frame
never underruns unless the core stops supplying beats. An underrun ends the frame with an
error as above and is counted. A frame that the transmit MAC ends with an error before the encoder
has taken its preamble is dropped whole by the MAC merge sublayer, so no part of it reaches the
MII.

When a port loses its link, the core writes a flush marker into both TX FIFOs of the port behind
everything it has read for them. The MAC then ends the frame on the wire with an error, discards
every beat up to and including the marker, whether or not its frame has a start permit, and
cancels the permits it holds. A transmit reset gets a marker when it starts, which closes any
frame the editor holds open and is dropped by the MAC, and another once it has ended, because beats
read before the reset can reach the emptied FIFO after it. The frame on the wire is ended
within 1 µs of the link loss. A frame read before the link loss or the reset is never started
after the marker. Its copy is released once, when the MAC reports it aborted or discarded, or
without a report when a transmit reset has emptied the FIFO. A port stays down until every copy
held for it has been released.

Withdrawal and abandon
~~~~~~~~~~~~~~~~~~~~~~

A frame that waits in its TX FIFO for its start permit when the gate of its class closes is
withdrawn, so that it does not block the other classes of its MAC. The scheduler withdraws a frame
only if the gate of its class was open at some point while the frame waited, and only once every
permit sent to that FIFO has been used. It then sends a withdraw pulse to the FIFO in place of the
permit, and no further permit until the MAC has reported the frame. The MAC discards the next
frame that reaches the head of the FIFO, which is the withdrawn one, and reports it
``ReportWithdrawn``. The copy returns to the head of its queue, and the queue is not dequeued while
the copy is away. Frames of other classes can be selected for the MAC in the meantime. They wait
behind the withdrawn frame and get their permits once it has been reported.

A preempted remainder that cannot be finished before the gate of its class closes is abandoned,
and so is a preemptable frame that the MAC merge sublayer has taken but not started when its gate
closes, if the frame is to leave with SMD-S. A frame that it sends whole with an SFD is not
abandoned (see "Frame preemption"). The MAC merge sublayer signals the abandon to the transmit MAC while the frame is held. The MAC
drops the rest of the frame and reports it ``ReportWithdrawn``. From then on it withdraws every
frame that reaches the head of that FIFO, whether or not it has a permit, and drops every permit
it receives, until the core resumes the FIFO. Reports arrive in FIFO order and a withdrawn frame
has no permit, so the scheduler takes a ``ReportWithdrawn`` that arrives while a permitted frame
of the FIFO is still unreported as an abandon. It then selects no frame for that MAC and sends no
permit to it. Once every copy held for the FIFO has returned to its queue or been released, it
sends the resume pulse and waits 15 core cycles before it selects for that MAC again, so that the
pulse reaches the MAC ahead of the next frame. The copies of the FIFO return newest first.

A transmit MAC also reads the gate of the frame's class when it starts a frame. The scheduler
sends the class of the permitted frame with each permit (``tx_permit_class``), and the MAC takes it
when the permit arrives. If the MAC's synchronized gate state of that class is closed at the start,
for example because a clock step has closed every gate after the permit was sent, the frame is not
started. The MAC sends its start event, reports it ``ReportWithdrawn`` and then behaves as after an
abandon, so the scheduler returns the copy and resumes the FIFO. The port lists run ahead of the
MII by a lead that covers the synchronizer and the output pipeline of the MAC (see "Timing" under
gate control lists), so the state that the MAC reads at the start is the state of the gate at the
MII when the frame's first byte arrives there. A frame permitted just before a clock step
therefore starts at the MII no later than the lead after the gate unit has closed its gate for
the realignment.

A returned copy keeps its cells, its copy descriptor and its share of the queue and port cell
counts, and is read again from its head cell in a later window of its class. It is released once,
when the MAC reports the resent frame. A flush (link loss or transmit reset) ends a withdrawal or
an abandon, and the frames concerned are discarded and released like every other unstarted frame.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Width
     - Meaning
   * - ``tx_withdraw``
     - scheduler, transmit MAC
     - 2 per line port
     - one-cycle pulse in the core clock domain: withdraw the next frame that reaches the head of
       the FIFO
   * - ``tx_abandon``
     - MAC merge, transmit MAC
     - 1 per line port
     - one-cycle pulse in the transmit clock domain while the preemptable frame is held between
       mPackets, or taken but not started: abandon the rest of it
   * - ``tx_resume``
     - scheduler, transmit MAC
     - 2 per line port
     - one-cycle pulse in the core clock domain: the FIFO leaves the state entered at an abandon
   * - ``tx_permit_class``
     - scheduler, transmit MAC
     - 3 bits per FIFO
     - class of the latest permit of the FIFO, held until the next permit
   * - ``tx_report`` = ``ReportWithdrawn``
     - transmit MAC, scheduler
     - 2 bits per FIFO
     - the frame left the FIFO unsent or abandoned, and its copy returns to its queue
   * - ``requeue_valid``, ``requeue_ready``, ``requeue_req``
     - scheduler, buffer manager
     - 1, 1, ``release_req_t``
     - the copy (``copy``) returns to the head of its queue (``queue``); ``head_cell``,
       ``num_cells`` and ``copy_count`` are carried but not used

The host port has no transmit MAC and withdraws nothing.

Frames too long for their windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A copy that can never get its start permit would stay at the head of its queue for good and stop
every frame behind it. The scheduler therefore judges each copy when it dequeues it for its MAC,
which is when the copy has reached the head of its queue and its class is eligible, and discards a
copy that is too long for its class. A discarded copy is not written to the TX FIFO. Its copy is
released once, it is counted as a transmission overrun of its port, and the frames behind it
leave in order. A class whose gate never opens is never eligible, so its frames stay queued as
the list asks.

Every test below uses the egress length *L* of the copy, which is the same length that the guard
band uses (see "Guard band" under egress scheduling): the frame with FCS after the editor's tag
insertion or removal for this port and stream, padded to 64 bytes. Two copies of one frame can
therefore be judged differently on two ports.

Maximum SDU
^^^^^^^^^^^

Each port has a maximum SDU per class (queueMaxSDU of IEEE 802.1Q scheduled traffic), set in
table port 3, select 3. The SDU of a copy is *L* - 16, the egress frame without its addresses
and FCS. A copy is too long when its maximum SDU is not 0 and *L* - 16 is greater than it. The
value 0, which is the value after reset, sets no limit.

Usable time of a class
^^^^^^^^^^^^^^^^^^^^^^

When a swap of a port list is requested, the gate unit walks the admin list once and finds for
each class the usable time *U* of the cycle that the list will execute. The host port's list is
walked as well. Stream gate lists are not walked.

The executed cycle is made of segments. Entries run in order from the start of the cycle, each
for its interval. An entry that would end past the cycle time is cut at the cycle time, the
entries after it are not executed, and the last executed entry lasts until the cycle ends. The
segment after the last one is segment 0 of the next cycle. For a segment *i* let *D*\ :sub:`i` be
its length in the executed cycle and *E*\ :sub:`i` its length as seen from the segment before it,
which is its interval cut at the cycle time but not extended to the end of the cycle.

*U* of a class is the largest value, over the segments *i* in which the class is open, of
*D*\ :sub:`i`, plus *E*\ :sub:`i+1` when the class is also open in the next segment. This is the
largest ``gate_left`` that the class can show at the start of a segment, because ``gate_left``
looks two list events ahead. Open segments beyond the second are not added, since no permit can
count on them. *U* is saturated at 65,535 ns, and 65,535 also stands for a class that is open in
every segment, whose ``gate_left`` is then always 65,535 (no close). *U* is 0 for a class that is
closed in every segment.

The walk also finds for each class the preemptable usable time *P*, which is used for a class
marked preemptable in the MAC merge configuration. *P* is the longest time in the executed cycle,
over consecutive segments and across the cycle end, during which the class is open and the list's
hold is released. The hold of a segment
is that of the list operations up to it, with the hold at the cycle start taken from the last
executed entry whose operation is set and hold or set and release (released when there is none).
*P* is saturated at 65,535 ns like *U* and is 0 when there is no such time.

Before the first swap of a port list, and until the walk of a committed list has ended, a port
has no usable-time limit. The walk reads each executed entry once, in RAM read cycles that the
list engines and table reads leave free, and the walks of the port lists are served one at a
time. Thirteen walks of 256-entry lists take about 3,400 core cycles when the RAMs are free, far
less than the lookahead of the change time.

Window rule
^^^^^^^^^^^

With *U* from the list in force, a copy of class *c* is too long for its window when *U* is neither
0 nor 65,535 and

   *L* + 8 + *M* + *S* > *B*\ (*U* - 19)

where *M* is the permit margin of the port, *S* is 15 at 10G and on the host port and 2 at 1G, and
*B*\ (*t*) converts a time of *t* ns into byte times as the guard band does: *t* + *t* / 4 at 10G
and on the host port, *t* / 8 at 1G, each division rounded down. The 19 ns are the most by which
the first ``gate_left`` of a window can fall short of *U*. They cover the 16 ns by which
``gate_left`` is shortened and up to 3 ns more, because ``gate_left`` is counted from the gate
unit's time in whole nanoseconds one core cycle after the list has changed its state. The test is
the permit test at the start of the best window with no frame ahead on the wire and the start
threshold of the frame written (*A* = *R* = 0). A copy that passes it gets its permit in that
window when nothing else is on the wire, at every phase of the open against the core clock.

While preemption is active on the port and the class is preemptable, a copy is also too long when
*P* is neither 0 nor 65,535 and

   *L* + 8 + *M* + *S* + *H* + 24 > *B*\ (*P* - 19)

where *H* is the hold lead of the port in bytes and 24 is the overhead of one resumed fragment.

The list in force is the operational list. While a swap of the port list is pending, a copy is
too long only when it is too long under both the operational and the admin list, and nothing is
discarded by the window rule until the walk of the admin list has ended. From the change time on,
the new list alone decides, except that a copy judged in the first five core cycles after the
change time is still judged as during the pending swap, because the limits reach the scheduler
through registers.

A copy that is too long under the maximum SDU or under the window rule is discarded. Copies that
are dequeued while the port is down are flushed as before and are not counted as overruns.

.. list-table:: Numbers for the window rule, permit margin 16
   :header-rows: 1

   * - Port
     - *U*
     - Longest *L* kept
   * - 10G
     - 1,000 ns
     - 1,187 bytes
   * - 10G
     - 400 ns
     - 437 bytes
   * - 1G
     - 10,000 ns
     - 1,221 bytes
   * - 1G
     - 5,000 ns
     - 596 bytes

Registers
^^^^^^^^^

.. list-table:: Maximum SDU, table port 3, select 3, index = port
   :header-rows: 1

   * - Bits
     - Field
     - Reset
   * - 16 *c* + 15 : 16 *c*
     - maximum SDU of class *c* in bytes, 0 for no limit
     - 0

The entry is read and written whole. A write applies to copies judged two core cycles or more
after the request.

Discards are counted per port as transmission overruns in bits 127:96 of the transmit counters
(table port 3, select 0), in the cycle after the copy is judged. The usable times of each port
list can be read from table port 10, select 7, and the swap status shows whether they are in use
(see "Usable times" under gate control lists).

Timestamps
----------

Every frame's ingress timestamp is the PTP time of its SFD at the receive MII, to within 4 ns.
The egress timestamp of a frame sent with a timestamp request is the PTP time of its SFD at the
transmit MII, to within 4 ns. Time is 48 bits of seconds and 32 bits of nanoseconds, advanced
every core cycle by the programmed increment.

The SFD time at the MII is defined from the rising clock edge at which the MII word or byte that
carries the SFD is sampled. On receive this is the edge of ``xg_rx_clk`` or ``g_rx_clk`` at which
the block registers the word. On transmit it is the edge of ``xg_tx_clk`` or ``g_tx_clk`` that
follows the edge at which the block drives the word, which is the edge at which the PHY samples
it.

.. list-table::
   :header-rows: 1

   * - Speed
     - SFD time
   * - 10G, start character in lane 0
     - sampling edge of the word that holds the start character, plus 5.6 ns (SFD in lane 7)
   * - 10G, start character in lane 4
     - sampling edge of the word after the one that holds the start character, plus 2.4 ns (SFD
       in lane 3)
   * - 1G
     - sampling edge of the SFD byte, the eighth byte with ``gmii_rx_dv`` or ``gmii_tx_en`` high

At 10G byte lane *n* of a word is taken to cross the MII 0.8 *n* ns after the word's sampling
edge, the serial position of the byte on a 10 Gb/s line. Both 10G rows therefore equal the
sampling edge of the start word plus 0.8 ns for each byte from the start character to the SFD
(the start lane plus seven). At 1G the SFD time is the sampling edge of the SFD byte itself,
seven 8 ns byte times after that of the first preamble byte.

The PTP time of a core cycle is the clock value in that cycle (``ptp_now`` and its fraction),
which a clock read requested in the cycle before returns (Time unit tables). The PTP time of an
instant is that of the core cycle begun by the last rising edge of ``clk_core`` at or before the
instant, plus the increment multiplied by the fraction of the core clock period elapsed since
that edge.

The time unit takes the PTP time in the core cycle in which a port's SFD event leaves its
crossing and subtracts a fixed offset, the time from the SFD at the MII to that cycle. The offset
has three parts, all fixed by the design:

* The port pipeline, from the SFD sampling edge to the port clock edge that pushes the event into
  the crossing. On receive at 10G these are four 6.4 ns periods (input register, the register of
  the previous word that the start detection needs, the SFD register and the MAC merge
  register), at 1G three 8 ns periods (input register, SFD register, MAC merge register). On
  transmit the event is raised at the edge that launches the word with the SFD, and so is pushed
  at the edge at which the PHY samples it, which adds nothing.
* The crossing. The event's Gray write pointer passes three synchronizer stages in the core
  domain, and the event is taken in the cycle in which the last stage shows it. The first core
  edge after the push comes 0 to 1.875 ns later, 0.9375 ns on average, and two core periods
  follow, so the crossing adds 4.6875 ns.
* The lane. At 10G the SFD of a word sampled at the edge of lane 0 crosses the MII 0.8 ns for
  each lane later than the edge, so 0.8 ns times the lane of the SFD is subtracted from the
  offset. At 1G every byte has its own edge and there is no lane term.

.. list-table::
   :header-rows: 1

   * - Path
     - Port pipeline
     - Crossing
     - Lane term
     - Offset
   * - receive, 10G, SFD in lane 7
     - 25.6 ns
     - 4.6875 ns
     - -5.6 ns
     - 24.6875 ns
   * - receive, 10G, SFD in lane 3
     - 25.6 ns
     - 4.6875 ns
     - -2.4 ns
     - 27.8875 ns
   * - receive, 1G
     - 24 ns
     - 4.6875 ns
     - none
     - 28.6875 ns
   * - transmit, 10G, SFD in lane 7
     - 0
     - 4.6875 ns
     - -5.6 ns
     - -0.9125 ns
   * - transmit, 10G, SFD in lane 3
     - 0
     - 4.6875 ns
     - -2.4 ns
     - 2.2875 ns
   * - transmit, 1G
     - 0
     - 4.6875 ns
     - none
     - 4.6875 ns

Every SFD event carries a 4-bit frame tag, which ties the timestamp to its frame. On receive the
MAC numbers the frames of each stream, and the tag rides on every cell of the frame. A frame is
given the capture of its own tag, and a frame whose capture was lost is marked as having no
timestamp. On transmit the record side of the host port numbers the frames written into each TX
FIFO in write order. The tag rides on the first beat (``tx_beat_t.tag``) through the TX FIFO, and
the MAC returns it with the SFD event of the frame when it starts. A request is kept under the
tag of its frame until that event comes. A frame that is flushed, withdrawn or discarded before
its first byte makes no event, and its request can never be taken by another frame.

The encoder raises an SFD event for the SFD of a whole frame and for the SMD-S of a preemptable
frame, not for a continuation, verify or respond mPacket. Because the MAC merge can hold the first
words of a preemptable frame while express frames are sent, the transmit MAC keeps the tags of
each TX FIFO in a queue of four. A tag is queued when the first word of its frame leaves the FIFO.
The MAC merge marks every start it passes to the encoder with the FIFO its frame was taken from,
and the encoder returns the mark with the SFD event. The event takes the oldest tag in the queue
of that FIFO, because the frames of one FIFO start in the order they were taken. Frames of the two
FIFOs can pass each other, also across a change of the preemption status, and each still takes
its own tag. The stream bit of the event names the FIFO, not the code on the wire. An event that
finds the queue of its FIFO empty carries the tag of the last frame started from that FIFO. A frame that the MAC merge drops
or abandons before the encoder has taken its preamble takes its tag out of the queue, and the
queues are emptied while the port's link is down, so a frame dropped without its start cannot
shift the tags of later frames.

The part of the first crossing period that is not known makes the error of every timestamp lie
between -0.9375 ns and +0.9375 ns. A first synchronizer stage that resolves late in silicon adds
one core period, which puts the error at up to +2.8125 ns. The offsets are held in units of
2\ :sup:`-16` ns, so rounding adds less than 0.001 ns.

Safety interface
----------------

Every unit reports faults as events with a class, a unit number and an index. Each class line
rises within 64 core cycles of an event of its class and stays high until the island
acknowledges the class. Each event is also written, with the PTP time, into a 64-entry record
FIFO that the island reads. Events that find the FIFO full are counted, and a sticky overflow flag
is set.

A corrected or uncorrectable event of a protected store names the word or entry that erred in
its index. The indexes of every store that holds configuration, table, buffer or FRER state are
listed below. The unit chapters describe the stores, and the other events of each unit are given
there.

.. list-table:: Fault indexes of protected storage
   :header-rows: 1
   :widths: 8 52 40

   * - Unit
     - Storage
     - Index
   * - 0
     - configuration registers
     - byte offset of the register
   * - 1
     - ingress arbiter frame records
     - record address (source × 2 + parity)
   * - 1
     - receive counters
     - 0x0100 + port
   * - 2
     - stream identification hash ways, both copies
     - set × 4 + way
   * - 2
     - stream identification overflow CAM
     - 1,024 + entry
   * - 3
     - stream map, wildcard row
     - stream handle, 0x0400
   * - 3
     - filter configuration, filter counters
     - 0x1000 + filter, 0x2000 + filter
   * - 3
     - blocked states
     - 0x4000 + filter
   * - 3
     - meter configuration, meter state
     - 0x5000 + meter, 0x5100 + meter
   * - 3
     - isolation policy
     - 0x7000
   * - 4
     - FDB
     - set × 4 + way
   * - 4
     - VLAN table
     - 0x4000 + VID
   * - 4
     - multicast group table
     - 0x8000 + group
   * - 5
     - cell banks, link RAM, release counts, frame records
     - cell (the frame record of a frame is at its first cell)
   * - 5
     - free cell FIFO, free copy FIFO
     - FIFO position (RAM address)
   * - 5
     - copy descriptors (head cell and next copy)
     - copy
   * - 5
     - queue state (head, tail, copy count), queue cell counts
     - queue (port × 8 + class)
   * - 5
     - port cell counts
     - port
   * - 6
     - FRER recovery state, configuration and counters
     - 0x4000 + RAM bits (state 0x400, configuration 0x800, counters 0x1000) + instance
   * - 6
     - FRER replication lists, stream entries and sequence generation
     - 0x8000 + RAM bits (replication 0x400, stream 0x800, sequence 0x1000) + stream handle
   * - 7
     - transmit counters
     - 0x0400 + port
   * - 8
     - editor input RAM
     - 0x0400
   * - 9
     - transmit timestamp records
     - record address
   * - 10
     - fault-record FIFO
     - record address
   * - 10
     - fail-safe marks
     - 0x0100 + word
   * - 10
     - residence thresholds
     - 0x0200 + queue
   * - 10
     - statistics counters
     - 0x0400 + port × 16 + kind
   * - 12
     - gate list RAMs
     - list number
   * - 13
     - host timestamp records
     - record address

A FRER event sets the bit of every RAM of the instance or stream that erred in the same read. The
buffer manager sends one event per cycle. When several of its RAMs err together, it sends the
uncorrectable errors first, each RAM in turn, and a second error of one RAM and class that arrives
before the first has been sent is merged into it under the first index. The gate unit sends up
to two events per cycle, and an error in every list RAM in one cycle together with a comparator
disagreement is recorded within 64 core cycles of the read.

Event budgets
~~~~~~~~~~~~~

The safety unit takes at most one event per source and cycle into a holding queue of that source.
The queue heads are written into the record FIFO round robin, one record per cycle, and source 15
is written on a port of its own in every cycle. Every record carries the PTP time of the cycle in
which its event was on ``fault_in``, however long it waited. A source must send no more events in
any 128 consecutive core cycles than its budget below, which is the depth of its queue. Each
budget is the largest number of events that the errors found by one use of the source's storage
can raise, because every source sends the events of one use one per cycle from flags or holding
registers of its own.

.. list-table:: Event budgets of the fault sources
   :header-rows: 1
   :widths: 8 26 10 56

   * - Source
     - Unit
     - Budget
     - Events of one use
   * - 0
     - register block
     - 3
     - an error in one register codeword, a voter disagreement and a table time-out
   * - 1
     - ingress arbiter
     - 4
     - a frame record read, an overlong frame, a scrub read and a counter word
   * - 2
     - stream identification
     - 9
     - a lookup reads four ways in two copies, and the CAM check reads one entry
   * - 3
     - PSFP
     - 8
     - one event of each of its eight fault inputs (stream map, wildcard row, filter, meter,
       counters, isolation state, isolation policy, blocked states)
   * - 4
     - forwarding
     - 6
     - a lookup reads four FDB ways, and a frame reads a VLAN entry and a group entry
   * - 5
     - buffer manager
     - 8
     - the four banks of a cell row and four other RAMs read in the same cycle
   * - 6
     - FRER
     - 4
     - one event of each of its four fault inputs (one event can name two RAMs)
   * - 7
     - scheduler
     - 2
     - a counter word and one response error
   * - 8
     - editor
     - 5
     - one event of each of its five kinds
   * - 9
     - time unit
     - 2
     - a record read and a scrub read
   * - 10
     - safety unit
     - 6
     - one event of each of its six monitors
   * - 11
     - port faults
     - 3
     - a crossing error, a link loss and a voter mismatch
   * - 12
     - gate unit, lists 0 to 38
     - 40
     - an error in each of its 39 lists in one cycle and a comparator disagreement
   * - 13
     - host timestamps
     - 2
     - a record read and a scrub read
   * - 14
     - MAC merge
     - 2
     - a corrected entry and a counter parity error
   * - 15
     - gate unit, lists 39 to 76
     - none
     - written on its own port, one event per cycle
   * - 16
     - record RAM of the safety unit
     - 2
     - the two record reads in flight

The budgets of the sources other than 15 sum to 106. While every source keeps its budget, no
event is lost in a queue, and an event on ``fault_in`` in cycle *t* is written into the record FIFO
in cycle *t* + 2 at the earliest and *t* + 107 at the latest. The round robin writes a record in
every cycle in which a queue holds one. A run of such cycles longer than 106 would need more than
106 events within 128 cycles, so every run ends within 106 cycles and no queue ever holds more
than its budget. Without the gate unit's burst the budgets sum to 66, and every event is written
by *t* + 67. Source 15 is written in cycle *t* + 2. The class lines are taken from ``fault_in``
and rise in cycle *t* + 1, so the wait in a queue never delays them.

An event that finds its queue full is lost and counted like an event that finds the FIFO full,
and an assertion in the safety unit reports it in simulation. A source can exceed its budget when
errors are found on more than one use within 128 cycles.

Resets of one domain
--------------------

.. list-table::
   :header-rows: 1

   * - Domain in reset
     - Effect
   * - a port's receive domain
     - the frame in progress on that port and every cell still in the port's receive crossing
       are discarded and counted; no part of them is forwarded; the reset ends inside the block
       at the second rising edge of the receive clock after the pin is released, and the port
       receives again from the first start after that edge
   * - a port's transmit domain
     - the port is treated as link down: the copy being sent is abandoned, both TX FIFOs are
       emptied and every queued copy of the port is released without being sent; frames are not
       forwarded to the port while it is down
   * - core
     - every port discards received frames and the transmitters end the frame in progress with an
       error from the third transmit clock edge after the reset is asserted, and then send idle
       (a frame whose last data word left the transmit MAC before that edge is sent whole, and a
       frame whose preamble the encoder had not taken when the transmit MAC ended it is not
       started);
       AXI4-Stream and AXI4-Lite hold their ready signals low; after the reset a hardware walk
       writes every table entry invalid and every word of every buffer RAM (cell data, links,
       release counts, free FIFOs, frame and copy descriptors) with valid check bits, which takes
       16,384 core cycles in the full configuration, and the counter RAMs are written from zero
       by the first pass of their own visit pipeline within that time; no frame and no table
       access is accepted until the walk is done (``init_done``), and frames received meanwhile
       wait in the receive FIFOs; registers return to their reset values

On a core reset the receive MAC of each port holds the reset from the synchronous clear of its
cell crossing until that clear ends on the receive side. The clear ends at the fourth receive
clock edge after the core side drops its request, and the core side drops it at the third core
clock edge after the later of the release and the acknowledge of the receive side, which is
raised at the third receive clock edge after the assertion. The MAC cuts a frame whole when its
SFD event falls within the hold or when the frame is still open at the MAC as the hold begins.
A frame whose SFD comes later is received, even when its preamble started before the release.

With *t*\ :sub:`0` the assertion of ``rst_core_n``, *t*\ :sub:`1` its release, *T* the receive
clock period of the port and *T*\ :sub:`c` the core clock period, a frame whose last byte is on
the line at or after *t*\ :sub:`0` is judged by the instant at which its SFD is sampled at the
MII:

.. list-table::
   :header-rows: 1

   * - SFD sampled
     - Frame
   * - at or before *t*\ :sub:`1`
     - discarded, no part of it is forwarded
   * - after *t*\ :sub:`1`, and no later than max(*t*\ :sub:`1`, *t*\ :sub:`0` + 3\ *T*) +
       4\ *T*\ :sub:`c` + 3\ *T*
     - discarded whole or received whole
   * - later
     - received, and kept in the receive FIFO until the walk is done if it finds room there

The bound of the middle row covers one late synchronizer stage in each of the three
synchronizers on the path. Every frame whose last byte was on the line before *t*\ :sub:`0` is lost
with the core reset, except one already sent whole as described below.

Link down (``link_up`` low) has the same effect on queued copies and on the TX FIFOs as a transmit
reset. A frame is never sent twice, and never started from before a transmit reset or link loss
of its port. Of the frames from before a reset of the core, only one whose last data word had left
the transmit MAC by the third transmit clock edge after the reset is sent whole. The MAC merge
sublayer and the encoder hold at most 20 words of 8 bytes behind the transmit MAC (the look-ahead
buffer of a preemptable frame, the express word, the packer and the encoder word), so such a frame
ends at the MII within 20 word times after that edge.

A reset of one domain reaches every other domain only as a synchronous clear, two to three clock
cycles of that domain after the reset is asserted. It is captured even when it is shorter than a
clock period of the other domain or arrives while that clock is stopped, in which case it takes
effect once the clock runs. Until the clear is in place the other side of a crossing keeps
working, so a few transfers can still be taken or delivered, and whatever is taken then is
discarded with the rest of the crossing. A crossing accepts nothing new until both of its sides
have finished the clear.

A receive reset is counted per port in the receive reset counters (table port 7, select 1).
*Cells* counts the cells that were in the receive crossing and were discarded, that is every cell
written into the crossing before the reset was asserted and not taken by the core before the
core side of the crossing was blocked. *Frames* counts the frames that were open at the receive
MAC, from the first word of the frame until its end cell has passed the write stage of the
crossing. A frame whose first cell had already reached the core is also counted as abandoned in
the receive counters. Both counts are exact for every receive reset, however close to a write or
a frame start it is asserted. A receive reset asserted while the core is held in its own reset,
or before the first handshake after it has ended, counts nothing, because the crossing is empty
then. The write side keeps tallies of its writes and of its frame starts and ends that its own
reset does not clear, so that the core can take the counts from the tallies three core cycles
after its side of the crossing is blocked.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two frames from different ports to one queue in the same cycle
     - order between them is free
   * - AXI4-Lite read and write of the same register in the same cycle
     - the write is applied first and the read returns the new value
   * - table write through AXI4-Lite and learning on the same learning entry
     - the one applied later in pipeline order wins; the order is free
   * - fault event and acknowledge of its class in the same cycle
     - the line stays high

.. include:: preemption.rst
.. include:: frer.rst
.. include:: registers.rst
.. include:: tables.rst
.. include:: psfp.rst
.. include:: safety.rst
.. include:: egress.rst
.. include:: gates.rst
.. include:: host.rst
