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
  of the stock flow, with ``syn/layout/<layout>/config.mk`` and
  ``syn/layout/<layout>.sdc``.
* ``pnr-check-<layout>``: the figures of the routed design with the parasitics of the
  router, read by ``syn/layout/check_layout.py``, which fails on any miss.
* ``pnr-eq-<layout>``: the equivalence checker proves the routed netlist equal to the RTL.

``make pnr-<layout>`` prints ``RESULT PASS`` or ``RESULT FAIL`` for the layout, and
``make pnr`` runs them all. The tool commands and versions are in ``tools/README.rst``.
Every output goes to ``$(BUILD)/pnr/<layout>/``. We ran each layout with 3 threads and at
most two layouts at a time.

Checks
------

A layout passes when all of these hold:

* Every net is routed and the router reports no DRC violation.
* No setup slack is negative at the slow corner (SS, 0.63 V, 100 C) and no hold slack at
  the fast corner (FF, 0.77 V, 25 C), and neither is negative at the other corner, on
  every clock of the layout.
* The Gray pointer bound and the time mark bound below are met at both corners.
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

An unknown value of the reference, such as a read past the end of an array, must match
every value it could take, except in the classifier (``LAYOUT_EQ_X_ANY`` in
``syn/layout/units.mk``). There the check did not decide in 40 minutes, and its
diagnosis named the counter read that loads ``add_value``, whose index is the reason
register ``count_reason``. That register is not reset, and before its first load it can
point past the last counter, but the read is used only after a load. The checker could
not show that the registers of the two netlists agree in such a state. The classifier's
proof therefore takes every unknown value of its reference as any value, and says
nothing about a read past the end of an array, which synthesis warns about.

Constraints
-----------

Each layout has its own constraints, derived from the budgets of ``syn/kt_switch.sdc``
(see ``doc/synthesis.rst``). The clocks, uncertainties, drive and load are those of the
top. Times are in ps.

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

The resets are timed in every layout. ``config.mk`` sets ``KT_TIME_RESETS`` to 1 for
the whole flow, so the reset inputs carry the input delays above from floorplan on, and
placement builds their buffer trees before the clock tree and timing repair.

The receive MAC Merge holds one ``kt_async_fifo`` and the transmit MAC Merge two, the
word FIFO and the FIFO that returns two-step stamps to the core domain. At the top the
domains are in asynchronous clock groups, but a clock group and a false path both beat a
maximum delay, which would leave the skew between the bits of a Gray pointer unbounded.
The layout constraints therefore have no clock groups. Every path between the domains is
cut by a false path from its start registers and input ports, except the paths that start
at a Gray pointer register (``wr_gray_q``, ``rd_gray_q``) or at a bit of the time mark.
The pointers get a maximum delay of 2,000 ps to the first synchronizer flop, less than the
2,778 ps core period, the faster of the two clocks, and no hold check. The patterns match
the pointers and synchronizers of every FIFO in the unit by name, and we checked in the
netlists that they catch both FIFOs of the transmit side.

Each MAC Merge unit also holds a local time (``kt_time_local``) in its XGMII domain, which
reads the ``mark`` of the time bus as bundled data. The time unit holds the mark for 69
core cycles, and the local time reads it only after ``mark_toggle`` has passed a two-flop
synchronizer, at least two XGMII cycles later. The toggle is cut like any other
synchronized input. The mark ports have no load in the core domain, so they take no input
delay, and every mark bit gets a maximum delay of 2,000 ps from the port to its first
register in the XGMII domain, less than one core period, and no hold check. The other
fields of the time bus, the two-step port and ``time_locked`` meet the time unit on the
core clock and take the budget of the table above.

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

The database has no size parameter. Its lookup pipeline (``kt_fdb_pipe``) has 78,256
cells after synthesis, so it is built from parts that are laid out on their own, and
``kt_fdb_pipe`` only joins them. A way (``kt_fdb_way``) holds its entry RAM of four
macros, its 4,096 age bits in flops, the key compare and its stage 3 registers, and
stands for all four ways. The stages around the ways (``kt_fdb_stages``) hold the
operation registers, the CAM compare and the lookup result. The buffer manager has
303,863 cells even at 4,096 cells of buffer, and its blocks are laid out at that size.
Its register block is laid out at 4 ports, because its counters at 6 ports take 47,378
cells. The blocks of the buffer manager at 16,384 cells and the top level that joins the
units are not laid out.

Results
-------

Each layout was run by its own make target, ``make BUILD=build/pnr pnr-<layout>``, on
the commit named in its table. A layout that misses is listed with the path that misses.
The fixes belong in the RTL, and no clock or budget was relaxed for them.

Release 2 changed the time unit, the host interface, both MAC Merge units (the local time,
and the start permits and reports of the transmit side), the scheduler and the buffer
manager's egress block, and the cell writer had changed after its layout. These layouts
were run again on the release-2 RTL with ``make BUILD=build/lay PNR_THREADS=2
pnr-<layout>``, two threads each and at most two layouts at a time, on the commits in the
summary. For every other layout, the commits that ``git log <commit>..HEAD`` finds over
its file list touch only other blocks of that list, new definitions in the package
(schedule time, gate list and shaper types, the time mark period) and new signals of the
scheduler and MAC Merge interfaces, none of which the unit uses or takes in its modports,
so their layouts were not rerun.

.. list-table:: Summary
   :header-rows: 1

   * - Layout
     - Commit
     - Routing and timing
     - Equivalence
   * - ``kt_rx_mm``
     - 7a271c4
     - met
     - proved
   * - ``kt_tx_mm``
     - 7a271c4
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
     - 3318988
     - misses: after one attempt 1,608 router DRC violations with 13 shorts and no parasitics, setup 265 ps and hold 0.4 ps after global routing
     - proved, on the netlist with the violations
   * - ``kt_host``
     - 7a271c4
     - met
     - proved
   * - ``kt_time``
     - 7a271c4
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
     - c3ea099
     - met
     - not decided, stopped after 3,365 s
   * - ``kt_bm_cell_ram``
     - 8cfe1f2
     - misses: after two attempts global routing not finished (second: 6,330 nets across 5,188 tracks in a bank's channel)
     - not run
   * - ``kt_bm_admit``
     - ea9027c
     - met
     - proved
   * - ``kt_bm_enqueue``
     - 567b6c8
     - met
     - proved
   * - ``kt_bm_egress``
     - df2ccb1
     - misses: after two attempts 2,977 router DRC violations with 518 shorts and no parasitics (second), hold -55 ps and setup 12 ps after global routing (second)
     - not decided, from its reset, stopped after 1,257 s
   * - ``kt_bm_regs``
     - 0a3b0f0
     - met
     - proved
   * - ``kt_bm_meta_ram``
     - 67a10b4
     - misses: after two attempts 2,484 router DRC violations, setup 334 ps after global routing
     - proved, on the netlist with the violations

Most layouts that miss setup do so on a path that runs straight from an input to an
output of the block. Under the equal split of an internal port such a path has no time
(see Constraints), so it needs a register in the RTL. The allocator and the cell RAM
first missed on outputs that left the block without a register, ``free_grant[2]`` at
-388 ps from the inputs of the free arbiter and ``rd_data[177]`` at -159 ps from the read
clock of a data macro, both after global routing. The allocator now registers
``free_grant`` and the read bank that it steers by, and the cell RAM registers ``rd_data``
and ``rd_next``, which gives the egress half one more cycle of read latency
(``doc/bm.rst``, ``doc/bm_egress.rst``). The allocator then meets both corners. The cell
RAM has no timing after routing, because its global routing did not finish.

The macros of the allocator, the cell RAM and the egress block are placed by hand
(``macros.tcl`` beside each ``config.mk``). Every RAM macro has all of its signal pins on
one edge, on M4. In the first layouts the router left DRC violations at pins that faced
another macro close by, and at pin edges that lay between two M5 tracks, where it reached
some pins from inside the macro and ran into the macro's M4 supply rails. With each pin
edge 24 nm past an M5 track and a channel of its own, the allocator routed with no
violation.

The egress block still misses. On the release-1 RTL, with its 50 macros in columns at
25 % utilization, the router left 2,957 violations, most of them M4 and via spacing at the
macro pins, and hold repair stopped at its limit of 15,588 buffers with -379 ps left,
because on the 279 um die the clock tree reached the registers 232 to 567 ps late. The
release-2 RTL (commit at start) was laid out twice more, at 36 % on a core of about
234 um, with the column height taken from the core. In the first of these layouts the
columns whose pin edges lay 1.5 to 1.8 um past a period of the core's M5 supply stripes
(5.4 um) had 5 violations at their pins, the others 580 to 710 each, and the run was
stopped after six rounds of detailed routing with 5,290 violations. The second puts every
column at that phase. It cleared the spacing faults against the macro pins (3,951 of
them in the first layout, none in the second), but the router still left 2,977
violations in the channels in front of the pins, mostly cut, end-of-line and metal
spacing and 518 shorts. The shorts keep the extraction from giving parasitics, so there
is no timing after routing. After global routing setup met by 12 ps and hold missed by
55 ps at ``tail_id_q``, after 16,323 hold buffers. The smaller die did not shorten the
clock tree (latency 221 to 530 ps), so every input, with its minimum delay of 40 ps, still
needs about 180 to 490 ps of hold buffering, and those buffers crowd the channels. The
next steps are a clock tree that reaches the input registers early, or minimum input
delays that carry the clock latency of the driving blocks, which only a layout of the
whole buffer manager can give.

The scheduler of release 2 (commit 3318988, with the scheduler's RTL of d08a1e0) has
164,513 cells, 26,317 of them registers, and 24 macros of the gate lists, which the flow
places itself. At 40 % the core is about 271 um wide. Synthesis estimated a miss of 54 ps
in the credit loop of a shaper (``credit_q``), but after the clock tree setup met by
215 ps. The clock tree reached the registers 199 to 515 ps late (skew 317 ps), and hold
repair after the clock tree stopped at its limit of 36,349 buffers with -449 ps left at
``bus_frac_q`` of the schedule clock, an input register of the time bus. After global
routing another 17,258 hold buffers brought hold to +0.4 ps, with setup at 265 ps.
Detailed routing stopped after four rounds with 1,608 violations, because the count no
longer fell. 1,493 of them are on M4 at the pins of the macro groups that the flow had
placed, and 13 are shorts, so the extraction gave no parasitics and the layout has no
timing after routing. Placement and routing took 27 minutes. A second attempt was not
run in the time we had. The next step is the placement by hand of the egress block,
in columns with every pin edge at the same phase of the supply stripes, and the clock
tree, which is as long as in the egress block, needs the same attention to hold.

The cell RAM misses as well. Its 32 data macros of 256 words by 256 bits and its eight
link macros take about 93,000 um2. In single columns with 13 um channels at 40 %, and with
the two halves of each bank facing a 40 um channel at 35 %, global routing could not fit
the read and write buses of a bank through its channel (6,330 nets across 5,188 tracks in
the second layout), and the clock tree reached the registers 390 to 805 ps late. The
flow's own placement, with the macros along the die edge and their pins facing the centre,
reached detailed routing in the first layout. The next steps are that placement by hand
on a smaller die, or a layout per bank with the bank multiplexer outside the block.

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
The transmit MAC Merge keeps the least setup slack of the release-2 layouts that met,
65 ps at the slow corner from ``core_rst_n`` to ``emac_in_start``, a path from an input
of the switch to a unit port that has 559 ps between the two budgets.

.. list-table:: Receive MAC Merge, one port (``make pnr-kt_rx_mm``, commit 7a271c4)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 25,342
   * - Macros
     - 0
   * - Area (um2)
     - 3,559
   * - Utilization (%)
     - 42.1
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 266
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 53
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 401
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 19
   * - Worst setup slack, ``xgmii_rx_clk``, slow corner (ps)
     - 2,167
   * - Worst hold slack, ``xgmii_rx_clk``, slow corner (ps)
     - 53
   * - Worst setup slack, ``xgmii_rx_clk``, fast corner (ps)
     - 3,878
   * - Worst hold slack, ``xgmii_rx_clk``, fast corner (ps)
     - 18
   * - Gray pointer bound slack, slow / fast corner (ps)
     - 1,839 / 1,926
   * - Time mark bound slack, slow / fast corner (ps)
     - 274 / 1,166
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 4

.. list-table:: Transmit MAC Merge, one port (``make pnr-kt_tx_mm``, commit 7a271c4)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 44,726
   * - Macros
     - 0
   * - Area (um2)
     - 5,981
   * - Utilization (%)
     - 46.4
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 65
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 47
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 300
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 14
   * - Worst setup slack, ``xgmii_tx_clk``, slow corner (ps)
     - 2,103
   * - Worst hold slack, ``xgmii_tx_clk``, slow corner (ps)
     - 14
   * - Worst setup slack, ``xgmii_tx_clk``, fast corner (ps)
     - 3,490
   * - Worst hold slack, ``xgmii_tx_clk``, fast corner (ps)
     - 19
   * - Gray pointer bound slack, slow / fast corner (ps)
     - 1,785 / 1,905
   * - Time mark bound slack, slow / fast corner (ps)
     - 197 / 1,126
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 6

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

.. list-table:: Egress scheduler of release 1 (``make pnr-kt_egress_sched``, commit 0f41715)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 5,758
   * - Macros
     - 0
   * - Area (um2)
     - 658
   * - Utilization (%)
     - 45.2
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 177
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 34
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 816
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 19
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 3

.. list-table:: Host interface (``make pnr-kt_host``, commit 7a271c4)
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
     - 2

.. list-table:: Time unit, 6 ports (``make pnr-kt_time``, commit 7a271c4)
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

.. list-table:: Buffer manager allocator (``make pnr-kt_bm_alloc``, commit c3ea099)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 18,885
   * - Macros
     - 8
   * - Area (um2)
     - 4,186
   * - Utilization (%)
     - 31.5
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 357
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 49
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 877
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 12
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - not decided, the checker's budget ran out after 3,365 s
   * - Run time of placement and routing (min)
     - 4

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

.. list-table:: Buffer manager registers, 4 ports (``make pnr-kt_bm_regs``, commit 0a3b0f0)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 36,410
   * - Macros
     - 0
   * - Area (um2)
     - 4,514
   * - Utilization (%)
     - 42.8
   * - Worst setup slack, ``core_clk``, slow corner (ps)
     - 686
   * - Worst hold slack, ``core_clk``, slow corner (ps)
     - 67
   * - Worst setup slack, ``core_clk``, fast corner (ps)
     - 1,067
   * - Worst hold slack, ``core_clk``, fast corner (ps)
     - 25
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Equivalence of the routed netlist
     - proved (exit 0)
   * - Run time of placement and routing (min)
     - 3

What the figures leave out
--------------------------

* Each layout is timed against its port budgets alone. Paths between units are covered
  only as far as each side meets its half of the period, and the wire between two units
  is not measured.
* The macro Liberty files exist for the typical corner only, so the macros have typical
  timing at both corners.
* The FIFO's read data comes from registers of the write domain. It is cut with the other
  crossings, and only the pointer is bounded. The data are stable well before the pointer
  that releases them is seen, but that margin is not checked.
* The time mark's bound starts at the port of each MAC Merge layout. The time unit's own
  part of the path is timed as a core output under the port budget, and the wire between
  the units is not measured. The mark has about two XGMII cycles (12.8 ns) in all, so the
  bound leaves a wide margin, but that margin is not checked.
* The router's DRC is the only rule check. The GDS is not merged, and no sign-off DRC or
  LVS is run.
