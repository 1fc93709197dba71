Host window
~~~~~~~~~~~

The host unit is the AXI4-Lite slave. It runs one access at a time. A write is taken when
``awvalid`` and ``wvalid`` are both high, and its address and data are accepted in the same
cycle. When a write and a read are both waiting, the kind that was not served last goes
first. After reset the write goes first. The write response or read data of one access is
always given before the next access is accepted, so a read that follows a write sees the
written value.

Address bits 1:0 are ignored. An access completes with SLVERR in these cases:

* its window is a port at or above ``NUM_PORTS``, or 0xE0000 or 0xF0000,
* the unit answers with an error, which it does for an offset that no register decodes,
* the unit has not answered within 1,024 core cycles of the request.

A read that ends with SLVERR returns zero. The first two cases have no effect. A timeout
only happens when a unit is faulty, and the effect of the access is then unknown. If the
unit answers later, its answer is discarded and counted in ``LATE_ANSWERS``, and the next
access gets its own answer.

``awprot`` and ``arprot`` are not checked. While ``core_rst_n`` is low, ``awready``,
``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low, so no transfer completes. An
access offered in the first cycle after reset is served normally.

Registers
^^^^^^^^^

Writes to read-only registers are ignored and complete with OKAY.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x4B545357
     - Block identifier, "KTSW" in ASCII.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in bits 15:0.
   * - 0x0008
     - ``CONFIG``
     - RO
     - build
     - ``NUM_PORTS`` in bits 3:0, ``NUM_CELLS`` in bits 31:16.
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - ``INIT_DONE`` in bit 0 (buffer manager initialized, CPU port open),
       ``PORT_UP`` in bits 15:8 and ``PORT_ENABLED`` in bits 23:16, bit ``p`` for port
       ``p``.
   * - 0x0010
     - ``CFG_APPLY``
     - WO
     - 0
     - Writing 1 to bit 0 applies every shadowed register of the block. Writing 1 to bit 1
       arms a timed apply at ``APPLY_TIME``, and writing 1 to bit 2 cancels an armed one.
       A write with bits 1 and 2 both set leaves nothing armed. Reads return 0.
   * - 0x0014
     - ``LATE_ANSWERS``
     - RO
     - 0
     - Unit answers that came after their access had timed out and were discarded, one
       count per core cycle with such an answer. Wraps at 2^32.
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Unit and CPU port events, see below.
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per bit of ``IRQ_STATUS``.
   * - 0x0028
     - ``IRQ_PORT_STATUS``
     - W1C
     - 0
     - Port events, four bits per port, port ``p`` in bits ``4p+3:4p``.
   * - 0x002C
     - ``IRQ_PORT_ENABLE``
     - RW
     - 0
     - One enable per bit of ``IRQ_PORT_STATUS``.
   * - 0x0030
     - ``APPLY_TIME_NS``
     - RW
     - 0
     - Nanoseconds of the timed apply in bits 29:0, below 10^9.
   * - 0x0034
     - ``APPLY_TIME_SEC_LO``
     - RW
     - 0
     - Seconds of the timed apply, bits 31:0.
   * - 0x0038
     - ``APPLY_TIME_SEC_HI``
     - RW
     - 0
     - Seconds of the timed apply, bits 47:32 in bits 15:0.
   * - 0x003C
     - ``APPLY_STATUS``
     - RO, W1C
     - 0
     - ``TIMED_ARMED`` in bit 0 (RO), set while a timed apply waits. ``ERR_PAST`` in bit
       1 (W1C), set when an arming was refused because ``APPLY_TIME`` had already been
       reached.
   * - 0x0100
     - ``CPU_RX_FRAMES``
     - RO
     - 0
     - Frames handed to the CPU on ``m_axis_cpu``, counted at the beat with ``tlast``.
   * - 0x0108
     - ``CPU_RX_OCTETS``
     - RO
     - 0
     - Stored octets of the frames in ``CPU_RX_FRAMES``.
   * - 0x0110
     - ``CPU_RX_ABORTS``
     - RO
     - 0
     - Frames to the CPU that the buffer manager aborted.
   * - 0x0118
     - ``CPU_TX_FRAMES``
     - RO
     - 0
     - Frames from the CPU injected with status good.
   * - 0x0120
     - ``CPU_TX_OCTETS``
     - RO
     - 0
     - Stored octets of the frames in ``CPU_TX_FRAMES``, padding included.
   * - 0x0128
     - ``CPU_TX_ERRORS``
     - RO
     - 0
     - Frames from the CPU injected with an error status, which the switch drops.

The counters are 64-bit pairs as described for the register map. Every bit of
``IRQ_STATUS``, ``IRQ_PORT_STATUS`` and their enables that is not listed reads as zero,
and so do the bits of ports at or above ``NUM_PORTS``.

Interrupts
^^^^^^^^^^

Every unit gives four event pulses, and its own register section names them. An event
sets its status bit. Writing 1 clears a bit, and an event in the same cycle as the
clearing write leaves it set. ``irq`` is high while any status bit and its enable are both
set, and follows a register change by one cycle.

.. list-table::
   :header-rows: 1

   * - ``IRQ_STATUS`` bits
     - Source
   * - 3:0
     - Ingress classifier events
   * - 7:4
     - Forwarding database events
   * - 11:8
     - Buffer manager events
   * - 15:12
     - Egress scheduler events
   * - 16
     - ``CPU_RX``: a frame was handed to the CPU
   * - 17
     - ``CPU_RX_ABORT``: a frame to the CPU was aborted
   * - 18
     - ``CPU_TX_ERROR``: a frame from the CPU was injected with an error status
   * - 19
     - ``INIT_DONE``: the buffer manager finished its initialization
   * - 23:20
     - Time unit events

Configuration apply
^^^^^^^^^^^^^^^^^^^

A write of 1 to ``CFG_APPLY`` gives every unit the apply pulse in the same core cycle,
before the write response. Shadowed registers take effect together at that pulse. A frame
whose forwarding decision was made before the pulse keeps that decision, its destination
ports, class and queue included. A frame whose decision comes after the pulse sees only the
new settings. Shadowed registers written after ``CFG_APPLY`` wait for the next one.

A timed apply gives the same pulse at the core edge at which the PTP time reaches
``APPLY_TIME`` (the first edge ``n`` with ``T(n) >= APPLY_TIME``, ``doc/time.rst``), in
the cycle after that edge. Arming copies ``APPLY_TIME``, so it may be rewritten at once
for the next apply. Arming again while armed replaces the armed time. With ``W`` the core
edge at which the arming write's handshake completes, a time already reached at edge
``W+3`` is refused and sets ``ERR_PAST``, and any later time is armed. A step of the PTP
time does not cancel an armed apply, which then fires when the stepped time reaches it.
If the step itself takes the time past ``APPLY_TIME``, the pulse follows edge ``s+5``,
where ``s`` is the edge of the step. A write of bit 0 and a timed apply in one cycle give
one pulse.

Frames to the CPU
^^^^^^^^^^^^^^^^^

Each frame on ``m_axis_cpu`` is two metadata beats followed by the stored frame, octet 0
in ``tdata[7:0]``, without FCS. ``tkeep`` is 0xFF on every beat but the last, and on the
last it keeps octets from lane 0 up. ``tlast`` is set on the last beat only.

.. list-table::
   :header-rows: 1

   * - First metadata beat, bits
     - Field
   * - 3:0
     - Ingress port
   * - 11:8
     - Reason code, ``kt_pkg::reason_e``
   * - 18:16
     - Traffic class
   * - 42:32
     - Stored length in octets
   * - other
     - Zero

The second metadata beat is the frame's receive stamp in the format of ``doc/time.rst``.

``tready`` low stalls the stream, and the buffer manager then holds the frames queued for
the CPU, so they are drained at the CPU's pace and dropped by admission once its queues
are full. If the buffer manager aborts a frame that has already begun on the stream, the
frame is ended with one extra beat that has ``tkeep`` zero and ``tlast`` set. It then
carries fewer octets than its metadata gives and must be discarded. Frames queued before
the abort are delivered whole.

Frames from the CPU
^^^^^^^^^^^^^^^^^^^

Each packet on ``s_axis_cpu`` is one control beat followed by the frame without FCS.

.. list-table::
   :header-rows: 1

   * - Control bits
     - Field
   * - 8:0
     - Destination port mask, bit ``p`` for port ``p``. The CPU bit (``NUM_PORTS``) is
       ignored, so a CPU frame never comes back to the CPU.
   * - 18:16
     - Traffic class
   * - 24
     - ``LOOKUP``: ignore the mask and forward by DA lookup, as for a received frame
   * - 25
     - ``TWO_STEP``: stamp the frame as it leaves each egress port into the two-step FIFO
       of the time unit
   * - 47:32
     - ``TAG``: software tag given with each two-step entry of the frame
   * - other
     - Reserved, write zero

Every beat of the frame but the last must have ``tkeep`` 0xFF, and the last must keep 1 to
8 octets from lane 0 up. The stored length ``n`` is the number of octets kept, and the
frame is injected as follows.

.. list-table::
   :header-rows: 1

   * - Frame
     - Injected
   * - 60 to 1,518 octets
     - As received, status good
   * - 14 to 59 octets
     - Padded with zero octets to 60, status good. The frame leaves every port with 64
       octets including FCS.
   * - 0 to 13 octets (a control beat with ``tlast`` has 0)
     - Not padded, status runt, dropped
   * - over 1,518 octets
     - Ended at the beat that passes 1,518 octets with status oversize and dropped. The
       rest of the packet is taken and discarded.
   * - a ``tkeep`` pattern other than the above
     - Ended at that beat with status code error and dropped. The rest of the packet is
       taken and discarded.

A control beat and each data beat take one core cycle, so the injection rate is at most one
64-bit word per core cycle (23 Gb/s at 360 MHz). ``tready`` is low for one cycle for each
padding word, so a frame of ``n`` octets occupies the port for ``1 + ceil(max(n, 60) / 8)``
cycles. ``tready`` is low while ``core_rst_n`` is low and until the buffer manager has
initialized (``INIT_DONE``).
