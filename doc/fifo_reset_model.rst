Clock-crossing FIFO reset model
===============================

We model-checked the reset handshake of ``kt_async_fifo`` in Murphi before its RTL was
rebuilt, after three patches of the earlier handshake had failed their proofs. ``make model``
builds ``dv/murphi/fifo_reset.m`` with rumur next to the MAC Merge models
(``doc/mac_merge_model.rst``) and runs it outside CI. The handshake it decided is specified
in ``doc/rx_mm.rst`` (section "Clock-crossing FIFO").

Model
-----

Each side of the FIFO is one rule, a clock edge, that updates all of that side's flops at
once. Edges of the two sides interleave freely, so the model holds every ratio and phase of
the two clocks, and a clock that stops is a side that takes no more edges. Each side's reset
is a flop of its own domain, given a new value at every edge of that side, so a reset can
be asserted and released at any edge and any number of times, also in the middle of a
handshake.

Every signal that crosses passes two flops on the receiving side. A bit that changed at the
last edge of the sending side may be caught at the next receiving edge as its old value,
independently of the other bits of the same synchronizer, which is what metastability allows.
The Gray pointer is caught in the same way as its value before or after its last step. The
handshake synchronizers and the acknowledge flops run through a reset, as in the RTL.

The FIFO has depth 1, so each pointer is one bit. Words are abstracted to the epoch they
were written in. A word is new if it was written after the last reset took effect by a
write side released since, and old otherwise. A clear of a pointer makes every unread word
old. The read side pops whenever it can, and the write side pushes or not at each edge.

Checked properties:

- a pointer is never cleared to a different value while the far side samples it;
- a side is released only with both pointers cleared and not moved since;
- the read side is released first, while the write side is frozen with its pointer at zero;
- a read side released after a reset never reads an old word, never reads a slot that
  holds no word, and the write side never overwrites an unread new word;
- a side whose reset has taken effect is seen as frozen by the far side within three far
  edges (a port whose far domain is in reset is down);
- a reset side is not released before the far clock has had three edges since the reset,
  so a side whose far clock has stopped stays frozen;
- once both resets are released, both sides are released within ``SETTLE`` rounds, where a
  round ends when each clock has had at least one edge.

The last property bounds progress instead of using rumur's ``liveness``, which only states
that a release can still be reached. Both start states are in reset, with the requests and
the pointers at any value and the synchronizers flushed.

Results
-------

.. list-table::
   :header-rows: 1

   * - Target
     - States
     - Rules fired
     - Run time
     - Result
   * - ``make model JOBS=2`` (``fifo_reset``)
     - 418,947
     - 2,029,860
     - 71 s
     - no error

``SETTLE`` is 40. The same check fails at 36 rounds, with the write side one edge short of
its release, so the worst case lies between 37 and 40 rounds, which is as many edges of
the slower clock. The run time was taken with two threads on the shared 8-core machine while
other jobs ran, and was 218 s in an earlier run under a heavier load.

Decisions
---------

What the model made us decide is part of the FIFO specification:

- A reset never cuts a request short. The request flop is not reset. It rises only out of
  reset and after the acknowledge of the previous request has fallen, and falls only when
  its acknowledge is seen. A reset sets a flag that asks for one more request after the
  current one. So an acknowledge always answers the request that is up.
- The acknowledge is a third flop behind the two-stage synchronizer of the far request, and
  like the synchronizer it is not reset, so it stays a delayed copy of the far request
  through a reset of either side.
- A separate hold level, set by reset and cleared when the own handshake is done, freezes
  the far side. The request alone cannot do this, because it falls in the middle of the
  handshake.
- The read side is released first. The write side waits for a released flag of the read
  side, so each pointer synchronizer restarts from a zero that matches the far pointer.
- At power-up the requests start anywhere, but the synchronizers must hold no stale
  acknowledge. A power-up reset of both sides that lasts one handshake flushes them, because
  a request only moves out of reset once.

Counterexamples
---------------

Each candidate before the final one failed in the model or in the proof
``formal-async_fifo-reset``.

.. list-table::
   :header-rows: 1

   * - Candidate
     - Counterexample
   * - Reset sets the request. The responder is released when the request falls.
     - A second reset of the read side before its acknowledge has fallen takes the old
       acknowledge, and the read side is released while the write side still holds its
       pointer (the earlier design, see ``doc/formal.rst``).
   * - The acknowledge is reset with its own side.
     - A read reset drops the acknowledge while the write request is still up. The read side
       then acknowledges the same request again, and a later write request takes that copy as
       its answer.
   * - Reset sets the request and the hold. The initiator waits for the hold to be seen low.
     - A reset while the request is low and its acknowledge high makes a short request pulse.
       The far side answers the pulse late, and the initiator, already released, takes that
       answer for its next request while the far side is running.
   * - Reset clears the request and raises it again once the acknowledge is low.
     - A request cut short by a reset is caught by the far side after the initiator has
       seen the acknowledge low. The new request takes the late acknowledge, and the read side
       is released with no edge of the write clock since its reset.
   * - A reset during an unfinished handshake asks for no new request.
     - The same release without a far edge, so a stopped far clock could not hold the side.
   * - Reset clears the request while the far hold is seen, so that a simulation from
       unknown values resolves it (tried after the final design, for the gate-level reset
       check).
     - A read reset cuts a request that the write side catches late. The read side takes
       that answer for its next request and is released before the write clock has had
       three edges since the reset.

What the model leaves out
-------------------------

- Depths above 1 and the Gray code of wider pointers. A pointer is only ever cleared while
  the far side is frozen, which the model checks directly, so the width does not matter to
  the handshake. The proof ``formal-async_fifo-reset`` runs at depth 8.
- Word order within an epoch, which the proof and the checker cover.
- A power-up with stale values in the synchronizers. The model and the proof start from
  flushed synchronizers, which needs a power-up reset of both sides longer than one
  handshake.
- Metastability that lasts longer than one edge, and a synchronizer of more than two flops.
