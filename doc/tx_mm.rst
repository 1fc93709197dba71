Transmit MAC Merge
==================

``kt_tx_mm`` builds the mPackets of one port from its two egress streams and drives the
port's transmit XGMII. All framing, the cut decision, HOLD and the verify mPackets run on
the core clock. Finished XGMII words cross into the transmit clock through a transmit FIFO,
and a small front end in the transmit domain sends them, or idle when the FIFO is empty.

.. code-block:: text

   emac_in -> cell buffer -+                                                 core | tx
                           +-> controller -> word select -> CRC and -> packer -> FIFO -> front end -> XGMII
   pmac_in -> cell buffer -+   (pick, cut)    and R-TAG     delimiters            (8 words)
                                              edit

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
     - Port number. It names the instance only.
   * - ``core_clk``, ``core_rst_n``
     - in
     -
     - Core clock and its synchronous active-low reset.
   * - ``xgmii_tx_clk``, ``xgmii_tx_rst_n``
     - in
     -
     - Transmit clock of the port and its synchronous active-low reset.
   * - ``xgmii_txd[63:0]``, ``xgmii_txc[7:0]``
     - out
     - tx
     - Transmit XGMII, lane 0 in bits 7:0 and control bit 0. Driven from a register.
   * - ``emac_in``
     - ``kt_cell_if.snk``
     - core
     - Stream ``2p``, express frames.
   * - ``pmac_in``
     - ``kt_cell_if.snk``
     - core
     - Stream ``2p+1``, preemptable frames.
   * - ``mm``
     - ``kt_mm_if.tx``
     - core
     - ``tx_enable``, ``preempt_active``, ``add_frag_size``, ``verify_req``,
       ``response_req``, ``send_remote_fault``, ``hold`` and ``start_ok`` in, ``tx_ev``,
       ``tx_ready``, ``wait_octets``, ``sent_busy``, ``sent_class`` and ``sent_octets``
       out.
   * - ``CPU_PORT``
     - parameter
     -
     - Source port number of frames from the CPU (``NUM_PORTS``).
   * - ``time_bus``
     - ``kt_time_if.snk``
     - core
     - Only ``mark_toggle`` and ``mark`` are used, by the transmit domain's local time.
   * - ``two_step``
     - ``kt_two_step_if.src``
     - core
     - Tag and stamp of each two-step frame, in the order the frames left.
   * - ``time_locked``
     - out
     - core
     - The transmit domain's local time is locked, after a two-stage synchronizer.

Cell streams
------------

Each stream has its own buffer of ``TX_CELL_CREDITS`` (4) cells, so the buffer manager
starts with four credits per stream. A cell beat without ``abort`` is stored in the cycle
it is seen. A cell is finished with when its last octet has been read for the wire, or when
it is discarded, and each finished cell returns one ``credit`` pulse. Credits are paid out
at most one per cycle, two or more cycles after the cell is finished.

The frame length and class are taken from ``frame_len`` and ``tclass`` of the ``first``
cell, and ``bytes`` is not used. The R-TAG edit of the frame (below) can make the frame on
the wire six octets longer or shorter than ``frame_len``. A frame that is shorter than 60
octets on the wire is padded with zero octets to 60 before the FCS, so the frame on the wire
is never a runt. A stored length of 0 is not allowed. Lengths above 1,518 are sent as given.

A frame may start only when the stream holds its ``first`` cell and either holds a second
cell or the first cell is also ``last``. A cut frame may resume under the same rule applied
to the cell that holds its next octet. We call an express frame that meets this rule
*ready*. The rule keeps the FIFO from running dry inside an mPacket, because the core
reads a cell in eight cycles and sends it in about 18, and the buffer manager bounds the
wait of a started frame for its next cell (``doc/bm_egress.rst``, Latency).

``done`` pulses once for every frame that had its ``start`` (below), two or more cycles
after the read of its last octet for the wire is issued or after the frame is discarded.
Done pulses are paid out one per cycle, so several discarded frames give several pulses in
a row.

An ``abort`` beat discards every cell held for the stream and returns their credits. If
the stream's frame was still being read, its mPacket ends with the error tail (below), and
a pMAC frame that was cut and waits to resume is forgotten. A started frame discarded this
way gives its ``done`` pulse and one ``tx_ev.aborted`` pulse. A frame that has not started
gives neither, because the buffer manager gives it back to its queue. The next cell must be
a ``first`` cell. A frame that has been read completely is not affected by a later abort.

R-TAG edit
----------

The ``first`` cell also carries the frame's R-TAG edit in ``edit``, ``rtag_seq`` and
``tag_offset``, as the verdict gave it (``doc/streams.rst``, "Verdicts"). The R-TAG is six
octets, 0xF1C1, two zero octets and the sequence number with its high octet first. It sits
at octet 12, or at octet 16 when ``tag_offset`` is set.

.. list-table::
   :header-rows: 1

   * - ``edit``
     - Frame on the wire
     - Length on the wire, before padding
   * - ``EDIT_NONE``
     - the stored octets
     - ``frame_len``
   * - ``EDIT_INSERT``
     - an R-TAG with ``rtag_seq`` placed ahead of the stored octet at the offset
     - ``frame_len`` + 6
   * - ``EDIT_REWRITE``
     - the stored octets, with ``rtag_seq`` in octets 4 and 5 of the R-TAG
     - ``frame_len``
   * - ``EDIT_REMOVE``
     - the stored octets without the six at the offset
     - ``frame_len`` - 6

``frame_len`` stays the stored length. The cell buffer derives the length on the wire when
it writes the first cell, and the padding to 60 octets applies to that length. A stored
frame of 60 octets whose R-TAG is removed therefore leaves as 54 octets followed by 6 zero
octets. The FCS and every MCRC are computed over the edited octets, and every length that
the transmit side uses is the length on the wire after padding: the fragment minimum and
the end rule of the cut (so the 123-octet rule counts the edited frame), the wait figures,
``sent_octets`` and ``octets`` of ``tx_ev``.

An insert needs the stored octets ahead of the offset, and a rewrite or a removal needs the
six octets of the R-TAG. The checker asserts both on every ``first`` cell. The transmit side
does not look for the EtherType itself, so it rewrites or removes whatever six octets lie at
the offset.

Realigner
~~~~~~~~~

The controller walks the frame by its positions on the wire and reads one stored word for
each data word it issues. ``kt_tx_mm_edit`` forms the wire word in the word select stage,
from the stored word just read and the stored word read before it:

- Octets ahead of the offset pass unchanged.
- An insert places the R-TAG octets and then sends octets 2 to 7 of stored word *k* - 1
  followed by octets 0 and 1 of stored word *k* as wire word *k*, so wire word *k* reads
  stored word *k*.
- A removal sends octets 6 and 7 of stored word *k* followed by octets 0 to 5 of stored
  word *k* + 1 as wire word *k*, so wire word *k* reads stored word *k* + 1. The cell buffer
  is idle in the cycle of the frame's header, and the first stored word is read there.
- A rewrite replaces octets 4 and 5 of the R-TAG in place.

The realigner needs the word number only up to word 3, because the R-TAG ends by octet 21
at either offset. A stored word past the end of the frame is not read, and the octets that
would come from it lie past the length on the wire and are masked to zero. A frame shorter
than 64 stored octets still reads its words up to word 7, which all lie in its single
cell. A cell is released after the read of its last word, or of the frame's last stored
word.

When a pMAC word is cut, the realigner keeps the stored word read before it with the pMAC
context, because express frames may pass before the continuation reads the cut word again.
The continuation's header restores it.

The realigner adds no cycle to any frame, so the latency table holds for every edit, and
the realigner takes nothing from the express latency budget. ``express_latency_idle``
measures the table with ``EDIT_NONE`` frames only. The realigner is a 5-to-1 octet multiplexer (stored word, previous word, the two shifted
words and the R-TAG octet) between the word select and the masking of stage 1, with its
selects decoded from registered beat fields. ``EDIT_NONE`` frames take the same path with
the multiplexer set to the stored word.

Frame start and refusal
-----------------------

A new frame is checked in the cycle its header would be issued, which is after the
mPacket ahead of it, its check, /T/ and gap, and after the pick described below. The
``start_ok`` bits (bit 0 eMAC, bit 1 pMAC) are registered on the way in, so the check uses
the permit of the cycle before. This keeps every path from ``start_ok`` inside the unit.
If the bit of the frame's stream is set, the header goes and ``start`` pulses on the stream
in that cycle. If it is clear, no header goes and ``refuse`` pulses instead. A continuation of a cut frame is not a new start and is never refused.

From the edge of a refusal the stream's buffer drops every cell it holds and every later
cell beat, with one ``credit`` for each, until an abort beat closes the refusal. That
abort beat is not a frame discard, so it gives no ``done`` and no ``tx_ev.aborted``. An
abort beat in the same cycle as ``refuse`` was sent before the buffer manager saw the
refusal, so it is handled as an ordinary abort and the refusal stays open.

Frames taken while ``tx_ready`` is low are read and dropped without the check. They get
``start`` and later ``done``, as every frame dropped at a transmit reset did before.

Order of mPackets
-----------------

The controller picks the next mPacket only between mPackets. It takes the first of these
that applies:

#. a ready express frame;
#. a response mPacket, if one was requested;
#. a verify mPacket, if one was requested;
#. the cut pMAC frame, once ``hold`` is low and the rest of the frame is ready;
#. a new pMAC frame, if no pMAC frame is cut, ``hold`` is low and the frame is ready.

Nothing is started while ``tx_enable`` is low or ``send_remote_fault`` is high. An mPacket
already started is always finished. ``hold`` is registered before use, so a pick made in
the first cycle in which ``hold`` is high still goes ahead, and no pMAC frame or
continuation is picked from the next cycle on. A pick issues its header one cycle later, so
a pMAC frame can start in the cycle after ``hold`` rises. While the transmit FIFO is full
the whole pipeline waits, so a header can be issued later than one cycle after its pick,
and a pick is never undone by ``hold`` once made. This register stage is part of
HOLD's own timing and counts in the guard band that a gate schedule places before an
express window.

``verify_req`` and ``response_req`` are one-cycle pulses that set a pending flag each.
Several requests before the mPacket goes out give one mPacket. The flags are cleared while
``tx_enable`` or ``tx_ready`` is low. Verify and response mPackets may go out between two
fragments of a cut frame, like express frames.

The format of a pMAC frame is fixed when its header is issued. With ``preempt_active``
high it starts with SMD-S and may be cut. With ``preempt_active`` low it is sent as an
ordinary SMD-E frame and is never cut. A frame started with SMD-S is finished with SMD-C
continuations even if ``preempt_active`` falls while it waits. Express frames and verify
and response mPackets are never cut.

mPacket formats
---------------

Every mPacket starts with /S/ in lane 0 or lane 4 and ends with /T/ after its four check
octets.

.. list-table::
   :header-rows: 1

   * - mPacket
     - Octets after /S/
     - Data
     - Check
   * - express, pMAC with preemption off
     - six 55, SMD-E
     - frame octets and padding
     - FCS
   * - pMAC start
     - six 55, SMD-S\ *f*
     - frame octets up to the cut, or the whole frame
     - MCRC if cut, else FCS
   * - pMAC continuation
     - five 55, SMD-C\ *f*, fragment count *n*
     - frame octets from the cut
     - MCRC if cut again, else FCS
   * - verify, response
     - six 55, SMD-V or SMD-R
     - 60 zero octets
     - MCRC

The frame count *f* starts at 0 after a core reset and advances by one, modulo 4, with
every SMD-S frame. A frame started with SMD-E does not advance it. The fragment count *n*
is 0 on the first continuation of each frame and advances by one, modulo 4, on every
further continuation.

The check covers the frame octets from the first octet of the frame up to the last octet
before the check, across all earlier fragments. An FCS is the CRC-32 of those octets as
zlib's ``crc32`` gives it, low octet first, and an MCRC is that value XOR ``0x0000FFFF``
(see "Frames and delimiters" in the interface specification). Express frames between two
fragments do not disturb the pMAC check.

An mPacket that is stopped by an abort ends with the error tail, four /E/ characters and
/T/, in place of the check octets. The receiver sees a code error at the first /E/.

Cut
---

A pMAC frame in the SMD-S format is cut when a cut is requested and the cut boundary is
legal. A cut is requested while an express frame is ready and could start (``tx_enable``
high, ``send_remote_fault`` low, ``tx_ready`` high, ``start_ok`` bit 0 set), or while
``hold`` is high.

Octets are numbered from 0 at the first octet of the frame on the wire. Let *m* be the
first octet of the current mPacket (0 for SMD-S, the cut point for a continuation), *L* the
frame length on the wire after the R-TAG edit and padding, without the FCS, and *a* = ``add_frag_size`` as sampled when the mPacket's
header was issued. A boundary *c* (the mPacket carries octets *m* to *c* - 1) is legal
when

- *c* >= *m* + 60 + 64 x *a*, so the fragment has its minimum, and
- *c* <= *L* - 60, so at least 64 octets of the frame remain with the FCS.

A frame of 123 octets or fewer with its FCS therefore has no legal boundary, and a frame of
124 octets has exactly one, after octet 59. Both rules are checked again for every
continuation.

The controller issues the frame one 8-octet word of the frame per cycle (the first word of
a continuation may be partial). For each word it checks the request and takes the first
legal boundary at or after both the fragment minimum and the first octet of the word not
yet issued. So the cut falls after the first octet at which both rules hold, counted from
the controller's position when the request is seen, and it may fall in any lane. A
boundary that lies exactly on a word edge is taken while issuing the next word, with no
octet of that word sent. The MCRC, /T/ and the gap follow, then the express frames, and
the continuation starts as soon as the order above allows.

Since the minimum is 4 modulo 8 and the controller issues whole words after the first, a
cut falls on an octet position that is a multiple of 4 from the start of the frame, so the
MCRC starts in lane 0 or 4. This is the earliest cut that 64-bit XGMII allows. /S/ sits in
lane 0 or 4 and the transmitter issues one 8-octet word per cycle, so the first legal octet
that any transmitter on this interface reaches after a request is such a position. The
framing pipeline itself places the MCRC in any lane, and the tests cut with the frame's /S/
in lane 0 and in lane 4 for every ``add_frag_size``.

The controller runs ahead of the pins by the words in the transmit FIFO (at most 8), the
four pipeline registers and the packer. A request therefore cuts at the first legal
boundary after the octet that the controller reaches, which can be up to about 100 octets
later on the wire than the octet on the pins when the request was made.

Gap and lane of /S/
-------------------

The gap is counted from the octet after the last check octet up to the octet before /S/,
so /T/ is its first octet. Its nominal length is 12. The next /S/ must fall in lane 0 or 4,
so with *r* the distance of the nominal start past a lane 0 or 4 boundary (0 to 3), and a
deficit *d* that starts at 0:

- *r* = 0: the gap is 12;
- *d* + *r* <= 3: the gap is 12 - *r* and *d* becomes *d* + *r*;
- otherwise: the gap is 16 - *r* and *d* becomes *d* + *r* - 4.

Every gap is therefore 9 to 15 octets, and back-to-back mPackets average exactly 12 over
any run in which *d* returns to its start value. The same rule follows an MCRC, an FCS and
the error tail. The gap is written into the FIFO with its mPacket. When the FIFO empties
between mPackets, the front end adds whole idle words, which only lengthens the gap. The
deficit is kept in the core and is cleared while ``tx_ready`` is low.

Transmit FIFO and front end
---------------------------

The packer writes a word of 64 data and 8 control bits, and the stamp mark (below), into
an 8-word ``kt_async_fifo`` only while the FIFO has room, and the whole pipeline waits while it is full. Words from /S/
to the last gap word of an mPacket are written, and nothing is written between mPackets.
The last four idle octets of a gap before a lane 4 start are written with the next
mPacket's first word.

The front end in the transmit domain sends one word on every ``xgmii_tx_clk`` edge:

- a word from the FIFO, when it has one;
- the first word of an mPacket that follows an empty FIFO only on the clock after the word
  is first seen, so that the core is at least two words ahead, and an mPacket that
  follows another one without a break is not held;
- idle (07 in every lane, all control bits set) when the FIFO is empty between mPackets;
- remote fault ordered sets (9C 00 00 02 in lanes 0 to 3 and again in lanes 4 to 7,
  control 0x11) instead of idle while ``send_remote_fault``, synchronized into the
  transmit domain by two flops, is high.

If the FIFO is empty inside an mPacket, the front end sends /E/ in lane 0, /T/ in lane 1
and idle in lanes 2 to 7. It then drops FIFO words up to the next word that holds /S/, and
the core sees one ``tx_ev.underrun`` pulse. An underrun needs a stream that does not
deliver its next cell in time, and the checker treats it as an error.

Transmit stamps
---------------

A frame is stamped when its first cell has ``src_port`` equal to ``CPU_PORT`` and its
control beat (``meta`` with ``first``) has ``CTL_TWO_STEP_BIT`` set. Each cell buffer keeps
the request and the tag (``CTL_TAG_LSB`` and up) of its first cells. When the controller
issues the header of an SMD-E or SMD-S mPacket, the head cell of its stream is the frame's
first cell. A requested header pushes the tag into a queue of four and marks the SMD octet,
and the mark follows that octet through the packer into a 73rd bit of the transmit FIFO.
Continuations, verify and response mPackets are never marked. A header that finds the tag
queue full is not marked, its frame gets no stamp, and ``missed`` of ``two_step`` pulses
for one cycle so that the time unit counts it.

The front end pops the marked word at the edge that puts it on ``xgmii_txd``. In the next
cycle the transmit domain's ``kt_time_local`` holds that edge's time, and the stamp (lane 7
for /S/ in lane 0, else lane 3, plus ``TX_PIN_TIME``) is formed. It waits one more cycle,
in which ``UNCERTAIN`` is set if the local time has a step that no mark has brought
(``doc/time_local.rst``), and is then written into an 8-entry ``kt_async_fifo`` to the
core. A marked word dropped after an underrun gives a stamp without
``VALID``, so every tag gets exactly one stamp. The core pops a stamp with the oldest tag
into a register that offers both on ``two_step`` until ``ready``.

While ``tx_ready`` or the stamp FIFO's ``rd_ready`` is low, the tag queue is emptied and
nothing is popped. Both fall at a transmit reset and the FIFO handshakes clear the marked
words and the stamps in flight, so the tags stay paired and such frames give no entry. An
entry already offered is held through the reset.

Reports to the scheduler
------------------------

The reports are registered and describe the controller in the cycle before. They are
taken where the controller issues octets to the framing pipeline, four or more cycles
before the transmit FIFO, so they run ahead of the pins by the lead below.

``wait_octets[0]`` (eMAC) and ``wait_octets[1]`` (pMAC) bound the octets that the
controller must still issue before a new frame of that stream could have its header
issued. They count the rest of the mPacket in progress with its check and a gap of 15
octets (/T/ included), which is the longest that the deficit idle count gives.

.. list-table::
   :header-rows: 1

   * - Controller
     - Octets counted
   * - between mPackets
     - 0
   * - mPacket picked, header not issued
     - 8, the data from the mPacket's first octet to the end of the padded frame, 19
   * - data
     - the data from the next octet not issued, 19 (19 alone after an abort)
   * - check and /T/
     - 19
   * - gap
     - the gap octets not issued

For the eMAC stream, a pMAC mPacket that may still be cut counts only up to its first
legal boundary at or after the next octet not issued, which is where a ready express frame
would cut it, plus 19. The pMAC figure adds the rest of a cut frame that waits to resume
(8 octets of header, the remaining data and 19), unless that rest is the mPacket in
progress. The sum saturates at 4,095. Express frames that could still come ahead of a
pMAC frame are not counted.

``sent_busy`` is high from the cycle after the header of a frame's mPacket is issued up
to the cycle after its last gap beat, and low for at least one cycle between two
mPackets. ``sent_class`` is the ``tclass`` of the frame's first cell, kept for its
continuations. ``sent_octets`` is the count of octets issued in the cycle before,
including the eight of /S/, preamble and SMD (or SMD-C and the fragment count), the
padding, the check, /T/ and the gap. Verify and response mPackets belong to no class and
leave ``sent_busy`` low.

Lead to the pins
----------------

``TX_LEAD_NS`` (112 ns) bounds the time from the start of the cycle in which the permit
of a frame is sampled to its /S/ on ``xgmii_txd``. The header is issued at the earliest in
the next cycle. The worst case is a full transmit FIFO.
A header is issued only in a cycle in which the pipeline moves, so at the next edge at most
these octets are ahead of the /S/:

* eight FIFO words and the packer's output word,
* the beats in the CRC and packing stages and the packer's stage, at most 20 octets, which
  put the /S/ in lane 4 of the third word behind the output word.

The front end sends one word per transmit clock, so the /S/ leaves on the twelfth transmit
edge after the issue, within 12 x 6.4 ns plus the cycle of the issue (2.8 ns) and four
octets (3.2 ns), which is 82.8 ns from the start of the issue cycle and 85.6 ns from the
permit. With the FIFO empty the path is the pipeline, the write pointer synchronizer and
the start hold, under 48 ns from the permit. ``make test-tx_mm`` measures every
frame start against the pins in the tests that check the reports, from the start of the
cycle of its permit, and the worst lead seen over 7,635 frames in 17 tests is 76.8 ns.

Events
------

``tx_ev`` fields are one-cycle pulses from registers in the core domain.

.. list-table::
   :header-rows: 1

   * - Field
     - Pulse
   * - ``frame_end``, ``express``, ``octets``
     - One cycle after the read of a frame's last octet is issued (the final fragment for
       a cut frame). ``express`` is set for an eMAC frame. ``octets`` is the length on the
       wire after the R-TAG edit and padding, FCS excluded. Frames discarded by an abort or while ``tx_ready`` is low
       give no ``frame_end``.
   * - ``fragment``
     - One cycle after the header of every SMD-C mPacket is issued.
   * - ``hold``
     - One cycle after ``hold`` rises while ``preempt_active`` is high.
   * - ``verify_sent``, ``response_sent``
     - One cycle after the header of a verify or response mPacket is issued.
   * - ``underrun``
     - Once for every underrun, about six core cycles after the front end sees it.
   * - ``aborted``
     - Once for every frame discarded by an abort beat or dropped while ``tx_ready`` is
       low, paid out one per cycle.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``core_rst_n`` alone
     - Clears both cell buffers, the controller, the pipeline, the counts and the
       deficit, without credit or done pulses. The FIFO handshake clears the transmit side
       of the FIFO. The front end ends an mPacket in progress with /E/ /T/ and then sends
       idle until the handshake releases the FIFO. Cells are accepted in the first cycle
       after the reset, but ``tx_ready`` stays low until the handshake ends, and frames
       picked before then are dropped as for a transmit reset.
   * - ``xgmii_tx_rst_n`` alone
     - The front end sends idle from the first clock of the reset. ``tx_ready`` falls when
       the handshake reaches the core and stays low until the FIFO is released. While it
       is low, the pipeline is flushed, the mPacket in progress is abandoned, and every
       frame taken from the streams is read and dropped at full speed with its ``done``
       and ``aborted`` pulses and credits. A cut frame waiting to resume is dropped
       likewise when its cells arrive. Verify and response requests are cleared. Frames
       picked after ``tx_ready`` rises are sent normally.
   * - both
     - As for ``core_rst_n``.

Nothing reaches the transmit pins from the core while ``tx_ready`` is low.

Latency
-------

On an idle port an express frame goes from its cells to the pins in these steps.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - the cell that makes the frame ready is on ``emac_in``
     - core cycle 0
   * - held count updated, frame picked
     - cycle 1
   * - header issued
     - cycle 2
   * - word select, CRC and delimiters, packer
     - cycles 3 to 5
   * - header word written into the FIFO
     - end of cycle 6 (19.4 ns)
   * - write pointer synchronized, start hold, output register
     - 4 transmit clock edges after the write (19.2 to 25.6 ns, by clock phase)

The idle-port latency is therefore 39 to 45 ns from the cycle of the cell that makes the
frame ready. We measured 44 to 54 ns from the first of two back-to-back cells over 40
frames.

Behind a pMAC frame in the SMD-S format the express frame also waits for the pMAC words already ahead of the controller, the cut
(up to the fragment minimum, or the rest of a frame that can no longer be cut), the check,
/T/ and the gap. We measured at most 147 ns from the first express cell to its /S/ with
1,518-octet pMAC frames back to back and ``add_frag_size`` 0, over 1,200 express frames at
random times, and 224 ns with ``add_frag_size`` 3. The budget allows 184 ns for the cut
wait, the gap, the FIFO and the synchronizers.

Timing
------

Every stage starts from flops: the controller's pick and its per-word cut checks (8-bit
word compares, no 11-bit add), the 8-to-1 word select with the R-TAG multiplexer, masking
and the octet shift,
the CRC-32 over 0 to 8 octets with its own stage, the delimiter and check octet mux, and
the packer's 16-octet shift. The pipeline enable is the FIFO's ``wr_full`` and fans out to
about 700 flops.

Assertions
----------

``kt_tx_mm_chk`` is bound to every instance. It checks that a frame starts only with its
permit or while it is dropped at a transmit reset, that a refusal comes only without the
permit and never with a start, that every ``done`` follows a ``start`` of its stream, that
no MCRC follows an SMD-E header, that no eMAC mPacket is cut, that every header starts in lane 0 or 4, that no new
pMAC frame is picked while ``hold`` is seen, that no cell arrives without credit, that the
cell after an abort or a ``last`` cell is a ``first`` cell, that the FIFO is written only
with room, that no underrun occurs, that no stamp meets a full stamp FIFO, and that a
``two_step`` entry holds until it is taken, and that the edit of every ``first`` cell fits
its stored length. ``kt_tx_mm_edit_chk`` is bound to the realigner. It checks that a
removal, and nothing else, reads its first stored word with the header, that a
continuation of an edited frame restores a word saved at its cut, that verify and response
mPackets carry no edit, that the edit fields stay the same through an mPacket, that a new
frame's first data word is word 0 and that word numbers never go back. ``kt_async_fifo_chk``
covers both FIFOs and ``kt_time_local_chk`` the local time.

Status
------

``kt_tx_mm`` is lint-clean under Verilator ``-Wall`` and slang. The unit lint reads
``rtl/tx_mm/kt_tx_mm_lint.vlt``, which waives only the warnings that come from linting a
unit whose ports are interfaces. slang needs ``--allow-toplevel-iface-ports`` for the same
reason. ``make test-tx_mm`` runs the unit testbench, 81 tests, all passing. A development
bench (random frames on both streams, HOLD, verify
requests, aborts, transmit resets and remote fault, with a decoder that reassembles and
checks every mPacket) passed 204 runs with the checker on and every flop starting at a
random value, 12 seeds of each of 17 settings. These include directed runs in which every cut must fall exactly at the
fragment minimum for ``add_frag_size`` 0 to 3, and resets of either domain under traffic.
That bench predates the R-TAG edit and has not been run since.

Of the 81 tests, 57 send every frame with ``EDIT_NONE`` and are the tests of the unit
before the R-TAG edit, unchanged. The 24 tests named ``edit_*`` are listed in
``doc/tb_mac_merge.rst``. Twelve of them run earlier tests (random preemption, reports,
aborts, reset bursts, refusals and slow cells) with a random edit and tag offset on every
frame that can take one. ``make test-tx_mm-sweep`` adds a run with random edits for each of its 40
random preemption seeds. Those 40 runs passed when run on their own from the sweep's
list, and the sweep as a whole was not run.

The testbench checks commit at start and the reports in the tests below, and in the
four ``preempt_random`` runs. In every test each ``done`` must follow a ``start`` of its
stream. Where the reports are checked, every frame start is paired with its header on the
wire for the lead, and each cycle's wait figure is compared with the end on the pins of
the mPacket in progress. The end is the next /S/ or 15 octets after /T/, whichever comes
first. The eMAC figure is checked only while an express frame is ready and its permit
stays set until it starts, and the pMAC figure only while no cut frame waits. Each
``sent_busy`` span must match the next mPacket of a class on the wire, with its octets
from /S/ to /T/ plus 8 to 14 octets of gap.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result (``make test-tx_mm``)
   * - ``refusal_held_abort_next``
     - 80 frames of 64 to 256 octets on both streams, permits flipped at random, abort
       beat in the cycle after each refusal
     - 177 eMAC and 607 pMAC refusals, every frame sent once, wait slack at least 28.6 ns
   * - ``refusal_cells_arriving``
     - 80 frames of 300 to 1,518 octets, preemption on, up to three cells sent after each
       refusal
     - 84 and 377 refusals, every frame sent once
   * - ``refusal_hold``
     - pMAC frame refused, HOLD raised before its abort beat, an express frame under HOLD
     - no pMAC start under HOLD, the refused frame sent after HOLD falls
   * - ``abort_unstarted``
     - frames held on both streams with ``tx_enable`` low, then an abort beat on each
     - no ``done`` and no ``tx_ev.aborted``, frames sent once when offered again
   * - ``reports_afs0``, ``reports_afs3``
     - back-to-back pMAC frames of four classes and express frames of four classes,
       some back to back, preemption on
     - lead at most 75.4 ns, wait slack at least 28.7 ns, sent octets per mPacket met
   * - ``edit_reports_afs0``, ``edit_reports_afs3``
     - as above, with a random R-TAG edit on each frame
     - lead at most 76.6 ns, wait slack at least 28.6 ns, sent octets per mPacket met
   * - ``edit_wait``
     - one pMAC frame at a time on an idle port, removals from 54 to 70 and 124 to 136
       stored octets, inserts into 50 to 60 and 112 to 124, rewrites, ``add_frag_size`` 0
       and 1, preemption off and on
     - the largest figure of each frame exact: 8 + *L* + 19 for the pMAC figure, and the
       same for the eMAC figure unless the frame can be cut, then 8 + 60 + 64 x *a* + 19

The wait check against the pins has at least 28.6 ns of slack in every run, because the
measured lead stays well below ``TX_LEAD_NS``, so it would not catch a figure that is
short by fewer than about 35 octets. A figure counted on the stored length would be 6
octets off for an edited frame, which is why ``edit_wait`` checks the figures exactly on
an idle port.

The elaboration check finds no latch, loop, undriven or multiply driven net. The unit's
synthesis figures with the R-TAG edit are in ``doc/synthesis.rst``, from the synthesis step
of its layout (``make pnr-synth-kt_tx_mm``) and from the whole switch (``make synth``).
In the unit's own runs the worst endpoint is the reload register of the transmit domain's
local time, reached from the time bus mark. Most of the edit's flops hold the edit fields
of the four cell slots of each stream and the realigner's two words.
``doc/layout.rst`` gives the layouts of the tree's RTL.
