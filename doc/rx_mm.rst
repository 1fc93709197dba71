Receive MAC Merge
=================

``kt_rx_mm`` is the receive half of the MAC Merge sublayer of one port. A front end on the
recovered XGMII clock aligns each start to lane 0, drops idle words and watches for link
fault sequences. The words cross into the core clock through ``kt_async_fifo``. On the core
side a five-stage pipeline decodes the SMD, routes each mPacket to the express context,
the pMAC reassembly context or the verify checker, checks the FCS or MCRC, and emits one
word stream per context. Both contexts run side by side, so an express frame between two
fragments of a pMAC frame leaves the reassembly untouched.

.. code-block:: text

   xgmii_rx_clk                     |  core_clk
                                    |
   rxd/rxc -> input reg -> align -> FIFO -> read reg -> reader -> decode -> CRC loop -> check -> output -+-> express_out
              fault sequences   \   (16 x 136)             s1        s2         s3          s4        s5  +-> pmac_out
              heartbeat          \------ kt_sync ----> local/remote fault, clock monitor                  +-> mm.rx_ev

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Meaning
   * - ``PORT``
     - parameter
     -
     - Port number. It names the instance only; the logic is the same for every port.
   * - ``core_clk``, ``core_rst_n``
     - in
     - core
     - Core clock (360 MHz) and its synchronous reset, active low.
   * - ``xgmii_rx_clk``, ``xgmii_rx_rst_n``
     - in
     - rx
     - Recovered receive clock (156.25 MHz) and its synchronous reset, active low.
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - rx
     - XGMII data and control, lane 0 in bits 7:0 and control bit 0.
   * - ``express_out``
     - ``kt_frame_if.src``
     - core
     - Express context, number ``2p``.
   * - ``pmac_out``
     - ``kt_frame_if.src``
     - core
     - pMAC context, number ``2p+1``.
   * - ``mm``
     - ``kt_mm_if.rx``
     - core
     - ``rx_enable`` in; ``rx_ev``, ``rx_ready``, ``rx_clock_ok``, ``local_fault`` and
       ``remote_fault`` out.
   * - ``time_bus``
     - ``kt_time_if.snk``
     - core
     - Only ``mark_toggle`` and ``mark`` are used, by the receive domain's local time.
   * - ``time_locked``
     - out
     - core
     - The receive domain's local time is locked, after a two-stage synchronizer.

``meta`` of both streams carries the frame's stamp (``stamp_t``) on the ``sof`` word and
zero on other words. ``status`` is ``RX_GOOD`` on every word that is not an ``eof`` word.

Receive front end
-----------------

The front end registers ``xgmii_rxd`` and ``xgmii_rxc`` and works on the registered word.
A start is /S/ (FB with its control bit) in lane 0 or lane 4. A start in lane 4 shifts the
stream by four lanes: each word written is then lanes 4 to 7 of one input word followed by
lanes 0 to 3 of the next, until a start in lane 0 ends the shift. The FIFO therefore only
ever sees a start in lane 0. A lane-4 start that follows unshifted traffic is written with
lanes 4 to 7 of its word as idle, and the start goes out at lane 0 of the next word
written. A lane-0 start that follows shifted traffic drops lanes 4 to 7 of the word before
it. With a gap of at least five octets (/T/ included) that half word holds only idle. A /T/
or data octet lost there (a shorter gap) leaves the mPacket open, and the core ends it at
the next start as a code error.

A word whose eight lanes are all idle characters (07 with the control bit) is dropped.
Every other word is written while the FIFO write side is ready. Words are dropped while
``wr_ready`` is low, so after a receive reset the input is lost until the FIFO handshake
releases the write side (at most 8 receive cycles after ``xgmii_rx_rst_n`` rises, with
the core clock running). The core reads one word per core cycle whenever it can, which is
2.3 times the line rate, so the 16-word FIFO never fills with traffic that keeps the
XGMII rules. If a word does find the FIFO full, it is dropped together with every
following word up to the next start, and the core ends the broken mPacket at that start as
a code error. The checker asserts that this never happens.

While ``mm.rx_enable`` is low (after a two-stage synchronizer) the front end is parked:
the input register holds, nothing is written, the fault detector is cleared and the
heartbeat stops.

Receive stamps
~~~~~~~~~~~~~~

A ``kt_time_local`` on the receive clock (``doc/time_local.rst``) gives the time of the
edge that loaded the input register. The word written with a start holds the SMD of the
word in the input register: lane 7 for /S/ in lane 0, lane 3 for /S/ in lane 4 of the word
before. The front end adds that lane's octet time and ``RX_PIN_TIME`` and writes the
truncated stamp beside the start word. ``UNCERTAIN`` is set while the loop is not locked
and while the local time has not yet taken the mark of a step. The word and its stamp
wait one receive cycle in a write register before the FIFO, so that a step counted just
after the stamp's edge still flags it (``doc/time_local.rst``).
We widened the FIFO by the 64 stamp bits (16 x 136 bits) rather than add a side FIFO, so
the stamp cannot part from its word at a reset of either side. Other words carry zero.

In the core the stamp of the popped start word follows its token through s1 to s4 in four
registers beside the pipeline, whose stages all move every cycle, and is held per context
at the outcome that starts a frame (SMD-E, or SMD-S for the pMAC context). The output
stage puts it on ``meta`` with the frame's ``sof`` word. A continuation has no stamp of its
own, and verify and response mPackets start no frame.

Link fault sequences
~~~~~~~~~~~~~~~~~~~~

A column is lanes 0 to 3 or lanes 4 to 7 of an input word, column 0 first. It is a fault
sequence when its first lane is 9C with the control bit, and its other three lanes are data
00, 00 and 01 (local fault) or 00, 00 and 02 (remote fault). The detector keeps the type
of the current run of sequences, a run count and the number of columns since the last
fault sequence.

- A fault sequence of the run's type, with fewer than 128 columns since the last one,
  adds one to the run count (it stops at 4). Any other fault sequence starts a new run of
  its type with a count of 1.
- When the run count reaches 4, the fault status becomes the run's type.
- When 128 columns in a row pass without a fault sequence, the status is cleared and the
  run count is reset.

So a fault is reported after four sequences of one type, each within 127 columns of the
one before, and cleared after 128 columns without any. The status is registered, and a
change between local and remote passes through "no fault" for one receive cycle, so the
two outputs are never seen high together. ``mm.local_fault`` and ``mm.remote_fault`` are
the status after a two-stage synchronizer into the core clock, and are forced low while
``mm.rx_ready`` or ``mm.rx_clock_ok`` is low. A receive reset clears the detector.

Receive clock monitor
~~~~~~~~~~~~~~~~~~~~~

A three-bit counter runs on the receive clock while the front end is enabled and out of
reset. Its top bit (the heartbeat) toggles every 4 receive cycles and crosses through a
synchronizer. The core counts cycles since the last heartbeat edge. ``mm.rx_clock_ok``
rises at the first edge seen and falls when 255 core cycles (708 ns) pass without an edge,
against about 92 between edges at the nominal clocks. It is low after a core reset until
the first edge. Because the heartbeat stops while the front end is parked or in reset, it
also falls 708 ns after ``mm.rx_enable`` goes low and during a receive reset held longer
than that, and rises again about 60 ns after the front end runs.

Clock-crossing FIFO
-------------------

``kt_async_fifo`` is the common FIFO between two clocks, used here and in the transmit
MAC Merge. It has Gray-coded pointers of ``log2(DEPTH) + 1`` bits, each crossing through a
two-stage ``kt_sync``, and storage in flops (the two clocks rule out the single-clock RAM
wrappers). ``DEPTH`` is a power of two of at least 8.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``wr_valid``, ``wr_data``
     - Write a word. Ignored unless ``wr_ready`` is high and ``wr_full`` is low; the
       checker asserts that it is not raised then.
   * - ``wr_full``
     - ``DEPTH`` words are held. Low while ``wr_ready`` is low.
   * - ``wr_ready``
     - Write side out of reset and released by the handshake.
   * - ``rd_valid``, ``rd_data``
     - Show-ahead: ``rd_data`` is the oldest word while ``rd_valid`` is high, and zero
       otherwise.
   * - ``rd_pop``
     - Remove the oldest word. Only while ``rd_valid`` is high.
   * - ``rd_ready``
     - Read side out of reset and released by the handshake.

A written word is visible to the reader two or three read clock edges after the write
edge. Every output of a side is inactive (``wr_ready``, ``wr_full``, ``rd_valid``,
``rd_ready`` and ``rd_data`` low) from the first cycle its reset is asserted, so no port
takes a transfer while the logic behind it is in reset.

Reset handshake
~~~~~~~~~~~~~~~

A pointer must never jump to zero while the other side samples it, or that side could read a
mixture of old and new Gray bits and take stale words again. So a reset of one side reaches
the other side first, both sides freeze, both pointers are cleared while the other side is
frozen, and the sides are released in order. The handshake was decided with a Murphi model
(``doc/fifo_reset_model.rst``). Each side drives four flops to the other side, and sees the
other side's through two-stage synchronizers.

.. list-table::
   :header-rows: 1

   * - Flop
     - Reset
     - Meaning
   * - ``again``
     - set
     - The side was reset after its last request and owes one more.
   * - ``req``
     - not reset
     - Request. Rises out of reset when ``again`` is set and the far acknowledge is seen low.
       Falls when the far acknowledge is seen high, and at that edge the side clears its own
       pointer.
   * - ``hold``
     - set
     - Freezes the far side. Falls when ``again``, ``req`` and the seen acknowledge are all
       low.
   * - ``ack``
     - not reset
     - A third flop behind the synchronizer of the far request, so always its delayed copy.
   * - ``up``
     - cleared
     - Read side only. The read side is released. The write side waits for it.

A side that sees the far request high clears its own pointer at every such edge. A side is
released when it is out of reset, its own ``again``, ``req`` and ``hold`` are low, it sees
neither the far request nor the far hold, and (write side only) it sees the read side's
``up``. Its pointer synchronizer is held at zero while it is not released.

The request never falls before it is acknowledged and never rises while an earlier
acknowledge is still up, and the acknowledge is a delayed copy of the request through a
reset of either side. So each acknowledge answers the request that is up, however short and
however often the resets come. A reset in the middle of a handshake only asks for one more
request after the current one. The far side is frozen by ``hold`` from the reset until the
whole handshake is done, so no pointer moves in between and the order of the clears does not
matter.

The read side is released first, with both pointers at zero, and the write side after it has
seen ``up``. The write pointer therefore stays at zero until the read side samples it, and
the read pointer cannot move before the write side is released. Each synchronizer restarts
from a zero that matches the far pointer and then follows it by single Gray steps. When both
sides are reset together, each runs its own request and answers the other, and the same rules
apply.

.. list-table::
   :header-rows: 1

   * - Step after the reset ends
     - Reset side
     - Other side
   * - 1
     - Raises ``req`` (one edge)
     - Frozen since ``hold`` arrived
   * - 2
     -
     - Sees ``req``, clears its pointer and raises ``ack`` (three edges)
   * - 3
     - Sees ``ack``, clears its pointer and drops ``req`` (three edges)
     -
   * - 4
     -
     - Sees ``req`` low and drops ``ack`` (three edges)
   * - 5
     - Sees ``ack`` low and drops ``hold`` (three edges)
     -
   * - 6
     - If it is the read side, it was released at step 5
     - Sees ``hold`` low (two edges). If it is the read side, it is released and raises
       ``up`` one edge later
   * - 7
     - Whichever side is the write side sees ``up`` and is released (two edges)
     -

Each edge count is of the clock of the side that acts, and a synchronizer may take one edge
more when its input changes close to an edge. The read side is released 7 write and 8 read
edges after a write reset ends, and the write side 9 and 9. After a read reset the read side
is released after 7 read and 6 write edges, and the write side after 8 and 8. With the
receive clocks of this unit (6.4 ns write, 2.78 ns read) that comes to about 67 ns and
83 ns after a receive reset and about 58 ns and 73 ns after a core reset, plus up to one
period per crossing. A reset that ends while a request is up first finishes that request, which adds at
most one more round trip. In the worst case, with both sides reset and a late catch at every
crossing, the model bounds the whole handshake to 40 edges of the slower clock once both
resets are released (``make model``).

The words in the FIFO at a reset of either side are discarded. A reader that has not yet
seen a write reset may still pop words written before it, for at most three read edges. No
word is read twice, and no word written after the release is lost.

A side whose far clock has stopped cannot be acknowledged. If it is reset, it stays frozen
(not ready, so the port is link-down) until the far clock runs again, and the handshake then
completes as above. A side that is not reset is not affected by the far clock stopping. The
reader drains what was written and then sees an empty FIFO, and the writer fills the FIFO and
then sees it full.

At power-up both resets must be asserted together for longer than one handshake (40 edges
of the slower clock), which flushes the synchronizers and the acknowledges. They are not reset, and a stale acknowledge
left in them could answer the first request. In a simulation that starts from unknown values
the requests and acknowledges stay unknown, because nothing resets them, so such a
simulation must give them a value.

Checker
~~~~~~~

``kt_async_fifo_chk`` is bound to every instance and asserts:

- no write while full or not ready, and no pop while empty or not ready;
- every output of a side is inactive while its reset is asserted;
- a launched Gray pointer changes by exactly one Gray step at a time, except for the
  clear, which happens only at an edge where the far side is frozen;
- a synchronized pointer only moves forward, to a value the far pointer really held;
- neither side ever sees more than ``DEPTH`` words;
- the read side is released with both pointers at zero and the write side frozen, and the
  write side with both pointers at zero;
- a side holding its handshake for three edges of the far clock has frozen the far side;
- words leave in the order they entered, none lost, repeated or left over from before a
  clear (each pushed word is numbered beside the storage).

``kt_rx_mm_chk`` adds the check of the design review for the receive FIFO, where the
write clock is the slower one: while the read side is released, the write pointer seen in
the core moves by at most one Gray step per core cycle.

Core pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s1 (reader)
     - Reads the FIFO and turns words into tokens: start, data, end, and a discard when
       the input stops.
   * - s2 (decode)
     - Decodes the SMD, keeps the pMAC reassembly state, holds back the check octets,
       and checks the frame length.
   * - s3 (CRC loop)
     - Updates the CRC of the context with each whole released word, and registers the
       CRC of the released octets from a zero state for their octet count.
   * - s4 (check)
     - Advances the registered CRC state by the octet count and adds the part registered
       in s3, which is the same CRC because it is linear. Compares the held octets with
       the FCS and the MCRC.
   * - s5 (output)
     - Drives both word streams and ``mm.rx_ev``, and repacks the pMAC stream.

The reader does not read the FIFO's outputs directly, because their valid and ready carry
``core_rst_n`` through the read side's handshake logic. A read register on the core clock
takes the oldest word whenever it is empty or the reader takes the word that it holds, and
the reader sees that word, its valid and the FIFO's ready from the register, one core cycle
later. The register is emptied while the read side is frozen, so a word held there at a
reset of either side is discarded with the rest of the FIFO.

The reader takes one token per cycle. A data word carries 8 octets. An end word carries
the octets before its first control character. An end word with 5 to 7 data octets is
passed as two tokens in two cycles, so that at most 8 octets are released at once.

The reader holds a start word in the read register while the end of a pMAC mPacket is in
s1 to s3, because the decode stage must not read the reassembly state before the check
stage has written the outcome of that end back to it (a decision of the protocol model).
The hold is at most three cycles per pMAC mPacket, which the FIFO absorbs at line rate.

The start word
~~~~~~~~~~~~~~

The start word holds /S/ in lane 0 and the seven octets after it. Lanes 1 to 5 (preamble)
are not checked.

.. list-table::
   :header-rows: 1

   * - Lane 6
     - Lane 7
     - mPacket
   * - 55
     - D5 (SMD-E)
     - express frame, to the express context
   * - 55
     - SMD-S0 to SMD-S3
     - start of a pMAC frame with that frame count, to the pMAC context
   * - 55
     - 07 (SMD-V), 19 (SMD-R)
     - verify or response, to the verify checker
   * - SMD-C0 to SMD-C3
     - any value
     - continuation with that frame count; lane 7 is the fragment count code
   * - anything else
     - anything
     - SMD error

An SMD-C code in lane 7 after six preamble octets is an SMD error. A control character in
lanes 1 to 7 of the start word is an SMD error, and that mPacket ends in its start word.
Matches are exact (``kt_pkg::smd_decode`` and ``frag_count_decode``). An mPacket with an
SMD error delivers nothing, leaves an open reassembly as it is, and its words are skipped
up to its end.

The mPacket's data are the data octets that follow the start word up to its first control
character. A /T/ ends the mPacket normally. Any other control character (for example /E/)
ends it with a code error, and so does a start word that arrives before the /T/ (the start
word is then read again as the next mPacket). Data words between mPackets are skipped.

Check octets and CRC
~~~~~~~~~~~~~~~~~~~~

Each route holds back the last four data octets of the mPacket, so its CRC only covers
released octets. The express and verify routes share one CRC state, which starts at
``FFFFFFFF`` with each mPacket. The pMAC context has its own state, which starts with
SMD-S and is carried across fragments. At the end of the mPacket the four held octets,
read with the first in bits 7:0, are compared with ``~crc`` (the FCS) and with
``~crc ^ 0000FFFF`` (the MCRC, ``kt_pkg::MCRC_XOR``). An mPacket with fewer than four data
octets matches neither. For an error end (code or abort) the same octets are held back,
and the comparison is not used.

The stored frame never holds its FCS or an MCRC.

Express context
---------------

Every SMD-E mPacket is one frame on ``express_out``, from ``sof`` to ``eof``. Data start on
a word boundary, so each word but the last carries 8 octets. The status is the first of
these that applies:

.. list-table::
   :header-rows: 1

   * - Status
     - Condition
   * - ``RX_OVERSIZE``
     - The frame passes 1,518 stored octets (more than 1,522 data octets in the
       mPacket). The frame ends at once with its first 1,518 octets, and the rest of the
       mPacket is skipped.
   * - ``RX_ABORT``
     - The input stopped (receive reset, ``mm.rx_enable`` low or receive clock lost)
       inside the mPacket.
   * - ``RX_CODE``
     - The mPacket ended with a control character other than /T/, or with a start.
   * - ``RX_RUNT``
     - Fewer than 64 data octets, check included.
   * - ``RX_FCS``
     - The held octets are not the FCS, an MCRC included.
   * - ``RX_GOOD``
     - Otherwise.

A frame that is not good may end on an ``eof`` word of 0 octets, and its octets are not
specified beyond the rule that every word but the last carries 8. A good frame ends on a
word of 1 to 8 octets.

pMAC context
------------

The pMAC context keeps, across mPackets: whether a frame is open, its frame count, the
expected fragment count of the next SMD-C, its CRC, its stored octet count, and in the
output stage the 0 to 7 octets not yet sent as a full word. At a delimiter:

.. list-table::
   :header-rows: 1

   * - Delimiter
     - Action
   * - SMD-S
     - An open frame is discarded (``RX_ASSEMBLY``). A new frame opens with the frame
       count of the SMD, expected fragment count 0 and a new CRC.
   * - SMD-C, no frame open
     - SMD error. The mPacket is skipped and the reassembly stays closed, so the other
       fragments of a discarded frame are SMD errors too.
   * - SMD-C, frame open
     - Discarded (``RX_ASSEMBLY``) and closed if the fragment count octet is not one of
       the four codes, or the frame count is not the open frame's, or the fragment count
       is not the expected one. The mPacket is then skipped. Otherwise the mPacket
       continues the frame and the expected count advances by one, modulo 4.

At the end of an mPacket that belongs to the open frame:

.. list-table::
   :header-rows: 1

   * - End
     - Outcome
   * - code error (/E/ or another control character)
     - discarded (``RX_CODE``)
   * - input stopped
     - discarded (``RX_ABORT``)
   * - held octets are the FCS
     - frame ends, ``RX_RUNT`` with fewer than 60 stored octets, else ``RX_GOOD``
   * - held octets are the MCRC, mPacket of 64 data octets or more (MCRC included)
     - frame stays open for the next SMD-C
   * - held octets are the MCRC, mPacket under 64 octets
     - discarded (``RX_ASSEMBLY``)
   * - neither
     - discarded (``RX_ASSEMBLY``)

A frame whose stored octets would pass 1,518 is discarded (``RX_OVERSIZE``) at that
octet, and the rest of the mPacket is skipped. The decode stage turns the limits of 1,518 and of 60 stored
octets into the octets left before them, from the length registers alone, so that the
release count of a word meets them in a four-bit compare rather than after the length
adder. The final fragment has no minimum size. A
frame that arrives whole in one SMD-S mPacket with its FCS is an ordinary pMAC frame.

A discard ends the open frame on ``pmac_out`` with the first error seen, as ``kt_pkg``
defines the status codes: ``RX_CODE`` for a control character, ``RX_OVERSIZE``,
``RX_ABORT`` for an mPacket cut short by an input stop, and ``RX_ASSEMBLY`` for every fault
of the fragment protocol (counts, MCRC, fragment size, SMD-S while open, a bad check
sequence) and for a reassembly still open between fragments when the input stops. Only
``RX_ASSEMBLY`` counts as an assembly error. The pMAC stream never carries ``RX_FCS``.

The stream is repacked so every word of a frame but the last carries 8 octets, although
fragments end at any octet. A discarded frame ends on an ``eof`` word that holds the
octets not yet sent (0 to 7). A frame whose ``sof`` has not been sent yet gets ``sof`` and
``eof`` on one word. When the last fragment of a frame that ends ``RX_GOOD`` or ``RX_RUNT``
leaves more than 8 octets to send, the ``eof`` word follows one cycle after the last full
word. Words of one frame may be
separated by idle cycles, while express frames pass between its fragments.

Runt filter
-----------

The top places a ``kt_rx_mm_runt_filter`` on each of the two context streams of every port,
between ``kt_rx_mm`` and its consumers (the classifier and the buffer manager). It holds
the words of a frame until 64 octets have come in or the frame has ended. A frame that ends
with fewer than 60 stored octets (a runt, or any error before that length) is then dropped
whole and never starts on the context. Every other frame leaves one cycle behind its input
once it is released, so a frame of 64 octets or more is delayed by at most its first eight
words and its end by one cycle. Port control still counts every frame from the events of
``kt_rx_mm``, so the dropped frames appear in the MAC counters as before, but not in the
buffer manager's drop counters.

Without the filter, back-to-back runts offer frame starts as fast as one every 2.3 core
cycles on each port, far more than the one decision per cycle of the classifier. With it,
two starts on one port's contexts are at least 74 octet times apart (60 stored octets,
FCS, preamble, SMD, /T/ and one idle), which is 21 core cycles. The filter's word FIFO holds
16 words. While a frame waits for its fate, only its own words wait behind the frames
already released, which leave at one word per cycle, so at most 9 words are held.

Verify and response
-------------------

An SMD-V or SMD-R mPacket never reaches a context and never changes the pMAC state. It
pulses ``verify`` or ``response`` when it ends with /T/, has exactly 64 data octets, the
first 60 are zero, and the last 4 are the MCRC of those 60 octets. Any other verify or
response mPacket is ignored without an event.

Events
------

``mm.rx_ev`` (``kt_pkg::rx_events_t``) is registered. All fields are pulses of one core
cycle, and at most one frame ends per cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Pulses
   * - ``frame_end``
     - In the cycle of every ``eof`` word on either stream.
   * - ``express``, ``status``, ``octets``
     - With ``frame_end``: the stream, the ``eof`` status, and the octets of the frame
       as delivered on the stream (the sum of ``bytes`` of its words).
   * - ``smd_error``
     - Once for each mPacket with an SMD error, or SMD-C with no open frame, five cycles
       after the cycle that pops its start word.
   * - ``fragment``
     - Once for each mPacket whose delimiter is a valid SMD-C, whatever happens to it.
   * - ``assembly_ok``
     - With the ``eof`` of a pMAC frame that ends ``RX_GOOD`` and spans more than one
       mPacket.
   * - ``assembly_error``
     - With every ``eof`` of ``RX_ASSEMBLY``.
   * - ``verify``, ``response``
     - Once for each valid verify or response mPacket, five cycles after the cycle that
       pops its last word (six when that word is split).

Port control counts these events as follows.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
   * - MAC Merge assembly errors
     - ``assembly_error``
   * - MAC Merge SMD errors
     - ``smd_error``
   * - MAC Merge assembly OK
     - ``assembly_ok``
   * - MAC Merge fragments received
     - ``fragment``
   * - frames received OK, octets received OK
     - ``frame_end`` with ``RX_GOOD``, and its ``octets``
   * - FCS errors, runts, oversize, /E/ errors, aborts
     - ``frame_end`` with ``RX_FCS``, ``RX_RUNT``, ``RX_OVERSIZE``, ``RX_CODE``,
       ``RX_ABORT``

Resets and input stops
----------------------

The input stops when ``mm.rx_enable`` is low, ``mm.rx_ready`` is low (the FIFO read side is
frozen by a reset of either side) or ``mm.rx_clock_ok`` is low. The reader sees
``mm.rx_ready`` through the read register, one core cycle after it falls. At the first
cycle of a stop the reader ends an open mPacket (express and pMAC ``RX_ABORT``, verify
ignored), and one cycle later an open pMAC reassembly is discarded (``RX_ASSEMBLY``). Each
frame ends once. While stopped, the reader empties the FIFO without using the words. After
the stop, reception starts again at the next start word.

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - ``xgmii_rx_rst_n`` alone
     - Front end, fault detector and FIFO write side reset. The core sees ``rx_ready``
       fall two to three core cycles after the first receive edge of the reset, and open
       frames end as above. Words in the FIFO are lost. XGMII input is dropped until the
       write side is released, so a frame that starts in the first receive cycles after the reset is
       lost without an event.
   * - ``core_rst_n`` alone
     - Every core register resets. The streams and events are idle, and a frame in
       progress disappears without an ``eof``. The front end drops input while the FIFO
       write side is frozen, and reception restarts at a start word after release.
   * - ``mm.rx_enable`` low
     - Input stop in the core at once. The front end parks two receive cycles later.
   * - receive clock stopped
     - ``rx_clock_ok`` falls after 708 ns and the input stops. The words already in the
       FIFO are drained. A core reset in this state leaves ``rx_ready`` low until the
       clock runs again.

Latency and throughput
----------------------

Each context sustains line rate for back-to-back frames of every size from 64 to 1,522
octets with the minimum gap. The core side takes one word per cycle, so the only core
cycles lost are the split end word and the start hold after a pMAC end, at most 4 cycles
per mPacket against about 22 core cycles that the shortest mPacket takes on the wire.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - input register to the FIFO write, /T/ in the first written word
     - 2 receive cycles (12.8 ns)
   * - the same, /T/ in lanes 4 to 7 of a word with a lane-4 start
     - 3 receive cycles (19.2 ns)
   * - write pointer synchronizer and ``rd_valid``
     - 2 to 3 core cycles
   * - read register
     - 1 core cycle
   * - from the cycle that pops the last word to the ``eof`` word (s1 to s5)
     - 5 core cycles, 6 when the end word is split
   * - total, from the receive edge that samples the word with /T/ to the ``eof`` word
     - 32 to 44 ns

These figures hold when the FIFO holds no backlog, which is the case for an express frame
unless it follows a pMAC mPacket end within a few words. A scratch simulation of 64
express frames at every alignment measured 25.9 to 31.4 ns before the write register and
the read register were added, which add one receive cycle and one core cycle.

Decisions of the protocol model
-------------------------------

The receive rules above follow the decisions in "MAC Merge protocol models", section
"Decisions": the start hold before the decode stage, an unknown SMD leaving the
reassembly as it is, SMD-S discarding an open frame, SMD-C with no open frame as an SMD
error with the reassembly kept closed, and the count and check failures that discard the
reassembly. The counterexamples of that note are directed cases for the unit testbench.

Assertions
----------

``kt_rx_mm_chk`` is bound to every ``kt_rx_mm``. It checks that ``sof`` and ``eof`` alternate
on each stream, that every word but the last is full, that a good frame does not end on an
empty word, that the express stream never carries ``RX_ASSEMBLY`` and the pMAC stream never
``RX_FCS``, that two frames never end in one cycle, that
the frame end events match the ``eof`` words, that local and remote fault are never high
together, that no delimiter is decoded while a pMAC end is still in the check stages,
that the pMAC flush never meets another pMAC word, the one-step check of the synchronized
write pointer, that the FIFO never overflows, and that every ``sof`` word carries a stamp
with ``VALID``. ``kt_time_local_chk`` is bound to the local time.

Files
-----

``rtl/rx_mm/kt_rx_mm.f`` lists the synthesis sources, with the shared files first, and
``rtl/rx_mm/kt_rx_mm_chk.f`` the two checkers. The file list also holds the lint waivers of
the unit, read by Verilator only. To elaborate the unit alone as top, slang needs
``--allow-toplevel-iface-ports``, because its ports are interfaces.
