Ingress classifier
==================

``kt_classifier`` gives the buffer manager one forwarding decision for every frame start
on every receive context. It watches the word streams of all ``2P+1`` contexts (express
``2p``, pMAC ``2p+1``, and the CPU injection context ``2P``), captures DA, SA and the first
VLAN tag of each frame, and turns them into a destination mask, a traffic class and a
reason. Destinations come from a DA lookup in the forwarding database. An SA lookup
follows at lower priority and, once the frame has ended good, may post a learn request.
Beside the DA lookup, a header can be looked up in the stream table, and a stream frame
then takes its gate, class and destinations from its stream's header word and gets a
verdict after its end. The stream path is specified in the stream note
(``doc/streams.rst``), and this note covers the classifier's side of it.

.. code-block:: text

   ctx_in[0..2P] -> capture and record queue (one per context)
                       -> round-robin arbiter -> classify -> DA and stream lookups
                                                     |          -> header word -> decision
                                                     |                              |
                                                     |                              +-> record -> end pipeline -> verdict
                                                     +-> SA queue -> SA lookup -> learn slots -> learn request

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``core_clk``, ``core_rst_n``
     - in
     - Core clock and synchronous reset, active low.
   * - ``ctx_in[2P+1]``
     - ``kt_frame_if.snk``
     - Word streams of every context. ``meta`` is read only on the CPU context.
   * - ``decision``
     - ``kt_decision_if.src``
     - One decision per frame start, at most one per cycle.
   * - ``fdb``
     - ``kt_fdb_if.client``
     - DA and SA lookups, learn requests.
   * - ``regs``
     - ``kt_reg_if.unit``
     - Register window 0x90000.
   * - ``port_up``
     - in, P bits
     - Ports whose link is up and enabled.
   * - ``frame_end[2P+1]``
     - ``kt_frame_end_if.snk``
     - End events of every context, from the buffer manager's writers.
   * - ``verdict``
     - ``kt_verdict_if.src``
     - Verdicts of stream frames.
   * - ``stream_lines``
     - in, 8 bits
     - Line states of the stream gate list, registered once more before use.

The parameters are ``NUM_PORTS`` and ``NUM_STREAMS`` (1,024, a power of two from 64 to
1,024).

Header capture
--------------

Each context counts its frame starts modulo 16 from zero after reset, and that count is
the frame's sequence tag. A frame has a VLAN tag when the EtherType at octet 12 is 0x8100,
the C-VLAN tag of IEEE Std 802.1Q. A frame with any other value there, 0x88A8 included,
is untagged. The header is complete at octet 14 for an untagged frame, at
octet 18 for a frame with a VLAN tag or an untagged frame with an R-TAG (EtherType 0xF1C1
at octet 12), and at octet 22 for a tagged frame with an R-TAG at octet 16. A frame that
ends earlier, whatever its status, gets the reason ``RSN_DROP_SHORT``.

When the header completes, or a short frame ends, the context writes a header record
into its own queue. The record holds the tag, DA, SA, the tag's PCP, DEI and VID, whether
the frame was tagged, whether the EtherType after any tag is LLDP (0x88CC) or PTP
(0x88F7), whether it carries an R-TAG and the R-TAG's sequence number, and on the CPU
context the control beat. The trap rules see the EtherType after the VLAN tag, which for
an R-TAG frame is 0xF1C1, so a PTP or LLDP frame behind an R-TAG is not trapped. Port
contexts queue two records and the CPU context four. A record that finds its queue full
is lost and counted in ``RECORD_OVERFLOW``, and the checker stops the simulation, because
the context's decisions would no longer line up with its frames. The depths hold because the arbiter
serves at least one record every two cycles whenever one waits, and the offered records
are bounded. The runt filter at the top (``doc/rx_mm.rst``) keeps the frame starts of one
port's two contexts at least 21 core cycles apart, and the CPU port starts a frame at most
every 38 cycles (``doc/host.rst``). In any stretch of ``L`` cycles at 8 ports at most
``8 (L/21 + 1) + L/38 + 1``, or ``0.41 L + 9``, records arrive while at least ``L/2 - 1``
are served, so no more than 10 records wait in all. A port context's record therefore
waits for at most 9 others, 20 cycles, less than the 21 cycles before that context's next
record, and its queue of two never fills. The test ``runt_burst`` of ``make test-top``
drives back-to-back runts on every port at 6 and 8 ports.

Classification
--------------

An arbiter takes one record per cycle, round robin over the contexts. A record of context
``c`` belongs to port ``c/2`` (the CPU port ``P`` for the CPU context), whose settings
apply.

- The VID is the tag's VID, or the port's ``PVID`` for an untagged frame or a VID of 0.
- The PCP is the tag's PCP, or the port's ``DEFAULT_PCP`` for an untagged frame.
- The traffic class is the port's PCP map applied to the PCP. The map is shadowed.

The decision is the first case that applies in this table. Here ``in`` is the ingress
port's bit, ``up`` the mask of ports in ``port_up``, and ``cpu`` the CPU bit.

.. list-table::
   :header-rows: 1

   * - Case
     - Destination
     - Reason
   * - Frame ended before its header was complete
     - none
     - ``RSN_DROP_SHORT``
   * - Ingress port not up (never for the CPU context)
     - none
     - ``RSN_DROP_PORT``
   * - CPU frame without ``LOOKUP``, mask and ``up`` not empty
     - control beat mask and ``up``, CPU bit removed
     - ``RSN_CPU_INJECT``, class from the control beat
   * - CPU frame without ``LOOKUP``, nothing left
     - none
     - ``RSN_DROP_NO_DEST``
   * - Trap rule with action trap (port frames only)
     - ``cpu``
     - ``RSN_TRAP_PTP``, ``RSN_TRAP_LLDP`` or ``RSN_TRAP_LINK``
   * - Trap rule with action drop
     - none
     - ``RSN_DROP_TRAP``
   * - DA hit, entry mask without ``in`` is empty
     - none
     - ``RSN_DROP_FILTER``
   * - DA hit, entry mask without ``in``, limited to ``up`` and ``cpu``, is empty
     - none
     - ``RSN_DROP_NO_DEST``
   * - DA hit, CPU bit in the entry mask without ``in``
     - entry mask without ``in``, limited to ``up`` and ``cpu``
     - ``RSN_CPU_ENTRY``
   * - DA hit
     - entry mask without ``in``, limited to ``up``
     - ``RSN_FORWARD``
   * - DA miss (unknown unicast, broadcast, unregistered multicast), ``up`` without ``in``
       not empty
     - ``up`` without ``in``
     - ``RSN_FLOOD``
   * - DA miss, nothing left
     - none
     - ``RSN_DROP_NO_DEST``

The trap rules look at the PTP EtherType first, then LLDP, then a DA of
01-80-C2-00-00-00 to 01-80-C2-00-00-0F, because PTP and LLDP frames are usually sent to a
link-local address. Each rule has a per-port action: forward, trap to the CPU, or drop. A
forwarded trap frame takes the DA lookup like any other frame. A CPU frame with
``LOOKUP`` set is classified like a received frame of port ``P`` (with the CPU port's VLAN
settings and PCP map), except that trap rules do not apply and its SA is never learned.
The DA lookup is made only for the cases below the trap rows, so the table is read once
per header at most for each of DA and SA.

CPU control beat
----------------

The CPU context's first word carries the control beat in ``meta``, laid out as follows.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - ``MASK``
     - Destination ports. The CPU bit is ignored.
   * - 18:16
     - ``CLASS``
     - Traffic class of a frame sent to the mask.
   * - 24
     - ``LOOKUP``
     - 1 forwards the frame by DA lookup, ignoring mask and class.

Decisions
---------

Records of one context are taken in order and every record waits the fixed time of the
lookups and the header word whether it was looked up or not, so decisions leave in record
order, at most one per cycle, with the context and its tag. A decision comes 13 cycles
after its record wins the arbiter, which is at the earliest 14 cycles after the word that
completes the header (or ends a short frame). It may come after the frame has ended. With
every decision goes a record for the end pipeline, and ``verdict_due`` is set when the
frame matched a stream and its destination is not empty.

The worst case is bounded as follows. Each grant costs at most two cycles of the lookup
port, one for the DA and one for the SA lookup. The arbiter pauses while four SA requests
wait, which keeps the SA queue of eight from overflowing and costs at most 7 further
cycles. A record waits for at most one grant of every other context per record ahead of
it in its own queue, plus its own. So a decision leaves at most 75 cycles after the
header word on a port context (26 grants) and at most 127 cycles on the CPU context
(52 grants).

Stream lookups
--------------

A header makes a stream lookup for each kind that its ingress port enables in
``STREAM_ID_EN``, and only when it makes the DA lookup. The enables are taken at the grant
and travel with the record, so an apply pulse never splits the two lookups of one header.
The first lookup goes to the stream table in the cycle of the DA request, 3 cycles after
the grant. It is the destination lookup, or the source lookup on a port that enables only
that kind. The source lookup of a port that enables both follows in the next cycle, and
the arbiter grants nothing in the cycle after such a grant, because the next grant's
first lookup would meet it. A grant therefore still costs at most two cycles.

Both results are in hand 10 cycles after the grant, and a destination match wins. The
winning handle reads the stream's header word 11 cycles after the grant, and the decision
stage uses the word, the stream's gate latch and ``stream_lines`` (registered twice from
the gate list, once in the scheduler and once here) in the next cycle.

- A closed gate gives no destination and ``RSN_DROP_GATE``, ahead of every row below the
  trap rows.
- With ``IPV_EN`` the class is ``IPV``.
- With ``MASK_EN`` the rows from ``RSN_DROP_FILTER`` to ``RSN_FORWARD`` apply as for a DA
  hit whose entry mask is ``MASK``, whatever the database returned.

Learning
--------

A frame gets an SA lookup when it comes from a port that is up and has ``LEARN`` set, its
header is complete, and its SA is not a group address. CPU frames are never looked up by
SA. SA requests wait in the SA queue and use the cycles that DA lookups leave free.

The SA result is held until the frame ends. A learn request is posted only when the frame
ends with ``RX_GOOD`` (for a pMAC frame, after its final FCS check) and the SA result was
a miss, or a hit on a learned entry for another port, or a hit on a learned entry whose
age bit is clear. Static entries are never learned over. Each context has one learn slot,
and a round-robin arbiter posts one ready slot per cycle.

If a context's slot is still waiting to be posted when the SA result of its next frame
arrives, the older request is dropped and counted in ``LEARN_LOST``. This needs frames of
a few words in a row and is not expected in normal traffic. A lost learn request only
delays learning until the station's next frame.

Registers and counters
----------------------

The registers are listed with the register map of the interface specification. Every
decision is counted by its reason. The counters are 48 bits wide.

All decision counters share one incrementer, which takes two register stages. The reason
is registered first, then the selected counter's value, and the sum is written back in the
cycle after that. A decision is therefore seen by a register read that starts three or more
cycles after the decision cycle. When two decisions of one reason follow each other, the
second takes the sum of the first directly, so no decision is lost. ``LEARN_LOST`` and
``RECORD_OVERFLOW`` have incrementers of their own and count in the cycle of their event.

Verification notes
------------------

The checker bound to ``kt_classifier`` asserts that every context's decisions carry the
tags 0, 1, 2 and so on modulo 16, that no destination holds the ingress port or a bit
above the CPU, that a decision has an empty destination exactly when its reason is a
drop, that every grant is decided 13 cycles later, that ``verdict_due`` is set exactly for
a stream match with a destination, that ``RSN_DROP_GATE`` comes exactly with a closed
gate and a stream decision only from the rows below the traps, that no header record or
SA request is lost on a full queue, that the database and stream table results return
after the fixed latency with their tag, and that no learn request comes from the CPU or
for a group address.

The unit testbench (``make test-classifier``) checks every decision, its record and its
latency against a model. The stream tests (stream_regs, stream_decisions, stream_random,
stream_latency, stream_verdicts) program the stream table and the stream words through
the registers, so they need the stream table and the end pipeline. The testbench gives
the end events of every frame as the buffer manager's writers would, and checks every
verdict (``doc/tb_classifier.rst``). The proof (``make formal``) holds the
decision order with the trap, learn, VLAN and class settings free, and its streams task
lets ``STREAM_ID_EN`` change in every cycle. That task starts frames of a port at least
12 cycles apart instead of 8, because a grant followed by an idle cycle halves the rate at
which the arbiter serves the proof's closely spaced headers.
