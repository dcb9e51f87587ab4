Tables
------

The tables and counters of the units are reached through the table window of the register
chapter. A command names a table port, a table select and an index, and carries up to 128 bits of
data in ``TBL_DATA0`` (bits 31:0) to ``TBL_DATA3`` (bits 127:96). Bits above an entry read as
zero. A table select or index that a port does not know gives an error response.

Receive counters (table port 7)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress arbiter counts the frames of each port as they are handed to the frame pipeline. The
counters wrap. A write sets the counters of the port to the fields of the data, so a write of zero
clears them. An index above 12 gets an error response. The counters of a port are one word of a
counter RAM (Counter RAMs in the safety chapter). A parity error in the word raises an
uncorrectable fault of the arbiter with index 0x0100 + port, and reads of the port get an error
response until the port is written.

.. list-table:: Receive counters, select 0, index = port
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - frames passed to classification
   * - 63:32
     - bytes of those frames, FCS included
   * - 79:64
     - frames dropped with a receive error (FCS error, XGMII or GMII error, oversize cut)
   * - 95:80
     - frames dropped for their length (below 64 or above 1,522 bytes)
   * - 111:96
     - frames dropped because the port is disabled
   * - 127:112
     - frames abandoned (receive reset in mid-frame, a frame cut because no buffer cell was free)

.. list-table:: Receive reset counters, select 1, index = port 0 to 11
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - cells discarded from the receive crossing by a receive reset
   * - 31:16
     - frames in progress at the receive MAC when a receive reset was asserted

The receive reset counters are kept in the port and cleared only by a core reset. A write of
select 1 gets an error response.

Stream identification (table port 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream table holds 1,024 entries in 256 sets of four (index = set × 4 + way) and 16 overflow
entries (index 1,024 + *n*). The table select is the word of the entry. Writes of words 0 and 1
are staged, and a write of word 2 commits the whole entry. Word 1 is the IP source address and
word 2 the IP destination address (an IPv6 address in bits 127:0 with its first octet in bits 127:120, an IPv4
address in bits 31:0 with its first octet in bits 31:24). A lookup tries the IP key, then
the destination key (null and active destination identification), then the source key. Within a
key the hash ways come before the overflow entries, and the lowest way or index wins. A frame
without a VLAN tag matches VID 0. The set of a key is the 16-bit CRC (polynomial 0x1021, initial
value 0, most significant bit first) of the key, folded to eight bits by XOR.

Every way that a lookup, a table read or a scrub reads with a corrected or uncorrectable error is
reported with its entry index (set × 4 + way), so several errors of one set read in one cycle give
one record each. Each way of each of the two copies and the overflow entries hold up to two
pending events, and a repeat of the newest one is merged. Lookups do not write corrected words
back. The scrubber does.

.. list-table:: Stream entry, word 0
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - ``valid``
   * - 2:1
     - kind: 0 null, 1 source MAC and VLAN, 2 active destination MAC and VLAN, 3 IP
   * - 3
     - IPv6
   * - 13:4
     - stream handle
   * - 25:14
     - VID
   * - 73:26
     - MAC address
   * - 79:74
     - DSCP
   * - 87:80
     - IP protocol
   * - 103:88
     - source port
   * - 119:104
     - destination port
   * - 121:120
     - error injection on write (01 single, 11 double); reads return 0

Buffer (table port 2)
~~~~~~~~~~~~~~~~~~~~~

All buffer tables are read only. A write gets an error response.

.. list-table:: Buffer status, select 0, index 0
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - free cells
   * - 31:16
     - free copy descriptors
   * - 47:32
     - cells in use
   * - 63:48
     - copy descriptors reserved by admission and not yet queued
   * - 64
     - no dropped frame is waiting to return its cells

.. list-table:: Queue state, select 1, index = queue
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - head copy
   * - 31:16
     - tail copy
   * - 47:32
     - queued copies
   * - 63:48
     - cells counted against the queue
   * - 64
     - queue not empty

.. list-table:: Drop counters, select 2, index = reason
   :header-rows: 1

   * - Index
     - Frames released without a queued copy
   * - 0
     - empty egress set
   * - 1
     - receive error
   * - 2
     - length
   * - 3
     - filtered
   * - 4
     - admission, including frames cut because no buffer cell was free
   * - 5
     - recovery discard
   * - 6
     - abandoned
   * - 7
     - every admitted copy withdrawn before enqueue

The cells counted against port *p* are read with select 3, index *p*, in bits 15:0.

Forwarding (table port 1)
~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 127:126 of a write are diagnostic error injection into the written word: ``01`` flips data
bit 0 (a single-bit error) and ``1x`` flips bits 0 and 1 (a double-bit error). A read of a word
with an uncorrectable error returns an error response. A table write and a learning update of the
same set take effect in the order in which they reach the table, and the later one wins.

.. list-table:: Learning table, select 0, index = set × 4 + way
   :header-rows: 1

   * - Bits
     - Field
   * - 47:0
     - MAC address, first octet in bits 47:40
   * - 59:48
     - VID (0 in VLAN-unaware mode)
   * - 67:60
     - destination port, or multicast group when ``mcast`` is set (a port number of 13 or more
       forwards nowhere)
   * - 68
     - ``mcast``: the destination is a multicast group
   * - 69
     - ``age``: refreshed since the last aging visit
   * - 70
     - ``static``
   * - 71
     - ``valid``

.. list-table:: VLAN table, select 1, index = VID
   :header-rows: 1

   * - Bits
     - Field
   * - 12:0
     - member set, one bit per port
   * - 25:13
     - untagged set
   * - 26
     - ``valid``

.. list-table:: Multicast groups, select 2, index = group (0 to 255)
   :header-rows: 1

   * - Bits
     - Field
   * - 12:0
     - port mask

Egress (table port 3)
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Transmit counters, select 0, index = port
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - frames started on the port
   * - 63:32
     - transmit underruns
   * - 95:64
     - frames dropped by the editor (FCS mismatch or uncorrectable buffer word)
   * - 127:96
     - transmission overruns, copies discarded at the queue head as too long for their class

A frame is counted as started when its SFD or SMD-S leaves the port. A preemptable frame
abandoned before its first byte is therefore not counted, and a frame whose remainder was
abandoned is counted again when it is sent again. The host port counts a frame when the host
adapter starts it.

A write of any data clears the counters of that port. The counters of a port are one word of a
counter RAM (Counter RAMs in the safety chapter). A parity error in the word raises an
uncorrectable fault of the scheduler with index 0x0400 + port, and reads of the port get an
error response until the port is written.
