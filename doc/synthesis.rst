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
   * - AXI4-Lite, both AXI4-Stream ports, ``core_rst_n``, ``irq``, ``pps``
     - ``core_clk``
     - 830 / 40
     - 830 / -40
   * - ``sched_gates``, ``sched_hold``
     - ``core_clk``
     - 
     - 830 / -40

The XGMII pins meet a PCS on the same die, which launches and captures them with its own
registers. We give the PCS side 2,000 ps of the 6,400 ps period, which leaves 4,400 ps
inside the block for the input and output registers of the front ends. The minimum input
delay is the clock-to-output time of the PCS register, and the negative minimum output
delay is its hold time. The host ports meet an interconnect on the core clock. Each side
gets 30% of the period, so a path that runs straight from an input to an output (a ready
that follows a valid) still has 40% of the period inside the block. The gate states and
HOLD are read by trace on the core clock and take the same budget, because their paths
would otherwise be untimed. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and outputs carry
4 fF.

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

One run of ``make synth`` (4 threads) on commit b0652c3 took 7 minutes 18 seconds on a
shared machine (339 s of CPU by the report of synthesis) and peaked at 5.2 GB. Flops and
macros are counted in the netlist, and a per-port unit is summed over its six instances,
with the slack of its worst instance. The slack is
that of the synthesized netlist with ideal clocks and wires estimated by fan-out, before
any repair in layout. Buffer trees for nets to more than four register or macro pins are
built in synthesis, so a wide net such as a macro address is timed buffered. The
synthesis estimate of the layout, which adds wire lengths and a clock tree of about 290 ps
but gives one figure for the whole design, can disagree with the per-endpoint view by
about 200 ps. We take the per-endpoint slack as the figure of each unit, and ``make synth``
also fails where the estimate calls a clock missed. Because layout adds
wire and clock tree delay that this view leaves out, every endpoint must keep at least
150 ps here.

The figures of record are those of the whole switch on commit b69aca3 (Whole switch on the
tree of the sign-off, below).

Host, time unit and receive MAC Merge
-------------------------------------

Each path below was a ripple through its full width or a chained search, and none of them
is one now.

.. list-table:: Paths of the host, time unit and receive MAC Merge
   :header-rows: 1

   * - Unit
     - Path
     - Change
   * - ``kt_host``
     - ``apply_sec_q`` through the 48-bit decrement to ``armed_sec_before_q``
     - The second before the armed one is tested bitwise in the reach check, and the
       decremented copy is gone. Written as a parallel prefix, the decrement was still
       built as a borrow chain.
   * - ``kt_host``
     - ``now_q`` and ``increment_q`` through the increment, the five increments and the
       62-bit sum of the reach check
     - Their carries come from a parallel prefix.
   * - ``kt_time``
     - ``u_ns_q`` through the output stage's adder, the wrap and the seconds compare to
       ``pps_left_q``
     - The wrap is a tree compare of ``U`` with the nanoseconds left in the second of ``D``,
       which the step stage keeps beside ``D``.
   * - ``kt_time``
     - ``add_ns_q`` through the 30-bit adds and the rollover of the nanosecond stage to
       ``u_ns_q``, and ``apply_inc_q`` through the increment select to the fraction loop
     - The nanosecond stage keeps ``U`` and the nanoseconds left in low and high parts with
       the high parts' neighbours ready in registers (see the time note). The increment is
       loaded with the command, one edge earlier, and the fraction loop adds a register
       with a parallel prefix.
   * - ``kt_time``
     - ``last_q`` through the two-step arbiter's search and the RAM's write fanout to its
       entries
     - The entry is registered after the arbiter and written at the next edge, and the
       arbiter's chained search became a flat priority over the ports in search order.
   * - ``kt_rx_mm``
     - ``reader.token_valid_q`` through the release count and the frame length adder to
       ``decode.release_q``
     - The maximum and minimum frame lengths become the octets left before them, from the
       length registers, and meet the release count in a four-bit compare.

The slack of a path that ends at a macro pin counts for the unit that holds the macro. In
the run on commit 67a10b4 the 536 macros of that design took 513,777 um2, and by the
estimate of the layout the latest path to an output port ran from the reference count
clear of ``kt_bm`` to ``s_axis_cpu_tready`` without a register on the way, with 742 ps to
spare.

The worst slack of a unit moves from run to run, because synthesis restructures the whole
design each time. Over five runs in which the RTL of ``kt_fdb``, ``kt_classifier`` and
``kt_rx_mm`` did not change, their worst slack ranged over 273 to 484 ps, 392 to 531 ps
and 158 to 536 ps, and that of ``kt_egress_sched`` over 163 to 407 ps. A unit figure near
150 ps is therefore no promise for the next run.

Whole switch with bundled data held to the reading period
---------------------------------------------------------

The figures of this section are from one run of ``make BUILD=build SYNTH_THREADS=4 synth``
under ``nice`` on commit 91729e7, the first with bundled data held to one period of the
reading clock.

Every path between two clocks in the run is one of the crossings that the constraints
bound: 5,344 endpoints, of which 390 are first synchronizer flops, 1,738 are reached from
FIFO words and 3,216 from the mark. Each receive clock sends 148 endpoints to the core
clock (its FIFO's 136 words end at the read register) and each transmit clock 81, the
core clock sends 283 to each receive clock and 378 or 379 to each transmit clock, and no
path runs between two XGMII clocks. A path between two clocks that no bound covered would
be timed between the nearest edges of the two clocks, a few ps apart, and would show as a
miss of nearly its whole delay. The worst paths from ``xgmii_rx_rst_n`` and
``xgmii_tx_rst_n`` keep 2,575 ps and 1,644 ps. The top level outside the units keeps
350 ps on the core clock and 4,243 ps on the transmit clocks.

Every path from the time mark meets its bound of 6,400 ps. Synthesis builds a path for the
time that its bound gives, and the slowest path from the mark takes about 5.5 ns (to
``reload_time_q`` of port 0's transmit local time, 905 ps to spare). A run of the whole
switch therefore says nothing about the 2,000 ps that the MAC Merge layouts keep for their
part of the mark, which only the layouts check.

The receive MAC Merge alone, from the synthesis step of its layout (``make
pnr-synth-kt_rx_mm``) on commit 5a057bb, meets the core clock by the estimate with 53 ps
to spare. The files of ``rtl/rx_mm`` have not changed since. Its worst endpoint on the core clock
keeps 327 ps (``head_word_q``, from ``mm.rx_enable``). The layout's constraints leave the
resets untimed in this step, so it does not show the path from ``core_rst_n``. The unit's
worst endpoint is the mark's share of 2,000 ps from the port into ``reload_time_q``
(-286 ps), before any repair in layout.

The estimate of the layout calls the core clock missed on a path from an XGMII reset input
to the first flop of a synchronizer. It keeps one required time per pin and takes the
crossing bound of that flop, 2,000 ps from the far edge, for the reset too, which arrives
2,000 ps after its own edge. The timing of the endpoint holds the reset to its own clock.
In scratch runs of synthesis on one ``kt_async_fifo`` alone, with the port delays and
crossing bounds of the switch, only a false path or a multicycle from the reset input to
the whole of its own clock cleared the estimate. Either would take the timing of that
reset away from every register of its domain, which the FIFO's reset model and the rest
of the domain need. The constraints therefore keep the reset paths into a synchronizer at
the full period of their own clock, and ``make synth`` fails on this estimate whatever the
RTL (see the README's known issues).

Open paths
----------

The receive and transmit CRCs compute each CRC bit as one flat XOR of state and data bits,
and the receive check takes the data part a stage earlier. The buffer manager's read bank
and allocated cell are registered before they steer the writers. The paths below were
changed to keep the 150 ps for layout.

.. list-table:: Paths closed for layout
   :header-rows: 1

   * - Unit
     - Path
     - Change
   * - ``kt_bm``
     - ``u_enqueue.cur_mask_q`` to ``u_egress.u_queues.head_id_q``
     - The enqueue engine registers the next destination one cycle ahead, and each queue
       finds the depth an append sees from its own count instead of a selected one.
   * - ``kt_bm``
     - Pending FIFO read pointer and head through the express rule and the context
       arbiters to ``u_enqueue.pending_count``, ``cur_*`` and the FIFO heads
     - The head of every pending FIFO is kept in a register, and the context to load is
       chosen a cycle ahead into a register (one cycle more from frame end to first
       append, see the buffer manager note).
   * - ``kt_bm``
     - Free-bank staging count through the writer free arbiter to ``u_alloc.free_cells_q``
     - The count takes one of three sums formed from the register alone.
   * - ``kt_bm``
     - Writer frame slot state to ``u_writer.free_cell``
     - Each slot's next cell to free is selected before the slot choice.
   * - ``kt_classifier``
     - ``u_regs.count_reason`` to ``u_regs.counters``
     - The selected counter is registered before the shared incrementer, with a forward for
       a following decision of the same reason (one cycle more before a decision is
       counted, see the classifier note).
   * - ``kt_fdb``
     - ``u_pipe.stale_index`` through the engine's CAM hit to ``u_pipe.cam_data``
     - The stale CAM slot is registered one-hot, and the CAM hit's slot number and
       contents are an OR over the one-hot match instead of a priority select.

The time unit's clock keeps the seconds in halves of 24 bits (see the time note), so no
carry chain of the seconds is longer than 26 bits.

Cell writer and enqueue engine alone
------------------------------------

The figures below come from ``make pnr-synth-kt_bm_writer`` (4,096 cells) and ``make
pnr-synth-kt_bm_enqueue`` (6 ports, 4,096 cells), with the sizes of
``syn/layout/units.mk``, on the commits of the last timing change of each block. Neither
block's own file has changed since. The step gives two slacks. The estimate of the layout
adds wires, a clock tree and buffers at the ports, and the worst endpoint is timed with
ideal clocks and wires by fan-out alone.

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
     - 8b63ad1
     - 214
     - ``slot_decided_q`` to ``push_head``
     - 292
     - 23,685
     - 5,783
   * - ``kt_bm_enqueue``
     - aef629f
     - 510
     - ``push_valid`` to ``head_q``
     - 415
     - 24,892
     - 5,907

The writer's worst endpoint runs from ``in_sof`` to ``stage_data_q``, and the enqueue
engine's from ``push_valid`` to ``head_q``.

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

No change adds a cycle, so the budgets of the buffer manager notes stand. The gate-level
checks pass on commit b69aca3, which holds both changes, and ``doc/layout.rst`` gives the
layouts of the tree's RTL, and ``doc/power.rst`` gives the power figures with both
changes.

Read arbiter, register block and transmit wait count alone
----------------------------------------------------------

In the whole switch, paths from ``core_rst_n`` into the buffer manager and the path from
``u_ctl.job_q`` to ``u_ctl.wait_octets`` in the transmit MAC Merge missed the core clock.
We measured the three blocks involved after their changes with the synthesis step of their
layouts (``make pnr-synth-kt_bm_egress``, ``make pnr-synth-kt_bm_regs`` and ``make
pnr-synth-kt_tx_mm``, at the sizes of ``syn/layout/units.mk``) on b0652c3. The layout's
constraints leave the resets untimed in this step, and the step reports only its worst
paths. The column of the changed endpoints therefore comes from scratch runs of the same
synthesis with a report of those endpoints added, and with the resets timed for the two
buffer manager blocks.

.. list-table:: Blocks of the changes at the slow corner (commit b0652c3)
   :header-rows: 1

   * - Block
     - Estimate of the layout (ps)
     - Worst endpoint (ps)
     - Changed endpoints (ps)
     - Cells
     - Flops
   * - ``kt_bm_egress``
     - 49
     - -135
     - 1,377 (pointers)
     - 43,681
     - 8,263
   * - ``kt_bm_regs``
     - 217
     - 350
     - 554 (``class_threshold`` from ``regs.apply``), 873 (``admit_inc_q``)
     - 39,115
     - 7,584
   * - ``kt_tx_mm``
     - 6
     - -450
     - 616 (``wait_octets``)
     - 38,160
     - 9,126

The worst endpoints of the egress block (queue counts from ``append_valid``) and of the
transmit MAC Merge (``reload_time_q`` from the mark) are paths from ports, whose budgets the
layout sets. The estimate of the register block runs from ``addr_q`` to the read data, a
path that the change does not touch. Scratch runs of the same RTL gave that estimate
361 ps and 424 ps, so it moves between runs.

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

The gate-level checks pass on commit b69aca3, which holds these changes, and
``doc/layout.rst`` gives the layouts of the tree's RTL.

Gate list lookahead
-------------------

Each HOLD time of the gate list lookahead (``hold_time_q``, ``next_hold_time_q``) subtracts
the guard band from the low 12 bits of its window start, and the borrow chooses between
the high 52 bits and the high bits less one. The high bits less one and the compares of the
start with ``SCHED_TIME_NEVER`` and of its high bits with zero are found from the registers
that a window start is selected from (the eight buffer slots, the end of the buffer and the
walker's window start), selected with the start and registered beside it. The stage of the
HOLD times keeps the 12-bit subtract, whose borrow is found by the parallel prefix, and a
select. No cycle is added (see the scheduler note). The decrement starts from the
registers, because a decrement placed after the window's select was built as a chain over
the 52 bits and missed in the unit's synthesis.

The unit's synthesis (``make pnr-synth-kt_egress_sched``, 6 ports) on commit 2d67e6b gives
the figures below. The files of ``rtl/sched`` and ``rtl/common`` have not changed since.
The lookahead's own endpoints come from a run of the same script with reports of those
endpoints added, which gave the same netlist.

.. list-table:: Scheduler alone at the slow corner (``make pnr-synth-kt_egress_sched``, commit 2d67e6b)
   :header-rows: 1

   * - Figure
     - Value
   * - Estimate of the layout (ps)
     - 31
   * - Latest path of the estimate
     - ``regs_addr`` to ``u_regs.rdata_q``
   * - Worst endpoint (ps)
     - 109
   * - HOLD times, worst (ps)
     - 1,689
   * - Window starts, worst (ps)
     - 659
   * - Registered parts of the HOLD times, worst (ps)
     - 397
   * - Cells
     - 251,539
   * - Flops
     - 35,549

The worst registered part is the decrement of a slot's window start, a ripple over the
52 bits, followed by the select. The registered parts take 648 flops, 54 for each of the
two window starts of each port. The lookahead's lowest endpoint is the stream list's
search for the next entry with an interval (``group_live_q``, 215 ps).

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
  ``s7`` and the products.
* Scheduler, ``started_q`` (107 endpoints, -95 ps), from ``core_rst_n`` through the
  reset's fan-out in the scheduler. The window start's decrement is not among the 200
  worst endpoints, although one run on 2d67e6b, with the same scheduler RTL, missed by
  162 ps at 8 of its endpoints.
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
