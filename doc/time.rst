Time unit
=========

The time unit keeps the PTP time of the switch and stamps frames at their SMD. The clock
itself runs in the core domain in ``kt_time``. A stamp must be good to one 0.8 ns octet
time and a core cycle is 2.78 ns, so stamps are taken in the XGMII domains. Each of the
2P XGMII domains keeps a local copy of the time (``kt_time_local``), locked to the core
time by a tracking loop.

PTP clock
---------

The clock holds seconds (48 bits), nanoseconds (0 to 999,999,999) and a 32-bit binary
fraction of a nanosecond. ``T(n)`` is the value it holds after core edge ``n``. After a
core reset ``T`` is zero, and from the first core edge at which ``core_rst_n`` is sampled
high the clock adds the increment at every edge::

    T(n) = T(n - 1) + increment

with a carry from fraction to nanoseconds and a rollover from 999,999,999 ns to the next
second. The increment has 8 bits of whole nanoseconds and 32 bits of fraction (reset
value 2.7777777775 ns). A new increment and a step take effect at the edges that
``doc/regs/time.rst`` gives. A step adds a signed offset of seconds and nanoseconds to
the value of that edge, on top of the increment. A step that would take the time below
zero leaves it at the value modulo 2^48 seconds, which software must avoid.

The PTP time at an instant ``t`` between core edges ``n`` and ``n + 1`` is taken as
``T(n)`` plus the part of the increment in proportion to the time elapsed since edge
``n``. The reference model uses this to find the PTP time of an XGMII edge, and the
tracking loops below aim at it.

Every core consumer reads the time from ``kt_time_if``. After edge ``n`` its ``now``
field holds ``T(n - 2)`` (``TIME_BUS_DELAY``), the same value for every consumer. Its
``step`` pulse marks the first value of ``now`` that includes a step. The bus also counts
the accepted steps for the XGMII domains (below).

PPS
---

``pps`` is a register in the core domain. It rises after the edge ``n`` at which the
seconds of ``T(n)`` differ from those of ``T(n - 1)``, so it rises within one core cycle
of the second boundary of the PTP time. It stays high for ``PPS_WIDTH`` core cycles. A
step that changes the seconds also raises it. A rise while ``pps`` is high restarts the
width count.

Time in the XGMII domains
-------------------------

Every ``TIME_MARK_PERIOD`` (69) core cycles the clock sends a time mark: at edge ``m``
the ``mark_toggle`` of ``kt_time_if`` flips and its ``mark`` field loads ``T(m - 2)``.
The mark is held for 69 core cycles, far longer than the two-flop synchronizer of a local
domain takes, so the local domain reads the mark value only after it has seen the toggle.
A 156.25 MHz XGMII clock runs 29.95 cycles between two marks, so the XGMII edge that
catches a mark moves back by about a twentieth of a cycle from one mark to the next, and
19 to 20 marks sweep the whole cycle. We chose the period so that this catch phase never
repeats in fewer than 18 marks while the two clocks are within 200 ppm of each other
(``doc/time_local.rst``).

Each local domain advances its own time every cycle of its clock by a local increment
(nominally 6.4 ns). When it sees a mark it compares the mark's value with its own time at
that moment, less the known delay of the mark path, and feeds the difference to a
tracking loop that corrects its phase and its increment. One comparison has an error of
up to one XGMII cycle from the synchronizer, but averaged over the phases of the beat the
error is known, so the loop's average converges on the core time.

A local domain is *locked* once its estimated error has stayed within the lock window for
the number of marks that ``kt_time_local`` states. It loses lock on a reset of its own
domain, and when a mark differs from its own time by the capture limit of 8 ns or more
(a step, or a core reset that restarted the clock). It then loads the mark's value
and locks again. The lock state of every domain is seen in ``TIME_STATUS``.

A domain learns the new time of a step only from the first mark that carries it, so its
local time keeps the old time until then. To flag the stamps of that gap, the bus counts
the accepted steps in ``steps``, modulo 16 in Gray code. The count moves at edge ``W+1``
of the step's ``TIME_CMD`` write, three edges before the step reaches ``T``
(``doc/regs/time.rst``), and ``mark_steps`` holds the count of steps that ``mark``
includes. Steps are at least six core cycles apart, so every change of the count crosses
alone. Each domain passes ``steps`` through a synchronizer and flags its stamps
``UNCERTAIN`` while the count differs from the ``mark_steps`` of the last mark that it
has taken. It takes a mark three cycles of its clock after it has seen the toggle, at the
edge at which the mark can reload its time. The flag of a stamp is settled one cycle of
its clock after the edge that it stamps, which covers the slowest catch of the
synchronizer.

The rule that verification checks is this. Let ``m`` be the first mark edge at or after
``W+6``, the first mark that carries the step. A stamp of an XGMII edge after core edge
``W+4`` and before core edge ``m`` carries ``UNCERTAIN``. A stamp of an edge after
``W+1``, or before ``m`` plus 16 core cycles, can carry it too. Outside these windows the
flag follows lock alone. A domain that the step unlocks at that mark keeps its stamps
flagged until it locks again. Because one comparison is off by up to 3.2 ns and a locked
domain by up to 0.4 ns more, a step of less than 4.4 ns (the capture limit less 3.6 ns)
never unlocks a domain, and one of 11.6 ns or more always does. Between the two, the catch
phase of that mark decides. A step that does not unlock a domain is followed by the loop
as a phase error.

.. list-table:: Local time targets
   :header-rows: 1

   * - Figure
     - Target
   * - Error of the local time at an XGMII edge, locked, clocks within 100 ppm of nominal
     - within 0.4 ns
   * - Same, during a rate adjustment of up to 100 ppm
     - within 0.4 ns
   * - Lock time after a reset of the domain or after a step
     - 40 us or less

``doc/time_local.rst`` gives the loop, its constants and the figures measured.

Stamps
------

A stamp is 64 bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Fraction of a nanosecond, in units of 2^-8 ns
   * - 37:8
     - Nanoseconds, 0 to 999,999,999
   * - 61:38
     - Seconds, bits 23:0
   * - 62
     - ``UNCERTAIN``: taken while the local time was not locked, or after a step that the
       domain has not yet taken from a mark
   * - 63
     - ``VALID``: a stamp was taken

The stamp of a frame is the PTP time at which its SMD octet crosses the XGMII pins. On
64-bit XGMII every lane of a word is sampled at one clock edge, so the SMD's time is that
edge's time plus its lane times 0.8 ns:

* Receive: the edge of ``xgmii_rx_clk`` at which the word that carries the SMD is sampled
  from ``xgmii_rxd``. With /S/ in lane 0 the SMD is in lane 7 of the same word, with /S/ in
  lane 4 it is in lane 3 of the next word.
* Transmit: the edge of ``xgmii_tx_clk`` after which the word that carries the SMD is on
  ``xgmii_txd``.

A frame's stamp is that of the mPacket that starts it: its SMD-E, or for a preemptable
frame its SMD-S. Continuation mPackets are not stamped. The stamp is the local time of that
edge, plus the lane times 0.8 ns, plus the fixed constant that refers the local time's
register stage to the pins. It is truncated to the 2^-8 ns of the stamp format.

Every received frame carries its stamp through the buffer with the frame. A frame handed
to the CPU gives it in its second metadata beat (``doc/regs/host.rst``). A frame from the
CPU whose control beat has ``TWO_STEP`` set is stamped as it leaves each egress port, and
the stamp goes into the two-step FIFO with the port and the control beat's tag. A stamp
is never taken for verify or response mPackets.

Each transmit MAC Merge keeps the tags of up to four flagged frames that have started and
wait for their stamps. A flagged frame that finds this tag queue full is sent without a
stamp. It gets no two-step entry and is counted in ``TWO_STEP_MISSED``.

Two-step FIFO
-------------

The FIFO holds 16 entries of port, tag and stamp, in the order in which the stamps reach
the core. Each port can have one transmit stamp on its way to the FIFO at a time, beside
the one being taken, and ports are served round robin, so no stamp is lost before the
FIFO. An entry that finds the FIFO full is dropped, counted in ``TWO_STEP_DROPS`` and
flagged in ``TWO_STEP_STATUS``. Software reads entries through ``TWO_STEP_POP`` and the
stamp registers, and event 0 of the window keeps the interrupt status set while the FIFO
is not empty.

Resets
------

The time unit is reset with the core. A core reset restarts the clock at zero, and every
local domain loses lock at its next mark. A reset of one XGMII domain clears that domain's
local time and lock, so its stamps are flagged ``UNCERTAIN`` until it locks again. A
transmit stamp in flight when its transmit domain is reset is lost, and the two-step FIFO
gets no entry for that frame. A frame whose receive stamp was taken before lock still
carries it, flagged.

Units and interfaces
--------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Carried by
   * - PTP time and marks to every consumer
     - ``kt_time_if`` from ``kt_time`` (``now``, ``step``, ``mark_toggle``, ``mark``)
   * - Receive stamp from the XGMII receive domain to the core
     - ``kt_rx_mm``: taken by its ``kt_time_local`` at the front end and crossed with the
       mPacket's start word
   * - Receive stamp with the frame
     - ``meta`` of ``kt_frame_if`` with ``sof`` on the express and pMAC contexts (the CPU
       context carries its control beat there), kept by the buffer manager with the
       frame's descriptors and given on ``meta`` of ``kt_cell_if`` with ``first``
   * - Stamp to the CPU
     - ``kt_host_cpu_out`` sends ``meta`` as the second metadata beat
   * - Two-step flag and tag to the egress port
     - the control beat in ``meta`` of ``kt_cell_if`` of a frame whose source port is the
       CPU
   * - Transmit stamp back to the core
     - ``kt_tx_mm``: its ``kt_time_local`` stamps the flagged start word as it leaves the
       transmit FIFO, and the stamp returns through a small clock-crossing FIFO and is
       paired with the tag in the core
   * - Two-step entry to the time unit
     - ``kt_two_step_if`` from each ``kt_tx_mm`` to ``kt_time``, and its ``missed`` pulse
       for a flagged frame that found the tag queue full
   * - Step count to the XGMII domains
     - ``steps`` and ``mark_steps`` of ``kt_time_if``, the first through a synchronizer
       in each ``kt_time_local``
   * - Lock state
     - a ``time_locked`` level from each ``kt_rx_mm`` and ``kt_tx_mm``, synchronized to
       the core, to ``kt_time``

Core time unit
--------------

``kt_time`` keeps the clock, drives ``kt_time_if`` and ``pps``, collects the two-step
stamps and answers the time window. It has three blocks and a bound checker.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``kt_time_clock``
     - PTP clock, time bus, step pulse, marks and ``pps``
   * - ``kt_time_two_step``
     - One holding register per port, round robin, FIFO of 16 entries in a ``kt_ram_1r1w``
   * - ``kt_time_regs``
     - Window registers, commands, lock bits and interrupt events
   * - ``kt_time_chk``
     - Bus values advance by the increment, nanoseconds below 10^9, marks held between
       toggles and equal to the bus value they were loaded with, FIFO count within 16, no
       read of an empty FIFO and no write to a full one

Clock pipeline
~~~~~~~~~~~~~~

We build ``T`` as the sum of two parts. ``U`` starts at zero at reset, adds the
increment at every edge and is never stepped. ``D`` is the sum of all steps and changes
only at a step. The loop that must close in one cycle therefore holds only the adds of the
increment, and a step adds nothing to it. ``T = U + D`` is formed in an output stage with
one normalisation, and a step is added to ``D`` with one normalisation.

The seconds of ``U`` and ``D`` are never needed apart, so we keep only their sum, in
halves of 24 bits. No carry runs through all 48 bits in one cycle:

* A rollover of ``U`` adds one second. The sum is kept with one and two added as well, and
  a rollover moves each of the three down by one. The new sum plus two takes the carry
  from its low half into its high half one edge later. ``U`` rolls over at most once in
  3.9 million cycles (at an increment below 256 ns), so that sum is never used in between.
* A step adds its seconds at the first edge, the low halves with their carry and the high
  halves three times, with 0, 1 and 2 added. At the second edge the carries of the step's
  nanoseconds, of the low halves and of the rollovers at both edges are known, and the
  three sums are selected from these registers.

``U`` runs ahead of ``T``, so that ``T(n)`` is in a register right after edge ``n`` and
``pps`` can rise at that edge. The fraction runs two edges ahead and the nanoseconds one.
Their reset values are those of ``U(2)`` and ``U(1)`` at the reset increment, so the clock
reads the increment after the first edge that samples ``core_rst_n`` high.

.. list-table:: Contents of each stage after edge ``n``
   :header-rows: 1

   * - Stage
     - Holds
   * - Fraction
     - Fraction of ``U(n+2)``, its carry into the nanoseconds, and the whole nanoseconds of
       that update's increment
   * - Nanoseconds
     - ``U(n+1)``: nanoseconds and nanoseconds left in its second
   * - Seconds
     - Seconds of ``U(n+1) + D``, plus one for the carry of the output stage, and plus two
       for the next rollover of ``U``
   * - Output
     - ``T(n)``
   * - Bus
     - ``T(n-1)``, then ``T(n-2)`` on ``now``

The fraction stage adds the increment register, loaded at the edge that takes the
command, and finds its carries by a parallel prefix. The nanosecond stage adds at most
256 ns a cycle. It keeps the nanoseconds of ``U`` and the nanoseconds left in the second,
less one, each as a low part of nine bits and a high part. Only the low parts add. A carry
out of the low part of ``U`` makes its high part take the value one higher, which waits in
a register of its own, and a borrow out of the low part of the nanoseconds left does the
same the other way. The rollover is a borrow while the high part of the nanoseconds left
is zero. It leaves ``U`` below 256 ns, and because the low nine bits of 10^9 - 1 are all
ones, both new values come from the low parts alone. The output stage adds the nanoseconds
of ``U`` and ``D`` together with a second adder that already subtracts 10^9. The choice
between them, and between the seconds sum and the sum plus one, is a tree compare of the
nanoseconds of ``U`` with those left in the second of ``D``, which the step stage keeps
beside ``D``.

The window's request reaches the unit one edge after the AXI4-Lite handshake, at edge
``W+1``, because the host raises it at the handshake edge (``doc/host.rst``). The command
is registered there, and ``APPLY_INC`` loads the clock's increment register at that edge.
The fraction stage adds the new increment at ``W+2``, which is the update of ``U(W+4)``,
and the nanosecond stage follows at ``W+3``.
``APPLY_STEP`` forms the sums of the step with ``D`` and the seconds at ``W+2``,
normalises them into ``D`` and the seconds stage at ``W+3``, and the output stage uses
them at ``W+4``. The step pulse follows the value through the two bus registers and marks
``now`` after ``W+6``. The step registers are read at ``W+2``, and a refused step is
decided at ``W+1`` from ``TIME_STEP_NS``. The host samples the answer at ``W+2`` and
completes the write response before it accepts another access, so the next request reaches
the unit at ``W+6`` or later and no step overlaps the one before.

``pps`` compares the seconds of the new ``T(n)`` with those of ``T(n-1)`` in the output
stage and rises at edge ``n``. ``PPS_WIDTH`` is read at the rise, and a new width does not
change a pulse that is already running. ``PPS`` of the window's events pulses in the cycle
in which ``pps`` rose, and a restart while it is high gives no event.

The mark period counts from reset. The first mark flips ``mark_toggle`` at the 69th edge
that samples ``core_rst_n`` high and every 69 edges after that. ``mark`` loads the value
that ``now`` loads at the same edge.

``steps`` is reset to zero and moves at edge ``W+1`` of every accepted step, from the
same decision that starts the step. A refused step leaves it. A second count follows the
step pulse, so it moves at the edge that loads the step's first value into ``now``
(``W+6``), and ``mark_steps`` loads it with ``mark``. Both counts are in Gray code.

Synthesized alone for ASAP7 at the slow corner at 6 ports by the synthesis step of its
layout (``make pnr-synth-kt_time``), with half the core period outside the unit on its
ports to other units, the unit has 12,255 cells, 3,247 of them flops. Before repair its
worst endpoint keeps 169 ps of the 2,778 ps clock, in the read data of the two-step
FIFO's RAM. The clock's worst is ``pps_left_q`` (213 ps), and every seconds endpoint keeps
more than 232 ps. With the seconds summed in 48 bits at once the same run gave -72 ps.
The layout (``make pnr-kt_time``) meets the clock with 664 ps at the slow corner
(``doc/layout.rst``). These figures are of the RTL before the step count, the miss count and
the timing pass of the clock and the two-step arbiter, and were not taken again. In the
whole switch the unit now keeps 280 ps (``make synth``, ``doc/synthesis.rst``).

Window timing
~~~~~~~~~~~~~

Most accesses are answered in the cycle after the request. A read of ``TIME_NOW_FRAC``
is answered five cycles after the request, in the cycle after the fraction of ``T(R+4)``
is registered. The nanoseconds and seconds are latched at the same edge. A read of
``TWO_STEP_POP`` is answered two cycles after the request, when the entry has been read
from the RAM. A pop of an empty FIFO latches a stamp of zero, so the stamp registers then
read 0. The lock bits of ``TIME_STATUS`` are registered once, and ``LOCK_LOST`` pulses once
in each cycle in which one or more of them fell.

Two-step entries
~~~~~~~~~~~~~~~~

A port's ``ready`` is high while its holding register is empty, and an entry moves to the
holding register on ``valid`` and ``ready``. Each cycle the arbiter takes one full holding
register, searching from the port after the one it served last, and writes the entry to
the FIFO or drops it. A port is served at least once every ``NUM_PORTS`` cycles. The push
is decided on the count before a pop at the same edge, so an entry that meets a full FIFO
is dropped even if a pop frees a place at that edge. ``TWO_STEP_OVERFLOW`` pulses once for
each dropped entry, and a drop in the cycle of ``CLEAR_OVERFLOW`` leaves ``OVERFLOW`` set.

The arbiter lists the ports in search order from the last one served and takes the first
that waits by a flat priority over that list. Its entry is registered and written to the
RAM at the next edge, and it counts
in ``ENTRIES`` from then, so an entry reaches the FIFO two edges after it was taken into its
holding register. The full check counts an entry on its way to the RAM.

The ``missed`` pulses of the ports are registered and added to ``TWO_STEP_MISSED`` at the
next edge, as many as came in one cycle, so a miss is counted two edges after its pulse.

Testbench
~~~~~~~~~

The testbench in ``dv/tb/time`` (``make test-time``) drives ``kt_time`` on its register
bus, its two-step interfaces and its lock inputs, with the checker bound. Every test runs
at 6 ports, and all but ``rollover`` also at 2 and 8 ports. Its
model keeps the time as one count of 2^-32 ns modulo 2^48 seconds and follows the window's
rules edge by edge: effects at ``W+4`` with ``W`` one edge before the sampled request,
``T(R+4)`` for reads, ``now`` equal to ``T(n-2)``, the step pulse, the marks, the step
counts and ``pps``. Every cycle of every test compares ``now``, ``step``, ``mark_toggle``,
``mark``, ``steps``, ``mark_steps`` and ``pps`` with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``clock``
     - Reset values, strobed writes and field widths, writes to read-only registers,
       undecoded offsets, atomic reads of the time, marks over 1,500 cycles
   * - ``rate``
     - Increments of 3.5 ns, 0.25 ns, the largest, zero and 6.4 ns, an increment and a step
       in one command, a rate change at a second boundary, 20 random increments
   * - ``step``
     - Steps forward, of -1.5 s, with a carry of the nanoseconds, the largest positive and
       negative, across a second both ways, below zero, refused with 10^9 and 2^30 - 1 ns
       and the flag cleared by the next step, 60 random steps around second boundaries
   * - ``pps``
     - Widths of 5, 1, 0, 40 and 300 cycles, a second change while ``pps`` is high, steps
       that change the seconds, and a ``PPS`` event for each rise
   * - ``fifo``
     - One port: 16 entries kept and 3 dropped, the drops counter, ``OVERFLOW`` and its
       clear, events 0 and 1, a pop of an empty FIFO, pushes and pops in turn
   * - ``round_robin``
     - Every port at once: each run of ``NUM_PORTS`` entries has every port once in port
       order, each port's entries in order, 24 entries into 16 places with the first of
       each port kept, and a long run with pops going on
   * - ``lock``
     - ``TIME_STATUS`` from the lock inputs, one ``LOCK_LOST`` event for falls in one cycle
       and one for each fall apart, none for a rise
   * - ``reset``
     - A reset during a time read, a rate, a step and pending entries, a read and a step
       command in the first cycle after a reset, a reset between a step command and its edge
   * - ``rollover``
     - At the largest increment, 3.9 million cycles until ``U`` rolls into its second
       second, with a step timed to take effect at that very edge
   * - ``missed``
     - ``missed`` pulses on one port, on every port at once and at random in 40
       consecutive cycles, one during a read of ``TWO_STEP_MISSED``, no FIFO entry or
       event from them, and the count cleared by a reset
