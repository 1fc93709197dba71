Buffer manager, egress half
===========================

``kt_bm_egress`` holds the descriptor queues of the buffer manager and everything that reads
frames out of the shared buffer. The top of ``kt_bm`` appends one descriptor per cycle to a
queue, the egress scheduler picks the head frame of a queue for a stream, and each stream's
reader walks the frame's cell chain through the cell read port of ``kt_bm``, one cell read
per cycle for all streams together. A picked frame stays at the head of its queue until its
sink starts it, and a sink may refuse it instead (commit at start, ``doc/sched.rst``).
Readers free cells through a per-cell reference count, and a port whose link is down drains
its queues through the same readers without reading data.

The unit is built from these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kt_bm_egress``
     - Read pipeline, stream outputs, pops, frees of held cells, frame-done merge, link
       state
   * - ``kt_bm_eg_queues``
     - Queue registers, descriptor RAM and next RAM
   * - ``kt_bm_eg_desc_free``
     - Pool of free descriptor numbers
   * - ``kt_bm_eg_reader``
     - One reader per stream
   * - ``kt_bm_eg_arbiter``
     - Read arbiter
   * - ``kt_bm_eg_refcount``
     - Reference count RAM and frees

Queues
------

There are ``8 * (NUM_PORTS + 1)`` queues, numbered ``8 * port + class``, the CPU port last.
A queue is a linked list of descriptors. The descriptor RAM and the next RAM are both 1R1W
with ``NUM_DESC`` words. The descriptor holds what a reader needs for the whole frame:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``head_cell``
     - ``CELL_ID_W``
     - First cell of the frame
   * - ``len``
     - 11
     - Stored octets, FCS excluded
   * - ``fanout``
     - 4
     - Number of queues the frame was appended to, 1 to 9
   * - ``src_port``
     - 4
     - Ingress port
   * - ``tclass``
     - 3
     - Traffic class, given to the sink with the first cell
   * - ``reason``
     - 4
     - Forwarding reason, given to the sink with the first cell

Each queue keeps in registers its count, the number and full contents of its head
descriptor, the number of the second descriptor and the number of the tail. The head
contents give the scheduler ``queue_head_len`` without a RAM read, and a pick hands them
to the reader in the same cycle (the peek). The queue is not changed by a pick. Its head
leaves only with a pop, which the reader issues when the frame starts. Below, a dequeue
means such a pop.

An append takes a free descriptor number and acts by the depth of the queue, where a
dequeue of the same queue in the same cycle is already taken off:

.. list-table::
   :header-rows: 1

   * - Depth
     - Append
   * - 0
     - Loads the head registers directly. Nothing is written to the RAMs.
   * - 1
     - Sets the second-descriptor register, writes the descriptor RAM and the next pointer
       of the tail.
   * - 2 or more
     - Writes the descriptor RAM and the next pointer of the tail.

A dequeue of a queue with two or more descriptors reads the descriptor RAM and the next RAM
at the second descriptor in the same cycle, and makes the second the head. One cycle later
the read data land in the head registers and, if the queue held three or more, in the
second-descriptor register. During that refill cycle the queue shows ``queue_nonempty``
low, so the scheduler cannot dequeue it again before its head is valid.

A dequeue does not read a next pointer that may still be unwritten. The pointer read at
queue depth three or more was written at least one cycle earlier. At depth two, the only
successor can come from an append in the same cycle, and that append goes straight to the
second-descriptor register, and the refill leaves that register alone. The descriptor number
of the dequeued head goes back to the free pool in the dequeue cycle.

Free descriptors
----------------

Descriptor numbers not used since reset are handed out from a counter, and the pool needs
no initialization pass. Returned numbers fill two ready slots first and then a
ring in a 1R1W RAM of ``NUM_DESC`` words, which refills the slots with one cycle of read
latency. The pool is a set, not a FIFO, and order does not matter. A number is taken from
the counter while it lasts, else from a slot, and a slot always holds a number while the
ring does.

``desc_free_count`` is a register of the numbers not taken. An append lowers it in the next
cycle. ``kt_bm`` must not append while it is zero, and a descriptor counted in it can be
taken in the cycle the count shows it.

Readers
-------

Each stream has a reader: ``2p`` for the eMAC stream of port ``p``, ``2p+1`` for
its pMAC stream and ``2 * NUM_PORTS`` for the CPU. A reader holds the current frame (next
cell, cells left to read, descriptor fields) and one picked next frame.

A picked frame is *tentative* until the sink answers with ``start`` or ``refuse`` on the
cell interface. The reader reads its cells as credit allows, but these reads are neither
counted nor freed, and the reader keeps their cell numbers in a list of
``TX_CELL_CREDITS`` entries. A stream has at most one tentative frame.

``stream_want`` is high when all of these hold:

* no frame is tentative,
* no pop is pending,
* the next slot is empty,
* the reader is idle or has at most two reads left on its current frame.

A pick loads the current frame if the reader is idle or issues its last read in that
cycle, and the next slot otherwise. When the last read of a frame is issued, the next frame
moves up at once. Its first cell comes from the descriptor and can be read in the next
grant without waiting for the link of the frame before. A tentative frame stays tentative
after its last read until the sink decides.

Start
-----

``start`` and ``refuse`` are sampled at the clock edge. On ``start`` the frame is
confirmed:

* The reader asks for its pop. Pops of several streams can be pending at once and the
  queues take one per cycle, so they are served lowest stream first, one per cycle. A
  ``start`` takes part in the choice of its own cycle, and a pop that is not chosen stays
  pending. The choice is registered, so that the queues see the pop from flops.
  ``sched.frame_start`` of the stream pulses in the cycle its pop is issued, at the
  earliest one cycle after ``start``. The pending pop clears with the issue.
* The cells in the list are counted in read order. A cell of a frame with fan-out 1 is
  freed and released in a cycle when no counted read is in P2, so that the free and
  release outputs are idle. When none of P0 to P2 holds a read that leaves such a gap, the
  arbiter grants only an urgent read for one cycle to make one. A cell of a larger fan-out
  takes a count-only read through the arbiter, which reads no RAM of ``kt_bm`` and returns
  no link, and the reference count logic handles it as any read. These reads go before the
  stream's data reads and are urgent.
* Later reads of the frame are counted and freed as usual.

The next tentative frame reads only once the list is empty.

Refusal
-------

On ``refuse`` the reader issues no further read of the frame, waits until its reads in
flight have reached the sink and sends one abort beat (``valid`` with ``abort``). The sink
drops every cell of the frame up to and including that beat and returns their credits. In
the cycle after the beat the reader drops the frame and its list, and pulses
``sched.frame_refused``. The queue and the cells are untouched, so the frame is picked
again later. A refusal costs one fetch of at most ``TX_CELL_CREDITS`` cells.

The fetch takes read slots, one cell read per cycle shared by all streams, and no slot of
the cell writes. A cell write goes to any of the three banks that the read of its cycle
leaves alone (``doc/bm.rst``, write pipeline), so the write arbiter allocates one staged
cell in every cycle in which one of those banks has a free cell at the head of its list,
whatever the reads do. Ports at line rate need far less. Frames of 65 stored octets, the
worst case, give two cells every 25.6 cycles per port, 0.47 cells a cycle at six ports and
0.63 at eight. Refusals therefore leave the writers' staging as it is without them. This
needs a free cell in one of the three banks that are not read. The reserve counts free
cells over all banks, so a nearly full buffer whose free cells lie in one bank is not
covered. ``refuse_line_rate`` (``make test-bm``) runs six
ports at line rate in and out with 1,074 refusals for 900 frames and truncates none.

The sink may still start the frame in the cycle the abort beat reaches it, because the
sink of the transmit MAC Merge decides from registered state. The reader therefore gives
the frame back only in the cycle after the beat, and a ``start`` in the beat's cycle
confirms it.

Every ``refuse`` of a port's eMAC or pMAC sink is counted in ``TX_REFUSE`` of the buffer
manager window, per stream and for both streams of the port together. A frame given back
at a link drop is not counted there.

A reader asks for a read when it has the cell number and, for a data read, a credit.
Within a frame the next cell number arrives with ``rd_next``, which limits a stream to one
cell read in five cycles inside a frame, about 72 M cells/s against the 19.5 M cells/s of a
10 Gb/s stream. A stream starts with ``TX_CELL_CREDITS`` credits, spends one per data
read at issue and gets one back with each ``credit`` pulse of the sink.

Read arbiter and pipeline
-------------------------

The arbiter grants one of the requesting streams per cycle into a register. It serves three
levels of request in this order:

* urgent reads of the port streams,
* express streams (even numbers below the CPU stream),
* the others.

Within each level the grant goes round robin from the stream after the last one granted in
that level. A read is urgent when the stream's frame has started and the read is either a
count-only read of a held cell or a data read while at most two cells are not credited back
(``TX_CELL_CREDITS`` less the stream's credits, reads in flight included). The CPU stream
is never urgent, because it has no wire. In a cycle held for a free of a held cell only an
urgent read is granted. A stream granted in one cycle is masked in the next, because its
request does not yet show the read.

Each level keeps its own pointer and works out its next value from its own requests,
beside the choice of level. A registered copy of the core reset clears the three pointers,
one cycle after the grant register. No stream requests in the first cycle after a reset,
so the grants are those of a direct reset.

In the cycle of arbitration the arbiter gives the data bank of the read it grants as a
one-hot word (``rd_bank_next``), zero for a links-only or count-only read. ``kt_bm``
registers it and steers its cell write of the cycle after the read away from that bank. A
requesting reader keeps its cell number and drain mode until its read is issued, and it
registers the kind of each request (data or count-only), so that the read issued with the
grant is the one that was arbitrated.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - A
     - Arbitration from the readers' registered state, ``rd_bank_next``, grant registered
   * - P0
     - ``rd_valid``, ``rd_cell`` and ``rd_data_en`` of the granted reader, or a count-only
       read with ``rd_valid`` low. The reader takes a credit and steps. The count RAM is
       read for a shared cell, unless the read is tentative.
   * - P1
     - ``kt_bm`` reads the data bank and the link RAM. The count is raised and written back.
   * - P2
     - ``kt_bm`` registers the data and the link. The meta word of a first cell arrives
       and is held for a cycle. ``free_valid``, ``release_valid`` and ``egress_drop`` are
       driven, and a tentative read drives none of them.
   * - P3
     - ``rd_data`` and ``rd_next`` arrive. The link goes back to the reader.
   * - P4
     - The cell is in the stream output register (``valid`` of its stream)

Because only one cell is read per cycle, cell data and the first-cell fields sit in one
output register shared by all streams, and only ``valid`` and ``abort`` are per stream. The
frame's ``meta`` word is loaded only with a first cell.

Latency
-------

A pick that reaches an idle reader with credit, and wins the arbiter at once, shows its
first cell at the stream six cycles after ``deq_valid`` (16.7 ns at 360 MHz). With the two
cycles from ``stream_want`` to ``deq_valid`` in the scheduler that is eight cycles. A read
reaches the stream five cycles after its arbitration.

Started frames
~~~~~~~~~~~~~~

The transmit MAC Merge cannot cut an express frame, a pMAC frame sent with SMD-E while
preemption is not active, or the last part of an SMD-S frame, so such a frame underruns if
a cell comes late. The urgent level bounds the wait of its reads whatever the express load.

Urgent reads are served round robin, so while a stream's urgent request is open every other
urgent stream is granted at most once. Without preemption a port has at most one started
frame with reads left, because the next frame of the port starts only after this one has
left the wire, and the stream's request is granted within ``NUM_PORTS`` cycles. With
preemption active a cut pMAC frame waiting to resume is also started. Its sink credits
nothing back while the express frame is on the wire, so once its count-only reads are done
it makes at most one urgent data read, and the waiting streams add at most ``NUM_PORTS``
grants in all. The bound checker asserts the wait of every urgent request against
``2 * NUM_PORTS`` cycles, one grant of every other port stream.

A frame of fan-out greater than one starts with its ``h`` tentative reads at the sink (2 to
4 cells) and needs ``h`` count-only reads before its next data read. The data read is urgent
at once for ``h`` = 2, and once ``h`` - 2 cells are credited back otherwise. The ``h`` + 1
grants then come within ``(h + 1) * NUM_PORTS`` cycles of the start, and the cell is at the
sink five cycles later. A data read that becomes urgent only after the count-only reads is
granted within ``NUM_PORTS`` cycles, while the sink still holds two cells. The wire needs
cell ``h`` + 1 about 40 cycles after the start for ``h`` = 2 (110 ns, from the start of
``kt_tx_mm`` through its header and two cells), and each further held cell adds a 64-octet
cell, about 18 cycles.

.. list-table::
   :header-rows: 1

   * - Ports
     - ``h`` = 2
     - ``h`` = 3
     - ``h`` = 4
     - With preemption active, ``h`` = 2
   * - 2
     - 11 cycles
     - 13 cycles
     - 15 cycles
     - 13 cycles
   * - 4
     - 17 cycles
     - 21 cycles
     - 25 cycles
     - 21 cycles
   * - 6
     - 23 cycles
     - 29 cycles
     - 35 cycles
     - 29 cycles
   * - 8
     - 29 cycles
     - 37 cycles
     - 45 cycles
     - 37 cycles
   * - Wire needs the cell
     - 40 cycles
     - 58 cycles
     - 76 cycles
     - 40 cycles

The figures are the worst time from the start to the cell at the sink. A unicast frame
needs no count-only read and gets its data read within ``NUM_PORTS`` + 5 cycles. The
preemption column assumes that the waiting streams' count-only reads are done, because a
cut falls at least one fragment after its frame's start. A frame cut earlier than its
count-only reads finish is not covered by the figure. ``urgent_multicast`` (``make
test-bm``) starts multicast pMAC frames of four held cells on a line-rate sink while the
express streams of every other port drain their queues and request in every cycle, at six
and eight ports, and checks that the sink never runs dry inside a frame.

Express frames
~~~~~~~~~~~~~~

An express stream waits in the arbiter for the urgent reads and the other express streams,
one cycle each. Every urgent read is one that a started frame needs. A start brings at most
four count-only reads, and each data read needs a cell credited back since the last one. A
sink credits back at most one cell in 8 cycles while its transmit FIFO fills, which takes
about two cells, and one in about 18 cycles after that. In the worst case every port starts
a frame with four held cells of fan-out greater than one in the cycle an express frame is
picked. The urgent reads then keep the arbiter busy for at most ``W`` cycles, with ``W = 7 *
NUM_PORTS + NUM_PORTS * W / 18``: 63 cycles (175 ns) at six ports and 101 cycles (280 ns)
at eight. The express frame's second read waits only for the few urgent reads that come
during the five cycles after its first. Added to the worst express latency of 308.6 ns
measured at six ports (``make test-top``, ``latency``), that gives 484 ns against the
600 ns target. At eight ports the same sum is 589 ns, but the latency test runs at six
ports only. In the latency test every egress is busy with started preemptable frames, whose
urgent reads come at one per port in about 18 cycles.

Start loop
~~~~~~~~~~

The loop from a frame's ``start`` to the next frame's first two cells at the sink (pop,
``stream_want``, pick, peek and reads) must stay under the 24 core cycles of a 64-octet
frame on the wire. With a backlogged queue and a sink that starts at once, the
testbench measures 12 cycles for 64-octet frames (one cell) and 17 cycles for 128-octet
frames, where the second cell waits for the link of the first (``make test-bm``,
``start_loop``).

Starts that meet are served one pop per cycle, and the scheduler's picks and the cell reads
that follow also go one per cycle, so the stream served ``k``-th waits ``k`` cycles more. A
transmit MAC Merge starts one of its two streams at a time, and its next start comes at
least one minimum frame later, so at most ``NUM_PORTS`` port streams and the CPU stream
start together. The CPU stream is served last, and it has no wire. The port streams'
loop is thus at most ``12 + NUM_PORTS - 1`` cycles for 64-octet frames, 17 at six ports
and 19 at eight. A drain's pops are not covered by this bound, because a drained frame pops
at its pick and lower streams are served first. Reads of other streams at a higher level of
the arbiter that meet the loop's reads add one cycle each.

.. list-table::
   :header-rows: 1

   * - Starts in one cycle, 64-octet frames
     - Build
     - Port streams, worst
     - CPU stream
     - Test
   * - One stream per port and the CPU stream
     - 6 ports
     - 17 cycles
     - 18 cycles
     - ``start_aligned_ports``
   * - Same
     - 8 ports
     - 19 cycles
     - 20 cycles
     - ``start_aligned_ports``
   * - Every stream (13)
     - 6 ports
     - 23 cycles
     - 24 cycles
     - ``start_aligned``
   * - Every stream (17)
     - 8 ports
     - 27 cycles (fails)
     - 28 cycles
     - ``start_aligned``

Every stream starting at once needs both streams of a port to start in one cycle, which the
transmit MAC Merge never does. At six ports the port streams still meet the budget. At
eight ports they cannot, because more than twelve streams served one per cycle pass it
whatever the order.

Reference counts and frees
--------------------------

Only counted reads reach the reference count logic: reads of started frames, drain reads
and count-only reads. A tentative read is not seen there. A cell of a frame with fan-out 1
is freed at P2 of its read. For a larger fan-out the count
RAM (1R1W, ``NUM_CELLS`` words of 4 bits) is read at P0, raised by one at P1 and written
back. When the new count equals the fan-out, the reader is the last one, the cell is freed
and its count is written as zero. A read of a cell written back in the cycle before sees the
old RAM data. The count is then taken from a bypass register of the last write when the cell
numbers match. Older writes are visible in the RAM.

After reset the count RAM is written with zeros, one word per cycle, and ``init_done`` waits
for it.

A cell is freed at P2, after its data and link were read at P1 and in the cycle their
outputs are registered, so ``kt_bm`` may reuse it at once. The reader gets the link a cycle
after the free, from that register.

Link down and drain
-------------------

``port_up`` is registered once. When a port goes down, both of its readers stop data reads
and wait until the reads they have issued have reached the stream output. Each then sends
one ``abort`` beat on its stream. The sink drops the frame in progress and all cells it
holds, returns their credits, ends an open mPacket with /E/ and forgets a cut frame. A
tentative frame is given back as on a refusal, with ``frame_refused`` in the cycle after
the beat, and its queue keeps it. From then on the reader drains: it reads links with
``rd_data_en`` low, needs no credit, sends nothing to the sink and frees through the same
count logic as a transmitted cell. The scheduler keeps picking for a down port until all
of its queues are empty. In drain mode the pick is the start, so the pop is raised at once
through the pending pop. The CPU stream does not go down.

``stream_want`` does not fall at a link drop, because a pick in flight could then meet a
reader that did not want it. A pick that arrives before the abort beat is loaded tentative
and given back with the beat. From the cycle of the abort decision on, a pick is loaded as
a drained start.

A frame cut by the link drop (for example a 24-cell pMAC frame stopped after cell 5 while
the sink still holds cells 6 to 8) is finished links-only. The sink reports its ``done``
and counts it as aborted. A frame whose first cell is drained does not reach the sink at all.
The reader pulses ``egress_drop`` for its port and makes its ``done`` itself at the last
read of the frame.

When the link comes back, a reader leaves drain mode only when it holds no frame. The rest
of a cut frame is still drained, and so is a frame picked in drain mode but not yet read,
because it has already left its queue. The next frame goes out whole from its first cell.
An old and a new frame are not spliced.

Each counted cell, read, drained or freed from the list, gives one ``release_valid`` with
the reader's port and the class of the queue the frame came from.

Frame done
----------

``sched.frame_done`` is the sink's ``done`` of each stream, delayed by one register, merged
with the done of frames drained from their first cell. This relies on the sink giving one
``done`` for each frame it started, sent or dropped by an abort, and none for a frame it
refused or whose cells an abort beat dropped before its start. When both kinds fall in one
cycle, the reader's done waits in a small count and goes out in the next free cycle.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Append and dequeue of the same queue in one cycle
     - The append sees the depth after the dequeue (table above). Both take effect.
   * - Pick of a queue in its refill cycle
     - Not allowed, ``queue_nonempty`` is low. The checker flags it.
   * - Pick for a stream that does not want one
     - Not allowed. The checker flags it.
   * - Starts of several streams in one cycle
     - Their pops are served one per cycle, lowest stream first, and each stream's
       ``stream_want`` stays low until its pop is issued. The lowest is issued in the
       next cycle.
   * - ``start`` in the cycle an abort beat reaches the sink
     - The frame is started, dropped by the beat and finished with the sink's ``done``.
   * - Link-drop abort beat in the cycle of a ``refuse``
     - The beat gives the frame back and the reader sends a second beat for the
       refusal.
   * - ``start`` and a data read of the tentative frame in one cycle
     - The read is tentative and joins the list, which is counted from the next cycle.
   * - Two readers read one shared cell in consecutive cycles
     - The second takes its count from the bypass register. Only the last reader frees it.
   * - Port goes down with reads in flight
     - Those cells reach the sink before the abort beat, which drops them.
   * - Port comes back before the abort beat
     - The abort beat is still sent, and the cut frame still drained.
   * - Sink done and a drained frame's done in one cycle
     - Both are reported, the second one cycle later.
   * - Free of a held cell and a counted read in P2
     - The counted read's free goes first and the held cell waits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``append_valid``
     - in
     - 1
     - Append one descriptor. Always taken. Not before ``init_done``.
   * - ``append_queue``
     - in
     - 7
     - ``8 * port + class``
   * - ``append_head_cell``, ``append_len``, ``append_fanout``, ``append_src_port``,
       ``append_tclass``, ``append_reason``
     - in
     -
     - Descriptor fields (table above)
   * - ``desc_free_count``
     - out
     - ``DESC_ID_W + 1``
     - Free descriptors, registered
   * - ``rd_valid``, ``rd_cell``
     - out
     - 1, ``CELL_ID_W``
     - Cell read in P0
   * - ``rd_data_en``
     - out
     - 1
     - 0 for a links-only read, the data bank is not selected
   * - ``rd_bank_next``
     - out
     - 4
     - Data bank of the read in the next cycle, one-hot, zero without a data read. Not
       registered.
   * - ``rd_data``, ``rd_next``
     - in
     - 512, ``CELL_ID_W``
     - Cell data and successor in P3
   * - ``rd_meta_en``
     - out
     - 1
     - Data read of a frame's first cell in P0, which also reads its meta word
   * - ``rd_meta``
     - in
     - 64
     - Meta word of the frame in P2, with ``rd_meta_en`` two cycles before
   * - ``free_valid``, ``free_cell``
     - out
     - 1, ``CELL_ID_W``
     - A cell no reader needs any more, at most one per cycle
   * - ``release_valid``, ``release_port``, ``release_tclass``
     - out
     - 1, 4, 3
     - One cell read or drained by a reader of this port, charged to this class
   * - ``stream_out``
     - src
     - ``NUM_STREAMS``
     - ``kt_cell_if`` per stream
   * - ``sched``
     - bm
     -
     - ``kt_sched_if``
   * - ``port_up``
     - in
     - ``NUM_PORTS``
     - Link state per port
   * - ``egress_drop``
     - out
     - ``NUM_PORTS + 1``
     - Pulse per frame drained from its first cell. Bit ``NUM_PORTS`` stays low.
   * - ``init_done``
     - out
     - 1
     - Count RAM cleared and descriptor pool ready

Reset
-----

A core reset empties all queues and frees all descriptors, with ``desc_free_count`` at
``NUM_DESC`` from the first cycle after reset. Frames, reads in flight and stream outputs
are dropped without a ``done`` or a drop count, because the sinks and the scheduler are
reset too. ``init_done`` rises ``NUM_CELLS`` cycles after reset ends, when the count RAM
is clear. Until then no append and no dequeue may come. Each reader leaves reset in drain
mode as if its port had been down, so no abort beat is sent to a sink that holds nothing,
and leaves it in the first cycle its port is up.

Assertions
----------

The checkers bound to the unit assert:

- Dequeue order equals append order in each queue, and the dequeued contents are those
  appended.
- No descriptor is dequeued twice or handed out while queued.
- No queue is dequeued while empty or refilling, and no append comes without a free
  descriptor.
- No cell is freed twice, and no cell is read unless a queued frame or a link read holds it.
- A stream holds no more cells than its credits, and its cells follow first and last.
- A pick reaches a reader only while it wants one, and a data read has a credit.
- An abort beat comes after all reads of its stream.
- No count passes the fan-out, and nothing is read while the count RAM is cleared.
- The descriptor popped at a start is the one the stream peeked at its pick, and the head of
  a refused frame's queue is still that descriptor.
- No ``start`` or ``refuse`` comes for a stream without a tentative frame whose cells were
  read, and never both at once.
- No cell is freed while a stream holds it for a tentative frame, and held cells are
  counted in the order they were read.

Verification notes
------------------

The egress half is tested in the buffer manager testbench (``doc/tb_bm.rst``), whose sinks
start and refuse frames as the transmit MAC Merge does. The formal harnesses
(``doc/formal.rst``) cover the queues with picks, refusals and pops at start, the reference
counts with count-only and tentative reads, and one reader with its starts, refusals, link
drops and held cells. The pops of several streams and the free slot of held cells in
``kt_bm_egress`` have no proof.
