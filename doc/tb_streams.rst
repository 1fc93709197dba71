Stream path verification
========================

The stream path of release 3 is checked at the top level, in the harness of
``dv/tb/top``, against a C++ reference model in ``dv/model/streams``. The model and the
tests were written from the streams note, the interface specification, the register
windows, the scheduler's gate lists, the classifier and buffer manager notes and the ports
of ``kt_switch``, without reading the RTL of the stream units. Expected values never come
from the design.

Reference model
---------------

``StreamModel`` holds the stream table, the two configuration words, the three latches,
the meter state and the six counters of every handle, the ``STREAM_ID_EN`` setting and a
``GclModel`` of the stream gate list. The gate list timing is that of
``dv/model/sched/kt_gcl_model``, which the model uses as it is.

.. list-table::
   :header-rows: 1

   * - Part
     - What the model does
   * - Hash and placement
     - The database hash of each way over ``{VID, MAC}`` (bit 59 inverted for a source
       key), rotated by the way and folded to the row width. ``INSERT``, ``DELETE``,
       ``LOOKUP`` and ``READ`` give the result, location, row, entry and handle of the
       write engine, ``FULL`` and ``BAD_COMMAND`` included.
   * - Header stage
     - Destination lookup first, then source, each only where its port enables it. The gate
       is closed by ``GATE_MODE``, by a closed line at the decision time or by the gate
       latch, and gives ``RSN_DROP_GATE``. ``IPV`` replaces the class and ``MASK`` is routed
       as a DA hit.
   * - End pipeline
     - Bad frames change nothing. Good frames count, set the gate and block latches, pass
       the SDU check, and stored frames go through the meter bit for bit as the note gives
       it. The verdict is the first of ``NOT_KEPT``, ``BLOCKED``, ``SDU``, ``RED`` and
       ``YELLOW`` that applies.
   * - Host operations
     - ``WRITE``, ``CLEAR``, ``READ_COUNTERS``, ``READ_CLEAR_COUNTERS`` and
       ``METER_RESET``, and the clearing of every table at a core reset.

The switch model (``dv/model/switch``) asks the stream model at each frame end. A stream
frame with a gate drop is counted as a ``RSN_DROP_GATE`` decision. A stored frame with a
drop verdict is taken out of the queues it was expected in and counted against its
ingress port for ``DROP[d][7]``. A passed frame is expected with the class and
destinations of the header stage.

The model sees a frame when its last octet crosses the receive pins. The decision stage
is taken 100 ns after the header was complete at the pins, and a line change within 250 ns
after that instant makes the gate outcome unknown. The meter's time is the end at the
pins plus 30 cycles. The absolute delay is known to 60 cycles only, but it changes by a few
cycles from one frame of a port to the next, so the model allows 10 cycles when the last
update came from a frame and 60 when it came from ``METER_RESET``. A frame whose color
changes inside that window, or whose gate or storage depends on timing, is expected as a
frame that may drop and is counted as unsure. Every test that compares counters fails
when the model found an unsure frame, because the stimulus then sits too close to an edge.

``make test-stream_model`` checks the model without RTL: the database rows and the
stream rows of the notes at 1,024, 256 and 64 streams, placement rules, 2,000 draws of
``NUM_STREAMS`` random keys at every size from 64 to 1,024 (every key placed, at most 3
CAM entries, as the note states), a table filled until ``FULL`` at every size, the meter
against hand-worked values, SDU and block, the gate latch, the red latch and
``METER_RESET``, the header stage with a line of a gate list, and the counter identity
over 20,000 random ends.

Tests
-----

Each test brings the switch up, programs the stream block through the registers and the
model through the same calls, sends frames from the link partners (or the CPU), and
compares every frame that leaves with the model's scoreboard. Counters are read with
``READ_COUNTERS`` and compared with the model's. Every test prints one line that starts
with ``stream``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``stream_identify``
     - A destination key and a source key routed to different ports, enabled in turn on
       one port, on another port and on the CPU port. Destination wins over source. Other
       VIDs and disabled ports flood. A deleted key no longer matches.
   * - ``stream_table``
     - RV3-1. ``NUM_STREAMS`` random keys on 64 handles, each placed where the model places
       it, found by ``LOOKUP`` at once and then by a frame routed to the CPU (a miss would
       flood the ports). Every eighth key is found again by ``LOOKUP`` in the full table.
       Keys that share every candidate row with one key fill its rows and the CAM until
       ``FULL`` with event 3, after which the rows, the CAM and a sample of keys read as the
       model's. ``BAD_COMMAND`` cases. 32 deletes and inserts under 120 frames of another
       stream, none of which is lost.
   * - ``stream_gates``
     - ``GATE_MODE`` closed (1 and 3) and open. A stream gate list of eight 3 us entries,
       entry ``k`` closing line ``k``, then a switchover to a list of four entries that close
       four lines each, with event 3 of the scheduler window. Eight streams each follow one
       line, a frame of every stream goes in every entry, and ``GATE_STATUS`` shows the
       model's lines.
       ``DECISIONS_7`` against the model. The gate latch set by a good frame with
       ``CLOSE_INVALID``, kept with the gate open, cleared by ``CLEAR``, with event 2.
   * - ``stream_rv3_5``
     - RV3-5. A bad FCS at a closed gate with ``CLOSE_INVALID`` and an oversize bad frame
       with ``BLOCK`` set no latch and move no counter. With the gate opened again, the next
       good frame of each stream passes.
   * - ``stream_sdu``
     - ``MAX_SDU`` at, below and above the limit without ``BLOCK``, then the block latch,
       blocked frames and ``CLEAR``. ``DROP[0][7]`` against the model.
   * - ``stream_meter``
     - Bursts against the model: color-blind, color-aware with DEI on every other frame,
       coupling and no coupling with an idle gap, drop on yellow, and ``MARK_RED`` with
       ``CLEAR`` and ``METER_RESET``.
   * - ``stream_dr13``
     - DR-13. With both rates 0 and each burst size one frame, two and three copies ending
       together from different ports give one green, one yellow and red for the rest, with
       and without drop on yellow. Which copy gets which color is left to the end arbiter,
       so the number of frames that leave is checked.
   * - ``stream_mask_ipv``
     - A mask that replicates a stream onto two ports and the CPU, with ``IPV`` set to the
       express class and then without it. The class is checked at the CPU by its metadata
       and at the ports by the express or preemptable framing of each copy.
   * - ``stream_copies``
     - RV3-3. Copy A is not admitted (its only destination has a threshold of 0) and
       copy B is stored, A first. With a committed burst of one frame and no excess
       bucket, B passes green, so A took no tokens.
   * - ``stream_latency``
     - Express latency below 600 ns for twelve 128-octet express frames of a metered
       stream, with preemptable bulk traffic to the same port.
   * - ``stream_counters``
     - ``READ_CLEAR_COUNTERS`` every 700 ns during 160 frames of random length with meter
       drops and SDU drops. The snapshots sum to the model's totals and each one meets
       ``MATCHED = PASSED + GATE_DROPS + SDU_DROPS + RED + YELLOW`` (drop on yellow).
   * - ``stream_core_reset``
     - A core reset during a burst of metered stream frames. The command registers stay
       busy for at least ``NUM_STREAMS`` cycles, then the keys are gone, the words are at
       their defaults, no latch is set, the counters read zero and ``STREAM_ID_EN`` is 0.
       The stream is set up again and its next frames pass, and ``FREE_CELLS`` returns to
       its value before the test.

CI runs every test in the default build (6 ports, 16,384 cells, 1,024 streams), and
``stream_table``, ``stream_rv3_5`` and ``stream_sdu`` also in a build of 2 ports, 4,096 cells
and 64 streams (``p2_c4096``, which also runs the 2-port smoke test). The tests that need
four ports run only in the default build.

Results
-------

The results are those of the ``.ci/run`` on commit 81bb639, seed 1, in which the runs of
the default size are made in the coverage build. The times are user processor seconds of
one run in the simulator build (``TOP_SIM=plain``) on earlier RTL, with up to three runs
sharing the machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Result
     - Time
   * - ``stream_identify``
     - default
     - Pass. 35 frames, 5 matched by destination and 3 by source.
     - 25 s
   * - ``stream_table``
     - default
     - Pass. Every key placed as in the model, none in the CAM, 1,024 frames at the CPU,
       ``FULL`` with event 3 after 20 more keys, 64 commands under traffic with no frame
       lost.
     - 105 s
   * - ``stream_table``
     - 64 streams
     - Pass. ``FULL`` after 21 more keys, and the ``READ`` with ``LOCATION`` 5 answers
       ``BAD_COMMAND``.
     - 10 s
   * - ``stream_gates``
     - default
     - Pass. 160 frames on the lines of two lists, 32 dropped there as in the model,
       ``DECISIONS_7`` 37.
     - 59 s
   * - ``stream_rv3_5``
     - default, 64 streams
     - Pass. No latch after the bad frames.
     - 17 s, 4 s
   * - ``stream_sdu``
     - default, 64 streams
     - Pass. 6 SDU drops, ``DROP[0][7]`` 6.
     - 22 s, 4 s
   * - ``stream_meter``
     - default
     - Pass. Every color as in the model, no frame near an edge.
     - 53 s
   * - ``stream_dr13``
     - default
     - Pass. 2, 2 and 1 copies left in the three rounds.
     - 19 s
   * - ``stream_mask_ipv``
     - default
     - Pass. 24 copies at ports 2 and 3 framed by their class, 12 at the CPU.
     - 22 s
   * - ``stream_copies``
     - default
     - Pass. B green after A was not admitted.
     - 19 s
   * - ``stream_latency``
     - default
     - Pass. Worst 342.5 ns against the target of 600 ns.
     - 29 s
   * - ``stream_counters``
     - default
     - Pass. 75 snapshots with clear, 4 frames near a color edge.
     - 39 s
   * - ``stream_core_reset``
     - default
     - Pass. ``TABLE_STATUS`` is busy for 1,032 cycles and ``CFG_STATUS`` for 1,038 after
       the release, one frame lost in the reset.
     - 39 s

``stream_table`` at 1,024 streams spends most of its time on about 10,000 register
accesses of the inserts and lookups, about 25 ns each, and is above the minute that a CI
run should take. ``smoke``, ``forwarding`` and ``traps`` pass on the same build, with the stream model
in the switch model.

Readings of the note
--------------------

The note's lists of implementation choices for the table and the end pipeline settle
most open cases, and the model follows them: a gate-dropped frame is not checked against
``MAX_SDU``, the red latch has no effect without ``METER_EN``, a stream not updated since
reset sees the clamped elapsed time, and event 2 pulses when a latch goes from clear to
set. Where the note still leaves a case open, the model takes the reading below.

- The meter state written at the clearing of the tables is taken as both buckets at zero.
  Every test gives ``METER_RESET`` before it meters.
- A good frame that is not stored, and passes the gate and the SDU check, counts as
  ``PASSED`` with no color, because it does not reach the meter.
- The oversize frame that sets the block latch gets ``VERDICT_SDU``, and the frames after
  it get ``VERDICT_BLOCKED``.
- While the red latch is set the buckets still refill and ``t0`` moves, but nothing is
  taken.
- ``CLEAR`` names the latches in bits 10:8 in the order gate, block, red, as
  ``CFG_STATUS`` shows them.
- ``DECISIONS_7`` counts every gate drop decision, including those of frames that end
  bad.
- RV3-1 asks for one key beyond the table and the CAM. ``NUM_STREAMS`` random keys fill
  neither, so the test builds keys with the same candidate rows from the kernel of the
  hash over the MAC bits.

Not run
-------

- RV3-2 (eight ports of FRER frames at line rate), the edit fields and every FRER
  function, which wait for the FRER specification's tests.
- RV3-3 with copy A refused at its start or truncated. Only the not-admitted case runs.
- DR-13 with the two contexts of one port, and DR-13 with rates set.
- A stream idle for more than 2^31 cycles, which needs ``METER_TIME`` moved forward.
- The stream gate list's stop on a PTP step.
- A lookup in the cycle of an entry write, and a command written while one is busy.
- The interface assertions of the note's test list, which belong to the checkers of the
  units.
- The stream tests at 128, 256 and 512 streams.
