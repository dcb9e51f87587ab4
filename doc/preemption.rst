Frame preemption
----------------

Every line port has a MAC merge sublayer as defined in the MAC Merge sublayer clause of the IEEE
Standard for Ethernet. Its express MAC sends the frames of the express classes and its preemptable MAC sends
the frames of the classes whose preemption status is preemptable. On the wire a preemptable frame
is carried by one or more mPackets: the first starts with an SMD-S code that carries the frame
count, and each later one starts with the SMD-C code of the same frame count and a fragment count
octet. Both counts run modulo 4. Every mPacket but the last ends with the mCRC of its own bytes,
and the last ends with the frame's FCS. Express frames are sent between the mPackets of a
preemptable frame. The host port has no MAC merge.

Every mPacket has eight octets ahead of its data, as an express frame has. An SMD-S, verify or
respond mPacket has seven preamble octets (``0x55``) and its SMD code. A continuation has six
preamble octets, its SMD-C code and the fragment count. On XGMII the start character takes the
place of the first preamble octet, so a continuation starts ``/S/ 55 55 55 55 55``, SMD-C and the
fragment count.

Preemption is active on a port when ``preempt_enable`` is set, the link is up, and verification
has succeeded or ``verify_disable`` is set. While it is not active, a preemptable frame is sent
whole with the ordinary SFD and is received by the far end as an express frame. Each port has this
MAC merge configuration:

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - ``preempt_enable``
     - 0
     - the transmitter may preempt
   * - ``verify_disable``
     - 0
     - preempt without verification
   * - ``verify_time``
     - 10
     - verify timer in milliseconds, 1 to 128, counted in transmit clock cycles, 156,250 a
       millisecond at 10G and 125,000 at 1G
   * - ``add_frag_size``
     - 0
     - 0 to 3, raises the minimum non-final mPacket to ``64 * (1 + add_frag_size)`` bytes

The receiver accepts mPackets whatever the configuration, and the preemption status of each class
comes from the egress scheduler.

The configuration is held in the core (table port 13, described with the registers) and reaches
the transmit clock domain of the port through synchronizers. ``preempt_enable`` passes four
synchronizer stages and the other fields two, so the fields written together with a rising
``preempt_enable`` are in place before it. The other fields must not change while
``preempt_enable`` is set, because the MAC merge reads them as static then. Software therefore
clears ``preempt_enable`` in a write of its own, leaving the other fields as they were, and then
writes the new fields together with ``preempt_enable`` set, or with it clear. The receiver reads
no configuration.

Core and port
~~~~~~~~~~~~~

The MAC merge of each line port exchanges the signals below with the core. The configuration and
the link state are synchronized inside the port wrapper, hold and the gate state travel with the
gate states through the control synchronizer of the transmit MAC, and the events cross as pulses.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Direction
     - Meaning
   * - ``mm_cfg``
     - core to port
     - configuration of the port (``tsn_pkg::mm_cfg_t``)
   * - ``hold``
     - core to port
     - hold request of the egress scheduler
   * - ``pre_open``
     - core to port
     - gate state of the class of the preemptable frame in transmission, 1 when none is
   * - ``link_up``
     - pin to port
     - link state, synchronized into the receive and transmit domains of the port
   * - ``mm_state``, ``mm_active``
     - port to core
     - verify state (``tsn_pkg::verify_state_e``) and whether preemption is active
   * - ``mm_events``
     - port to core
     - one-cycle pulses for the counters and for a voter mismatch (``tsn_pkg::mm_events_t``)

A preemptable frame counts as in transmission from its start event at the scheduler until the
transmit MAC reports it. ``pre_open`` is taken from the gate states sent to the port and lags them
by one core cycle, so both reach the MAC merge through the same synchronizer. The hold that the
scheduler asserts ahead of a close covers that cycle. ``mm_active`` drives the scheduler's
preemption status of the port, and the preemptable classes of the configuration entry drive its
class preemption status. A verify state is taken into the core only once two synchronized
samples agree, so a read never shows a mix of an old and a new state. A voter mismatch of the
MAC merge is reported as a corrected port fault.

Transmit
~~~~~~~~

A preemptable frame starts with SMD-S and the port's frame count, which then advances by one. Its
first continuation mPacket carries fragment count 0, and every later one the next count. The MAC
merge preempts the frame when express data is waiting or hold is asserted, at the first point
where both of these hold:

* the bytes of the current mPacket after its SMD (or fragment count), together with the 4-byte
  mCRC that would end it, reach ``64 * (1 + add_frag_size)``
* at least 64 bytes of the frame, counted with its FCS, remain to be sent

The final mPacket is therefore never shorter than 64 bytes. The FCS of the final mPacket is the
FCS stored with the frame, so a preempted frame leaves with the FCS it arrived with.

While hold is asserted the MAC merge starts no preemptable frame, preempts the frame in progress at
its next legal point and sends no further mPacket of it. It resumes when hold is released and the
gate of the frame's class is open. Hold has no effect while preemption is not active, because
frames are then sent whole. A remainder that is still held when the gate of its class closes is
abandoned:

1. The MAC merge sends an errored final fragment, a continuation mPacket with the next fragment
   count, no frame bytes and the complement of the mCRC in place of a check. It is sent ahead of
   any later preemptable mPacket, and express frames that are already waiting may go first.
2. The copy returns to the head of its queue and is sent again from its first byte, with a new
   SMD-S and the next frame count, in a later window of its class. The frames behind it in the
   preemptable TX FIFO are withdrawn and return to the heads of their queues as well, so every
   queue keeps its order.
3. The abandon is counted, and the cells of the copy stay allocated until the resent copy is
   complete.

A preemptable frame that the MAC merge has taken under active preemption but not yet started when
the gate of its class closes, for example while it waits behind hold or express frames, is
abandoned as well. Nothing of it has been sent, so no errored final fragment follows and it is
not counted as an abandoned remainder. Its copy returns to its queue as in step 2. The frame is
not started in the transmit cycle of its abandon, also when hold falls in that cycle. To keep the
rest of such a frame in the transmit MAC, where the abandon withdraws it, the MAC merge takes the
end word of a frame under active preemption only once the frame has started. This also holds for
a short frame whose end word is offered while the end of the frame ahead of it is still waiting to
be sent, so a frame taken behind another one is abandoned like the first.

The errored final fragment is required. Without it a receiver that misses the SMD-S of the resent
copy joins the resent bytes to the partial first attempt, because the first continuation of the
resent copy carries the fragment count that the receiver expects.

A link loss or a transmit reset ends the preemptable frame in progress without a final mPacket and
flushes the port's queued copies, as for an express frame. Verification starts again when the
link comes up.

A core reset ends a held remainder with an error once the remainder resumes, because the core
leaves reset with hold low and every gate open to preemptable frames. When the gate of the
remainder closes just before the reset, the abandon that results is carried out by the transmit
MAC even while the core reset clears its crossings, and the remainder ends with its errored
final fragment instead. Both FIFOs send again from the first frame written after the reset.

Verification
~~~~~~~~~~~~

With ``verify_disable`` clear the transmitter verifies that the link partner has a MAC merge
before it preempts. Verify and respond mPackets carry an mCRC and are sent between frames.

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Action and next state
   * - initial
     - link up with ``preempt_enable`` set and ``verify_disable`` clear
     - send verify, start the verify timer, go to verifying
   * - verifying
     - respond received
     - go to succeeded
   * - verifying
     - timer expired after fewer than 3 verifies
     - send verify, restart the timer
   * - verifying
     - timer expired after the third verify
     - go to failed
   * - any but disabled
     - link loss
     - go to initial
   * - any
     - ``verify_disable`` set
     - go to disabled
   * - disabled
     - ``verify_disable`` cleared
     - go to initial

Preemption is active in the states succeeded and disabled. The states succeeded and failed are
left only by a link loss or a change of ``verify_disable`` or ``preempt_enable``. Clearing
``preempt_enable`` returns every state but disabled to initial, so no verify is sent on a port
that does not preempt. Reset enters initial.

The verify timer runs for ``verify_time`` milliseconds from the start of the verify mPacket, so a
verify that waits behind a frame does not shorten the wait for its respond. A respond received in
any state but verifying is ignored, so a late answer to an earlier verify does no harm. Preemptable
frames are sent whole while verification is in progress.

The receiver answers every verify mPacket whose mCRC is good with one respond mPacket, sent by the
port's own transmitter at its next frame boundary.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

The guard band of an express frame counts a preemptable frame ahead of it up to its next fragment
boundary while preemption is active, and whole while it is not. An express permit sent under
active preemption is not recomputed when preemption stops, so the transmit side keeps that count
true after the stop with the rules below. Preemption stops when ``preempt_enable`` is cleared or
when ``verify_disable`` is cleared in the disabled state.

* A preemptable frame that started with SMD-S is still preempted at its legal points, for waiting
  express frames and for hold, until its final mPacket. A held remainder is resumed or abandoned
  as while preemption is active.
* A preemptable frame whose first word the MAC merge took while preemption was active has been
  reported started under it, so it leaves with SMD-S even if preemption stops before its first
  byte is sent. Every frame taken after the stop is sent whole with an SFD.
* For 32 core cycles (60 ns) after the stop, the MAC merge takes no first word of a preemptable
  frame from the transmit MAC. The time is counted in transmit clock cycles and rounded up, to 10
  cycles on a 10G port and 8 cycles on a 1G port.
* While preemption is not active, the MAC merge takes no first word of a preemptable frame while
  the express FIFO holds a start permit or shows a frame, so an express frame that holds its
  permit starts ahead of a preemptable frame that has not started.

A preemptable frame counts as started when the MAC merge takes its first word, which is also when
the transmit MAC reports the start to the scheduler. A link loss needs none of these rules,
because it flushes the port. The rules are checked by ``unit-mac`` (one case for each, on both
ports). The transmit counters of table port 3 count a frame later, from the SMD-S event of the
port, so a frame abandoned before its first byte is not among the frames started on the port.

When preemption becomes active, a preemptable frame that has not started is sent according to
what the MAC merge holds of it. A frame whose end word was taken while preemption was not active
is sent whole with an SFD, is not held and goes ahead of waiting express frames, as it would have
without the change. Its permit counted it whole and without holds, and an abandon could no longer
reach it, because the transmit MAC reports a frame sent once its end word has left. Such a frame
fits the look-ahead buffer of the MAC merge and is therefore at most 96 bytes long. A frame of
which only the first words were taken is merged at the activation. It leaves with SMD-S, waits
behind hold, and is abandoned at the close of its class if it has not started by then.
``unit-mac`` checks both on each port, with the activation by ``preempt_enable`` and by a
received respond.

The transmit MAC can take back the offer of the first word of a frame at a flush or when the gate
of the frame's class is closed, because the MAC merge keeps nothing of an offer before it takes
the word. Every later word of a frame stays offered until it is taken, except at an abandon.

Receive
~~~~~~~

The receiver keeps at most one preemptable frame in assembly and the fragment count it expects
next. Express frames, verify and respond mPackets never change the assembly. The rules below are
applied to each mPacket in arrival order. A discarded partial frame is ended on the preemptable
stream with an error status, so the core discards it, returns the cells it has already written
and counts it as a receive error. It is never forwarded.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Received
     - Action
     - Counted
   * - SFD (express frame)
     - checked and forwarded as an express frame
     - receive counters of the port
   * - SMD-S, no frame in assembly, good mCRC
     - a frame starts in assembly, expected count 0
     - none
   * - SMD-S, no frame in assembly, good FCS
     - the frame is complete and forwarded
     - receive counters of the port
   * - SMD-S, no frame in assembly, neither check good
     - the mPacket is discarded
     - FCS errors of the port
   * - SMD-S, a frame in assembly
     - the partial frame is discarded, then the SMD-S is taken as above
     - assembly errors
   * - SMD-C with the expected count and a good mCRC
     - bytes appended, expected count advanced
     - fragments received
   * - SMD-C with the expected count and a good FCS over the whole frame
     - bytes appended, the frame is complete and forwarded
     - fragments received, reassembled frames
   * - SMD-C with the expected count, neither check good
     - the partial frame and the mPacket are discarded
     - fragments received, assembly errors
   * - SMD-C with another count
     - the partial frame and the mPacket are discarded
     - fragments received, assembly errors
   * - SMD-C, no frame in assembly
     - the mPacket is discarded
     - SMD errors
   * - SMD code that is not defined
     - the mPacket is discarded and a frame in assembly is kept
     - SMD errors
   * - verify with a good mCRC
     - a respond is sent
     - none
   * - link loss or receive reset
     - a frame in assembly is discarded
     - assembly errors

A frame in assembly is kept after an undefined SMD because the lost mPacket can be an express
frame. If it was a fragment of the frame in assembly, the next continuation carries the wrong
count and the frame is discarded then. The receiver checks neither the frame count of SMD-S nor
mPacket lengths. The SMD codes are far enough apart that a single corrupted code is never read as
another defined code.

Error outcomes
~~~~~~~~~~~~~~

With one line error at a time the rules above give these outcomes. No case forwards a frame made
from the bytes of two frames or of two transmissions of one frame.

.. list-table::
   :header-rows: 1

   * - Error
     - Outcome at the receiver
   * - a continuation mPacket lost
     - the next continuation has the wrong count, so the frame is discarded (assembly error)
   * - the final mPacket lost
     - the frame stays in assembly and is discarded at the next SMD-S (assembly error)
   * - SMD-S lost or undefined
     - that frame is lost, and its first continuation finds no frame in assembly (SMD error)
   * - SMD-C undefined
     - SMD error, then the frame is discarded at its next continuation or SMD-S (assembly error)
   * - bad mCRC, or bad FCS on the last of several mPackets
     - the frame is discarded (assembly error)
   * - SFD of an express frame undefined
     - the express frame is lost (SMD error) and the frame in assembly is kept
   * - verify or respond lost
     - the verify timer expires and verify is sent again, up to three times in all
   * - link loss
     - the frame in assembly is discarded (assembly error) and verification restarts

Counters
~~~~~~~~

Each line port has the MAC merge counters below. They are 32 bits wide, parity protected like the
other statistics, and wrap.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - assembly errors
     - partial frames discarded by the receive rules
   * - SMD errors
     - mPackets discarded for an undefined SMD code or for SMD-C with no frame in assembly
   * - reassembled frames
     - frames of two or more mPackets completed with a good FCS
   * - fragments received
     - SMD-C mPackets received while a frame is in assembly
   * - fragments sent
     - SMD-C mPackets sent, errored final fragments included
   * - holds
     - rising edges of hold at the MAC merge
   * - abandoned remainders
     - remainders abandoned at a gate close, each sent as an errored final fragment

A frame of several mPackets that is cut at ``CutBytes`` is not counted as reassembled. A frame
that a receive reset discards in assembly is counted as an assembly error by the port on the core
side (see below). A frame in assembly when a core reset ends is not tracked, so a receive reset
before its end does not count it.

``unit-mac`` connects the counter events of its two ports to a copy of the counter block and reads
both selects of each port from it after the receive cases and at the end, against the counts of
its receive and transmit models.

Receiver
~~~~~~~~

The receive MAC merge (``tsn_mm_rx``) lies between the decoder of the port and the receive MAC.
The decoders hand on the fragment count as the first byte of a continuation, so the receiver
sees the same bytes at both speeds. The 10G decoder reads an SMD-C code in the seventh octet
(lane 6 of the start word, or lane 2 of the next word for a start in lane 4) as the start of a
continuation, with the fragment count in the eighth. Like the 1G decoder, which takes the first
byte that is not ``0x55`` as the SMD, it also takes an SMD-C in the eighth octet, and the byte
after it is then the fragment count.

Express frames pass on the express stream as before. The words of SMD-S and SMD-C mPackets are
checked in one pipeline stage and written into a buffer of three words, from which the
preemptable stream takes the bytes of the frame contiguously. The SMD, the fragment count byte and
every mCRC are removed, and the FCS is kept. The last four bytes of an mPacket stay in the buffer
until its end shows whether they are an mCRC, so the preemptable stream follows the line by two to
four words. In a cycle in which the express stream has a word, the preemptable stream waits, because
the receive MAC takes one word a cycle. The line gaps before and after an express frame are enough
to empty the buffer.

One running CRC covers the frame bytes of all mPackets of a frame. At the end of an mPacket the
CRC state is the FCS residue (``0xDEBB20E3``) after a good FCS and ``0x609D321C`` after a good
mCRC, because the inverted check bits change the residue by a constant. After a good mCRC the CRC
of the frame bytes is the check word itself XOR ``0x0000FFFF``, so no second CRC is needed. An
mPacket with fewer than four bytes after its SMD or fragment count has no good check, and neither
has an mPacket with a line error (``word_err``).

Frames end on the preemptable stream as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Bytes
     - ``pre_status``
   * - frame completed with a good FCS
     - the whole frame with its FCS
     - ``RxOk``
   * - SMD-S mPacket with neither check good
     - the bytes of the mPacket
     - ``RxFcsErr``, or ``RxPhyErr`` after a line error
   * - continuation with the expected count and neither check good
     - the partial frame and the bytes of the mPacket
     - ``RxFcsErr``, or ``RxPhyErr`` after a line error
   * - partial frame discarded by an SMD-S, a wrong fragment count or a link loss
     - the partial frame
     - ``RxPhyErr``
   * - frame that reaches ``CutBytes`` (1,536 bytes) before its end
     - the first 1,536 bytes
     - ``RxCut``

A discarded frame whose bytes have all left the buffer is ended with one extra byte that carries
the end mark. A partial frame of fewer than eight bytes that is discarded by the next SMD-S has not
started on the stream and is dropped without a trace, so its first word can never follow the
timestamp event of that SMD-S.

The timestamp event (``ts_valid``) is raised one register after the SFD event of the decoder, with
``ts_preempt`` clear for an SFD and set for an SMD-S, so the receive offsets of the Timestamps
section hold for both streams. SMD-C, verify, respond and undefined codes raise no event.

While ``link_up`` is low the receiver takes no mPackets. A frame in assembly is discarded with an
assembly error, an mPacket in progress is discarded with the rest of its words, and an SMD-S
raises no timestamp event. Express frames pass whatever the state of ``link_up``. A receive reset
clears a frame in assembly without an ``assembly_error`` pulse, because the unit is itself in
reset. The assembly error of a receive reset is therefore counted on the core side by
``tsn_mm_rx_reset`` in the port. The receiver marks every start and end of an assembly
(``assembly_start``, ``assembly_end``) in two toggles that the receive reset does not clear. The
core side reads them through a synchronizer of three stages, four core cycles after the receive
crossing reports the reset (``rx_in_reset`` rises), and counts one assembly error when a frame is
still open. The toggles are cleared by the core reset. A pulse of the receiver in the same cycle
is counted first and the reset's error one cycle later. A second receive reset that comes while
``rx_in_reset`` is still high from the first is not seen as a new reset, which matters only if a
whole SMD-S mPacket was received between the two.

.. list-table::
   :header-rows: 1

   * - Output
     - One-cycle pulse for
   * - ``verify_received``
     - a verify mPacket with a good mCRC
   * - ``respond_received``
     - a respond mPacket with a good mCRC
   * - ``assembly_error``
     - a partial frame discarded by the receive rules or by a link loss
   * - ``smd_error``
     - an undefined SMD code, or an SMD-C with no frame in assembly
   * - ``reassembled``
     - an SMD-C mPacket that completes its frame with a good FCS, unless the frame is longer than
       ``CutBytes`` and is therefore cut on the stream
   * - ``fragment_received``
     - the first word of an SMD-C mPacket while a frame is in assembly

Verify and respond mPackets are judged by their mCRC alone, and their length and contents are not
checked.

Model of the link
~~~~~~~~~~~~~~~~~

The rules above were checked with the Murphi model ``model/mm_link.m`` (``make model``) before
the RTL of the MAC merge was written. The model contains:

* one link in one direction with up to two mPackets in flight, and the respond path back with up
  to three responds
* two preemptable frames a round, one of six minimum fragments (so the fragment count wraps) and
  one of two, and any number of express frames between mPackets
* hold, release and gate-close events at any time
* both settings of ``verify_disable``, the verify limit of three and a verify timer that can
  expire at any time
* line errors that lose an mPacket or a respond, make an SMD code undefined or make a check bad,
  and link loss, with one line error and one link loss in each round of two frames

The model gives the FCS no credit. A frame built from the wrong mPackets counts as delivered good,
so only the fragment rules can keep it out. The model checks that no delivered frame mixes
mPackets of two frames or of two transmissions of one frame, that no frame is delivered twice or
after a flush, and that an abandoned transmission is never delivered. Without a line error every
frame must be delivered and no receive error path may be taken. Fragments may be sent only while
preemption is active, and from every state the round must be able to complete and verification to
end.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
   * - design as specified (``make model``)
     - no error found
     - 444,464
   * - abandon without the errored final fragment
     - counterexample MM-1 below
     - 10,982 explored to the error
   * - two line errors a round
     - counterexample MM-10 below
     - 22,504 explored to the error

Leaving out the errored final fragment is a check of the model itself (the constant
``ErroredFinalFragment``), not an option of the design. The second error is allowed by the constant
``MaxErrors``. Both runs were made by hand with one thread of the checker, and the count of states
explored before the error depends on the thread count.

A partial frame whose final mPacket is lost stays in assembly until the next SMD-S. A second line
error before that SMD-S (losing it too) can join the tail of the next frame to the partial one when
the fragment counts line up, and the run with two line errors a round shows it (case MM-10). Such a
frame is discarded only by its FCS, so the model renews its error budget only when no frame is in
assembly. The model leaves out byte timing, fragment lengths, timestamps, the gate timing itself, the
crossing into the core and changes of ``verify_disable`` after verification has started.

Directed test cases
~~~~~~~~~~~~~~~~~~~

Each counterexample and decided rule is a directed case of the MAC unit test (``unit-mac``) and,
with the core, of the top-level tests. MM-11 to MM-13 are cases of ``unit-mac`` only.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Case
     - Stimulus
     - Expected
   * - MM-1
     - a preemptable frame preempted after its first mPacket and its gate closed (abandon), then
       the first mPacket (SMD-S) of the resent copy removed from the wire
     - errored final fragment sent, partial frame discarded (assembly error), the resent copy's
       continuation discarded (SMD error), nothing of the frame forwarded
   * - MM-2
     - the final mPacket of a preempted frame lost, then the next preemptable frame
     - partial frame discarded at the next SMD-S (assembly error), next frame forwarded
   * - MM-3
     - a frame preempted five times, so the fragment count wraps to 0
     - reassembled and forwarded, fragments received 5
   * - MM-4
     - one continuation mPacket lost in the middle of a frame
     - assembly error on the next continuation, the rest discarded up to the next SMD-S
   * - MM-5
     - an express frame between two fragments with its SFD corrupted
     - SMD error, the preemptable frame still reassembled
   * - MM-6
     - a continuation mPacket with a bad mCRC
     - assembly error, partial frame discarded
   * - MM-7
     - no respond to three verifies, then link down and up with a responding partner
     - failed after the third timer with preemptable frames sent whole, then succeeded after
       link up
   * - MM-8
     - two responds to two verifies (the first answered late)
     - succeeded once, the second respond ignored
   * - MM-9
     - link loss with a frame in assembly on the receiver and a remainder held on the
       transmitter
     - both discarded, copies flushed, verification restarted
   * - MM-10
     - frame A preempted once, its SMD-S received and its only continuation lost, then the SMD-S
       of a preempted frame B lost, so that the first continuation of B carries count 0, which
       the receiver expects for A
     - the joined frame fails its FCS and is discarded (assembly error), nothing forwarded
   * - MM-11
     - reassembled frames of 1,536 and 1,537 bytes, a frame of 1,800 bytes in three mPackets
       with express frames between them, the same with a bad FCS, and a partial frame of 1,600
       bytes discarded by a wrong fragment count
     - the 1,536-byte frame forwarded and counted as reassembled, each longer one ended with
       ``RxCut`` after 1,536 bytes and not counted as reassembled, an assembly error for the last
       two
   * - MM-12
     - link loss in the middle of a continuation, an express frame while the link is down, and
       the last continuation after the link is up again
     - assembly error at the link loss, the express frame forwarded, SMD error for the last
       continuation
   * - MM-13
     - receive reset with a frame in assembly, then its two continuations
     - one assembly error counted by the port on the core side, an SMD error for each
       continuation, the next frame reassembled
