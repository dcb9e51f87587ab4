Frame replication and elimination
---------------------------------

Sequence recovery follows the Frame Replication and Elimination for Reliability standard (IEEE
Std 802.1CB, sequence recovery function). It is kept per stream and egress port in 1,024
recovery instances. Each instance is bound to one egress port and is reached from the stream
handles of the member streams that it recovers, so several stream handles can share one
instance. A recovered stream can have instances on up to two egress ports at the full frame
rate.

Recovery comes after admission. For every admitted copy whose port has a recovery instance in the
stream's recovery list, the instance of that port decides whether the copy passes. A copy that
admission did not keep never reaches recovery, so its sequence number is not recorded for its
port. A later member frame with the same number is therefore sent to the ports that lack it and
discarded for the ports that already have it. A copy that recovery discards returns its
reservation, and a frame left with no copy is counted in the drop counters (reason 5).

Streams and instances
~~~~~~~~~~~~~~~~~~~~~

The FRER unit (``tsn_frer``) sits between admission and enqueue in the frame pipeline. It takes
one frame every two cycles and passes every frame on in arrival order, with the copies that
recovery discards removed from ``admit_mask``. It also holds the replication lists that the
forwarding unit reads.

Each stream handle has a stream entry (table select 0). Its ``recovery_ports`` name the egress
ports on which the stream is recovered, and ``first_instance`` names the instance of the lowest of
them. The instance of port *p* is ``first_instance`` plus the number of ports of
``recovery_ports`` below *p*, modulo 1,024. Member streams that are recovered together are given
the same two fields, so their copies for one port meet in one instance. A copy is recovered when
its port is in ``recovery_ports`` and in the frame's ``admit_mask``.

When the replication list of a stream is not empty, the forwarding unit sends the stream's frames
to the ports of the list instead of the ports found by the address lookup. The list is still
masked by VLAN membership, by the usable ports and by the ingress port. Direct host frames ignore
the list.

When ``generate`` is set, every frame of the stream that arrives without an R-TAG is given the
number held for the stream (table select 5), and the held number then advances by one, wrapping
from 65,535 to 0. A frame that arrives with an R-TAG keeps its number and leaves the held number
alone. Frames of one stream can follow each other every two cycles.

The R-TAG of a copy is handled by the rule of its egress port (table select 6):

.. list-table::
   :header-rows: 1

   * - Rule
     - Copy on this port
   * - 0, keep
     - leaves as received
   * - 1, strip
     - a received R-TAG is removed
   * - 2, insert
     - a frame whose number was generated here leaves with an R-TAG holding that number
   * - 3
     - as 0

The rule is set per egress port and acts on each copy. The insert rule acts only on a frame whose
number was generated here, and the strip rule only on a frame that arrived with an R-TAG, so a
frame is never given a second R-TAG. The egress editor does the work in the first 32-byte beat of
the copy:

* An inserted R-TAG is 6 bytes: EtherType 0xF1C1, 2 reserved bytes of zero and the 16-bit
  sequence number, most significant byte first. It is placed after the VLAN tag that leaves with
  the frame (at byte 16), or after the source address when the frame leaves untagged (at byte
  12). A VLAN tag that the port inserts comes first, and a VLAN tag that the port removes does
  not count. A frame with two VLAN tags gets the R-TAG after the outer one.
* A received R-TAG is removed only when it begins between bytes 12 and 26.

The new FCS is computed from the buffered bytes, with the R-TAG fed in at its position, while the
stored FCS is checked. A copy that loses its R-TAG and would leave shorter than 64 bytes is padded
with zeros to 64 bytes. The length used for wire time and guard bands is the length on the wire,
R-TAG and padding included. The longest frame that can leave is 1,532 bytes, a 1,522-byte frame
given both a VLAN tag and an R-TAG.

Recovery, generation and the egress rule use one sequence number per frame, which is the generated
number or the number of the received R-TAG. ``seq_valid`` and ``parse.seq`` of the descriptor
carry it, and ``rtag_strip_mask`` and ``rtag_insert_mask`` carry the egress rule to the frame
record.

Instance configuration and state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``enable``
     - the instance recovers (when clear, copies pass without a check and nothing is counted)
   * - ``match``
     - vector (0) or match (1) algorithm
   * - ``history_length``
     - 1 to 32, for the vector algorithm (0 acts as 1, values above 32 as 32)
   * - ``reset_msec``
     - recovery timeout in milliseconds, 0 for none
   * - ``take_no_sequence``
     - frames without an R-TAG pass
   * - ``latent_enable``, ``latent_paths``, ``latent_difference``, ``latent_period_msec``,
       ``latent_reset_msec``
     - latent-error detection
   * - ``recov_seq``, ``history``, ``take_any``, ``remaining``
     - state: the highest number recorded, the history bit vector (bit *k* is ``recov_seq - k``),
       the flag that accepts any number, the milliseconds left to the timeout

The state, the configuration and the counters are each held in a SECDED RAM. After reset, after a
timeout and after a write of the configuration or the state, the instance has ``take_any`` set
and an empty history.

Recovery algorithms
~~~~~~~~~~~~~~~~~~~

The sequence number is the 16-bit number of the R-TAG. The distance of a number *s* is
``delta = (s - recov_seq) mod 65536``, read as a signed 16-bit value, so the window wraps from
65,535 to 0 without a special case. The first row of a table that applies is used. A copy that
passes reloads ``remaining`` from ``reset_msec``.

.. list-table:: Vector algorithm
   :header-rows: 1
   :widths: 36 14 30 20

   * - Condition
     - Copy
     - State update
     - Counted
   * - ``take_any`` set
     - passes
     - ``recov_seq = s``, history bit 0 only, ``take_any`` clear
     - passed
   * - ``delta <= -history_length`` or ``delta >= max(history_length, 2)``
     - discarded
     - none
     - rogue
   * - ``delta <= 0`` and history bit ``-delta`` set
     - discarded
     - none
     - discarded
   * - ``delta <= 0`` and history bit ``-delta`` clear
     - passes
     - history bit ``-delta`` set
     - passed, out of order
   * - ``delta > 0``
     - passes
     - history shifted up by ``delta``, bit 0 set, ``recov_seq = s``
     - passed, out of order unless ``delta = 1``, lost for every clear bit shifted out

The forward limit of ``max(history_length, 2)`` lets a history of one accept the next number.
With the limit equal to the history length, as for longer histories, a history of one would count
every new number as rogue until the timeout.

.. list-table:: Match algorithm
   :header-rows: 1
   :widths: 36 14 30 20

   * - Condition
     - Copy
     - State update
     - Counted
   * - ``take_any`` set
     - passes
     - ``recov_seq = s``, ``take_any`` clear
     - passed
   * - ``delta = 0``
     - discarded
     - none
     - discarded
   * - ``delta != 0``
     - passes
     - ``recov_seq = s``
     - passed, out of order unless ``delta = 1``

A copy of a frame without a sequence number leaves the state alone, ``remaining`` included. It
passes when ``take_no_sequence`` is set and is discarded otherwise, and is counted as tagless
either way.

Timeout and latent errors
~~~~~~~~~~~~~~~~~~~~~~~~~

Timers count milliseconds of the PTP time, taken from the nanoseconds field. At each millisecond
a timer walk visits all 1,024 instances, one in each cycle that no frame or table operation uses.
A visit of an enabled instance with a nonzero ``reset_msec`` and a nonzero ``remaining`` decrements
``remaining``. The visit that takes it to zero resets the instance (``take_any`` set, history
cleared) and counts a reset. An instance is therefore reset between ``reset_msec - 1`` and
``reset_msec`` milliseconds after the last copy that it passed. Every visit writes the word back,
so the walk is also the scrub of the state and counter RAMs. Note that a step of the clock that
moves the nanoseconds backwards counts as one millisecond, and a forward step counts one
millisecond for each millisecond boundary it crosses, merged into the walk in progress.

With ``latent_enable`` set, the instance keeps the difference ``passed * (latent_paths - 1) -
discarded`` as a 32-bit signed count. Every ``latent_reset_msec`` timer visits the current
difference becomes the base and the latent-error resets counter advances. Every
``latent_period_msec`` visits the difference is compared with the base. When they differ by more
than ``latent_difference``, a stream fault is raised with the instance index, because a member path
has stopped delivering. A period or reset time of 0 turns that step off. A reset of the instance
makes the current difference the base and restarts both periods.

Counters
~~~~~~~~

Each instance has the counters below, 32 bits wide, wrapping. They are updated when the recovery
result is committed.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - passed
     - copies passed with a sequence number
   * - discarded
     - copies discarded as duplicates
   * - out of order
     - passed copies counted as out of order by the algorithm
   * - rogue
     - copies discarded as out of range
   * - lost
     - numbers that left the vector history without a copy having passed
   * - tagless
     - copies without an R-TAG
   * - resets
     - resets by the timeout
   * - latent-error resets
     - latent-error base updates

Table port 9
~~~~~~~~~~~~

The table select names the word and the index names the stream, the instance or the port. A
select, an index or a write that is not listed gives an error response. Bits 127:126 of a write of
selects 0, 1 and 5 inject an error into the written word as for table port 1. Every entry is zero
after reset unless a reset value is given. Reads and writes of selects 1 to 4 and 7 pass through
the recovery pipeline as operations, so they see and change the state in order with the frames.

.. list-table:: Stream entry, select 0, index = stream handle
   :header-rows: 1

   * - Bits
     - Field
   * - 12:0
     - replication list, one bit per port
   * - 13
     - ``generate``
   * - 26:14
     - ``recovery_ports``
   * - 36:27
     - ``first_instance``

.. list-table:: Instance configuration, select 1, index = instance
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - ``enable``
   * - 1
     - ``match``
   * - 7:2
     - ``history_length``
   * - 23:8
     - ``reset_msec``
   * - 24
     - ``take_no_sequence``
   * - 25
     - ``latent_enable``
   * - 29:26
     - ``latent_paths``
   * - 61:30
     - ``latent_difference``
   * - 77:62
     - ``latent_period_msec``
   * - 93:78
     - ``latent_reset_msec``

A write of select 1 also resets the instance. The counters are kept.

.. list-table:: Instance state, select 2, index = instance
   :header-rows: 1

   * - Bits
     - Field
     - Reset
   * - 15:0
     - ``recov_seq``
     - 0
   * - 47:16
     - ``history``
     - 0
   * - 48
     - ``take_any``
     - 1
   * - 64:49
     - ``remaining``
     - 0

A write of select 2, whatever its data, resets the instance.

.. list-table:: Counters, selects 3 and 4, index = instance
   :header-rows: 1

   * - Bits
     - Select 3
     - Select 4
   * - 31:0
     - passed
     - lost
   * - 63:32
     - discarded
     - tagless
   * - 95:64
     - out of order
     - resets
   * - 127:96
     - rogue
     - latent-error resets

A write of select 3 or 4 clears the four counters of that select.

.. list-table:: Other words
   :header-rows: 1

   * - Select
     - Index
     - Bits
     - Field
     - Write
   * - 5
     - stream handle
     - 15:0
     - next generated number
     - sets the number
   * - 6
     - port
     - 1:0
     - R-TAG rule
     - sets the rule
   * - 7
     - instance
     - 31:0, 63:32, 79:64, 95:80
     - latent difference, base, milliseconds to the next test, milliseconds to the next reset
     - error

Faults
~~~~~~

The unit reports on ``fault[UnitFrer]``:

.. list-table::
   :header-rows: 1

   * - Event
     - Class
     - Index
   * - copies A and B disagree, or the state or configuration word read for an operation is
       uncorrectable
     - stream
     - instance
   * - latent error
     - stream
     - instance
   * - corrected or uncorrectable word in the state, configuration or counter RAM
     - corrected or uncorrectable
     - 0x4000 + RAM bits (state 0x400, configuration 0x800, counters 0x1000) + instance
   * - corrected or uncorrectable word in the replication, stream or sequence RAM
     - corrected or uncorrectable
     - 0x8000 + RAM bits (replication 0x400, stream 0x800, sequence 0x1000) + stream handle

An uncorrectable counter word restarts the counters of its instance from zero. An uncorrectable
replication list reads as empty, and an uncorrectable stream entry reads as a stream without
recovery or generation.

Recovery pipeline
~~~~~~~~~~~~~~~~~

The recovery stage handles one instance operation a cycle. A frame takes two cycles of the frame
pipeline, so up to two recovery ports pass at the full rate, and each further recovery port of a
frame stalls the frame pipeline one cycle before its operation is issued. Once issued, an
operation never stalls. Timer visits, resets and table operations are operations of the same
kind. A table operation is issued ahead of frames and a timer visit only in a cycle that no frame
uses.

A frame reads its stream entry and sequence number in the cycle it is accepted and takes one of
eight frame slots. Its operations are issued from the slot in frame order, lowest port first, and
the frame leaves when the results of all of them are in. A frame without recovery leaves after
four cycles and a frame with two recovery ports after about ten. The generated number is forwarded
from the last update when the next frame of the stream reads it before that update is written.

An operation issued in cycle *t* reads the state RAM in cycle *t*, and the read returns the word
as it was before any write of cycle *t*. Copy A of the recovery logic computes the result in cycle
*t* + 2. Copy B gets the same inputs and computes in cycle *t* + 4. The two results are compared
and the agreed one is written in cycle *t* + 5, where it is first seen by a read in cycle *t* + 6.
The counter word is updated in cycle *t* + 5 as well but written to its RAM in cycle *t* + 6, so
the counters are forwarded from the results of the last six cycles. Each copy gives the lost
numbers of a frame as the vector of clear bits shifted out of the window, the copies compare the
vectors, and the lost counter adds the bits of the vector at the write.
Later operations on the same instance issued in cycles *t* + 1 to *t* + 5 read the word before
this write, so the hazard is resolved by forwarding. Each copy keeps its own results of the last
five cycles with their instance indexes. When a copy computes, it takes the youngest of those
results whose instance index equals its own in place of the RAM word, and the RAM word only when
none matches. Copy B forwards from copy B results only, so a fault in one forwarding path shows as
a disagreement.

The forwarding compares the instance index, never the stream handle, because member streams with
different handles share an instance. An interlock that held a later operation on the same instance
until the write would stall the pipeline for up to five cycles, and member copies of one stream
arriving close together would then hold the frame pipeline below one frame every two cycles.

A scrub request writes back the word that it computes without changing it. Because that word is
forwarded like any other result, a scrub write never restores an older state.

When copies A and B disagree, or the state or configuration word read for the operation is
uncorrectable, the copy is discarded without a write and a stream fault is raised with the
instance index. Operations on the same instance that are already in the pipeline are
discarded without a write too, because their inputs were forwarded from the disagreeing result.
The instance is then reset through the pipeline in the next cycle, ahead of any other operation,
so it next takes any number.

Model of the pipeline
~~~~~~~~~~~~~~~~~~~~~

The pipeline was checked with the Murphi model ``model/frer_pipe.m`` (``make model``) before its
RTL was written. The model is cycle by cycle: the state RAM with its read before write, copy A,
copy B two cycles later, the compare, the write, and both forwarding paths with their five-cycle
windows. Two member streams send numbers in order with up to one number lost in a row, at most two
apart from each other, so their copies reach the instance in any order. An operation can enter in
any cycle, including consecutive cycles (the second port of one frame followed by the first of the
next), and a reset can enter in any free cycle. Every copy is admitted or not at random. Sequence
numbers are 3 bits wide and are kept relative to the last number of member 0, which folds
rotations together, so the history window crosses the wrap from 7 to 0 whenever it reaches below
that number. Both history lengths 2 and 4 are checked.

After each operation the model compares the result with the vector algorithm applied to the same
operations one at a time in issue order, and keeps, apart from the recovery state, the numbers
really delivered to the port inside the history window. It checks that no number passes twice
within the history, that no number is discarded as a duplicate unless a copy with it was delivered
to the port, that copies A and B agree, and that the RAM equals the reference when no write is
pending. The deadlock check of the model checker is on, but the pipeline has no interlock, so every
state has a next cycle.

The model is cut down to fit the run time. It has one instance, and the operations of other
instances are empty cycles for it. At most three operations are within the nine cycles from issue
to the end of the forwarding window of copy B. That is enough for the youngest of two matching
results to be chosen, but chains of four or more operations on one instance are left out of
``make model``. A run with at most four operations was made once by hand, outside ``make model``
because it took 19 minutes with two threads of the checker, and is listed below. The
match algorithm, tagless copies, the timer count, latent errors, the counters, SECDED and upsets
(and with them a disagreement of the copies) are not modelled.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
   * - design as specified (``make model``)
     - no error found
     - 1,353,536
   * - design as specified, at most four operations in flight
     - no error found
     - 9,525,634
   * - forwarding matched on the stream handle
     - counterexample FR-1
     - 8,521 explored to the error
   * - forwarding windows of three cycles, which leave out the lag of copy B
     - counterexample FR-2
     - 37,176 explored to the error
   * - forwarding windows of four cycles
     - counterexample FR-3
     - 58,169 explored to the error
   * - a number recorded for a port whose copy was not admitted
     - counterexample FR-4
     - 7,637 explored to the error

The unfixed runs change the constants ``HazardOnIndex``, ``BypassDepth`` and
``RecordAdmittedOnly`` of the model. They are checks of the model, not options of the design, and
were made by hand with one thread of the checker, so their counts of states explored before the
error depend on the thread count.

Directed test cases
~~~~~~~~~~~~~~~~~~~

Each counterexample is a directed case of the FRER unit test and of the top-level tests, on two
member streams with different stream handles mapped to one recovery instance. Cycle distances are
between the recovery operations of the two copies, and *n* is a sequence number.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Case
     - Stimulus
     - Expected
   * - FR-1
     - member A with *n*, member B with *n* - 1 one cycle later, then member B with *n*
     - *n* and *n* - 1 pass once each, the second *n* is discarded
   * - FR-2
     - as FR-1 with the second copy four cycles after the first
     - as FR-1
   * - FR-3
     - as FR-1 with the second copy five cycles after the first
     - as FR-1
   * - FR-4
     - member A with *n* while the port's queue is at its limit, member B with *n* after it
       drains
     - *n* passes once on the port, from member B
   * - FR-5
     - both members with *n* at distances 1 to 16 cycles, with *n* stepping through 65,534,
       65,535, 0 and 1 and history lengths 1, 2, 4 and 32
     - every number passes once per port
   * - FR-6
     - a copy of *n* passes on an instance one millisecond from its timeout, the timer visit
       issued 1 to 5 cycles after it, then a second copy of *n*
     - no reset (the reload is forwarded to the visit), the second copy is discarded

Unit test
~~~~~~~~~

The unit test (``make unit-frer``) drives ``tsn_frer`` alone. Its expected results come from a
recovery model in the testbench, written from the description of the vector and match algorithms
in IEEE Std 802.1CB with the history held as a list of flags, and frames are checked in order
against it. The counters are read back through table port 9 and compared with the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - random members
     - 1,500 frames of two member streams on ports 1 and 2, history 8, with gaps, losses, old
       and far numbers, copies admitted to one port only, 2 to 6 cycles apart
   * - distance
     - both members with numbers 65,534 to 1, 1 to 16 cycles apart on an instance, history
       lengths 1, 2, 4 and 32 (FR-2, FR-3, FR-5)
   * - back to back
     - the second port of a frame followed one cycle later by the same instance for the next
       frame (FR-1)
   * - not admitted
     - member A not admitted to port 2 for every third number, then member B with it (FR-4)
   * - match, tagless
     - match algorithm with skipped numbers, frames without an R-TAG with and without
       ``take_no_sequence``
   * - generation
     - two generated streams every two cycles, a write of the held number, the wrap, a frame
       with its own R-TAG, and the insert rule
   * - replication
     - replication list lookups of eight streams
   * - timeout
     - a timeout of 3 ms, then 4 ms of time, one reset counted
   * - latent
     - one member path silent, a stream fault with the instance index, the difference read back
   * - disagreement
     - copy B forced to a different state for one operation, the copy discarded, a stream fault,
       then take-any
   * - clear
     - counters cleared by a write

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make unit-frer``
     - pass, 3,419 frames checked
   * - ``make unit-frer`` with the forwarding windows of both copies cut to three cycles
     - fails, frames passed twice and discarded wrongly
   * - ``make unit-frer`` with the forwarding window of copy B cut to three cycles
     - fails, copies discarded after a disagreement

The two failing runs were made once on copies of ``tsn_frer_pipe.sv``. FR-6 is not a directed case
of the unit test.
