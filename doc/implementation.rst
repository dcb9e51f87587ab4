Implementation
==============

Synthesis
---------

The full build (``rtl/full.f``, top ``tsn_switch_top``) is synthesized with Yosys and its slang
front end for ASAP7, with the regular threshold voltage standard cells of the slow corner (SS
Liberty), and timed with OpenSTA at the same corner. ``make synth`` runs the whole flow into
``$(BUILD)/synth`` and prints the summary table. ``make synth-<unit>`` synthesizes one unit again
and retimes the design. Neither target runs in CI. The PDK is read from
``$FLOW_HOME/platforms/asap7``.

The design is synthesized unit by unit from one script (``syn/synth.tcl``). It holds about 1.6
million cells, and split into units it can be mapped two runs at a time and one unit can be
mapped again alone. A flat run was not tried. The hierarchy is kept through elaboration, and each
unit under the top level is then flattened and mapped in a Yosys run of its own. The top-level
glue is mapped last with the units as black boxes. The eight 10G ports and the four 1G
ports have no parameters, so one port of each kind is synthesized and instantiated for all of
them. Adders are mapped as Kogge-Stone prefix trees (the OpenROAD flow's ``lcu_kogge_stone.v``)
and abc maps for delay against the core period.

Each unit netlist is then buffered by OpenROAD (``repair_design -buffer_gain``) with its inputs
driven by a ``BUFx2``, because abc sizes every net for a nominal load and does not see the macro
pins. Without this step the nets to tiled macros have slews of several nanoseconds. The top-level
glue is not buffered, and a unit's outputs are not buffered for the loads they meet in other
units. OpenSTA then links the buffered netlists into the full hierarchy and times
it against ``syn/tsn_switch_top.sdc``. A unit is synthesized again only when a source or a
synthesis script is newer than its netlist. The whole run took about an hour on the shared
machine, and the buffer manager alone about 20 minutes.

Memories
~~~~~~~~

An array of more than 4,096 stored bits (data and check bits) is placed in PDK macros by the RAM
wrapper. The one-port wrapper ``tsn_ram_sp`` uses the fakeram macros, which have no write mask,
and ``tsn_ram_1r1w`` uses the fakeregfile macros with the write mask tied high. The macros are
tiled in rows and columns. The upper address bits select the row, and the last column carries
unused pad bits. The shape with the fewest macros is chosen, and among equal counts the one with
the fewest unused bits. SECDED encoding, error injection and decoding stay in the wrapper, and the
read latency is unchanged because the macro's output register takes the place of the wrapper's
read register. Arrays of 4,096 bits or fewer stay behavioural and are mapped to flip-flops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x stored bits
     - Macro
     - Macros
   * - cell buffer banks (4)
     - 8,192 x 288
     - ``fakeram7_2048x39``
     - 4 x 32
   * - queue records
     - 8,192 x 204
     - ``fakeregfile_128x64``
     - 256
   * - copy heads and links, queue free list (3)
     - 16,384 x 19 or 20
     - ``fakeregfile_128x64``
     - 3 x 128
   * - cell links, cell free list, cell counts (3)
     - 8,192 x 19, 19, 8
     - ``fakeregfile_128x64``
     - 3 x 64
   * - learning table ways (4)
     - 1,024 x 85
     - ``fakeregfile_128x64``
     - 4 x 16
   * - VLAN table
     - 4,096 x 34
     - ``fakeregfile_128x64``
     - 32
   * - multicast groups
     - 256 x 19
     - ``fakeregfile_128x64``
     - 2
   * - stream table ways, full and short entries (8)
     - 256 x 423 and 256 x 135
     - ``fakeregfile_128x64``
     - 4 x 14 and 4 x 6
   * - ingress record
     - 50 x 643
     - ``fakeregfile_64x64``
     - 11
   * - safety record, transmit timestamp record
     - 64 x 119 and 64 x 103
     - ``fakeregfile_64x64``
     - 2 and 2

The simulation builds use behavioural models of the macros in ``rtl/macros``, which the file
lists find through ``-y rtl/macros``, so simulation runs through the same tiling as synthesis.
Synthesis reads the Liberty views instead and treats the models as black boxes. Fault tests reach a
stored bit through the simulation-only task ``flip_stored_bit(word, bit)`` of either wrapper, which
works for arrays and tiled macros alike. The regfile model
returns the old word when a row is read and written on the same edge, which is what the 1R1W
wrapper promises. The fakeregfile Liberty view does not define that case, so it must be checked
against the real macro before tape-out.

The clock-crossing FIFOs keep their arrays in flip-flops because the macros have one clock. Two
of them exceed 4,096 bits (16 x 265 in the 10G receive path and 4 x 1,040 in the transmit path),
so the OpenROAD flow refuses them unless its memory limit (``SYNTH_MEMORY_MAX_BITS``) is raised.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Clock
     - Ports
     - Period
   * - ``clk_core``
     - ``clk_core``
     - 1.876 ns (533 MHz)
   * - ``xg_rx_clk0`` to ``xg_rx_clk7``, ``xg_tx_clk0`` to ``xg_tx_clk7``
     - ``xg_rx_clk[i]``, ``xg_tx_clk[i]``
     - 6.4 ns (156.25 MHz)
   * - ``g_rx_clk0`` to ``g_rx_clk3``, ``g_tx_clk0`` to ``g_tx_clk3``
     - ``g_rx_clk[i]``, ``g_tx_clk[i]``
     - 8 ns (125 MHz)

Every input and output has a delay of 30% of its clock's period, against the line clock of its
port for XGMII and GMII and against ``clk_core`` for the rest. Inputs are driven by a ``BUFx2``
and outputs carry 3.9 fF. The timing exceptions are:

* The 25 clocks form asynchronous groups. Data crosses only through the gray-coded FIFOs and the
  synchronizers in ``rtl/common``, which tolerate any phase.
* The reset and link-up inputs are false paths, because they enter only reset synchronizers and
  two-flop synchronizers.
* Recovery and removal checks are off until layout, because the reset nets are not buffered
  before placement.

The clocks are ideal and the nets have no wire load, so the slack below is optimistic by the
clock skew and the wire delay of a placed design.

Results
~~~~~~~

Measured by ``make synth``. Area is the standard cell and macro area in square micrometres after
buffering. The slack is the worst setup slack of a path that ends in the unit, and levels count
the logic cells between the launching and the capturing flip-flop, with buffers left out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Levels
     - Worst path
   * - ``u_bufmgr``
     - 183,157
     - 690,471
     - 960
     - -3,277
     - 2
     - ``u_egress_sched/rd_req_q[10]`` to the address of a cell buffer macro (``g_bank[0]``)
   * - ``u_egress_sched``
     - 47,664
     - 7,113
     - 0
     - -353
     - 32
     - ``masked_q[14]`` (read-slot arbiter) to ``fault[24]``
   * - ``u_time``
     - 61,618
     - 9,778
     - 2
     - +236
     - 23
     - ``u_tx_record.last_q[1]`` to ``u_tx_record.u_adjust.stage1_offset_ns_q[1]``
   * - top-level glue
     - 5,533
     - 947
     - 0
     - -780
     - 2
     - ``u_admitted_reg.main_q[655]`` to itself (load enable)
   * - ``u_safety``
     - 10,393
     - 2,086
     - 2
     - 249
     - 21
     - ``last_q[2]`` to ``lost_q[2]``
   * - ``u_stream_id``
     - 134,685
     - 40,611
     - 80
     - 441
     - 12
     - ``g_way[3].u_full`` read row to ``err_double``
   * - ``u_ingress_arb``
     - 91,216
     - 16,147
     - 11
     - 494
     - 15
     - ``u_counters.upd_valid_q`` to ``count_q[1055]``
   * - ``u_fwd``
     - 51,740
     - 35,141
     - 98
     - 501
     - 10
     - ``u_fdb`` read row to ``err_double``
   * - ``u_egress_editor``
     - 188,458
     - 27,691
     - 0
     - 734
     - 13
     - ``u_crc.e_pass_q[41]`` to ``u_crc.f_y_state_q[29]`` (CRC-256)
   * - ``u_csr``
     - 20,067
     - 2,803
     - 0
     - 973
     - 13
     - ``wr_addr_q[11]`` to ``u_regs.code_q[617]``
   * - 10G port, each of 8
     - 76,586
     - 11,393
     - 0
     - 1,114
     - 5
     - ``u_egress_editor/tx_eof_q`` to the end FIFO (``clk_core``)
   * - 1G port, each of 4
     - 53,354
     - 8,017
     - 0
     - 1,121
     - 5
     - ``u_egress_editor/tx_eof_q`` to the end FIFO (``clk_core``)

The whole design holds 1,620,753 cells and 1,153 macros on 956,016 um2, of which the macros take
about 711,000 um2. The worst negative slack is -3,277 ps and the total negative slack
-6,385,436 ps (``$(BUILD)/synth/tns.txt``). Every path of the 10G and 1G line clocks meets its
period with more than 4 ns to spare.

The buffer manager's worst path and the top-level one are nets that cross a unit boundary or
stay in the unbuffered glue. The cell read address leaves the scheduler on one inverter and
reaches 130 pins in the buffer manager (4.1 ns on that net alone), and the load enable of the
pipeline register between admission and enqueue drives the whole register. They need buffering,
which layout adds, not fewer levels.
The read-slot arbiter's path (32 levels) is logic depth and misses the core period. Its round robin
was then split into a first level per group of five contexts, registered on the slot that selects
the best priority group, and a second level between the groups on the grant slot. The grant order
and the slot timing are those of the single-level round robin. In ``make synth-egress_sched`` the
path from ``u_read_arb.upper_any_q[2]`` to ``fault[9]`` then misses by 93 ps (28 levels), of which
the arbiter takes about 610 ps and the in-flight update and check in the scheduler the rest. That
run timed the other units from older netlists, and its worst path in the unit is the read request
register's unbuffered fanout into the buffer manager. The time
unit's row comes from ``make synth-time`` after its drop counters were given a register
stage, which took the receive capture from -227 ps (29 levels) to the figure in the table. The
buffer manager's admission decision was split into three stages with a bypass of the frame that
commits, which took its path from -191 ps (29 levels) to +835 ps (19 levels) in
``make synth-bufmgr``. That run leaves the copy-return path into the queue counts at -22 ps, and
its figures were read with OpenSTA from the run's netlists, not from the summary table. The table
above is from the first full run and was not regenerated on the final RTL. The CRC-256 meets it, with 734 ps to spare in the
editor and 751 ps for the module alone between flip-flops (16 levels), so it is not pipelined.
The table lists only the worst path per unit, which hides other failing paths behind these, and
``$(BUILD)/synth/worst_paths.txt`` holds the worst 20 in full.
