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
seconds. Then:

- ``e >> PHASE_SHIFT`` is added once to the next increment (phase correction);
- ``e >> RATE_SHIFT`` is added to the loop's own increment (rate correction);
- the distance between this mark and the previous one, less its nominal 269.444 ns, is
  scaled by 2^-6 + 2^-7 + 2^-12 (about 6.4 / 269.4) and kept as a feed of the core rate,
  so that a change of the core increment reaches the local increment within two marks.
  A distance more than 0.125 ns from nominal is a step and leaves the feed as it was.

Every correction is an arithmetic shift or an add, and the time adder has two inputs: the
phase correction rides on the increment of one cycle. After a reload the gains step down
through four stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Marks
     - ``PHASE_SHIFT``
     - ``RATE_SHIFT``
   * - 0
     - 16
     - 2
     - 11
   * - 1
     - 16
     - 3
     - 13
   * - 2
     - 32
     - 4
     - 15
   * - 3
     - from then on
     - 5
     - 17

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
     - ``e`` averaged with a weight of 2^-5 per mark
   * - Lock window
     - 0.5 ns on the estimated error
   * - Lock count
     - 31 marks in a row in the last stage with the estimate in the window

A comparison beyond the capture limit reloads the local time with the mark plus the mark
path and three XGMII cycles (34.3555 ns), clears the lock and the average, and restarts the
gain stages. It keeps the learnt increment. A step of the core time and a core reset are
seen this way at the next mark. The domain's own reset clears the time, the increment
(back to 6.4 ns), the feed and the lock.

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
     - 0.372 ns
     - 26.2 us
   * - fast_100ppm
     - XGMII +100 ppm
     - 0.400 ns
     - 58.5 us
   * - slow_100ppm
     - XGMII -100 ppm
     - 0.334 ns
     - 53.9 us
   * - rate_up
     - XGMII -100 ppm, core increment +100 ppm at 150 us
     - 0.231 ns
     - 65.5 us
   * - rate_down
     - XGMII +100 ppm, core increment -100 ppm at 150 us
     - 0.261 ns
     - 26.2 us
   * - step_second
     - XGMII +50 ppm, step of +1 s 250 ns at 150 us
     - 0.288 ns
     - 61.3 us
   * - step_back
     - XGMII -50 ppm, step of -1,000.5 ns at 150 us
     - 0.668 ns
     - 58.0 us
   * - domain_reset
     - XGMII +100 ppm, reset of the domain at 150 us
     - 0.322 ns
     - 60.2 us
   * - core_reset
     - XGMII -100 ppm, core reset at 150 us
     - 0.268 ns
     - 61.9 us

The targets of ``doc/time.rst`` are 0.4 ns and 40 us. Two tests meet both. Seven miss the
lock time, and ``step_back`` also misses the error, so they are listed as known failures of
the target. The error of one comparison is a sawtooth of +-3.2 ns that repeats about every
ten marks, so the estimate that decides lock needs several sweeps, and the last stage's
gains leave about 0.3 ns of ripple.

Limits
------

- Between a step (or core reset) and the next mark that a domain sees, up to one mark
  period and four XGMII cycles, the domain stays locked on the old time, so a stamp taken
  then carries the old time without ``UNCERTAIN``.
- When the XGMII clock is about 16.6 ppm slow against the core clock, the catch phase
  moves by exactly a tenth of a cycle per mark and repeats every ten marks, so the average
  resolves the phase only to 0.64 ns. This ratio was not simulated.
- A real first flop can go metastable and catch a toggle one edge late. That widens ``U``
  by the resolution time, which the mean delay does not include.
