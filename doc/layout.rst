Layout
======

The switch is laid out unit by unit for the ASAP7 PDK by ``make pnr`` (outside CI). The
whole design has about 1,041,000 cells, far more than the 40,000 cells that one layout of
the stock flow takes in reasonable time, so every unit is placed and routed on its own.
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
Every output goes to ``$(BUILD)/pnr/<layout>/``. We ran at most two layouts at a time.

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

The egress block is treated the same way, after two attempts that did not decide. From
its reset on the whole netlist, with every unknown value to be matched, the check ended
after 2,816 s without an answer (exit 2). The checker found no relation between the
registers and named unknown values of the reference as a likely cause. With its queues,
stream readers, bank arbiter and reference counts proved apart (``make BUILD=build/apart
pnr-kt_bm_egress``, commit 5539257, whose layout met both corners again with 272 ps of
setup and at least 21 ps of hold slack), the arbiter and the reference counts passed, the
checker refused the queues and the readers, because their outputs that the rest of the
block does not read (``deq_desc``, bits of ``request_cell``) lose their drivers inside the
kept modules, and the rest ended after 516 s without an answer. The block reads its 56
queues at queue numbers from the scheduler's pick and the enqueue engine's append, which
are 8 times a port of at most the CPU port plus a class, so a number past the last queue
would name a port above the CPU port, as in the classifier. It reads its 13 streams at
indices taken from one-hot vectors of the streams, or at the arbiter's grant register,
which loads such an index before its grant is used. With reads past the end of these
arrays taken as any value, the whole block is proved on the layout of commit b31f594.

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

In the layouts with many macros (the scheduler, the egress block, the cell and meta RAMs)
the stock tree reached the registers 200 to 530 ps late. A port's minimum delay of 40 ps
counts from the ideal clock, so every input path then needed 200 to 500 ps of hold
buffers, and tens of thousands of them filled the channels in front of the macro pins.
At the top every block is clocked from one tree, which is balanced to the insertion delay
of each block, so a neighbour launches and captures at about the time at which the clock
reaches the registers here. These layouts (``LAYOUT_TREE_BLOCKS`` in ``units.mk``)
therefore:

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

The macros of the allocator, the egress block, the scheduler, the cell RAM and its parts
and the meta RAM are placed by ``syn/layout/macros.tcl``. Every RAM macro has all of its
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
     - 6 ports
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

Each layout was run by its own make target on the commit named in its table. A layout
that misses is listed with the path that misses. The fixes belong in the RTL, and no
clock or budget was relaxed for them.

The layouts that missed, the allocator and three layouts that met were run again with the
shared config and constraints, ``make BUILD=build PNR_THREADS=4 pnr-<layout>``, at most
two at a time on a machine shared with other jobs (load average 25 to 35 on 8 cores).
The RTL of these runs is that of commit 037cbe5. The transmit MAC Merge (two clocks and
the crossing bounds), the time unit and the host (both with ports of the switch) gave the
same figures as their layouts of their own configs and constraints, to the cell and the
ps, which shows that the shared files constrain them as before. The allocator, rerun for
its proof, meets again with its macros placed by the shared script. The other layouts
that met were not rerun. For them, the commits that ``git log <commit>..HEAD`` finds over
their file lists touch only other blocks of that list, new definitions in the package and
new signals of the scheduler and MAC Merge interfaces, none of which the unit uses or
takes in its modports, and the shared constraints give their ports the groups and budgets
of their former ones.

The layouts below were run again on commit b31f594 with ``nice -n 10 make PNR_THREADS=3
pnr-<layout>``, two at a time, at a load average of about 3 on 8 cores. Each took one to
three minutes from synthesis to the end of the equivalence check, meets both corners and
has its routed netlist proved.

* The receive MAC Merge, with its read register, meets every crossing bound. Its FIFO
  storage now ends at the read register (``head_word_q``) and keeps 2,441 ps.
* The transmit MAC Merge, with the decoded job flags of its controller, meets every
  crossing bound. It holds the realigner, and hold repair put 9,461 buffers into it. Its
  mark bound keeps 118 ps at the slow corner, on the path from ``time_bus_mark`` through
  the compare and the adders of the local time to ``distance_error_q``. A run with the
  FIFO storage held to 2,000 ps instead of one read period (commit f5f8fdb) placed the
  unit differently and missed that bound by 29.7 ps, from ``time_bus_mark[62]`` to
  ``second_q[0]``, so the margin is small.
* The buffer manager's egress block, with a next pointer per level of its read arbiter and
  their registered reset, keeps 205 ps of setup slack at the slow corner, from a reader's
  ``held_count_q`` through the read arbiter to the output ``rd_bank_next``.
* The buffer manager's register block, with its registered reset, keeps 791 ps, from
  ``drop_pulse`` into the drop increments.

The latch of each unit's clock gate (``kt_clock_gate``) opens when the clock falls, and
``mm_clock_on`` reaches it after the input budget of half the period, so the latch borrows
from its open phase and the timer shows zero slack at its input. The path through the
latch to the gate carries the borrowed time and keeps 1,002 ps in the transmit MAC Merge at
the slow corner. The report gives both figures apart from those of the other endpoints.

.. list-table:: Summary
   :header-rows: 1

   * - Layout
     - Commit
     - Routing and timing
     - Equivalence
   * - ``kt_rx_mm``
     - b31f594
     - met
     - proved
   * - ``kt_tx_mm``
     - b31f594
     - met
     - proved
   * - ``kt_port_ctl``
     - 444a950
     - met
     - proved
   * - ``kt_classifier``
     - e669f7e
     - met
     - proved
   * - ``kt_egress_sched``
     - 14b8c0d
     - met
     - proved
   * - ``kt_host``
     - 96b1aac
     - met
     - proved
   * - ``kt_time``
     - 96b1aac
     - met
     - proved
   * - ``kt_rx_mm_runt_filter``
     - 67a10b4
     - met
     - proved
   * - ``kt_fdb_engine``
     - cbf5b1e
     - met
     - proved
   * - ``kt_fdb_learn_queue``
     - 4e767e9
     - met
     - proved
   * - ``kt_fdb_host``
     - b425edb
     - met
     - proved
   * - ``kt_fdb_regs``
     - da427ac
     - met
     - proved
   * - ``kt_fdb_way``
     - 219294b
     - met
     - proved
   * - ``kt_fdb_stages``
     - e582b31
     - met
     - proved
   * - ``kt_bm_writer``
     - 214075a
     - met
     - proved
   * - ``kt_bm_alloc``
     - 484546c
     - met
     - proved, its free list banks apart
   * - ``kt_bm_cell_ram``
     - 5cdc761
     - misses: after two attempts 108 router DRC violations and unrouted nets (whole, bank by bank), setup 316 ps and hold 20 ps after global routing
     - not run
   * - ``kt_bm_cell_bank``
     - 5cdc761
     - met
     - proved
   * - ``kt_bm_cell_link``
     - 5cdc761
     - met
     - proved
   * - ``kt_bm_admit``
     - ea9027c
     - met
     - proved
   * - ``kt_bm_enqueue``
     - 567b6c8
     - met
     - proved
   * - ``kt_bm_egress``
     - b31f594
     - met
     - proved, reads past an array's end taken as any value
   * - ``kt_bm_regs``
     - b31f594
     - met
     - proved
   * - ``kt_bm_meta_ram``
     - 289be2a
     - met
     - proved

Most layouts that miss setup do so on a path that runs straight from an input to an
output of the block. Under the equal split of an internal port such a path has no time
(see Constraints), so it needs a register in the RTL. The allocator and the cell RAM
first missed on outputs that left the block without a register, ``free_grant[2]`` at
-388 ps from the inputs of the free arbiter and ``rd_data[177]`` at -159 ps from the read
clock of a data macro, both after global routing. The allocator now registers
``free_grant`` and the read bank that it steers by, and the cell RAM registers ``rd_data``
and ``rd_next``, which gives the egress half one more cycle of read latency
(``doc/bm.rst``, ``doc/bm_egress.rst``).

The scheduler and the egress block missed in their earlier layouts for their clock trees.
The trees reached the registers 199 to 530 ps late, and hold repair put in 16,000 to
54,000 buffers against inputs with a minimum delay of 40 ps from the ideal clock. In the
egress block (two attempts on the release-2 RTL, 36 % on a core of 234 um) these crowded
the channels in front of the macro pins, where the router left 2,977 violations with 518
shorts. In the scheduler (one attempt, 24 macros placed by the flow) it left 1,608, most
at the pins of macro groups. With the tree within 100 ps and the ports timed from the
tree (see Clock trees of blocks with macros), both now meet. The egress block's tree
reaches its registers 258 to 335 ps late, and hold repair puts in 664 buffers, all of
them after global routing. The scheduler's reached them 253 to 328 ps late, and 281 hold
buffers were put in. The scheduler's macros now stand in four columns from the shared
script. A first run of the egress block, stopped after its tree, held the skew to 87 ps
against the 309 ps of its earlier layouts, but with its ports still timed from the ideal
clock it needed 13,728 hold buffers.

The meta RAM meets in its first layout on the shared files. Its 32 macros stand in eight
columns of four with 12.96 um channels as before, but every pin edge now lies at the
phase of the supply stripes, and its ports follow a tree that reaches the registers 189
to 212 ps late. Its earlier layouts, with pin edges at any phase of the stripes, left
2,484 violations.

The cell RAM was laid out in two ways. Its parts meet and are proved: one data bank of
eight 256 by 256 macros (``kt_bm_cell_bank``), in two columns of the four macros that
share a half of the write data, each facing a channel of 40.3 um sized for its 1,294
nets, and the link RAM (``kt_bm_cell_link``). The whole cell RAM, with its 32 data macros
bank by bank in the same columns and the link RAM in a ninth column, on a core of 685 by
412 um at 33 %, still misses. Global routing now finishes with no edge short of tracks,
where the earlier layouts ran out of tracks in a bank's channel (6,330 nets across 5,188
tracks), and after it setup met by 316 ps and hold by 20 ps with 44 hold buffers. The tree
reached the registers 493 to 574 ps late. Detailed routing stopped after its first
pass with 108 violations at macro pins, cuts and supply wires (30 end-of-line keep-outs,
30 dead ends, 18 shorts), which the router no longer moves, and left nets unrouted, so
the layout has no timing after routing. The next step is a layout of the whole cell RAM
that places the bank's layout four times as a hard block, which our flow does not do yet.

The buffer manager at 16,384 cells and the top level are not laid out, so the release has
no layout of the whole switch.

The database's engine, host sequencer and register block first missed on paths from an
input to an output (-620, -202 and -185 ps at the slow corner). Registers in the RTL
removed every such path from the database's blocks (``doc/fdb.rst``). The engine now
keeps its own copy of pipeline stage 4 and holds the CAM, and it registers its decision
for the host sequencer and its pops of the learn queue and of the host sequencer. The
host sequencer registers ``finished``, and the register block registers the command and
the counter increments in front of its 48-bit adders. The database's layouts were run
with ``BUILD=build/fdb``, and those of the runt filter and the buffer manager's meta RAM
with ``BUILD=build/relayout``. The time unit keeps the clock's seconds in halves of 24
bits (``doc/time.rst``), and its worst setup path at the slow corner runs from ``u_ns_q``
to ``pps_left_q`` of the clock, through the output stage's wrap and the seconds compare.
The transmit MAC Merge keeps the least setup slack of the layouts that met, 52 ps at the
slow corner from ``core_rst_n`` to ``two_step_missed``, a path from an input of the switch
to a unit port that has 559 ps between the two budgets.

.. list-table:: Receive MAC Merge, one port (``make pnr-kt_rx_mm``, commit b31f594)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 26,049
   * - Macros
     - 0
   * - Area (um2)
     - 3,671
   * - Utilization (%)
     - 42.0
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 184
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 50
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 357
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 18
   * - Worst setup slack, ``xgmii_rx_clk``, slow corner (ps)
     - 2,201
   * - Worst hold slack, ``xgmii_rx_clk``, slow corner (ps)
     - 52
   * - Worst setup slack, ``xgmii_rx_clk``, fast corner (ps)
     - 3,880
   * - Worst hold slack, ``xgmii_rx_clk``, fast corner (ps)
     - 18
   * - Setup slack at the clock gate's latch, slow / fast corner (ps)
     - 0 / 0, time borrowed
   * - Setup slack through the latch to the gate, slow / fast corner (ps)
     - 1,058 / 1,182
   * - Gray pointer bound slack, slow / fast corner (ps)
     - 1,830 / 1,923
   * - FIFO storage bound slack, slow / fast corner (ps)
     - 2,441 / 2,620
   * - ``mark`` and ``mark_steps`` bound slack, slow / fast corner (ps)
     - 183 / 1,122
   * - ``steps`` bound slack, slow / fast corner (ps)
     - 1,933 / 1,968
   * - Hold buffers
     - 506
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Transmit MAC Merge, one port (``make pnr-kt_tx_mm``, commit b31f594)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 50,201
   * - Macros
     - 0
   * - Area (um2)
     - 6,542
   * - Utilization (%)
     - 47.8
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 52
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 48
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 295
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 19
   * - Worst setup slack, ``xgmii_tx_clk``, slow corner (ps)
     - 2,049
   * - Worst hold slack, ``xgmii_tx_clk``, slow corner (ps)
     - 24
   * - Worst setup slack, ``xgmii_tx_clk``, fast corner (ps)
     - 3,600
   * - Worst hold slack, ``xgmii_tx_clk``, fast corner (ps)
     - 17
   * - Setup slack at the clock gate's latch, slow / fast corner (ps)
     - 0 / 0, time borrowed
   * - Setup slack through the latch to the gate, slow / fast corner (ps)
     - 1,002 / 1,158
   * - Gray pointer bound slack, slow / fast corner (ps)
     - 1,782 / 1,901
   * - FIFO storage bound slack, slow / fast corner (ps)
     - 2,471 / 2,637
   * - ``mark`` and ``mark_steps`` bound slack, slow / fast corner (ps)
     - 118 / 1,090
   * - ``steps`` bound slack, slow / fast corner (ps)
     - 1,933 / 1,969
   * - Hold buffers
     - 9,461
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Port control, one port (``make pnr-kt_port_ctl``, commit 444a950)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 8,812
   * - Macros
     - 0
   * - Area (um2)
     - 1,128
   * - Utilization (%)
     - 42.3
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 758
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 44
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,154
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 21
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Classifier (``make pnr-kt_classifier``, commit e669f7e)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 42,985
   * - Macros
     - 0
   * - Area (um2)
     - 5,765
   * - Utilization (%)
     - 47.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 503
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 52
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 950
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 17
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Egress scheduler, 6 ports (``make pnr-kt_egress_sched``, commit 14b8c0d)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 202,338
   * - Macros
     - 24
   * - Area (um2)
     - 33,147
   * - Utilization (%)
     - 41.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 534
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 42
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 944
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 13
   * - Clock tree latency, slow corner (ps)
     - 253 to 328
   * - Hold buffers
     - 281
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 26

.. list-table:: Host interface (``make pnr-kt_host``, commit 96b1aac)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 24,765
   * - Macros
     - 0
   * - Area (um2)
     - 3,194
   * - Utilization (%)
     - 48.3
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 255
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 45
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 397
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 16
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Time unit, 6 ports (``make pnr-kt_time``, commit 96b1aac)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 15,814
   * - Macros
     - 0
   * - Area (um2)
     - 2,088
   * - Utilization (%)
     - 47.1
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 713
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 35
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,088
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 15
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Runt filter, one context (``make pnr-kt_rx_mm_runt_filter``, commit 67a10b4)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 9,590
   * - Macros
     - 0
   * - Area (um2)
     - 1,351
   * - Utilization (%)
     - 43.2
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 551
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 50
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 984
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 21
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Database engine (``make pnr-kt_fdb_engine``, commit cbf5b1e)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 28,009
   * - Macros
     - 0
   * - Area (um2)
     - 3,495
   * - Utilization (%)
     - 36.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 613
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 61
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 977
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 18
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Database learn queue (``make pnr-kt_fdb_learn_queue``, commit 4e767e9)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 2,516
   * - Macros
     - 0
   * - Area (um2)
     - 346
   * - Utilization (%)
     - 44.4
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 683
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 22
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,026
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 16
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Database host commands (``make pnr-kt_fdb_host``, commit b425edb)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,547
   * - Macros
     - 0
   * - Area (um2)
     - 172
   * - Utilization (%)
     - 58.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 817
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 18
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,104
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 17
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 3

.. list-table:: Database registers (``make pnr-kt_fdb_regs``, commit da427ac)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 2,514
   * - Macros
     - 0
   * - Area (um2)
     - 301
   * - Utilization (%)
     - 46.4
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 790
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 17
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,093
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 15
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Database way, one of four (``make pnr-kt_fdb_way``, commit 219294b)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 24,247
   * - Macros
     - 4
   * - Area (um2)
     - 16,814
   * - Utilization (%)
     - 41.9
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 427
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 71
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 923
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 33
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 5

.. list-table:: Database pipeline stages (``make pnr-kt_fdb_stages``, commit e582b31)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 8,142
   * - Macros
     - 0
   * - Area (um2)
     - 902
   * - Utilization (%)
     - 14.2
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 958
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 30
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,155
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 17
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Buffer manager cell writer, one context (``make pnr-kt_bm_writer``, commit 214075a)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 16,815
   * - Macros
     - 0
   * - Area (um2)
     - 2,286
   * - Utilization (%)
     - 43.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 407
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 43
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 894
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 22
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 5

.. list-table:: Buffer manager allocator (``make pnr-kt_bm_alloc``, commit 484546c)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 19,783
   * - Macros
     - 8
   * - Area (um2)
     - 4,261
   * - Utilization (%)
     - 32.0
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 438
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 72
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 931
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 8
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0 for each bank copy and for the rest)
   * - Run time of placement and routing (min)
     - 4

.. list-table:: Buffer manager egress block (``make pnr-kt_bm_egress``, commit b31f594)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 53,696
   * - Macros
     - 50
   * - Area (um2)
     - 20,600
   * - Utilization (%)
     - 37.6
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 205
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 17
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 797
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 16
   * - Clock tree latency, slow corner (ps)
     - 258 to 335
   * - Hold buffers
     - 664
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0), reads past an array's end taken as any value
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Buffer manager admission (``make pnr-kt_bm_admit``, commit ea9027c)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 9,733
   * - Macros
     - 0
   * - Area (um2)
     - 1,181
   * - Utilization (%)
     - 47.8
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 302
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 35
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 854
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 12
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Buffer manager enqueue engine (``make pnr-kt_bm_enqueue``, commit 567b6c8)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 27,058
   * - Macros
     - 0
   * - Area (um2)
     - 3,576
   * - Utilization (%)
     - 46.4
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 803
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 53
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,111
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 19
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Buffer manager registers, 4 ports (``make pnr-kt_bm_regs``, commit b31f594)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 41,982
   * - Macros
     - 0
   * - Area (um2)
     - 5,240
   * - Utilization (%)
     - 42.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 791
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 68
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,118
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 25
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Buffer manager meta RAM (``make pnr-kt_bm_meta_ram``, commit 289be2a)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 4,603
   * - Macros
     - 32
   * - Area (um2)
     - 9,412
   * - Utilization (%)
     - 25.7
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 610
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 49
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 922
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 15
   * - Clock tree latency, slow corner (ps)
     - 189 to 212
   * - Hold buffers
     - 253
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 2

.. list-table:: Buffer manager cell RAM, one data bank of four (``make pnr-kt_bm_cell_bank``, commit 5cdc761)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 3,021
   * - Macros
     - 8
   * - Area (um2)
     - 22,674
   * - Utilization (%)
     - 30.3
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 767
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 31
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 960
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 11
   * - Clock tree latency, slow corner (ps)
     - 191 to 210
   * - Hold buffers
     - 28
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

.. list-table:: Buffer manager cell RAM, link RAM (``make pnr-kt_bm_cell_link``, commit 5cdc761)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 713
   * - Macros
     - 8
   * - Area (um2)
     - 2,318
   * - Utilization (%)
     - 20.3
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 722
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 64
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,013
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 37
   * - Clock tree latency, slow corner (ps)
     - 130 to 204
   * - Hold buffers
     - 0
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 1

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
