Buffer manager testbench
========================

The testbench in ``dv/tb/bm`` runs ``kt_bm`` together with ``kt_egress_sched``, connected by
``kt_sched_if``, and checks them against a reference model of its own. The model and the
tests are written from the buffer manager notes, the egress scheduler note, the unit
interfaces of the architecture note and the register windows of the interface
specification. They do not depend on the RTL bodies. The only design names they use are
the ports of the two units, the append ports of ``kt_bm_egress``, which a cover monitor is
bound to, and the path of one assertion of ``kt_bm_writer_chk``, which one test switches
off.

The bench is a SystemVerilog top (``kt_bm_tb_top``) built with ``--binary --timing`` and
assertions on, with every checker of ``rtl/bm`` and ``rtl/sched`` compiled in. Stimulus
comes from ``$urandom`` on a fixed seed. Each test runs in its own process, so an
assertion that stops one test leaves the others running.

Stimulus
--------

The testbench plays the receive MAC Merge, the classifier, the transmit side and the host:

* A driver per context sends each frame as words on its ``kt_frame_if``, at most one a
  cycle, with ``sof``, ``eof``, a byte count and the status on the last word. In line-rate
  mode a context sends one word per 6.4 ns and leaves 24 octet times (FCS, IPG and
  preamble) between frames, which is one word every 2.3 core cycles. Otherwise words come
  with a chance of idle cycles, as they do while an express frame passes between two
  fragments.
* The decision driver gives every started frame one decision on the shared bus, in order
  per context, a chosen number of cycles after its start, with the sequence tag counted
  modulo 16 per context. A decision can come before or after the frame's end, and after
  later frames of the context have started. ``verdict_due`` is set only for frames a test
  marks as stream frames, so the tests of release 2 run without it.
* The verdict source plays the classifier's end of a stream frame. It answers every end
  event of a flagged frame with a verdict that passes or drops it, as the test chose, at
  the latest a chosen number of cycles after the event. With one verdict per cycle,
  earliest deadline first and in end order per context, each verdict is given as late as
  the ones behind it allow. A verdict after its deadline is an error, and the latest delay
  seen is printed.
* A sink per stream holds at most ``TX_CELL_CREDITS`` cells and returns one ``credit``
  per cell and one ``done`` per started frame. It can take cells at random, at line rate
  (a cell of n octets leaves after n octet times, 24 more after a frame's last cell) or not
  at all, which holds the credits. Only cells of a started frame leave. A test can make a
  line-rate sink fail when the wire has sent a cell of a started frame and the frame's next
  cell is not held one cycle later, which is an underrun on the wire.
* A test can also hold a sink's start, so that its frame stays tentative with up to
  ``TX_CELL_CREDITS`` cells fetched.
* The sink decides on each frame as the transmit MAC Merge does. Once the frame's first two
  cells (or all of a shorter frame) are held and no cell of an earlier frame is left, it
  waits a random number of cycles (up to 6 by default) and gives ``start``, or ``refuse``
  for a set share of frames. With refusals on, it also refuses 5% of frames while only
  their first cell is held. A frame is refused at most three times per port. After a
  refusal it drops every cell up to the abort beat that answers it, gives no ``done`` and
  expects the frame again. An abort beat in the cycle of the refusal pulse is taken as an
  ordinary abort, as the transmit MAC Merge takes it.
* On any other ``abort`` beat the sink drops every cell it holds, returns their credits and
  gives one ``done`` for every started frame among them. A frame not yet started is given
  back and gets no ``done``.
* Registers are read and written through both ``kt_reg_if`` buses, and ``apply`` is
  pulsed on both for ``CFG_APPLY``. ``port_up`` is driven per test.

The payload of frame ``i`` carries ``i`` in its first four octets and a pattern of ``i``
and the octet offset after that, so every cell can be checked against the frame it
belongs to.

Model
-----

The model keeps one record per offered frame: context, length, status, decision, the
cycles of its start, end and decision, and what the sinks saw of it. When both the end and
the decision are known it predicts the outcome:

* A destination is admitted if its port is up at the decision and the model's occupancy
  of the port, and of the port and class, is below the threshold. The model charges the
  cells of every admitted copy at the decision and releases each cell as its sink
  receives it, or at the start for cells that came before it. Tests that set a threshold between zero and ``NUM_CELLS`` space their
  frames so that the lag of the occupancy counts never matters.
* A frame with a bad status or a missing end is dropped as a receive error. If its
  decision came clearly before its end and refuses it (empty mask or no admitted
  destination), the decision reason counts instead. Within three cycles either reason is
  accepted, because the specification leaves the internal arrival order open there.
* A good frame with an empty mask is a decision drop, one with no admitted destination an
  admission drop, and every refused destination of a decision that found its frame still
  held adds one to ``ADMIT_DROP`` of that destination and class.
* A frame of more than 24 cells is a truncation drop.
* A frame that a test expects to be refused at its start (reserve, pending full) is
  dropped under that reason and reaches no port.
* A frame sent without its end word ends, for the model, at the next start on its
  context, which is where the writer sees the error.
* A drop verdict turns a frame that the model would deliver into a verdict drop (reason 7).
  A verdict of a frame already dropped changes nothing.

Frames whose outcome depends on timing (storms, a full buffer) are marked loose. They are
checked only for content, order and accounting: a loose frame that reached no sink must
be counted once in ``DROP`` of its ingress port.

Every end event is matched to the oldest start of its context without one. Its tag must
be the start's, its length the octets sent (at most 2,047), good set exactly for a frame
that ended with ``RX_GOOD``, and stored, for a frame that ended good and is not loose, set
exactly when the model admitted a destination. A refused frame must not be stored. The
event must come in the cycle after the later of the frame's last word (or the next start)
and the application of its decision, which is two cycles after the bench drove the word and
four after it gave the decision. A start left without an event keeps the drivers from
going idle, which fails the test.

Every cell that reaches a sink is checked for its frame's length, source port, class,
reason and every octet, and for credit use and ``first`` and ``last`` framing. A frame must
reach only destinations of its mask (only the admitted ones when it is not loose), each at
most once apart from refused copies sent again, on the stream of its queue's marking. Order
is checked two ways:

* per context, port and class, frames leave in the order they started;
* per ingress port, port and class, no frame leaves after one that completed more than 12
  cycles later, where completion is the later of the end and the decision. This is the
  ordering rule of the buffer manager note, allowing for write and admission latency.

At the end of every test the bench waits until all drivers are idle and every expected
copy has left, then reads the registers. ``FREE_CELLS`` must equal ``NUM_CELLS``,
``FREE_DESC`` must equal ``NUM_DESC``, ``RESERVED_DESC`` and every ``PORT_CELLS`` and
``CLASS_CELLS`` must be zero and no queue may show ``NONEMPTY``. Every ``DROP`` counter
must lie between the drops that could only have that reason and those that could, their
sum must match the model's losses for each port, reason 6 must match the frames drained
from their first cell, and ``ADMIT_DROP`` must match where the model knows it exactly.

Tests
-----

``make test-bm`` builds four configurations and runs these tests on seed 1. Together they
take about a minute on eight cores, builds included.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Stimulus and checks
   * - ``random``
     - 6 ports, 16,384 and 4,096 cells, 2 ports, 12,288 cells
     - 150 frames per context, 60 to 1,518 octets, unicast, multicast, CPU port, empty masks
       and 6% receive errors (some cut short with an empty last word), random marking,
       decisions early and late, sinks at random rates. Exact outcome of every frame.
   * - ``drop_reasons``
     - 6 ports, 4,096 cells
     - Each drop reason with an exact count: reserve set above the buffer, pending full
       from decisions held back for 3,000 cycles (ten starts on one context, the ninth
       and tenth refused), pending full behind a held slot (a stream frame whose verdict
       comes 400 cycles after its end, so the eighth short frame after it finds the slot
       next in turn busy), a 25th cell, an empty mask, receive
       errors with the decision before and after the end, port and class thresholds of
       zero with unicast and multicast, a destination down at admission, and a drain of
       three queued frames on a stalled port (one aborted at the sink, two counted as
       reason 6).
   * - ``start_inside_frame``
     - 6 ports, 4,096 cells
     - 18 frames of 16, 160 and 1,000 octets on context 6 without their end, each followed
       10 cycles later by a new start, with the decision 2, 40 or 400 cycles after the
       start and an admitted or empty mask. The open frame counts as a receive error, or
       as a decision drop when an empty mask came first, the next frame is delivered with
       its own decision, and the buffer is empty after every round. The assertion
       ``a_start_outside_frame`` of the writer of context 6 is switched off with
       ``$assertoff`` on its path for this test only.
   * - ``start_inside_frame_flagged``
     - 6 ports, 4,096 cells
     - The same input once, with every assertion on. The run must stop on
       ``a_start_outside_frame`` of the writer of context 6 and on nothing else. The make
       rule checks this, and a run that reaches its end fails.
   * - ``pending_fifo_full``
     - 8 ports, 4,096 cells
     - 60-octet express broadcast at line rate from ports 1 to 7 keeps the enqueue engine
       busy while the pMAC context of port 0 sends 30 frames at line rate. Some of these
       must be refused as pending full, port 0 may count no other reason but admission,
       and accounting and the empty buffer are checked at the end.
   * - ``truncation_reserve``
     - 6 ports, 4,096 cells
     - Reserve set to zero and every sink stalled while 1,518-octet frames arrive at line
       rate, so frames are truncated. Accounting, at least one truncation, and a full
       buffer again afterwards.
   * - ``thresholds``
     - 6 ports, 4,096 cells
     - A port threshold of 20 cells and a class threshold of 8 cells on a stalled port,
       with frames far enough apart that the occupancy lag does not matter. Admission,
       ``ADMIT_DROP``, ``PORT_CELLS`` and ``CLASS_CELLS`` must follow the model, which
       charges a frame's cells at admission and releases each cell read at the sink.
   * - ``same_cycle``
     - 6 ports, 4,096 cells
     - 400 rounds of frames from up to four contexts into one queue at random offsets
       behind a lead frame, so that appends meet dequeues of a queue holding one and two
       frames (DR-1). Both cover points must be hit.
   * - ``short_and_refused``
     - 6 ports, 4,096 cells
     - Frames of 10 and 16 octets that end with an error before their header, with a late
       drop decision, and a frame refused at its start for the reserve while two earlier
       frames wait for late decisions. Every later frame must carry its own destination and
       class (DR-2).
   * - ``error_storm``
     - 6 ports, 16,384 cells
     - 1,518-octet frames with a bad FCS at line rate on every express context and the CPU
       context, then good frames on every context (DR-9).
   * - ``broadcast_storm``
     - 6 ports, 16,384 cells
     - 64-octet broadcast at line rate on every pMAC context with class 0 preemptable and
       its class threshold at ``NUM_CELLS / 64``, and sparse 128-octet class-7 express
       frames. Nothing lost uncounted, some frames refused, every express frame delivered
       within 200 cycles of its end (DR-10).
   * - ``line_rate_69``
     - 8 ports, 4,096 cells
     - 69-octet frames at line rate from every port to the next, sinks at line rate. No
       loss, and at most three frames per port outstanding when the last one ends (DR-11).
   * - ``multicast_link_down``
     - 6 ports, 16,384 cells
     - Two multicast frames to ports 1, 3 and 5 with ports 1 and 3 stalled, port 5 stalled
       or at line rate, then port 5 down. Ports 1 and 3 get both frames intact, port 5
       gets one abort beat per stream and the stalled copy is cut, a frame sent while it
       is down is refused for it, and the next frame after link return is intact (DR-6).
   * - ``marking_change``
     - 6 ports, 4,096 cells
     - 40 ``QUEUE_MODE`` changes with ``CFG_APPLY`` under traffic from four contexts in
       four classes, order per queue checked (DR-4).
   * - ``pmac_express_order``
     - 6 ports, 16,384 cells
     - A pMAC frame that completes at least 15 cycles before an express frame of the same
       class and ingress port, both to one queue, while express broadcast from four other
       ports keeps the enqueue engine busy. The pMAC frame must leave first.
   * - ``priority_hold``
     - 6 ports, 4,096 cells
     - Three frames of each class queued to a stalled port with even classes preemptable,
       then released. On each stream, after the frames taken before the others were
       queued, classes must not rise. ``MM_CTL`` sets ``hold`` of its port only, one
       cycle after the write, and frames still flow while HOLD is set.
   * - ``reset``
     - 6 ports, 16,384 cells, 2 ports, 12,288 cells
     - Core reset in mid-traffic, a read of both register windows in the first cycle after
       reset, a frame start in the first cycle ``init_done`` is seen, then random traffic
       with exact outcomes and counters from zero.
   * - ``refuse_random``
     - 6 ports, 4,096 cells, 2 ports, 12,288 cells
     - 60 frames per context as in ``random`` with 40% multicast, sinks refusing 25% of
       frames after up to 12 cycles. Exact outcome of every frame, every refused copy
       delivered in the end, and at least one refusal with every cell held, one of a
       multicast frame, one with cells still in flight and one frame sent again. Each
       ``TX_REFUSE`` counter must equal the refusals that its sinks gave, and offsets past
       the counters must answer SLVERR.
   * - ``refuse_link_down``
     - 6 ports, 4,096 cells
     - Eight rounds of random frames with 30% refused, each with one port taken down
       while frames are in flight and brought back once its queues are empty. Copies for
       the down port that its sink did not start are counted as drained (reason 6), cut
       copies as aborted, and all others are delivered. ``TX_REFUSE`` is checked as in
       ``refuse_random``.
   * - ``refuse_line_rate``
     - 6 ports, 4,096 cells
     - 150 frames per port of 60 to 68, 193 to 254 and 600 to 1,518 octets, each port on
       one context at line rate to the next port, whose sinks take cells at line rate and
       refuse half the frames (a frame at most three times). Exact outcome of every frame,
       no truncation, and ``TX_REFUSE`` as in ``refuse_random``. Seed 1 gives 1,074
       refusals for 900 frames.
   * - ``start_loop``
     - 6 ports, 4,096 cells
     - 40 frames of 64 octets, then 40 of 128 octets, backlogged in one queue of port 1
       and released to a line-rate sink that starts each frame at once. The cycles from
       one frame's ``start`` to the next frame's first two cells (its only cell for 64
       octets) must stay below 24. Seed 1 gives 12 and 17 cycles.
   * - ``start_aligned``
     - 6 ports, 4,096 cells, 8 ports, 4,096 cells
     - 30 frames of 64 octets backlogged on every stream, ingress at line rate, and sinks
       at line rate that start only when every stream holds a frame ready, so all streams
       start, and pop, in the same cycle. The loop as in ``start_loop`` must stay below 24
       cycles on every port stream. The CPU stream's loop is printed. Seed 1 gives 23
       cycles at six ports (CPU 24) and 27 at eight ports (CPU 28), a known failure.
   * - ``start_aligned_ports``
     - 6 ports, 4,096 cells, 8 ports, 4,096 cells
     - The same with one stream per port (eMAC on even ports, pMAC on odd ones) and the
       CPU stream, the most that the transmit MAC Merge units can start at once. Seed 1
       gives 17 cycles at six ports (CPU 18) and 19 at eight (CPU 20).
   * - ``urgent_multicast``
     - 6 ports, 4,096 cells, 8 ports, 4,096 cells
     - Three multicast pMAC frames of 600 to 728 octets for port 2 and the CPU, the first
       fetched four cells deep while its sink holds the start. Every other port gets two
       express frames and one pMAC frame of 1,500 octets per multicast frame and then goes
       down, so that its streams drain and the express ones request a read in every cycle.
       The multicast frames then start on a line-rate sink that fails if it runs dry inside
       a frame. Every multicast frame is delivered and every frame for a down port drained.

   * - ``end_events``
     - 6 ports, 4,096 cells
     - Five frames on every context at line rate: good, a stream frame decided 80 cycles
       after its start, a receive error, a stream frame with an error and a drop verdict,
       an empty mask. Then a 25th cell, a frame of 2,100 octets, starts refused at the
       reserve with pass and drop verdicts, and a stream frame refused at admission. Every
       event is checked as above and ``DROP[d][7]`` stays zero.
   * - ``verdict_hold``
     - 6 ports, 4,096 cells
     - 20 frames per context at line rate, half of them stream frames with verdicts 40 to
       190 cycles after the end event and a quarter of those drops. No stream frame
       reaches a sink before its verdict, no frame of a context reaches one before the
       verdict of an earlier stored stream frame of that context, and ``DROP[d][7]`` is
       exact.
   * - ``verdict_drop``
     - 6 ports, 4,096 cells
     - 25 stream frames per context at line rate, 40% multicast, random lengths, decisions
       before and after the end, verdicts 1 to 80 cycles after the end event, half of them
       drops. The buffer is empty at the end, so every drop freed exactly its cells,
       charges and reservations, and ``DROP[d][7]`` is exact.
   * - ``verdict_refused``
     - 6 ports, 4,096 cells
     - Stream frames refused at the reserve on four contexts, each given a pass or drop
       verdict, then stored stream frames on the same contexts. On one context, stream
       frames with a receive error (decision before and after the end), a 25th cell and a
       zero port threshold, each once with a drop and once with a pass verdict, each
       followed by a stored stream frame. Every verdict of a dropped frame is consumed
       without effect, and every later frame gets its own verdict.
   * - ``verdict_early``
     - 6 ports, 4,096 cells
     - 20 rounds of stream frames of one length (200 to 1,000 octets) started together on
       every context at line rate, verdicts within 13 cycles of the end events, half of
       them drops. The last cells of a round wait for the write arbiter, so the last frames
       get their verdicts before they are complete. Outcomes and ``DROP[d][7]`` are exact
       and the buffer is empty at the end.
   * - ``rv3_2``
     - 8 ports, 4,096 cells
     - RV3-2: 200 stream frames of 64 octets per port on the express contexts at line
       rate, every port to the next, ends aligned across ports, sinks at line rate.
       Decisions 80 cycles after the start and every verdict 54 cycles after its end event
       (the latest delay seen must be 54), a quarter of them drops. No refusal, no
       truncation, the buffer empty at the end and ``DROP[d][7]`` exact.
   * - ``verdict_reset``
     - 6 ports, 4,096 cells
     - Core reset while at least eight stream frames wait for verdicts. A stream frame
       starts in the first cycle after the reset and is refused (the free lists are not
       ready), with a verdict, and another starts in the first cycle ``init_done`` is seen.
       Then 10 stream frames per context with pass and drop verdicts, exact outcomes and
       counters from zero.

``make test-bm-soak`` runs a random test of 5,000 frames per context at full size. It is
not part of ``test`` and takes about three minutes. ``BM_SEED`` selects another seed for any
run.

Cover points
------------

The monitor bound to ``kt_bm_egress`` counts appends per queue depth and the cycles in
which an append and a dequeue of one queue meet. The counts are printed at the end of
each test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where it is hit
   * - Append to an empty queue
     - every test
   * - Append and dequeue of one queue in one cycle, queue holding one frame
     - ``same_cycle`` (62 times on seed 1)
   * - Same, queue holding two frames
     - ``same_cycle`` (3 times on seed 1)
   * - Frame refused at its start for the reserve, for pending full, truncated, refused at
       admission, dropped by decision, receive error, drained
     - ``drop_reasons``, ``short_and_refused``, ``truncation_reserve``,
       ``broadcast_storm``, ``pending_fifo_full``
   * - Abort beat at a sink, cut frame completed links-only
     - ``drop_reasons``, ``multicast_link_down``
   * - Refusal with every cell held, of a multicast frame, with cells in flight, frame
       sent again
     - ``refuse_random`` (counts printed at the end)
   * - Tentative frame given back at a link drop
     - ``refuse_link_down`` (1 on seed 1)

Failing cases
-------------

``start_aligned`` at eight ports fails (``BM_KNOWN_FAIL`` in ``dv/tb/bm/test.mk``). With 17
streams starting in one cycle the last port stream's loop is 27 cycles, because pops,
picks and cell reads each go one per cycle. This needs both streams of a port to start in
one cycle, which the transmit MAC Merge never does, and ``start_aligned_ports`` meets the
budget at eight ports.

Limits
------

* Thresholds between zero and ``NUM_CELLS`` are checked only with widely spaced frames,
  because the occupancy counts lag the cell writes by up to four cycles.
* ``ADMIT_DROP`` is checked exactly only where no storm or truncation makes it depend on
  timing.
* HOLD is checked as a level on ``kt_mm_if`` and as its register. Its effect on the
  transmit MAC Merge belongs to that unit's bench.
* Express and pMAC frames of one port are sent by independent context drivers, so in the
  storms a port can carry slightly more than one wire's worth of words.
* Whether a verdict meets its frame before or after the frame entered the pending FIFO is
  not visible outside the unit. ``verdict_early`` is built so that it comes before, and the
  other stream tests give it after.
* The bench gives a verdict only for a flagged decision and in order, so the unit's
  handling of a verdict nobody owes is checked only by its assertions.
* Verdict edit fields are driven as ``EDIT_NONE``, because the unit does not take them yet.
* The end-event timing check assumes one event per cycle and context. A frame cut by the
  start of a one-word frame, where two records close at once, is not offered.
* Of the start conditions, the staging-cell check is not provoked on its own, and the
  pending FIFO check of ``pending_fifo_full`` cannot be told apart from the slot check
  from outside the unit, because both count under reason 2.
* Verilator itself ignores the path given to ``$assertoff``, so in its coverage build
  ``start_inside_frame`` runs with every assertion off. The simulator of ``test-bm``
  honours the path.
* The bench also builds with Verilator itself for line and branch coverage, but that build
  takes about 17 minutes per configuration, so it is not part of ``test-bm``.
* A sink's ``start`` in the cycle the abort beat of a link drop reaches it is left to
  chance, and no test counts it.
* In ``start_aligned`` every start waits for the slowest stream, so each loop is measured
  from that common start.
* ``refuse_link_down`` spaces its frames as in ``random``. With frames sent back to back
  on every context, more than a port's wire carries, seed 1 loses the same 15 copies with
  refusals on and off, so that loss does not come from the fetches that refusals repeat.
  Refusals at line rate are tested in ``refuse_line_rate``.
