Registers
---------

Software reaches the switch through an AXI4-Lite slave in the core clock domain with a 16-bit
byte address and 32-bit data. Every register is 32 bits wide and word aligned. The two low
address bits are ignored and ``wstrb`` selects the bytes written. ``AxPROT`` is not present.
Configuration is held in registers that drive the units directly. The units' tables and counters
are reached through an indirect table window, so the register block carries no wide status from
the units. The offsets and fields are also given in the C header ``sw/tsn_regs.h``.

Register map
~~~~~~~~~~~~

Access RO is read only, RW is read and write, and W/R means that a write is a command and a read
returns status. Reset values are those of the full-size build, except that ``VERSION``, ``NUM_CELLS``,
``NUM_COPIES`` and ``TOTAL_CELL_LIMIT`` follow the build (formal build 0x01000302, 16, 32 and 8).
Out of reset the switch forwards
VLAN-unaware frames among all line ports, with learning and aging enabled.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x54534E00``
     - block identifier
   * - ``0x0004``
     - ``VERSION``
     - RO
     - ``0x01000C08``
     - major version (31:24), minor version (23:16), line ports (15:8), 10G ports (7:0)
   * - ``0x0008``
     - ``SCRATCH``
     - RW
     - ``0x00000000``
     - free for software
   * - ``0x000C``
     - ``STATUS``
     - RO
     - ``0x00000000``
     - bit 0 ``init_done``: the table and buffer walk after reset is complete
   * - ``0x0010``
     - ``NUM_CELLS``
     - RO
     - ``8192``
     - buffer cells of the build
   * - ``0x0014``
     - ``NUM_COPIES``
     - RO
     - ``16384``
     - copy descriptors of the build
   * - ``0x0100``
     - ``SWITCH_CTRL``
     - RW
     - ``0x00000002``
     - bit 0 ``vlan_aware``, bit 1 ``age_enable``
   * - ``0x0104``
     - ``PCP_CLASS``
     - RW
     - ``0x00FAC688``
     - class of PCP *n* in bits ``3n+2:3n``; the reset value maps PCP *n* to class *n*
   * - ``0x0108``
     - ``AGE_PERIOD``
     - RW
     - ``533333``
     - core cycles between two aging steps of the learning table
   * - ``0x0200``
     - ``QUEUE_CELL_LIMIT``
     - RW
     - ``2048``
     - bits 13:0, cells one queue may hold
   * - ``0x0204``
     - ``PORT_CELL_LIMIT``
     - RW
     - ``4096``
     - bits 13:0, cells the queues of one port may hold
   * - ``0x0208``
     - ``TOTAL_CELL_LIMIT``
     - RW
     - ``7792``
     - bits 13:0, cells all queues may hold
   * - ``0x020C``
     - ``COPY_RESERVE``
     - RW
     - ``16``
     - bits 14:0, copy descriptors kept free by admission
   * - ``0x0300``
     - ``TIME_INCR_NS``
     - RW
     - ``1``
     - bits 7:0, whole nanoseconds added to the clock every core cycle
   * - ``0x0304``
     - ``TIME_INCR_FRAC``
     - RW
     - ``0xE0000000``
     - fraction of a nanosecond added every core cycle, in units of 2\ :sup:`-32` ns
   * - ``0x0400 + 4p``
     - ``PORT_CTRL[p]``
     - RW
     - ``0x00010003``, host ``0x00010002``
     - port *p*, 0 to 12, fields below
   * - ``0x0800``
     - ``TBL_ADDR``
     - RW
     - ``0x00000000``
     - table port (27:24), table select (19:16), entry index (15:0)
   * - ``0x0804``
     - ``TBL_CMD``
     - W/R
     - ``0x00000000``
     - command when written, status when read, fields below
   * - ``0x0810`` to ``0x081C``
     - ``TBL_DATA0`` to ``TBL_DATA3``
     - RW
     - ``0x00000000``
     - entry bits ``32n+31:32n`` in ``TBL_DATAn``

Bits that a register does not define read as zero and are not stored. Every other offset is
unmapped.

.. list-table:: ``PORT_CTRL[p]``
   :header-rows: 1
   :widths: 12 22 12 54

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``port_enable``
     - 1, host 0
     - the port takes part in forwarding
   * - 1
     - ``learn_enable``
     - 1
     - source addresses received on the port are learned
   * - 2
     - ``ingress_filter``
     - 0
     - frames of a VLAN the port is not a member of are dropped
   * - 6:4
     - ``default_pcp``
     - 0
     - priority of untagged frames
   * - 27:16
     - ``pvid``
     - 1
     - VLAN of untagged and priority-tagged frames

The reset values are chosen as follows. ``AGE_PERIOD`` is 533,333 cycles of 1.875 ns, one aging
step every 1.000 ms. With one set per step the 1,024 sets of the learning table are swept once in
1.024 s. ``TOTAL_CELL_LIMIT`` is the number of cells less 400, which leaves room for the 25
largest frames (12 cells each) that can be in flight behind an admission decision. A build with
400 cells or fewer uses half its cells instead, so the formal build has 8. The layout build's 512
cells give 112 by the first rule. The time increment is 1.875 ns, the period of the 533.333 MHz core clock, so the clock
counts real time out of reset.

Register writes reach the units as the ``csr_cfg`` structure. A write whose last AXI4-Lite
handshake is in cycle *t* changes ``csr_cfg`` in cycle *t* + 3, one cycle after ``bvalid`` rises.
``TIME_INCR_NS`` and ``TIME_INCR_FRAC`` are separate registers, so a change of both is two writes
and the clock runs at the mixed increment in between.

AXI4-Lite behaviour
~~~~~~~~~~~~~~~~~~~

The write address and write data channels are accepted in either order or in the same cycle. One
write and one read can be in progress at the same time, and each channel accepts its next
transfer once the response of the previous one has been taken.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Timing
   * - last of ``AW``/``W`` handshakes in cycle *t*
     - register updated at the end of cycle *t* + 1, ``bvalid`` from cycle *t* + 2
   * - ``AR`` handshake in cycle *t*
     - ``rvalid`` from cycle *t* + 4, data sampled in cycle *t* + 3
   * - core reset asserted
     - ``awready``, ``wready`` and ``arready`` low, ``bvalid`` and ``rvalid`` low
   * - core reset released
     - ready signals rise at the first clock edge after the release

A read returns the effect of every write whose last handshake was in the same cycle as the read's
``AR`` handshake or earlier. When a read and a write of the same address are accepted in the same
cycle, the write is applied first and the read returns the new value. A write accepted after the
read may or may not be seen by it.

The response is OKAY except in the cases below, which give SLVERR with read data zero. DECERR is
never returned. A refused write changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Response
   * - read or write of an unmapped offset
     - SLVERR
   * - write of a read-only register
     - SLVERR
   * - write of ``TBL_ADDR`` or ``TBL_DATAn`` while a table command is busy
     - SLVERR
   * - start of a table command while one is busy, before ``init_done``, to a stale port
     - SLVERR on the write of ``TBL_CMD``, no request is issued
   * - read of ``TBL_DATAn`` while a command is busy, or after a command ended with an error or a
       time-out (until the next command starts)
     - SLVERR

Protection
~~~~~~~~~~

Every configuration register (``SCRATCH`` and offsets ``0x0100`` to ``0x0430``) is stored as a
39-bit SECDED codeword (32 data bits, 7 check bits) and decoded in every cycle to drive
``csr_cfg``. A single-bit error is corrected in the decoded value at once, the codeword is written
back with good check bits in the next cycle, and one corrected fault is raised. A double-bit error
raises one uncorrectable fault and is not reported again until the register is written. The fault
index is the byte offset of the register.

The access state machines (write, read, table command and the ready enable) are held in three
copies that are voted bit by bit in every cycle and reloaded from the vote. A copy that disagrees
with the vote is corrected at the next clock edge and raises a corrected fault with index
``0xFFF0`` plus the copy number (0 to 2).

The CSR block reports one fault per cycle. Pending faults leave in the order uncorrectable,
timing, voter, corrected, lowest register first within a kind.

Table access
~~~~~~~~~~~~

Each unit has a table port, numbered as below. A command sends one request to the selected port
and waits for its response. The unit answers in a cycle in which its tables are idle, so table
traffic never stalls frames. Only one command is outstanding at a time. A counter held in a
counter RAM (the statistics, the receive counters and the transmit counters) is answered at the
visit of its word, at most 212 cycles after the request (Counter RAMs in the safety chapter).

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Port
     - Unit
     - Tables
   * - 0
     - stream identification
     - given with the unit
   * - 1
     - forwarding
     - given with the unit
   * - 2
     - buffer manager
     - given with the unit, including the free cell and free copy counts
   * - 3
     - egress scheduler
     - given with the unit
   * - 4
     - egress editor
     - given with the unit
   * - 5
     - time unit
     - clock, step, egress timestamp records, counters (below)
   * - 6
     - safety unit
     - status (below)
   * - 7
     - ingress arbiter
     - receive counters, given with the unit
   * - 8
     - stream filtering and policing
     - filters, stream gates, meters, counters, given with the unit
   * - 9
     - frame replication and elimination
     - sequence generation, recovery instances, counters, given with the unit
   * - 10
     - gate control
     - gate control lists, list swap, shapers, given with the unit
   * - 11
     - host port
     - host port status and counters, given with the unit
   * - 12
     - statistics
     - per-port statistics counters, given with the unit
   * - 13
     - MAC merge
     - preemption configuration, status and counters per port (below)
   * - 14, 15
     - none
     - every command gets an error response

A command is issued as follows.

1. Poll ``TBL_CMD`` until ``busy`` is clear.
2. Write ``TBL_ADDR`` with the port, table select and index.
3. For a write, write the entry into ``TBL_DATA0`` to ``TBL_DATA3``.
4. Write ``TBL_CMD`` with ``start`` set and ``write`` set for a write or clear for a read.
5. Poll ``TBL_CMD`` until ``busy`` is clear and check ``error``.
6. For a read, read the entry from ``TBL_DATA0`` to ``TBL_DATA3``.

.. list-table:: ``TBL_CMD``
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``start`` / ``busy``
     - written 1: start a command; read: a command is waiting for its response
   * - 1
     - ``write`` / ``done``
     - written: 1 for a write, 0 for a read; read: the last command has ended
   * - 2
     - ``error``
     - the last command ended with an error response or a time-out
   * - 3
     - ``timeout``
     - the last command got no response in time
   * - 4
     - ``last_write``
     - the last command was a write
   * - 8
     - ``init_done``
     - copy of ``STATUS`` bit 0
   * - 31:16
     - ``stale``
     - one bit per table port that timed out and has not answered since

A write of ``TBL_CMD`` whose last handshake is in cycle *t* issues the request in cycle *t* + 2.
The request is valid for exactly one cycle. A response is accepted from the request cycle *r* up
to and including cycle *r* + 1,024. Without one, the command ends at the end of cycle *r* + 1,024
with ``error`` and ``timeout`` set, and the CSR block raises a timing fault with the table port as
index, on its fault output in cycle *r* + 1,026 at the earliest. The port is then stale and
further commands to it are refused, so that a late response is never taken for the answer to a
later command. The late response clears the stale bit and is otherwise discarded.

A read command copies the response into ``TBL_DATA0`` to ``TBL_DATA3``. A write command leaves the
data registers as written. An error response leaves them unchanged. Until ``init_done`` is high
(the hardware walk that writes every table entry invalid after reset) every command is refused.

Time unit tables
~~~~~~~~~~~~~~~~

The clock holds 48 bits of seconds, 32 bits of nanoseconds below 10\ :sup:`9` and 32 bits of
fraction. It advances in every core cycle by ``TIME_INCR_NS`` + ``TIME_INCR_FRAC`` / 2\ :sup:`32`
ns, with the nanosecond rollover carried into the seconds and the seconds wrapping at
2\ :sup:`48`. The clock is zero after reset. ``ptp_now`` carries seconds and nanoseconds to the
units. A new increment in ``csr_cfg`` in cycle *c* first shows as the step of ``ptp_now`` from cycle
*c* + 4 to *c* + 5.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Select
     - Table
     - Entry
   * - 0
     - clock
     - ``TBL_DATA0`` fraction, ``TBL_DATA1`` nanoseconds, ``TBL_DATA2`` seconds 31:0,
       ``TBL_DATA3`` seconds 47:32 (bits 31:16 zero). A read returns the time of cycle *r* + 1 for
       a request in cycle *r*. A write sets the clock, and ``ptp_now`` shows the written value in
       cycle *r* + 4. A write with nanoseconds of 10\ :sup:`9` or more, or with ``TBL_DATA3``
       bits 31:16 set, is refused with an error response.
   * - 1
     - step
     - write only. ``TBL_DATA0`` is a signed nanosecond offset, greater than -2\ :sup:`29` and
       less than 2\ :sup:`29`. It is added once, so that ``ptp_now`` in cycle *r* + 6 is
       ``ptp_now`` of cycle *r* + 5 plus the increment plus the offset. An offset outside the
       range is refused with an error response. Larger corrections are made with a clock write.
   * - 2
     - egress records
     - read only, each read takes the oldest record: ``TBL_DATA0`` nanoseconds, ``TBL_DATA1``
       seconds 31:0, ``TBL_DATA2`` seconds 47:32 (15:0), tag (19:16), preemptable (20) and port
       (24:21), ``TBL_DATA3`` records held before this read (6:0) and valid (31). A read of an
       empty FIFO returns valid 0.
   * - 3
     - counters
     - index 0 ingress captures lost, 1 egress events lost, 2 egress records lost. ``TBL_DATA0``
       holds the count, which saturates at 2\ :sup:`32` - 1. A write clears the counter.

Any other select, a read of the step table or a write of the record table gets an error response.
The time unit answers a request in cycle *r* in cycle *r* + 2, and a record read in cycle *r* + 4.

Timestamps
~~~~~~~~~~

Each line port delivers SFD events, which the time unit takes in the cycle they are valid. The
capture time of an event taken in cycle *n* is

    floor(*T* - *L* + *lane* × 52,429 / 65,536 ns)

where *T* is ``ptp_now`` of cycle *n* plus the fraction rounded down to 2\ :sup:`-16` ns, *L* is
the latency below and *lane* is the lane field of the event (0.8 ns a byte at 10G). Events of 1G
ports use lane 0. How the latencies arise is given in the Timestamps section of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Latency (parameter)
     - 10G
     - 1G
   * - receive (``LatencyXg``, ``LatencyG`` of ``tsn_time_rx_capture``)
     - 30.2875 ns
     - 28.6875 ns
   * - transmit (``LatencyXg``, ``LatencyG`` of ``tsn_time_tx_record``)
     - 4.6875 ns
     - 4.6875 ns

Every port has a holding register for one event and ``rx_ts_ready`` is low while it is full. The
holding registers are served round robin, one per cycle, so a register is free again at most 12
cycles after it was filled. Events of one port are at least 51 ns apart, so ``rx_ts_ready`` is
always high when an event arrives in normal operation.

Captures go into one FIFO of four entries per port and stream. A capture taken in cycle *n* can be
found from cycle *n* + 5, or up to 11 cycles later when other ports are served first. A query in
cycle *q* returns ``ts_result_valid`` in cycle *q* + 2 with the oldest capture of the port and
stream whose tag matches, as the FIFO stood in cycle *q* + 1. That capture and all older ones of
the FIFO are discarded. A query without a match returns ``ts_result_found`` 0 and discards
nothing. A capture that finds its FIFO full pushes out the oldest one, which is counted.

Egress SFD events become records of port, stream, tag and capture time in a FIFO of 64 records.
The tag is the frame tag of the first beat, the number of the frame among those written into its
TX FIFO, modulo 16.
An event of a port whose holding register is still full is lost and counted, and so is a record
that finds the FIFO full. The records are kept in a SECDED RAM. A single-bit error is corrected
and raises a corrected fault of the time unit. A double-bit error raises an uncorrectable fault
and the record read gets an error response. Both faults carry the RAM address as index.

Safety unit
~~~~~~~~~~~

Every unit drives one fault event per cycle on its ``fault_in`` input of the safety unit. The
gate unit has a second input (source 15), which carries events of unit 12 for the upper half of
its lists. Each event has a class, a unit number and an index, and is seen by the class line and
by the record FIFO.

A class line is high in cycle *n* + 1 when an event of its class is on ``fault_in`` in cycle *n*,
so the latency is exactly one cycle. The line stays high until ``fault_ack`` of its class is high.
In every cycle the acknowledge is applied first and the new events second::

    fault_line(n+1) = (fault_line(n) and not fault_ack(n)) or event(n)

An event in the cycle of the acknowledge therefore keeps the line high without a gap. A level
acknowledge held high leaves a one-cycle pulse on the line for every event.

Each event becomes a 104-bit record (``fault_rec_t``) on ``rec``.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Bits
     - Field
     - Meaning
   * - 103:101
     - ``fault_class``
     - corrected 0, uncorrectable 1, timing 2, stream 3, watchdog 4
   * - 100:96
     - ``unit``
     - unit number of the source
   * - 95:80
     - ``index``
     - given by the source (register offset, table entry, RAM address, port)
   * - 79:0
     - ``time_stamp``
     - ``ptp_now`` of the cycle in which the event was on ``fault_in``

The line ports report as unit 11 with the port number as index. Their events are given below.
When several are pending, one leaves per cycle, crossing errors first, then link losses and then
voter mismatches, and the lower port first within a kind.

.. list-table:: Port faults, unit 11
   :header-rows: 1
   :widths: 55 20 25

   * - Event
     - Class
     - Index
   * - ``link_up`` of the port falls (as seen after its synchronizer) while one of the port's
       class queues holds a copy
     - stream (3)
     - port
   * - the core side of the receive cell crossing or of the receive timestamp crossing shows more
       entries than its depth while it is not blocked, which only an upset in a pointer or its
       synchronizer can cause
     - uncorrectable (1)
     - port
   * - a voted copy of a triplicated state machine of the port's MAC merge disagreed with the
       other two and was corrected
     - corrected (0)
     - port

A link loss with empty class queues raises no event, and neither does a transmit reset. The
transmit crossings are not checked, and MAC merge assembly errors are not yet reported.

Every source has a holding queue as deep as its event budget (Safety interface, event budgets).
The queue heads enter the record FIFO round robin, one per cycle, except that of source 15, which
has a write port of its own and is taken in every cycle. Up to two records are therefore written
in a cycle, and the round-robin record goes first. An event is lost in its queue only when its
source has sent more than its budget, and it is then counted like an event that finds the FIFO
full. The FIFO holds 64 records in a SECDED RAM plus two in the output register of
``rec``, 66 in all, and an event that finds it full is lost. When two records are written in a
cycle with one place left, the second is lost. A record is on ``rec`` six cycles after its event
at the earliest, and the island can take one record every two cycles. Lost events still raise
their class line. A single-bit error in the record RAM is corrected, and errors in it are
reported as events of the safety unit with the record's FIFO position (0 to 63) as index.

.. list-table:: Safety status, table 0 index 0
   :header-rows: 1
   :widths: 20 30 50

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``overflow_count``
     - lost records, saturating at 65,535
   * - 16
     - ``overflow``
     - sticky, set by every lost record
   * - 38:32
     - ``level``
     - records in the RAM
   * - 68:64
     - ``fault_line``
     - the class lines

A write of the status entry clears the count and the flag. The other selects of the safety unit
are described under safety monitors.

MAC merge tables
~~~~~~~~~~~~~~~~

Table port 13 holds one entry per line port in each select, with the port number as index. An
index at or above the number of line ports, any other select, a write of select 1 or 2, and a
write of select 0 with ``verify_time`` 0 or above 128 get an error response and change nothing.
The unit answers a request in cycle *r* in cycle *r* + 1. Frame preemption is described in the
interface specification.

.. list-table:: Configuration, select 0, read and write
   :header-rows: 1
   :widths: 15 25 10 50

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``preempt_enable``
     - 0
     - the transmitter may preempt
   * - 1
     - ``verify_disable``
     - 0
     - preempt without verification
   * - 15:8
     - ``verify_time``
     - 10
     - verify timer in milliseconds, 1 to 128, counted in transmit clock cycles, 156,250 a
       millisecond at 10G and 125,000 at 1G
   * - 17:16
     - ``add_frag_size``
     - 0
     - minimum non-final mPacket of ``64 * (1 + add_frag_size)`` bytes
   * - 31:24
     - ``preemptable``
     - 0
     - one bit per class, set for a preemptable class
   * - 127:126
     - ``inject``
     - (write only)
     - 01 stores the entry with a single-bit error, 10 with a double-bit error

The bits not listed read as zero. Each entry is stored as a 26-bit SECDED codeword (20 data bits)
and decoded in every cycle to drive the port and the scheduler. A single-bit error is corrected
in the decoded value at once, the codeword is written back in the next cycle and one corrected
fault is raised. A double-bit error raises one uncorrectable fault and is not reported again
until the entry is written. An injected error flips ``preempt_enable``, and ``verify_disable`` as
well for a double error. The outputs to the port and to the scheduler change two core cycles
after a write request. The rule for changing the configuration while ``preempt_enable`` is set is
given with frame preemption.

.. list-table:: Receive counters, select 1, read only
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Counter
   * - 31:0
     - assembly errors
   * - 63:32
     - SMD errors
   * - 95:64
     - reassembled frames
   * - 127:96
     - fragments received

.. list-table:: Transmit counters and status, select 2, read only
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - fragments sent
   * - 63:32
     - holds
   * - 95:64
     - abandoned remainders
   * - 98:96
     - verify state: disabled 0, initial 1, verifying 2, succeeded 3, failed 4
   * - 99
     - preemption active

The counters are cleared by a core reset only and wrap. Each has one parity bit, which is checked
when the counter is updated and when its entry is read. A parity error raises an uncorrectable
fault, and a read of an entry that holds a bad counter gets an error response. The counter
numbers used in the fault index are the order of the two tables above, 0 to 3 for the receive
counters and 4 to 6 for the transmit counters. A counter shows an event two core cycles after
the event's pulse on ``mm_events`` of the port.

.. list-table:: MAC merge faults, unit 14
   :header-rows: 1
   :widths: 45 20 35

   * - Event
     - Class
     - Index
   * - double-bit error in a configuration entry
     - uncorrectable (1)
     - port
   * - parity error in a counter
     - uncorrectable (1)
     - 0x0100 + port × 8 + counter
   * - single-bit error in a configuration entry, corrected
     - corrected (0)
     - port

One fault leaves per cycle, in the order of the table and the lowest index first within a kind.
The configuration entries correct themselves, so the MAC merge has no scrub owner.
