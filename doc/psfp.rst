Per-stream filtering and policing
---------------------------------

``tsn_psfp`` is placed in the frame pipeline between stream identification and forwarding. It
applies the stream filters, stream gates and flow meters of IEEE 802.1Q, clause 8.6.5 (per-stream
filtering and policing, from 802.1Qci), and it isolates babbling ports. It takes one frame every
two core cycles, like the units around it, and adds 10 or 11 cycles to the pipeline latency.

A frame that the unit discards leaves it with ``drop`` set to ``DropFilter`` and is counted as
filtered (buffer drop reason 3) and, in the statistics, only as received, so forwarding,
learning and admission ignore it. A frame that already carries a drop reason passes untouched and
is not counted. A frame that matches no filter and does not come from an isolated port passes
unchanged.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``in_valid``, ``in_ready``, ``in_desc``
     - in
     - frame descriptor from stream identification; ``in_ready`` is asserted only on even step
       counts
   * - ``out_valid``, ``out_ready``, ``out_desc``
     - out
     - frame descriptor to forwarding, with ``drop``, ``ipv_valid`` and ``ipv`` set
   * - ``stream_gate_open[63:0]``
     - in
     - state of each stream gate, sampled when the frame is filtered
   * - ``stream_gate_ipv[63:0]``
     - in
     - internal priority value of each gate: bit 3 valid, bits 2:0 the value
   * - ``rx_cut[11:0]``
     - in
     - one-cycle pulse per line port when its receive MAC cuts a frame at 1,536 bytes
   * - ``port_isolated[11:0]``
     - out
     - the port is isolated; this is also an output of the switch
   * - ``tbl_req``, ``tbl_rsp``
     - in, out
     - table port 8
   * - ``fault``
     - out
     - fault events of the unit (``UnitPsfp``)
   * - ``init_done``
     - out
     - the post-reset walk is finished

The stream gate states and IPVs come from the stream gate lists of the gate unit (see the gate
control list chapter).

Step count
~~~~~~~~~~

The unit keeps a 9-bit step count that is 0 in the first cycle after the core reset and advances
every core cycle. Frames are accepted only on even step counts. During the first 1,024 cycles the
post-reset walk writes every entry of every table of the unit with good check bits, and
``init_done`` stays low, so no frame and no table access is taken.

Stream filters
~~~~~~~~~~~~~~

The priority of a frame is the PCP of its VLAN tag, or the default priority of its ingress port
when it has no tag. The stream map holds a row of eight filter slots (one per priority) for each
of the 1,024 stream handles, and one wildcard row at index 1,024. A frame with a stream handle
takes the filter in the slot of its priority in its handle's row. When that slot is empty, or the
frame has no stream handle, the wildcard row is used. A filter that should match every priority
is written into all eight slots of the row. When both slots are empty the frame matches no filter.

There are 256 filters. Each names a maximum SDU, an optional stream gate and an optional flow
meter. A matched frame goes through these checks in order, and the first that fails discards it:

#. Maximum SDU. When ``max_sdu`` is not 0, a frame whose length (all its bytes, FCS included, as
   counted at ingress) is above ``max_sdu`` fails. A filter in the blocked state fails every frame.
   When ``blocked_enable`` is set, a frame that fails for its length also puts the filter into the
   blocked state, which is left only when software clears it through the status select.
#. Stream gate. When ``gate_enable`` is set, the frame fails if its gate is closed. When the gate
   is open and its IPV is valid, the frame leaves with ``ipv_valid`` set and ``ipv`` taken from
   the gate.
#. Flow meter. When ``meter_enable`` is set, the frame is metered and fails if the meter
   discards it.

The closed-due-to-invalid-receive and closed-due-to-octets-exceeded gate states are not built.

When ``ipv_valid`` is set, the forwarding unit uses ``ipv`` in place of the frame's priority to
find its traffic class in ``PCP_CLASS``, and every copy of the frame is queued in that class. The
PCP of the frame's tag, and of a tag inserted at egress, is not changed.

Flow meters
~~~~~~~~~~~

The 256 meters are two-rate three-color meters as defined in RFC 4115 and used by 802.1Qci. Token
counts are bytes with 12 fraction bits, 20 integer bits each. A meter is refreshed once every 512
cycles (960 ns at 533 MHz). The rates are given as bytes per refresh with 12 fraction bits, so a
rate of *R* bit/s is ``round(R / 8 × 512 / f × 4096)`` with *f* the core clock (1 Gb/s is
491,520 at 533.33 MHz). No multiplication or division is done in the datapath.

At each refresh, with committed tokens *C*, excess tokens *E* and committed overflow
*O* = max(0, *C* + CIR − CBS):

* *C* becomes min(CBS, *C* + CIR).
* Without coupling, *E* becomes min(EBS, *E* + EIR).
* With coupling, *E* becomes min(EBS, *E* + EIR + *O*).

A frame of *B* bytes is marked as follows. In color-blind mode it is green if *C* ≥ *B* (and *C*
is reduced by *B*), else yellow if *E* ≥ *B* (and *E* is reduced by *B*), else red. In
color-aware mode a frame with the DEI bit set is yellow if *E* ≥ *B* (and *E* is reduced), else
red. A red frame takes no tokens. The meter discards red frames, and yellow frames when
``drop_yellow`` is set. When ``mark_enable`` is set, the first discard sets the meter's
mark-all-red state, after which every frame is red until software clears the state.

Writing a meter's configuration restarts it with both buckets full and mark-all-red clear.

Order of refreshes and frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each meter operation reads the meter state, computes and writes it back. The state of meter *m*
is read for its refresh at step count (2\ *m* + 3) mod 512, and for a frame at 6 cycles after
the frame was accepted (always an even step count, so never in the same cycle as a refresh).
Operations on one meter take effect in the order of these reads. The first refresh happens after
the post-reset walk.

Two frames of different streams that share a meter can reach it two cycles apart, and a refresh
of the same meter can fall between them. The write back of an operation lands three cycles after
the read of a later operation could have been issued, so the unit forwards the results of the
three newest operations to a later operation on the same meter (a bypass, with no stall). No
deduction or refresh is lost, whatever the spacing. The per-filter counters use the same bypass.

Babbling ports
~~~~~~~~~~~~~~

For each line port the unit counts receive cuts and frames that a meter discarded. Both counts
are cleared at the end of every isolation window (a fixed window of ``window`` cycles that runs
from reset; a window of 0 never ends). When a count reaches its nonzero threshold and the port is
enabled for isolation, the port is isolated: ``port_isolated`` of the port is set, a stream fault
with the port number as its index is raised, and every frame from the port is discarded before
filtering and is not counted. The port stays isolated until software releases it, which also
clears its counts. The release takes effect in the cycle after the table write, so every frame
of the port that reaches the unit after the write has been answered is filtered as usual.

The isolation policy (select 7, index 0) is stored as one SECDED codeword and decoded in every
cycle into the register that the counting logic uses, so a new policy applies from the second
cycle after the write. A corrected word is rewritten from that register in the next cycle and
reported once. An uncorrectable word is reported once, stays in use as decoded and makes reads of
the policy answer with an error until software writes it again. The blocked states of the 256
filters are kept in three copies that are voted and reloaded from the vote in every cycle, so an
upset of one copy lasts one cycle and is reported as corrected.

Table port 8
~~~~~~~~~~~~

Entries of the stream map, filter and meter configuration and the isolation policy are stored
with SECDED. A write sets bits 127:126 of the data as the injection field of the tables chapter.
A write of select 4 with a nonzero injection field flips one copy of the filter's blocked state
for one cycle. A read of an entry with an
uncorrectable error gets an error response. A write of a meter's configuration or state is
answered without an error, also when it injects a double error. An index outside a select gets an error response.

.. list-table:: Selects of table port 8
   :header-rows: 1

   * - Select
     - Index
     - Contents
   * - 0
     - stream handle 0 to 1,023, wildcard row 1,024
     - stream map row
   * - 1
     - filter 0 to 255
     - filter configuration
   * - 2
     - filter 0 to 255
     - counters, first word (a write clears all six counters of the filter)
   * - 3
     - filter 0 to 255
     - counters, second word (a write clears all six counters of the filter)
   * - 4
     - filter 0 to 255
     - bit 0: blocked state; a write with bit 0 set clears it
   * - 5
     - meter 0 to 255
     - meter configuration; a write restarts the meter
   * - 6
     - meter 0 to 255
     - meter state; a write with bit 0 set clears mark-all-red
   * - 7
     - 0
     - isolation policy
   * - 7
     - 1
     - bits 11:0: isolated ports; a write releases the ports whose bits are set
   * - 7
     - 2 to 13
     - bits 7:0 receive cuts and bits 31:16 discarded frames of port *index* − 2 in the
       current window

.. list-table:: Stream map row
   :header-rows: 1

   * - Bits
     - Field
   * - 9\ *p* + 7 : 9\ *p*
     - filter for priority *p*
   * - 9\ *p* + 8
     - slot valid for priority *p*

.. list-table:: Filter configuration
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - ``max_sdu`` in bytes, 0 for no check
   * - 16
     - ``blocked_enable``
   * - 17
     - ``gate_enable``
   * - 23:18
     - stream gate
   * - 24
     - ``meter_enable``
   * - 32:25
     - meter

.. list-table:: Meter configuration
   :header-rows: 1

   * - Bits
     - Field
   * - 23:0
     - CIR, bytes per refresh with 12 fraction bits
   * - 43:24
     - CBS, bytes
   * - 67:44
     - EIR, bytes per refresh with 12 fraction bits
   * - 87:68
     - EBS, bytes
   * - 88
     - coupling flag
   * - 89
     - color-aware mode
   * - 90
     - ``drop_yellow``
   * - 91
     - ``mark_enable``

.. list-table:: Meter state
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - committed tokens, bytes with 12 fraction bits
   * - 63:32
     - excess tokens, bytes with 12 fraction bits
   * - 64
     - mark-all-red

.. list-table:: Isolation policy
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - ports enabled for isolation
   * - 23:16
     - receive cut threshold, 0 for none
   * - 47:32
     - discarded frame threshold, 0 for none
   * - 95:64
     - window in core cycles, 0 for no window

Counters
~~~~~~~~

Each filter has six 32-bit counters that wrap. A frame is counted by the filter it matched,
unless it comes from an isolated port.

.. list-table:: Counters
   :header-rows: 1

   * - Select, bits
     - Frames
   * - 2, 31:0
     - matching the filter
   * - 2, 63:32
     - passing the stream gate (and the SDU check)
   * - 2, 95:64
     - passing the SDU check and discarded by a closed gate
   * - 2, 127:96
     - passing the SDU check
   * - 3, 31:0
     - not passing the SDU check (oversize or blocked)
   * - 3, 63:32
     - discarded by the flow meter (red, or yellow with ``drop_yellow``)

Faults
~~~~~~

A corrected or uncorrectable error found in a table read is reported with its class. The fault
index is the stream handle for the stream map (1,024 for the wildcard row), 0x1000 plus the filter
for the filter configuration, 0x2000 plus the filter for counters, and 0x5000 plus the meter for
meter configuration (0x5100 plus the meter for meter state). A blocked state whose copies
disagree is reported as corrected with index 0x4000 plus the filter, and the isolation policy
with index 0x7000. Scrub requests read the map, filter, meter and counter tables with the same
indexes, as described in the safety monitors chapter (Scrub owners). A corrected word of the stream map,
the filter configuration or the meter configuration is written back two cycles after its read, so
it is reported once. The write-back is skipped when a table write or the reset walk has the write
port in that cycle or wrote the RAM in the two cycles before, and the next read then reports the
word again. Counters and meter state are rewritten by every update. An isolated port raises a
stream fault with the port number as index. A frame whose filter configuration cannot be read is
discarded. A meter whose state cannot be read restarts with empty buckets and discards the frame.
Counters that cannot be read restart from zero.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two frames on one meter, 2 to 16 cycles apart
     - both take effect in acceptance order, with no lost deduction
   * - refresh and frame on one meter
     - applied in the order of their state reads as given above
   * - software clear of the blocked state and an oversize frame of the filter in the same cycle
     - the filter stays blocked
   * - software release of a port and an event that trips it in the same cycle
     - the port is released
   * - table access to a meter or counter and frame traffic
     - the access takes a free slot and goes through the same bypass, so it sees every earlier
       frame
