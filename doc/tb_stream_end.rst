Stream end pipeline testbench
=============================

The testbench in ``dv/tb/stream_end`` runs ``kt_classifier_stream_end`` alone and checks
its verdicts, counters, latches and bucket levels against a reference model. The model
was written from the streams note (End pipeline, Meter, Counters, Host operations), not
from the RTL. It handles one entry at a time in the order of the end arbiter, which is
the order that the note defines for the results.

The bench is a SystemVerilog top (``kt_stream_end_tb``) built by the simulator with
``--binary --timing`` and assertions on, with both bound checkers of the end pipeline
compiled in. It is built at 8 ports (17 contexts) and at 64 and 1,024 streams. Each test
runs in its own process.

.. list-table::
   :header-rows: 1

   * - File in ``dv/tb/stream_end``
     - Contents
   * - ``kt_stream_end_model_pkg.sv``
     - model: configuration words, latches, buckets, update time and counters per stream
   * - ``kt_stream_end_tb.sv``
     - the unit, record and end-event drivers, monitor, host command agent
   * - ``kt_stream_end_tb_tests.svh``
     - the tests
   * - ``kt_stream_end_lint.sv``, ``kt_stream_end_lint.vlt``
     - wrapper that flattens the interfaces, for the lint targets
   * - ``test.mk``
     - builds, ``test-stream_end`` and the lint targets

Stimulus
--------

The bench plays the decision stage and the buffer manager's writers. Tests queue frames
with their context, handle, record bits, length, good and stored bits and the earliest
cycle of their end. The record driver gives one record per cycle in queue order with the
context's frame-start count as its tag. The end driver gives each context's events in the
order of its records, at most one per context and cycle, never in the cycle of the
record. Host commands go through one agent that waits for ``cfg_busy`` to fall, gives
``cfg_valid`` for one cycle and waits for ``cfg_done``.

Model
-----

The monitor samples the unit in the middle of each cycle. It reads a few design names,
for what the note defines but the ports do not show:

- the grant of the end arbiter (``u_records.take``, ``grant_index``, ``op_take``) and the
  command being carried out (``cmd_code``, ``cmd_handle`` and the staged words), to hand
  frames and host operations to the model in E0 order,
- ``meter_time``, extended to 64 bits by counting its wraps. A frame's time is its value
  in the E0 cycle plus 2 (E2). The ``idle`` test also forces it forward,
- the meter state RAM (``u_meter_ram``), read when the unit is idle, to compare the
  bucket levels and ``t0``,
- ``clear_handle``, so that the ``reset`` test can place a frame at the end of the clear.

The model applies the rules of the note bit for bit: elapsed time clamped to 2^31 - 1, the
two products scaled by 2^-14 and saturated at 36 bits, refill with overflow and coupling,
the color tests, the latches, the six counters and the verdict reason. A stream that has
not been reset or metered since reset sees the clamped elapsed time. Host operations act
on the model when their entry is granted, so a ``READ_COUNTERS`` answer is compared with
the model's counters at that point.

Checks
------

- Every verdict matches the next expected one in context, tag, reason, ``drop``,
  ``EDIT_NONE``, ``rtag_seq`` 0 and ``tag_offset``. A verdict that was not expected, and an
  expected one that never comes, are errors.
- Every verdict leaves at most 20 cycles after its E0 and at most ``20 + 2 x 17`` = 54
  cycles after its end event.
- Counter reads, ``READ`` results and bucket levels equal the model's.
- The count of ``latch_set`` pulses equals the model's count of latches set.
- The bound checkers run in every test (see below).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``colors``
     - DR-13: ``CIR`` and ``EIR`` 0, ``CBS`` and ``EBS`` of one frame, ``METER_RESET``, then
       two frames (two ports, or the two contexts of one port) and three frames ending 0
       to 12 cycles apart. The verdicts are green, yellow, red in order whatever the gap.
   * - ``rates``
     - DR-13 with rates: three streams with random rates and bursts, 1 to 4 frames from
       different contexts ending in the same or nearby cycles, 300 bursts. Every color
       must occur.
   * - ``color_aware``
     - DEI frames entering yellow, drop on yellow, coupling on and off, then random
       color-aware and coupled meters
   * - ``mark_red``
     - a red frame sets the red latch, every frame stays red with tokens back, ``CLEAR``
       brings green back
   * - ``sdu``
     - ``MAX_SDU`` with and without ``BLOCK``, the block latch and its clear, an oversize
       frame and a normal one ending 0 to 7 cycles apart
   * - ``bad_frames``
     - RV3-5: a bad frame at a closed gate with ``CLOSE_INVALID`` and an oversize bad frame
       with ``BLOCK`` set no latch and move no counter, the next good frame passes, a good
       frame at the closed gate sets the gate latch, seen at the header port
   * - ``not_stored``
     - RV3-3: copy A not stored (refused, truncated, not admitted) ends one cycle before
       copy B, A gets ``VERDICT_NOT_KEPT`` and takes no tokens, B passes
   * - ``read_clear``
     - ``READ_CLEAR_COUNTERS`` every 5 to 45 cycles under traffic from 8 contexts, the sum
       of the snapshots equals the good frames sent and the counter identity holds
   * - ``idle``
     - ``METER_TIME`` moved forward by the bench within a half-period: exact elapsed time
       across the half-period and across the wrap, a stream idle for two half-periods and
       one idle for a bit more than 2^31 cycles in the next half-period, a stream never
       metered
   * - ``latency``
     - 17 contexts ending in one cycle, 20 rounds, on one stream and on two
   * - ``reset``
     - core reset with 17 frames between record and verdict, outputs quiet in reset,
       ``cfg_busy`` while the words are cleared, then a frame recorded in the last cycles
       of the clear whose end event comes in the first cycle after it
   * - ``mixed``
     - 17 contexts ending 60 rounds of frames of two streams within 0 to 10 cycles, so that
       every distance between frames of a stream occurs, with bad, unstored, gate-dropped,
       oversize, DEI and unflagged frames, while counter reads, reads with clear, latch
       clears, ``METER_RESET`` and ``READ`` of the same streams run at random. Every
       verdict reason must occur.
   * - ``slots``
     - three contexts with all eight records in use, stream and other frames mixed, their
       ends in consecutive cycles, 12 rounds
   * - ``commands``
     - ``WRITE`` and ``READ`` of both words at the ends of the handle range, the header
       port, errors for a handle beyond the table and unknown codes, ``READ`` while the
       header port is busy, a command while busy is ignored

``rates``, ``color_aware``, ``read_clear``, ``latency`` and ``mixed`` run on seeds 1 to 3,
the others on seed 1, at both sizes: 48 runs. ``make test-stream_end`` passes all of them, with the
worst verdict 8 cycles after E0 and 25 cycles after its end event (``latency``).

Bound checkers
--------------

``kt_classifier_stream_records_chk`` keeps its own slot use per context. A record may not
be written over a slot in use, a context never holds more than ``RECORD_SLOTS`` records,
every end event carries the expected tag and finds its record, and the arbiter takes only
ended stream records. At most one record or host operation enters the pipeline in a
cycle, which is what keeps verdicts to one a cycle.

``kt_classifier_stream_end_chk`` checks that every verdict belongs to the oldest flagged
record of its context that has ended and leaves 8 cycles after its grant. It keeps a copy
of the state as last written at E7 and checks that E2 (time and latches), E5 (committed
level) and E6 (excess level, red latch, counters) use the youngest entry of the same
handle still in the pipeline, or the copy. It also checks the counter identity for each
frame: ``MATCHED`` moves exactly when one of ``PASSED``, ``GATE_DROPS``, ``SDU_DROPS``,
``RED`` or a dropped ``YELLOW`` does. Removing the E5 forward makes ``colors`` stop on
the E5 assertion, and ignoring the age bits makes ``idle`` fail on the levels.

Lint
----

``lint-verilator-stream_end-s64p2``, ``-s1024p8`` and the ``lint-slang`` pair lint the end
pipeline and its checkers behind the wrapper, at 64 streams and 2 ports and at 1,024
streams and 8 ports. The lint of ``kt_switch`` (``make lint``) covers it inside the
classifier.

Limits
------

- ``kt_frer`` is built and tested on its own (``make test-frer``) but not connected. The
  end pipeline has no ``frer_wait`` input and gives every verdict with ``EDIT_NONE`` and
  ``rtag_seq`` 0, so ``frer_wait``, the FRER edits and the end going to ``kt_frer`` are not
  tested.
- The bench drives the unit directly. The decision stage, the header stage and the
  buffer manager's event timing are tested with the unit in the classifier testbench
  (``doc/tb_classifier.rst``) and at the top (``doc/tb_streams.rst``).
- Meter time jumps stay within a half-period, because the age bits only step on a real
  crossing.
- Timing at 360 MHz is measured alone by ``make pnr-synth-kt_classifier_stream_end`` (8
  ports, 1,024 streams) and in the whole switch by ``make synth``, where the age table and
  the meter miss the core clock on commit b69aca3 (``doc/synthesis.rst``, "Whole switch on
  the tree of the sign-off").
