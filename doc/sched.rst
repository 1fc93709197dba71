Egress scheduler
================

``kt_egress_sched`` chooses the next frame of each egress stream. Each port has eight
queues, one per traffic class, and each queue is marked express or preemptable. The eMAC
stream of a port serves its express queues and the pMAC stream its preemptable ones. It
picks the highest class (class 7 first) among the queues that are non-empty, whose gate is
open, whose head frame fits before its gate closes, and whose shaper allows it. The CPU
port has eight queues and one stream, which serves them by class alone. Every port has a
gate control list that sets its eight gates and MM_CTL HOLD over PTP time, and two
credit-based shapers.

A frame leaves its queue when it starts, not when it is picked. The pick hands the head
frame to the stream's reader in the buffer manager, which fetches its first cells. The
transmit MAC Merge checks the frame again when it is about to start it, and either starts
it or refuses it. A refused frame stays at the head of its queue and the stream picks
again.

Schedule time
-------------

The scheduler works in whole nanoseconds of PTP time, ``sched_time_t`` (64 bits, seconds
times 10^9 plus nanoseconds, fraction dropped). One converter turns ``now`` of the time
bus into this form for every port, and the fit checks of each port read a copy of it from
registers of their own, which hold the same value in every cycle in which the checks of
the port run (see the fit checks below). A base time written by software as seconds and
nanoseconds is converted once when its list is armed. All later sums and comparisons are
plain binary, so entry times carry no rounding.

We write ``T(n)`` for the PTP time after core edge ``n`` (``doc/time.rst``) and say that a
scheduled time ``S`` is *reached* at the first core edge ``n`` with ``T(n) >= S``. Every
gate change, HOLD edge and timed apply below takes effect at the edge at which its time is
reached, so it is seen on the outputs in the cycle after that edge. Tests allow one core
cycle either way.

The time bus is two cycles late and the converter (``kt_egress_sched_clock``) adds six
register stages, so it advances its result by nine increments. It measures the increment
as the difference of consecutive values of ``now``, from the fraction and the low nine bits
of the nanoseconds, which never jump at a second boundary because 10^9 is a multiple of
2^9. The fraction is kept to the last add, so the value that a register samples at edge
``n`` is exactly the whole nanoseconds of ``T(n)`` while the increment is steady. For nine
cycles after a rate change it can be off by nine times the change of the increment, which
moves it by one nanosecond only where ``T(n)`` is that close to a whole nanosecond. The
first value after a step comes with the converter's ``step`` pulse, eight edges after the
step is in ``T``, and the lists stop at the next edge. In ``make test-sched_gcl`` the
converter matched ``T(n)`` at every edge but the ten after each rate change or step, which
are not checked, and every gate change and HOLD edge took effect at exactly the edge at
which its time was reached.

Gate control lists
------------------

Each port has two banks of ``GCL_DEPTH`` entries (16 to 256, default 256) in one RAM
behind the RAM wrapper. One bank is operational and the other administrative. An entry
holds the eight gate states (bit ``c`` set: the gate of class ``c`` is open), an operation
and an interval in nanoseconds.

.. list-table::
   :header-rows: 1

   * - Operation
     - Code
     - Effect
   * - ``SET_GATES``
     - 0
     - Sets the gate states.
   * - ``SET_AND_HOLD``
     - 1
     - Sets the gate states and starts an express window.
   * - ``SET_AND_RELEASE``
     - 2
     - Sets the gate states and ends the express window.
   * - reserved
     - 3
     - Treated as ``SET_GATES``.

Software writes the administrative bank entry by entry, sets its base time, cycle time
and length, and writes ``ARM``. At the base time ``B`` the banks swap, exactly when ``B`` is
reached, and the new list starts at entry 0. The old list is cut there in whatever entry
it is. We do not extend the old cycle (the cycle time extension of IEEE 802.1Q is zero).
An express window of the old list ends at the switchover, and the new list is inside a
window only from a ``SET_AND_HOLD`` entry of its own.

Arming is refused, and ``GATE_STATUS`` flags why, in these cases:

* ``B`` is less than ``ARM_LEAD_NS`` (4,096 ns) after the time at the arming write, so the
  lookahead could not read across it (``ERR_PAST``). The time is taken when the write
  reaches the port's gate list, a few core cycles after the register access, or up to eight
  cycles later while a base time written just before is still being converted. A base time
  within a few cycles of the limit can therefore be accepted or refused. Finding the next cycle start of a
  base time in the past would need a divide, so software must give a future base time.
* The cycle time is zero, or the length is zero or above ``GCL_DEPTH`` (``ERR_CONFIG``).
* A list is already armed (``ERR_BUSY``). ``STOP`` cancels it.

While a list is armed, writes of entries to the administrative bank are ignored and flag
``ERR_BUSY``, because that bank is being read ahead.

Within a running list, cycle ``k`` starts at ``B + k x CYCLE_TIME``, and entry ``i`` of a
cycle starts at the cycle start plus the intervals of entries 0 to ``i - 1``. Both are
running sums, so no error builds up over cycles.

* If the intervals add up to less than the cycle time, the last entry's states hold until
  the next cycle starts.
* If they add up to more, the entry in progress at the next cycle start is cut there and
  the rest of the list is skipped in that cycle.
* An entry with an interval of zero is skipped and has no effect.

A list whose intervals are all zero still switches over at ``B``. It ends any express
window there and leaves the gates in the states they had at ``B`` until it is stopped or
the next list takes over. While it runs, ``ENTRY`` of ``GATE_STATUS`` reads 0 and
``GATE_DEFAULT`` does not reach the gates.

While no list runs and none is armed (after reset, after ``STOP`` or after a step), the
gates take ``GATE_DEFAULT`` (reset 0xFF, all open), HOLD from the schedule is released, and
the fit checks see no gate close and no express window, which is the behavior of release 1.
An armed list is read ahead before its base time even when no list runs, so the fit checks
and the scheduled HOLD see its first gate closes and its first window while the gates
still take ``GATE_DEFAULT``. A ``STOP`` and a write of ``GATE_DEFAULT`` take effect within
a few core cycles, and no fit check can foresee them, so a frame already started can run
on past a gate that they close.

A step of the PTP time (the ``step`` pulse of the time bus) stops the running list and
cancels an armed list on every port, and flags ``STEP_STOP`` where a list was running or
armed. Entry times are in PTP time,
and finding the entry that covers the stepped time would need a divide or a search of the
list, so software arms the list again after a step. A rate change does not disturb the
list.

Lookahead and walker
--------------------

A lookahead reader per port is the only reader of its list RAM. It computes the start time
of each entry as above and keeps the next ``LOOKAHEAD_ENTRIES`` (8) entries, with their
start times, in registers, reading one entry every three core cycles (five where a start
crosses a multiple of 2^32 ns). Each entry is registered from the RAM with its sums before it
is buffered. It reads no entry that starts ``ARM_LEAD_NS`` (4,096 ns)
or more after the time, so no buffered entry can start at or after the base time of a list
that arming still accepts. When a list is armed it reads across the base time into the new
list, so the first entries of the new list are in the buffer before ``B``.

Entries with an interval of zero are neither read nor buffered, and they cost the reader no
time. A bit per RAM entry, written a cycle after the entry, marks an interval of zero.
While an entry is read, the next entry of the list whose interval is not zero is found from
these bits in two register stages (the groups of 16 entries that hold one, then the first
of them in the first such group), and if there is none the entry read is the last of its
cycle. At a switchover the first such entry of the new list is found in the same way,
within the cycles in which the reader waits for its compares to follow the base time.

The walker takes entries from the head of that buffer. When the start time of the next
entry is reached, it loads the entry's gate states and operation, so ``gates`` and the
scheduled HOLD change on that edge. Two entries that start on one edge take effect in that
edge in list order, so only the later one is seen. A third entry that starts within the same
core cycle takes effect one edge late. The switchover takes effect with the first entry of
the new list, which starts at ``B``. A list whose intervals are all zero has no entry to
buffer, so the lookahead buffers a marker at ``B`` in its place, which switches the walker
over and keeps the gates. Its reader is then parked at ``SCHED_TIME_NEVER``, so it reads
nothing more, the close times, ``W`` and ``H`` are ``SCHED_TIME_NEVER``, and a list armed
after it is read at once. ``make test-sched_gcl`` checks such a list with and without a
list running before it, for a port and for the stream list (tests ``all_zero`` and
``all_zero_running``).

From the buffer the lookahead derives, every cycle and for each port:

* for each class, the close time: the start of the first buffered entry that closes its
  gate, or the start of the entry after the last one buffered if none does, so that
  gating errs on the closed side,
* the window start ``W``: the start of the express window in progress, or of the next
  ``SET_AND_HOLD`` entry outside a window, or the end of the buffer if none is buffered,
* the HOLD time ``H = W - GUARD_BAND``.

The close times and ``W`` are registered from the buffer and the walker of the cycle
before, and ``H`` one cycle after ``W``. While a list runs they only move later, so an older
value errs on the closed side and the scheduler's three cycles need nothing added for
them. While no list runs and none is armed, all three are ``SCHED_TIME_NEVER``.

The parts of ``H`` that span the whole width of ``W`` (its high bits less one and its
compares with ``SCHED_TIME_NEVER`` and zero) are found from the same registers as ``W`` and
registered with it, so the stage of ``H`` adds only the subtract of the guard band from the
low 12 bits and a select, and no cycle is added to ``H``.

The horizon that the fit checks need is the longest frame (1,542 octets with preamble,
FCS and IPG, 1,233.6 ns) plus ``TX_LEAD_NS`` plus the largest guard band that software
may set. The walker keeps the entry in progress in its own registers, so the buffer holds
eight entries ahead of it, and the least horizon is eight intervals less the time to refill
the buffer. Entries of at least 225 ns keep a horizon of 1,789 ns, which covers a guard
band of up to 443 ns. The read limit caps the horizon at about 4,070 ns. Shorter entries
are allowed, and then frames near the end of the buffer are refused that would have
fitted.

.. list-table:: Least horizon over 200 entries of one interval (``make test-sched_gcl``, test ``horizon``)
   :header-rows: 1

   * - Interval (ns)
     - Horizon (ns)
   * - 200
     - 1,589
   * - 225
     - 1,789
   * - 230
     - 1,827
   * - 256
     - 2,035
   * - 512
     - 4,073

HOLD and guard band
-------------------

An express window runs from a ``SET_AND_HOLD`` entry to the next ``SET_AND_RELEASE``
entry. The scheduled HOLD of a port rises when ``H = W - GUARD_BAND`` is reached and falls
when the window ends. When the next window's ``H`` is reached before the current window
ends, HOLD stays high. ``mm.hold`` of the port is the scheduled HOLD or the ``HOLD`` bit of
``MM_CTL``.

HOLD rises on time when the window's ``SET_AND_HOLD`` entry is buffered at least three edges
before the edge at which ``H`` is reached (``W`` is found from the buffer, ``H`` one edge
later, and HOLD compares it with the time). The lookahead keeps eight entries ahead of the
walker's entry in progress, reads one entry every three core cycles and skips entries of
interval zero without a read. Counting only entries whose interval is not zero, the
window's entry ``k`` is therefore read when entry ``k - 8`` takes effect and is buffered
three edges later, so HOLD rises at the later of two edges:

* the edge at which ``H`` is reached,
* the sixth edge after the one at which entry ``k - 8`` takes effect.

HOLD thus rises on time when entry ``k - 8`` starts at least six core cycles (16.7 ns)
before ``H``, that is when at most seven entries start after ``H - 16.7 ns`` and before
``W``. One entry past that bound, with eight entries in that span, entry ``k - 8`` starts
after ``H - 16.7 ns`` and HOLD rises late, at the sixth edge after that entry takes effect.
Where entry ``k - 8`` starts at ``H``, for example, HOLD rises six core cycles after ``H``
is reached. This holds while the reader keeps up with the walker, which it does when the
entries before ``k - 8`` last at least three core cycles each (five where a start crosses a
multiple of 2^32 ns). A guard band within about 25 ns of ``ARM_LEAD_NS`` delays the read of
entry ``k`` by the read limit as well. ``make test-sched_gcl`` checks a list at the bound
and one entry past it (tests ``hold_bound`` and ``hold_past``), and lists at the bound with
entries of interval zero between entry ``k - 8`` and the window's entry: one just before
it with guard bands of 288 and 285 ns (entry ``k - 8`` 17 and 20 ns before ``H``), four in
a row, one at each end of the list, and one at the end of a list and two at the start of
the next across a switchover (tests ``zero_hold``, ``zero_hold_285``, ``zero_run``,
``zero_ends`` and ``zero_switch``). HOLD rises at the edge at which ``H`` is reached in
every cycle of each.

The next window is found two cycles behind the walker, so after a window that lasts a
single core cycle HOLD can stay high for one more cycle.

The guard band must cover the longest time from the edge at which HOLD rises to the last
preemptable octet on the pins. That is the HOLD register and the transmit MAC Merge's
reaction (two core cycles, 5.6 ns), ``TX_LEAD_NS`` (112 ns, the octets that the transmit
MAC Merge runs ahead of the pins at worst), and the longest run that cannot be cut,
sent whole. That run is a resumed remainder or a frame of ``123 + 64 x addFragSize``
octets, with its 8 octets of preamble, SMD-C and fragment count ahead and its /T/ after.
The smallest safe guard band is therefore::

    GUARD_BAND_MIN = 5.6 + 112 + (132 + 64 x addFragSize) x 0.8 ns
                   = 223.2 ns + 51.2 ns x addFragSize

which is 224, 275, 326 and 377 ns rounded up for ``addFragSize`` 0 to 3. HOLD rises at the
first edge at which ``H`` is reached, up to one core cycle after ``H``. The formula leaves
that cycle out, because ``TX_LEAD_NS`` exceeds the worst lead worked out from the transmit
MAC Merge (85.6 ns, ``doc/tx_mm.rst``) by far more. The reset value
of ``GUARD_BAND`` is 384 ns, safe for every ``addFragSize``. With preemption not active,
HOLD has no effect on the port and the fit checks below keep preemptable frames out of
the window instead.

Fit checks
----------

Every fit is judged at the pins. For a frame of ``L`` stored octets the wire time is
``F(L) = (L + 24) x 0.8 ns`` (preamble and SMD 8, FCS 4, IPG 12), rounded up to whole
nanoseconds. The octet time is multiplied as 205/256 ns, which errs long. The projected
end of the frame is::

    E = now + TX_LEAD_NS + wait x 0.8 ns + F(L)

where ``wait`` is ``mm.wait_octets`` of the frame's stream at the pick, and zero at the
start check, which the transmit MAC Merge makes when nothing is ahead of the frame but its
own lead. ``C`` is the close time of the queue's class and ``W`` and ``H`` are as above.
The frame fits when:

* express queue, or preemptable queue while preemption is not active: ``E <= C``, and for
  a preemptable queue also ``E <= W``;
* preemptable queue while preemption is active: ``E <= C`` and ``E <= H``, or else
  ``H < C``, the frame can be cut (``L + 4 >= 124 + 64 x addFragSize``) and its first
  legal cut is on the pins before HOLD rises,
  ``now + TX_LEAD_NS + wait x 0.8 ns + (68 + 64 x addFragSize) x 0.8 ns <= H``.

The gate of the class must also be open at that cycle. Once a frame has started, the
remainder of a cut frame resumes after RELEASE whatever the gates, because gates govern
only the start of a frame. The CPU stream and the queues of a port that is down are not
gated and always fit. The scheduler computes both checks from registered times up to
three cycles old, and adds three core cycles (9 ns) to ``E`` to cover them. The head
lengths and the transmit side's figures are registered once more on entry, so they are
a cycle older than the times.

The checks of a port run only while it has something to judge, that is while one of its
queues holds a frame or one of its streams has a frame out (picked and not yet done or
refused). In every other cycle all their registers hold, so an idle port switches none of
them. The port's copy of the schedule time is held with them. The gate lists, the
scheduled HOLD and the time converter are never held, so no gate change or HOLD edge
moves. Each stage is enabled by that condition of the cycle whose inputs it carries, so a
verdict is exactly the one that free-running checks would give whenever the condition held
in the cycle of its head lengths, three cycles before the verdict is used. The port's
verdicts are marked valid in those cycles, and the pick of a port that is up waits for
them. A frame that reaches an empty port is therefore eligible three core cycles (8.3 ns)
after its ``queue_nonempty`` rises, and its pick leaves five cycles after it instead of
two. A backlogged port keeps its checks running, so line rate is not affected. The start
permit and the refill rule read verdicts only while a frame of the port is out, when the
checks always run. The wait adds at most 8.3 ns to an express frame that finds its port
idle, against a target of 600 ns. In the express latency test every egress port is busy,
so the checks keep running there. Over its 72 express frames it gave a worst of 308.6 ns
and a mean of 296.5 ns (``make test-top``, latency).

``start_ok`` of a stream is registered every cycle for the stream's picked queue. It is set
when the gate of the class is open, the start check passes and the class's shaper allows
it, and it is also set when the stream has no picked frame or the port is down. By the
pick rule of the shapers below, a shaped frame is refused for its credit only after an
apply of its shaper's settings.

Commit at start
---------------

A stream takes a new pick only when its reader wants one (``stream_want``), which is
when the stream's previous frame has started and has at most two cells left to read. So
a queue never has more than one frame picked and not started, and a lower class cannot
slip in between the frames of a backlogged higher class.

.. list-table::
   :header-rows: 1

   * - Step
     - Unit
     - Work
   * - pick
     - scheduler
     - ``deq_valid`` with stream and queue. The queue keeps its head.
   * - fetch
     - buffer manager
     - The reader takes the head descriptor from the queue's head cache and reads cells
       as credit allows, without counting or freeing them.
   * - check
     - transmit MAC Merge
     - When the frame is about to start, it samples ``start_ok`` of the stream, which the
       scheduler computes every cycle for the stream's picked queue.
   * - start
     - transmit MAC Merge, buffer manager
     - ``start`` of the cell interface. The queue pops its head, the reader counts and
       frees the cells it has fetched and goes on normally, and the scheduler sees
       ``frame_start``.
   * - or refuse
     - transmit MAC Merge, buffer manager
     - ``refuse`` of the cell interface. The reader stops, waits for its reads in flight
       to reach the sink and sends an abort beat. The sink drops every cell of the frame
       up to that beat and returns their credits. The scheduler sees ``frame_refused`` and
       the queue is eligible again at once.

A refused queue is eligible again as soon as its head frame passes the pick check with
the time then current. There is no bar that waits for a gate change, because a queue kept
out of a window by HOLD alone may never see its gate change. A refusal costs one fetch of
at most ``TX_CELL_CREDITS`` cells. A reader whose port goes down before its frame started
gives the frame back in the same way. A port that is down drains its queues through its
readers, and there the pick itself is the start.

The loop from one frame's start to the next frame's first two cells in the transmit MAC
Merge (want, pick, peek, reads) must stay under the 24 core cycles of a 64-octet frame on
the wire, so release 1's line-rate tests still pass.

Credit-based shapers
--------------------

Each port has two shapers, each assigned to one of its classes by ``CBS_CTL``, with an
idle slope, a send slope and the high and low credit limits of IEEE 802.1Q. The credit is
a signed count of bits with 12 fraction bits. Every core cycle the credit of an enabled
shaper changes as follows:

* it falls by ``SEND_SLOPE`` for every octet that the transmit MAC Merge sends for the
  class (``mm.sent_octets`` with ``sent_class``), with the preamble, SMD, fragment count,
  MCRC, /T/ and IPG of the class's mPackets counted,
* it rises by ``IDLE_SLOPE`` while an mPacket of the class is in progress
  (``mm.sent_busy`` with ``sent_class``), and otherwise, while the class's gate is open,
  when the queue holds a frame or the credit is negative, and then not above 0 while the
  queue is empty,
* it is held in the other cycles, except that a positive credit is reset to 0 when the
  queue is empty, no mPacket of the class is in progress and the gate is open,
* it is clamped to ``LO_CREDIT`` and ``HI_CREDIT``.

The credit rises during a transmission as well and the octets take off the full port rate,
so that over a transmission of ``t`` the credit changes by ``(idleSlope - portTransmitRate)
x t``, the send slope of IEEE 802.1Q. The transmit MAC Merge runs ahead of the pins by up
to its FIFO, so a rule that counted the send slope only while the controller is busy would
give a class slightly more than its idle slope. Counting the octets and the idle slope
apart keeps the long-run rate of a backlogged class exactly at its idle slope. The fall
of a cycle is taken after its rise, hold or reset, so a rise that stops at 0 is still
followed by the fall of the same cycle. The transmit MAC Merge reports octets only while
``sent_busy`` is asserted, so in the switch every fall comes with a rise.

``IDLE_SLOPE`` is given per core cycle and ``SEND_SLOPE`` per octet, so software sets
``IDLE_SLOPE = idleSlope x 2.7778 ns`` and ``SEND_SLOPE = portTransmitRate x 0.8 ns`` (8 bits
at 10 Gb/s), both in bits. The class is eligible while its credit is not negative. When
both shapers name one class, shaper 0 governs and shaper 1 is ignored. The update is
pipelined over three cycles (the transmit reports registered, the fall of the credit, the
credit), and eligibility is taken from the registered credit.

A shaped class (one governed by an enabled shaper) of a port that is up is picked only
when its credit is settled and not negative. The credit is settled when no frame of the
class is out on either stream of the port (picked and not yet done or refused) and
``sent_busy`` with the class's ``sent_class`` was low in each of the two cycles before, so
that the credit holds every octet reported for the class. From the pick to the start the
credit can then only rise, so the start check never refuses a shaped frame for its credit.
The one exception is a shaper whose settings are applied between the pick and the start.

While a shaped class waits only for its credit to settle, its credit is not negative, the
other stream of the port has no frame of the class out and the class would otherwise be
eligible (non-empty, marking, gate, fit), its stream takes no lower class. Once the credit is settled the stream picks the class if the credit is still not
negative, and otherwise the highest eligible class. A shaped class whose credit is negative
while it settles does not hold its stream back. A backlogged shaped class therefore has
one frame out at a time, and the next is picked when the frame before has been sent. Where
the credit is not negative while it settles, that costs the stream the pick and fetch of
its next frame on the wire (the loop of commit at start below), and it never costs a
refusal.

Timed apply
-----------

Shadowed registers (queue marking, guard band, shaper settings and those of the other
units) take effect on ``CFG_APPLY``, or when a time armed in the host unit is reached
(``doc/regs/host.rst``). A base time of a gate list and a timed apply at the same time take
effect on the same edge, so a set of queue markings and shaper settings can change together
with a list.

Pick pipeline
-------------

The scheduler issues at most one pick per cycle over the whole switch, in two stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - For each stream that wants a frame and has room in its frames-out list, the highest
       eligible class, registered. The stream waits instead when a higher class is held
       back by the refill after a start.
   * - B
     - One stream among the candidates, express streams first and round robin within the
       express group and within the rest, registered as ``deq_valid``, ``deq_stream`` and
       ``deq_queue``.

A queue is eligible for a stream when it is non-empty, its active marking matches the
stream, the other stream of the port has no frame of that class out, its gate is open, its
head frame fits, and its shaper allows it, that is its credit is settled and not negative
where the class is shaped, and the fit checks of the port are valid. A pick reaches the
buffer manager two cycles after the ``stream_want`` and ``queue_nonempty`` it was made
from, or five after a port's first ``queue_nonempty`` while its fit checks were held. The
buffer manager shows the effect of a pick on ``stream_want`` and of a start on
``queue_nonempty`` and ``queue_head_len`` one cycle later, and the fit checks take three
more cycles to follow a new head. Stage B therefore holds back a candidate for a stream or
queue picked in either of the last two cycles, and for a queue whose frame started in the
cycle before. It holds back a queue whose frame started two to four cycles before only
when stage A could not be sure of the new head, that is when the longest frame (1,518
stored octets, not cut) would not have fitted, so a backlogged queue without a gate close
in sight keeps line rate. A start in the present cycle needs no hold-back, because the
buffer manager keeps ``stream_want`` of the started stream low in that cycle and the
frames-out list of that stream keeps the other stream off the class. Stage B also holds
back a candidate whose gate has closed since stage A.

A started queue refills its head in the next cycle and shows ``queue_nonempty`` low for
that cycle. A one- or two-cell frame can make its stream want the next pick in that same
cycle, and stage A would then see only the lower classes. Stage A therefore ranks a queue
whose frame started in the cycle before as if it were non-empty, provided it is otherwise
eligible for the stream (marking, the other stream's frames out, gate, fit and shaper). If
such a queue is the highest, the stream takes no candidate in that cycle and takes the
queue's next head in the cycle after. This costs no line rate, because the queue could not
be picked from the refill cycle in any case. The rule checked is that no stream is given a
lower class while a higher class of that stream was held back only by such a refill and
holds a frame once the refill is done. A shaped class that waits for its credit to settle
ranks in stage A in the same way (see the shapers above).

Marking changes
---------------

``QUEUE_MODE`` is shadowed, and a new marking becomes active on the apply pulse. A frame
taken by one stream may still be in its reader or in the transmit MAC Merge, possibly cut
and waiting to resume, when its queue moves to the other stream. To keep each class in
order, a stream keeps a list of the classes of the frames it has picked and not yet
finished, in pick order. ``frame_done`` or ``frame_refused`` of the stream removes the
oldest. A queue is not served by its new stream while its class is in the list of the
other stream of the port. The list has eight entries, and a stream with a full list is not
given another frame.

A pick made from the old marking can reach stage B in the cycle after the change. It is
then the most recent pick of its queue, and stage B holds the queue back from the new
stream until the list shows it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Apply pulse while a pick of the changed queue is in stage B
     - The pick is issued to the old stream and the queue waits for its ``frame_done``.
   * - ``frame_done`` and a pick of the same stream in one cycle
     - Both take effect in the frames-out list.
   * - ``start`` and a change of ``start_ok`` in one cycle
     - The transmit MAC Merge acts on the ``start_ok`` it sampled, so the frame starts.
       The permit errs on the closed side by the three cycles above.
   * - Base time reached and an entry write in one cycle
     - The write is to the bank that was administrative before the edge and is ignored
       with ``ERR_BUSY``, because the list was still armed.
   * - ``ARM`` and ``STOP`` written one after the other
     - Each takes effect in order, ``STOP`` one cycle after its write and ``ARM`` when it is
       answered.
   * - Step pulse and a base time reached in one cycle
     - The step wins: both lists stop and ``STEP_STOP`` is set.
   * - Write of ``QUEUE_MODE`` and ``CFG_APPLY`` in one cycle
     - Cannot happen, because the host sends one request at a time.

Stream gate list
----------------

The scheduler also runs the stream gate list, whose lines the classifier's stream gates
follow (``doc/streams.rst``). It is one more instance of ``kt_egress_sched_gcl``, built
with ``STREAM_LIST`` set, and it takes the same schedule time and step pulse as the port
lists. It has two banks of ``GCL_DEPTH`` entries, base time, cycle time, arming, ``STOP``,
``GATE_DEFAULT`` (reset 0xFF, every line open) and the stop on a step, all as above. Its
eight gate bits are the eight lines, bit ``l`` for line ``l``. Its registers are in a
block of their own at 0x1800 (``doc/regs/sched.rst``). Its error flags raise event 2 of
the window and its switchovers event 3.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``stream_lines``
     - out
     - 8
     - Line states, driven straight from the walker's gate register.

A line therefore changes at the edge at which its entry's time is reached, exactly as the
gates of a port do, and the classifier registers it once more. With ``STREAM_LIST`` set the
block differs from a port's list as follows:

* The operation of an entry is not stored, so the list never opens an express window, and
  its HOLD is tied low.
* There is no ``GUARD_BAND`` register, and the apply pulse is not connected.
* The close times, window start and HOLD time are left unloaded, and synthesis removes the
  logic that derives them.

As in the port lists, the time limits of the reader (``now_lead_q``, ``read_limit_1_q``,
``read_limit_q``) and the reader's compares are held while no list runs, is armed or waits
for its arming, so every register of a stopped stream list stays still. The limits start
again with the ``ARM`` write. Arming decides at the earliest one cycle after that write,
from the time of the write's own cycle, and the reader's first read comes at least five
cycles after it, so both see the values that free-running limits would give.

The stream list adds one list RAM to the scheduler. The whole-switch synthesis in
``doc/synthesis.rst`` holds the scheduler with the stream list, and ``doc/layout.rst``
gives the layouts of the tree's RTL.

Reset
-----

A core reset clears both copies of the marking (all queues express), releases HOLD on
all ports, stops every list (gates at ``GATE_DEFAULT``, reset 0xFF), clears the shaper
credits to zero and empties the frames-out lists. No pick is issued until the buffer
manager reports a non-empty queue.

Assertions
----------

The checker bound to the scheduler asserts that each pick is for a stream that wants a
frame and a non-empty queue of the stream's port, that no queue is served by one
stream while the other stream of its port has a frame of that class out, that no
``frame_done`` or ``frame_refused`` comes for a stream with no frame out, that each pick
of a gated queue is for an open gate, that the fit checks of a port run while one of its
streams has a frame picked, and that a register ack follows a request. It keeps
per-stream lists of its own, apart from the design's.

Unit testbench
--------------

``make test-sched`` runs ``kt_egress_sched`` alone at two ports and 16 list entries
(``dv/tb/sched``). The PTP time starts 150 us before the low 32 bits of the schedule time
wrap, so the longer tests cross that boundary. The testbench holds a model of the buffer
manager side (queues with head lengths, ``stream_want``, starts one cycle after the
transmit side's decision, refusals two cycles after it, dones at the end of the frame) and
of each port's transmit side (one wire without cuts, ``wait_octets``, the sent reports, and
a start or a refusal from ``start_ok`` once a picked frame has been fetched). Lists and
shapers are programmed through the register bus.

A cycle model in the testbench checks, in every cycle:

* the valid state of every port's fit checks, from the queues and frames out of three
  cycles before,
* the fit verdicts of every queue of a port whose checks are valid, from the close times,
  window start and HOLD time of the port's list of two cycles before and the head lengths
  and transmit figures of three cycles before, recomputed with exact arithmetic,
* ``start_ok`` of every stream,
* the class of every pick against the highest eligible class that stage A had, with no
  pick while that class is shaped and its credit is settling, that the gate is open at
  stage B, and that the frame handed over fits,
* both credits of every port against a model of the shaper rules, and ``CREDIT`` reads,
* the gates of every port against the list as programmed, one cycle either way,
* the stream lines against the gate list model (``dv/model/sched/kt_gcl_model.cpp``, called
  from the testbench), with no tolerance: after edge ``n`` they are the model's lines at
  ``T(n)``. The check is skipped at the edge at which a step is in ``T`` and the eight
  edges after it, while the converter passes the step on.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - ``registers``
     - Error answers, read back of shaper and entry registers, an arming in the past
     - 675 checks, no error
   * - ``gates``
     - Lists with express windows on both ports, preemption active on one, random traffic,
       the reported wait zero in some periods
     - 3,272,164 checks, 567 starts, 41 refusals each picked again, no error
   * - ``refuse``
     - A list that closes classes 4 to 7 for 300 ns of every 2 us, the reported wait zero
     - 1,118,730 checks, 240 starts, 8 refusals each picked again, no error
   * - ``rv2_3``
     - RV2-3: classes 2 and 3 of one pMAC stream backlogged with two-cell frames
     - 571 starts, class 2 never picked while class 3 held a frame
   * - ``shaper``
     - RV2-5 on one port (1 Gb/s, 1,000 octets every 10 us) with a second shaper on the
       same class, a 0.5 Gb/s shaper under random traffic and a list on the other port
     - 3,792,459 checks, credit 0 before each RV2-5 frame, each RV2-5 frame picked at
       most 6 cycles after it arrived (3 of them for the fit checks of the idle port), no
       error
   * - ``shaper_backlog``
     - Class 6 of one eMAC stream shaped at 2 Gb/s and backlogged with frames of 60 to
       1,518 octets, under a backlogged class 1 and occasional frames of class 7
     - 1,772,685 checks, 321 starts, 48 of class 6 at 1.994 Gb/s, no refusal, no error
   * - ``stream_lines``
     - A stream list in which every line opens and closes, with an entry of zero interval,
       operations that must have no effect and intervals short of the cycle, then a
       switchover to a list whose intervals run past its cycle, ``GATE_DEFAULT`` written
       while it runs, ``STOP`` and a new ``GATE_DEFAULT``
     - 31,322 line checks, 106 line changes as in the model, two switch events on event 3,
       no port event, no register of the stopped list moved in 3,000 cycles, no error
   * - ``stream_step``
     - A stream list stopped by a forward step of 1,000,017 ns, ``STEP_STOP`` cleared, and
       a list armed in the stepped time
     - 13,289 line checks, lines at ``GATE_DEFAULT`` from the ninth edge after the step,
       one error event on event 2, no error
   * - ``stream_registers``
     - Reset values and read back of the stream block, writes and reads at ``GUARD_BAND``,
       0x1830 to 0x18FC and a misaligned offset, the three arming errors, and ``STOP``
       of an armed list
     - Every error offset answered SLVERR, operation bits read as zero, the port blocks
       unchanged, four error events on event 2 and none of the ports, no error

The nine runs take 16 CPU seconds without the build. The number of class 6 frames in
``shaper_backlog`` moves with the random lengths drawn (48 to 65 over seeds 1 to 4), so
the test asks for more than 40 of each backlogged class and takes the rate as its measure.
The transmit model starts one frame at a time per port, so cut frames, resumes after
RELEASE and ports that go down are not exercised here.
