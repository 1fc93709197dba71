Port control
============

``kt_port_ctl`` is the core-domain control of one port. It holds the port's registers, runs
the MAC Merge verification of IEEE Std 802.3br clause 99.4.7, derives the link state from
the fault sequences, decides whether preemption is active, and keeps the MAC and MAC Merge
counters. It talks to both MAC Merge halves and to the scheduler's HOLD through
``kt_mm_if``, and to the host through the port's register window. The registers are
listed in the interface specification under "Port windows".

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``PORT``
     - parameter
     - Port number. It names the instance only.
   * - ``core_clk``, ``core_rst_n``
     - in
     - Core clock and its synchronous active-low reset.
   * - ``mm``
     - ``kt_mm_if.ctl``
     - Settings and requests out, events and domain status in.
   * - ``regs``
     - ``kt_reg_if.unit``
     - The port's 64 KiB register window. ``apply`` is not used, because no register
       here is shadowed.
   * - ``bm_init_done``
     - in
     - The buffer manager has initialized its free lists.
   * - ``port_up``
     - out
     - Registered: ``port_enabled`` and ``LINK_UP``.
   * - ``port_enabled``
     - out
     - Registered: ``PORT_ENABLE`` and ``bm_init_done``.

Outputs to the MAC Merge
------------------------

Every output is a register or a register field.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``rx_enable``, ``tx_enable``
     - ``port_enabled``
   * - ``preempt_active``
     - ``port_enabled``, ``PREEMPT_ENABLE`` and ``LINK_UP`` are set, no restart is in
       progress, and verification is in VERIFIED or ``VERIFY_DISABLE`` is set. It follows
       its inputs one cycle later.
   * - ``add_frag_size``
     - ``FRAG_SIZE.ADD_FRAG_SIZE``
   * - ``verify_req``
     - one-cycle pulse for every entry to SEND_VERIFY
   * - ``response_req``
     - one-cycle pulse in the cycle after every ``rx_ev.verify``, whatever the settings
   * - ``send_remote_fault``
     - ``PORT_ENABLE`` and ``local_fault``
   * - ``clock_on``
     - ``clock_on_q``, the enable of the port's clock gates (below)

Link state
----------

``LINK_UP`` is registered from ``rx_ready``, ``tx_ready`` and ``rx_clock_ok`` all high and
``local_fault`` and ``remote_fault`` both low. A reset of the receive or transmit domain
therefore takes the link down through ``rx_ready`` or ``tx_ready``, and a dead receive
clock through ``rx_clock_ok``. While local fault is received on an enabled port, remote
fault is sent, which the transmit side does between mPackets in place of idle.

A port with ``PORT_ENABLE`` clear is parked. Its MAC Merge halves are disabled, the
verification machine sits in INIT_VERIFICATION, its timer does not run, and its counters
see no events once the frame in progress has been aborted.

Clock gate
----------

The unit owns the gated core clock of its port. ``kt_clock_gate`` instances in this unit,
in ``kt_rx_mm`` and in ``kt_tx_mm`` all take their enable from ``clock_on_q``, given to the
MAC Merge halves as ``mm.clock_on``. Here the verification machine and the counters
(``kt_port_ctl_verify`` and ``kt_port_ctl_stats``) run on the gated clock, and the bus
stage, the settings, the link state, the counter latch and the events run on the core
clock. A counter read takes the low half and, one cycle later, the high half straight
from the stopped counter flops, so it needs no clock edge behind the gate.

``clock_on_q`` is set in reset and in every cycle in which the port is enabled (the
``port_enabled`` of the next edge), and it stays set until the port has been quiet for
``PARK_CYCLES`` (64) cycles in a row. The port is quiet when both MAC Merge halves report
idle (``mm.rx_idle``, ``mm.tx_idle``), neither sends an event and the verification is in
INIT_VERIFICATION. Because ``clock_on_q`` rises at the same edge as ``port_enabled``, the
first edge behind the gate already sees the port enabled, as an ungated unit would.

Verification
------------

The machine follows clause 99.4.7 of IEEE Std 802.3br.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Next
   * - INIT_VERIFICATION
     - attempt count cleared
     - VERIFICATION_IDLE
   * - VERIFICATION_IDLE
     -
     - SEND_VERIFY
   * - SEND_VERIFY
     - ``verify_req`` pulse, attempt count + 1, timer cleared
     - WAIT_FOR_RESPONSE
   * - WAIT_FOR_RESPONSE
     - timer runs
     - VERIFIED on ``rx_ev.response``; at the end of the verify time SEND_VERIFY while
       attempts are below the limit, else VERIFY_FAIL
   * - VERIFIED
     -
     - stays
   * - VERIFY_FAIL
     -
     - stays

Each state other than WAIT_FOR_RESPONSE lasts one cycle when nothing holds the machine.
The machine is held in INIT_VERIFICATION, and so restarted, while any of these holds:

- ``port_enabled`` is low;
- ``PREEMPT_ENABLE`` is clear or ``VERIFY_DISABLE`` is set;
- ``LINK_UP`` is clear;
- for one cycle after a write that changes ``PREEMPT_ENABLE``, ``VERIFY_DISABLE``,
  ``VERIFY_TIME`` or ``VERIFY_LIMIT``.

A response counts only in WAIT_FOR_RESPONSE, and then it verifies the link even if it
answers an earlier verify. A response at any other time is ignored.

The timer counts ticks. A prescaler counts core cycles from 0 to ``TICK_PRESCALE`` and
gives a tick on the cycle after it reaches it, and the timer adds one on every tick. Both
run only in WAIT_FOR_RESPONSE and are cleared outside it. The verify time has passed when
the timer reaches ``VERIFY_TIME``, so one attempt lasts ``VERIFY_TIME`` x
(``TICK_PRESCALE`` + 1) core cycles and up to two cycles more. With the reset values a
port that gets no response fails 30 ms after it was enabled.

``VERIFY_STATUS`` reports disabled while ``VERIFY_DISABLE`` is set, and otherwise initial,
verifying, succeeded or failed according to the state.

Counters
--------

The 21 counters are listed with the registers. Each event on ``kt_mm_if`` is decoded in its
own stage into one increment per counter, and the octet amount of a frame (its
``octets``, which exclude the FCS) is registered there. A counter is two 32-bit halves. The low half adds the amount in
the next stage, and a carry out of it is added to the high half one cycle later, because a
64-bit add does not fit the 2.78 ns cycle. Events of one kind come far apart compared with
the two-cycle carry, so nothing is lost. At line rate the octet counters would wrap after
about 470 years.

A read of a low word returns the low half in the cycle it is decoded and latches the high
half one cycle later. That high half already includes any carry out of the low half read,
so the pair is one value. The latch is shared by all counters of the window. The low word
read is the value in the cycle after ``req``, and an event that is added in that cycle
appears in the next read.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
   * - ``RX_FRAMES_*``, ``RX_OCTETS_*``
     - ``rx_ev.frame_end`` with ``RX_GOOD``, by ``rx_ev.express``
   * - ``TX_FRAMES_*``, ``TX_OCTETS_*``
     - ``tx_ev.frame_end``, by ``tx_ev.express``
   * - ``RX_FCS_ERRORS`` to ``RX_ABORTS``
     - ``rx_ev.frame_end`` with ``RX_FCS``, ``RX_RUNT``, ``RX_OVERSIZE``, ``RX_CODE``,
       ``RX_ABORT``
   * - ``TX_UNDERRUNS``, ``TX_ABORTS``
     - ``tx_ev.underrun``, ``tx_ev.aborted``
   * - ``MM_ASSEMBLY_ERRORS``, ``MM_SMD_ERRORS``, ``MM_ASSEMBLY_OK``, ``MM_FRAGMENTS_RX``
     - ``rx_ev.assembly_error``, ``smd_error``, ``assembly_ok``, ``fragment``
   * - ``MM_FRAGMENTS_TX``, ``MM_HOLD``
     - ``tx_ev.fragment``, ``tx_ev.hold``

Register bus
------------

A request is registered, decoded in the next cycle, and answered with ``ack`` in the cycle
after that, so ``ack`` comes two cycles after ``req``. An offset that no register decodes
answers with ``err`` and ``rdata`` zero and changes nothing. Registers that the bus
writes are written by nothing else, so a write never meets another update.

Interrupt events
----------------

``regs.events`` bits 0 to 2 are one-cycle pulses, registered. Bit 0 follows a change of
``LINK_UP``, bit 1 a change of ``VERIFY_STATUS`` or of ``preempt_active``, and bit 2 a
cycle in which an error counter counted. Bit 3 is always 0.

Resets
------

``kt_port_ctl`` runs on the core clock only. ``core_rst_n`` sets every register to its
reset value, clears the counters and the verification machine, and leaves the port
disabled. A request in the first cycle after the reset is served. A reset of the receive
or transmit domain alone reaches this unit only as ``rx_ready`` or ``tx_ready`` low. The
link goes down, preemption stops being active within two cycles, and verification
restarts once the link is back.

Assertions
----------

``kt_port_ctl_chk`` is bound to every instance. It checks that ``ack`` follows a request
and lasts one cycle, that no request arrives while a counter's high half is being latched,
that ``preempt_active`` is high only for an enabled port with preemption enabled, the link
up and verification succeeded or disabled, that ``verify_req`` is a single-cycle pulse,
and that no more verify mPackets are requested than the limit allows.

Status
------

``kt_port_ctl`` is lint-clean under Verilator ``-Wall`` and slang, with the unit lint
waivers of ``rtl/port_ctl/kt_port_ctl_lint.vlt`` and slang's
``--allow-toplevel-iface-ports``. A development bench checked the reset values, SLVERR on
unmapped offsets, write strobes, verification with a responding and a silent partner,
the attempt limit, a late response after failure, a restart on link down, verify
disable, a local fault, the response to every verify, and counter sums across 200 events,
with the checker on and every flop starting at a random value. No unit testbench of the project has
run against it yet.

Synthesized alone for the ASAP7 slow corner, the unit has about 7,300 cells, 1,630 of them
flops, and meets the 2.78 ns clock with about 0.6 ns to spare by the synthesis estimate
before layout. The elaboration check is clean.
