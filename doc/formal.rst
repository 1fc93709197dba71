Formal proofs
=============

We prove with SymbiYosys, at small sizes, the properties that random simulation reaches
least often: the order of queued items, that nothing is lost or duplicated, that a shared
resource is released exactly once, that a frame leaves its queue and frees its cells only
when its sink starts it, and that the classifier gives every frame start exactly one
decision. Each proof is a harness module in its own folder of ``dv/formal`` that
instantiates the unit, drives its inputs from free variables under the unit's input rules,
and states the properties as immediate assertions. They are deferred assertions
(``assert final``), which the proof reads like any immediate assertion and the simulator
checks only on settled values. ``make formal`` runs every task (``formal-<proof>-<task>``)
and every harness simulation (``formal-sim-<proof>``), and writes the logs and
counterexample traces to ``build/formal``.

Data is abstracted by numbering. A harness writes the running number of each word or
descriptor as its data, so a word that is reordered, lost or delivered twice changes the
number seen at the output. The units never look at the data, so one numbering covers every
data pattern. The classifier does look at a few header fields, and its harness builds each
word from free choices of those fields only.

A bounded task (``bmc``) states its depth in clock cycles of the harness, with reset in
step 0. A full proof (``prove``) holds for every reachable state. A task that ends undecided
fails. A ``cover`` task shows that the input rules leave the named cases reachable within
the stated depth.

Simulation of the same properties
---------------------------------

Every proved property also runs in the simulator, in up to three places.

- The harness itself runs in the simulator (``formal-sim-<proof>``), eight seeds of 20,000
  cycles each. A seeded random driver (``kt_fv_<proof>_sim``) keeps the same input rules,
  and stands in for a cut point by forcing the cut signal to random values. The run has
  the harness's immediate assertions and assumptions, a concurrent twin of every immediate
  assertion (compiled under ``KT_FV_SIM``), and the unit's bound checker. It fails on any
  assertion or assumption, and passes only when the driver reaches its last cycle.
- Where a property can be stated on the unit's own ports, the unit's bound checker
  (``*_chk.sv``) states it as concurrent SVA. The unit and top-level tests run these
  checkers in the simulator's Verilator-compatible mode (``make test``).
- The Verilator coverage builds (``make coverage``, outside CI) compile the same checkers,
  for the top level, the classifier and the buffer manager with the scheduler.

The simulation of a harness holds reset for two cycles where the proof holds it for one,
because a concurrent assertion is disabled by the present reset value but samples the
values from before the clock edge. The driver of the scheduler harness also keeps two rules
of the real neighbours that the proof leaves free (a queue reads empty and a stream stops
wanting only after a dequeue of its own), because the bound checker asserts them.

Results
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit and size
     - Kind
     - Depth
     - Result
     - Run time
   * - ``formal-eg_queues-one``
     - descriptor queues with picks, refusals and pops at start, 1 queue, 4 descriptors
     - bounded
     - 22
     - pass
     - 148 s
   * - ``formal-eg_queues-two``
     - descriptor queues with picks, refusals and pops at start, 2 queues, 4 descriptors
     - bounded
     - 14
     - pass
     - 71 s
   * - ``formal-eg_queues-cover``
     - descriptor queues, 2 queues, 4 descriptors
     - cover
     - 20
     - 8 of 8 reached by step 15
     - 53 s
   * - ``formal-eg_refcount-prove``
     - reference counts with count-only and tentative reads, 4 cells, fan-out 1 to 3
     - full proof
     - none
     - pass
     - 10 s
   * - ``formal-eg_refcount-cover``
     - reference counts, 4 cells, fan-out 1 to 3
     - cover
     - 16
     - 4 of 4 reached by step 10
     - 9 s
   * - ``formal-eg_reader-prove``
     - stream reader, 1 stream, 4 cells, frames of 1 to 4 cells, fan-out 1 to 3, link up
     - full proof
     - none
     - pass
     - 125 s
   * - ``formal-eg_reader-link``
     - stream reader, as above, with link drops
     - full proof
     - none
     - pass
     - 106 s
   * - ``formal-eg_reader-cover``
     - stream reader, link up
     - cover
     - 24
     - 8 of 8 reached by step 20
     - 20 s
   * - ``formal-eg_reader-link_cover``
     - stream reader, with link drops
     - cover
     - 24
     - 14 of 14 reached by step 20
     - 37 s
   * - ``formal-egress_sched-bmc``
     - egress scheduler, 1 port, classes 0 and 1
     - bounded
     - 22
     - pass
     - 42 s
   * - ``formal-egress_sched-cover``
     - egress scheduler, 1 port, classes 0 and 1
     - cover
     - 12
     - 3 of 3 reached by step 8
     - 3 s
   * - ``formal-classifier-bmc``
     - classifier, 2 ports (5 contexts)
     - bounded
     - 24
     - pass
     - 142 s
   * - ``formal-classifier-cpu_burst``
     - classifier, 2 ports, CPU starts paced as by the host
     - bounded
     - 30
     - pass
     - 849 s
   * - ``formal-classifier-streams``
     - classifier, 2 ports, stream identification free, port starts 12 cycles apart
     - bounded
     - 30
     - pass
     - 338 s
   * - ``formal-classifier-cover``
     - classifier, 2 ports (5 contexts)
     - cover
     - 27
     - 6 of 6 reached by step 24
     - 126 s
   * - ``formal-async_fifo-start``
     - clock-crossing FIFO, depth 8, released at start, no reset
     - bounded
     - 44
     - pass
     - 941 s
   * - ``formal-async_fifo-reset``
     - clock-crossing FIFO, depth 8, either side reset at any edge
     - bounded
     - 54
     - pass
     - 1123 s
   * - ``formal-async_fifo-cover``
     - clock-crossing FIFO, depth 8
     - cover
     - 40
     - 6 of 6 reached by step 24
     - 172 s
   * - ``formal-sim-eg_queues``
     - descriptor queue harness in the simulator
     - simulation
     - 8 seeds of 20,000 cycles
     - pass
     - 5 s
   * - ``formal-sim-eg_refcount``
     - reference count harness in the simulator
     - simulation
     - 8 seeds of 20,000 cycles
     - pass
     - 3 s
   * - ``formal-sim-eg_reader``
     - stream reader harness in the simulator
     - simulation
     - 8 seeds of 20,000 cycles
     - pass
     - 4 s
   * - ``formal-sim-egress_sched``
     - scheduler harness in the simulator
     - simulation
     - 8 seeds of 20,000 cycles
     - pass
     - 2 s
   * - ``formal-sim-classifier``
     - classifier harness in the simulator
     - simulation
     - 8 seeds of 20,000 cycles
     - pass
     - 7 s

The run times of the scheduler, classifier and FIFO proofs were taken with two tasks at a
time (``make -j2``) on an 8-core machine that was running other jobs, and the simulations
alone. With every task in parallel on 8 cores, ``make formal`` takes about as long as its
longest task. The rows of the descriptor queues, the reference counts and the stream
reader were taken later, with up to three of their tasks at a time on the same machine
while other jobs held its load at about 20, which slows a proof a good deal
(``formal-eg_reader-prove`` took 90 s at a load of about 7 and 168 s at about 14). The
classifier rows were taken again with the bodies of the stream table and the end pipeline
and with the harness's end events, with two or three tasks at a time beside other jobs at a
load of about 7. Before the bodies they were 50 s (``bmc``), 611 s (``cpu_burst``), 119 s
(``streams``) and 64 s (``cover``). Most of the growth is in building the model, which now
takes about 80 s of each task because the stream RAMs at 64 streams are mapped to flops.
The solver's part changed less: ``bmc`` reached step 23 after 57 s of solving, against 53 s
with the end events tied off and the same bodies. The ``cover`` task runs on Yices, which
reached the same six points at the same steps in 126 s, where Boolector took 332 s. The clock-crossing FIFO has no harness simulation yet.

Descriptor queues
-----------------

The harness (``kt_fv_eg_queues``) drives ``kt_bm_eg_queues`` as the buffer manager does
with commit at start. Its descriptor pool has 4 descriptors, so numbers are reused soon
after the fresh ones run out. Each queue numbers its appends, and the number is the
descriptor's contents. Appends, picks, refusals and pops are free choices on queues 0 and 1
(queue 0 only in the ``one`` task), in any order and any cycle that these rules allow:

- An append is issued only while ``desc_ready`` is asserted and ``desc_free_count`` is not
  zero.
- A pick peeks at ``queue_head`` of a queue whose ``queue_nonempty`` bit is set and which
  has no picked frame. The queue sees nothing of it.
- A picked frame is either refused, which gives it back and leaves the queue alone, or
  popped (``deq_valid``) at its start, at any later cycle. The pop is not gated by
  ``queue_nonempty``, so the queue must be able to take it whenever it comes.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin in the harness
     - Bound checker ``kt_bm_eg_queues_chk``
   * - A pop returns exactly the oldest number of its queue not yet popped (order, no loss,
       no duplicate), and that is the number its pick peeked.
     - ``a_deq_order``, ``a_pop_peeked``
     - ``a_deq_order``, ``a_deq_content``, ``a_deq_once``; ``a_pop_is_peeked`` in
       ``kt_bm_eg_commit_chk``
   * - A picked head stays the head, with ``queue_nonempty`` set, until its pop. A refused
       head stays the head until the queue is picked again, so the next pick sees it.
     - ``a_picked_head_kept``
     - ``a_head_kept``; ``a_refused_head_kept`` in ``kt_bm_eg_commit_chk``
   * - ``queue_nonempty`` is clear for an empty queue.
     - ``a_empty``
     - ``a_empty_reads_empty``
   * - ``queue_nonempty`` is set for a non-empty queue, except in the cycle after a pop
       from a queue of two or more, while the head is refilled.
     - ``a_nonempty``
     - ``a_held_reads_nonempty``
   * - ``queue_head`` equals the oldest number whenever ``queue_nonempty`` may be set.
     - ``a_head``
     - ``a_head_oldest``
   * - Untracked queues stay empty.
     - ``a_untracked_empty``
     - ``a_empty_reads_empty``, for every queue
   * - ``desc_free_count`` equals 4 minus the descriptors held by both queues (no leak), and
       no queue holds more than 4.
     - ``a_free_count``, ``a_held_range``
     - ``a_free_count_exact``, ``a_free_count_range``

``a_head_kept`` states on the unit's ports what the refusal relies on: a non-empty queue
that is not popped shows the same head and stays non-empty in the next cycle.

The pool is ready in step 2, so the ``one`` task at depth 22 covers 20 cycles of appends,
picks, refusals and pops on one queue, enough to hand out every descriptor number four
times. The ``two`` task at depth 14 covers 12 cycles on both queues. The cover task reaches,
within the shorter depth, the same-cycle append and pop on a queue of one descriptor
(step 5) and of two (step 5, the design review's DR-1), a pop and a refusal of the two
queues in one cycle (step 6), a refused head picked again on a queue of one (step 6), a
pop of a frame picked again after its refusal, with an append to its one-deep queue in the
same cycle (step 7), a full pool (step 7), a number coming back from the RAM ring of the
pool (step 9), and the ninth append to queue 0, which takes a number on its third round
(step 15). A full proof with the PDR engine did not converge within seven minutes, so both
tasks are bounded. Each further step takes two to four times as long as the one before at
these depths.

Left out: queue numbers past the tracked ones, more than 4 descriptors, two picked frames
of one queue at once (the scheduler never has them), and the scheduler's own choice of
queue.

Reference counts
----------------

The harness (``kt_fv_eg_refcount``) gives ``kt_bm_eg_refcount`` 4 cells and fan-outs of 1
to 3. Each read is one of the three kinds the egress pipeline issues: a data read, a
count-only read of a cell that was read while its frame was tentative, or a tentative read
of a frame not yet started, which may still be refused. As in ``kt_bm_egress``, a
tentative read does not reach the unit (``read_valid`` is low), and a count-only read
reaches it like any read. A count-only read carries a fan-out of 2 or more, because a
unicast held cell is freed by the reader and not counted.

A cell belongs to one frame from its first counted read until it is freed. Every counted
read of the frame carries the frame's fan-out, and the cell is not read again after its
last counted read until its free has been seen. Tentative reads of a cell come at any time
before that, any number of times, so a frame that is refused and picked again is
included. Reads wait for ``ready``, so the count RAM clear is part of the proof. The bound
checker asserts these two input rules (``a_read_same_fanout``, ``a_no_read_retiring``), so
the tests also show that the buffer manager keeps them.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin in the harness
     - Bound checker ``kt_bm_eg_refcount_chk``
   * - ``free_valid`` is asserted exactly two cycles after the counted read that completes
       a frame's fan-out, and at no other time (freed once, never early, never late).
     - ``a_free_when_expected``
     - ``a_free_on_last_read``, with ``a_count_within_fanout`` on the count
   * - ``free_cell`` is the cell of that read, and the cell was owned by a frame.
     - ``a_free_cell``
     - ``a_free_cell``
   * - The count that a shared cell's read finds (RAM or bypass) is the number of counted
       reads of the cell since its last free, so a tentative read changes no count.
     - ``a_count_is_reads``
     - ``a_count_is_reads``

The proof is full. The cover task reaches a read of the cell that is in the count stage,
which takes the count from the bypass register (step 7), a count-only read that is the
cell's last (step 7), a free at the highest fan-out (step 10) and the free of a shared cell
that was read tentatively in between its counted reads (step 10). Left out: fan-outs of 4
and more and more than 4 cells. The count is 4 bits wide, so wider fan-outs only use more
of the same adder. Which reads are tentative is decided by the reader, whose proof is
below.

Stream reader
-------------

The harness (``kt_fv_eg_reader``) runs one ``kt_bm_eg_reader`` with 4 cells, frames of 1
to 4 cells (1 to 256 octets) and fan-outs of 1 to 3. One stream is the smallest size at
which a start and a refusal meet: a frame is picked while the held cells of the started
frame before it are still being counted, and is then refused. The neighbours are modelled
as ``kt_bm_egress`` and the sink drive the reader:

- The scheduler picks, with free descriptor fields, only while ``want`` is asserted.
- The arbiter grants a request of the cycle before, never the same stream in two cycles
  in a row, and may hold back any grant. A held cell's free is granted only with its
  request, and a pop only for a request or a start of the cycle before that was not
  granted then.
- A link returns three cycles after each data read that is not its frame's last, with a
  free cell number. ``in_flight`` is set for three cycles after each grant.
- The sink returns a credit only for a cell it holds, four cycles or more after its read.
  It decides on each frame exactly once, starting or refusing it at any cycle after the
  frame's first read, or never. It decides nothing after the cycle in which an abort beat
  reaches it, and may still decide in that cycle.

The ``prove`` task keeps the link up, so drain mode ends in the first cycle after reset. In
the ``link`` task ``port_down`` is free at every cycle. The harness keeps its own record of
the picked frame and the frame before it (cells left, fan-out, class, the sink's decision),
of the abort beats owed for refusals and link drops, of drain mode, which runs from the
abort beat of a link drop until the port is up and the reader holds no frame, and of the
cells read while the picked frame was not started, in read order. A frame picked in drain
mode counts as started at its pick. The cells of a started frame are marked for release.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin in the harness
     - Bound checker
   * - A pick comes only after the frame before it was popped or given back, and while at
       most one frame has reads left.
     - ``a_pick_after_outcome``
     - ``a_load_when_wanted`` and ``a_no_pick_with_pop_pending`` in
       ``kt_bm_eg_reader_chk``, ``a_no_pick_while_picked`` in ``kt_bm_eg_commit_chk``
   * - A pop comes only for a picked frame that the sink started or that was picked in
       drain mode, once, with the frame's class (the queue it was picked from).
     - ``a_pop_started``
     - ``a_pop_is_peeked`` in ``kt_bm_eg_commit_chk``
   * - A frame is given back only if it was not started, after the sink refused it or a
       link-drop abort beat came while it was tentative.
     - ``a_refused_refuse``
     - ``a_refused_not_started`` in ``kt_bm_eg_commit_chk``
   * - An abort beat comes only for a refusal or a link drop that is owed one.
     - ``a_abort_owed``
     - ``a_abort_after_reads`` in ``kt_bm_eg_reader_chk`` (its timing)
   * - Data reads stay inside their frame, carry its first and last flags, fan-out and
       class, are links-only exactly in drain mode, and none is issued after a refusal but
       the one granted in the cycle after it.
     - ``a_read_in_frame``, ``a_read_fields``
     - none
   * - A data read is tentative exactly when its frame had not been started before the
       read's cycle.
     - ``a_read_tentative``
     - ``a_tentative_unstarted`` in ``kt_bm_eg_commit_chk``, one direction
   * - Every held cell of a started frame is released once, in read order, by a
       count-only read with the frame's fan-out if that is 2 or more and by a free
       otherwise. No held cell of a refused frame, and none of a frame not yet started, is
       released.
     - ``a_release_order``, ``a_release_read``, ``a_release_free``
     - ``a_count_only_in_order``, ``a_merge_free_in_order`` and
       ``a_no_free_while_tentative`` in ``kt_bm_eg_commit_chk``
   * - A picked frame reads only once the held cells of the started frame before it are
       all released, and no more than 4 cells are held.
     - ``a_tentative_after_release``, ``a_held_range``
     - ``a_tentative_after_count`` in ``kt_bm_eg_commit_chk``, ``a_held_range`` in
       ``kt_bm_eg_reader_chk``
   * - An urgent request is one of the reader's requests and never a drain read.
     - ``a_urgent_request``
     - ``a_urgent_requested`` in ``kt_bm_eg_arbiter_chk``, the first half

Both tasks are full proofs (PDR). The ``cover`` task reaches a free of a held unicast cell
(step 6), a pop and a count-only read of a held cell (step 7), a pick while the frame
before still has reads left (step 8), a start in the cycle of a tentative read, which
joins the list (step 9), a refusal (step 10), a refusal of a frame picked while the held
cells of the started frame before it were still being counted (step 16), and a full list
of 4 held cells (step 20). The ``link_cover`` task reaches, with link drops, the pop of a
frame picked in drain mode (step 4), a frame given back by a link drop (step 6), a cut
frame finished links-only (step 6), a start in the cycle the abort beat reaches the sink
and held cells counted in drain mode (both step 9). The harness simulation drops the link
about once in 500 cycles and prints its pops, refusals, released held cells and link
drops, about 1,400, 240, 500 and 35 per seed.

The proofs found no fault in the reader. Five deliberate faults in a copy of the reader
were each caught at depth 20 or less: a count-only read requested before the start, a
refused frame's cells kept in the list, ``want`` raised with a pop pending, a frame given
back although its sink started it in the abort beat's cycle, and a pick loaded as drained
one cycle late.

Left out: several streams sharing the arbiter, the pop register and the free slot, the
read pipeline and count logic of ``kt_bm_egress``, which the reference count proof covers
from its own inputs, and the sink's own rules beyond those above.

Egress scheduler
----------------

The harness (``kt_fv_egress_sched``) runs ``kt_egress_sched`` with one port, so the
express stream 0, the preemptable stream 1 and the CPU stream 2. The register block's
``preemptable`` output is made a cut point in the script, so the marking of every class is
free at every cycle, which includes every change that a configuration apply can make. The
``queue_nonempty`` bits of classes 0 and 1 and every ``stream_want`` bit are free. A
``frame_done`` is given only to a stream that has a frame out. The harness keeps the
classes of the frames out of each stream in dequeue order, up to 8 a stream.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin in the harness
     - Bound checker ``kt_egress_sched_chk``
   * - A dequeue of a port queue by one stream happens only while the other stream of the
       port has no frame of that class out, a cut frame included (the design review's DR-4).
     - ``a_sibling_clear``
     - ``a_class_order``
   * - Only the queues of classes 0 and 1 of the port and of the CPU are dequeued.
     - ``a_own_queues``
     - ``a_deq_nonempty`` and ``a_deq_own_port``, for every queue
   * - No stream has more than 8 frames out (the harness's own record).
     - ``a_model_depth``
     - none

A dequeue is registered behind the pick, and a stream or queue dequeued in the two cycles
before is not picked again, so at depth 22 each stream can take up to 7 frames. The cover
task reaches a class dequeued by the preemptable stream and later by the express stream
(step 8), so a marking change with a frame out is inside the depth with 14 cycles to spare.
When the proof was written, a full proof with PDR did not converge within four minutes.
Left out: more ports, the
classes 2 to 7, ``HOLD`` and the queue length inputs, and the register path that changes
the marking.

Classifier decision order
-------------------------

The harness (``kt_fv_classifier``) runs the whole ``kt_classifier`` with 2 ports, so 5
contexts: express and pMAC of ports 0 and 1 and the CPU context 4. It is the smallest
size at which the contexts of two ports and the CPU meet in the arbiter. The design
review's DR-2 asks for exactly one decision per frame start, a drop for a frame that ends
before its header is complete, and the per-context sequence tag.

The frame sources follow the word stream rules of ``kt_frame_if``. A word outside a frame
starts one, a frame ends on any word, and every word but the last carries 8 octets. The
starts of one port, on either of its contexts, are at least 8 cycles apart, and those of
the CPU at least 9. Eight core cycles are about 28 octet times on the wire, the preamble,
8 frame octets and the average gap of 12, and nine cycles is the CPU rate that the
classifier's record depths are designed for. Each word is built from free choices of the
fields the classifier compares: a link-local DA, the SA group bit, the EtherType or TPID
at octets 12 and 13 (IPv4, 0x8100, R-TAG or PTP) and the type behind a tag (IPv4, R-TAG,
LLDP or PTP). Length, status,
the CPU control beat and ``port_up`` are free. Every lookup is answered exactly
``FDB_LOOKUP_LATENCY`` cycles later with its tag, and hit, entry and age are free. The
settings (trap actions, learning, VLAN and PCP map) are cut points, free at every cycle.

The buffer manager's writers are modelled inside the harness, without assumptions. Each
context gets one end event per frame start, in start order and at most one a cycle, in
the cycle after the later of the frame's last word and its decision. ``good`` follows the
status of the last word, ``stored`` follows the decision's destination unless a free input
clears it (a refusal, truncation or admission drop), and ``len`` is free. The stream
table keeps its reset contents, so every record is a non-stream record that its event
frees, and no entry reaches the end arbiter within the depth. The harness simulation
compiles every checker of ``rtl/classifier``, so the record tables' checks of end tags,
slot use and records per context run there on every event.

The harness keeps its own record of each context. It counts the octets of every frame,
marks the frame ready when 14 octets are in (18 when octets 12 and 13 are 0x8100 or
0xF1C1, 22 when a tag is followed by 0xF1C1) or when it ends first, which makes it short, and keeps per start number whether it was short.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin in the harness
     - Bound checker ``kt_classifier_chk``
   * - Every decision names one of the 5 contexts.
     - ``a_decision_ctx``
     - the context range assertion
   * - A decision comes only for a started frame whose header is complete or that has
       ended (no decision without a start).
     - ``a_has_start``
     - decision without a frame start, counted from frame ends and the open frame
   * - The decisions of a context come in start order, and each carries the start's number
       modulo 16 as its tag.
     - ``a_start_order``
     - the sequence tag assertion
   * - A frame that ended before its header was complete gets ``RSN_DROP_SHORT``, and no
       other frame does.
     - ``a_short_drop``
     - none, the checker does not see the header
   * - No header record is lost on a full record queue, which would leave its frame
       without a decision.
     - ``a_record_kept``
     - the record overflow assertion
   * - At most 8 frames of a context wait for their decision.
     - ``a_pending``
     - none
   * - The decision comes within 43 cycles of the word that completed the header or ended
       the frame on a port context, and within 63 on the CPU context (no frame is left
       without a decision).
     - ``a_progress``
     - within ``4(2P+1)+23`` and ``8(2P+1)+23`` cycles of the frame's end (75 and 127 at
       6 ports)

The bounds are those of the classifier's description: 2 cycles for each grant a record can
wait for, 2 records a port context and 4 on the CPU context times 5 contexts, plus 23.

The ``bmc`` task is bounded at depth 24. Frames start from step 1, each port pair starts at
most 3 frames in 24 steps (steps 1, 9 and 17) and the CPU 3 (steps 1, 10 and 19). The first
decision can leave at step 16 and the second of a context at step 24, so the depth holds up
to 2 decisions on every one of the five contexts, while all of them compete in the
arbiter, and the third frame of each port pair up to its record. The ``cover`` task, at
depth 27, reaches all five record queues waiting at once and a full record queue of a port
context (step 11), a short frame's drop decision on a port context and on the CPU context
(step 16), the arbiter paused by the SA queue (step 17) and the second decision of a
context (step 24). The stream lookups of these tasks are off, because ``STREAM_ID_EN``
keeps its reset value. The ``streams`` task cuts the identification setting free at every
cycle, so grants followed by an idle cycle and both lookup slots are included, and starts
frames of a port at least 12 cycles apart. At 8 cycles its first failure was an overflow of
a port context's record queue at step 25, because each of the four grants ahead of the
waiting record cost two cycles while that context completed three headers in ten cycles, a
rate the runt filter rules out at the top. The harness writes no stream key or header
word, so every stream lookup misses. The progress bounds are longer than the depth, so
the bounded proof cannot fail them, and they are checked in simulation only, by the
harness's twin and by the bound checker. In the harness simulation no frame waited more
than 13 cycles for its decision (seeds 1 and 2, measured once), because the input rules
leave the arbiter idle most of the time, so the bounds are not tested near their limits
there either. A full proof with PDR did not converge within six
minutes, and a bounded run slows sharply past depth 24 (step 25 alone took 160 s), so the
depth is kept at what CI can afford.

Building the model warns that wires of the read of ``decided_q`` at ``decision.ctx`` have
no driver. They are the out-of-range part of that read (a context field of 5 bits for 5
contexts), which the solver treats as free. Every use of the read is guarded by
``decision.ctx`` below 5, so no property depends on them, but a change that drops the
guard would pass without notice.

Left out: more than 2 ports, port starts closer than 8 cycles (a burst of runts of a few
octets), LLDP at octets 12 and 13 (it is included behind a tag), stream matches, the contents of a decision beyond its
reason, the learn path beyond the SA queue's pause of the arbiter, and a reset during
traffic.

CPU bursts
----------

The ``cpu_burst`` task runs the same harness with the CPU context paced the way the host
paces it (``doc/host.rst``, start gap). A CPU frame starts no sooner than 14 cycles after
the third word of the CPU frame before, or its last word if that frame had fewer, and may
pause between its words for any time. Fourteen cycles is the gap ``4P+6`` at 2 ports, and
the host keeps 38, so every input the host can give is covered. The port contexts keep
the rules of the ``bmc`` task. The task adds one property, whose bound the host's gap rests
on.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin in the harness
     - Bound checker
   * - A CPU record that the arbiter may take (the CPU queue is not empty and its only
       record is not the one granted in the cycle before) is granted within ``4P+16``
       cycles, 24 at 2 ports. Stall cycles of the SA queue count.
     - none, the simulation runs the ``bmc`` rules
     - none

At depth 30 the CPU can start frames in steps 1, 15 and 29, so three CPU records are
written and compete in the arbiter with all four port contexts, and the second frame's
decision can leave at step 27. The wait bound can first fail at step 27, for a record
written in step 1, so the CPU records written in steps 1 to 3 are checked against it over
their whole wait. The five records that an overflow needs (step 57 at the earliest) lie
far past the depth. The task therefore shows that the paced CPU keeps DR-2 and the wait
bound in its first frames, and the absence of an overflow at any later time rests on the
argument in ``doc/host.rst``. Each step past 24 takes longer than the one before, from
about 67 s for step 25 to 233 s for step 29 in the run of the table above (90 s to 210 s
before the stream bodies, while ``make test-top`` ran alongside). The same task at depth
28 passed in 308 s before the stream bodies, with only the first CPU record's whole wait
and two CPU frames inside the depth.

Before the host paced its starts, the task allowed a CPU start in every cycle, which the
CPU port produced when software sent control beats with ``tlast``, each injected as an
empty runt frame. It failed at step 5.

#. The CPU context started and ended a frame in each of steps 1 to 5, and each wrote a
   header record.
#. The pMAC contexts of ports 0 and 1 had records waiting too, and the arbiter granted
   them first, in steps 3 and 4. The CPU's first record was granted in step 5.
#. The fifth record found the queue of 4 full in step 5 and was lost (``RECORD_OVERFLOW``),
   because a pop in the same cycle does not make room.

From then on each CPU frame would have been given the decision made for the frame after
it, because the buffer manager takes decisions in start order. That is the failure DR-2
rules out. The buffer manager's sequence check stops a simulation there, but the hardware
has no such check.

Clock-crossing FIFO
-------------------

The harness (``kt_fv_async_fifo``) runs ``kt_async_fifo`` at depth 8 with two free clocks
(``multiclock on``), so every ratio and phase of the two clocks is included. Each reset is
a flop of its own clock domain, asserted at the first edge. In the ``reset`` task it may be
asserted again at any later edge of its clock, for any number of cycles, also in the middle
of a handshake. The handshake synchronizers and acknowledges are not reset, so the proof
starts with them flushed, as a power-up reset longer than one handshake leaves them. The
requests and the pointers start anywhere. Writes are issued only while ``wr_ready`` is
asserted and ``wr_full`` is clear, and pops only while ``rd_valid`` is asserted. Words are
numbered in push order. A clear of the write pointer may drop the words not yet read, so the
first word read after a clear of the read pointer must be the first word pushed after the
clear of the write pointer.

.. list-table::
   :header-rows: 1

   * - Property
     - Simulation checker
   * - A popped word is the next number after the last popped word, or after a clear the
       first number pushed since the write side's clear (order, no loss, no duplicate, no
       stale word).
     - the word order assertion in ``kt_async_fifo_chk``
   * - The write Gray pointer changes by more than one bit only at an edge where the read
       side is not active, and the same for the read pointer (the design review's DR-8).
     - the two Gray pointer assertions in ``kt_async_fifo_chk``
   * - The write side never holds more than 8 words.
     - the occupancy assertion in ``kt_async_fifo_chk``
   * - The read side is released with both pointers at zero and the write side frozen, and
       the write side with both pointers at zero.
     - the two release assertions in ``kt_async_fifo_chk``
   * - A side whose hold has been high for three edges of the far clock has frozen the far
       side (a port whose far domain is in reset is down).
     - the two hold assertions in ``kt_async_fifo_chk``

The ``reset`` task is bounded, because a full proof with PDR ran for six minutes without
converging. One handshake needs at least 36 steps, since it is a chain of 18 clock edges
that each follow the one before and are at least two steps apart. Depth 54 therefore holds
the power-up handshake of both sides when both clocks tick at every second step, a second
reset of either side at any step of it, and the whole handshake that a second reset up to
step 18 starts. A later second reset and any third one are covered by the Murphi model, for
any number of handshakes. The ``start`` task begins where the first handshake ends, with
both sides released, so its 44 steps fill the FIFO, drain it and wrap the pointers.

The cover task reaches, after a first release, a second reset of either side while its
request is up and while the acknowledge of its request has not yet fallen, which are the
cases that broke the earlier handshake. It also reaches a full FIFO and ``DEPTH`` plus one
words popped in order. Left out: metastability itself, which the model of
the synchronizers as plain flops cannot show and the Murphi model covers
(``doc/fifo_reset_model.rst``), a power-up with stale synchronizers, and depths other than
8. The FIFO's run times were taken while other proofs, a model check and the top-level tests
ran on the same machine.

Earlier handshake
-----------------

Before the redesign the ``reset`` task failed at step 29. The read side was reset a second
time shortly after the handshake of its first reset had finished, took the first
handshake's acknowledge as the answer to the new request, and was released while the write
side still held its pointer. It popped a word that the write side had discarded, and its
synchronized write pointer then moved back from 1 to 0. Three patches that kept the request
set by reset failed their proofs. The Murphi model showed why: a reset that cuts a request
short, or raises one while an earlier acknowledge is still up, leaves an acknowledge that a
later request takes as its own, however that acknowledge is filtered. The handshake now does
neither (``doc/rx_mm.rst``, section "Clock-crossing FIFO"), the model finds no error, and
the ``reset`` task passes.
