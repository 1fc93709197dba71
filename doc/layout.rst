Layout
======

The switch is laid out unit by unit for the ASAP7 PDK by ``make pnr`` (outside CI). The
whole design has more than 1.5 million cells, far more than one layout of the stock flow
takes in reasonable time, so every unit is placed and routed on its own.
A per-port unit (``kt_rx_mm``, ``kt_tx_mm``, ``kt_port_ctl``) is laid out once, with both
its clocks, and stands for all six of its instances. The database and the buffer manager
are too large even alone, and are laid out block by block.

Each layout runs four steps, each of which is also a make target of its own:

* ``pnr-synth-<layout>``: synthesis of the unit inside a wrapper with flat ports, from the
  RTL of one commit (``PNR_COMMIT``, the last commit by default). The wrapper is written
  at build time by ``syn/layout/flat_ports.py`` from the unit's interfaces and modports,
  so that a change of an interface reaches the layout without an edit.
* ``pnr-route-<layout>``: floorplan, placement, clock tree, routing and the final report
  of the stock flow, with ``syn/layout/config.mk`` and ``syn/layout/layout.sdc``.
* ``pnr-check-<layout>``: the figures of the routed design with the parasitics of the
  router, read by ``syn/layout/check_layout.py``, which fails on any miss.
* ``pnr-eq-<layout>``: the equivalence checker proves the routed netlist equal to the RTL.

``make pnr-<layout>`` prints ``RESULT PASS`` or ``RESULT FAIL`` for the layout, and
``make pnr`` runs them all. The tool commands and versions are in ``tools/README.rst``.
Every output goes to ``$(BUILD)/pnr/<layout>/``.

Every layout takes the same config and constraints. What differs between layouts is given
in ``syn/layout/units.mk`` as make variables of the layout, each with its reason:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``LAYOUT_MODULE_<layout>``
     - the layout's name
     - module that the layout wraps, where the layout stands for a part of a unit
   * - ``LAYOUT_CORE_CLOCK_<layout>``, ``LAYOUT_RESET_<layout>``
     - ``core_clk``, ``core_rst_n``
     - core clock and reset ports (``clk`` and ``rst_n`` in the buffer manager, ``none``
       for a block without reset)
   * - ``LAYOUT_XGMII_CLOCK_<layout>``
     - none
     - the XGMII clock of a MAC Merge unit, which makes the layout a two-clock one
   * - ``LAYOUT_SWITCH_PORTS_<layout>``
     - none
     - port patterns that leave the switch and keep the top budgets
   * - ``LAYOUT_UTILIZATION_<layout>``, ``LAYOUT_DENSITY_<layout>``,
       ``LAYOUT_ASPECT_<layout>``
     - 40, 0.55, 1
     - core utilization in percent (macros counted), placement density, core height over
       width
   * - ``LAYOUT_DENSE_PINS_<layout>``
     - off
     - pins on every track, for blocks with more pins than their die holds otherwise
   * - ``LAYOUT_MACROS_<layout>``
     - none
     - the RAM macros of the layout
   * - ``LAYOUT_MACRO_COLUMN_<layout>``, ``LAYOUT_MACRO_CHANNEL_<layout>``
     - flow's own placement
     - column height and channel width in um for ``syn/layout/macros.tcl`` (see Macro
       placement)
   * - ``LAYOUT_TREE_SKEW_<layout>``, ``LAYOUT_PORTS_FOLLOW_TREE_<layout>``
     - off
     - skew limit of the clock tree in ps, and ports timed from the tree's arrival (see
       Clock trees of blocks with macros)
   * - ``LAYOUT_EQ_RESETS_<layout>``, ``LAYOUT_EQ_X_ANY_<layout>``,
       ``LAYOUT_EQ_APART_<layout>``
     - off
     - equivalence from reset, unknown values of the reference taken as any value,
       modules proved apart (see Checks)

Checks
------

A layout passes when all of these hold:

* Every net is routed and the router reports no DRC violation.
* No setup slack is negative at the slow corner (SS, 0.63 V, 100 C) and no hold slack at
  the fast corner (FF, 0.77 V, 25 C), and neither is negative at the other corner, on
  every clock of the layout. This includes the latch of a clock gate, whose input and
  whose path to the gate are reported apart (see Results).
* The crossing bounds below (Gray pointers, FIFO storage, the time mark and the step
  counts) are met at both corners.
* The equivalence checker ends with exit 0. Any other exit, including no answer within
  its hour, is a failure.

The slack is taken after routing from the router's extracted parasitics, with propagated
clocks. The equivalence check compares the routed netlist with a reference written from
the same sources, with the synthesis stages as hints. Registers may be merged or moved,
as the check's replace mode allows. Macros are compared at their pins. The classifier and
the writer, allocator, enqueue engine and egress block of the buffer manager are checked
from their reset, held low for two cycles, because without it the checker finds no
relation between the registers of the two netlists. On the two-clock
layouts the check of pulses on clocks, resets and crossings is off, because the checker
cannot follow the crossings. These are covered by the constraints and the FIFO proofs.

The allocator's check of the whole routed netlist did not decide within its hour, so its
four free list banks (``kt_bm_free_bank``) are proved apart (``LAYOUT_EQ_APART`` in
``units.mk``). Synthesis keeps them as modules with the ports of the RTL, and the router
gives them no new ports and writes their copies once. The check then proves each copy
against a reference of the module alone, and the rest of the allocator with the banks as
black boxes in both netlists, and passes only if every proof ends with exit 0. A black box
is compared at its pins, so together the proofs cover the whole block.

An unknown value of the reference, such as a read past the end of an array, must match
every value it could take, except in the classifier, the allocator and the egress block
(``LAYOUT_EQ_X_ANY`` in ``syn/layout/units.mk``). In the classifier the check did not
decide in 40 minutes, and its
diagnosis named the counter read that loads ``add_value``, whose index is the reason
register ``count_reason``. That register is not reset, and before its first load it can
point past the last counter, but the read is used only after a load. The checker could
not show that the registers of the two netlists agree in such a state. The classifier's
proof therefore takes every unknown value of its reference as any value, and says
nothing about a read past the end of an array, which synthesis warns about.

The allocator is treated as the classifier. Proved apart, its banks pass within seconds,
but the rest had not decided after 420 s, when we stopped it, with every unknown value to
be matched. It reads its 13 contexts at ``alloc_ctx_q``, which is reset to 0 and loads
only grant indices of its arbiters, always below 13, and at ``free_grant_index_q``, which
is not reset but is read only after a free grant has loaded it. No run from reset reads
past the last context, and with such reads taken as any value the rest was proved in
25 s.

The egress block is treated the same way. From its reset, with every unknown value to be
matched, the check of the whole netlist did not decide within its hour, and with its
queues and stream readers proved apart the checker refused the kept modules, whose unread
outputs (``deq_desc``, bits of ``request_cell``) lose their drivers. The block reads its
56 queues at queue numbers from the scheduler's pick and the enqueue engine's append,
which are 8 times a port of at most the CPU port plus a class, so a number past the last
queue would name a port above the CPU port, as in the classifier. It reads its 13 streams
at indices taken from one-hot vectors of the streams, or at the arbiter's grant register,
which loads such an index before its grant is used. With reads past the end of these
arrays taken as any value, the whole block is proved.

Constraints
-----------

Every layout is constrained by ``syn/layout/layout.sdc``, derived from the budgets of
``syn/kt_switch.sdc`` (see ``doc/synthesis.rst``). Apart from the XGMII ports and the time
bus ports of the MAC Merge units, it names no port. The clock, reset and switch ports come from the layout's
variables, and every other port meets another unit or block on the core clock. We checked
that this gives each unit the same port groups as the lists of its former constraints.
The clocks, uncertainties, drive and load are those of the top. Times are in ps.

.. list-table:: Port delays of a layout
   :header-rows: 1

   * - Ports
     - Clock
     - Input max / min
     - Output max / min
   * - Ports of the switch (XGMII, AXI4-Lite, both AXI4-Stream ports, ``irq``)
     - as at the top
     - as at the top
     - as at the top
   * - ``core_rst_n``, and the reset of a block inside a unit
     - ``core_clk``
     - 830 / 40
     -
   * - Ports that meet another unit or block
     - ``core_clk``
     - 1,389 / 40
     - 1,389 / -40

A port that meets another unit on the core clock gets half the period outside the
layout, 1,389 ps, for its partner's logic and the wire between them. The two halves add
up to one period, so a register-to-register path across two layouts that both meet their
budgets meets the core clock. A path that runs straight through a layout from input to
output has no time left under this split, and fails. Such a path then needs a register
on one side. The minimum delays are those of the top's host ports.

The resets are timed in every layout. ``layout.sdc`` cuts the reset inputs only where
``KT_TIME_RESETS`` is not set, which is in the synthesis step, before any buffer tree
drives them. ``config.mk`` sets it to 1 for the whole flow, so the reset inputs carry the
input delays above from floorplan on, and placement builds their buffer trees before the
clock tree and timing repair.

The receive MAC Merge holds one ``kt_async_fifo`` and the transmit MAC Merge two, the
word FIFO and the FIFO that returns two-step stamps to the core domain. Each MAC Merge unit
also holds a local time (``kt_time_local``) in its XGMII domain, which reads the time bus.
A clock group or a false path beats a maximum delay, so the layout constraints have no
clock groups. Every path between the two domains is cut by a false path from its start
registers and input ports, except the paths that start at the crossings in the table
below, which get a maximum delay and no hold check. Each of their bits is either caught by
a synchronizer or read only while it is stable, so a hold check between the unrelated
clocks means nothing. The switch's constraints bound the same crossings
(``doc/synthesis.rst``).

.. list-table:: Crossing bounds of the MAC Merge layouts
   :header-rows: 1

   * - From
     - To
     - Maximum delay (ps)
     - Reason
   * - Gray pointer registers (``wr_gray_q``, ``rd_gray_q``)
     - the far side's pointer synchronizer
     - 2,000
     - A pointer can move at every edge of its clock. Each bit must arrive within less
       than the 2,778 ps core period, the faster of the two clocks, so that the far side
       never takes bits of two pointer values in different cycles.
   * - FIFO storage (``mem``)
     - registers of the read domain
     - one read period: 2,778 where the core reads, 6,400 where the XGMII side reads
     - A word is written at the edge that moves the write pointer, and the read side uses
       it only after that pointer has passed two synchronizer flops, so the word has two
       read periods.
   * - ``time_bus_mark`` and ``time_bus_mark_steps`` ports
     - registers of the XGMII domain
     - 2,000
     - Bundled data. The time unit holds both for 69 core cycles from the edge that flips
       ``mark_toggle``, and the local time reads them only after the toggle has passed a
       two-flop synchronizer, at least two XGMII cycles later. The switch's constraints
       hold the whole path from ``mark_q`` to one XGMII period (6,400 ps). Of that, this
       bound is the share inside the MAC Merge layout, the time unit's layout takes
       1,389 ps to its port, and 3,011 ps are left for the wire between the units.
   * - ``time_bus_steps`` ports
     - its synchronizer
     - 2,000
     - Gray count of the accepted steps, at least six core cycles apart. It leads the step
       by three core cycles (8.3 ns) and must reach the first flop within that lead, or a
       stamp taken after the step is not flagged ``UNCERTAIN`` (``doc/time_local.rst``).

The time bus ports have no load in the core domain, so they take no input delay, and
their bounds run from the port. The patterns match the pointers, synchronizers and storage
of every FIFO in the unit by name (``*_gray_q*``, ``*pointer_sync*``, ``*fifo.mem*``), and
we checked in the synthesized netlists that they catch both FIFOs of the transmit side.
``mark_toggle`` is cut like any other synchronized input. The time bus fields that the
MAC Merge units leave open (``now``, ``step``), the two-step port and ``time_locked``
meet the time unit on the core clock and take the budget of the table above.

Clock trees of blocks with macros
---------------------------------

In the layouts of the scheduler, the egress block and the cell and meta RAMs the stock tree
reached the registers 200 to 530 ps late. A port's minimum delay of 40 ps counts from the ideal clock, so every input path then needed 200 to 500 ps of hold
buffers, and tens of thousands of them filled the channels in front of the macro pins.
At the top every block is clocked from one tree, which is balanced to the insertion delay
of each block, so a neighbour launches and captures at about the time at which the clock
reaches the registers here. These layouts and the classifier's (104 macros), all listed in
``LAYOUT_TREE_BLOCKS`` of ``units.mk``, therefore:

* build the tree within a skew of 100 ps over all registers and macro clock pins, so that
  the latency of the block is one figure at each corner, and
* give the port delays from the clock's arrival at one register of the layout
  (``-reference_pin`` of the first register clock pin in name order), at each corner, so
  that an input needs hold buffers only for the skew of the tree, not for its latency.

The budgets of the ports are unchanged. Before the clock tree and in synthesis the clock
is ideal, and the constraints are those of the other layouts. A virtual clock that the router
aligned with the tree was tried first, but it takes one latency for both corners, the
fast corner's as the early one, and hold repair at the slow corner then still inserted
13,650 buffers in the egress block.

Macro placement
---------------

The macros of the classifier, the allocator, the egress block, the scheduler, the cell RAM
and its parts and the meta RAM are placed by ``syn/layout/macros.tcl``. Every RAM macro has all of its
signal pins on one edge, on M4, and blocks M1 to M4 only. The script stands the macros in
columns of ``LAYOUT_MACRO_COLUMN`` um (``core`` for the core's height less 10 um at each
end), each with its pins facing a channel of its own that the back of the column before
closes. Macros are taken in name order, so that the macros of one RAM stand together, or
column by column of the RAM's words (``LAYOUT_MACRO_ORDER`` of ``columns``), so that a
column holds the macros that share their write data.

Each pin edge is put 24 nm past an M5 track, where the router reaches the pins from outside
the macro, and 1.6 um past a period of the core's M5 supply stripes (5.4 um). In the first
layouts the router left DRC violations at pins that faced another macro close by, at pin
edges between two M5 tracks, where it reached some pins from inside the macro and ran into
its M4 supply rails, and at pin edges of other phases of the stripes (580 to 710
violations per column against 5 at this phase in the egress block).

The channel is ``LAYOUT_MACRO_CHANNEL`` um wide, or, where that is ``pins``, sized for the
nets that meet the pins facing it. Each such net takes one vertical track on M3, M5 or M7
(27.8, 20.8 and 15.6 tracks per um), of which we take about half to be free of supply
stripes, vias and cells, so a channel holds 32 nets per um. The first column's channel is
at least the core's left margin of 15.6 um.

Layouts of the release
----------------------

.. list-table::
   :header-rows: 1

   * - Layout
     - Unit
     - Size
     - Stands for
   * - ``kt_rx_mm``
     - ``kt_rx_mm``
     - one port
     - 6 instances
   * - ``kt_tx_mm``
     - ``kt_tx_mm``
     - one port
     - 6 instances
   * - ``kt_port_ctl``
     - ``kt_port_ctl``
     - one port
     - 6 instances
   * - ``kt_classifier``
     - ``kt_classifier``
     - 6 ports, 1,024 streams
     - 1 instance
   * - ``kt_egress_sched``
     - ``kt_egress_sched``
     - 6 ports
     - 1 instance
   * - ``kt_host``
     - ``kt_host``
     - 6 ports, 16,384 cells
     - 1 instance
   * - ``kt_time``
     - ``kt_time``
     - 6 ports
     - 1 instance
   * - ``kt_rx_mm_runt_filter``
     - ``kt_rx_mm_runt_filter``
     - one context
     - 12 instances
   * - ``kt_fdb_engine``, ``kt_fdb_learn_queue``, ``kt_fdb_host``, ``kt_fdb_regs``,
       ``kt_fdb_stages``
     - blocks of ``kt_fdb``
     - 6 ports
     - 1 instance each
   * - ``kt_fdb_way``
     - block of ``kt_fdb``
     - one way of 4,096 rows
     - 4 instances
   * - ``kt_bm_writer``
     - block of ``kt_bm``
     - 4,096 cells
     - 13 instances
   * - ``kt_bm_alloc``, ``kt_bm_cell_ram``, ``kt_bm_admit``, ``kt_bm_enqueue``,
       ``kt_bm_egress``, ``kt_bm_meta_ram``
     - blocks of ``kt_bm``
     - 6 ports, 4,096 cells
     - 1 instance each
   * - ``kt_bm_regs``
     - block of ``kt_bm``
     - 4 ports, 4,096 cells
     - 1 instance
   * - ``kt_bm_cell_bank``
     - data bank of ``kt_bm_cell_ram`` (``kt_ram_sp``)
     - 1,024 words of 512 bits
     - 4 instances
   * - ``kt_bm_cell_link``
     - link RAM of ``kt_bm_cell_ram`` (``kt_ram_1r1w``)
     - 4,096 words of 12 bits
     - 1 instance

The database has no size parameter. Its lookup pipeline (``kt_fdb_pipe``) has 78,256
cells after synthesis, so it is built from parts that are laid out on their own, and
``kt_fdb_pipe`` only joins them. A way (``kt_fdb_way``) holds its entry RAM of four
macros, its 4,096 age bits in flops, the key compare and its stage 3 registers, and
stands for all four ways. The stages around the ways (``kt_fdb_stages``) hold the
operation registers, the CAM compare and the lookup result. The buffer manager has
303,863 cells even at 4,096 cells of buffer, and its blocks are laid out at that size.
Its register block is laid out at 4 ports, because its counters at 6 ports take 47,378
cells. The cell RAM is laid out whole and also as its parts, one data bank standing for
all four and the link RAM. The parts leave out the cell RAM's access stage, bank select,
read multiplexer and output registers, which only the whole layout holds. The blocks of
the buffer manager at 16,384 cells and the top level that joins the units are not laid
out.

Results
-------

Every layout of ``syn/layout/units.mk`` was run on the RTL of commit f22b80d with
``nice -n 5 make PNR_COMMIT=f22b80d PNR_THREADS=3 pnr-<layout>``, up to five at a time on
8 cores, with the layout settings of commit 3133b30, which gives the classifier its macros
and changes no other layout. 23 of the 24 layouts are routed with no DRC violation, meet
setup and hold at both corners on every clock and are proved equal to their RTL. The whole
cell RAM misses. The table gives the worst setup slack at the slow corner and the worst
hold slack at the fast corner over every clock of a layout; ``check_layout.py`` also
requires the other two figures to be met. The tables below are printed by
``syn/layout/results_table.py`` from the figures of the layouts.

.. list-table:: Layouts, slack in ps
   :header-rows: 1

   * - Layout
     - Commit
     - Cells
     - Macros
     - Utilization (%)
     - Setup, slow corner
     - Hold, fast corner
     - Routed without DRC
     - Equivalence
     - Minutes
   * - ``kt_rx_mm``
     - f22b80d
     - 26,049
     - 0
     - 42.0
     - 183
     - 18
     - yes
     - proved
     - 1
   * - ``kt_tx_mm``
     - f22b80d
     - 50,201
     - 0
     - 47.8
     - 52
     - 17
     - yes
     - proved
     - 1
   * - ``kt_port_ctl``
     - f22b80d
     - 8,684
     - 0
     - 42.6
     - 922
     - 17
     - yes
     - proved
     - 0
   * - ``kt_classifier``
     - f22b80d
     - 137,953
     - 104
     - 37.1
     - 441
     - 12
     - yes
     - proved
     - 5
   * - ``kt_egress_sched``
     - f22b80d
     - 265,454
     - 28
     - 41.4
     - 408
     - 13
     - yes
     - proved
     - 6
   * - ``kt_host``
     - f22b80d
     - 25,464
     - 0
     - 48.7
     - 320
     - 16
     - yes
     - proved
     - 0
   * - ``kt_time``
     - f22b80d
     - 16,910
     - 0
     - 47.1
     - 662
     - 14
     - yes
     - proved
     - 0
   * - ``kt_rx_mm_runt_filter``
     - f22b80d
     - 9,590
     - 0
     - 43.2
     - 551
     - 21
     - yes
     - proved
     - 0
   * - ``kt_fdb_engine``
     - f22b80d
     - 28,009
     - 0
     - 36.5
     - 613
     - 18
     - yes
     - proved
     - 0
   * - ``kt_fdb_learn_queue``
     - f22b80d
     - 2,516
     - 0
     - 44.4
     - 683
     - 16
     - yes
     - proved
     - 0
   * - ``kt_fdb_host``
     - f22b80d
     - 1,547
     - 0
     - 58.5
     - 817
     - 17
     - yes
     - proved
     - 0
   * - ``kt_fdb_regs``
     - f22b80d
     - 2,514
     - 0
     - 46.4
     - 790
     - 14
     - yes
     - proved
     - 0
   * - ``kt_fdb_way``
     - f22b80d
     - 24,247
     - 4
     - 41.9
     - 427
     - 32
     - yes
     - proved
     - 1
   * - ``kt_fdb_stages``
     - f22b80d
     - 8,142
     - 0
     - 14.2
     - 958
     - 17
     - yes
     - proved
     - 0
   * - ``kt_bm_writer``
     - f22b80d
     - 25,861
     - 0
     - 43.0
     - 500
     - 26
     - yes
     - proved
     - 0
   * - ``kt_bm_alloc``
     - f22b80d
     - 20,501
     - 8
     - 32.1
     - 388
     - 11
     - yes
     - proved, 2 proofs
     - 1
   * - ``kt_bm_cell_ram``
     - f22b80d
     - none
     - none
     - none
     - none
     - none
     - no, routing did not finish
     - not run
     - none
   * - ``kt_bm_cell_bank``
     - f22b80d
     - 3,021
     - 8
     - 30.3
     - 767
     - 11
     - yes
     - proved
     - 0
   * - ``kt_bm_cell_link``
     - f22b80d
     - 713
     - 8
     - 20.3
     - 722
     - 37
     - yes
     - proved
     - 0
   * - ``kt_bm_admit``
     - f22b80d
     - 9,758
     - 0
     - 47.8
     - 309
     - 18
     - yes
     - proved
     - 0
   * - ``kt_bm_enqueue``
     - f22b80d
     - 30,142
     - 0
     - 45.7
     - 832
     - 20
     - yes
     - proved
     - 0
   * - ``kt_bm_egress``
     - f22b80d
     - 53,696
     - 50
     - 37.6
     - 205
     - 16
     - yes
     - proved
     - 2
   * - ``kt_bm_regs``
     - f22b80d
     - 41,982
     - 0
     - 42.5
     - 791
     - 25
     - yes
     - proved
     - 0
   * - ``kt_bm_meta_ram``
     - f22b80d
     - 4,603
     - 32
     - 25.7
     - 610
     - 15
     - yes
     - proved
     - 0

.. list-table:: Crossing bounds and clock gates of the MAC Merge layouts, slack in ps at the slow / fast corner
   :header-rows: 1

   * - Layout
     - Gray pointers
     - FIFO storage
     - ``mark``, ``mark_steps``
     - ``steps``
     - Through the latch to the gate
   * - ``kt_rx_mm``
     - 1,830 / 1,923
     - 2,440 / 2,620
     - 183 / 1,122
     - 1,932 / 1,968
     - 1,058 / 1,182
   * - ``kt_tx_mm``
     - 1,782 / 1,900
     - 2,471 / 2,636
     - 118 / 1,090
     - 1,933 / 1,969
     - 1,002 / 1,158


The latch of each MAC Merge unit's clock gate (``kt_clock_gate``) opens when the clock
falls, and ``mm_clock_on`` reaches it after the input budget of half the period, so the
latch borrows from its open phase and the timer shows zero slack at its input. The path
through the latch to the gate carries the borrowed time, and the report gives it apart
from the other endpoints (last column above).

* The classifier holds the stream table and the stream end pipeline with the meter at
  1,024 streams. Its 104 macros stand in columns, and its tree reaches the registers 393
  to 407 ps late. The stream end pipeline alone at 8 ports is synthesized only
  (``make pnr-synth-kt_classifier_stream_end``).
* The scheduler holds the gate lists of the ports and the stream gate list with their
  interval-zero bits, in 265,454 cells and 28 macros. Its tree reaches the registers 365 to
  435 ps late, and 169 hold buffers were put in.
* The transmit MAC Merge holds the realigner of the R-TAG edit. Its least setup slack
  runs from ``core_rst_n`` to ``two_step_missed``, a path from an input of the switch to a
  unit port, and its ``mark`` bound's from ``time_bus_mark`` through the compare and the
  adders of the local time to ``distance_error_q``. A run with the FIFO storage held to
  2,000 ps instead of one read period (commit f5f8fdb) placed the unit differently and
  missed that bound by 29.7 ps, so its margin is small. Hold repair put 9,461 buffers
  into the unit.
* The egress block's tree reaches its registers 258 to 335 ps late, that of the meta RAM
  189 to 212 ps.
* The whole cell RAM, with its 32 data macros bank by bank in columns and the link RAM
  in a ninth column, on a core of 280,000 um2 at 33 % and a height of 0.6 times its
  width, misses. Global routing finishes with no edge short of tracks, and after it setup
  meets by 218 ps and hold by 20 ps at the slow corner with 44 hold buffers, the tree
  reaching the registers 493 to 574 ps late. Detailed routing leaves 108 violations at
  macro pins, cuts and supply wires, which the router no longer moves, and unrouted nets,
  so the layout has no timing after routing and no proof. Its parts meet and are proved: one data bank of eight 256 by 256
  macros (``kt_bm_cell_bank``), in two columns of the four macros that share a half of the
  write data, each facing a channel sized for its nets, and the link RAM
  (``kt_bm_cell_link``). The next step is a layout of the whole cell RAM that places the
  bank's layout four times as a hard block, which our flow does not do yet.

No script or patch of an ECO or a metal change is needed for these layouts, and the tree
holds none.

What the figures leave out
--------------------------

* Each layout is timed against its port budgets alone. Paths between units are covered
  only as far as each side meets its half of the period, and the wire between two units
  is not measured.
* The macro Liberty files exist for the typical corner only, so the macros have typical
  timing at both corners.
* In the blocks with many macros the ports are timed from the clock's arrival at one of
  their registers. This holds only where the top's tree reaches the neighbours at the
  same time, which no layout of the whole switch has yet shown.
* The crossing bounds ignore the latency of the clock trees, so a difference between the
  trees of the two domains is not counted. The pointers keep 778 ps of the core period
  for it, and the FIFO storage one read period.
* Paths into the other synchronizers (the FIFO's reset handshake, ``mark_toggle`` and the
  status levels) are cut in the layouts, so their delay is not checked there.
* The bounds of the time mark and the step counts start at the port of each MAC Merge
  layout. The time unit's own part of these paths is timed as a core output under the
  port budget, and the wire between the units is not measured. The mark has one XGMII
  period (6,400 ps) in all in the switch's constraints, which leaves 3,011 ps for that
  wire, and the step count three core cycles (8.3 ns), but these margins are not checked
  in any layout.
* The router's DRC is the only rule check. The GDS is not merged, and no sign-off DRC or
  LVS is run.
