Safety monitors
---------------

Besides the fault collection described in the register chapter, the safety unit holds a windowed
watchdog with fail-safe forwarding, residence-time maxima per queue, the scrubber, diagnostic error
injection for its own storage and the statistics counters. Its configuration and status are on
table port 6 and the statistics on table port 12. The events of these monitors are sent as
events of the safety unit (unit 10) and take the same path to the class lines and the record
FIFO as the events of every other unit.

Watchdog and fail-safe forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The watchdog counts core cycles from the write that arms it and from every accepted service.
A one-cycle pulse on ``wdg_service`` is accepted when the count is at least ``open`` and at most
``close``. The count is 0 in the cycle after an accepted service, so a pulse *k* cycles after
the last accepted one is accepted when ``open`` <= *k* - 1 <= ``close``. A service below ``open``
is early, and a count that passes ``close`` without a service
is late. Both raise a watchdog fault, disarm the watchdog and put the switch in fail-safe. The
index of the fault is 0 for an early and 1 for a late service. The late fault is raised when the
count equals ``close`` in a cycle without a service. The event leaves the unit ``close`` + 4
cycles after the cycle of the last accepted service, and 3 cycles after an early service, and the
class line is high one cycle later. Services while the watchdog is disarmed are ignored.

In fail-safe the forwarding unit forwards only frames whose stream handle is marked in the
fail-safe mark table. Every other frame, including frames without a stream handle, is dropped
after the VLAN and learning stages with an empty port mask, as a filtered frame, and is counted
in ``fail_safe_drops``. Fail-safe is left only by software, with ``leave`` in a watchdog write.
Software can also enter fail-safe with ``enter``. A write that sets ``leave`` or ``enter`` also
writes the window and the enable, so it can re-arm the watchdog in the same access.

The armed flag, the fail-safe flag, the count, the window and the expiry count are kept in three
copies. Every cycle each copy is loaded with the next state computed from the bitwise majority.
A copy that differs from the others raises a corrected fault with index 0x0010.

.. list-table:: Watchdog, select 2, index 0
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``open``
     - first cycle count at which a service is accepted
   * - 63:32
     - ``close``
     - last cycle count at which a service is accepted
   * - 64
     - ``enable``
     - arms the watchdog when written; reads as the armed flag
   * - 65
     - ``leave``
     - write only, leaves fail-safe
   * - 66
     - ``enter``
     - write only, enters fail-safe
   * - 72
     - ``fail_safe``
     - read only
   * - 95:80
     - ``expiries``
     - read only, early and late services since reset, saturating
   * - 111:96
     - ``fail_safe_drops``
     - read only, frames dropped in fail-safe since reset, saturating

The mark table holds one bit per stream handle, 64 handles per word (handle = 64 × index + bit).
Each word is stored with SECDED and all words are decoded in every cycle. A single-bit error is
corrected in place and reported once as corrected with index 0x0100 + word. A word with an
uncorrectable error is reported once as uncorrectable, marks no stream until it is written again,
and a read of it gets an error response.

.. list-table:: Fail-safe marks, select 3, index 0 to 15
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Meaning
   * - 63:0
     - mark of stream handles 64 × index to 64 × index + 63
   * - 127:126
     - error injection on write (01 single, 10 double); reads return 0

Residence time
~~~~~~~~~~~~~~

The residence of a copy is the time from the ingress timestamp in its frame record to the
dequeue response of the buffer manager, in ns, taken from ``ptp_now``. The frame record carries
the valid flag of the timestamp. A frame from a line port whose SFD event left no capture with
its tag (the capture was lost) has no timestamp, and its copies are skipped: they change no
maximum and raise no timing fault. When the seconds of the timestamp are two or more behind,
the residence saturates at 0xFFFFFFFF, and a timestamp ahead of ``ptp_now`` (after a step back)
gives 0. The maximum of each of the 104 queues (index = port × 8 + class) is kept with
one parity bit. A residence above a non-zero threshold of its queue raises a timing fault with
the queue as index, once per copy. Thresholds are kept in a SECDED RAM.

.. list-table:: Residence, select 4, index = queue
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Meaning
   * - 31:0
     - maximum residence in ns since the last write, read only
   * - 63:32
     - threshold in ns, 0 disables the check
   * - 127:126
     - error injection into the threshold on write (01 single, 10 double)

A write sets the threshold and clears the maximum. A read of a queue whose threshold has an
uncorrectable error, or whose maximum has a parity error, gets an error response. Threshold RAM
errors are reported with index 0x0200 + queue, a parity error of a maximum found when it is
updated with index 0x0300 + queue.

Scrubber
~~~~~~~~

The scrubber owns no table. It has one request port for each scrub owner and sends each owner a
scrub request for one index of one table at a time. The owner reads the entry, corrects it and
writes it back in its own pipeline, in a slot that its datapath and table accesses leave free and
under the same hazard checks. The owner cancels a write-back when the entry has been written
since the scrub read it, so a scrub never puts back an older value of a release count, a queue
pointer or a table entry. The cancelled entry is scrubbed again on the next pass. An entry with
an uncorrectable error is not written back, its answer is not counted as cancelled, and it is
reported again on every pass. What the owner finds is reported as for any other read of its
table, with the owner's own fault indexes.

An owner with several tables is walked table by table. The scrubber sends ``table_sel`` 0 with
every index of that table, then ``table_sel`` 1, and so on to the last table of the owner. Owners
are served in parallel, and each owner has at most one request outstanding. The interval is the
minimum number of cycles from one request to the next request to the same owner, so an owner that
answers within the interval sets one request every ``interval`` cycles. A pass ends when every
owner has answered the last index of its last table, and the next pass starts in the following
cycle. A pass that is still running after 2^20 cycles raises a timing fault with index 0x0500
and sets ``overrun``.

.. list-table:: Scrub owners and their tables
   :header-rows: 1
   :widths: 8 18 10 44 20

   * - Port
     - Owner
     - ``table_sel``
     - Table
     - Requests (full configuration)
   * - 0
     - ``tsn_stream_id``
     - 0
     - stream identification hash ways, both copies, by set
     - 256
   * - 1
     - ``tsn_fwd``
     - 0
     - FDB, four ways, by set
     - 1,024
   * - 2
     - ``tsn_bufmgr``
     - 0
     - cell banks, the four banks of one row together
     - 8,192
   * -
     -
     - 1
     - cell link
     - 8,192
   * -
     -
     - 2
     - cell release count
     - 8,192
   * -
     -
     - 3
     - free cell FIFO
     - 8,192
   * -
     -
     - 4
     - frame descriptor
     - 8,192
   * -
     -
     - 5
     - copy descriptor (head cell and next copy together)
     - 16,384
   * -
     -
     - 6
     - free copy FIFO
     - 16,384
   * -
     -
     - 7
     - queue state of queue i (head, tail, copy count, cell count) and, for i below 13, the
       cell count of port i
     - 104

The other owners and their tables are listed under Scrub owners below. Every owner of a
protected table is connected, and the scrubber walks every table of every owner in each pass.

The buffer manager reads a RAM word for a scrub in a cycle in which the RAM's read port is idle,
and writes the corrected word back in the first later cycle in which the write port is idle. A
cell bank row is read in a read slot and written back in a write slot. The write-back is
cancelled when the datapath writes the same word between the scrub read and the write-back. The
queue state and the admission cell counts are registers, which are decoded, corrected and written
back in the cycle of the request, and the write-back is cancelled when the datapath writes the
same queue or port in that cycle. Cell reads can take every read slot and release walks every
write slot of the link RAM, so a link scrub that has waited 16 cycles holds back the start of the
next release walk by one slot. The banks and the other RAMs are read at most at the line rate,
which leaves them idle read cycles.

A buffer manager request is answered two cycles after it is taken when the write port is idle,
three for a cell bank row and one for the queue state. The next request to the same owner comes
no earlier than the cycle after the answer, so with the reset interval of 8 every owner sets one
request every 8 cycles while its ports are idle. The buffer manager is the longest walk. A pass
of the full configuration has 73,832 buffer manager requests and takes at least
73,832 × 8 = 590,656 cycles, plus the cycles in which a request waits for an idle port. This
figure is computed and was not measured. With an interval of 1 the same pass takes at least
229,584 cycles, and ``make top-safety_scrub_pass`` measured 236,165 cycles with traffic in
its first 30 µs, from random initial state. Both are below the limit of 2^20 = 1,048,576 cycles.

``unscrubbed`` has one bit per scrub owner, numbered as the ports. The ports are numbered in the
order ``ScrubStream``, ``ScrubFwd``, ``ScrubBufmgr``, ``ScrubArb``, ``ScrubEditor``,
``ScrubTime``, ``ScrubSafety``, ``ScrubGate``, ``ScrubPsfp``, ``ScrubFrer``, ``ScrubCsr`` and
``ScrubHost`` (0 to 11). A bit would be set while the owner had a protected table that takes no
scrub requests, and it reads 0 because every owner has all of its tables on its port. The record FIFO is not scrubbed because every record is
written before it is read, and the mark words are corrected as they are decoded.

.. list-table:: Scrubber, select 5, index 0
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``enable``
     - starts passes; cleared at reset
   * - 31:16
     - ``interval``
     - minimum cycles from one request to the next request to the same owner, 8 after reset
   * - 32
     - ``clear``
     - write only, clears ``passes``, ``cancelled`` and ``overrun``
   * - 47:32
     - ``passes``
     - read only, completed passes, saturating
   * - 63:48
     - ``cancelled``
     - read only, cancelled write-backs, saturating
   * - 84:64
     - ``last_pass``
     - read only, cycles of the last completed pass
   * - 85
     - ``overrun``
     - read only, sticky
   * - 111:96
     - ``unscrubbed``
     - read only, one bit per scrub owner with protected tables that take no scrub requests

The scrubber is off after reset and software enables it once the initialisation walks have
finished (``TBL_INIT_DONE``). The walks write every word of the stream, FDB and buffer manager
RAMs with good check bits, so a pass from any power-up state finds no error.

Scrub owners
~~~~~~~~~~~~

Every owner of a protected table has a scrub port. An owner takes one request at a time and
answers it with ``done`` a fixed number of cycles after the request is taken (the latency
below, counted from the cycle in which ``valid`` and ``ready`` are both high). ``cancelled`` is
set with ``done`` when the owner dropped its write-back because the entry was written between the
scrub read and the write-back, or because the write port was taken in the write-back cycle. A
request for a ``table_sel`` or index outside the list is answered without a read. An
uncorrectable word is reported and left as it is, except in the overflow CAM, whose own check
clears it. The owners report what a scrub finds with the fault indexes of their other reads.

.. list-table:: Scrub owners
   :header-rows: 1
   :widths: 14 36 10 18 12

   * - Owner
     - Table
     - ``table_sel``
     - Entries (index)
     - Latency
   * - ``ScrubStream``
     - hash ways (both copies, four ways)
     - 0
     - 256 sets
     - 3
   * - ``ScrubStream``
     - overflow CAM
     - 1
     - 16 entries
     - 4 to 19
   * - ``ScrubFwd``
     - FDB (four ways)
     - 0
     - 1,024 sets
     - 5
   * - ``ScrubFwd``
     - VLAN table
     - 1
     - 4,096 VIDs
     - 3
   * - ``ScrubFwd``
     - multicast group table
     - 2
     - 256 groups
     - 3
   * - ``ScrubArb``
     - ingress arbiter frame records
     - 0
     - 50 records (source × 2 + parity)
     - 3
   * - ``ScrubEditor``
     - editor input RAM, waiting cells
     - 0
     - 32 beats (entry × 4 + beat)
     - 3
   * - ``ScrubGate``
     - port gate lists, both banks
     - 0
     - 6,656 words (list × 512 + bank × 256 + entry)
     - 3
   * - ``ScrubGate``
     - stream gate lists, both banks
     - 1
     - 4,096 words (gate × 64 + bank × 32 + entry)
     - 3
   * - ``ScrubPsfp``
     - stream map and wildcard row
     - 0
     - 1,025 rows (handle, 1,024 for the wildcard row)
     - 3
   * - ``ScrubPsfp``
     - filter configuration
     - 1
     - 256 filters
     - 3
   * - ``ScrubPsfp``
     - meter configuration and state
     - 2
     - 256 meters
     - 6
   * - ``ScrubPsfp``
     - filter counters
     - 3
     - 256 filters
     - 4
   * - ``ScrubFrer``
     - replication list and stream entry
     - 0
     - 1,024 streams
     - 3
   * - ``ScrubFrer``
     - generation counters
     - 1
     - 1,024 streams
     - 3
   * - ``ScrubFrer``
     - recovery state, configuration and counters
     - 2
     - 1,024 instances
     - 6
   * - ``ScrubCsr``
     - configuration registers
     - 0
     - 23 registers (register list order)
     - 2
   * - ``ScrubTime``
     - transmit timestamp records
     - 0
     - 64 records (record address)
     - 3
   * - ``ScrubHost``
     - host timestamp records
     - 0
     - 64 records (record address)
     - 3
   * - ``ScrubSafety``
     - residence thresholds, inside the safety unit
     - 0
     - 104 queues
     - 3

The entry counts are those of the full configuration. The owners take requests in the slots
their own traffic leaves. The hash ways, the VLAN and group tables, the gate lists, the map and
filter words and the frame records are read in a cycle without a lookup or table read of the same
RAM and written back two cycles later. Meters, policing counters and FRER instances are scrubbed
as an operation of their own pipeline that adds nothing and writes back what it read. These
pipelines already forward the newest result to a later operation on the same index, so such a
write-back never restores an older value and is cancelled only when a corrected configuration
word of a meter or instance cannot be written back. The editor input RAM holds each cell for a
few cycles only, and its free entries are never written after reset, so a request for a free
entry is answered after two cycles without a read, and a double error that a scrub finds is
reported as uncorrectable with index 0x0400. The overflow CAM and the configuration
registers correct themselves. The CAM checks one entry a cycle, and a CAM request is answered
when that check has read the entry after the request was taken. A register request rewrites the
stored codeword from the decoded value in the next cycle, unless the register was written or
repaired in either cycle or holds an uncorrectable error.

After the buffer manager the gate owner has the most entries. With the reset interval of 8 a
pass over its 10,752 words takes at least 10,752 × 8 = 86,016 cycles, computed and not measured.

The isolation policy and the blocked states of policing have no scrub requests, because the
policy is decoded and repaired in every cycle and the blocked states are voted in every cycle.
The MAC merge configuration entries (table port 13) have no scrub owner for the same reason, and
its counters are parity protected. The counter RAMs of the statistics, the receive counters and
the transmit counters have no scrub requests either, because their own pipeline reads and checks
every word once per visit interval (Counter RAMs below).

Diagnostic injection
~~~~~~~~~~~~~~~~~~~~

Errors are injected into the storage of the safety unit as listed below. The RAM words take the
error on the write that carries the injection field, and the error is found by the next read.

.. list-table:: Injection targets and the faults they raise
   :header-rows: 1
   :widths: 25 30 20 25

   * - Target
     - Injected by
     - Single error
     - Double error
   * - record RAM
     - select 6, ``target`` 0
     - corrected, index = RAM address
     - uncorrectable, index = RAM address
   * - watchdog state copy
     - select 6, ``target`` 1
     - corrected, index 0x0010
     - (not available)
   * - fail-safe marks
     - select 3 write
     - corrected, 0x0100 + word
     - uncorrectable, 0x0100 + word
   * - residence thresholds
     - select 4 write
     - corrected, 0x0200 + queue
     - uncorrectable, 0x0200 + queue
   * - statistics counters
     - port 12 write
     - uncorrectable, 0x0400 + counter
     - not detected

A record RAM injection is armed by the write and applied to the next record that enters the RAM.
A watchdog injection flips the fail-safe bit of one copy for one cycle. A statistics injection is
applied when the write reaches the counter's visit, and the next visit finds it. A counter keeps
one parity bit, so a double error in it is not detected.

.. list-table:: Injection, select 6, index 0
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``pattern``
     - 01 single, 10 double; reads return the pattern still armed for the record RAM
   * - 7:4
     - ``target``
     - 0 record RAM, 1 watchdog state

Select 1 of table port 6 is not used and gets an error response, as do indexes that a select
does not have. The status entry (select 0) also shows ``fail_safe`` in bit 72 and the armed flag
in bit 73.

Statistics (table port 12)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the 13 ports has thirteen 48-bit counters, each with one parity bit. Receive counters
are taken from the descriptors at the output of the ingress arbiter, and underruns from the rising
edges of the port's transmit underrun flag. For frames and bytes sent (kinds 2 and 3) each frame
is counted once, at the ``ReportSent`` of its transmit MAC, which comes when the frame's last word
leaves the TX FIFO, so a frame still in the MAC merge sublayer when the link goes down or the
transmit domain is reset is counted as sent. A frame that is withdrawn, aborted or discarded is
not counted. The host port has no transmit MAC and counts a frame when the editor writes its last
beat without an error. Byte counts are those of the frame as sent, with its tag edits and FCS.

Kinds 0 and 1 count every frame that the ingress arbiter hands on, those it drops (kinds 4 to 7)
and those dropped later (kinds 9 to 12) included, and a frame is counted under at most one of
kinds 4 to 12.

Kinds 9 to 12 count the frames that passed the ingress arbiter and were dropped by a later unit,
against the port on which the frame was received.

.. list-table:: Drops after the ingress arbiter
   :header-rows: 1
   :widths: 10 30 60

   * - Kind
     - Unit
     - Frames counted
   * - 9
     - forwarding
     - dropped by the VLAN ingress filter
   * - 10
     - buffer manager
     - refused by admission although they had a destination (frames without a destination
       are not counted)
   * - 11
     - FRER
     - eliminated by recovery on every egress port
   * - 12
     - forwarding
     - dropped in fail-safe and not by the VLAN ingress filter

.. list-table:: Counters, select 0, index = port × 16 + kind
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Counter
   * - 0
     - frames received
   * - 1
     - bytes received
   * - 2
     - frames sent
   * - 3
     - bytes sent
   * - 4
     - frames dropped with a receive error
   * - 5
     - frames dropped for their length
   * - 6
     - frames dropped because the port is disabled
   * - 7
     - frames abandoned
   * - 8
     - transmit underruns
   * - 9 to 12
     - drops after the ingress arbiter, listed above

A read returns the count in bits 47:0. A write sets the counter to bits 47:0 of the data, so a
write of zero clears it, and bits 127:126 inject an error as for the other tables. Kinds 13 to 15
and ports above 12 get an error response in the next cycle. The counters are held in a counter
RAM, described below, with one word per port and kind (address = port × 16 + kind). A parity
error in a counter raises an uncorrectable fault with index 0x0400 + port × 16 + kind, and reads
of the counter get an error response until it is written.

Counter RAMs
~~~~~~~~~~~~

The statistics, the receive counters of the ingress arbiter (table port 7) and the transmit
counters of the scheduler (table port 3) are kept in 1R1W RAMs through the RAM wrapper, without
its check bits. Each counter has its own parity bit in the word, and each word has a poison bit,
which the parity of its first counter covers. In front of the RAM every counter has an increment
register in flip-flops with its own parity bit. The register takes the counter's events in every
cycle, at the full rate of the source.

A read-modify-write pipeline visits the words in address order, one word per cycle, and starts
again at address 0 after the last word. The visit interval is therefore the number of words, and
no slot is taken by table accesses, which are carried out at the visit of their word. A visit
runs over four cycles:

#. The word is read, and the increment registers of the word hand over their values and restart
   from the events of the same cycle.
#. The parity of each increment is checked.
#. The parity of each counter in the word is checked, and each increment is added to its counter.
#. The word is written back with new parity. A table access to the word is answered in the
   following cycle.

The first pass after reset reads no word and writes every word from zero, so no word is read
before it has been written and the RAMs need no other initialisation walk. The pass ends within
208 cycles of the reset, long before ``init_done``, and events of that pass are counted from
zero. Successive visits of one word are at least four cycles
apart, so a visit never reads a word that an earlier visit has yet to write, and the pipeline
needs no bypass.

.. list-table:: Counter RAMs (full configuration)
   :header-rows: 1
   :widths: 18 22 12 48

   * - Counters
     - RAM
     - Visit interval
     - Increment register widths
   * - statistics (port 12)
     - 208 words of 50 bits, two 128 × 64 register files
     - 208 cycles
     - byte counters 19 bits, every other counter 8 bits, none for kinds 13 to 15
   * - receive (port 7)
     - 13 words of 135 bits, flip-flops
     - 13 cycles
     - bytes 15 bits, frames and each drop reason 4 bits
   * - transmit (port 3)
     - 13 words of 133 bits, flip-flops
     - 13 cycles
     - frames started 5 bits, underruns, drops and transmission overruns 4 bits

The RAM wrapper keeps an array of up to 4,096 bits in flip-flops, so the receive and transmit
counters are not in macros. The widths are sized for the most that the event inputs can carry
in every cycle of a visit interval, which is above the line rate. Each source gives at most one
event per cycle to a counter. The increment of the frames started on a port has room for two a
cycle, one more than its start events can bring. A byte
counter takes at most one frame of 2,047 bytes per cycle (the 11-bit length). A burst of drops
at the dequeue or release rate, such as the discard of many queued copies after a list swap,
therefore cannot overflow an increment register. An assertion in every increment register checks
that it never overflows.

A read returns the word as it is written back at the visit, which is the RAM word plus the
increment taken at the visit, so no event is lost or counted twice. An answer in cycle *a* holds
exactly the events given to the unit in cycles up to *a* − 6 for the statistics and the receive
counters, and up to *a* − 5 for the transmit counters, whose events have no input register. A
write takes effect at the visit in the same way. The written value replaces the count and the
increment taken at that visit, and events from the visit cycle on count on top of it. A request
is answered between 5 cycles and the visit interval plus 4 cycles after it is issued, which is at
most 212 cycles for the statistics.

The parity of a word is checked at every visit, whether or not the word has events or a table
access, so every word is checked once per visit interval. The parity of an increment register is
carried through every update, so that a flipped bit stays visible until the visit checks the
value it takes. A word with a parity error, or one whose increment has a parity error, is
reported once as an uncorrectable fault and written back with the poison bit set and good
parity. A poisoned word keeps counting but is not reported again, and every read of it gets an
error response with zero data until software writes the word. A read that finds the error at its
own visit gets the error response as well. A later upset of a poisoned word is reported again.

The ingress arbiter and the scheduler send one fault per cycle and take a counter fault only in
a cycle without one of their own. While a counter fault waits, a word found bad is written back
with the parity of its first counter still wrong and is reported at a later visit. A table write
to such a word waits for the visit at which its fault can be sent. The statistics have a fault
source of their own in the safety unit and are never held.
