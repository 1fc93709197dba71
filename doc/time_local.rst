Local time in the XGMII domains
===============================

Every XGMII receive and transmit domain keeps its own copy of the PTP time in
``kt_time_local``. The copy advances by a local increment at every edge of the domain's
clock and is pulled towards the core time by a tracking loop that runs once per time mark.
``kt_rx_mm`` and ``kt_tx_mm`` each hold one instance, and their stamps are taken from it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock of the XGMII domain and its synchronous reset, active low.
   * - ``mark_toggle``, ``mark``, ``mark_steps``, ``steps``
     - in
     - The fields of ``kt_time_if`` from the core domain.
   * - ``local_time``
     - out
     - ``ptp_time_t``, the time of the last edge of ``clk``, from a register.
   * - ``locked``
     - out
     - The loop is locked.
   * - ``stepping``
     - out
     - A step has been counted on ``steps`` that no mark taken so far carries.
   * - ``uncertain``
     - out
     - The loop is not locked, or ``stepping``. It goes into every stamp.

Mark detection
--------------

``mark_toggle`` passes a two-flop ``kt_sync``. A change at its output starts one
comparison. The mark value is read at that moment without a synchronizer: it is a
bundled-data crossing, held 69 core cycles from the edge that flips the toggle, so it is
stable long before the toggle has passed the synchronizer. The first change seen after a
reset of the domain is ignored, because the synchronizer may show an old toggle value.

With the toggle flipped at core edge ``m``, the first XGMII edge after it (``U`` later,
0 to 6.4 ns) catches it in the first flop and the next edge in the second. The time of
that edge is therefore ``T(m) + U + 6.4 ns``, and ``mark`` holds ``T(m - 2)``. The loop
compares the local time of that edge with the mark plus the mark-path delay

::

    MARK_PATH_DELAY = 2 x 2.7777777775 + 6.4 + 3.2 = 15.1555... ns

where 3.2 ns is the mean of ``U``. A single comparison is thus off by up to 3.2 ns. A
mark period of 69 core cycles is 29 91/96 XGMII cycles, so the catch phase moves back by
5/96 of an XGMII cycle from one mark to the next and covers the whole cycle in about 19
marks. The loop averages over many marks and converges on the mean.

Mark period
~~~~~~~~~~~

An average over marks resolves the catch phase only as finely as the set of phases that
the marks take. When the clock ratio makes the catch phase repeat every ``q`` marks, no
average gets closer than 6.4/q ns, and the error can stay up to half of that off. The mark
period decides at which ratios these short cycles fall. With 69 core cycles and the two
clocks within 200 ppm of each other, the catch phase never repeats in fewer than 18 marks.
The cycles of 18 to 21 marks fall at XGMII offsets of -116, -18.3, +69.6 and +149 ppm
against a core clock at 360 MHz. At exactly nominal clocks the marks take 96 phases,
0.067 ns apart, because 69 and the 288-cycle beat share a factor of 3.

The period was 97 core cycles before. The catch phase then moved by about a tenth of a
cycle per mark and repeated every ten marks at -16.6 ppm, and near that ratio the error
reached 0.63 ns (``make test-time_local-sweep``). We also ran the local time testbench
with a pseudo-random choice between 97 and 98 cycles for each mark. One core cycle more
moves the catch phase by 0.43 of an XGMII cycle, so the random order turned the sweep into
noise that the 20-mark sum does not cancel, and the error was far beyond the target at
every offset. A fixed period whose short cycles are long enough keeps the sweep.

Loop
----

At every comparison the error ``e`` (mark plus delay, less the local time) is computed
over two register stages, across a second boundary when the two are in neighbouring
seconds. A single error is dominated by the catch phase, so the loop acts on the sum of
the last 20 errors, about one sweep of the phase, which cancels most of it. Each error
enters a 20-entry shift register in units of 2^-12 ns plus the phase corrections made
before its mark. The sum as seen now is the running sum of the entries less 20 times the
corrections made since the reload, so no stored entry is ever rewritten (24 bits, modulo
2^12 ns).

Once the shift register is full, each mark gives one estimate ``s`` (the sum seen now).
Then:

- ``3/4 x s >> PHASE_SHIFT`` is added once to the next increment (phase correction);
- ``3/4 x s >> RATE_SHIFT``, with ``s`` limited to +-8 ns (0.4 ns a mark), is added to
  the loop's own increment (rate correction), from stage 1 on;
- the distance between this mark and the previous one, less its nominal 191.667 ns, is
  scaled by 2^-5 + 2^-9 + 2^-12 (about 6.4 / 191.7) and kept as a feed of the core rate,
  so that a change of the core increment reaches the local increment within two marks.
  A distance more than 0.125 ns from nominal is a step and leaves the feed as it was.

Every gain is a pair of arithmetic shifts and a subtraction (x >> n less x >> (n + 2)),
and the time adder has two inputs: the phase correction rides on the increment of one
cycle. After a reload the gains step down through four stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Estimates
     - ``PHASE_SHIFT``
     - ``RATE_SHIFT``
   * - 0
     - 16
     - 5
     - none
   * - 1
     - 16
     - 6
     - 15
   * - 2
     - 24
     - 7
     - 17
   * - 3
     - from then on
     - 8
     - 19

Stage 0 corrects only the phase, because the phase error that a reload leaves (up to
3.2 ns) is no rate error. In the testbench, a rate that learnt in stage 0, or from a sum
without the limit, wound up past the clock offset, and the loop then locked later than
40 us in several runs.

The sum over 20 marks cancels the catch phase exactly only when 20 marks move it by a
whole number of cycles. At nominal clocks 20 marks move it by 1.04 cycles, and with the
clocks 200 ppm apart by 0.92 to 1.16 cycles. This leaves a ripple in the estimate of up to
about 0.25 ns, with a period of about 19 marks. The low gains of the last stage keep most
of it out of the time, and lock looks at a smoothed estimate (below).

Lock and capture
~~~~~~~~~~~~~~~~

We chose these constants:

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - Capture limit
     - 8 ns, or a mark in another second than the local time and its neighbours
   * - Estimated error
     - the mean of the 20 errors in the shift register, as seen now
   * - Lock estimate
     - the estimated error smoothed over about eight marks (``LOCK_SHIFT``)
   * - Lock window
     - 0.15 ns on the lock estimate
   * - Lock count
     - 16 estimates in a row in the last stage with the lock estimate in the window

A comparison beyond the capture limit reloads the local time with the mark plus the mark
path and three XGMII cycles (34.3555 ns), clears the lock, the shift register and the
corrections, and restarts the gain stages. It keeps the learnt increment. A step of the
core time and a core reset are seen this way at the next mark. The domain's own reset
clears the time, the increment (back to 6.4 ns), the feed and the lock. The first lock
therefore comes no sooner than about 92 marks (17.6 us) after a reload.

The lock estimate adds 1/8 of the difference between each new estimate and itself, and
every phase correction is taken off it at once, as it is from the sum. We smooth it
because the ripple of a single estimate kept it out of a 0.25 ns window for the lock
count. Without the smoothing, ``make test-time_local-wide`` found no lock within 40 us at
XGMII offsets of -105 ppm and below. The smoothed estimate is steady enough for the
tighter window of 0.15 ns.

Steps
-----

``steps`` passes a synchronizer of its own. A mark is taken at the edge at which a
comparison beyond the capture limit would reload the time, three cycles after its toggle
is seen, and its ``mark_steps`` is kept there. ``stepping`` is high while the synchronized
count differs from the kept one. The count changes three core cycles (8.3 ns) before the
step reaches the core time, but a synchronizer can take up to three XGMII cycles to show
it, so a stamp taken at an edge before ``stepping`` rises can already be wrong. Every
stamp is therefore settled one XGMII cycle after its edge, with ``UNCERTAIN`` set if
``stepping`` is high in either cycle. The first mark after a reset of the domain only arms
the detector and is not taken, and the domain is unlocked until the reload of a later one.

Stamps
------

``kt_time_local_pkg`` gives the stamp arithmetic shared by both MAC Merge units:
``stamp_of`` adds the octet time of the SMD's lane (lane x ``OCTET_TIME_FRAC``) and the
pin constant to the local time, with the rollover into the seconds, and truncates to the
stamp format. The pin constants (``RX_PIN_TIME``, ``TX_PIN_TIME``) are zero at the
register transfer level, because the receive input register and the transmit output
register act at the very edge whose time the local time holds. They are the place for the
pad and clock tree delays once the layout gives them.

Measured
--------

``make test-time_local`` runs one XGMII domain against a C++ model of the core clock: the
clock adds its increment at every core edge, the marks carry ``T(m - 2)`` every 69 edges,
and the PTP time of each XGMII edge is interpolated linearly between core edges. The core
clock is at 360 MHz, the XGMII clock at the stated offset. The error is taken at every
XGMII edge while ``locked`` is high, except from a step or core reset to the reload that it
causes. The lock time is taken from the start, the domain reset, the step or the core reset.

.. list-table::
   :header-rows: 1

   * - Test
     - Conditions
     - Worst error locked
     - Longest lock
   * - nominal
     - both clocks nominal
     - 0.198 ns
     - 17.9 us
   * - fast_100ppm
     - XGMII +100 ppm
     - 0.150 ns
     - 17.9 us
   * - slow_100ppm
     - XGMII -100 ppm
     - 0.317 ns
     - 17.9 us
   * - rate_up
     - XGMII -100 ppm, core increment +100 ppm at 150 us
     - 0.191 ns
     - 17.9 us
   * - rate_down
     - XGMII +100 ppm, core increment -100 ppm at 150 us
     - 0.232 ns
     - 17.9 us
   * - step_second
     - XGMII +50 ppm, step of +1 s 250 ns at 150 us
     - 0.206 ns
     - 17.9 us
   * - step_back
     - XGMII -50 ppm, step of -1,000.5 ns at 150 us
     - 0.195 ns
     - 17.9 us
   * - domain_reset
     - XGMII +100 ppm, reset of the domain at 150 us
     - 0.140 ns
     - 17.9 us
   * - core_reset
     - XGMII -100 ppm, core reset at 150 us
     - 0.332 ns
     - 17.9 us
   * - step_flag
     - XGMII +30 ppm, 80 steps of +2 and -2 ns in turn, 1,201.3 ns apart, from 60 us
     - 0.136 ns
     - 17.9 us

Every test also checks the flag that each XGMII edge's stamp would carry, ``uncertain``
of that edge or ``stepping`` of the next one. It must be set for every edge between a
step reaching the core time and the first mark that carries the step, and clear while
locked more than 16 core cycles from every such window. The steps of ``step_flag`` stay
below 4.4 ns (``doc/time.rst``), so the domain keeps its lock and only ``stepping`` flags
them, over 1,272 edges. Its error is taken up to the first step only.

Every test meets the targets of ``doc/time.rst`` (0.4 ns and 40 us). The stamps built on
this time match the testbenches' own clock models to within 0.21 ns (``make test-rx_mm``,
``make test-tx_mm``, which accept 0.8 ns).

``make test-time_local-sweep`` (outside CI) first runs 200 us at XGMII offsets of -100,
-75, -50, -25, -18.3, 0, 25, 50, 69.6, 75 and 100 ppm against a core clock at exactly
360 MHz, each with five phases of the first XGMII edge. At -18.3 and +69.6 ppm the catch
phase repeats every 19 and every 20 marks. All 55 runs meet both targets, with a worst
error of 0.317 ns and a longest lock of 17.9 us. It then steps the time by 1.5 s at about
120 us with the core clock of the top-level testbench (2,778 ps, 80 ppm slow) and XGMII
offsets of -100, -35, 0, 20, 60 and 100 ppm, five phases each. All 30 runs meet both
targets, with a worst error of 0.315 ns, and every domain locks again within 17.7 us of
the step. After the step flag was added, the sweep was run again with its check, and all
85 runs pass, with 15 to 25 edges flagged for the step in each step run.

``make test-time_local-wide`` (outside CI) covers the range of two clocks that are each
within 100 ppm of nominal. It steps the time as above with the core clock at 360 MHz and
the XGMII clock from -200 to +200 ppm in steps of 5 ppm, five phases each. 404 of the 405
runs meet both targets, with a worst error of 0.391 ns and a longest lock of 24.6 us. The
known failure is at -115 ppm and the phase of 4.70 ns, next to the 18-mark cycle, where
the error reaches 0.417 ns 2.5 us after the first lock. The gains were chosen on a
scratch model of the loop for the 97-cycle period and kept, and the margin on the error
is small near the cycles of 18 and 19 marks.

Limits
------

- Between a step (or core reset) and the next mark that a domain sees, up to one mark
  period and four XGMII cycles, the domain stays locked on the old time, so a stamp taken
  then carries the old time without ``UNCERTAIN``.
- At the ratios where the catch phase repeats every 18, 19 or 20 marks (-116, -18.3 and
  +69.6 ppm against a core clock at 360 MHz), no average resolves the phase better than
  0.32 to 0.36 ns, and the error can stay up to 0.18 ns off before any ripple. The worst
  errors of the sweeps are found near these ratios.
- The clock offsets above are those of the XGMII clock against a core clock at exactly
  360 MHz. An offset of the core clock moves the catch phase in the same way.
- A real first flop can go metastable and catch a toggle one edge late. That widens ``U``
  by the resolution time, which the mean delay does not include.
