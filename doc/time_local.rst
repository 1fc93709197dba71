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
   * - ``mark_toggle``, ``mark``
     - in
     - The fields of ``kt_time_if`` from the core domain.
   * - ``local_time``
     - out
     - ``ptp_time_t``, the time of the last edge of ``clk``, from a register.
   * - ``locked``, ``uncertain``
     - out
     - The loop is locked. ``uncertain`` is its inverse and goes into every stamp.

Mark detection
--------------

``mark_toggle`` passes a two-flop ``kt_sync``. A change at its output starts one
comparison. The mark value is read at that moment without a synchronizer: it is a
bundled-data crossing, held 97 core cycles from the edge that flips the toggle, so it is
stable long before the toggle has passed the synchronizer. The first change seen after a
reset of the domain is ignored, because the synchronizer may show an old toggle value.

With the toggle flipped at core edge ``m``, the first XGMII edge after it (``U`` later,
0 to 6.4 ns) catches it in the first flop and the next edge in the second. The time of
that edge is therefore ``T(m) + U + 6.4 ns``, and ``mark`` holds ``T(m - 2)``. The loop
compares the local time of that edge with the mark plus the mark-path delay

::

    MARK_PATH_DELAY = 2 x 2.7777777775 + 6.4 + 3.2 = 15.1555... ns

where 3.2 ns is the mean of ``U``. A single comparison is thus off by up to 3.2 ns. The
core period is 288/125 of the XGMII period, and 97 is prime to 288, so the catch phase
moves by 29/288 of an XGMII cycle from one mark to the next and covers the whole cycle in
about ten marks. The loop averages over many marks and converges on the mean.

Loop
----

At every comparison the error ``e`` (mark plus delay, less the local time) is computed
over two register stages, across a second boundary when the two are in neighbouring
seconds. A single error is dominated by the catch phase, so the loop acts on the sum of
the last 20 errors, two sweeps of the phase, which cancels most of it. Each error enters a
20-entry shift register in units of 2^-12 ns plus the phase corrections made before its
mark. The sum as seen now is the running sum of the entries less 20 times the corrections
made since the reload, so no stored entry is ever rewritten (24 bits, modulo 2^12 ns).

Once the shift register is full, each mark gives one estimate ``s`` (the sum seen now).
Then:

- ``3/4 x s >> PHASE_SHIFT`` is added once to the next increment (phase correction);
- ``3/4 x s >> RATE_SHIFT``, with ``s`` limited to +-8 ns (0.4 ns a mark), is added to
  the loop's own increment (rate correction), from stage 1 on;
- the distance between this mark and the previous one, less its nominal 269.444 ns, is
  scaled by 2^-6 + 2^-7 + 2^-12 (about 6.4 / 269.4) and kept as a feed of the core rate,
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
whole number of cycles. Within 100 ppm of nominal 20 marks move it by 1.93 to 2.10 cycles,
which leaves a slow ripple in the estimate, and the low gains of the last stage keep most
of it out of the time.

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
   * - Lock window
     - 0.25 ns on the estimated error
   * - Lock count
     - 16 estimates in a row in the last stage with the estimated error in the window

A comparison beyond the capture limit reloads the local time with the mark plus the mark
path and three XGMII cycles (34.3555 ns), clears the lock, the shift register and the
corrections, and restarts the gain stages. It keeps the learnt increment. A step of the
core time and a core reset are seen this way at the next mark. The domain's own reset
clears the time, the increment (back to 6.4 ns), the feed and the lock. The first lock
therefore comes no sooner than about 92 marks (24.8 us) after a reload.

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
clock adds its increment at every core edge, the marks carry ``T(m - 2)`` every 97 edges,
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
     - 0.344 ns
     - 25.1 us
   * - fast_100ppm
     - XGMII +100 ppm
     - 0.286 ns
     - 25.1 us
   * - slow_100ppm
     - XGMII -100 ppm
     - 0.147 ns
     - 25.1 us
   * - rate_up
     - XGMII -100 ppm, core increment +100 ppm at 150 us
     - 0.229 ns
     - 25.1 us
   * - rate_down
     - XGMII +100 ppm, core increment -100 ppm at 150 us
     - 0.216 ns
     - 25.1 us
   * - step_second
     - XGMII +50 ppm, step of +1 s 250 ns at 150 us
     - 0.151 ns
     - 25.1 us
   * - step_back
     - XGMII -50 ppm, step of -1,000.5 ns at 150 us
     - 0.276 ns
     - 29.2 us
   * - domain_reset
     - XGMII +100 ppm, reset of the domain at 150 us
     - 0.343 ns
     - 31.6 us
   * - core_reset
     - XGMII -100 ppm, core reset at 150 us
     - 0.152 ns
     - 28.0 us

Every test meets the targets of ``doc/time.rst`` (0.4 ns and 40 us). The stamps built on
this time match the testbenches' own clock models to within 0.23 ns (``make test-rx_mm``,
``make test-tx_mm``, which accept 0.8 ns).

``make test-time_local-sweep`` (outside CI) first runs 200 us at XGMII offsets of -100,
-75, -50, -25, -16.6, 0, 25, 50, 75 and 100 ppm against a core clock at exactly 360 MHz,
each with five phases of the first XGMII edge. All 50 runs meet both targets, with a worst
error of 0.389 ns and a longest lock of 34.3 us. The gains were chosen on a scratch model
of the loop and on these runs, and the margin on the error is small.

It then steps the time by 1.5 s at about 120 us with the core clock of the top-level
testbench (2,778 ps, 80 ppm slow) and XGMII offsets of -100, -35, 0, 20, 60 and 100 ppm,
five phases each. 21 of these 30 runs pass. The nine known failures are:

- XGMII -100 ppm, all five phases: the error reaches 0.455 to 0.629 ns. Against this core
  clock the XGMII clock is about 20 ppm slow, close to the ratio below at which the catch
  phase repeats every ten marks.
- XGMII +100 ppm, four of five phases: lock takes 40.2 to 63.5 us. The two clocks are then
  180 ppm apart, beyond the 100 ppm that the loop was tuned for.

Limits
------

- Between a step (or core reset) and the next mark that a domain sees, up to one mark
  period and four XGMII cycles, the domain stays locked on the old time, so a stamp taken
  then carries the old time without ``UNCERTAIN``.
- When the XGMII clock is about 16.6 ppm slow against the core clock, the catch phase
  moves by exactly a tenth of a cycle per mark and repeats every ten marks, so no average
  resolves the phase better than 0.64 ns, and the error can stay up to 0.32 ns off before
  any ripple. The sweep meets the targets at this exact ratio with its five phases, but
  misses the error target a few ppm away (above). This is a property of a fixed mark
  period: marks whose period varies (97 and 98 core cycles in a pseudo-random order, for
  example) would keep the catch phase from settling into a short cycle.
- The clock offsets above are those of the XGMII clock against a core clock at exactly
  360 MHz. An offset of the core clock moves the catch phase in the same way.
- A real first flop can go metastable and catch a toggle one edge late. That widens ``U``
  by the resolution time, which the mean delay does not include.
