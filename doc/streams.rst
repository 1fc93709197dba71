Streams
=======

This note specifies the stream path of release 3: stream identification, the stream
filter with its gate and meter after IEEE Std 802.1Qci, and the interfaces that carry a
stream frame's outcome from the classifier to the buffer manager. The reference model
and the top-level tests are written from it (``doc/tb_streams.rst``). Replication and
elimination (``kt_frer``) are specified in the FRER notes, and this note only leaves room
for them.

A frame that belongs to no stream takes the release-2 path. A stream frame gets two
answers from the classifier. The decision comes early, as today, and says that a verdict
follows. The verdict comes after the frame's end and says whether the frame is kept and
how its R-TAG is edited at egress. The frame ends that drive the verdicts come from the
buffer manager's writers, because only the writer knows whether a frame was stored.

.. code-block:: text

   header record -> arbiter -> classify -> FDB DA lookup ------------------+-> decision (verdict_due)
                                        -> stream lookups -> header config +        |
                                                                                    v
   kt_bm writers -> end events -> record table -> end arbiter -> end pipeline     kt_bm slot and
                                                   (SDU, meter, counters) -> kt_frer -> verdict -> pending FIFO

Terms
-----

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``NUM_STREAMS``
     - 1,024, a power of two from 64 to 1,024
     - Stream handles, table entries and configuration words. Parameter of
       ``kt_switch`` and ``kt_classifier``.
   * - ``HANDLE_W``
     - 10
     - Width of a stream handle.
   * - ``STREAM_ROWS``
     - ``NUM_STREAMS / 4``
     - Rows of each way of the stream table, 16 to 256.
   * - ``STREAM_ROW_W``
     - log2(``STREAM_ROWS``), 4 to 8
     - Width of a row number.
   * - ``STREAM_CAM``
     - 16
     - Overflow CAM entries.
   * - ``STREAM_LOOKUP_LATENCY``
     - 6
     - Core cycles from a lookup request to its result.
   * - ``RECORD_SLOTS``
     - 8
     - Records kept per context, from the decision to the end event, or to the end
       arbiter for a stream frame.
   * - ``ETHERTYPE_RTAG``
     - 0xF1C1
     - R-TAG EtherType (IEEE Std 802.1CB, clause 7.8).

The R-TAG is six octets: the EtherType, two reserved octets and the 16-bit sequence
number. Its offset is 12 in an untagged frame and 16 behind a VLAN tag. Octet counts in
this note are stored octets, from the first octet of the DA, without FCS.

Decision
--------

``kt_decision_if`` gains one field. Everything else stays as in the classifier note.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Driver
     - Meaning
   * - ``verdict_due``
     - 1
     - classifier
     - With ``valid``: a verdict for this frame follows on ``kt_verdict_if``. Set exactly
       when the frame matched a stream and the decision's destination is not empty.

A stream frame whose decision is a drop (its gate is closed, or any drop row of the
classifier's table) has ``verdict_due`` clear, because the buffer manager frees it without
waiting. Its end still goes through the end pipeline, where it is counted.

A new reason code is added to ``reason_e``:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 7
     - ``RSN_DROP_GATE``
     - The frame's stream gate was closed when its header was classified.

The decision now leaves 13 cycles after its record wins the arbiter (10 in release 2).
Every record waits this fixed time, stream or not, so decisions of a context stay in
order. The worst cases of the classifier note grow by the same 3 cycles, to 75 cycles
after the header word on a port context and 127 on the CPU context.

End events
----------

``kt_bm`` reports one end event for every frame start on every context, in the order of
the starts, refused frames included, on ``kt_frame_end_if``. There is one instance per
context, driven by that context's writer, with at most one event per cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Driver
     - Meaning
   * - ``end_valid[c]``
     - 1 per context
     - ``kt_bm`` writer ``c``
     - One frame of context ``c`` has ended and its decision has been applied.
   * - ``end_seq[c]``
     - ``SEQ_W`` (4)
     - writer
     - Sequence tag of the frame, its frame-start count modulo 16.
   * - ``end_len[c]``
     - ``LEN_W`` (11)
     - writer
     - Octets received, counted for every frame (refused and truncated ones too),
       saturating at 2,047.
   * - ``end_good[c]``
     - 1
     - writer
     - The frame ended with ``RX_GOOD``, for a pMAC frame with a good final FCS.
   * - ``end_stored[c]``
     - 1
     - writer
     - The frame was not refused at its start, not truncated, and at least one of its
       destinations was admitted.

The event is given in the cycle after the later of two cycles: the one in which the
writer saw the frame's last word (or the start of the next frame, for a frame without an
end), and the one in which the frame's decision was applied by admission (or consumed,
for a refused frame). So ``stored``
is final when it is given, and a frame's event never comes before its decision. A
frame's ``stored`` does not depend on its verdict.

There is no handshake. The classifier writes each event into the context's record table
(see End pipeline), which always has a free place, because a context never has more than
``RECORD_SLOTS`` records in use. Its frame starts are at least 21 cycles apart, and a
record lives at most about 130 cycles from its header word (75 to the decision, then the
frame end and at most 54 cycles at the end arbiter and in the pipeline). The classifier matches
events to records by a per-context count of events, and ``end_seq`` is only checked by
an assertion. Events of non-stream frames only advance the count.

Verdicts
--------

The classifier gives one verdict for every decision that had ``verdict_due`` set, in the
order of the frame ends of each context, whatever became of the frame. ``kt_verdict_if``
carries at most one verdict per cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Driver
     - Meaning
   * - ``valid``
     - 1
     - classifier
     - A verdict.
   * - ``ctx``
     - ``CTX_W`` (5)
     - classifier
     - Context of the frame.
   * - ``seq``
     - ``SEQ_W`` (4)
     - classifier
     - Sequence tag of the frame.
   * - ``drop``
     - 1
     - classifier
     - Free the frame instead of enqueuing it.
   * - ``reason``
     - 3
     - classifier
     - ``verdict_reason_e``, below.
   * - ``edit``
     - 2
     - classifier, from ``kt_frer``
     - ``EDIT_NONE`` (0), ``EDIT_INSERT`` (1, insert an R-TAG), ``EDIT_REWRITE`` (2,
       rewrite its sequence number), ``EDIT_REMOVE`` (3, remove it).
   * - ``rtag_seq``
     - 16
     - classifier, from ``kt_frer``
     - Sequence number written by an insert or rewrite.
   * - ``tag_offset``
     - 1
     - classifier
     - 0: the R-TAG is, or is inserted, at octet 12. 1: at octet 16, behind a VLAN tag.

.. list-table::
   :header-rows: 1

   * - ``reason``
     - Name
     - ``drop``
     - Meaning
   * - 0
     - ``VERDICT_PASS``
     - 0
     - Passed the filter, the meter and recovery.
   * - 1
     - ``VERDICT_NOT_KEPT``
     - 1
     - The frame did not end good or was not stored. The buffer manager has dropped it
       already.
   * - 2
     - ``VERDICT_SDU``
     - 1
     - Longer than the stream's maximum SDU.
   * - 3
     - ``VERDICT_BLOCKED``
     - 1
     - The stream is blocked after an oversize frame.
   * - 4
     - ``VERDICT_RED``
     - 1
     - Red at the meter, or the meter marks all frames red.
   * - 5
     - ``VERDICT_YELLOW``
     - 1
     - Yellow at a meter with drop on yellow.
   * - 6
     - ``VERDICT_DISCARD``
     - 1
     - Discarded by a recovery function. Defined by the FRER specification.
   * - 7
     -
     -
     - Reserved for the FRER specification.

The edit fields are meaningful only with ``drop`` clear. A frame that passes with no FRER
function gets ``EDIT_NONE``. ``tag_offset`` is 1 when the frame carries a VLAN tag and 0
otherwise.

There is no handshake, for the same reason as for decisions: the buffer manager keeps a
place for every verdict it is owed. It applies the k-th verdict of a context to the k-th
decision of that context that had ``verdict_due`` set. The rules for the buffer manager
are these.

- A flagged frame keeps its frame slot, and so its cell list, until its verdict has been
  applied, whatever became of it. A drop verdict therefore frees exactly that frame's
  cells, and a slot is never reused before its verdict.
- A flagged frame that was refused at its start has no slot. Its verdict is consumed
  without effect, as is the verdict of a frame already dropped for a receive error,
  truncation or admission.
- A complete flagged frame moves to its pending FIFO as today, and the enqueue engine does
  not take it until its verdict is there. Frames behind it in that FIFO wait, which keeps
  the order of the context.
- A drop verdict is handled like a receive error: the writer frees the frame's cells and
  its reservations are returned. It is counted in ``DROP`` with the new reason 7
  (Verdict) of the buffer manager, unless an earlier reason applied.
- The edit, ``rtag_seq`` and ``tag_offset`` go into every descriptor of the frame at
  enqueue, so every copy carries the same number. The head cache holds the length on
  the wire: the stored length, plus 6 for an insert or minus 6 for a removal, and never
  below 60.

Unit ports
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - New port
     - Type
     - Meaning
   * - ``kt_classifier``
     - ``frame_end[2P+1]``
     - ``kt_frame_end_if.snk``
     - End events of every context.
   * - ``kt_classifier``
     - ``verdict``
     - ``kt_verdict_if.src``
     - Verdicts.
   * - ``kt_classifier``
     - ``stream_lines``
     - in, 8
     - Line states of the stream gate list.
   * - ``kt_classifier``
     - to and from ``kt_frer``
     - FRER specification
     - Stream ends out, results and ``frer_wait`` back.
   * - ``kt_bm``
     - ``frame_end[2P+1]``
     - ``kt_frame_end_if.src``
     - End events, one instance per writer.
   * - ``kt_bm``
     - ``verdict``
     - ``kt_verdict_if.snk``
     - Verdicts.
   * - ``kt_egress_sched``
     - ``stream_lines``
     - out, 8
     - Line states, from a flop.

``kt_decision_if`` gains ``verdict_due`` in both modports. ``kt_classifier`` takes the
parameter ``NUM_STREAMS``.

Reset
-----

The classifier, the buffer manager and ``kt_frer`` share ``core_rst_n``. A core reset in
mid-traffic clears every count of decisions, end events and verdicts on both sides, every
record table, the end pipeline, the latches of every stream and the stream gate list,
which stops as after ``STOP``. No event or verdict in flight survives, and the first ones
after reset belong to the first frame starts after reset. The stream RAMs keep their
contents, and the classifier clears them as described under Reset of the tables.

Stream identification
---------------------

Header capture
~~~~~~~~~~~~~~

The header record gains the DEI of the VLAN tag and the R-TAG: whether the EtherType at
octet 12 (untagged) or 16 (tagged) is 0xF1C1, and if so its sequence number. A header is
complete at octet 14 for an untagged frame, 18 for a tagged frame or an untagged frame
with an R-TAG, and 22 for a tagged frame with an R-TAG. The EtherType that the trap rules
see is still the one after any VLAN tag.

Keys and the table
~~~~~~~~~~~~~~~~~~

A key is a kind (0 destination, 1 source), a MAC address and a VID. A destination key
identifies by DA and VID (null stream identification, IEEE Std 802.1CB clause 6.4), a
source key by SA and VID (source MAC and VLAN stream identification, clause 6.5). The VID
is the frame's classified VID, so an untagged frame uses its port's ``PVID``. An entry
holds a valid bit, the kind, the MAC, the VID and a stream handle below ``NUM_STREAMS``,
72 bits in all. Several keys may name one handle.

The table is four ways of ``STREAM_ROWS`` rows and a 16-entry CAM of registers. Each row
holds two entries of 72 bits, read and written together, so a way is a single-port RAM of
144-bit words and a key has eight candidate slots in the ways. There are twice as many
slots as streams.

Hash functions
~~~~~~~~~~~~~~

The row of a key in way ``w`` is found in three steps.

1. Take the 12-bit hash of way ``w`` of the forwarding database (its note, "Hash
   functions") over the 60-bit value ``{VID, MAC}``, with bit 11 of the VID chunk
   inverted for a source key. For a destination key this is the database's row.
2. Rotate the result left by ``w`` within 12 bits.
3. Fold it to ``STREAM_ROW_W`` bits: cut it into pieces of ``STREAM_ROW_W`` bits from
   bit 0 up, the last piece padded with zeros, and XOR the pieces.

Rows of some keys, in hexadecimal, for checking a model:

.. list-table::
   :header-rows: 1

   * - Kind
     - MAC
     - VID
     - 1,024 streams, ways 0 to 3
     - 256 streams
     - 64 streams
   * - 0
     - 0180C200000E
     - 1
     - D5, FE, 58, E5
     - 19, 32, 25, 0B
     - 8, 1, D, B
   * - 1
     - 0180C200000E
     - 1
     - DD, FF, 78, E1
     - 11, 36, 05, 1B
     - 0, 0, F, F
   * - 0
     - 020000000001
     - 1
     - 10, 02, 54, 20
     - 15, 02, 15, 08
     - 1, 2, 1, 2
   * - 1
     - 001122334455
     - 100
     - F5, 27, 39, 05
     - 36, 1B, 1B, 2D
     - A, 5, A, 5
   * - 0
     - 91E0F000FE00
     - 3
     - 1F, 58, 40, C4
     - 0E, 31, 38, 07
     - E, D, 4, 8

With these functions a placement model put ``NUM_STREAMS`` random keys at every size
from 64 to 1,024 in 2,000 draws each with no failure, using at most 3 CAM entries. The
hash is linear, so a set of keys that differ only in a few bit positions (for example
1,024 MACs that step by 256) can crowd rows and fill the CAM. Sequential MACs in the low
bits place without the CAM.

Placement and host commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the host writes the table, through one write engine that works like the database's
and uses the cycles that lookups leave free. The host stages a key and a handle and
writes a command. The engine reads the candidate rows of the four ways and compares the
CAM, decides, and writes one row of one way, both entries at once, or one CAM entry. A
lookup therefore sees the old entry or the new one.

.. list-table::
   :header-rows: 1

   * - Command
     - Code
     - Action
     - Results
   * - ``INSERT``
     - 1
     - A key that is present gets the new handle where it is. A new key goes to the first
       free entry (entry 0 before entry 1) of the lowest-numbered way that has one in its
       candidate row, otherwise to the lowest free CAM entry.
     - ``INSERTED`` or ``REPLACED`` with the location, ``FULL``
   * - ``DELETE``
     - 2
     - Remove the staged key.
     - ``DELETED`` with the location and handle, ``NOT_FOUND``
   * - ``LOOKUP``
     - 3
     - Find the staged key.
     - ``FOUND`` with the location and handle, ``NOT_FOUND``
   * - ``READ``
     - 4
     - Read way ``LOCATION`` (0 to 3), row ``ROW``, entry ``SLOT``, or CAM entry ``ROW``
       when ``LOCATION`` is 4.
     - ``READ`` with the entry, valid or not

``FULL`` is the error status of a failed insert. The table is unchanged and the window's
event 3 pulses. A handle at or above ``NUM_STREAMS``, any other code and a ``READ``
beyond the table finish at once with ``BAD_COMMAND``. A command written while one is
busy is ignored, as in the database. A key is never held twice.

Command details
~~~~~~~~~~~~~~~

The points below were left open above and are settled in ``kt_classifier_stream_table``.

- Only ``INSERT`` checks the staged handle against ``NUM_STREAMS``, because the other
  commands do not use it.
- A ``READ`` of a way row at or above ``STREAM_ROWS``, or of a CAM entry above 15, is a bad
  command. A ``READ`` of the CAM ignores ``SLOT`` and reports it as 0.
- ``INSERTED`` and ``REPLACED`` return the entry written, ``DELETED`` and ``FOUND`` the
  entry found. ``FULL``, ``NOT_FOUND`` and ``BAD_COMMAND`` return a zero location and
  entry. A deleted entry, a row cleared after reset and a CAM entry never written read as
  zero.
- ``cmd_done`` pulses in the cycle after the command's write, if any, reached the RAM or
  the CAM, and ``cmd_busy`` is already low in that cycle, so the next command can be written at
  once. A bad command ends two cycles after it is written.
- A command needs a cycle without a lookup request for its read, and a way write needs a
  cycle in which the way RAMs are not read, so lookups in every cycle hold a command back until they
  pause (``make test-stream_table``, back_to_back).
- The table clears its ways in its first ``STREAM_ROWS`` cycles after reset and stays busy,
  with every lookup missing, for ``NUM_STREAMS`` cycles, so ``TABLE_STATUS.BUSY`` and
  ``CFG_STATUS.BUSY`` clear within a few cycles of each other.

Lookups
~~~~~~~

A header makes one lookup for each kind that its ingress port enables in
``STREAM_ID_EN``, so at most two, and only when the classifier makes its DA lookup (port
frames below the trap rows, and CPU frames with ``LOOKUP``). A destination match wins over
a source match. The destination lookup is requested 3 cycles after the grant, with the
database's DA lookup, and the source lookup in the next cycle. After a grant whose port
enables both kinds the arbiter grants nothing in the next cycle, so the lookup port takes
one request per cycle and a grant still costs at most two cycles, as the classifier's
bounds assume.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after request
     - Step
   * - L0
     - 0
     - Hash and fold of the registered key, row numbers registered.
   * - L1
     - 1
     - Way RAMs read.
   * - L2
     - 2
     - RAM outputs registered.
   * - L3
     - 3
     - Eight key compares, four ways by two entries.
   * - L4
     - 4
     - CAM compare, 16 entries.
   * - L5
     - 5
     - Hit and handle selected as an OR over the matches (a key is held once), registered.
   * - result
     - 6
     - ``hit`` and ``handle`` with the request's tag.

Engine reads enter L0 in cycles with no lookup request, and engine writes wait for a
cycle in which nothing entered L0 in the cycle before, as in the database.

Header stage
------------

Both lookup results are in hand 10 cycles after the grant. The handle of the winning
match reads the header configuration word (see Configuration) in the next cycle, and the
decision stage uses the word and the gate state 12 cycles after the grant, as follows.

- The gate is closed when ``GATE_MODE`` is closed, when it follows a line of the stream
  gate list that is closed in that cycle, or when the stream's gate latch is set. A closed
  gate gives a drop decision with ``RSN_DROP_GATE``, ahead of every row below the trap rows.
- With ``IPV_EN`` the decision's class is ``IPV`` instead of the class from the PCP map.
- With ``MASK_EN`` the destination is found as for a DA hit whose entry mask is ``MASK``
  (the rows ``RSN_DROP_FILTER`` to ``RSN_FORWARD`` of the classifier's table), whatever
  the database returned. This is how a stream is replicated onto two ports.
- The record keeps the handle, whether the gate was closed, ``CLOSE_INVALID``, the DEI,
  the R-TAG and the tag offset for the end pipeline.

The decision stage sees a line change two cycles after the core edge at which its time
is reached, one cycle later than ``sched_gates`` shows a gate change.

Configuration
-------------

Each stream has two configuration words, each in its own 1R1W RAM of ``NUM_STREAMS``
words, because the header stage and the end pipeline read them independently. A host
``WRITE`` writes both words in the same cycle. A frame classified before the write and
ending after it uses the old header word and the new end word.

.. list-table:: Header configuration word (20 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``GATE_MODE``
     - 0 open, 1 closed, 2 follow ``LINE``, 3 closed.
   * - 4:2
     - ``LINE``
     - Line of the stream gate list.
   * - 5
     - ``CLOSE_INVALID``
     - A good frame that meets the closed gate sets the stream's gate latch, which keeps
       the gate closed until software clears it.
   * - 6
     - ``IPV_EN``
     - Replace the class.
   * - 9:7
     - ``IPV``
     - Class of the stream's frames.
   * - 10
     - ``MASK_EN``
     - Replace the destinations.
   * - 19:11
     - ``MASK``
     - Destination ports, bit ``NUM_PORTS`` for the CPU.

.. list-table:: End configuration word (160 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``CIR``
     - Committed rate in units of 2^-30 octets per core cycle (2.682 bit/s).
   * - 63:32
     - ``EIR``
     - Excess rate, same unit.
   * - 83:64
     - ``CBS``
     - Committed burst size in octets.
   * - 103:84
     - ``EBS``
     - Excess burst size in octets.
   * - 114:104
     - ``MAX_SDU``
     - Largest frame passed, in stored octets. 0 turns the check off.
   * - 115
     - ``BLOCK``
     - An oversize good frame sets the stream's block latch.
   * - 116
     - ``METER_EN``
     - Meter the stream. Without it every frame is green and no meter state changes.
   * - 117
     - ``COUPLING``
     - Committed tokens that overflow go to the excess bucket.
   * - 118
     - ``COLOR_AWARE``
     - A frame with DEI set enters the meter yellow. Clear for color-blind.
   * - 119
     - ``DROP_YELLOW``
     - Drop yellow frames.
   * - 120
     - ``MARK_RED``
     - A red frame sets the stream's red latch, and every frame is red while it is set.
   * - 127:121
     -
     - Reserved, written as zero.
   * - 159:128
     - FRER
     - Generation and recovery settings. Defined by the FRER specification, which may
       widen the word.

A rate field is round(rate in bit/s / 8 / 360 x 10^6 x 2^30). 10 Gb/s is 3,728,270,222.

Each stream also has three latches, kept in flops: the gate latch, the block latch and
the red latch. They are set by the end pipeline and cleared by the host command
``CLEAR``. A stream's frames share its gate, meter and latches whatever port they come
from, so the meter of a stream that enters on two paths sees both copies.

Stream gate list
----------------

The switch has one stream gate list, an instance of the scheduler's gate list block
(``kt_egress_sched_gcl``) in ``kt_egress_sched``, with two banks of ``GCL_DEPTH``
entries, base time, cycle time, arming, ``STOP``, ``GATE_DEFAULT`` and the stop on a PTP
step, all as in the scheduler note. Its eight gate bits are the eight lines (bit ``l``
set: line ``l`` open), and the operation field of an entry is ignored. Its lookahead,
close times and HOLD outputs are left unconnected. The scheduler gives the line states
to the classifier on ``stream_lines`` (8 bits), registered, and the classifier registers
them once more before the decision stage.

End pipeline
------------

Record tables and the end arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each context keeps ``RECORD_SLOTS`` records, at the frame-start count modulo 8. Every
decision writes its record. The end event of a non-stream frame frees its record, and the
end event of a stream frame marks it ended with its length, good and stored bits, for the
end arbiter, which frees it. The end arbiter takes one ended record per cycle, round
robin among the contexts whose oldest stream record has ended, so every context's records
leave in order. A cycle in which no record is taken is given to a host operation, if
one waits. ``kt_frer`` can ask the arbiter to skip the next cycle (``frer_wait``), so that
a frame that needs two recovery updates costs two cycles. The FRER specification defines
when it asks.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Step
   * - E0
     - End arbiter. Record, handle, length and bits registered.
   * - E1
     - End configuration RAM, meter state RAM and counter RAM read at the handle. Latches
       read.
   * - E2
     - RAM outputs registered. Forward from E3 to E7 for the same handle. SDU check.
       Elapsed time taken and clamped.
   * - E3
     - Rate times elapsed time, first half: the 16-bit partial products of ``CIR`` and
       ``EIR``.
   * - E4
     - Second half: sum, scale and saturate.
   * - E5
     - Committed bucket: refill, overflow, green test and take.
   * - E6
     - Excess bucket: refill with the coupled overflow, yellow test and take. Color, red
       latch, counter increments.
   * - E7
     - Meter state, counters and latches written. The end goes to ``kt_frer``.
   * - E8 on
     - ``kt_frer``. The verdict leaves at most 20 cycles after E0.

The state that a frame reads at E1 may still be changed by up to six frames of the same
stream ahead of it, in E2 to E7 or written in the cycles before its read returns. The
time of the last update, the counters and the latches are taken at E2 from the youngest
of them. The buckets are a feedback loop from one frame of a stream to the next, so each
bucket's refill, test and take fit in one stage (E5 and E6), and a frame takes its
levels there from the youngest frame ahead, the one a cycle ahead from the stage's own
output register. The products depend only on the times, which are known at E2, so they
stay off the loop. The results are those of handling the records one at a time in E0
order, which is what the model does.

At E7 the end goes to ``kt_frer`` with the context, tag, handle, ingress port, the good
and stored bits, whether the frame passed the filter and the meter, whether it is
flagged, and its R-TAG and offset. ``kt_frer`` returns one result per end, in order, with
the discard, the edit and the sequence number. The FRER specification defines the
signals. In this tree ``kt_frer`` is built but not connected (``doc/frer.rst``), and the
end pipeline gives the verdict itself at E8, with ``EDIT_NONE`` and ``rtag_seq`` 0.

What a frame changes
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Frame
     - Counters
     - Gate and block latches
     - Meter state and red latch
     - ``kt_frer``
   * - did not end good
     - none
     - none
     - none
     - told, changes nothing
   * - good, not stored
     - yes
     - yes
     - none
     - told, changes nothing
   * - good and stored
     - yes
     - yes
     - yes, if it reached the meter
     - yes

A frame reaches the meter when its gate was open, it is not oversize and its stream is not
blocked. A verdict is given only for a flagged decision. It is ``VERDICT_NOT_KEPT`` for a
frame that did not end good or was not stored, otherwise the first of ``VERDICT_BLOCKED``,
``VERDICT_SDU``, ``VERDICT_RED``, ``VERDICT_YELLOW`` that applies, otherwise the result of
``kt_frer``.

Maximum SDU
~~~~~~~~~~~

A frame is oversize when ``MAX_SDU`` is not 0 and its ``end_len`` is above ``MAX_SDU``.
With ``BLOCK`` an oversize good frame sets the block latch, and while it is set every
frame of the stream is dropped at the end with ``VERDICT_BLOCKED`` and counted as an SDU
drop.

Meter
~~~~~

The meter is the two-rate three-color bandwidth profile that IEEE Std 802.1Qci (clause
8.6.5.1.3, flow meter instance table) takes from MEF 10.3. The arithmetic below is exact,
and the model uses it bit for bit.

- Time is ``METER_TIME``, a 32-bit count of core cycles from reset. A frame's time ``t`` is the
  value in the cycle in which it is in E2. The state holds the two bucket levels ``C``
  and ``E`` (36 bits each, in units of 2^-16 octets) and the time ``t0`` of the last
  update (32 bits).
- The elapsed time is ``d`` = min(``t`` - ``t0``, 2^31 - 1) cycles. The hardware keeps
  ``t0`` modulo 2^32 and two flop bits per stream that record whether it was updated in
  the current or the last half-period of 2^31 cycles, so an idle stream never sees a
  wrapped difference.
- The products are ``pc`` = min(floor(``CIR`` x ``d`` / 2^14), 2^36 - 1) and ``pe``
  likewise with ``EIR``. Clamping the time to the burst size over the rate would need a
  divide, so the time is clamped to a fixed bound and the product saturated at the
  bucket width, and the refill below clamps it to the burst size.
- Refill: ``c1`` = ``C`` + ``pc``. If ``c1`` is above ``CBS`` x 2^16, the overflow ``o``
  is the excess and ``c1`` = ``CBS`` x 2^16, else ``o`` = 0. Then ``e1`` = min(``E`` +
  ``pe`` + (``o`` if ``COUPLING``), ``EBS`` x 2^16).
- The frame's length is ``L`` = (``end_len`` + 4) x 2^16, FCS included. It enters green,
  or yellow if ``COLOR_AWARE`` and its DEI is set.
- A green frame with ``L`` <= ``c1`` is green and takes ``L`` from ``c1``. Otherwise a
  frame with ``L`` <= ``e1`` is yellow and takes ``L`` from ``e1``. Otherwise it is red
  and takes nothing. With the red latch set every frame is red.
- A red frame sets the red latch when ``MARK_RED`` is set. Red frames are dropped. Yellow
  frames are dropped when ``DROP_YELLOW`` is set, after taking their tokens, and are
  forwarded unchanged otherwise.
- The state becomes ``c1``, ``e1`` and ``t0`` = ``t``.

The host command ``METER_RESET`` sets ``C`` to ``CBS`` x 2^16, ``E`` to ``EBS`` x 2^16,
``t0`` to the time of its slot, and clears the red latch. The elapsed clamp is 5.97 s, so
a bucket idle for longer refills fully only if its burst size is at most 5.97 s of its
rate.

The model cannot know the cycle in which a frame is in E2, which follows the end event by
2 cycles plus the wait at the end arbiter. A frame whose color would change within 60
cycles of its end event is outside what a test can check exactly, and the meter tests
keep their frames away from such edges.

Counters
~~~~~~~~

Six 48-bit counters per stream sit in one 288-bit word of the counter RAM, and a frame
updates its word once. Only good frames count.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts good frames of the stream
   * - ``MATCHED``
     - every one
   * - ``PASSED``
     - not dropped by the gate, the SDU check or the meter, including those not stored
   * - ``GATE_DROPS``
     - dropped at the header because the gate was closed
   * - ``SDU_DROPS``
     - oversize, or dropped while blocked
   * - ``RED``
     - red at the meter
   * - ``YELLOW``
     - yellow at the meter, dropped or not

While ``DROP_YELLOW`` does not change, ``MATCHED`` = ``PASSED`` + ``GATE_DROPS`` +
``SDU_DROPS`` + ``RED`` + (``YELLOW`` if ``DROP_YELLOW``). Frames that ``kt_frer``
discards count as passed here and in the FRER counters there.

Host operations
~~~~~~~~~~~~~~~

``READ_COUNTERS``, ``READ_CLEAR_COUNTERS``, ``CLEAR`` and ``METER_RESET`` enter the end
pipeline in a free cycle of the arbiter, so they are ordered with the frames of the
stream. A counter read copies the six counters of one word, read in one cycle with the
forward applied, into the snapshot registers, so the six values are from the same
instant. ``READ_CLEAR_COUNTERS`` writes zeros in the same slot, and no increment is lost.

Reset of the tables
~~~~~~~~~~~~~~~~~~~

After reset the classifier writes every row of the four ways empty, one row per cycle,
and every configuration word (gate open, no mask, no SDU check, meter off, FRER field
zero), counter word and meter state word, one handle per cycle. The CAM and the latches
are cleared by the reset. Until ``NUM_STREAMS`` cycles have passed every lookup misses,
and both command registers read as busy and ignore commands.

Choices of the implementation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The end pipeline (``kt_classifier_stream_end``) settles these points, which the rules above
leave open.

- A frame dropped at the header gate is not checked against ``MAX_SDU``. It sets no block
  latch and is counted in ``MATCHED`` and ``GATE_DROPS`` only.
- With ``METER_EN`` clear the red latch has no effect, and every frame that reaches the
  meter is green.
- Every entry of the pipeline, frame or host operation, writes back its meter state,
  counters and latches at E7, changed or not. A forward then only compares handles.
- The time, the age bits and the gate and block latches are final at E2 and are forwarded
  there. The buckets and the red latch are final only at E5 and E6, and the counters at
  E7, where the increments decided at E6 are added. A frame in E2 to E6 therefore also
  takes them from the frame of its handle that finishes them in that cycle. The result is
  the same as a forward at E2 from finished frames.
- The two age bits of a stream count the half-periods since its last update, saturating
  at 2, and all of them step when bit 31 of ``METER_TIME`` changes. Reset sets them to 2,
  so the first frame of a stream that was never reset sees the clamped elapsed time.
- A host ``READ`` reads the header word in a cycle in which the header stage does not
  read, before it enters the end arbiter. It waits as long as the header stage reads in
  every cycle.
- A command with a handle at or above ``NUM_STREAMS`` or an unknown code answers
  ``ERROR`` in the next cycle without entering the arbiter. Other commands answer when
  their entry leaves E7, and the snapshot registers keep the last counter read.
- ``latch_set`` pulses when a frame sets a latch that was clear.

The unit testbench of the end pipeline is described in ``doc/tb_stream_end.rst``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A table ``INSERT`` or ``DELETE`` and a lookup of the same key
     - The lookup returns the old entry or the new one, never a mixture.
   * - A ``WRITE`` and a frame of the stream in flight
     - The frame uses the header word of its decision cycle and the end word of its E1
       cycle, which may be the old and the new.
   * - ``CLEAR`` of a latch and a frame that sets it
     - Ordered at the end arbiter. The one taken later wins.
   * - ``READ_CLEAR_COUNTERS`` and frames of the stream
     - Each frame is counted either in the snapshot or after the clear, never lost and
       never twice.
   * - ``METER_RESET`` and frames of the stream
     - Ordered at the end arbiter. Frames taken before it are metered with the old
       buckets.
   * - Apply pulse and a header
     - A decision made before the pulse used the old ``STREAM_ID_EN``. Both lookups of one
       header use one setting.
   * - A line change and a header
     - The gate is judged with the line state in the decision stage.
   * - Copies of one stream frame from two ports, ending in one cycle
     - The end arbiter takes them in its round-robin order, and the meter and ``kt_frer``
       see them in that order.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Need
     - Provided
   * - Stream table lookups, two per header, 8 ports of 64-octet frames
     - 238 M/s
     - 360 M/s, one per cycle. The 122 M/s left serve the write engine.
   * - End pipeline, one per stream frame end
     - 119 M/s at 8 ports
     - 360 M/s, less the cycles ``kt_frer`` asks to skip
   * - Verdict after the end event
     - 20 + 2 x (2P + 1) cycles, 54 at 8 ports
     - E0 to the verdict in 20 cycles, behind at most one end of every other context,
       each costing at most two cycles. An earlier ended record of the same context adds
       one more round.
   * - Writer frame slots, 8 ports of 64-octet stream frames with aligned ends
     - a slot held from the start to the verdict
     - eight slots per writer (``doc/bm.rst``, Slot and pending sizing)
   * - Stream table slots, ``NUM_STREAMS`` random keys
     - every key placed
     - 2 x ``NUM_STREAMS`` slots, eight candidates per key, 16 CAM entries
   * - Decision after the grant
     - off the latency path for frames of 128 octets and more
     - 13 cycles

Registers
---------

The stream registers are in the classifier window (0x90000) from offset 0x1000, and the
stream gate list in the scheduler window (0xC0000) at 0x1800. Reserved bits read as zero
and ignore writes. Only ``STREAM_ID_EN`` is shadowed. The staged registers are copied
when a command is accepted.

The classifier window's events, unused until now, become: 0 a table command finished, 1
a stream command finished, 2 a stream latch was set, 3 an insert failed with ``FULL``.

.. list-table:: Classifier window, stream block
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x1000
     - ``STREAM_ID_EN``
     - RW, shadowed
     - 0
     - Destination identification in bits ``NUM_PORTS``:0 and source identification in
       bits ``16 + NUM_PORTS``:16, bit ``p`` for port ``p``, bit ``NUM_PORTS`` for the
       CPU port.
   * - 0x1004
     - ``STREAM_INFO``
     - RO
     - build
     - ``NUM_STREAMS`` in bits 10:0.
   * - 0x1010
     - ``KEY_MAC_LO``
     - RW
     - 0
     - Staged MAC bits 31:0.
   * - 0x1014
     - ``KEY_MAC_HI``
     - RW
     - 0
     - Staged MAC bits 47:32 in bits 15:0, ``KIND`` in bit 16 (1 source).
   * - 0x1018
     - ``KEY_VID``
     - RW
     - 0
     - Staged VID in bits 11:0.
   * - 0x101C
     - ``KEY_HANDLE``
     - RW
     - 0
     - Staged handle in bits 9:0.
   * - 0x1020
     - ``TABLE_INDEX``
     - RW
     - 0
     - ``ROW`` in bits 7:0, ``SLOT`` in bit 8, ``LOCATION`` in bits 18:16, for ``READ``.
   * - 0x1024
     - ``TABLE_CMD``
     - WO
     - 0
     - Command code in bits 3:0. Reads return 0.
   * - 0x1028
     - ``TABLE_STATUS``
     - RO
     - 0
     - ``BUSY`` bit 0, ``DONE`` bit 1, ``RESULT`` bits 7:4, ``LOCATION`` bits 10:8,
       ``SLOT`` bit 11, ``ROW`` bits 23:16. Result codes: 1 ``INSERTED``, 2 ``REPLACED``,
       3 ``FULL``, 4 ``DELETED``, 5 ``NOT_FOUND``, 6 ``FOUND``, 7 ``READ``, 8
       ``BAD_COMMAND``.
   * - 0x102C
     - ``RESULT_HANDLE``
     - RO
     - 0
     - Handle in bits 9:0, ``VALID`` in bit 16 (for ``READ``).
   * - 0x1030, 0x1034, 0x1038
     - ``RESULT_MAC_LO``, ``RESULT_MAC_HI``, ``RESULT_VID``
     - RO
     - 0
     - Key of the entry read, laid out as the staged key registers.
   * - 0x1040
     - ``CFG_HANDLE``
     - RW
     - 0
     - Handle of the next stream command, bits 9:0.
   * - 0x1044
     - ``CFG_CMD``
     - WO
     - 0
     - Code in bits 3:0: 1 ``WRITE``, 2 ``READ``, 3 ``CLEAR`` (latches named in bits
       10:8: gate, block, red), 4 ``READ_COUNTERS``, 5 ``READ_CLEAR_COUNTERS``, 6
       ``METER_RESET``. Reads return 0.
   * - 0x1048
     - ``CFG_STATUS``
     - RO
     - 0
     - ``BUSY`` bit 0, ``DONE`` bit 1, ``ERROR`` bit 2 (handle at or above
       ``NUM_STREAMS`` or unknown code), and after ``READ`` the latches in bits 10:8.
   * - 0x1050
     - ``CFG_GATE``
     - RW
     - 0
     - Bits 9:0 of the header word.
   * - 0x1054
     - ``CFG_DEST``
     - RW
     - 0
     - ``MASK_EN`` in bit 16, ``MASK`` in bits 8:0.
   * - 0x1058
     - ``CFG_SDU``
     - RW
     - 0
     - ``MAX_SDU`` in bits 10:0, ``BLOCK`` in bit 16.
   * - 0x105C
     - ``CFG_METER``
     - RW
     - 0
     - ``METER_EN`` bit 0, ``COUPLING`` bit 1, ``COLOR_AWARE`` bit 2, ``DROP_YELLOW``
       bit 3, ``MARK_RED`` bit 4.
   * - 0x1060, 0x1064
     - ``CFG_CIR``, ``CFG_CBS``
     - RW
     - 0
     - ``CIR`` in bits 31:0, ``CBS`` in bits 19:0.
   * - 0x1068, 0x106C
     - ``CFG_EIR``, ``CFG_EBS``
     - RW
     - 0
     - ``EIR`` in bits 31:0, ``EBS`` in bits 19:0.
   * - 0x1070
     - ``CFG_FRER``
     - RW
     - 0
     - Bits 159:128 of the end word. Fields defined by the FRER specification.
   * - 0x1080 + 8k, 0x1084 + 8k
     - counter ``k`` low, high
     - RO
     - 0
     - Snapshot of the last ``READ_COUNTERS``: k = 0 ``MATCHED``, 1 ``PASSED``, 2
       ``GATE_DROPS``, 3 ``SDU_DROPS``, 4 ``RED``, 5 ``YELLOW``. High words in bits
       15:0.

``READ`` loads the staged configuration registers from the two words of ``CFG_HANDLE``.
``BUSY`` and ``DONE`` of both command registers behave as the database's ``STATUS``. The
offsets 0x1074 to 0x107C are left for the FRER specification, and other offsets of the
block answer SLVERR. Offset 0x438 (``DECISIONS_7``) is now decoded and counts
``RSN_DROP_GATE``.

The stream gate list block at 0xC1800 has the registers of a port's gate list block, at
the same offsets from 0x00 to 0x2C, without ``GUARD_BAND`` (0x20) and the shapers. Its
``GATE_STATUS`` bits 23:16 are the line states and ``GATE_DEFAULT`` reset 0xFF opens every
line. Its error flags raise the scheduler window's event 2 and its switchover event 3.

The buffer manager's ``DROP[d][7]`` counts frames of ingress port ``d`` freed by a drop
verdict, so reason 7 no longer answers SLVERR.

Tests
-----

Each line is a test, with the case it covers.

- RV3-1: insert ``NUM_STREAMS`` random keys at 64, 128, 256, 512 and 1,024 streams, all
  placed, each found by lookup and by traffic. One more key beyond the table and the CAM
  ends with ``FULL`` and event 3, and the table is unchanged.
- Placement against the model: the rows of the table above, a key in the CAM, delete and
  reinsert, ``REPLACED``, a lookup in the cycle of an entry write sees old or new.
- RV3-2: 8 ports of 64-octet FRER stream frames at line rate with aligned ends,
  no refusal, every verdict within 54 cycles of its end event, and a drop verdict frees
  exactly its frame's cells (free count back to reset value).
- RV3-3: copies A and B of one frame, A refused at start (then truncated, then not
  admitted in two more runs) and B stored, A first at the end pipeline. A gets a verdict,
  takes no tokens and no sequence number, and B passes.
- RV3-5: a frame with a bad FCS meets a closed gate with ``CLOSE_INVALID``, and an oversize
  bad frame meets ``BLOCK``. Neither latch is set, no counter moves, and the next good
  frame passes.
- DR-13: two and three frames of one stream end in consecutive cycles (two ports, and
  the two contexts of one port). With ``CIR`` and ``EIR`` 0 and ``CBS`` and ``EBS`` of
  one frame each after ``METER_RESET``, the colors are green, yellow, red whatever the
  timing. With rates set, colors, buckets and counters equal the model's.
- Meters against the model at the rates of the scheduled workload, color-blind and
  color-aware, with and without coupling, drop on yellow, mark all frames red and its
  clear, and a stream idle for more than 2^31 cycles (the testbench moves
  ``METER_TIME`` forward, across its wrap).
- Stream gates with the stream gate list switching at PTP times, every line, a switchover,
  a step, and the gate latch set by a good frame and cleared by software.
- Decisions and verdicts: ``verdict_due``, IPV and destination masks, destination winning
  over source, a frame with a drop decision that gets no verdict, edit fields with and
  without a VLAN tag.
- Interfaces, by assertions: per-context counts of end events and verdicts match the
  sequence tags, no verdict without a flagged decision, no end event before its decision,
  records never above ``RECORD_SLOTS``, one verdict per cycle.
- Core reset in mid-traffic with stream frames between decision and verdict, then a
  frame in the first cycle after the tables are cleared.
- Counter reads under traffic: ``READ_CLEAR_COUNTERS`` of a busy stream loses no count,
  and the identity of the counters holds.
- Release 1 and 2 targets still hold, the express latency also for express frames of a
  metered stream, and the stream tests run at 64 and 1,024 streams.
