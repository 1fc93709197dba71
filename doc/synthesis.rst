Synthesis
=========

The switch is synthesized whole at its default size (``NUM_PORTS`` 6, ``NUM_CELLS``
16,384) for the ASAP7 PDK at the slow corner (SS, regular threshold) by ``make synth``.
The sources are ``rtl/kt_switch.f`` with the define ``KT_ASAP7_MACROS``, which maps the
large RAMs onto the PDK's SRAM macros. Constraints are in ``syn/kt_switch.sdc``. Every unit
is kept as a level of its own so that its cells and slack can be reported, but it is built
in place with the timing of the whole design. The synthesis script and the make include
are in ``tools/`` (see its README). The netlist and reports go to ``build/syn/``.

The target passes only if every endpoint meets its clock or bound at the slow corner, no
clock is called missed, every clock times registers, every constraint was applied and
every report is there and read. It then prints each unit's margin against the 150 ps that
we keep for layout (see Results). A unit under that margin does not fail the target, and
we list it as a known issue.

RAM mapping
-----------

All RAMs go through ``kt_ram_sp`` (one port) and ``kt_ram_1r1w`` (one read and one write
port). Without the define both are plain arrays, and simulation and lint use them so. With
the define, an array of more than 4,096 bits is built from macros, and arrays of 4,096 bits
or fewer stay flops. The ports, the one-cycle read latency and the behaviour of the read
data stay the same in both forms:

* Read data changes only on a read and holds through writes and idle cycles.
* A single-port write returns no read data.
* A 1R1W read of the address written in the same cycle returns the old data.
* Contents and read data are undefined until written.

The single-port wrapper uses the ``fakeram7`` macros, which have no write mask. It chooses
among ``fakeram7_256x256``, ``fakeram7_2048x39`` and ``fakeram7_256x32`` the one with the
least total area, counting 100 um2 per macro for halo and pin access, and tiles it in depth
and width. Unused columns of the last tile are tied to zero.

The 1R1W wrapper uses ``fakeregfile_128x64``. An entry of 32 bits or less is folded, so
that a power of two of them share one 64-bit macro word, and the macro's write mask writes
one entry alone. A deep narrow RAM thus needs a fraction of the macros that one entry per
word would take.

In both wrappers only the row of macros that holds the address is enabled, so an access
switches one row. The row (and for a folded RAM the entry within the word) of the last
read is kept in a small register that steers the read data, and it is written only on a
read so that the output holds like the array's.

.. list-table:: RAMs of the default build
   :header-rows: 1

   * - RAM
     - Wrapper
     - Instances
     - Depth x width
     - Macro
     - Tiles (rows x columns)
     - Macros
   * - Cell data bank (``kt_bm``)
     - one port
     - 4
     - 4,096 x 512
     - ``fakeram7_256x256``
     - 16 x 2
     - 128
   * - FDB way (``kt_fdb``)
     - one port
     - 4
     - 4,096 x 71
     - ``fakeram7_2048x39``
     - 2 x 2
     - 16
   * - Cell links (``kt_bm``)
     - 1R1W
     - 1
     - 16,384 x 14
     - ``fakeregfile_128x64``, 4 entries a word
     - 32 x 1
     - 32
   * - Descriptors (``kt_bm``)
     - 1R1W
     - 1
     - 16,384 x 40
     - ``fakeregfile_128x64``
     - 128 x 1
     - 128
   * - Descriptor next pointers (``kt_bm``)
     - 1R1W
     - 1
     - 16,384 x 14
     - ``fakeregfile_128x64``, 4 entries a word
     - 32 x 1
     - 32
   * - Free descriptors (``kt_bm``)
     - 1R1W
     - 1
     - 16,384 x 14
     - ``fakeregfile_128x64``, 4 entries a word
     - 32 x 1
     - 32
   * - Reference counts (``kt_bm``)
     - 1R1W
     - 1
     - 16,384 x 4
     - ``fakeregfile_128x64``, 16 entries a word
     - 8 x 1
     - 8
   * - Free cell banks (``kt_bm``)
     - 1R1W
     - 4
     - 4,096 x 12
     - ``fakeregfile_128x64``, 4 entries a word
     - 8 x 1
     - 32
   * - Frame meta words (``kt_bm``)
     - 1R1W
     - 1
     - 16,384 x 64
     - ``fakeregfile_128x64``
     - 128 x 1
     - 128
   * - FDB age bits, transmit cell slots, CPU frame slots, two-step stamps
     - both
     - 4, 96, 1, 1
     - 4,096 x 1, 4 x 64, 4 x 576, 16 x 84
     - none, flops
     - 
     - 0

That makes 144 single-port and 392 1R1W macros, 536 in all.

The platform's simulation models of these macros do not match their Liberty pins (the
register file model has one clock and no mask, and the RAM model ORs write data into the
word), so we wrote our own in ``rtl/common/macros/`` from the Liberty pin lists. The
Liberty files give a read address and data out after the rising edge but say nothing about
the output during a write or an idle cycle. Our models hold it, and the wrappers rely on
that. A real macro that drives its output during a write would need a holding register in
the wrapper. The models serve simulation only. Synthesis takes the macros from their
Liberty files, so no synthesis file list names them.

``make test-ram-flops`` and ``make test-ram-macros`` run the same testbench on both forms of
the wrappers. It drives random accesses into every RAM shape of the default build, the cell
bank of the smallest build, a 1R1W RAM two macros wide and three shapes that stay flops,
with reads of the address being written and of neighbouring entries
of one folded word, and compares the read data with an array model every cycle after a
read. Both pass with 0 errors in at least 19,800 checks per RAM.

Constraints
-----------

Times are in ps and loads in fF.

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Port
     - Period
   * - ``core_clk``
     - ``core_clk``
     - 2,778 ps (360 MHz)
   * - ``xgmii_rx_clk_<p>``
     - ``xgmii_rx_clk[p]``
     - 6,400 ps (156.25 MHz)
   * - ``xgmii_tx_clk_<p>``
     - ``xgmii_tx_clk[p]``
     - 6,400 ps (156.25 MHz)

The clocks are found from the ports, so the file serves every port count. A setup
uncertainty of 30 ps and a hold uncertainty of 10 ps stand for source jitter. Skew before
clock tree synthesis is left to the estimate of synthesis.

.. list-table:: Port delays
   :header-rows: 1

   * - Ports
     - Clock
     - Input max / min
     - Output max / min
   * - ``xgmii_rxd``, ``xgmii_rxc`` and ``xgmii_rx_rst_n`` of port p
     - ``xgmii_rx_clk_<p>``
     - 2,000 / 60
     - 
   * - ``xgmii_txd``, ``xgmii_txc`` of port p
     - ``xgmii_tx_clk_<p>``
     - 
     - 2,000 / -40
   * - ``xgmii_tx_rst_n`` of port p
     - ``xgmii_tx_clk_<p>``
     - 2,000 / 60
     - 
   * - AXI4-Lite, both AXI4-Stream ports, ``core_rst_n``, ``irq``
     - ``core_clk``
     - 830 / 40
     - 830 / -40

The XGMII pins meet a PCS on the same die, which launches and captures them with its own
registers. We give the PCS side 2,000 ps of the 6,400 ps period, which leaves 4,400 ps
inside the block for the input and output registers of the front ends. The minimum input
delay is the clock-to-output time of the PCS register, and the negative minimum output
delay is its hold time. The host ports meet an interconnect on the core clock. Each side
gets 30% of the period, so a path that runs straight from an input to an output (a ready
that follows a valid) still has 40% of the period inside the block. Inputs are driven by
``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF.

The reset inputs (``core_rst_n``, ``xgmii_rx_rst_n``, ``xgmii_tx_rst_n``) are synchronous and
come from reset synchronizers outside the block, each on the clock of its domain. They take
the input delays of their domain in the table above and have no exception. A reset also
clears the first flop of each synchronizer of its domain. That path keeps the full period
of its own clock and is not cut, because the FIFO's reset model takes every flop of a side
to see the reset at the same edge. Synthesis builds a buffer tree for each reset net, as
for any data net of high fan-out, so ``make synth`` times every reset path through that
tree. The layout times them again after placement with its own trees. The switch's constraints do not read ``KT_TIME_RESETS``, which
only the layout's constraints use.

Clock crossings
~~~~~~~~~~~~~~~

The 13 clocks are not put in clock groups, and no path between two of them is a false
path, because either would override the bounds below. Every path between two domains ends
at one of two kinds of register, and each kind has a maximum delay from the launching edge,
with the clock latencies left out and no hold check:

* The first flop of a ``kt_sync``, from any register or input of another clock, 2,000 ps.
  These are the Gray pointers (``wr_gray_q``, ``rd_gray_q``) and the reset handshake
  (``*_req_q``, ``*_hold_q``, ``*_ack_q``, ``rd_up_q``) of every ``kt_async_fifo``, the time
  bus's ``mark_toggle`` and Gray step count ``steps``, and the status levels (local time
  lock, link faults, heartbeat, the underrun toggle and the receive enable). A bit must
  settle before the next edge of the far clock, so that the far side takes it at that edge
  as its old or its new value. A Gray pointer or count moves by one step only if its bits
  do so, and the FIFO's reset model (``doc/fifo_reset_model.rst``) rests on it. 2,000 ps is
  less than the 2,778 ps core period, the faster clock of every pair.
* Every path that starts at a FIFO word (``mem`` of ``kt_async_fifo``) or at the time unit's
  ``mark_q`` and ``mark_steps_q``, one period of the reading clock: 2,778 ps where the core
  reads (the receive and stamp FIFOs), 6,400 ps where an XGMII clock reads (the transmit
  word FIFO, the mark). This is bundled data. A word is written at the edge that steps the
  write pointer, and the read side takes it only in the cycle after that step has left
  its two synchronizer flops. The mark and its step count are loaded at the edge that flips
  ``mark_toggle`` and held for 69 core cycles, and the local time takes the mark in the
  cycle after the toggle has left its two flops (``distance_error_q``, ``difference_q``)
  and the step count and the reload time a cycle later. Either is thus taken at the third
  edge of the reading clock at the earliest, more than two of its periods after the
  launch. The bound of one period leaves the other for setup and the skew between the two
  clock trees.

The unit layouts time each side of these paths on its own (``doc/layout.rst``). Every
FIFO lies whole inside one MAC Merge layout, which gives its words the same period of the
reading clock and its Gray pointers the same 2,000 ps. The mark runs from the time unit to
the local times in the MAC Merge units, so its 6,400 ps here are shared out. The time
unit's layout times ``mark_q`` to its port as a core output, in 1,389 ps, each MAC Merge
layout bounds the mark from its port to its registers to 2,000 ps, and the remaining
3,011 ps are left for the wire between the units, which no layout measures. The Gray step
count ``steps`` keeps 2,000 ps end to end here. The MAC Merge layouts also give it 2,000 ps
from their port, which is a share of the three core cycles (8.3 ns) by which the count
leads a step and not of this bound.

Hold between unrelated clocks means nothing, so it is cut on these paths. Synthesis does
not time hold in any case. The patterns match register names, and ``make synth`` writes
the registers that each finds and every endpoint of a path between two clocks to
``crossings.txt``. At six ports they find:

.. list-table:: Registers found by the crossing patterns at six ports
   :header-rows: 1

   * - Pattern
     - Clock
     - Registers
     - From the RTL
   * - ``*sync?stage_q*``
     - ``core_clk``
     - 360
     - 60 a port: the read sides of the receive and stamp FIFOs (16 and 14), the write
       side of the transmit word FIFO (16), the receive status (8), the transmit lock (2)
       and underrun (4)
   * - ``*sync?stage_q*``
     - each ``xgmii_rx_clk_<p>``
     - 30
     - the receive FIFO's write side (18), the enable (2), the mark toggle (2) and the step
       count (8)
   * - ``*sync?stage_q*``
     - each ``xgmii_tx_clk_<p>``
     - 42
     - the word FIFO's read side (14), the stamp FIFO's write side (16), the remote fault
       (2), the mark toggle (2) and the step count (8)
   * - ``*fifo?mem*``
     - ``core_clk``
     - 3,504
     - the transmit word FIFOs, 8 words of 73 bits a port
   * - ``*fifo?mem*``
     - each ``xgmii_rx_clk_<p>``
     - 2,176
     - the receive FIFO, 16 words of 136 bits
   * - ``*fifo?mem*``
     - each ``xgmii_tx_clk_<p>``
     - 512
     - the stamp FIFO, 8 words of 64 bits
   * - ``u_time?u_clock?mark_q*``, ``u_time?u_clock?mark_steps_q*``
     - ``core_clk``
     - 114
     - the mark (110 bits) and its step count (4)

Each count in the netlist is the one that the RTL gives, with both stages of every
synchronizer. The bound of the
synchronizers takes effect at the first stage only, the one that the far clock reaches.

Results
-------

``make synth`` builds the whole switch in 6 to 7 minutes on 4 threads. The unit figures
below come from one run of ``make BUILD=build/relayout synth`` with ``SYNTH_THREADS=4`` on
commit 67a10b4, with the time unit and the runt filters in place. It took 8 minutes on a
shared machine (474 s of CPU) and peaked at 4.0 GB, well inside a machine of 8 cores and
24 GiB. Flops and macros are counted in the netlist, and a per-port
unit is summed over its six instances, with the slack of its worst instance. The slack is
that of the synthesized netlist with ideal clocks and wires estimated by fan-out, before
any repair in layout. Buffer trees for nets to more than four register or macro pins are
built in synthesis, so a wide net such as a macro address is timed buffered. The
synthesis estimate of the layout, which adds wire lengths and a clock tree of about 290 ps
but gives one figure for the whole design, can disagree with the per-endpoint view by
about 200 ps. We take the per-endpoint slack as the figure of each unit, and ``make synth``
also fails where the estimate calls a clock missed. Because layout adds
wire and clock tree delay that this view leaves out, every endpoint must keep at least
150 ps here.

.. list-table:: Default build at the slow corner (``make BUILD=build/relayout synth``, commit 67a10b4)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
     - Worst slack ``xgmii_rx_clk`` (ps)
     - Worst slack ``xgmii_tx_clk`` (ps)
     - Endpoints that miss
   * - ``kt_rx_mm``
     - 6
     - 141,391
     - 29,160
     - 0
     - 280
     - 1,345
     - 
     - 0
   * - ``kt_tx_mm``
     - 6
     - 211,719
     - 50,880
     - 0
     - 732
     - 
     - 1,282
     - 0
   * - ``kt_port_ctl``
     - 6
     - 49,824
     - 9,798
     - 0
     - 1,022
     - 
     - 
     - 0
   * - ``kt_classifier``
     - 1
     - 34,455
     - 8,959
     - 0
     - 546
     - 
     - 
     - 0
   * - ``kt_fdb``
     - 1
     - 102,749
     - 22,751
     - 16
     - 467
     - 
     - 
     - 0
   * - ``kt_bm``
     - 1
     - 360,434
     - 77,418
     - 520
     - 125
     - 
     - 
     - 0
   * - ``kt_egress_sched``
     - 1
     - 4,993
     - 682
     - 0
     - 475
     - 
     - 
     - 0
   * - ``kt_host``
     - 1
     - 16,699
     - 4,330
     - 0
     - 188
     - 
     - 
     - 0
   * - ``kt_time``, alone (``make pnr-synth-kt_time``, commit d83904b)
     - 1
     - 12,255
     - 3,247
     - 0
     - 169
     - 
     - 
     - 0
   * - ``kt_switch`` (whole)
     - 1
     - 1,040,868
     - 235,352
     - 536
     - -339
     - 1,345
     - 1,282
     - 22

A second run of ``make synth`` (4 threads) on commit 65e35fa, after the time unit's
seconds were split into halves, met the core clock at every endpoint: 1,032,046 cells,
235,257 flops, 536 macros, worst slack 5 ps in ``kt_bm``, 31 ps in ``kt_time``, 60 ps in
``kt_fdb``, 189 ps in ``kt_rx_mm`` and more than 300 ps in every other unit, with
1,466 ps and 1,455 ps on the receive and transmit clocks. Three units are thus below the
150 ps that we keep for layout. The table above is from the earlier run.

Release 2 adds the gate lists, fit checks and shapers to ``kt_egress_sched`` and commit
at start to ``kt_bm`` and ``kt_tx_mm``. One run of ``make BUILD=build/stm synth`` with
``SYNTH_THREADS=3`` on the RTL of commit c5373d7, after a third pass at the scheduler's
paths, gives these figures.

.. list-table:: Release 2 at the slow corner (``make synth``, RTL of commit c5373d7)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
     - Endpoints that miss
   * - ``kt_rx_mm``
     - 6
     - 141,906
     - 29,304
     - 0
     - 136
     - 0
   * - ``kt_tx_mm``
     - 6
     - 215,690
     - 51,360
     - 0
     - 454
     - 0
   * - ``kt_port_ctl``
     - 6
     - 50,170
     - 9,798
     - 0
     - 1,015
     - 0
   * - ``kt_classifier``
     - 1
     - 34,737
     - 8,959
     - 0
     - 478
     - 0
   * - ``kt_fdb``
     - 1
     - 102,887
     - 22,753
     - 16
     - 347
     - 0
   * - ``kt_bm``
     - 1
     - 362,666
     - 78,507
     - 520
     - 161
     - 0
   * - ``kt_egress_sched`` (commit 4a4e214)
     - 1
     - 194,094
     - 28,140
     - 24
     - 172
     - 0
   * - ``kt_host``
     - 1
     - 18,811
     - 4,837
     - 0
     - 59
     - 0
   * - ``kt_time``
     - 1
     - 12,447
     - 3,257
     - 0
     - 75
     - 0
   * - ``kt_switch`` (whole)
     - 1
     - 1,228,429
     - 263,619
     - 560
     - 59
     - 0

The receive and transmit clocks keep 1,523 ps and 1,574 ps. Before the third pass, the
same target on commit 7a271c4 gave the figures that this table held before: the scheduler
missed by 377 ps at 359 endpoints and the time unit by 47 ps at 2, 361 endpoints in all,
with 1,212,116 cells. On the scheduler's worst paths every add and compare was built as a ripple
of full adders: from the gate list RAM's read row through the lookahead's cut compare to its
cycle end (-377 ps), around the shapers' credit loop (-250 ps), and from the schedule time
into the fit checks' split differences. The third pass registers each list entry from the
RAM with its sums and cut before it moves the lookahead, which now reads one entry every
three core cycles (see the scheduler note), and takes the lookahead's base and limit
compares from registers. The credit sums, the fit checks' differences, the lookahead's time
compares, the lead time of the gate list registers and the shapers' fall find their carries
by a parallel prefix. With only the lookahead and the credit loop changed (commit 603d68f)
the scheduler still missed by 200 ps at 128 endpoints, all starting at the schedule time
``u_clock.now_ns``. With the whole pass every endpoint of the switch meets the core clock.
The host (59 ps), the time unit (75 ps), the scheduler (97 ps, eight endpoints of the fit
checks' split differences) and the receive MAC Merge (136 ps) keep less than the 150 ps that
we hold back for layout.

The scheduler's row is from a later run of the same target (``SYNTH_THREADS=3``) on the RTL
of commit 4a4e214. In the run above every failing path of the scheduler started at the
schedule time ``u_clock.now_ns``, which drove the split differences of all six ports, and
ended at the OR of the upper difference bits. Each port's fit checks now read their own
copy of the schedule time (the clock registers it once per port, kept apart from
``now_ns``), and the OR is taken in the verdict stage. Neither changes a cycle at the
ports. With the copies alone (commit eeea624) the scheduler kept 108 ps, at one endpoint of
the fit checks. With the OR moved as well it keeps 172 ps, and its worst path is now the
shapers' credit loop (``u_cbs.drop_q`` to ``credit_q``). The scheduler has 1,296 more flops
than before: 384 for the copies, 900 for the upper difference bits and 12 for the shapers'
settling. In that run the other units moved as well: the time
unit missed by 75 ps at three endpoints of its nanosecond sum (``u_time/u_clock.u_ns_q``),
with no change to its RTL, and the rest of the switch met. The output delays that
``syn/kt_switch.sdc`` now gives ``sched_gates`` and ``sched_hold`` leave no port of the switch
untimed, and no path to them is among the 200 worst of the run.

Host, time unit and receive MAC Merge
-------------------------------------

A later pass closed the host, the time unit and the receive MAC Merge to the 150 ps. Each
run of ``make synth`` showed the next slowest path of these units, so the pass took five
runs after the one on the RTL before it, and the table gives each path with the worst
slack of its unit in the run that showed it. Every path was a ripple through its full
width or a chained search.

.. list-table:: Paths of the host, time unit and receive MAC Merge
   :header-rows: 1

   * - Unit
     - Path
     - Worst slack (ps)
     - Change
   * - ``kt_host``
     - ``apply_sec_q`` through the 48-bit decrement to ``armed_sec_before_q``
     - 59
     - The second before the armed one is tested bitwise in the reach check, and the
       decremented copy is gone. Written as a parallel prefix, the decrement was still
       built as a borrow chain (113 ps).
   * - ``kt_host``
     - ``now_q`` and ``increment_q`` through the increment, the five increments and the
       62-bit sum of the reach check
     - 135
     - Their carries come from a parallel prefix.
   * - ``kt_time``
     - ``u_ns_q`` through the output stage's adder, the wrap and the seconds compare to
       ``pps_left_q``
     - 75
     - The wrap is a tree compare of ``U`` with the nanoseconds left in the second of ``D``,
       which the step stage keeps beside ``D``.
   * - ``kt_time``
     - ``add_ns_q`` through the 30-bit adds and the rollover of the nanosecond stage to
       ``u_ns_q``, and ``apply_inc_q`` through the increment select to the fraction loop
     - -81
     - The nanosecond stage keeps ``U`` and the nanoseconds left in low and high parts with
       the high parts' neighbours ready in registers (see the time note). The increment is
       loaded with the command, one edge earlier, and the fraction loop adds a register
       with a parallel prefix.
   * - ``kt_time``
     - ``last_q`` through the two-step arbiter's search and the RAM's write fanout to its
       entries
     - -118
     - The entry is registered after the arbiter and written at the next edge, and the
       arbiter's chained search became a flat priority over the ports in search order.
   * - ``kt_rx_mm``
     - ``reader.token_valid_q`` through the release count and the frame length adder to
       ``decode.release_q``
     - 136
     - The maximum and minimum frame lengths become the octets left before them, from the
       length registers, and meet the release count in a four-bit compare.

The last run, ``make BUILD=build/syn5 SYNTH_THREADS=4 synth`` on the RTL of commit
ab9f72d, gives these figures for the three units. The whole switch has 1,226,954 cells and
265,170 flops.

.. list-table:: Host, time unit and receive MAC Merge at the slow corner after the pass
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Worst slack ``core_clk`` (ps)
     - Worst endpoint
   * - ``kt_rx_mm``
     - 6
     - 143,569
     - 30,222
     - 277
     - ``stamp_token_q`` from the receive FIFO's read request
   * - ``kt_host``
     - 1
     - 19,324
     - 4,789
     - 423
     - 
   * - ``kt_time``
     - 1
     - 12,075
     - 3,452
     - 280
     - the seconds sums of the clock's step stage

The receive MAC Merge kept 277 to 474 ps in the four runs after its last change and the
time unit 361 and 280 ps in the two after its own, while the RTL of the others changed. The
host's last change has one run. The run on the RTL before the pass repeated the figures of
the release-2 table for every unit, so unchanged RTL gives the same result, and the
movement between runs comes from changes elsewhere in the design. In the five runs of the
pass the buffer manager, whose RTL did not change, kept 60, 73, 62, 179 and 14 ps, and the
scheduler -11, -13, 77, -14 and 79 ps. We therefore judge the three units by the structure
of their paths as well as by the runs. None of the paths in the table above is now a ripple
through its full width or a chained search. The slowest that remain in the last run are
the step stage's seconds sums in the time unit and the read of the receive FIFO into the
stamp token register.

The runt filters (``kt_rx_mm_runt_filter``, two per port) are not kept as levels. Only
their 28,560 flops carry their names, and their logic counts with the top level.

The whole design has an area of 659,702 um2, of which the 536 macros take 513,777 um2. The
slack of a path that ends at a macro pin counts for the unit that holds the macro. The
XGMII domains hold the front-end registers, the FIFO sides and the local times, so they
have about a fifth of their period to spare. The top-level paths, to the output ports
among them, have 1,201 ps to spare on the core clock and 4,230 ps on the transmit clocks.
By the estimate of the layout the latest path to an output port runs from the reference
count clear of ``kt_bm`` to ``s_axis_cpu_tready`` without a register on the way, with
742 ps to spare. The worst path of that estimate is the time unit's second carry below,
with 6 ps.

The worst slack of a unit moves from run to run, because synthesis restructures the whole
design each time. Over five runs in which the RTL of ``kt_fdb``, ``kt_classifier`` and
``kt_rx_mm`` did not change, their worst slack ranged over 273 to 484 ps, 392 to 531 ps
and 158 to 536 ps, and that of ``kt_egress_sched`` over 163 to 407 ps. A figure near
150 ps in the table is therefore no promise for the next run.

The constraints also read cleanly into OpenSTA, which the layout uses, on the netlist of
an earlier run without the time unit: 13 clocks, no setup violation without wire loads, and a worst hold slack of
45 ps (``u_host`` AXI4-Lite write data) with ideal clocks. Its one unconstrained endpoint
is ``u_bm/u_egress.u_queues.u_free.ready_q``, whose data input depends on the reset alone
and so is untimed while the resets are.

Whole switch after the passes
-----------------------------

One run of ``make BUILD=build/syn_merged SYNTH_THREADS=3 synth`` on the RTL of commit 85da3e0
gives the whole switch with the scheduler's pass, the pass on the host, time unit and
receive MAC Merge, and the refusal counters of the buffer manager together. It took 470 s
of CPU and peaked at 4.4 GB. The switch has 1,254,123 cells and 267,646 flops, and no
endpoint misses (worst slack 130 ps, total negative slack 0).

.. list-table:: Default build at the slow corner (``make BUILD=build/syn_merged synth``, commit 85da3e0)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
   * - ``kt_rx_mm``
     - 6
     - 144,357
     - 30,222
     - 0
     - 441
   * - ``kt_tx_mm``
     - 6
     - 216,813
     - 51,846
     - 0
     - 363
   * - ``kt_port_ctl``
     - 6
     - 49,517
     - 9,798
     - 0
     - 1,010
   * - ``kt_classifier``
     - 1
     - 34,397
     - 8,959
     - 0
     - 508
   * - ``kt_fdb``
     - 1
     - 105,537
     - 22,751
     - 16
     - 501
   * - ``kt_bm``
     - 1
     - 371,480
     - 79,689
     - 520
     - 131
   * - ``kt_egress_sched``
     - 1
     - 193,979
     - 28,140
     - 24
     - 130
   * - ``kt_host``
     - 1
     - 19,189
     - 4,789
     - 0
     - 306
   * - ``kt_time``
     - 1
     - 13,371
     - 3,452
     - 0
     - 473

The host, the time unit and the receive MAC Merge keep well over 150 ps. The buffer manager
(131 ps) and the scheduler (130 ps) keep less than the 150 ps that we hold back for layout
in this run, although the scheduler kept 172 ps in the run of its own pass. As the runs
above show, these two units move by more than that between runs while their RTL is
unchanged.

Whole switch with the stream path
---------------------------------

One run of ``make BUILD=build SYNTH_THREADS=4 synth`` on commit bcb948c gives the switch
with the release-3 stream path, the clock gates, the crossing bounds and the resets timed.
It took 5 minutes 52 seconds under ``nice`` on a shared machine (552 s of CPU) and peaked
at 5.0 GiB. The switch has 1,504,973 cells, 320,832 flops and 668 macros, with an area of
760,107 um2. The target fails. 834 endpoints miss, with a worst slack of -413 ps and a total
negative slack of -152,942 ps.

.. list-table:: Default build at the slow corner (``make BUILD=build synth``, commit bcb948c)
   :header-rows: 1

   * - Instance
     - Copies
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
     - Worst slack XGMII clocks (ps)
     - Endpoints that miss
   * - ``u_rx_mm``
     - 6
     - 147,395
     - 30,228
     - 0
     - -82
     - -20 (receive)
     - 93
   * - ``u_tx_mm``
     - 6
     - 231,184
     - 54,714
     - 0
     - 89
     - -13 (transmit)
     - 4
   * - ``u_port_ctl``
     - 6
     - 49,367
     - 9,852
     - 0
     - 422
     -
     - 0
   * - ``u_express_filter``, ``u_pmac_filter``
     - 6 each
     - 14,280 each
     - 14,280 each
     - 0
     - 1,340 and 1,316
     -
     - 0
   * - ``u_classifier``
     - 1
     - 127,341
     - 27,183
     - 104
     - -305
     -
     - 612
   * - ``u_fdb``
     - 1
     - 103,362
     - 22,751
     - 16
     - 365
     -
     - 0
   * - ``u_bm``
     - 1
     - 495,626
     - 108,973
     - 520
     - 311
     -
     - 0
   * - ``u_egress_sched``
     - 1
     - 212,406
     - 30,998
     - 28
     - -413
     -
     - 125
   * - ``u_host``
     - 1
     - 19,276
     - 4,789
     - 0
     - 367
     -
     - 0
   * - ``u_time``
     - 1
     - 13,409
     - 3,452
     - 0
     - 236
     -
     - 0
   * - top level
     - 1
     - 77,047
     - 0
     - 0
     - 444
     - 4,243 (transmit)
     - 0

The table names instances, as the unit report does, and the runt filters
(``u_express_filter``, ``u_pmac_filter``) have rows of their own. These paths miss:

* ``u_egress_sched``, 125 endpoints: the gate list lookahead, from ``guard_active_q``,
  ``window_start_q`` and ``next_window_q`` to ``hold_time_q`` and ``next_hold_time_q``
  (-413 ps).
* ``u_classifier``, 612 endpoints: the stream end pipeline, from ``meter_time`` to the
  stream ages (``age``, -305 ps) and through the meter's products (``s6``, ``s7``,
  ``u_committed_product``, ``u_excess_product``, -287 ps).
* ``u_rx_mm``, 92 endpoints on ports 1, 3 and 5: from ``core_rst_n`` through the read side
  of the receive FIFO (``rd_active`` and ``rd_valid`` of ``kt_async_fifo``) and the reader to
  ``reader.token_q`` and ``stamp_token_q`` (-82 ps). The reset arrives 830 ps after the edge
  and crosses its buffer tree before it reaches the FIFO.
* The local times, 5 endpoints: the time mark's bound of 2,000 ps into ``distance_error_q``
  and ``reload_time_q`` (-20 ps on receive port 5, -13, -10, -5 ps on transmit port 5 and
  -3 ps on transmit port 2). Both registers take a sum of the mark (``mark_low`` less the
  last mark and the nominal distance, and the mark plus the reload delay), and the bound
  counts from the mark register in the time unit, across the die.

The core side of the transmit MAC Merge keeps 89 ps, under the 150 ps margin, and the time
unit keeps 236 ps. The estimate of the layout calls the core clock missed
by 184 ps on the path from ``xgmii_tx_rst_n[0]`` to the first flop of ``wr_up_sync`` in the
stamp FIFO. The estimate keeps one required time per pin and takes that of the crossing
bound, 2,000 ps, for the reset too, which arrives 2,000 ps after the edge. The timing of the
endpoint holds the reset to its own clock, and every path from ``xgmii_tx_rst_n`` keeps
1,480 ps or more. The target fails on the estimate as on the endpoints.

The reset inputs are timed in this run with the delays of the constraints. Apart from the
receive FIFO paths above, ``core_rst_n`` meets, and the worst paths from
``xgmii_rx_rst_n`` and ``xgmii_tx_rst_n`` keep 2,553 ps and 1,480 ps.

Every path between two clocks in the run is one of the crossings that the constraints
bound: 5,433 endpoints, of which 390 are first synchronizer flops, 1,827 are reached from
FIFO words and 3,216 from the mark. Each receive clock sends 163 endpoints to the core
clock and each transmit clock 81, the core clock sends 283 to each receive clock and 378
or 379 to each transmit clock, and no path runs between two XGMII clocks. A path between
two clocks that no bound covered would be timed between the nearest edges of the two
clocks, a few ps apart, and would show as a miss of nearly its whole delay. There is none.
The synchronizer inputs keep 1,762 ps or more, the FIFO words 430 ps (transmit word FIFO)
and 567 ps (receive and stamp FIFOs), and the paths from the mark -20 ps, as listed above.
The constraints, read again onto the written netlist in a timing run of their own outside
``make synth`` (which names its levels with dots), give the same 834 failing endpoints with
the same slacks. They were not read into the layout's timing tool on this netlist.

Whole switch with bundled data held to the reading period
---------------------------------------------------------

One run of ``make BUILD=build SYNTH_THREADS=4 synth`` under ``nice`` on commit 91729e7
gives the switch with the read register of the receive MAC Merge, bundled data held to one
period of the reading clock and the read arbiter's urgent level in the buffer manager. It
took 3 minutes 59 seconds on a shared machine (276 s of CPU by the report of synthesis) and
peaked at 5.2 GB. The switch has 1,497,323 cells, 321,680 flops and 668 macros, with an
area of 759,619 um2. The target fails. 389 endpoints miss, with a worst slack of -455 ps
and a total negative slack of -52,593 ps, and the estimate of the layout calls the core
clock missed by 211 ps.

.. list-table:: Default build at the slow corner (``make BUILD=build synth``, commit 91729e7)
   :header-rows: 1

   * - Instance
     - Copies
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
     - Worst slack XGMII clocks (ps)
     - Endpoints that miss
   * - ``u_rx_mm``
     - 6
     - 145,828
     - 31,056
     - 0
     - 196
     - 1,042 (receive)
     - 0
   * - ``u_tx_mm``
     - 6
     - 230,042
     - 54,714
     - 0
     - -52
     - 905 (transmit)
     - 12
   * - ``u_port_ctl``
     - 6
     - 49,058
     - 9,852
     - 0
     - 235
     -
     - 0
   * - ``u_express_filter``, ``u_pmac_filter``
     - 6 each
     - 14,280 each
     - 14,280 each
     - 0
     - 1,104 and 1,269
     -
     - 0
   * - ``u_classifier``
     - 1
     - 125,447
     - 27,183
     - 104
     - -329
     -
     - 167
   * - ``u_fdb``
     - 1
     - 99,823
     - 22,751
     - 16
     - 380
     -
     - 0
   * - ``u_bm``
     - 1
     - 497,018
     - 108,994
     - 520
     - -62
     -
     - 38
   * - ``u_egress_sched``
     - 1
     - 212,106
     - 30,998
     - 28
     - -455
     -
     - 172
   * - ``u_host``
     - 1
     - 19,143
     - 4,789
     - 0
     - 176
     -
     - 0
   * - ``u_time``
     - 1
     - 13,376
     - 3,451
     - 0
     - 348
     -
     - 0
   * - top level
     - 1
     - 76,922
     - 0
     - 0
     - 350
     - 4,243 (transmit)
     - 0

These paths miss:

* ``u_egress_sched``, 172 endpoints: the gate list lookahead, from ``window_start_q`` to
  ``hold_time_q``, ``next_hold_time_q`` and ``close_time_q`` (-455 ps).
* ``u_classifier``, 167 endpoints: the stream end pipeline, into the meter's ``s6`` and
  ``s7`` (from ``s7_valid``, -329 ps), its products and ``elapsed_q``.
* ``u_bm``, 38 endpoints: from ``core_rst_n`` to ``u_regs.admit_inc_q`` (-62 ps), the class
  thresholds of ``u_regs``, and the read arbiter's ``express_after_q`` and
  ``other_after_q``. This is the first run of the whole switch with the urgent level. The
  buffer manager kept 311 ps on commit bcb948c.
* ``u_tx_mm``, 12 endpoints: from ``u_ctl.job_q`` to ``u_ctl.wait_octets`` (-52 ps). The
  RTL of the unit is the same as on commit bcb948c, where its core side kept 89 ps.

The receive MAC Merge keeps 196 ps on the core clock, where it missed by 82 ps at 92
endpoints on bcb948c. Its reader takes the FIFO's word, valid and ready from the read
register (``doc/rx_mm.rst``), so ``core_rst_n`` no longer runs through the read side's valid
into ``token_q`` and ``stamp_token_q``. Every path from the time mark meets its bound of
6,400 ps. Synthesis builds a path for the time that its bound gives, and the slowest path
from the mark now takes about 5.5 ns (to ``reload_time_q`` of port 0's transmit local time,
905 ps to spare), where it took 2.0 ns under the bound of 2,000 ps. So this run says
nothing about the 2,000 ps that the MAC Merge layouts keep for their part of the mark,
which only the layouts check.

The unit alone, from the synthesis step of its layout (``make pnr-synth-kt_rx_mm``) on
commit 5a057bb, meets the core clock by the estimate with 53 ps to spare. Its worst
endpoint on the core clock keeps 327 ps (``head_word_q``, from ``mm.rx_enable``), where the
same synthesis on the commit before, with a report of the core clock added, kept 171 ps
(``stamp_token_q``). The layout's constraints leave the resets untimed in this step, so it
does not show the path from ``core_rst_n``. In both runs the unit's worst endpoint is the
mark's share of 2,000 ps from the port into ``reload_time_q`` (-286 ps, and -329 ps before),
before any repair in layout.

Every path between two clocks in the run is one of the crossings that the constraints
bound: 5,344 endpoints, of which 390 are first synchronizer flops, 1,738 are reached from
FIFO words and 3,216 from the mark. Each receive clock sends 148 endpoints to the core
clock (its FIFO's 136 words now end at the read register) and each transmit clock 81, the
core clock sends 283 to each receive clock and 378 or 379 to each transmit clock, and no
path runs between two XGMII clocks. The synchronizer inputs keep 1,712 ps or more, the
receive FIFO words 2,388 ps and the stamp FIFO words 2,531 ps of 2,778 ps, and the transmit
word FIFO 4,763 ps of 6,400 ps. Of the reset inputs, ``core_rst_n`` misses in the buffer
manager as listed, and the worst paths from ``xgmii_rx_rst_n`` and ``xgmii_tx_rst_n`` keep
2,575 ps and 1,644 ps.

The estimate of the layout calls the core clock missed by 211 ps on the path from
``xgmii_tx_rst_n[0]`` to the first flop of ``wr_up_sync`` in port 0's stamp FIFO, as on
bcb948c (184 ps there). It keeps one required time per pin and takes the crossing bound of
that flop, 2,000 ps from the far edge, for the reset too, which arrives 2,000 ps after its
own edge. The timing of the endpoint holds the reset to its own clock. We looked for a rule
that both views read, in scratch runs of synthesis outside the make targets on one
``kt_async_fifo`` alone, with a write clock of 6,400 ps, a read clock of 2,778 ps and the
port delays and crossing bounds of the switch. The estimate missed there on the same path.
A false path from the reset input to the synchronizer flops, to their data pins or
through those pins, and a multicycle or a maximum delay from it to the flops changed
neither its verdict nor its path, and neither did a maximum delay from the reset input to
its own clock, nor a false path from it to the far clock. Only a false path or a multicycle
from the reset input to the whole of its own clock cleared the estimate, and a maximum
delay of one period beside the multicycle, to keep the other registers timed, brought the
miss back. Either alone would take the timing of that reset away from every register of its
domain, which the FIFO's reset model and the rest of the domain need. The
constraints therefore keep the reset paths into a synchronizer at the full period of their
own clock, and ``make synth`` fails on this estimate whatever the RTL (see the README's known
issues).

Whole switch with the registered resets and the job flags
---------------------------------------------------------

One run of ``make BUILD=build SYNTH_THREADS=4 synth`` under ``nice`` on commit b0652c3
gives the switch with the changes of the read arbiter, the buffer manager's register block
and the transmit controller (see the section on those blocks alone below). It took 7
minutes 18 seconds on a shared machine (339 s of CPU by the report of synthesis) and
peaked at 5.2 GB. The switch has 1,496,588 cells, 321,691 flops and 668 macros, with an
area of 759,602 um2. The target fails. 220 endpoints miss, all in the classifier and the
egress scheduler, with a worst slack of -391 ps and a total negative slack of -29,868 ps,
and the estimate of the layout calls the core clock missed by 195 ps, on the path from
``xgmii_tx_rst_n[3]`` into the step count synchronizer of port 3's transmit local time
(the estimate's reading of the reset into a synchronizer, as on 91729e7).

.. list-table:: Units of the changes (``make BUILD=build synth``, commit b0652c3)
   :header-rows: 1

   * - Instance
     - Copies
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
     - Worst slack XGMII clocks (ps)
     - Endpoints that miss
   * - ``u_bm``
     - 1
     - 496,215
     - 108,987
     - 520
     - 105
     -
     - 0
   * - ``u_tx_mm``
     - 6
     - 230,040
     - 54,732
     - 0
     - 235
     - 516 (transmit)
     - 0

On 91729e7 these units missed by 62 ps at 38 endpoints and by 52 ps at 12 endpoints. We
timed the written netlist again with the switch's constraints, outside the make target,
for the endpoints of the changes. ``u_regs.admit_inc_q`` keeps 1,808 ps, the class
thresholds 1,596 ps, the arbiter's pointers 1,030 ps and ``u_ctl.wait_octets`` 235 ps (port
5). The buffer manager's worst endpoint is now ``u_egress.pop_queue_q`` (105 ps), reached
from ``core_rst_n`` through the logic of port 0's transmit MAC Merge and the egress pop, and
it is below the 150 ps that we keep for layout. The transmit MAC Merge's worst is
``offer_stamp_q`` of port 1 (235 ps), also from ``core_rst_n``. Its transmit clock keeps 516
ps against 905 ps on 91729e7, on paths that the change does not touch. The other units of
this run are left to the notes of their own changes. Port control keeps 77 ps, on a path
from ``core_rst_n`` to ``high_latch_q`` of port 5, against 235 ps on 91729e7 with the same
RTL.

Open paths
----------

The first run missed the core clock in three units. The receive CRC (-212 ps) and the
transmit CRC (-12 ps) now compute each CRC bit as one flat XOR of state and data bits, and
the receive check takes the data part a stage earlier. The buffer manager's read bank and
allocated cell (-72 ps) are now registered before they steer the writers.

A later run still missed by 42 ps in the buffer manager and left less than 150 ps in the
classifier and the forwarding database. Those paths, and the ones that the runs after the
first fixes brought below 150 ps, were changed as follows. Every figure is a worst slack
from ``make synth``, and the last column is from the last run before the time unit was
added.

.. list-table:: Paths closed for layout
   :header-rows: 1

   * - Unit
     - Path
     - Worst slack before (ps)
     - Change
     - Worst slack now (ps)
   * - ``kt_bm``
     - ``u_enqueue.cur_mask_q`` to ``u_egress.u_queues.head_id_q``
     - -42
     - The enqueue engine registers the next destination one cycle ahead, and each queue
       finds the depth an append sees from its own count instead of a selected one.
     - 878
   * - ``kt_bm``
     - Pending FIFO read pointer and head through the express rule and the context
       arbiters to ``u_enqueue.pending_count``, ``cur_*`` and the FIFO heads
     - -37
     - The head of every pending FIFO is kept in a register, and the context to load is
       chosen a cycle ahead into a register (one cycle more from frame end to first
       append, see the buffer manager note).
     - 298
   * - ``kt_bm``
     - Free-bank staging count through the writer free arbiter to ``u_alloc.free_cells_q``
     - -29
     - The count takes one of three sums formed from the register alone.
     - 1,044
   * - ``kt_bm``
     - Writer frame slot state to ``u_writer.free_cell``
     - 128
     - Each slot's next cell to free is selected before the slot choice.
     - 700
   * - ``kt_classifier``
     - ``u_regs.count_reason`` to ``u_regs.counters``
     - 36
     - The selected counter is registered before the shared incrementer, with a forward for
       a following decision of the same reason (one cycle more before a decision is
       counted, see the classifier note).
     - 393
   * - ``kt_fdb``
     - ``u_pipe.stale_index`` through the engine's CAM hit to ``u_pipe.cam_data``
     - 113
     - The stale CAM slot is registered one-hot, and the CAM hit's slot number and
       contents are an OR over the one-hot match instead of a priority select.
     - 504

In the run of the unit table on 67a10b4, 22 endpoints of the time unit missed 2,778 ps,
all in the seconds arithmetic of its clock (``u_clock``). The worst ran from
``step_sum_q`` through a chain of full adders and OR gates to ``ud_sec_carry_q[47]``
(-339 ps). The others ended in ``ud_sec_q``, ``u_sec_next_q`` (from ``carry_q``, -243 ps)
and ``step_sec_carry_q``. The clock now keeps the seconds in halves of 24 bits (see the time
note), so no carry chain of the seconds is longer than 26 bits. The whole switch has not
been synthesized again since, so the row of the time unit above is the unit alone, from
the synthesis step of its layout (``make pnr-synth-kt_time``) on d83904b, and the row of
the whole switch still holds the figures of 67a10b4. In that view the unit keeps 169 ps
before repair, and its worst endpoint is the read data of the two-step FIFO's RAM. The
clock's own worst endpoint is ``pps_left_q`` (213 ps, from ``u_ns_q`` through the wrap of
the output stage), and every seconds endpoint keeps more than 232 ps. The same target on
67a10b4 gave -72 ps, with 6 endpoints missing in the seconds adders. The unit's layout on
d83904b meets the core clock with 664 ps at the slow corner (see the layout note).

Outside the time unit, one endpoint of that run keeps less than 150 ps, a writer's
``free_cell`` in ``kt_bm`` (125 ps, from ``slot_alloc_q``), and the next lowest is the
good-octet count of ``kt_host`` (188 ps, from ``s_axis_cpu_tkeep``).

Cell writer and enqueue engine alone
------------------------------------

With eight frame slots for the verdict join, the synthesis step of the layouts of the cell
writer and the enqueue engine left both below the 150 ps that we keep for layout. The
figures below come from ``make pnr-synth-kt_bm_writer`` (4,096 cells) and ``make
pnr-synth-kt_bm_enqueue`` (6 ports, 4,096 cells), with the sizes of
``syn/layout/units.mk``. The step gives two slacks. The estimate of the layout adds wires,
a clock tree and buffers at the ports, and the worst endpoint is timed with ideal clocks
and wires by fan-out alone.

.. list-table:: Cell writer and enqueue engine at the slow corner
   :header-rows: 1

   * - Block
     - Commit
     - Estimate of the layout (ps)
     - Latest path of the estimate
     - Worst endpoint (ps)
     - Cells
     - Flops
   * - ``kt_bm_writer``
     - 3dfe636
     - 15
     - ``stage_rd_q`` to ``head_charge_mask``
     - 192
     - 23,630
     - 5,739
   * - ``kt_bm_writer``
     - 8b63ad1
     - 214
     - ``slot_decided_q`` to ``push_head``
     - 292
     - 23,685
     - 5,783
   * - ``kt_bm_enqueue``
     - 3dfe636
     - 54
     - ``push_valid`` to ``entry_q``
     - -46
     - 25,134
     - 5,907
   * - ``kt_bm_enqueue``
     - aef629f
     - 510
     - ``push_valid`` to ``head_q``
     - 415
     - 24,892
     - 5,907

On 3dfe636 the enqueue engine missed the clock in the worst-endpoint view, from
``push_valid`` into ``entry_q`` (-46 ps, -1,116 ps in all). The writer's worst endpoint
ran from ``pending_count`` to ``slot_freed_q`` there and from ``in_sof`` to
``stage_data_q`` on 8b63ad1, and the enqueue engine's from ``push_valid`` to ``head_q`` on
aef629f.

The writer's paths were changed as follows:

* The staging read pointer steers the cell data and so carries a large load. It also chose
  the head slot, whose charge mask and class went on to an output. The head slot is now
  kept one-hot in a register of its own, formed from the staging pointers of the cycle
  before, and the charge mask and class are an OR over it.
* The push and free picks compared the slots' ages, which were computed from the start slot
  in the same cycle. The age order is now a register that moves on with every accepted
  start.
* A slot's completion compared its allocated and staged cell counts. A flag per slot now
  holds that compare, and the stage and allocation strobes only choose between two compares
  formed from the counts before them.
* The start room added the busy slots to the pending count, which comes late from the
  enqueue engine. The pending count is now compared with the depth less the busy slots.
* Every slot field takes its own enable. One enable per slot carried the start and stage
  strobes to all of its flops.

In the enqueue engine the push strobe of each context enabled the write of a pending entry
and the load of an empty head register, some 45 flops a row. The free row under the write
pointer and an empty head register now take the push bus in every cycle. Neither counts
before it is valid, and a full FIFO takes no push (``a_push_room``).

No change adds a cycle, so the budgets of the buffer manager notes stand. ``make -j3
test-bm`` passes on both commits, with the known failure of ``start_aligned`` at eight
ports (27 cycles, as before). The lint targets of the default build, ``lint-verilator-ports2``
and ``lint-slang-ports8`` pass, and so do the top-level tests ``smoke``, ``line_rate``,
``stream_copies`` and ``load_aligned_starts`` at 6 ports and 16,384 cells
(``TOP_SIM=plain``). The units have not been placed and routed (``make pnr-kt_bm_writer``,
``make pnr-kt_bm_enqueue``) on these commits, and the gate-level tests, the coverage build
and the power estimate were not run. The enqueue rows now toggle with the push bus when no
frame is pushed, which the power estimate does not yet include.

Read arbiter, register block and transmit wait count alone
----------------------------------------------------------

The run on 91729e7 missed in the buffer manager on paths from ``core_rst_n`` and in the
transmit MAC Merge from ``u_ctl.job_q`` to ``u_ctl.wait_octets``. We measured the three
blocks involved with the synthesis step of their layouts (``make pnr-synth-kt_bm_egress``,
``make pnr-synth-kt_bm_regs`` and ``make pnr-synth-kt_tx_mm``, at the sizes of
``syn/layout/units.mk``), on c8ceb53, whose RTL of these blocks is that of 91729e7, and on
b0652c3 with the changes below. The layout's constraints leave the resets untimed in this
step, and the step reports only its worst paths. The column of the changed endpoints
therefore comes from scratch runs of the same synthesis with a report of those endpoints
added, and with the resets timed for the two buffer manager blocks.

.. list-table:: Blocks of the changes at the slow corner
   :header-rows: 1

   * - Block
     - Commit
     - Estimate of the layout (ps)
     - Worst endpoint (ps)
     - Changed endpoints (ps)
     - Cells
     - Flops
   * - ``kt_bm_egress``
     - c8ceb53
     - 28
     - -169
     - 713 (pointers)
     - 43,582
     - 8,273
   * - ``kt_bm_egress``
     - b0652c3
     - 49
     - -135
     - 1,377 (pointers)
     - 43,681
     - 8,263
   * - ``kt_bm_regs``
     - c8ceb53
     - 564
     - 509
     - 581 (``class_threshold`` from ``rst_n``), 748 (``admit_inc_q``)
     - 39,144
     - 7,583
   * - ``kt_bm_regs``
     - b0652c3
     - 217
     - 350
     - 554 (``class_threshold`` from ``regs.apply``), 873 (``admit_inc_q``)
     - 39,115
     - 7,584
   * - ``kt_tx_mm``
     - c8ceb53
     - 1
     - -427
     - 333 (``wait_octets``)
     - 38,089
     - 9,123
   * - ``kt_tx_mm``
     - b0652c3
     - 6
     - -450
     - 616 (``wait_octets``)
     - 38,160
     - 9,126

The worst endpoints of the egress block (queue counts from ``append_valid``) and of the
transmit MAC Merge (``reload_time_q`` from the mark) are paths from ports, whose budgets the
layout sets, and they are the same paths on both commits. The estimate of the register block
runs from ``addr_q`` to the read data on both commits, a path that the change does not
touch. The scratch runs of the same RTL gave that estimate 361 ps and 424 ps, so we take
its fall from 564 to 217 ps for variation between runs.

In the whole switch the reset reaches its last flops through a deep buffer tree, and in
the register block it then passed the OR with the enable of the wide registers
(``regs.apply`` for the thresholds) and that select's own tree. Unit synthesis of the
register block with the resets timed shows three levels of reset tree, the OR and three
levels of select tree before ``class_threshold``. The paths were changed as follows:

* The increment registers and the active reserve and thresholds of the register block,
  and the three pointers of the read arbiter, are cleared by a registered copy of the
  reset, one cycle after the rest of their blocks (see the buffer manager notes). The core
  reset then ends at one flop in each block.
* Each level of the read arbiter works out its next pointer from its own pointer and
  requests, beside the choice of level. The single picker still gives the grant and its
  data bank, so the path to ``rd_bank_next`` keeps its form.
* The transmit controller loads three flags with ``job_q`` from the decoded pick. They
  select the header fields of an express, new pMAC or resumed frame and the resume term of
  the pMAC wait, so the decode of ``job_q`` and its buffering no longer come ahead of the
  adders of ``wait_octets``.

An equivalence check with the open synthesis tool proved the arbiter with its new pointer
logic, before the reset change, equal register for register to the arbiter of c8ceb53 at
13 streams. It also proved the transmit controller of b0652c3 equal to that of c8ceb53,
with each flag matched to its compare of ``job_q`` in the old controller. The registered
reset changes the behaviour of the block only in the first cycle of a reset and the first
cycle after one.

``make JOBS=3 test-bm`` passes (37 runs, and the known failure of ``start_aligned`` at eight
ports), ``make test-tx_mm`` passes 81 tests, and the top-level tests
``underrun_gate_default``, ``underrun_gate_lists``, ``latency``, ``line_rate``,
``line_rate_preempt``, ``commit_multicast``, ``admission``, ``thresholds``,
``stream_latency`` and ``smoke`` pass at 6 ports and 16,384 cells (``TOP_SIM=plain``). The
mutant rows 5 to 8 and 18, whose lines moved or sit in the changed files, are all caught,
and ``make lint`` passes. The reader is unchanged, so its proofs were not run. The blocks
have not been placed and routed on these commits, and the gate-level tests, the coverage
build and the power estimate were not run.

Gate list lookahead
-------------------

In the full-size runs of ``make synth`` on the RTL before entries of interval zero were
skipped, 125 to 172 endpoints of the scheduler missed the core clock, the worst by 413 to
455 ps. All of them were in the gate list lookahead, from the applied guard band
(``guard_active_q``), the window start and the next window start to the HOLD times
(``hold_time_q``, ``next_hold_time_q``). Each HOLD time subtracted the guard band from the
low 12 bits of its window start, and the borrow chose between the high 52 bits and the high
bits less one, beside the compares of the start with ``SCHED_TIME_NEVER`` and of its high
bits with zero.

The high bits less one and both compares are now found from the registers that a window
start is selected from (the eight buffer slots, the end of the buffer and the walker's
window start), selected with the start and registered beside it. The stage of the HOLD
times keeps the 12-bit subtract, whose borrow is found by the parallel prefix, and a
select. No cycle is added (see the scheduler note). A decrement placed after the window's
select was built as a chain over the 52 bits and missed by 135 ps in the unit's synthesis,
so the decrement starts from the registers.

The unit's synthesis (``make pnr-synth-kt_egress_sched``, 6 ports) gives the figures below.
The lookahead's own endpoints come from a run of the same script with reports of those
endpoints added, which gave the same netlist.

.. list-table:: Scheduler alone at the slow corner (``make pnr-synth-kt_egress_sched``)
   :header-rows: 1

   * - Figure
     - Before (3ecc0ec)
     - After (2d67e6b)
   * - Estimate of the layout (ps)
     - 16
     - 31
   * - Latest path of the estimate
     - ``u_regs.pending_cbs_q`` to ``regs_err``
     - ``regs_addr`` to ``u_regs.rdata_q``
   * - Worst endpoint (ps)
     - 77
     - 109
   * - HOLD times, worst (ps)
     - 1,179
     - 1,689
   * - Window starts, worst (ps)
     - 1,221
     - 659
   * - Registered parts of the HOLD times, worst (ps)
     - none
     - 397
   * - Cells
     - 241,072
     - 251,539
   * - Flops
     - 34,901
     - 35,549

The unit alone did not show the full-size failure, because its HOLD times kept 1,179 ps
before the change. The worst registered part is the decrement of a slot's window start,
still a ripple, followed by the select. The 648 new flops are the registered parts, 54 for
each of the two window starts of each port. The lookahead's lowest endpoint after the change
is the stream list's search for the next entry with an interval (``group_live_q``,
215 ps), whose RTL did not change and which kept more than 434 ps in the run before.

One run of ``make synth`` (``SYNTH_THREADS=3``) on the RTL of commit 2d67e6b still misses
in the scheduler, by 162 ps at 8 endpoints (scheduler row: 252,048 cells, 35,594 flops).
All eight are bits 48 to 51 of the registered parts of port 4's two window starts
(``window_terms_q``, ``next_window_terms_q``), from a slot's window start through the
decrement and the select. No HOLD time endpoint is among the run's 200 worst. The
decrement is built as a ripple over the 52 bits, and it must be split, for example into
halves chosen by a compare of the lower half with zero, before the scheduler meets the
core clock at full size.

Whole switch on the tree of the sign-off
----------------------------------------

One run of ``make synth`` on commit b69aca3 (the gate lists that skip entries of interval
zero, the urgent reads, the registered resets of the read arbiter and the buffer manager's
registers, the receive read register and the transmit controller's decoded job flags) gives
1,535,237 cells, 326,289 flops and 668 macros, with an area of 764,066 um2. The target
fails. 1,668 endpoints miss the core clock, with a worst slack of -312 ps and a total
negative slack of -288,479 ps, and the estimate of the layout calls the core clock missed by
194 ps on a reset path into a synchronizer. Every crossing meets its bound (705 ps or more
from the core clock, 1,813 ps or more from the XGMII clocks), and every XGMII clock meets
with 705 ps or more.

.. list-table:: Default build at the slow corner (``make synth``, commit b69aca3)
   :header-rows: 1

   * - Instance
     - Copies
     - Cells
     - Flops
     - Macros
     - Worst slack ``core_clk`` (ps)
     - Endpoints that miss
   * - ``u_rx_mm``
     - 6
     - 145,813
     - 31,056
     - 0
     - 443
     - 0
   * - ``u_tx_mm``
     - 6
     - 229,978
     - 54,732
     - 0
     - 139
     - 0
   * - ``u_port_ctl``
     - 6
     - 48,743
     - 9,852
     - 0
     - 214
     - 0
   * - ``u_express_filter``, ``u_pmac_filter``
     - 6 each
     - 14,280 each
     - 14,280 each
     - 0
     - 1,236
     - 0
   * - ``u_classifier``
     - 1
     - 123,046
     - 27,183
     - 104
     - -312
     - 1,560
   * - ``u_fdb``
     - 1
     - 98,498
     - 22,753
     - 16
     - 279
     - 0
   * - ``u_bm``
     - 1
     - 498,367
     - 108,987
     - 520
     - -15
     - 1
   * - ``u_egress_sched``
     - 1
     - 252,758
     - 35,594
     - 28
     - -95
     - 107
   * - ``u_host``
     - 1
     - 19,210
     - 4,789
     - 0
     - 184
     - 0
   * - ``u_time``
     - 1
     - 13,385
     - 3,451
     - 0
     - 348
     - 0

The misses fall on four paths:

* Stream end pipeline, age table (1,425 endpoints, -312 ps). The carry of the meter time's
  increment selects the update of all 1,024 age entries. The same table also takes
  ``core_rst_n`` straight into its 1,024 entries (-152 ps).
* Stream end pipeline, meter (135 endpoints, -303 ps), from ``s6_valid`` into ``s6`` and
  ``s7`` and the products, the path of the two earlier attempts.
* Scheduler, ``started_q`` (107 endpoints, -95 ps), from ``core_rst_n`` through the
  reset's fan-out in the scheduler. The window start's decrement, which missed by 162 ps on
  2d67e6b, is not among the 200 worst endpoints.
* Buffer manager, ``pop_queue_q`` (1 endpoint, -15 ps), from ``core_rst_n`` through the
  transmit MAC Merge's handshake into the egress block's pop logic.

The transmit MAC Merge keeps 139 ps, the host 184 ps and the port control 214 ps. The
misses of the age table, the scheduler and the buffer manager are reset or fan-out paths,
which a registered copy of the reset or a carry found a cycle ahead would shorten. They
were not changed on this tree.

What the figures leave out
--------------------------

* The macro Liberty files exist for the typical corner only, so paths through a macro use
  typical macro timing (218 ps clock to output, 50 ps setup) beside slow-corner cells.
* Hold is not timed in synthesis. The minimum delays of the constraints take effect in
  layout.
* The crossing bounds count from the launching edge with ideal clocks. The skew between
  the trees of two domains is left to layout.
