MAC Merge protocol models
=========================

We model-checked the fragment protocol of IEEE Std 802.3br in Murphi before the receive
and transmit RTL was written. ``make model`` builds both models with rumur, compiles them
with ``-O2 -mcx16`` and runs them outside CI. Each finishes in about a second. The same
target runs the model of the clock-crossing FIFO's reset handshake, which is described in
``doc/fifo_reset_model.rst``.

Message model
-------------

``dv/murphi/mm_link.m`` has one transmit MAC Merge, one receive MAC Merge and a link
between them. The link can deliver, lose or corrupt each mPacket. It may lose at most three
preemptable mPackets in a row, because that is the loss the counts are meant to expose.
Express frames interleave freely with fragments. Verify and response mPackets run over
the same link, and a second start state puts a buffered repeater on it.

Frame data is abstracted. Each mPacket carries ghost fields (frame and fragment index)
that only the checks read. The receiver sees the SMD kind, the counts, and whether the
check sequence is a good FCS, a good MCRC or neither. We let the check sequence protect
one mPacket only, so continuity across fragments rests on the counts alone. That is the
weaker assumption and so the safer one.

Checked properties:

- a delivered preemptable frame holds every fragment of exactly one sent frame, in order;
- preemptable frames, and separately express frames, are delivered in send order and
  never twice;
- a preemptable frame starts with SMD-S only while preemption is active;
- with a buffered repeater on the link, preemption never becomes active;
- every run can reach the end of its traffic (no deadlock).

At 6 preemptable frames of up to 5 mPackets, 2 express frames and 3 verify attempts the
model has 76,263 states.

Pipeline model
--------------

``dv/murphi/mm_rx_pipe.m`` follows the receive pipeline cycle by cycle. The decode stage
reads the pMAC context (open, frame count, expected fragment count) at the SMD word, and
the check stages write it back ``CHECK_DEPTH`` cycles after the mPacket's last word, when
the FCS or MCRC result is known. mPackets arrive back to back with no idle between them.
Every decision is compared with a reference receiver that takes whole mPackets one at a
time. At a check depth of 3, bodies of 1 or 2 words and 6 mPackets it has 62,399 states.

Decisions
---------

What the models forced us to decide is part of the receive specification:

- The decode stage must not read the pMAC context while a preemptable mPacket's end is
  still in the check stages. The receive MAC Merge holds the SMD word until that
  write-back has landed (at most the check depth). The core reads the FIFO at 2.3 times
  the line rate, so the FIFO absorbs the stall. Forwarding the pending write-back to the
  decode stage would serve equally.
- An mPacket whose SMD does not decode is an SMD error and leaves an open reassembly as it
  is. If it was a lost fragment, the next fragment's count exposes the gap.
- SMD-S while a frame is open discards the open frame (assembly error) and starts the new
  one.
- SMD-C with no open frame is an SMD error. The reassembly stays closed until the next
  SMD-S, so the remaining fragments of a discarded frame are each counted as SMD errors.
- A fragment count octet that is not one of the four codes, a frame count other than the
  open frame's, a fragment count other than the expected one, or a bad check sequence
  discards the reassembly (assembly error).
- A response that arrives while verification is not waiting for one is ignored. A
  response that arrives while waiting verifies the link, even if it answers an earlier
  verify.
- A repeater that drops preemptable mPackets also drops verify mPackets, since it sees
  runts with a bad FCS, so verification fails after the attempt limit.

Counterexamples
---------------

Each check was removed in turn to see that the model needs it. Each counterexample is a
directed test of the receive MAC Merge testbench.

.. list-table::
   :header-rows: 1

   * - Check removed
     - Counterexample
     - Test
   * - frame count on SMD-C
     - The last fragment of frame 1 and the SMD-S of frame 2 are lost. The first
       continuation of frame 2 carries fragment count 0, which frame 1 expects, and is
       spliced onto frame 1.
     - last fragment and next start lost together
   * - fragment count on SMD-C
     - A middle fragment is lost and the next one of the same frame is spliced in.
     - one, two and three fragments lost in a row
   * - decode stall
     - An SMD-S mPacket is followed at once by an SMD-C. The decode stage reads the
       context before the SMD-S has opened it and reports an SMD error, where the
       reference receiver continues the frame.
     - back-to-back minimum fragments with the shortest IPG

What the models leave out
-------------------------

- Data and lengths. The minimum fragment, the 123-octet rule and the cut position belong
  to the transmit and receive testbenches.
- The strength of the CRC. A corrupted mPacket always fails its check in the model.
- More than three preemptable mPackets lost in a row. The counts are modulo 4, so such a
  loss is outside what the protocol detects by its counts.
- HOLD timing, the transmit FIFO and clock-domain crossings.
