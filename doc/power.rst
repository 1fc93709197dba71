Power measurement
=================

The power target compares the activity of the switch's flops at two loads. We count flop
toggles with Verilator's toggle coverage and divide them by the core cycles of a window.
Both loads are measured over windows of the same simulated length after the same
warm-up, and the light load must reach at most 15 % of the full load's toggles per core
cycle. ``make power`` builds the default size (6 ports, 16,384 cells) with toggle
coverage, runs both loads and reports the figures. The method and the flop list are
described in the verification plan (``doc/verification.rst``, Power).

Loads
-----

Both runs start as the preemption tests do. Every port is enabled, its link comes up, the
switch and every link partner verify each other, and every station is learned from one
broadcast before the load starts.

.. list-table::
   :header-rows: 1

   * - Load
     - Test
     - Traffic
   * - Full
     - ``power_full``
     - Every port at line rate, back to back, uniform unicast to the other five ports in
       turn, preemption active
   * - Light
     - ``power_light``
     - Ports 0 and 1 send to each other at 10 % of line rate, each frame followed by nine
       times its own wire time of idle. Ports 2 to 5 are up and verified and carry
       nothing.

Both loads send the same six frames in turn, one of every sixth size of the line-rate
stride: 64, 382, 647, 965, 1,230 and 1,522 octets with the FCS. The fourth is sent express
in class 7 and the others are preemptable. Their mean of 797 stored octets is within 1 %
of the mean of the whole stride. Port 1 of the light load starts 1.7 us after port 0 and
three frames further on, so the two ports do not send in step.

Windows
-------

Each run warms up for 10 us under its load, then counts over a window of 39.44 us
(14,198 core cycles). The counts are zeroed as the window opens and written at its middle
and at its end, so each half can be checked against the other.

* The light load repeats once per pass of its six frames, which take 3,944 ns on the wire
  and nine times as much idle, 39.44 us in all. A window of exactly that length holds
  each frame of both light ports once, whatever its phase, so a longer window would give
  the same mean.
* The full load carries about 360 frames in the window. Its two halves differ by 4 %.
* The warm-up is eight times the store-and-forward time of the largest frame, so every
  egress port of the full load is busy when the window opens.

Results
-------

The figures come from the ``make power`` of a ``.ci/run`` on commit 81bb639, seed 1.

.. list-table::
   :header-rows: 1

   * - Load
     - Flop toggles in the window
     - Per core cycle
     - First half
     - Second half
   * - Full
     - 64,336,206
     - 4,531.4
     - 4,425.9
     - 4,636.8
   * - Light
     - 6,919,567
     - 487.4
     - 502.2
     - 472.5

The light load reaches 10.76 % of the full load, against a target of at most 15 %, so the
power target is met. The flop list holds 333,423 bits in 6,867 variables.

Two groups of flops hold while they have nothing to judge. The scheduler's fit checks and
their copies of the schedule time hold on a port with no frame queued or out
(``doc/sched.rst``, Fit checks). The read and arming limits of the six gate lists hold
while no list is armed, runs or is being armed. An ARM write moves them at its own edge,
and they have caught up three edges later, well before the reader's first read.

The other large idle items keep running, because holding them would change what software
or the pins see:

* The local time of each XGMII domain (153.4 per cycle) must count at every edge of its
  clock, because a frame may be stamped at any edge and the tracking loop compares it with
  every mark.
* The PTP clock (102.0) is the time itself, and its bus copies are the two cycles of
  latency that every consumer relies on (``doc/time.rst``).
* The schedule clock (62.9) measures the clock's increment between consecutive bus values
  and feeds the fit checks and shapers of every port as well as the gate lists, so after a
  hold it would need several cycles to measure the increment again.
* The host's copies of the time (39.7) measure the increment for the timed apply, whose
  first check follows an ARM write by two cycles, too soon to measure it again after a
  hold.

The light load's count is mostly a floor that does not depend on the traffic. Four
modules toggle at light load nearly as often as at full load: the local time of the twelve
XGMII domains, the PTP clock, the schedule clock and the host's register block. Together
they toggle 358.0 times per core cycle, 73 % of the light load and 7.9 % of the full load.
The two light ports' traffic adds about 129 toggles per cycle.

Largest toggle counts at light load
-----------------------------------

The first table sums the flops of each module over its instances, and the second gives
the flop variables with the most toggles. The full-load column shows which of them run
whatever the load.

Modules:

=====================  =========  ================  ==============  ===============
Module                 Instances  Light, per cycle  Share of light  Full, per cycle
=====================  =========  ================  ==============  ===============
kt_time_local          12         153.4             31.5 %          153.4
kt_time_clock          1          102.0             20.9 %          102.0
kt_egress_sched_clock  1          62.9              12.9 %          78.3
kt_host_regs           1          39.7              8.1 %           39.7
kt_rx_mm               6          19.6              4.0 %           258.8
kt_bm_alloc            1          12.5              2.6 %           645.0
kt_rx_mm_front         6          11.5              2.4 %           214.3
kt_bm_egress           1          10.7              2.2 %           664.7
kt_bm_cell_ram         1          10.7              2.2 %           655.3
kt_tx_mm_frame         6          10.6              2.2 %           299.6
=====================  =========  ================  ==============  ===============

Flop variables:

====================================  =========  ================  ==============  ===============
Flop                                  Instances  Light, per cycle  Share of light  Full, per cycle
====================================  =========  ================  ==============  ===============
kt_time_local.time_q                  12         103.6             21.3 %          103.6
kt_time_local.box_q                   12         27.6              5.7 %           27.6
kt_time_clock.now_q                   1          19.8              4.1 %           19.8
kt_time_clock.time_q                  1          19.8              4.1 %           19.8
kt_host_regs.now_q                    1          19.8              4.1 %           19.8
kt_time_clock.late_q                  1          19.8              4.1 %           19.8
kt_egress_sched_clock.previous_low_q  1          19.8              4.1 %           19.8
kt_host_regs.now_low_q                1          19.8              4.1 %           19.8
kt_egress_sched_clock.bus_frac_q      1          17.1              3.5 %           17.1
kt_time_clock.frac_q                  1          17.1              3.5 %           17.1
====================================  =========  ================  ==============  ===============

The largest items are the copies of the PTP time: the local time of each XGMII domain
(``time_q``, ``box_q``) and the time registered in the PTP clock, the host (``now_q``,
``now_low_q``) and the schedule clock, each with about 20 bits changing per cycle.

Clock gates
-----------

A parked port (``PORT_ENABLE`` clear) stops the core clock of the logic that has nothing
to do while it is parked. Each of the port's three core-side units has its own
``kt_clock_gate``, and all three take their enable from one flop of port control,
``clock_on_q``, which runs on the ungated core clock. What software sees is specified in
``doc/interface.rst`` (Port enable).

.. list-table::
   :header-rows: 1

   * - Unit
     - Behind the gate
     - On the core clock
   * - ``kt_rx_mm``
     - reader, decode, checks, stamp pipeline, output stage
     - read side of the receive FIFO, status synchronizers, receive clock monitor
   * - ``kt_tx_mm``
     - both cell buffers, controller, framing, two-step tags and offer, abort and underrun
       events
     - write side of the transmit FIFO, read side of the stamp FIFO, synchronizers, start
       permits
   * - ``kt_port_ctl``
     - verification machine, counters
     - bus stage and register block, settings, link state, counter latch, interrupt
       events, the gate enable

The FIFOs keep their core side on the ungated clock because their reset handshake needs
both clocks, so a domain reset of a parked port completes as on a running port. The status
synchronizers and the clock monitor stay there so that ``STATUS`` reads as it did without
the gates. The register block stays ungated and reads the stopped counters straight from
their flops, so a register access never waits for the clock.

The clock runs whenever the port is enabled and during a core reset. After a disable it
runs on until the port has been quiet for 64 core cycles in a row. The port is quiet when:

* the receive side has no token leaving its reader and no word out on either context
  (``mm.rx_idle``),
* neither transmit cell buffer holds a cell or owes a credit or ``done``, the framing
  pipeline is empty, no two-step tag waits or is offered, no abort event is owed and no
  mPacket is in progress (``mm.tx_idle``),
* neither side sends an event, and the verification is in INIT_VERIFICATION.

The window is far longer than the receive pipeline and than the time the buffer manager
takes to send its abort beats after ``port_up`` falls, which waits only for the reads
already issued (``doc/bm_egress.rst``, Link down and drain). The flops behind the gate
therefore hold exactly the values that an ungated clock would keep, and nothing arrives
for them while the clock is stopped. ``kt_tx_mm_chk`` asserts that no cell beat, verify
request or response request reaches a transmit side at a stopped edge, and
``kt_port_ctl_chk`` that an enabled port's clock runs and that a stopped port sends no
event. The enable rises at the same edge as ``port_enabled``, so the first edge behind the
gate sees the port enabled, as the ungated logic would.

The constraints time the gates with ``set_clock_gating_check`` (setup 50 ps, hold 20 ps)
on ``core_clk``. The clock passes the gate's AND gate, so the flops behind it stay on
``core_clk`` without a generated clock. The elaboration check (``make elab``) passes and
warns that ``clock_on_q`` clocks logic that reads registers of the same edge. It treats
``kt_clock_gate`` as a black box, and so does not see the latch that holds the enable while
the clock is high. The whole switch's synthesis of record (commit b69aca3,
``doc/synthesis.rst``) includes the gates, and so do the gate-level checks (``make gls``),
which pass on that commit. ``doc/layout.rst`` gives the layouts of the tree's RTL.

Not gated:

* The XGMII local times of a disabled port keep running. A stopped local time loses its
  phase to the PTP time, so it would have to be reset and lock again (up to 40 us) after
  every enable, with ``UNCERTAIN`` stamps and clear lock bits in the time window until
  then, which release 2 does not show.
* The scheduler's slice of a port is not gated. Its gate control list, HOLD and shapers
  run on the schedule whatever the port's enable, and are seen in ``GATE_STATUS``, on
  ``sched_gates`` and on ``sched_hold``. Its fit checks are already held on a port with no
  frame (``doc/sched.rst``, Fit checks).

Both power loads run every port enabled, so the gates do not change the figures of Results.
``port_gate`` (``dv/tb/top/kt_power_tests.cpp``, run by ``make test-top``) checks the gates
at the top. A probe bound to every gated clock (``dv/tb/top/kt_gate_probe.sv``) counts its
edges. The test disables port 2 after traffic through it, waits 2 us, resets both of port 2's
XGMII domains for 200 ns and then, for 20 us of traffic between ports 0 and 1 and ten
reads of port 2's ``STATUS``, expects no edge on any of port 2's gated clocks and edges on
port 0's. ``STATUS`` must read as before the resets, with ``RX_READY`` and ``TX_READY``
set. The counters of port 2 must read as
before the disable. The port is then enabled with a counter read right behind the write,
which the host takes three gated edges after the clock starts, as early as the bus
allows. The read must return the counter's old value, and six frames each way must pass
and be counted on top of the old values. ``port_gate_preempt`` runs the same with
preemption and verification on every port, and expects the port's verification to succeed
again after the enable. Both are in ``TOP_TESTS``, so CI runs them in the coverage build.
The unit benches run the MAC Merge units with their gates open.

RAM selects
-----------

A RAM macro spends its access energy whenever its select is high, whatever it reads, so
no RAM may be selected without an access. Every instance of ``kt_ram_1r1w`` and
``kt_ram_sp`` is checked for this by ``kt_ram_access_chk``. The checker takes the RAM's read
and write enables, the user's own requests and the cycles between them, and asserts that
neither enable is high without its request. It is bound once to each user module, in a
``*_ram_chk.sv`` file of the unit, so it covers every instance of that user. For
``kt_ram_sp`` a read is a select without write.

.. list-table::
   :header-rows: 1

   * - User, RAM
     - Read only for
     - Write only for
   * - ``kt_bm_free_bank``, FIFO
     - a row in the FIFO, after initialization
     - initialization or a staged free
   * - ``kt_bm_cell_ram``, data banks
     - a data read of a cell of the bank, one cycle earlier
     - a cell write to the bank
   * - ``kt_bm_cell_ram``, links
     - a read request, one cycle earlier
     - a link write
   * - ``kt_bm_meta_ram``
     - a meta read, one cycle earlier
     - a meta write, one cycle earlier
   * - ``kt_bm_eg_queues``, descriptors and next links
     - a dequeue
     - an append
   * - ``kt_bm_eg_desc_free``, ring
     - a descriptor in the ring
     - a descriptor given back
   * - ``kt_bm_eg_refcount``
     - a cell read
     - the clear after reset or a cell read one cycle earlier
   * - ``kt_egress_sched_gcl``
     - a host read of an entry or a running or armed list
     - a register write
   * - ``kt_tx_mm_cells``, eight lanes
     - a held cell
     - a cell beat without abort
   * - ``kt_fdb_pipe``, entries and age bits of four ways
     - an operation, one cycle earlier
     - a write of the engine to the way
   * - ``kt_time_two_step``
     - a pop
     - a waiting stamp, one cycle earlier
   * - ``kt_host_cpu_out``, cell slots
     - a frame entry leaving the queue
     - a cell beat

The checkers are in ``rtl/kt_switch_chk.f`` and in the unit testbenches of the buffer
manager, classifier, forwarding database, host, scheduler, gate control list, time unit
and transmit MAC Merge. All of these passed with them, as did the top-level tests
``smoke``, ``line_rate``, ``resets``, ``mode_changes``, ``time_two_step`` and ``cpu_stream``,
so no RAM was found selected without an access and none was changed. To see that the
check can fire, the gate control list's read request was narrowed to host reads alone, and
``make test-sched_gcl`` then stopped in its first test on ``a_read_requested``.

The two read-ahead FIFOs (the free lists and the descriptor ring) read whenever the FIFO
holds an entry and the read-ahead buffer has room, which the check accepts as a request.
Their reads run ahead of the pops by at most two entries.

Not measured
------------

* Toggles are a proxy for the dynamic power of the flops only. Clock tree power, the
  clock gates' latches, combinational logic and the RAM macros are not counted, and the
  macro models' contents are left out of the flop list.
* Flops of the XGMII domains are counted with the core's flops and divided by core cycles.
* One seed (1) and the default size only.
