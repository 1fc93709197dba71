Sequence generation and recovery in kt_frer
============================================

``kt_frer`` holds 256 sequence generation functions and 256 vector recovery functions
after IEEE Std 802.1CB-2017, Frame Replication and Elimination for Reliability, with the
R-TAG as the only sequence encapsulation. The classifier's end pipeline hands it every end
of a stream frame at E7 (``doc/streams.rst``), and it returns one result per end, in
order, with the discard, the R-TAG edit and the sequence number. A stream with recovery
enabled passes an individual function for its member stream (function base plus ingress
port) and then a compound function for the stream, either of which may be absent. A stream
with generation enabled takes its next number from its generation function when the frame
is kept.

The update rules of the recovery pipeline were decided with the Murphi model
(``doc/frer_model.rst``). The unit is built in ``rtl/frer`` and tested on its own
(``make test-frer``). Its connection to the classifier, the register block and the edit at
egress are not built yet.

Unit ports
----------

All ports are on the core clock. The unit is reset with ``core_rst_n``, shared with the
classifier and the buffer manager.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``rst_n``
     - 1
     - in
     - Synchronous reset, low active.
   * - ``tick``
     - 1
     - in
     - One-cycle pulse every millisecond, which paces the sweep (below).
   * - ``end_valid``
     - 1
     - in
     - A stream frame end, E7 of the end pipeline. At most one per cycle.
   * - ``end_cfg``
     - 32
     - in
     - With ``end_valid``: the FRER field of the stream's end configuration word, bits
       159:128 (``frer_cfg_t``, below).
   * - ``end_port``
     - 4
     - in
     - Ingress port, ``NUM_PORTS`` for the CPU.
   * - ``end_good``, ``end_stored``
     - 1 each
     - in
     - The end event's good and stored bits.
   * - ``end_passed``
     - 1
     - in
     - The frame passed the gate, the SDU check and the meter.
   * - ``end_rtag``, ``end_rtag_seq``
     - 1, 16
     - in
     - The frame carries an R-TAG, and its sequence number.
   * - ``end_tag_offset``
     - 1
     - in
     - The R-TAG is, or is inserted, at octet 16 behind a VLAN tag. Returned with the
       result.
   * - ``frer_wait``
     - 1
     - out
     - Registered. The end arbiter skips the cycle after a cycle in which it is high.
   * - ``result_valid``
     - 1
     - out
     - One result per end, in the order of the ends.
   * - ``result_discard``
     - 1
     - out
     - With ``result_valid``: recovery did not pass the frame (``VERDICT_DISCARD``).
   * - ``result_edit``
     - 2
     - out
     - ``rtag_edit_e``, meaningful with ``result_discard`` clear.
   * - ``result_seq``
     - 16
     - out
     - Number of an insert or rewrite, otherwise the frame's own number.
   * - ``result_tag_offset``
     - 1
     - out
     - ``end_tag_offset`` of the end.
   * - ``cmd_valid``, ``cmd_ready``
     - 1 each
     - in, out
     - A host command is taken in a cycle in which both are high.
   * - ``cmd``
     - 3
     - in
     - ``frer_cmd_e``, below.
   * - ``cmd_index``
     - 8
     - in
     - Function of the command.
   * - ``cmd_settings``
     - 92
     - in
     - Settings written by ``FRER_CMD_WRITE`` (``frer_settings_t``, below).
   * - ``read_valid``, ``read_index``
     - 1, 8
     - out
     - A counter read has left the pipeline, and its function.
   * - ``read_counters``
     - 288
     - out
     - With ``read_valid``: the function's counter word (``frer_counters_t``).
   * - ``latent_status``
     - 256
     - out
     - Latent error status, one flop per function.
   * - ``latent_event``
     - 1
     - out
     - Pulse for every latent error test that fired, for the interrupt.

The tick comes from a divider of the core clock by 360,000 outside the unit. The time
unit's ``pps`` gives one pulse a second, which is too coarse for the reset timeout.

End configuration FRER field
----------------------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``generation``
     - Generation function of the stream.
   * - 15:8
     - ``individual_base``
     - The individual function of a frame is this plus its ingress port, modulo 256.
   * - 23:16
     - ``compound``
     - Compound function of the stream.
   * - 24
     - ``generation_en``
     - Number the frame from the generation function.
   * - 25
     - ``individual_en``
     - Pass the frame through its individual function.
   * - 26
     - ``compound_en``
     - Pass the frame through the compound function.
   * - 27
     - ``remove``
     - Remove the R-TAG of a frame that recovery passes.
   * - 31:28
     -
     - Reserved, written as zero.

Every combination of the enables is legal, with ``remove`` ignored while
``generation_en`` is set. Recovery runs first, so a stream with both recovers and then
numbers afresh the frames it passed, as a relay system that eliminates and replicates
again does. A field of zero leaves the frame untouched.

The edit of a result with ``result_discard`` clear is:

- a frame that did not end good, was not stored or did not pass the filter and meter:
  ``EDIT_NONE``, and no number is taken;
- ``generation_en``: ``EDIT_INSERT`` for a frame without an R-TAG, ``EDIT_REWRITE`` for one
  with it, and ``result_seq`` is the number taken;
- ``remove`` and the frame has an R-TAG: ``EDIT_REMOVE``;
- otherwise ``EDIT_NONE``.

A frame passes if every function of its chain passed it, and a frame without a recovery
function always passes. A frame with a recovery function that was not kept gets
``result_discard`` set, and the classifier's ``VERDICT_NOT_KEPT`` or filter reason comes
ahead of it.

Generation
----------

Each generation function holds GenSeqNum (IEEE Std 802.1CB-2017, 7.4.1), 16 bits in flops.
A frame that was kept, that recovery passed and whose stream has ``generation_en`` takes
the value when it leaves S3, and the value steps by one modulo 2^16. The host command
``FRER_CMD_GEN_RESET`` sets it to zero (SequenceGenerationReset). A reset in the cycle in
which a frame of the same function takes a number wins, so that frame keeps the old
number and the next frame takes 0. Reset sets every function to 0.

Frame ends and results
----------------------

An end waits in a queue of 16 entries, with its functions resolved, until it is issued.
An end that finds the queue empty is issued in the cycle in which it arrives. Every end
takes at least one slot, also one of a stream without recovery (a plain slot that reads
no function), so the results leave S3 in the order of the ends. The result is registered
after S3, so the result of a lone single-slot end is on the outputs four cycles after the
end was on the inputs. The compound slot of a two-slot end adds one cycle.

``frer_wait`` is high in the cycle after

- an end that needs two slots arrived,
- a sweep or host slot was issued while an end was waiting,
- any cycle in which the queue holds 8 ends or more,

and during reset and the initialization after it. Each skip of the end arbiter gives back
the slot that was spent. The arbiter sees the request in the cycle after the end arrived
and skips the cycle after that, and the free cycle takes seven more to reach ``kt_frer``.
The queue holds the ends that arrive in the nine cycles in between (at most 4 in the
8-port test below). The queue level of 8 holds the arbiter if that delay grows.

Function state
--------------
Function state
--------------

The state of the 256 functions is kept in 1R1W RAM as two words per function, the state
word and the counter word. They may sit in one RAM or in two RAMs with a common address,
but both are read in the same slot and written in the same slot, and the forwarding below
applies to both.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
     - Bits
     - Meaning (IEEE Std 802.1CB-2017)
   * - state
     - ``seq_num``
     - 16
     - RecovSeqNum (7.4.3.2). RecovSeqSpace is 65,536 (7.4.3.2.1).
   * - state
     - ``history``
     - 32
     - SequenceHistory (7.4.3.2.2). Bit 0 stands for ``seq_num``, bit ``i`` for
       ``seq_num - i``. Only the low ``history_length`` bits are used.
   * - state
     - ``take_any``
     - 1
     - TakeAny.
   * - state
     - ``remaining``
     - 16
     - RemainingTicks (7.4.3.2.4), in sweep ticks.
   * - state
     - ``test_ticks``, ``reset_ticks``
     - 16 each
     - Sweep visits to the next latent error test and reset (below).
   * - counter
     - ``passed``, ``discarded``, ``out_of_order``, ``rogue``, ``lost``, ``tagless``,
       ``resets``, ``latent_resets``
     - 8 x 32
     - The counters of 10.8, each wrapping at 2^32.
   * - counter
     - ``base_difference``
     - 32
     - CurBaseDifference (7.4.4.2.1), two's complement.

Each function also has settings written by software, kept in a third RAM of 92-bit words
read in the same slot. Reset clears them, which gives a compound function with a history
of 32, no timeout, no TakeNoSequence and no latent error detection.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning (IEEE Std 802.1CB-2017)
   * - ``individual``
     - 1
     - frerSeqRcvyIndividualRecovery (10.4.1.10). Reload on discard (7.5), and no latent
       error detection.
   * - ``history_length``
     - 5
     - frerSeqRcvyHistoryLength, 1 to 31, and 0 for 32.
   * - ``take_no_sequence``
     - 1
     - frerSeqRcvyTakeNoSequence.
   * - ``reset_timeout``
     - 16
     - frerSeqRcvyResetMSec, in ticks. 0 turns the timeout off.
   * - ``latent_en``
     - 1
     - frerSeqRcvyLatentErrorDetection (10.4.1.11).
   * - ``paths``
     - 4
     - frerSeqRcvyLatentErrorPaths, 1 to 15.
   * - ``difference``
     - 32
     - frerSeqRcvyLatentErrorDifference.
   * - ``test_period``
     - 16
     - frerSeqRcvyLatentErrorPeriod, in ticks. 0 turns the test off.
   * - ``reset_period``
     - 16
     - frerSeqRcvyLatentResetPeriod, in ticks. 0 and 1 reset at every visit.

Note that with a history length of 1 every frame after the first is rogue
(``delta >= 1``), which is why the standard's smallest length is 2. Only the low
``history_length`` bits of the history are kept by a frame that moves ``seq_num`` ahead,
so software should reset a function after it shortens the history.

The latent error status is one flop per function outside the RAMs, set by the pipeline and
cleared by software. A set and a clear in the same cycle leave it set.

Slots
-----

The pipeline takes one slot per core cycle. A slot carries one operation on one function:

.. list-table::
   :header-rows: 1

   * - Slot
     - Source
     - Effect
   * - individual
     - frame end of a stream with an individual function
     - recovery update of the individual function
   * - compound
     - frame end of a stream with a compound function
     - recovery update of the compound function
   * - sweep
     - paced sweep
     - timeout tick, and the latent error test and reset when due
   * - reset
     - software reset of one function
     - SequenceRecoveryReset (7.4.3.3)
   * - read
     - host counter read
     - none, returns the function's counters
   * - write
     - host settings write
     - writes the settings RAM at S0, reads no function
   * - plain
     - frame end of a stream without recovery
     - none, carries the end to its result

Frame ends have the slots first, in the order in which they arrive from the classifier. A
frame with both functions takes two consecutive slots, individual then compound, and
nothing is issued between them. A frame with one function takes one slot. The sweep, the
resets, the reads and the settings writes take the slots that frames leave free, host
commands ahead of the sweep. A sweep or host slot that has waited 64 cycles takes the
next slot that is not the compound half of a frame, and ``frer_wait`` asks for the slot
back, so that a full end arbiter still leaves them one slot in 65 cycles and a sweep round
ends within 256 x 65 cycles (46 us).

A settings write is a slot so that it never meets a read of the settings RAM. The slots
issued after it read the new settings.

Every frame end of a stream with recovery enabled takes its slots, also a frame that did
not end good or was not stored. Such a slot changes nothing, counts nothing and gives a
drop verdict.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Issue the slot and read both words of its function.
   * - S1
     - Merge the state and the counters (below). Decide the frame update or the timeout
       tick, and build the new state word. Work out the outcome and, for a frame that moves
       ``seq_num`` ahead, the step ``delta`` and the history before the shift.
   * - S2
     - Take the counters again from S3 when S3 holds the same function. Add the counts of
       the outcome, then run the latent error reset and form the two sides of the latent
       error test.
   * - S3
     - Write both words if the slot changed the function. Give the verdict and the read
       data. Compare the sides of the latent error test and set the status if it fired.

A slot changes the function if it is a frame update that reached the algorithm, a sweep
of a function whose timeout counts down, a sweep of a function with latent error detection
(its counts of visits change) or one that clears those counts, or a software reset. Other
slots do not write, to save RAM accesses.

Every valid slot in S1, S2 and S3 that reads a function is a forward source for it,
whether it writes or not, because it carries the merged word of its function. Plain and
write slots read none. A write-back register holds the
function and both words of the slot that left S3 in the previous cycle, and is cleared when
no slot left. The merge takes the youngest match:

.. list-table::
   :header-rows: 1

   * - Word
     - Taken at
     - Sources, youngest first
   * - state
     - S1
     - S2 (its new state), S3, write-back register, RAM data
   * - counters
     - S1
     - S3, write-back register, RAM data
   * - counters
     - S2
     - S3, otherwise the word merged at S1

The counters of a slot in S2 are not final when the next slot is in S1, which is why the
counters are taken a second time at S2. The write-back register covers a slot issued three
cycles after a slot of the same function, whose read meets that slot's write. The RAM data
of such a read is never used, so the RAMs' behaviour on a read during a write of the same
address does not matter.

Frame update
------------

A frame reaches the algorithm when it ended good, was stored and passed the filter and
the meter, and, for a compound slot that follows an individual slot, when the individual
slot passed it. The compound slot
takes this verdict from S2 while it is in S1. A frame that does not reach the algorithm
changes nothing.

A frame without an R-TAG counts in ``tagless``. It passes if TakeNoSequence is set, and
then counts in ``passed`` and reloads ``remaining``, and is otherwise discarded and counts
in ``discarded``. A frame with an R-TAG and sequence number ``n`` takes ``delta = n -
seq_num`` modulo 2^16, read as a signed 16-bit value, and follows VectorRecoveryAlgorithm
(7.4.3.4), where ``L`` is ``history_length`` and reloading means ``remaining`` takes the
reset timeout:

.. list-table::
   :header-rows: 1

   * - Case
     - Verdict
     - State
     - Counts
   * - ``take_any``
     - pass
     - ``take_any`` cleared, ``seq_num = n``, ``history = 1``, reload
     - ``passed``
   * - ``delta >= L`` or ``delta <= -L``
     - discard
     - reload if individual
     - ``rogue``, ``discarded``
   * - ``-L < delta <= 0``, bit ``-delta`` set
     - discard
     - reload if individual
     - ``discarded``
   * - ``-L < delta <= 0``, bit ``-delta`` clear
     - pass
     - bit ``-delta`` set, reload
     - ``passed``, ``out_of_order``
   * - ``0 < delta < L``
     - pass
     - ``history`` shifted up by ``delta`` with bit 0 set, ``seq_num = n``, reload
     - ``passed``, ``out_of_order`` if ``delta > 1``, ``lost`` by the clear bits among
       bits ``L - delta`` to ``L - 1`` of the history before the shift

The reload on a discard by an individual function is the rule of 7.5. We count every frame
that a function discards in ``discarded``, a rogue frame too, and every frame it passes in
``passed``, as 10.8.5 and 10.8.6 count the frames passed and discarded.

The ``lost`` rule is the standard's ShiftSequenceHistory applied ``delta`` times. A reset
clears the history, so the first frames after a reset count the clear bits of the frames
never seen as lost, up to ``L - 1`` of them, as the standard's algorithm does.

A frame leaves the switch only if every function of its chain passed it. A discard gives a
drop verdict with the reason of recovery.

Sweep and timeout
-----------------

The sweep visits the functions 0 to 255 in turn, one per free slot, and starts a round at
every tick (one millisecond). A tick that comes while a round is still running starts the
next round when it ends, and further ticks in that round are lost. A visit runs, in this
order:

- the timeout tick: a function that is not waiting to take any frame and whose
  ``remaining`` is above zero decrements it, and at zero it runs SequenceRecoveryReset (the
  RECOVERY_TIMEOUT event of 7.4.3.1), so a reset timeout of zero turns the timeout off;
- LatentErrorTest (7.4.4.4) if its period has run out for this function: the latent error
  status is set if ``base_difference - ((paths - 1) x passed - discarded)``, taken as a
  signed 32-bit value, exceeds the difference in magnitude;
- LatentErrorReset (7.4.4.3) if its period has run out: ``base_difference`` takes
  ``(paths - 1) x passed - discarded`` and ``latent_resets`` counts.

The periods count visits of a compound function with ``latent_en``. A visit with
``test_ticks`` at 1 runs the test, and one with ``reset_ticks`` at 0 or 1 runs the reset,
and each count is then loaded with its period or else counts down. Both counts are 0 after
reset and while detection is off, so the first visit after software turns it on runs the
reset and no test, as at BEGIN, and the first test follows ``test_period`` visits later.
The test and the reset read the counters merged at S2, so they see every frame of the
function issued before the visit and none issued after it. The product ``(paths - 1) x
passed`` is taken from the counters before the slot's own counts, which a sweep never
changes, to keep the adders off the multiplier's path. The test's comparison runs in S3.
The status and ``latent_event`` follow in the cycle after S3. A function that is waiting to
take any frame keeps ``remaining`` at zero and times out no further, so a silent stream
counts one reset, not one per timeout period.

SequenceRecoveryReset sets ``seq_num`` to 65,535, clears ``history``, sets ``take_any``,
sets ``remaining`` to zero and counts in ``resets``. The other counters and the counts of
visits keep their values.

Software reset and counter reads
--------------------------------

A software reset of a function is a slot of its own and never a direct write of the RAMs.
Frames issued before it are counted and decided on the old state, and frames issued after
it see the reset state, whatever the distance between them. A reset is counted in
``resets`` like a timeout.

A counter read is a slot of its own too. It returns the counters as merged at S2, so the
values belong to one point in the slot order and every counter includes exactly the frames
issued before the read.

.. list-table::
   :header-rows: 1

   * - ``cmd``
     - Name
     - Effect
   * - 1
     - ``FRER_CMD_WRITE``
     - Write ``cmd_settings`` as the settings of function ``cmd_index``. A slot.
   * - 2
     - ``FRER_CMD_RESET``
     - SequenceRecoveryReset of the function. A slot.
   * - 3
     - ``FRER_CMD_READ``
     - Counter read, answered on ``read_valid``. A slot.
   * - 4
     - ``FRER_CMD_GEN_RESET``
     - SequenceGenerationReset of generation function ``cmd_index``, in the cycle the
       command is taken.
   * - 5
     - ``FRER_CMD_LATENT_CLEAR``
     - Clear the latent error status of the function, in the cycle the command is taken.

Two slot commands can wait. ``cmd_ready`` comes from flops and is low while two wait,
and commands can follow each other in consecutive slots.
Reads leave in the order in which they were given, in the third cycle after their slot.

Reset
-----

Reset clears the end queue, the pipeline, the sweep, the generation functions and the
latent error status, and holds ``frer_wait``. In the 256 cycles after it the unit writes
every function's state word to the reset state, its counter word and its settings to
zero, one function per cycle, and issues no slot. An end that arrives meanwhile waits in
the queue and is issued after the last write, with the cleared settings.

Verification
------------

``make test-frer`` builds the unit with its checker (``kt_frer_chk.sv``) and runs the
testbench in ``dv/tb/frer``. The end arbiter of the testbench honours ``frer_wait`` and
delays every end by seven cycles from E0 to E7. The reference model applies the standard's
algorithm as written, with ShiftSequenceHistory applied ``delta`` times, to each slot as
it leaves S3, and takes from the unit only the order of the slots. It checks the slot of
every end, every result, every counter read, every latent error test and the status in
every cycle. The checker asserts that the compound slot sits right behind its individual
slot, that no RAM data read during a write of the same function is used, that the queue
never overflows and that no result comes without an end.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``compound_only``, ``individual_compound``
     - 4 streams on two paths, path B losing 10% and reordering, 5% of the copies not kept
   * - ``history_1``, ``history_32``
     - the same with history lengths 1 and 32, reordering across up to 30 numbers
   * - ``wrap``
     - numbers from 65,336 across the wrap
   * - ``timeout``
     - silent streams over 8 ticks, rogue frames and duplicates that keep individual
       functions alive, then a stream far from the last number
   * - ``latent``
     - path B fails for good, the test fires, the status is cleared, and detection is
       turned off and on again
   * - ``reset_mid``, ``read_mid``, ``write_mid``
     - software resets, counter reads and settings writes at random points among frames
   * - ``cex_writeback``, ``cex_counters``, ``cex_reset``
     - the three counterexamples of the model, with the distances they call for
   * - ``not_kept``
     - frames that did not end good, were not stored or did not pass the filter
   * - ``back_to_back``
     - frames, sweeps with the latent error test, resets and reads on 4 functions at every
       distance from 1 to 4 slots, and every forward source taken
   * - ``line_rate``, ``line_rate_dense``
     - 8 ports of 64-octet frames with aligned ends, 24 or 25 cycles apart (one end in 3
       cycles), and 20 cycles apart (one end in 2.5 cycles), each with two updates
   * - ``reset_traffic``
     - reset in mid-traffic and an end in the first cycle after it
   * - ``generation``
     - insert, rewrite, renumber after recovery and removal, with generation resets
   * - ``tagless``
     - frames without an R-TAG with and without TakeNoSequence
   * - ``starve``
     - 9 contexts with an end in every cycle, with a sweep round, two ticks within it and
       reads

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Measured by
   * - Result after E0, 8 ports of 64-octet frames with aligned ends, two updates each
     - 20 cycles
     - 20 cycles worst in both runs, no end lost, at most 4 ends queued
     - ``make test-frer`` (line_rate, line_rate_dense)
   * - Result after the end event, same load
     - 54 cycles
     - 27 cycles worst in both runs
     - ``make test-frer`` (line_rate, line_rate_dense)

The figures count edges from the one at which the testbench's arbiter takes the end (E0)
or at which the end is ready (the end event) to the one at which the result is sampled.

``make pnr-synth-kt_frer`` synthesizes the unit alone at the slow corner, with the layout
constraints that give every port half the core period. It has 27,670 cells, 6,889 flops
(4,096 of them the generation functions) and 18 RAM macros, and meets the core clock with
27 ps to spare by the estimate of the layout. The latest path is the counter merge and
count of S2. The next are the end inputs to the RAM addresses and the settings write of
S0, through the issue of an end in its arrival cycle.

What is not built or not checked
--------------------------------

- The connection to the classifier's end pipeline, the millisecond divider, the register
  block with its interrupt and the R-TAG edit at egress are later work.
- The unit was synthesized on its own but not laid out (below).
- The result can come more than 20 cycles after E0 (21 in ``back_to_back`` on seed 3 and
  22 in ``not_kept``, ``make test-frer``). It does when more than eight two-slot ends are
  taken back to back, as when the express and preemptable contexts and the CPU end
  together, because the skips reach the arbiter seven cycles late and
  the queue in ``kt_frer`` holds the ends taken in between. The time from the end event
  stays within its budget, as the waits move from the arbiter into the queue.
- Host commands go ahead of the sweep. Software that kept a command waiting at all times
  while the end arbiter is full would stretch the sweep rounds beyond a millisecond, and
  the ticks that come meanwhile are lost, which lengthens the reset timeout.

