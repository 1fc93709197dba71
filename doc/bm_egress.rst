Buffer manager, egress half
===========================

``kt_bm_egress`` holds the descriptor queues of the buffer manager and everything that reads
frames out of the shared buffer. The top of ``kt_bm`` appends one descriptor per cycle to a
queue, the egress scheduler dequeues one per cycle into a stream, and each stream's reader
walks the frame's cell chain through the cell read port of ``kt_bm``, one cell read per
cycle for all streams together. Readers free cells through a per-cell reference count, and
a port whose link is down drains its queues through the same readers without reading data.

The unit is built from these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kt_bm_egress``
     - Read pipeline, stream outputs, frame-done merge, link state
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
contents give the scheduler ``queue_head_len`` without a RAM read, and a dequeue hands the
head contents to the reader in the same cycle.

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
cell, cells left to read, descriptor fields) and one dequeued next frame.

``stream_want`` is high while the next slot is empty and the reader is idle or has at most
two reads left on its current frame. A dequeue loads the current frame if the reader is
idle or issues its last read in that cycle, and the next slot otherwise. When the last read
of a frame is issued, the next frame moves up at once. Its first cell comes from the
descriptor and can be read in the next grant without waiting for the link of the frame
before.

A reader asks for a read when it has the cell number and, for a data read, a credit.
Within a frame the next cell number arrives with ``rd_next``, which limits a stream to one
cell read in five cycles inside a frame, about 72 M cells/s against the 19.5 M cells/s of a
10 Gb/s stream. A stream starts with ``TX_CELL_CREDITS`` credits, spends one per data
read at issue and gets one back with each ``credit`` pulse of the sink.

Read arbiter and pipeline
-------------------------

The arbiter grants one of the requesting streams per cycle into a register. Express streams
(even numbers below the CPU stream) win over the others. Within each group the grant goes
round robin from the stream after the last one granted in that group. A stream granted in
one cycle is masked in the next, because its request does not yet show the read.

In the cycle of arbitration the arbiter gives the data bank of the read it grants as a
one-hot word (``rd_bank_next``), zero for a links-only read. ``kt_bm`` registers it and
steers its cell write of the cycle after the read away from that bank. A requesting reader
keeps its cell number and drain mode until its read is issued, so the bank taken at
arbitration is the bank that is read.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - A
     - Arbitration from the readers' registered state, ``rd_bank_next``, grant registered
   * - P0
     - ``rd_valid``, ``rd_cell`` and ``rd_data_en`` of the granted reader. The reader takes a
       credit and steps. The count RAM is read for a shared cell.
   * - P1
     - ``kt_bm`` reads the data bank and the link RAM. The count is raised and written back.
   * - P2
     - ``kt_bm`` registers the data and the link. The meta word of a first cell arrives
       and is held for a cycle. ``free_valid``, ``release_valid`` and ``egress_drop`` are
       driven.
   * - P3
     - ``rd_data`` and ``rd_next`` arrive. The link goes back to the reader.
   * - P4
     - The cell is in the stream output register (``valid`` of its stream)

Because only one cell is read per cycle, cell data and the first-cell fields sit in one
output register shared by all streams, and only ``valid`` and ``abort`` are per stream. The
frame's ``meta`` word is loaded only with a first cell.

Latency
-------

A dequeue that reaches an idle reader with credit, and wins the arbiter at once, shows its
first cell at the stream six cycles after ``deq_valid`` (16.7 ns at 360 MHz). With the two
cycles from ``stream_want`` to ``deq_valid`` in the scheduler that is eight cycles. An
express stream waits in the arbiter for at most the other express streams, one cycle each.

Reference counts and frees
--------------------------

A cell of a frame with fan-out 1 is freed at P2 of its read. For a larger fan-out the count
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
holds, returns their credits, ends an open mPacket with /E/ and forgets a cut frame. From
then on the reader drains: it reads links with ``rd_data_en`` low, needs no credit, sends
nothing to the sink and frees through the same count logic as a transmitted cell. The
scheduler keeps dequeuing for a down port until all of its queues are empty. The CPU
stream does not go down.

A frame cut by the link drop (for example a 24-cell pMAC frame stopped after cell 5 while
the sink still holds cells 6 to 8) is finished links-only. The sink reports its ``done``
and counts it as aborted. A frame whose first cell is drained does not reach the sink at all.
The reader pulses ``egress_drop`` for its port and makes its ``done`` itself at the last
read of the frame.

When the link comes back, a reader leaves drain mode only between frames. The rest of a cut
frame is still drained, and the next frame goes out whole from its first cell. An old and
a new frame are not spliced.

Each cell read or drained gives one ``release_valid`` with the reader's port and the class
of the queue the frame came from.

Frame done
----------

``sched.frame_done`` is the sink's ``done`` of each stream, delayed by one register, merged
with the done of frames drained from their first cell. This relies on the sink giving one
``done`` for each frame whose first cell it received, sent or dropped by an abort. When
both kinds fall in one cycle, the reader's done waits in a small count and goes out in the
next free cycle.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Append and dequeue of the same queue in one cycle
     - The append sees the depth after the dequeue (table above). Both take effect.
   * - Dequeue of a queue in its refill cycle
     - Not allowed, ``queue_nonempty`` is low. The checker flags it.
   * - Dequeue for a stream whose next slot is full
     - Not allowed, ``stream_want`` is low. The checker flags it.
   * - Two readers read one shared cell in consecutive cycles
     - The second takes its count from the bypass register. Only the last reader frees it.
   * - Port goes down with reads in flight
     - Those cells reach the sink before the abort beat, which drops them.
   * - Port comes back before the abort beat
     - The abort beat is still sent, and the cut frame still drained.
   * - Sink done and a drained frame's done in one cycle
     - Both are reported, the second one cycle later.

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
- A dequeue reaches a reader only while it wants one, and a data read has a credit.
- An abort beat comes after all reads of its stream.
- No count passes the fan-out, and nothing is read while the count RAM is cleared.

Verification notes
------------------

The unit testbench of ``kt_bm`` is not written yet. The egress half was run with the egress
scheduler in a scratch testbench that models the cell RAM and link RAM of ``kt_bm`` and the
transmit sinks, with all checkers on. It covered unicast and multicast traffic with random
sink rates, marking changes under load, six link drops in mid-traffic, the 24-cell cut
frame above, a throughput run at one cell per 12 cycles on seven streams, and a core reset
in mid-traffic followed by a register read in the first cycle. Frame contents, per-queue
order, frees and per-port accounts (sent, drained and aborted frames against appends) were
checked against the model in the testbench.
