Krabi-TSN interface specification
=================================

Krabi-TSN is a store-and-forward switch with a shared packet buffer and an IEEE 802.3br
MAC Merge sublayer on every port. This document gives what is seen at the ports of the top
module ``kt_switch`` and in its registers, in enough detail to build a testbench and a
reference model from it. The units and their internal interfaces are described in
``doc/architecture.rst``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_PORTS``
     - 6
     - 2 to 8
     - Ethernet ports. The CPU port is numbered ``NUM_PORTS``.
   * - ``NUM_CELLS``
     - 16,384
     - 4,096 to 16,384, a multiple of 4,096
     - 64-octet cells of the shared buffer.
   * - ``GCL_DEPTH``
     - 256
     - 16 to 256
     - Entries in each of the two banks of a port's gate control list.
   * - ``NUM_STREAMS``
     - 1,024
     - 64 to 1,024, a power of two
     - Stream handles, entries of the stream table and configuration words
       (``doc/streams.rst``).

Ports
-----

Port ``p`` of an array belongs to Ethernet port ``p``. XGMII words carry lane 0 in bits 7:0
of the data and bit 0 of the control, as two 32-bit XGMII transfers packed into one 64-bit
word on one clock edge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``core_clk``
     - in
     - 1
     -
     - Core clock, 360 MHz.
   * - ``core_rst_n``
     - in
     - 1
     - core
     - Synchronous reset of the core domain, active low.
   * - ``xgmii_rx_clk``
     - in
     - P
     -
     - Recovered receive clock of each port, 156.25 MHz.
   * - ``xgmii_rx_rst_n``
     - in
     - P
     - rx
     - Synchronous reset of each receive domain, active low.
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - P x 64, P x 8
     - rx
     - Receive XGMII data and control.
   * - ``xgmii_tx_clk``
     - in
     - P
     -
     - Transmit clock of each port, 156.25 MHz.
   * - ``xgmii_tx_rst_n``
     - in
     - P
     - tx
     - Synchronous reset of each transmit domain, active low.
   * - ``xgmii_txd``, ``xgmii_txc``
     - out
     - P x 64, P x 8
     - tx
     - Transmit XGMII data and control.
   * - ``s_axil_*``
     - 
     - 
     - core
     - AXI4-Lite slave, 20-bit address, 32-bit data: ``awvalid``, ``awready``, ``awaddr``,
       ``awprot``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
       ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``, ``rvalid``, ``rready``,
       ``rdata``, ``rresp``.
   * - ``m_axis_cpu_*``
     - out
     - 64
     - core
     - AXI4-Stream to the CPU: ``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tlast``.
   * - ``s_axis_cpu_*``
     - in
     - 64
     - core
     - AXI4-Stream from the CPU: ``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tlast``.
   * - ``irq``
     - out
     - 1
     - core
     - Level interrupt, high while any enabled status bit is set.
   * - ``pps``
     - out
     - 1
     - core
     - Pulse per second of the PTP clock (``doc/time.rst``).
   * - ``sched_gates``
     - out
     - P x 8
     - core
     - Gate states in effect for port ``p`` in bits ``8p+7:8p``, bit ``c`` set while the
       gate of class ``c`` is open. They equal ``GATES`` of the port's ``GATE_STATUS``.
   * - ``sched_hold``
     - out
     - P
     - core
     - MM_CTL HOLD to the transmit MAC Merge of each port, the scheduled HOLD or the
       ``HOLD`` bit of ``MM_CTL``.

``sched_gates`` and ``sched_hold`` are there for trace and for the testbench. A gate change
or HOLD edge whose time is reached at core edge ``n`` is seen on them in the cycle after
that edge.

Clocks and resets
-----------------

Every reset is synchronous and active low, and must be held for at least 8 cycles of its own
clock. The domains may be reset in any order and at any time. At power-up the core reset and
each port's receive and transmit resets must overlap for at least 40 cycles of the slower of
the two clocks of each clock-crossing FIFO, because the FIFO's request and acknowledge flops
are not reset and settle through one handshake (``doc/rx_mm.rst``).

These handshake flops are the one exception to the rule that control state is reset and
relies on no initial value, because a reset that cut a request short would break the
handshake (``doc/fifo_reset_model.rst``), and they settle from either power-up value. The
gate-level reset check (``make gls``) therefore starts them at 0 or 1 over eight seeds that
give each flop both values, and every other flop at X.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does
   * - ``core_rst_n``
     - Resets every register, counter, table and queue of the core. The transmit side of every
       port sends idle and the receive side drops its input until the buffer manager has
       initialized its free lists (``INIT_DONE`` in the buffer manager status). AXI4-Lite and
       AXI4-Stream ports accept no transfer while in reset. After reset the forwarding
       database is empty and every port is disabled. The PTP clock restarts at zero.
   * - ``xgmii_rx_rst_n[p]``
     - Clears port ``p``'s receive FIFO and front end. The core side freezes, aborts a frame in
       progress on either context (counted as an abort), and reports the port link-down until
       the handshake releases it. The port's receive local time loses lock, and its
       stamps are flagged until it locks again. Other ports are unaffected.
   * - ``xgmii_tx_rst_n[p]``
     - Clears port ``p``'s transmit FIFO and front end. The transmit MAC Merge aborts the
       mPacket in progress, the port is link-down until release, and its queues drain as for a
       link-down port. ``xgmii_txd`` carries idle during reset. The port's transmit local
       time loses lock, and a two-step stamp in flight is lost.

A port that is link-down or disabled drops received frames and admits nothing to its
queues. The frames queued for it are discarded while it stays down, each counted in
``DROP`` reason 6, and those still queued when it is up again are sent.

Port enable
-----------

A port is enabled by ``PORT_ENABLE`` in its ``PORT_CTRL`` once the buffer manager reports
``INIT_DONE``. When software clears the bit, the port parks. The receive side aborts a
frame in progress and counts it in ``RX_ABORTS``, or in ``MM_ASSEMBLY_ERRORS`` for a pMAC
frame whose reassembly is open between two fragments. The transmit side ends the mPacket
in progress and sends idle, the frames queued for the port are dropped, and verification
returns to INIT_VERIFICATION with its attempt count cleared. The port's gate control list,
shapers and HOLD keep running on the schedule, and its XGMII local times stay locked.

Once a parked port has been quiet for 64 core cycles, the core clock of its receive and
transmit MAC Merge, its verification and its counters stops (``doc/power.rst``, Clock
gates). Software sees no difference:

* Every register of the port window answers as on a running port, with the same data and
  in the same number of cycles, because the register block is not gated. The counters
  read the values they held when the port parked.
* ``STATUS`` reads as before. ``RX_READY`` and ``TX_READY`` follow the resets of the XGMII
  domains, because the core side of both clock-crossing FIFOs, the status synchronizers and
  the receive clock monitor run on the ungated clock, so a domain reset of a parked port
  completes its FIFO handshake as on a running port. ``RX_CLOCK_OK`` and ``LINK_UP`` stay
  clear, because a parked receive side takes no input and so gives no clock heartbeat.

When ``PORT_ENABLE`` is set again, the clock runs from the edge at which the port's enable
reaches the MAC Merge halves, so the port continues as if it had been clocked all along.
The counters continue from their values, verification starts from INIT_VERIFICATION as
after every enable, and the port forwards once its link is up. A register access in the
cycle after the enable is served like any other. A core reset starts every gated clock, so
that the reset reaches the flops behind the gates, and each port stops again 64 cycles
after the reset ends, since it comes out disabled.

Frames and delimiters
---------------------

Frames are 64 to 1,522 octets including the FCS. Stored frames carry no FCS, and the
transmit MAC Merge appends it. A frame whose verdict edits its R-TAG (``doc/streams.rst``)
leaves with the R-TAG inserted, its sequence number rewritten or the R-TAG removed. Its
length on the wire is the stored length, plus 6 for an insert or minus 6 for a removal,
and never below 60 octets before the FCS, because a shorter frame is padded with zeros.
The FCS and the MCRC cover the edited frame, and the fragment rules apply to it
(``doc/tx_mm.rst``). The MAC Merge codes are those of IEEE Std 802.3br, held in
``kt_pkg``:

.. list-table::
   :header-rows: 1

   * - Code
     - Value
   * - SMD-E
     - D5
   * - SMD-V, SMD-R
     - 07, 19
   * - SMD-S0 to SMD-S3
     - E6, 4C, 7F, B3
   * - SMD-C0 to SMD-C3
     - 61, 52, 9E, 2A
   * - fragment count 0 to 3
     - E6, 4C, 7F, B3

An MPacket begins with /S/ in lane 0 or lane 4. An express or start mPacket has six
preamble octets (55) after /S/ and then its SMD. A continuation mPacket has five preamble
octets, SMD-C and the fragment count. The MCRC is the CRC-32 of the frame octets sent so far
with the first two of its four octets inverted. With zlib's ``crc32`` value ``c``, whose low
octet is sent first, the FCS is ``c`` and the MCRC is ``c ^ 0x0000FFFF``.

Register map
------------

The AXI4-Lite address selects a unit window with bits 19:16. Registers are 32 bits wide
and word aligned. A read or write of an address that no register decodes, inside or outside
a window, completes with SLVERR and has no effect. A write with some strobes low writes
only the enabled octets of any register, so a W1C bit or a command bit whose octet has its
strobe low is not written. A command register of the forwarding database or the stream
table takes such octets as zero, and ``ENTRY_CTL`` of a gate list is written whole by a
write with any strobe set.

.. list-table::
   :header-rows: 1

   * - Window
     - Unit
   * - 0x00000
     - Host: identification, configuration apply, interrupts, CPU port
   * - 0x10000 + p x 0x10000
     - Port ``p`` (``p`` < ``NUM_PORTS``): port control, MAC Merge and MAC counters
   * - 0x90000
     - Ingress classifier
   * - 0xA0000
     - Forwarding database
   * - 0xB0000
     - Buffer manager
   * - 0xC0000
     - Egress scheduler
   * - 0xD0000
     - Time unit: PTP clock, local time status, two-step FIFO

Windows of ports at or above ``NUM_PORTS`` and windows 0xE0000 and 0xF0000 answer SLVERR.

Registers marked *shadowed* are written to a shadow copy, read back from that copy, and
take effect together at the apply pulse, which a write of ``CFG_APPLY`` in the host window
or a timed apply gives. A counter is 48 or 64 bits wide, as its unit's table says, and is
read as two registers, low word first. A read of the low word latches the high word, so
the pair is read atomically. No counter wraps in less than an hour at line rate.

The host section holds the timed apply registers (``APPLY_TIME_*`` and ``APPLY_STATUS``).
The scheduler section holds, in a block per port, the gate control list, guard band and
shaper registers.

.. include:: regs/host.rst
.. include:: regs/port.rst
.. include:: regs/classifier.rst
.. include:: regs/fdb.rst
.. include:: regs/bm.rst
.. include:: regs/sched.rst
.. include:: regs/time.rst

Requests that meet
------------------

.. include:: regs/races.rst

Release 3: streams
------------------

The stream path of release 3 is specified in ``doc/streams.rst``. It adds no port to
``kt_switch``. After a core reset ``STREAM_ID_EN`` is 0, so no frame is identified and
the switch behaves as in release 2.

.. list-table::
   :header-rows: 1

   * - Item
     - Release 3
   * - Parameter
     - ``NUM_STREAMS``
   * - Classifier window
     - Stream block at 0x1000 to 0x10AC. ``DECISIONS_7`` (0x438) counts frames dropped at
       a closed stream gate (``RSN_DROP_GATE``). Events 0 to 3 are used.
   * - Scheduler window
     - Stream gate list block at 0x1800. Events 2 and 3 are used.
   * - Buffer manager window
     - ``DROP`` reason 7 counts frames freed by a drop verdict.

A frame of an identified stream may take its stream's class and destination mask, and may
be dropped at its stream gate, by its maximum SDU or by its meter, each counted per
stream. Frames of other streams and of no stream are not affected.
