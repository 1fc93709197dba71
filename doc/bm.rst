Buffer manager
==============

``kt_bm`` stores every received frame in a shared buffer of ``NUM_CELLS`` cells of 64
octets and hands it to the egress streams. Its ingress half, given here, writes frames
into the buffer, admits them against the thresholds and appends them to the queues. The
egress half (``kt_bm_egress``: queues, readers, reference counts and drain) is
specified in its own note, "Buffer manager, egress half". Its register window is given in
the interface specification, section "Buffer manager window".

Every context has its own cell writer. A writer packs the 64-bit words of its frame into
cells, and one write arbiter moves one cell per cycle from the writers into the data RAM.
The forwarding decision of a frame is admitted when it arrives, usually while the frame is
still being received. A frame whose end and decision are both present waits in its
context's pending FIFO, and the enqueue engine appends one descriptor per cycle to the
queue of each admitted destination. A frame that is not enqueued is freed from the list of
cells its writer kept for it and counted once as a drop.

Stream frames of release 3 get a second answer. Their decision is flagged
(``verdict_due``), and such a frame is not enqueued until the classifier's verdict for it
has come, which can still drop it. To drive the verdicts, every writer reports one end
event per frame start to the classifier.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kt_bm``
     - Unit top, reserve check, decision routing
   * - ``kt_bm_writer``
     - Cell assembly, staging, frame slots and cell lists, drops, end events, verdicts
       owed, one per context
   * - ``kt_bm_alloc``
     - Write arbiter, bank steering, write stage, free arbiter, free-cell count
   * - ``kt_bm_free_bank``
     - Free-cell FIFO in RAM, staging queue, read-ahead, initialization, one per bank
   * - ``kt_bm_cell_ram``
     - Four data banks, link RAM, read path
   * - ``kt_bm_admit``
     - Decision pipeline, thresholds, descriptor reservation, occupancy counts
   * - ``kt_bm_enqueue``
     - Pending FIFOs, verdict results and the enqueue engine
   * - ``kt_bm_regs``
     - Register window, shadow copies, drop and refusal counters
   * - ``kt_bm_counter``
     - One 64-bit drop counter
   * - ``kt_bm_rr``
     - Round-robin arbiter used by the others
   * - ``kt_bm_pkg``
     - Sizes, drop reasons

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``core_clk``, ``core_rst_n``
     - in
     - 1
     - Core clock and its synchronous active-low reset.
   * - ``ctx_in[2P+1]``
     - ``kt_frame_if.snk``
     -
     - Received words of context ``2p`` (express), ``2p+1`` (pMAC) and ``2P`` (CPU).
   * - ``decision``
     - ``kt_decision_if.snk``
     -
     - One forwarding decision per frame start, in order per context.
   * - ``frame_end[2P+1]``
     - ``kt_frame_end_if.src``
     -
     - One end event per frame start, from the writer of each context.
   * - ``verdict``
     - ``kt_verdict_if.snk``
     -
     - One verdict per flagged decision, in order per context.
   * - ``stream_out[2P+1]``
     - ``kt_cell_if.src``
     -
     - Cells of egress stream ``2p`` (eMAC), ``2p+1`` (pMAC) and ``2P`` (CPU).
   * - ``sched``
     - ``kt_sched_if.bm``
     -
     - Queue state, picks, starts and refusals with the egress scheduler.
   * - ``regs``
     - ``kt_reg_if.unit``
     -
     - Register window.
   * - ``port_up``
     - in
     - P
     - Link up and port enabled, per Ethernet port. The CPU port is always up.
   * - ``init_done``
     - out
     - 1
     - Free lists and descriptor pool initialized.

Parameters are ``NUM_PORTS`` (2 to 8), ``NUM_CELLS`` (4,096 to 16,384, a multiple of
4,096) and ``NUM_DESC`` (default ``NUM_CELLS``).

Data RAM and links
------------------

The data RAM is four banks of ``NUM_CELLS / 4`` words of 512 bits, each a single-port
macro. Bits 1:0 of a cell number select the bank and the upper bits the row. Octet 0 of a
cell is in bits 7:0. A bank is selected only in a cycle that reads or writes it. The link
RAM is one 1R1W array of ``NUM_CELLS`` cell numbers and holds the successor of each cell
of a frame. The last cell of a frame has no successor, and its link word is left as it
was.

The egress half requests at most one read per cycle (``rd_valid``, ``rd_cell``,
``rd_data_en``). The data bank and the link RAM are accessed in the next cycle, and their
outputs are registered in the cycle after that, so ``rd_data`` and ``rd_next`` are valid two
cycles after the access and leave the cell RAM block from flops. With ``rd_data_en`` low only
the link RAM is read. The cell write of a cycle always goes to another bank than the read of
that cycle, because its bank is chosen one cycle ahead from the read request. The egress
half's read arbiter names the data bank of the read it grants, one-hot, a cycle before the
read is issued (``rd_bank_next``). The allocator registers it, so the bank choice starts from
a flop and does not wait for the read cell to be selected.

Meta words
----------

Every frame carries one 64-bit ``meta`` word, taken from ``kt_frame_if`` with ``sof``. On a
port's express and pMAC contexts it is the frame's receive stamp, and on the CPU context it
is the control beat. The word is kept in the meta RAM, a 1R1W array of ``NUM_CELLS`` words
beside the link RAM, at the number of the frame's first cell. A frame is never without its
first cell while it is stored, so the meta RAM needs no descriptor, and the queues, the
enqueue engine and the pending FIFOs do not carry the word.

The writer keeps the word in the frame's slot from the start. In stage C of the frame's
first cell the slot's word goes out with the cell number, and one cycle later it is written
to the meta RAM. The first append of the frame comes at least two cycles after that write.

A reader asks for the word with the data read of a frame's first cell (``rd_meta_en``).
The meta RAM is read in P1 with the data bank, and the word reaches the stream output
register with the cell, where it is given on ``meta`` with ``first``. Every copy of a
multicast frame reads the first cell, so each stream gets the word. A drained frame reads
no data and no word.

The unit testbench gives every frame its own meta word at the start, with noise on ``meta``
in the words that follow, and checks the word at the first cell of every copy
(``make test-bm``).

Cell writers
------------

A writer places word ``i`` of a cell in bits ``64i+63:64i``. The cell is staged when its
eighth word or the frame's last word is written. A writer has four staging cells,
including the one being assembled. The context is never back-pressured.

Each writer has eight frame slots. A slot holds the frame's cell list (up to 24 cell
numbers), its length, its decision and its state. Consecutive accepted frames of a context
take the slots in turn, so a frame can start while up to seven earlier ones still wait for
their decisions or verdicts, or are being freed. The number is derived under Slot and
pending sizing.

A frame start (``sof``) is accepted when all of these hold:

* ``INIT_DONE`` is set and ``FREE_CELLS`` is at least ``RESERVE`` (free count at most two
  cycles old)
* the next slot in turn is free
* the pending FIFO entries in use plus the busy slots whose frames are not yet in the
  pending FIFO are fewer than eight, so that every frame in a slot has a pending entry
  waiting for it
* a staging cell is free

Otherwise the frame is refused and counted in ``DROP``, reason 1 for the first condition
and reason 2 for the others, and the rest of its words are ignored. Its decision is still
consumed.

The write pipeline has three stages:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - A
     - Round-robin arbitration among writers with a staged cell. A writer in stage B is
       not granted, so the cells of one writer are allocated at least two cycles apart.
   * - B
     - Bank choice, round robin among banks that have a free cell and are not read in the
       next cycle. The cell number is taken from that bank's free list and registered with
       the cell data. If no bank qualifies the stage holds its writer.
   * - C
     - Data RAM write. The link of the frame's previous cell is written with the new cell
       number unless the cell is the frame's first. The writer adds the cell to the frame's
       cell list.

The allocated cell number reaches the writer in stage C, too late to leave the writer again
in that cycle. The writer therefore gives stage B the previous cell from its last-cell
register, which is current because its cells are never allocated in consecutive cycles.
A context receives at most one word per cycle, so only a frame end fills a cell in fewer
than eight cycles, and a 10 Gb/s port needs a new cell at most every 12 cycles. One
allocation every second cycle keeps up, and the four staging cells take up bursts.

A frame is truncated when it needs a new cell while all four staging cells are full or
when it would need a 25th cell. The writer then stops writing it and ignores its words up
to its end. With the default reserve no started frame runs short of cells, so truncation
points to write arbitration falling behind or a reserve set below its default.

Decisions and admission
-----------------------

The decision bus carries at most one decision per cycle. The buffer manager keeps its own
count of decisions per context and applies each to the oldest frame start of that context
without one. The sequence tag of the decision is only checked by an assertion.

Admission takes two cycles. In the first, destination ``d`` of the decision's mask is
admitted if all of these hold:

* port ``d`` is up (``port_up[d]``, always for the CPU port)
* ``PORT_CELLS[d]`` is below ``PORT_THRESHOLD[d]``
* ``CLASS_CELLS[d][c]`` is below ``CLASS_THRESHOLD[d][c]`` for the decision's class ``c``

The counts used lag the cell writes by up to four cycles. In the second cycle one
descriptor is reserved for every admitted destination, provided that the reserved
descriptors plus the new ones do not exceed the free descriptor count of the cycle before,
less the append of that cycle. Otherwise none is reserved and the frame has no admitted
destination. The registered count keeps ``desc_free_count`` off the admitted mask. A
descriptor returned in the cycle before is counted one cycle late, which errs on the safe
side. A decision for a frame that was already refused or dropped is consumed without
effect and reserves nothing.

A decision with an empty mask drops the frame (``DROP`` reason 5). A non-empty mask with no
admitted destination drops it as well (reason 4), and every refused destination counts in
``ADMIT_DROP``. A dropped frame that is still being received is stopped in the cycle after
its decision, and its remaining words are ignored.

Cells of a frame with admitted destinations are charged to ``PORT_CELLS`` and
``CLASS_CELLS`` of every admitted destination. Cells written before the decision are
charged when it arrives and later cells when they are written. The egress half releases a
cell once per destination when its reader has read or drained it for a started frame, so a
cell read for a frame that its sink then refuses stays charged. If an admitted frame is
dropped later (receive error or truncation), each of its cells is uncharged as it is freed
and its reservation is returned with the first free.

End events
----------

Every frame start of a context, accepted or refused, gets a record under its sequence tag,
so a writer keeps 16 records. The writer follows the words of every frame, including the
ones it does not store, from ``sof`` to ``eof`` or to the next start. The record holds:

* the octets of all the frame's words, saturating at 2,047
* good, set when the frame ended with ``RX_GOOD``, never for a frame cut by the next start
* stored, set when the decision is applied with at least one admitted destination to a
  frame that still holds its slot, and cleared when the frame is truncated

Two counters per writer hold the starts whose input has closed and the decisions applied,
each less the events given. The event of the oldest record is given while both are
non-zero, straight from the counters and the record registers. Both counters are written
in the cycle of the frame's last word (or the next start) and of its decision, so the event
comes in the cycle after the later of the two. The only exception is a frame cut by a
start that is itself a one-word frame, where two records close in one cycle and the second
event follows a cycle later. A decision of a refused frame counts as applied when it is
consumed. The record of a frame that ends with a word is written a cycle after that word,
from the length register, which keeps the input off the record enables. An event in that
cycle takes the length and status past the record.

Verdicts
--------

The admission pipeline carries ``verdict_due`` along with the decision. A flagged decision
adds an entry to its writer's list of verdicts owed, 16 entries in order, which names the
frame's slot, or no slot when the decision found no frame to apply to (refused at its
start, or dropped before its decision). The verdict bus is registered at the edge of the
unit and steered to the writer of its context, which takes the oldest entry and applies
the verdict in the next cycle from a one-hot register of the slot, to keep the list read
off the push and free choices. The sequence tag is only checked by an assertion. A verdict
of an entry without a slot is consumed without effect.

A flagged frame keeps its slot until its verdict is applied, whatever becomes of it:

* A frame that completes before its verdict moves to the pending FIFO marked as waiting,
  and its slot stays busy. Such a slot is not counted again in the start condition, as its
  frame already holds a pending entry. A pass then releases the slot and hands a pass
  result to the enqueue, because the entry carries everything the enqueue needs. A drop
  makes the writer free the frame as after a receive error, with its cells uncharged and
  its reservation returned, and hands a drop result to the enqueue.
* A frame whose verdict comes first is pushed after a pass as any other frame, or freed
  after a drop and never pushed.
* A frame dropped for a receive error, truncation, admission or an empty mask frees its
  cells and reservation as before, but its slot stays busy until the verdict, which is
  consumed without effect.

A drop verdict that reaches a frame not yet dropped is counted in ``DROP`` with reason 7.
A frame is not pushed in the cycle its verdict is applied, so the verdict always meets a
settled slot.

The edit fields of the verdict (``edit``, ``rtag_seq``, ``tag_offset``) and its reason are
not taken. The descriptors do not carry an edit, the head cache holds the stored length
and the readers give every frame ``EDIT_NONE``, so the R-TAG edit of the transmit MAC Merge
(``doc/tx_mm.rst``) is never asked for by a verdict.

Slot and pending sizing
-----------------------

A slot must cover a flagged 64-octet frame at 10 Gb/s from its start to its verdict, with
frames 24.2 cycles apart (84 octets on the wire). Counted from the start:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - Header word, at the latest the third word
     - 5
   * - Decision at the unit, 75 cycles after the header word on a port context
     - 80
   * - Decision applied after two cycles of admission
     - 82
   * - End event, the cycle after the decision (the last word came at 16)
     - 83
   * - Verdict at the unit, at most 54 cycles after the end event
     - 137
   * - Verdict registered at the edge of the unit, taken by the writer
     - 138
   * - Verdict applied, slot free for the next cycle
     - 139

Frame ``k + 6`` starts at 145, so six slots are enough. Slots are taken in turn by a counter
modulo their number, so we use eight. The pending condition holds too: at a start, at most
three earlier frames are still waiting for their decisions (those within 82 cycles) and at
most two are in the pending FIFO waiting for verdicts (those within 139 cycles), five in
all against eight. The list of verdicts owed holds at most three entries in this case and
is made 16 deep, the range of the sequence tag.

The RV3-2 load (8 ports of 64-octet stream frames at line rate with aligned ends, every
verdict 54 cycles after its end event, decisions 80 cycles after the start) runs as test
``rv3_2`` of ``make test-bm`` at 8 ports and 4,096 cells with no refusal and no truncation.

Eight slots double the slot registers of release 2, and the slot choices and the
decision target pick among eight slots. The push and free choices pick the oldest
ready slot one-hot against every other slot and steer the push fields with that pick,
which keeps them from running through the slots one after the other. The writer keeps its
head slot one-hot and its slot age order in registers, holds the compare of allocated and
staged cells in a flag per slot and gives every slot field its own enable. The enqueue
engine writes the free row of each pending FIFO and an empty head register from the push
bus in every cycle. None of this adds a cycle, so the budgets above and the sizing for
RV3-2 hold.

The synthesis note gives the estimates of the writer and the enqueue engine ("Cell writer
and enqueue engine alone"). For the allocator, ``make pnr-synth-kt_bm_alloc`` with 13
contexts and 4,096 cells on commit 53ec903 gives 8,167 cells and 1,084 registers, and the
tool's estimate of the layout at the 2,778 ps clock leaves 239 ps, on the path from a
writer's free request through the free arbiter to the bank of the granted free.
``doc/layout.rst`` gives the layouts of the tree's RTL.

Enqueue
-------

A frame is complete when its last cell has been allocated and its decision is applied. A
complete frame with admitted destinations moves to the pending FIFO of its context, eight
entries deep, in the next cycle. The entry of a flagged frame whose verdict has not come
is marked as waiting. A one-cell frame that was completed by the stage B of its
cell waits one cycle more, until the cell number is in its cell list. The engine serves the
heads of the pending FIFOs. Express contexts are served first, round robin among them. When
no express head can be served, the pMAC contexts and the CPU context are served round
robin.

The context to be served next is chosen one cycle ahead and held in a register until the
engine takes its frame, so the choice is made from registered heads. A held pMAC or CPU
choice is replaced as soon as an express head can be served. The context whose frame is
taken sits out the choice in that cycle, because its next head is not visible yet, and an
express context takes its port's pMAC context with it. Two frames of one context are
therefore taken at least two cycles apart, while frames of different contexts can be
taken in consecutive cycles.

The engine holds one frame at a time and appends one descriptor per cycle, one for each
admitted destination in ascending port order, the CPU port last. An append carries the
queue ``8 * port + class``, the head cell, the stored length, the fan-out (number of
admitted destinations), the ingress port (``NUM_PORTS`` for the CPU context), the class and
the reason of the decision. The queue number of each append comes from a register, which
is loaded with the next destination one cycle ahead. The next frame is taken in the cycle
of the last append, so a frame of fan-out ``n`` occupies the engine for ``n`` cycles. With
the engine idle, the first append comes four cycles after the later of the last cell's
stage B and the cycle in which the decision is applied (five after the stage B of a one-cell
frame), and the last cell is in the data RAM by then.

Every context has a FIFO of verdict results beside its pending FIFO, filled in the order
of the waiting entries. A waiting head can be chosen only once its result is there and is a
pass, and the result is taken with the frame. A head whose result is a drop leaves the
FIFO in that cycle without the engine. Frames behind a waiting head wait with it.

Frames of one context are enqueued in the order they ended. Across the two contexts of one
port the following rule keeps each class in order.

.. note::

   An express-context frame is not enqueued while the pMAC pending FIFO of the same
   ingress port holds a frame of the same class that completed earlier. For example, the
   link partner ends class-0 frame A with SMD-S, turns preemption off and sends class-0
   frame B with SMD-E. While express frames of other ports keep the engine busy, A waits
   in the pMAC pending FIFO and B, at the head of the express FIFO, must wait for it.

Completion order within a port is kept by a 6-bit stamp taken from one counter per port.
When both contexts of a port complete a frame in the same cycle the express frame counts as
the earlier one. The rule also holds the other way: a pMAC head is not enqueued while the
express FIFO of its port holds an earlier frame of its class. Before release 3 this
followed from serving pMAC heads only when no express head can be served, but an express
head that waits for its verdict can no longer be served. A head that leaves after a drop
result obeys the same rule, so frames of one port and class leave the pending FIFOs in
completion order.

Frees
-----

Cells reach the free lists from two sources: the egress half (``free_valid``, at most one
per cycle, always taken) and the writers, which free the cell lists of dropped frames. One
writer free per cycle is granted, round robin among the writers, and a dropped frame frees
one cell per grant without reading any link. The grant (``free_grant``) is registered. In
the cycle the writer sees it, the allocator takes the free from the writer's request
registers, which the writer holds unchanged from its request until the grant. The writer
granted last is passed over in that cycle, and its request rests for one cycle after the
grant, so one writer frees at most one cell every third cycle. A frame slot becomes free
after its last cell is granted.

Each bank has a staging queue of four entries in front of its free list. Both sources can
write it in one cycle and it drains one entry per cycle into the list, a FIFO of row
numbers in a 1R1W RAM of ``NUM_CELLS / 4`` words. A writer free waits while its bank's
staging queue has fewer than two free entries, checked in the cycle of arbitration, and
while a writer free of the same bank enters the queue, which that check does not see yet.
The free enters the queue a cycle later, and the queue of four entries still has room for
it. Without the second condition, two writer frees of one bank in consecutive cycles, each
beside a reader free, filled the queue (test ``verdict_early`` on seeds 5 and 6).
A read-ahead buffer of two rows in front of each list lets the write stage take a cell from
any bank in any cycle. Together the banks take up to four frees per cycle, twice what can
arrive, so frees never fall behind writes.

``FREE_CELLS`` rises by each free as it enters a staging queue and falls by each cell
taken by the write stage.

Drops
-----

Every received frame is enqueued or counted once in ``DROP`` of its ingress port, under the
first reason that applied. When a drop decision and a receive error reach a frame in the
same cycle, the decision is counted, and likewise for a drop decision and a truncation.

.. list-table::
   :header-rows: 1

   * - Reason
     - When it is seen
   * - Reserve, pending full
     - At the frame start
   * - Truncation
     - When the frame needs a cell it cannot have
   * - Receive error
     - At the frame end, or at a start that comes before the end
   * - Admission, decision
     - When the decision arrives
   * - Verdict
     - When a drop verdict reaches a frame not dropped before

A start before the end of the open frame breaks the rules of ``kt_frame_if``, which no
source of the switch does, and ``kt_bm_writer_chk`` flags it. The writer still counts the
open frame as a receive error and frees its cells, so a fault upstream costs that one
frame and leaks nothing.

Initialization and reset
------------------------

After ``core_rst_n`` is released every bank writes all of its row numbers into its free
list, one per cycle, which takes ``NUM_CELLS / 4`` cycles. ``init_done`` rises when the
free lists and the egress descriptor pool are both ready. Until then every frame start is
refused and counted as a reserve drop, and its decision is consumed.

A core reset in mid-traffic clears every register of the unit: frames in progress, frame
slots, staging, pending FIFOs, queues, reservations, occupancy counts, drop counters and
configuration, which returns to its reset values. The increments of the drop and admission
counters and the active reserve and thresholds are cleared by a registered copy of the
reset, one cycle after the rest, to keep the core reset's tree off their enables. A reset
lasts at least 8 cycles (``doc/interface.rst``), and no drop, refusal or apply reaches the
register block in the first cycle after one. The data, link and list RAMs keep their
contents, but the free lists are rebuilt, so every cell is free again when ``init_done``
rises. The counts of decisions, end events and verdicts of every context restart at zero,
with the records, the verdicts owed and the verdict results, as do the classifier's counts,
which share the reset. No event or verdict from before the reset is given or applied after
it, and the first ones after it belong to the first frame starts after it.

Assertions
----------

Checker modules are bound to the unit for simulation:

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``kt_bm_chk``
     - Decision sequence tag equals the context's decision count, a decision only follows
       its start, fewer than 16 decisions outstanding per context. A verdict names a
       context, comes only while a flagged decision of that context is outstanding and
       carries the tag of the oldest one. A cell is allocated only
       when free and freed only when allocated, and never freed twice in one cycle. The
       free count equals the number of cells not allocated. A free grant goes to one writer
       that requested in the cycle before and still names the freed cell. The registered
       read bank matches the read. No write to the bank being read, no data read of a free
       cell. Reservations never exceed free descriptors, every append has one. Port counts
       stay within ``NUM_CELLS``.
   * - ``kt_bm_writer_chk``
     - No start inside an open frame, every live decision finds its frame, staging and cell
       lists never overflow, a free grant only answers a request, no allocation in the
       cycle after the writer's previous one. End events never outnumber starts, come in
       tag order and never before their decision. A verdict only for a flagged decision
       outstanding, the list of verdicts owed never overflows, and a slot is neither
       released nor taken by a start while its verdict is owed.
   * - ``kt_bm_enqueue_chk``
     - Pending FIFOs never overflow or underflow, one pop per cycle, no head both popped
       and dropped. Frames of one ingress port and class leave the pending FIFOs in
       completion order, which is the rule of the note above stated without the stamps.
   * - ``kt_bm_free_bank_chk``
     - Staging and list bounds, a cell is taken only when available, no free during
       initialization.

Verification status
-------------------

Lint with Verilator ``-Wall`` and slang is clean at 6, 2 and 8 ports and at 4,096, 12,288
and 16,384 cells, and the elaboration check finds no latch, loop, undriven or multiply
driven net. The unit's timing at full size is given with the whole switch in
``doc/synthesis.rst`` ("Whole switch on the tree of the sign-off").

The ingress half has been run with assertions on, once against a behavioral model of the
egress half and once with ``kt_bm_egress`` and a simple scheduler and sinks. The runs
used random traffic on all contexts with receive errors, drop decisions, decisions
delayed past later frame starts, a stalled egress, lowered thresholds with a port down,
and a core reset in mid-traffic, at 2, 6 and 8 ports and 4,096, 12,288 and 16,384 cells.
In every run all data, lengths and per-queue order matched, and the free count, occupancy
counts and reservations returned to their reset values. A sweep of the register window
checked every read-write register, strobes, read-only writes and the SLVERR offsets. The
carry between the halves of a drop counter, and a counter read that meets it, were checked
with the low half preset near its wrap. The unit testbench and its reference model are
described in ``doc/tb_bm.rst``.

The end events and the verdict join are tested in the unit testbench (``make test-bm``),
where every test also checks every end event, and at the top, where the classifier flags
the decisions of stream frames and the stream tests of ``make test-top`` run their
verdicts through the unit (``doc/tb_streams.rst``). The unit reads neither the tag, the
reason nor the edit fields of the verdict, and ``rtl/top/kt_switch.vlt`` waives them in the
Verilator lint of ``kt_switch``. The runs of ``.ci/run`` on commit 81bb639 had no failing
check and one known failure, ``start_aligned`` at 8 ports (``doc/verification.rst``). They
cover the lint, elaboration, formal, mutant and coverage targets and ``make test-top``,
which runs smoke at 2 and 8 ports and on the start-state seeds. ``make test-top-full``,
outside CI, passes on commit f22b80d.
