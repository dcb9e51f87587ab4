Host port
---------

The host port is port 12. It has an ingress adapter (``tsn_host_rx``) that turns AXI4-Stream
frames from the host into cells for the ingress arbiter, and an egress adapter
(``tsn_host_tx``) that turns the beats of the host read context into AXI4-Stream frames to the
host. Both run in the core clock domain. Host frames are classified and buffered like the frames
of a line port. The port control register of port 12 enables the port and its learning, and the
host port is always up while the core is out of reset.

Frames that ask for an egress timestamp produce a record when they leave a line port. The
records and the counters of both adapters are read through table port 11 (``tsn_host_ts``).

Ingress
~~~~~~~

The host sends frames without FCS, one 256-bit beat per transfer with byte 0 in ``tdata[7:0]``.
Every beat but the last carries 32 bytes and its ``tkeep`` is not read. On the last beat the
highest set bit of ``tkeep`` gives the number of bytes, and a last beat with ``tkeep`` zero
counts as one byte. The sideband is read on the first beat of a frame only.

.. list-table:: Host ingress sideband, ``host_rx_tuser``
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 2:0
     - ``pcp``
     - not read
   * - 14:3
     - ``dest_mask``
     - line ports for a direct frame, bit *p* for port *p*
   * - 15
     - ``direct``
     - send the frame to the ports of ``dest_mask`` instead of the ports of the address lookup
   * - 16
     - ``ts_req``
     - make an egress timestamp record for every line port that sends the frame

A direct frame with ``dest_mask`` zero is forwarded by its address. Direct frames do not learn.

The adapter computes the CRC-32 as the beats arrive and appends it, so the frame enters the
buffer with a good FCS. The adapter accepts one beat per cycle. A frame whose FCS does not fit
into its last beat, and a padded frame of one beat, take one extra cycle, during which
``host_rx_tready`` is low.

.. list-table:: Host frame length rules (length without FCS)
   :header-rows: 1

   * - Length
     - Outcome
     - Counter
   * - 1 to 59 bytes
     - padded with zero bytes to 60, then the FCS is appended (64 bytes stored)
     - 1
   * - 60 to 1,518 bytes
     - the FCS is appended
     - 0
   * - above 1,518 bytes
     - cut at the beat that passes 1,518 bytes, ended with the cut status and dropped by the
       arbiter as a receive error, the rest of the frame up to ``tlast`` is discarded
     - 2

The ingress timestamp of a host frame is the PTP time of the core cycle in which its first beat
is accepted, with no latency correction. The frame keeps it in its descriptor and on the host
egress sideband.

Cells are handed to the arbiter from a FIFO of four cells. The arbiter serves the host after
every line source, so host frames take the beat bandwidth that the line ports leave. Host frames
enter the frame pipeline in the order the host sent them.

``host_rx_tready`` is low while the core is in reset, until the tables have been initialized
after a reset, while a padding or FCS beat is inserted, and while the cell FIFO is full.

Egress
~~~~~~

Frames queued for port 12 are read by the host read context (context 24), which has no
preemptable MAC. The editor writes their beats into a 16-beat FIFO in the core domain. The FIFO
reports its free space to the scheduler as a line TX FIFO does, and a frame leaves it only after
the scheduler has given it a start permit. Frames leave with their FCS.

.. list-table:: Host egress sideband, ``host_tx_tuser``
   :header-rows: 1

   * - Bits
     - Field
   * - 79:0
     - ingress timestamp of the frame (seconds in 79:32, nanoseconds in 31:0)
   * - 83:80
     - ingress port

``host_tx_tuser`` holds its value for every beat of a frame. ``host_tx_tkeep`` is all ones on
every beat but the last, and contiguous from byte 0 on the last. ``host_tx_tlast`` marks the last
beat.

A frame that the editor marks bad before its first beat is written is not sent. A frame that is
marked bad after its first beat has left ends with an extra last beat whose ``tkeep`` is zero,
and the host must discard such a frame. Both are counted (counter 6).

When ``host_tx_tready`` is low the FIFO fills and the host context is given no further read
slots. Frames for the host then wait in the queues of port 12, within the admission limits of
that port. No beat is dropped or reordered. Read slots of the line contexts depend only on their
own FIFOs, so a held host port does not slow the line ports.

Egress timestamp records
~~~~~~~~~~~~~~~~~~~~~~~~

A host frame with ``ts_req`` set carries the request to every egress copy. For every line TX FIFO
the adapter numbers the frames written into it, modulo 16, and puts the number on the first beat
as its frame tag. It keeps the request bit of each frame under its tag, and the SFD event of the
FIFO takes the bit of the tag it returns. A frame that never starts (flushed, or discarded before
its first byte) leaves its bit set until the tag is given to a new frame, which counts the request
as unanswered (counter 13). A transmit reset of a port clears the bits of that port.

An SFD event whose bit is set writes a record into a FIFO of 64 records. The time is the PTP time
of the SFD event, corrected by the transmit latency of the port (25 ns for a 10G port, 30 ns for
a 1G port) in whole nanoseconds. A copy sent to the host port makes no record, because the host
port has no SFD.

Table port 11
~~~~~~~~~~~~~

A read of select 0 takes the oldest record from the FIFO. When the FIFO is empty the read returns
zero. A write to select 0 gets an error response. An error in the record RAM is reported as a
fault of unit 13 with the record address as index, and an uncorrectable one also gives an error
response. The record RAM is scrubbed through scrub owner ``ScrubHost`` in the same way as the
record RAM of the time unit (Safety monitors, Scrub owners). A scrub reads only records held in
the FIFO, and what it finds is reported with the same class and index as a read.

.. list-table:: Timestamp record, select 0
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - nanoseconds of the egress time
   * - 79:32
     - seconds of the egress time
   * - 83:80
     - frame tag, the number of the frame among those written into its TX FIFO, modulo 16
   * - 84
     - preemptable MAC
   * - 88:85
     - egress port
   * - 102:96
     - records in the FIFO before this read, this one included
   * - 127
     - record valid

Select 1 holds the counters, index = counter number, in bits 31:0. They saturate at all ones and
are cleared by a write to their index. An index above 13 gets an error response.

.. list-table:: Host counters, select 1
   :header-rows: 1

   * - Index
     - Count
   * - 0
     - frames accepted from the host and passed on with an FCS
   * - 1
     - frames padded to 60 bytes
   * - 2
     - frames cut above 1,518 bytes
   * - 3
     - frames discarded after a reset (see below)
   * - 4
     - cycles with ``host_rx_tvalid`` high and ``host_rx_tready`` low
   * - 5
     - frames delivered to the host
   * - 6
     - frames to the host ended early or not sent for an error mark
   * - 7
     - cycles with ``host_tx_tvalid`` high and ``host_tx_tready`` low
   * - 8
     - frames to the host that found no ingress port and time to go with them
   * - 9
     - frames ended by ``tlast`` on the host ingress stream, any outcome
   * - 10
     - beats delivered to the host
   * - 11
     - timestamp records written
   * - 12
     - timestamp records lost, the holding register of a port busy or the FIFO full
   * - 13
     - timestamp requests unanswered, the frame never started before its tag was given again

Reset
~~~~~

Both adapters are reset with the core, and their FIFOs, records and counters are cleared. The
ingress adapter cannot tell from a beat whether it starts a frame, so it keeps one flag across
the reset that is set from the first offered beat of a frame until its ``tlast`` is taken. A
frame is offered from the first rising clock edge at which its first beat has ``host_rx_tvalid``
high, so a frame whose ``host_rx_tvalid`` rose less than a cycle before the reset was not yet
offered.

.. list-table:: Host ingress frames at a core reset
   :header-rows: 1

   * - Frame when the reset came
     - After the reset
   * - ended, or not yet offered
     - taken whole, also when ``host_rx_tvalid`` rises during the reset or in the first cycle
       after it
   * - offered, with ``host_rx_tvalid`` high from the reset until the first cycle after it
     - every beat up to and including the first ``tlast`` is discarded (counter 3), whether or
       not its first beat had been taken
   * - offered, with ``host_rx_tvalid`` low in any cycle of the reset or in the first cycle
       after it
     - the rest of the frame is taken as a new frame

A host therefore keeps ``host_rx_tvalid`` high inside a frame until the reset has ended, which it
does while it waits for ``host_rx_tready``. The flag has no reset, and ``host_rx_tvalid`` low in
one cycle of the power-on reset clears it, as AXI4-Stream requires of a master in reset. A frame
partly delivered to the host when the reset came ends without ``tlast``, and its bytes run into
the next frame, which then fails its FCS check.
