Synthesis
=========

The switch is synthesized whole at its default size (``NUM_PORTS`` 6, ``NUM_CELLS``
16,384) for the ASAP7 PDK at the slow corner (SS, regular threshold) by ``make synth``.
The sources are ``rtl/kt_switch.f`` with the define ``KT_ASAP7_MACROS``, which maps the
large RAMs onto the PDK's SRAM macros. Constraints are in ``syn/kt_switch.sdc``. Every unit
is kept as a level of its own so that its cells and slack can be reported, but it is built
in place with the timing of the whole design. The synthesis script and the make include
are in ``tools/`` (see its README). The netlist and reports go to ``build/syn/``.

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

The clocks are found from the ports, so the file serves every port count. All clocks are
in asynchronous groups of their own, because words cross only through ``kt_async_fifo``
and levels only through ``kt_sync``. A setup uncertainty of 30 ps and a hold uncertainty of
10 ps stand for source jitter. Skew before clock tree synthesis is left to the estimate of
synthesis.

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

There is one exception. Before placement the reset inputs (``core_rst_n``,
``xgmii_rx_rst_n``, ``xgmii_tx_rst_n``) are false paths. The resets are synchronous and come
from synchronizers outside the block, but until the layout builds their trees each one is
a single unbuffered net to every register of its domain, which no clock can meet. The
layout sets the environment variable ``KT_TIME_RESETS`` to 1 and then times them with the
input delays above, like any other input.

Results
-------

``make synth`` builds the whole switch in 4 to 6 minutes on 8 threads. The unit figures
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
about 200 ps, and we take the per-endpoint slack as the figure to meet. Because layout adds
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

What the figures leave out
--------------------------

* The macro Liberty files exist for the typical corner only, so paths through a macro use
  typical macro timing (218 ps clock to output, 50 ps setup) beside slow-corner cells.
* Hold is not timed in synthesis. The minimum delays of the constraints take effect in
  layout.
* The asynchronous clock groups leave the skew between the bits of a Gray pointer and of
  the time mark unbounded here. The layout's constraints bound both (see the layout note).
* Reset inputs are untimed until the layout builds their trees.
