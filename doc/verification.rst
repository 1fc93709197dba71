Krabi-TSN verification plan
===========================

The switch is verified at its top level by a Verilator C++ harness that drives
``kt_switch`` through its flat ports: six XGMII link partners, the AXI4-Lite register
port and the two AXI4-Stream CPU streams. Expected outputs come from a transaction-level
model of the whole switch, written from the interface specification without reading the
RTL. The link partners are built from the MAC Merge model, so both ends of every link
follow the same reading of IEEE Std 802.3br. Where the design and the specification
disagree, the specification decides which side is fixed, and the failing case is listed
at the end of this note.

Switch model
------------

The model (``dv/model/switch``) takes a frame when its last octet has been received and
returns the forwarding decision that the classifier must make. It keeps one stream of
expected frames per egress port, ingress port and traffic class, because the switch
promises order only within that triple.

* Classification takes the first VLAN tag. An untagged frame gets the port's PVID and
  default PCP, and a tag with VID 0 gets the PVID. The port's PCP map gives the class, and
  its reset value is the IEEE Std 802.1Q map for eight classes.
* The decision follows the case table of the classifier note, first match wins: short
  header, ingress port not up, CPU frame by mask, trap rules (PTP, then LLDP, then the
  link-local DAs), then the DA lookup. A hit gives the entry's mask without the ingress
  port, limited to the ports that are up and the CPU, and a miss floods to every port
  that is up but the ingress port.
* A CPU frame with ``LOOKUP`` is classified as a frame of port ``P``, with that port's
  VLAN settings and PCP map, without trap rules and without learning. Without ``LOOKUP``
  it takes the mask and class of its control beat, and the CPU bit of the mask is
  ignored. A CPU frame under 60 octets is padded with zeros.
* Only a good frame from a port that is up and has ``LEARN`` set is learned, and static
  entries are never changed by learning. Aging is modelled as the guarantee of the
  database note: an entry that is not refreshed is removed between one and two sweep
  periods after its last refresh. A lookup inside that window is an error in the test,
  not a guess.
* Admission is checked per egress port and per (port, class) against the thresholds. The
  model counts cells when it enqueues and frees them when the scoreboard sees the frame
  leave. Because the switch decides early in the frame, a frame whose counts lie within
  a margin of a threshold is marked as one that may be dropped.

A frame marked that way may be missing at the egress. Every other missing, extra,
duplicated or reordered frame is an error.

Harness
-------

The harness (``dv/tb/top``) schedules the core clock (2,778 ps) and the twelve XGMII
clocks (6,400 ps) in time order, each XGMII clock with its own random phase. Before a
rising edge each domain samples its handshakes, and after it each domain drives its
inputs for the next cycle. Falling edges are evaluated with the next rising edge of any
clock, since no logic uses them. Every flop of the design starts at a random value.

.. list-table::
   :header-rows: 1

   * - Part
     - Job
   * - Link partner
     - MAC Merge transmitter and receiver of the partner, answers verify, can run its own
       verification
   * - Fault link
     - Store-and-forward stage of 208 words between partner and switch. It flips bits,
       drops one to three mPackets, drops a final fragment together with the next start,
       inserts /E/ or truncates. In repeater mode it forwards express frames and drops
       SMD-S, SMD-C, verify and response mPackets.
   * - Receive shadow
     - MAC Merge receiver on the words at the switch's receive pins. Its frames and status
       go to the switch model, and its counters are the expected MAC Merge counters.
   * - Pin monitor
     - MAC Merge receiver on the switch's transmit pins, before any link. It checks the
       transmit rules and measures express latency.
   * - AXI4-Lite master
     - One access at a time, with random back-pressure on ``bready`` and ``rready``
   * - AXI4-Stream source and sink
     - CPU injection with a control beat, random gaps; frames to the CPU with random
       back-pressure and a check of the metadata beat
   * - Scoreboard
     - Matches every egress frame against the head of its model stream
   * - Raw input
     - XGMII words driven in place of a partner's: express frames with a chosen gap and
       start lane, a spoiled FCS or an /E/, and frames offered in the first cycle after a
       reset ends
   * - Reset plans and clocks
     - Resets held and released for exact numbers of cycles of their own clock, with a
       hook at each release, and a receive clock that can be stopped and restarted

Input frames are templates built by ``dv/tests/cases/gen_frames.py`` with scapy and kept
as pcap files in the same folder. The harness stamps addresses and a frame number into
each copy. Every frame that leaves a port or goes to the CPU is written to a pcap file
with its FCS, computed with zlib's ``crc32``, and ``dv/scripts/check_pcap.sh`` decodes
those files with tshark, FCS checking on. The partners check every FCS and MCRC with the
same ``crc32``.

Invariants
----------

These are checked in every test:

* No frame is lost, duplicated or reordered within its (ingress, egress, class) stream,
  except for frames the model marked as droppable.
* No express frame is cut. The pin monitor reports an express frame that spans more
  than one mPacket.
* No corrupted or gapped reassembly leaves a port. Every frame at the transmit pins must
  end with a good FCS, outside the reset windows of the reset test.
* The transmit rules hold on every port: fragment minimums for ``addFragSize``, a final
  fragment of at least 64 octets, counts in sequence, /S/ in lane 0 or 4, and the IPG
  with the deficit idle count.
* A frame sent with SMD-S or SMD-C belongs to a class whose queue is marked preemptable.
* No AXI transfer completes while ``core_rst_n`` is low, and a transmit pin carries idle
  while its own domain or the core is in reset.
* The design's own assertions, bound through ``rtl/kt_switch_chk.f``, end the test when
  they fire. They include a check on every RAM that it is selected only for an access
  (``doc/power.rst``, RAM selects). The underrun tests count a failed assertion as an
  error and run on, so that their own checks of the lost frame and the counters are made
  as well.

Tests
-----

Every test starts from power-up, releases the resets, waits for ``INIT_DONE``, enables the
ports and waits for every link. Preemption tests enable verification on the switch and
let every partner verify the switch in turn. Stations are learned from one broadcast
frame each before the traffic of the test starts.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``line_rate``
     - Six ports at line rate, back to back, uniform unicast to the other five ports in
       turn, a stride of sizes from 64 to 1,522 octets (every 53rd), two passes
     - Zero loss, no drop counted, no frame cut, every port counter and CPU port counter
       equal to the model
   * - ``line_rate_preempt``
     - The same with preemption active and one frame in six sent express in class 7
     - Zero loss, frames were cut, the buffer absorbs the preemption overhead, every
       counter equal to the model
   * - ``reassembly``
     - 24 preemptable frames of 1,522 octets, each cut twice by express frames, through a
       fault link: bit flips in a fragment and in an MCRC, one, two and three lost
       mPackets, a final fragment lost with the next start, /E/ and truncation. Three
       express frames get a flipped bit, a cut after 40 octets and an /E/.
     - Frames that the shadow receiver discards never leave. Every counter of every port
       window equals the model, and the FCS error, runt and code error counters of
       port 0 are above zero.
   * - ``latency``
     - Every egress port busy with 1,522-octet preemptable frames, preemption active, 12
       express frames of 128 octets per port at random times
     - Worst /S/ in to /S/ out at most 600 ns, printed with the mean
   * - ``preempt_edges``
     - Frames of 123 to 130 octets and sizes around one more minimum fragment, sent
       preemptable to port 1 while express frames reach port 1 at random times. Port 3's
       partner sends an express frame on the exact octet at which its open fragment
       reaches the minimum. HOLD on port 1 is toggled at random times through ``MM_CTL``.
     - No frame of 123 octets or less is cut, fragment minimums hold, no loss, and
       ``MM_HOLD`` counts every rise of HOLD
   * - ``admission``
     - ``PORT_THRESHOLD`` of port 1 set to 48 cells, then five ports send twelve
       1,522-octet frames each to port 1
     - Every missing frame is counted once as an admission drop (``DROP`` reason 4 and
       ``ADMIT_DROP`` of class 1), nothing is counted under another reason, and the
       delivered frames keep their order
   * - ``link_fault``
     - Port 4's partner sends local fault sequences in mid-traffic, later idle again
     - ``LOCAL_FAULT`` set and the port down in both status registers, remote fault sent
       back, frames to the port dropped, traffic lossless after the fault clears
   * - ``bad_repeater``
     - Port 1 behind a repeater that drops preemptable, verify and response mPackets, the
       switch verifying
     - Verification fails, preemption is never active, port 1 never sends SMD-S or SMD-C,
       and preemptable traffic in both directions flows as ordinary frames
   * - ``resets``
     - In mid-traffic: a receive reset of port 2, a transmit reset of port 3 and a core
       reset. A frame starts in the first receive cycle after its reset, and a register
       read is issued in the first core cycle after each reset.
     - Frames around a reset may be dropped but never corrupted, the register access
       completes with OKAY, and traffic after the reset is lossless
   * - ``forwarding``
     - Flooding and learning, known and unknown unicast, a static multicast entry with a
       mask that includes the CPU, LLDP and PTP traps, CPU injection by mask and by
       lookup, the CPU sink under back-pressure, a CPU frame of 10 octets and one of
       1,530 octets
     - Destinations, CPU metadata (port, reason, class, length), the 58-octet CPU frame
       leaving as 64 octets with its FCS, the CPU port counters and every port counter
       equal to the model, ``CPU_RX`` and ``CPU_TX_ERROR`` set in ``IRQ_STATUS``
   * - ``mode_changes``
     - Preemption enabled on port 1 while frames flow to it, then class 3 remarked from
       preemptable to express through ``CFG_APPLY`` while it is queued
     - No loss or reordering across the changes, preemption becomes active
   * - ``registers``
     - Identification and build registers, reads and writes of undecoded addresses in
       every kind of window, a one-octet write, a shadowed register, the ``INIT_DONE``
       interrupt
     - Values of the register map, SLVERR where nothing decodes, only strobed octets
       change, ``irq`` follows status and enable
   * - ``smoke``
     - A few unicast frames between every pair of ports, one of them express
     - Zero loss. Run at every build size.
   * - ``reset_bursts``
     - Six bursts of four receive resets on port 2, six of four transmit resets on port 3
       and six of both on port 4, in mid-traffic. Each reset lasts 8 to 10 cycles and is
       released for 1 to 12 cycles only, so every one comes before the FIFO handshake of
       the one before has finished. A register read is posted and three short frames are
       offered in the first cycle after every release.
     - Every read answers OKAY, no frame is corrupted or duplicated, the ports not reset
       count exactly what the model expects, and the reset ports and the drop counters
       keep the bounds given under "Counter checks"
   * - ``core_reset_bursts``
     - Two bursts of four core resets of 8 to 10 cycles, released for 1 to 12 cycles, in
       mid-traffic, with a read of ``ID`` posted in the first cycle after every release.
       The switch is then set up again and carries traffic.
     - Every read answers OKAY with the identifier, no port starts an mPacket later than
       400 ns after the first reset (every port is disabled), and after the new set-up
       traffic is lossless and every counter equals the model
   * - ``rx_clock_loss``
     - Port 1's receive clock stops in an express frame that cuts an open pMAC frame and
       comes back 20 us later. Frames are sent to the port while it is down.
     - ``RX_CLOCK_OK`` and ``LINK_UP`` still set 450 ns after the stop and clear at
       1.3 us, the host status, the scheduler's ``LINK_STATUS`` and the link event follow,
       the cut frames are counted,
       frames to the port are decision drops, the link and verification come back, and
       every counter of every port equals the model
   * - ``rx_clock_core_reset``
     - A core reset while port 1's receive clock is stopped, the clock started 5 us after
       ``INIT_DONE``, then a new set-up and traffic
     - ``RX_READY`` clear on port 1 and set on a port with its clock until the clock runs
       again, then set, and after the set-up traffic is lossless and every counter equals
       the model
   * - ``short_gaps``
     - Raw express frames on port 0 with gaps of 1 to 8 octets before starts in lane 0 and
       lane 4, after starts in either lane, two passes
     - The shadow receiver shifts lanes as the receive front end does. Frames whose /T/
       the front end drops before a lane-0 start are code errors, every other frame
       arrives, and every counter equals the model
   * - ``cpu_stream``
     - Every port sends to a static entry that holds only the CPU, the CPU queue's port
       threshold is 120 cells, and the CPU stalls inside a frame six times for 15 us
     - No abort beat, ``CPU_RX_ABORTS`` and the ``CPU_RX_ABORT`` interrupt stay zero,
       frames are whole, and every missing frame is one admission drop at the CPU
   * - ``thresholds``
     - Port 1 held with HOLD while frames of four cells come one at a time: class 2 at a
       threshold of 40 cells, the port at 90 cells, the reserve 40 cells above the held
       frames, and a port threshold of zero
     - A threshold written without ``CFG_APPLY`` refuses nothing. Refusals counted under
       admission and reserve, each at least the model's certain
       count, and every missing frame counted once. ``PORT_CELLS`` and ``CLASS_CELLS``
       lie within the model's bounds.
   * - ``traps``
     - Per-port trap settings (CPU, drop with both codes, forward, mixed, reset value)
       against DAs 01-80-C2-00-00-00 to -0F, two DAs outside that range, LLDP by
       EtherType to a group and a unicast DA, PTP untagged, tagged and to a link-local DA
     - Destinations and CPU metadata, every ``DECISIONS`` counter, the decision drops and
       every port and CPU port counter equal to the model
   * - ``corners``
     - Cuts at the egress and the ingress at every addFragSize, frames of 123 to 130
       octets among them, and at the ingress express frames on the exact octet at which
       the open fragment reaches its minimum; HOLD raised at 20 times that sweep the end of a 1,522-octet
       frame; a final fragment lost with the next start at four frames of different
       frame counts
     - A cut with the pMAC frame's /S/ in lane 0 and in lane 4 at each addFragSize on both
       sides, HOLD both cutting a frame and meeting a final fragment that finishes, no
       pMAC mPacket started while HOLD is set, ``MM_HOLD`` counts every rise, and every
       other counter equals the model
   * - ``verification``
     - Port 1 through every verification setting: preemption off, verification disabled,
       a silent partner with a limit of 3 and of 0, a response after the failure, a
       configuration change with an answering partner, the same settings written again, a
       new verify time, a local fault, the port disabled and enabled again
     - ``VERIFY_STATE``, ``VERIFY_STATUS``, ``PREEMPT_ACTIVE`` and ``VERIFY_ATTEMPTS`` as
       specified, verify mPackets at the partner one verify time apart (within a
       transmit word and two core cycles), and the verify event
   * - ``verify_restart_sweep``
     - Port 1's partner ends a local fault while a change of ``VERIFY_LIMIT`` is issued at
       each core cycle from 18 before to 4 after the link event on ``irq``, one restart each
     - Every restart ends verified at the first attempt with ``PREEMPT_ACTIVE`` set, the
       partner sees one verify mPacket for an early write and two for a late one, the
       count rising once across the window, and every counter equals the model
   * - ``hold_final_sweep``
     - CPU frames to port 1: a pMAC frame that an express frame cuts with under 120 octets
       left, and a second pMAC frame. HOLD is set at each core cycle of a window around
       the final fragment and cleared 1.2 us later.
     - The cut frame ends with its FCS and is never cut again, no pMAC mPacket starts
       from 400 ns after the HOLD write until HOLD falls, ``MM_HOLD`` counts every rise,
       and every other counter equals the model
   * - ``port_registers``
     - Every register of every port window after reset, all-ones and one-octet writes,
       writes to read-only registers and undecoded offsets, then good, cut, express,
       HOLD and raw FCS, runt, oversize and /E/ frames
     - Reset values and masks, SLVERR with zero data where nothing decodes, the port
       status parked and up, every counter equal to the model, link, verify and error
       events, ``irq`` with its enable, and write 1 to clear one bit
   * - ``host_registers``
     - A read and a write waiting through a core reset, then every host register, the
       enables, ``INIT_DONE``, a shadowed ``PCP_MAP`` before and after ``CFG_APPLY``,
       CPU frames both ways and a buffer manager refusal
     - Both accesses answered in the first cycles after the reset, reset values,
       read-only and undecoded addresses, enable masks, a frame's class changing only at
       ``CFG_APPLY``, the CPU port counters and interrupt bits, ``irq`` with its enable
   * - ``underrun_gate_default``
     - Preemption not active, classes 0 to 6 preemptable, every gate closed by
       ``GATE_DEFAULT``. Four CPU frames without ``LOOKUP`` (189 octets of class 6 to
       every port, then 60, 362 and 351 octets of class 7 to ports 0x3F, 0x2B and 0x37)
       wait until queued, and ``GATE_DEFAULT`` opens ports 0 to 5 in writes that follow
       each other at the register bus's pace
     - Every copy delivered whole with its FCS good, ``TX_UNDERRUNS`` zero on every port,
       every port counter and CPU port counter equal to the model
   * - ``underrun_gate_lists``
     - The same frames in 20 rounds, released by a list on every port that opens every
       gate for 2 us and then closes them. Each port's base time lies 1 to 40 ns (drawn
       anew each round) after the one of the port before, and the next round is armed
       once every port has switched over
     - The same, and each round's copies all delivered

Counter checks
--------------

A test that checks counters reads every counter of the six port windows, and the CPU
port counters of the host window, before its traffic starts and again after the drain.
It compares the differences with the model. The first reading is taken before any frame
is queued, because the 126 port counters take several microseconds to read and a frame
counted in that time would be seen on one side only. Every counter is read low word
first and then high word, with no other counter read of the same window in between, so
the latched pair is one value.

.. list-table::
   :header-rows: 1

   * - Counters
     - Expected value
   * - ``RX_FRAMES_*``, ``RX_OCTETS_*``
     - Good frames of the receive shadow by context, with their stored octets
   * - ``TX_FRAMES_*``, ``TX_OCTETS_*``
     - Frames the scoreboard matched at the port, with their stored octets and padding.
       They are split by the queue marking of their class, because a pMAC frame leaves
       with SMD-E while preemption is not active.
   * - ``RX_FCS_ERRORS`` to ``RX_ABORTS``
     - Frames of the receive shadow that end with that status
   * - ``MM_ASSEMBLY_ERRORS`` to ``MM_FRAGMENTS_RX``
     - The receive shadow's MAC Merge counters
   * - ``MM_FRAGMENTS_TX``
     - SMD-C mPackets seen by the pin monitor
   * - ``TX_UNDERRUNS``, ``TX_ABORTS``, ``MM_HOLD``
     - Zero, since these tests drive no HOLD, no transmit reset and no stream abort
   * - ``CPU_RX_FRAMES``, ``CPU_RX_OCTETS``
     - Frames the model queued for the CPU, with their stored octets
   * - ``CPU_RX_ABORTS``
     - Zero
   * - ``CPU_TX_FRAMES``, ``CPU_TX_OCTETS``, ``CPU_TX_ERRORS``
     - Frames from the CPU by stored length: 14 to 1,518 octets good, padded to 60,
       anything else an error

Every port counter is exact in the tests that compare it. ``CPU_RX_FRAMES`` and
``CPU_RX_OCTETS`` are bounded instead of exact when a frame for the CPU is marked
droppable, because such a frame may or may not reach the CPU. The check then accepts any
count from the certain frames up to the certain and droppable frames together. No frame
for the CPU is droppable in ``line_rate`` or ``forwarding``, so both counters are exact
there.

The port counters are not compared in ``resets`` and ``link_fault``. The shadow receiver
sees a reset or a fault at the pins, while the switch sees it through its receive FIFO,
so the model can only bound the frames that are cut there. ``reset_bursts`` compares the
ports it does not reset exactly and bounds the reset ports: their good frames lie between
the model's certain frames and all its frames, their aborts are at most the model's, their
FCS, runt, oversize and code errors are exact, and the frames they sent lie between those
the partner took and those plus the frames cut on the wire and two per reset. Over all
ports, the frames delivered and the drops counted under every reason add up to at most
the frames counted at the receive side, and to at least that less ``TX_ABORTS`` and the
frames cut on the wire. ``rx_clock_loss`` compares every counter exactly, because the
switch drains its FIFO long before it declares the clock lost. Every count in a test stays
far below 2\ :sup:`32`, so each high word reads zero and the latch is only checked with
zero.

Time unit
---------

The time tests check the PTP clock, ``pps``, the receive stamps and the two-step FIFO
against a model of ``doc/time.rst`` and ``doc/regs/time.rst``, written without reading
the RTL.

PTP model
^^^^^^^^^

``dv/model/common/kt_ptp.h`` holds the clock and the registers of the time window that
have a value the model can give. The harness hands it every core edge with its time in
femtoseconds and the level of ``core_rst_n`` sampled there. From that it keeps:

* ``T(n)`` of every edge. ``T`` is zero while the reset is sampled low, and each edge after
  it adds the increment, with the nanoseconds rolling over at 10^9 and the seconds
  modulo 2^48.
* An increment applied by ``TIME_CMD`` takes effect at edge ``W+4`` and a step at the
  same edge, on top of the increment, where ``W`` is the edge at which the AXI4-Lite
  write handshake completed. The harness records that edge in the AXI master and hands
  every write of the window to the model there. A step with ``TIME_STEP_NS`` at 10^9 or
  more is refused and sets ``STEP_REFUSED``, and the next accepted step clears it.
* A read of ``TIME_NOW_FRAC`` at edge ``R`` returns the fraction of ``T(R+4)`` and latches
  the rest for ``TIME_NOW_NS``, ``TIME_NOW_SEC_LO`` and ``TIME_NOW_SEC_HI``.
* The time at any instant, as ``T(n)`` of the last edge plus the next edge's increment
  in proportion to the time elapsed. A step is not spread over the cycle.
* Second boundaries. A boundary reached by counting has the instant at which the
  interpolated time passes the second, and one made by a step has the instant of its edge.
  ``pps`` rises at the edge of each boundary and falls ``PPS_WIDTH`` edges later, and a
  boundary while it is high restarts the count.
* Stamps, as the time of the XGMII edge plus the lane of the SMD times 0.8 ns, truncated
  to 2^-8 ns. Two stamps are compared with the seconds taken modulo 2^24.

The history is kept as linear segments between increment changes, steps and resets, so
the time of an edge long past is found without keeping every edge.
``make test-ptp_model`` checks the model against hand-worked values: ``T`` out of reset,
the edge of an increment change, a negative step that wraps the seconds, refused and
accepted steps, the atomic read, a boundary between two edges, the width and its restart,
and the stamp fields.

Clocks
^^^^^^

The scheduler keeps every clock in femtoseconds. A test can set any XGMII clock, per port
and direction, off its nominal 6,400 ps by up to 100 ppm (0.64 ps). The existing tests keep
their integer periods, so their edges fall exactly where they did before.

Stamp checks
^^^^^^^^^^^^

Once a test turns stamp checks on, the harness checks every frame to the CPU and every
two-step entry it takes:

* Receive. The harness records, for each express or SMD-S mPacket that a partner puts on
  the pins, the edge of ``xgmii_rx_clk`` that samples the word holding its SMD and the lane
  of the SMD (lane 7 with /S/ in lane 0, lane 3 of the next word with /S/ in lane 4). The
  second metadata beat of the frame at the CPU must be ``VALID`` and within 0.8 ns of the
  model's stamp of that edge and lane.
* Transmit. A CPU frame with ``TWO_STEP`` is expected once per egress port at which it
  leaves the pins whole. Its stamp is the model's time at the edge of ``xgmii_tx_clk``
  that launched the word with the SMD of its first mPacket, plus the lane. An entry
  popped through ``TWO_STEP_POP`` must match a frame that left that port with that tag,
  and its stamp must be ``VALID`` and within 0.8 ns.
* ``UNCERTAIN``. A flagged stamp is accepted only when its SMD came within 40 us (the lock
  time) after a reset of its own domain or of the core, or after a step the test made.
  Its value is then not compared. An unflagged stamp is always compared.

The worst error of the unflagged stamps is printed by each test.

Tests
^^^^^

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``time_registers``
     - Reset values, all-ones and half-strobe writes of every read-write register, writes
       to the read-only ones, the offsets past the last register, six increments
       (100 ppm each way, the largest and a tiny one), steps forward and back, across a
       second each way, together with an increment change, two refused steps and seconds
       above 2^32
     - Every read against the model, including each word of ``T(R+4)``, SLVERR and zero
       past the last register, ``STEP_REFUSED`` set and cleared
   * - ``time_pps``
     - The clock stepped to a few microseconds before a second with ``PPS_WIDTH`` of
       1,000, 1 and 2,500, steps across a second forward and back, a step while ``pps``
       is high, a boundary with width 0, and one with the reset width
     - Every rise and fall at the model's edge, each rise less than one core cycle after
       the instant of its boundary, ``IRQ_STATUS`` bit 23 set and cleared
   * - ``time_rx_stamps``
     - PTP frames (EtherType 88F7, trapped to the CPU) from every port, express and
       preemptable, of sizes that put /S/ in both lanes, and one of 900 octets cut by
       express frames. With nominal clocks, then every XGMII clock off by 20 to 100 ppm
       of either sign, then across increment changes of 100 ppm each way and back while
       frames flow. A step of 1.5 s with nominal clocks, and steps of 1.5 s, -2.75 s and
       0.75 s with the offset clocks
     - Every receive stamp, and each of the four kinds (express or SMD-S, /S/ in lane 0 or
       4) seen. ``LOCK_LOST`` after each step and every domain locked again within 40 us
       of it (``TIME_STATUS`` polled every 200 ns)
   * - ``time_two_step``
     - CPU frames with ``TWO_STEP`` and their own tags to one port, express and
       preemptable, with plain frames between, to every port at once, one preemptable
       frame cut at its egress, and 19 frames to one port without a pop
     - Every entry and stamp, ``ENTRIES``, ``TWO_STEP_READY`` set again after a clear while
       an entry waits and clear once the FIFO is empty, ``irq``, 16 entries kept, the last
       three dropped, ``TWO_STEP_DROPS``, ``OVERFLOW`` and its interrupt,
       ``CLEAR_OVERFLOW``
   * - ``time_resets``
     - For every port, its receive domain and the next port's transmit domain reset for
       1 us in the middle of PTP frames to and from the CPU, a read of ``TIME_STATUS`` in
       the first core cycle after the reset, and a frame each way every 4 us until both
       domains read locked. Then a core reset in mid-traffic with a read of
       ``TIME_NOW_FRAC`` in its first cycle
     - Both domains read unlocked during their reset and locked again within 40 us of its
       end (``TIME_STATUS`` polled every 200 ns), ``LOCK_LOST``, every stamp taken more
       than 100 ns before a poll that read its domain unlocked flagged, every unflagged
       stamp right, two-step entries for every frame but those stamped within 2 us before
       the transmit reset or during it, the time after the core reset against the model
   * - ``time_workload``
     - Eight periods of 31.25 us: an express frame of 40 to 300 octets of payload in class
       7 from every port, ten best-effort preemptable frames of 64 to 1,518 octets, a PTP
       frame to the CPU from every port, and two two-step frames to every port from the
       CPU, the FIFO emptied in each period
     - Every stamp, no frame lost. It prints the worst stamp error of the run.

The tests use these tolerances, all from ``doc/time.rst``: a stamp within 0.8 ns, a
``pps`` rise less than one core cycle after its boundary and its fall exactly
``PPS_WIDTH`` cycles later, and lock within 40 us.

The time tests keep the pins quiet for 2 us after a step. A local domain learns of a step
at the next time mark only, up to 69 core cycles later, and ``doc/time.rst`` does not say
what a stamp taken before that mark holds. ``time_rx_stamps`` also sends nothing for 40 us
after it moves the XGMII clocks off nominal, because a real clock never jumps in
frequency.

Results
^^^^^^^

These are the figures of ``make test-top`` at the default size on seed 1, with the marks
every 69 core cycles and the gate lists, shapers and commit at start in place. Every stamp error is that of an unflagged stamp against the model.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Test
   * - Stamp error, scheduled workload, receive and two-step
     - 0.8 ns
     - worst 0.184 ns over 144 stamps
     - ``time_workload``
   * - Receive stamp error, nominal clocks
     - 0.8 ns
     - worst 0.141 ns over 126 stamps
     - ``time_rx_stamps``
   * - Receive stamp error, clocks off by up to 100 ppm, rate changes and steps
     - 0.8 ns
     - worst 0.422 ns over 924 stamps, 168 flagged after steps
     - ``time_rx_stamps``
   * - Two-step stamp error
     - 0.8 ns
     - worst 0.121 ns over 35 stamps
     - ``time_two_step``
   * - ``pps`` rise after the second boundary
     - less than one core cycle
     - at most 0.889 ns, every rise and fall at the model's edge
     - ``time_pps``
   * - Lock after a reset of a receive and a transmit domain
     - 40 us
     - at most 18.1 us, 60 stamps taken while unlocked, all flagged
     - ``time_resets``
   * - Lock after a core reset
     - 40 us
     - 17.8 us
     - ``time_resets``
   * - Lock after a step of 1.5 s, nominal clocks
     - 40 us
     - 17.6 us
     - ``time_rx_stamps``
   * - Lock after a step, clocks off by up to 100 ppm
     - 40 us
     - at most 17.9 us over three steps
     - ``time_rx_stamps``

``make test-ptp_model`` passes.

Gate lists, gating and shapers
------------------------------

The gate tests take the gate states and HOLD of every port from the trace outputs
``sched_gates`` and ``sched_hold`` at every core edge, with the PTP time of that edge from
the harness's clock model. The gate list model (``dv/model/sched/kt_gcl_model``) expands
the programmed lists into the PTP times of every gate change and HOLD edge, the express
windows and the close time of each class, after ``doc/sched.rst``. A change passes when it
is seen at the first edge at which its time is reached, one edge either way allowed. The
harness also logs every mPacket on the transmit pins with the PTP times of its octets, and
the pins check of the model takes each frame with its class (known from what the test
sent) and its kind (SMD-E, SMD-S, SMD-C). It fails on any preemptable octet inside an
express window and on any started frame that does not fit its gate by the fit rule at the
pins. ``make test-gcl_model`` checks the model against hand-worked lists.

The shaper model (``dv/model/sched/kt_cbs_model``) follows the credit rules in register
units. It is fed from the pins, while the design counts at the transmit MAC Merge up to
``TX_LEAD_NS`` earlier, so a ``CREDIT`` read is compared with the model over a window of
read edge -2 to +47 core cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``gate_target``, ``gate_target_af3``, ``gate_target_nopreempt``,
       ``gate_target_nopreempt_af3``
     - The scheduled workload (an express frame of 40 to 300 octets of payload every
       31.25 us in class 7 and best-effort preemptable traffic on every port) under a
       31.25 us list with an express window, for 100 cycles, with preemption active or
       not and addFragSize 0 or 3, the guard band at the smallest safe value. In CI
       ``gate_target_af3`` runs all 100 cycles and the other three run 25
       (``--cycles 25``). ``make test-top-full`` runs those three for 100 cycles
     - Every gate change and HOLD edge, no preemptable octet in a window, every started
       frame fits, no frame lost. Prints the counts and the closest frame end before a
       window and before a gate close
   * - ``gate_switchover``
     - A switchover while a preemptable frame is cut and waits to resume, and while the
       port's receiver reassembles a frame from its partner
     - Both frames complete intact and in order, the gate checks above
   * - ``gate_armed_window``
     - A list whose first entry is SET_AND_HOLD, armed behind a list that keeps the
       preemptable gates open, on four ports with addFragSize 0 to 3
     - HOLD rises a guard band before the base time, no preemptable octet in the window
   * - ``gate_refuse_express``
     - Class 0 open all cycle and kept out of an express window by HOLD alone, with
       express frames that make class-0 frames wait or be refused at start (RV2-1)
     - Class 0 starts frames in every cycle of the list, no drops
   * - ``gate_errors``
     - Armings with a past base time, a zero cycle time and while armed, STOP, a step
     - ``ERR_PAST``, ``ERR_CONFIG``, ``ERR_BUSY``, ``STEP_STOP``, ``GATE_DEFAULT``, read-back
       and undecoded offsets
   * - ``gate_zero_list``
     - A list of three entries of interval zero (one of them SET_AND_HOLD) on port 1,
       ``GATE_DEFAULT`` 0xA5, armed 8 us ahead with cycle times of 500 and 3,000 ns, an
       entry write 3 us after the base time, then ``STOP``. Ahead of them a list with an
       entry of 1,000 ns gives the edge at which ``irq`` rises after a switchover.
     - ``ARMED`` 300 ns before the base time, ``irq`` from the switchover event at the
       reference list's edge (one edge either way), ``RUNNING`` with the other
       ``OPER_BANK`` 150 ns and 3 us after the base time, the entry write taken without
       ``ERR_BUSY``, the gates at 0xA5 and HOLD low throughout
   * - ``shaper_rates``
     - Two shapers of one port (2 and 3 Gb/s) with their classes backlogged beside
       best-effort traffic
     - The long-run rate of each class within the bound of its credit limits, ``CREDIT``
       within the model, every start after a credit that allows it
   * - ``shaper_rv2_5``
     - Idle slope 1 Gb/s, 1,000-octet frames every 10 us (RV2-5), a second shaper naming
       the same class
     - No frame waits beyond the model's eligibility, ``CREDIT`` within the model
   * - ``strict_two_classes``
     - Classes 3 and 1 on one stream, both backlogged with frames of 65 to 128 octets,
       express and preemptable (RV2-3)
     - No class-1 frame between two class-3 frames while class 3 has frames
   * - ``timed_apply``
     - Queue markings and shaper settings applied by a timed apply at the base time of a
       list switchover
     - The old settings before and the new after, at the pins, and ``APPLY_STATUS``
   * - ``gcl_depth`` (2 ports, ``test-top-gcl16`` in CI, ``test-top-gcl-sweep`` outside)
     - A list that uses every entry of a depth of 16, 64 or 256
     - Every entry seen in effect, no frame across a closed entry

Release-2 registers and rules
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tests of ``dv/tb/top/kt_r2_tests.cpp`` cover the scheduler's registers and the rules of
``doc/sched.rst`` that the gate and shaper tests above do not reach. Their expected values
come from the gate list model, the shaper model and the rules as written, and the models
needed no change for them. Gate changes and HOLD edges are judged by the landing check of
the gate tests (one core cycle either way), and frames by the pins check. Each test takes
about a CPU-minute.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``r2_sched_registers``
     - Every scheduler register after reset and after all-ones writes, writes to the
       read-only registers and to ``CREDIT``, a staged ``ENTRY_INTERVAL`` read before its
       ``ENTRY_CTL``, two refusals with one flag cleared, armings from 300 ns below to
       300 ns above ``ARM_LEAD_NS``, ``MM_CTL`` HOLD, ``GATE_DEFAULT`` with no list, and
       twelve offsets that decode nothing
     - Reset values and masks, read-only bits unchanged, ``ERR_PAST`` only below the lead
       (40 ns either side left undecided), ``mm.hold`` set with ``GATE_STATUS`` HOLD
       clear, the gates one or two edges after the write, SLVERR with zero data
   * - ``r2_gate_shapes``
     - Lists on six ports with traffic of every class: entries of 225 to 300 ns, a cycle
       shorter than its entries, a held last entry and zero intervals (a first entry with
       SET_AND_HOLD among them), a reserved operation and a zero-interval release inside a
       window, ``GATE_DEFAULT`` before the base time, a second list armed while the first
       runs and both ended by STOP, and a guard band changed by a timed apply in
       mid-list
     - Every gate change and HOLD edge against the model, the old and the new guard band
       on either side of the apply, ``GATE_STATUS`` (``RUNNING``, ``ENTRY``, ``GATES``,
       ``HOLD``) polled against the model, the pins check, no loss
   * - ``r2_shaper_limits``
     - One shaper on class 2, waiting behind a class-5 backlog, then an idle slope of
       zero, then a list that closes class 2 for 12 us of every 20 us, then disabled
     - ``CREDIT`` at ``HI_CREDIT`` while waiting, zero once the queue is empty, at
       ``LO_CREDIT`` with no idle slope and the class held while class 0 passes, the same
       value through a closed gate with and without a frame waiting, the rise after the
       gate opens within eight cycles of the idle slope, starts within 1.5 us of the credit
       reaching zero, zero once disabled
   * - ``r2_shaper_move``
     - Preemption active, preemptable class 2 and express class 6 shaped at 2 Gb/s and
       backlogged, then shaper 0 moved to class 4 by ``CBS_CTL`` and an apply
     - Each shaped class at its idle slope within its credit range and one frame, class 2
       above what the shaper would allow once the shaper has left it, class-2 frames cut
   * - ``r2_core_reset``
     - Lists on three ports and two busy shapers when the core is reset, with reads of
       ``GATE_STATUS`` and ``CREDIT`` and a write of ``GATE_DEFAULT`` waiting through the
       reset, then a new set-up, the lists armed again and a shaped class
     - The accesses answered in the first cycles with reset values, every scheduler
       register and ``APPLY_STATUS`` at reset, gates open and HOLD low with no change after
       the reset, the lists against the model before and after, ``OPER_BANK`` after the
       first switchover, the shaped rate for the share of time its gate is open
   * - ``r2_gate_wrap``
     - The clock stepped to 30 us before 2^32 ns and later to 30 us before 8 s, with lists
       on three ports armed across each boundary and traffic of every class
     - Every gate change and HOLD edge against the model, the pins check, no loss
   * - ``r2_marking_waiting``
     - A class-3 frame cut by ``MM_CTL`` HOLD while a timed apply makes class 3 express
     - ``QUEUE_STATUS`` ``WAITING`` with ``HEAD_LEN``, no class-3 frame until HOLD falls,
       an express frame passes meanwhile, the later class-3 frames leave express and in
       order
   * - ``r2_priority``
     - Class 5 gated 10 us of every 20 us, class 4 shaped at 2 Gb/s and plain class 3, all
       backlogged on the pMAC stream
     - No class-4 or class-3 start while class 5 had been waiting, open and fitting for
       600 ns, and no class-3 start while class 4 had been waiting with the model's
       credit at least 1,500 bits for 600 ns

These are the figures of the runs of ``make test-top`` at the default size on seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``r2_sched_registers``
     - Armings 3,788, 3,996 and 4,046 ns ahead refused with ``ERR_PAST``, 4,146, 4,196 and
       4,396 ns ahead armed, ``GATE_DEFAULT`` on the gates 2 edges after its write
   * - ``r2_gate_shapes``
     - 760 gate changes and HOLD edges, 0 off, 195 ``GATE_STATUS`` reads, 0 wrong, 200
       frames at the pins
   * - ``r2_shaper_limits``
     - ``CREDIT`` at ``HI_CREDIT`` in 4 reads and 0 after, -5,760.8 bits in 4 reads through
       the closed gate, the held and the waiting frame started 85.3 and 83.4 ns after
       their credit was back at zero
   * - ``r2_shaper_move``
     - 1.955 (class 2, preemptable, 24 frames cut) and 1.995 Gb/s (class 6, express)
       before the move, 1.969 (class 4) and 2.009 Gb/s after it, class 2 at 4.529 Gb/s
       once unshaped
   * - ``r2_core_reset``
     - ``GATE_STATUS`` answered 5 cycles after the release, 170 gate changes and HOLD edges,
       0 off, class 3 at 1.545 Gb/s with its gate open 78.0% of the time (the model
       9,335 octets, 9,240 sent)
   * - ``r2_gate_wrap``
     - 289 gate changes and HOLD edges across each boundary, 0 off, 204 frames at the
       pins
   * - ``r2_marking_waiting``
     - ``QUEUE_STATUS`` 0x012C0003 while the cut frame waited, 4 of 4 later frames
       express
   * - ``r2_priority``
     - 180 lower starts judged, 151 with class 5 waiting and 138 with class 4 waiting, 0
       out of order

HOLD bound, two-step count and step flags
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests (``dv/tb/top/kt_r2_bound_tests.cpp``) check three rules that the tests above
do not reach: when the scheduled HOLD rises for a window whose entry the lookahead reads
late, the count of two-step frames that find the transmit tag queue full, and the
``UNCERTAIN`` flag of stamps taken between a step and the mark that carries it.

For HOLD, ``doc/sched.rst`` says that the window's entry ``k`` is read when entry
``k - 8`` takes effect, counting only entries whose interval is not zero, so HOLD rises at
the later of the edge that reaches ``H`` and the sixth edge after entry ``k - 8`` takes
effect. Worked out from the lookahead's description alone, the bound comes to the same
span (at most seven entries after ``H - 16.7 ns`` and before ``W``). ``hold_bound_zero``
puts an entry of interval zero between entry ``k - 8`` and the window's entry. The
lookahead skips it without a read, so it must not delay the rise. The gate list model gives
the span and entry ``k - 8`` of every window (``entries_before``, ``entry_back``), and the
test computes the edge at which HOLD must rise from them. A rise passes within one edge of
it, and exactly one rise is allowed per window.

At the pins every preemptable mPacket that is on the wire when HOLD rises must end within
``GUARD_BAND_MIN`` for addFragSize 0 (223.2 ns) of the edge after the one at which HOLD
must rise, and none may start later than ``TX_LEAD_NS`` after it. The pins check of the
gate tests runs as well.

For the two-step count, a flagged frame's tag waits from its header, at most
``TX_LEAD_NS`` before its SMD is on the pins, until its stamp is paired three transmit
cycles and about six core cycles after the SMD. The test counts, from the SMD times on the
pins, the frames that could have met four waiting tags, and ``TWO_STEP_MISSED`` must lie
between zero and that count and equal the number of flagged frames that left the pins
without an entry. Flagged frames are at least 67.2 ns apart on the pins, so the count is
zero in every burst the ports can carry.

For the step flag, the PTP model gives each step's window from its write edge ``W`` and the
mark edge ``m`` (the marks counted from the first edge after the core reset). A stamp after
``W+4`` and before ``m`` must be flagged and must carry the time before the step, within
0.8 ns. A stamp outside ``W+1`` to ``m+16`` must be clear, except after a step beyond the
capture limit, where it may be flagged until the poll that reads every domain locked
again. A step below 4.4 ns is never loaded into a domain's time, so the test
undoes each one with a second step after its mark and takes no frame in between.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``hold_bound``
     - Guard band 384 ns, preemption active. Nine blocks of 2.5 us on each of three ports,
       each with a window of 300 ns and the entry before ``H`` starting 0 to 30 ns before
       it, with seven entries in the span on port 1, eight on port 2, and seven on port 4
       behind a run of eight entries of 9 ns (over three core cycles each, so the reader
       keeps up). A backlog of 1,500-octet preemptable frames on every port
     - Every HOLD rise at the edge the rule gives, every HOLD fall and gate change within
       one edge, HOLD's effect at the pins, the pins check, no loss
   * - ``hold_bound_zero``
     - The blocks of port 1 with an entry of interval zero just before each window's entry
     - The same
   * - ``hold_zero_ahead``
     - One list on port 1 with no traffic: 1,000 and 200 ns, seven entries of 15 ns, an
       entry of interval zero, a SET_AND_HOLD window of 300 ns and a release of 2,000 ns,
       cycle time 3,805 ns, four cycles with guard bands of 288 and 285 ns, so entry
       ``k - 8`` starts 17 and 20 ns before ``H``
     - Every HOLD rise at the edge that reaches ``H`` (the rule's edge, within one),
       every gate change and HOLD fall within one edge
   * - ``time_two_step_full``
     - Twelve flagged 60-octet express frames held behind a closed gate on one port, two on
       every port, three flagged preemptable frames of 400 octets cut by six flagged
       express frames, and ten flagged frames with a transmit reset of their port after the
       first few, each burst let go at once
     - ``TWO_STEP_MISSED`` reset value, read-only, and against the model, an entry for
       every other frame on the pins, no FIFO drop, no loss beyond the frames dropped at
       the reset
   * - ``time_step_uncertain``
     - A refused step, steps of 1, -2, 2 and -1 ns each undone after its mark, and steps of
       1.5 s and -30 ns each followed by the relock, all written a few edges after a mark.
       Trains of PTP frames from every port to the CPU from 100 ns before each step, and a
       flagged frame from the CPU to four ports timed to reach the pins 20 to 140 ns after it
     - Every receive and two-step stamp's flag and, where it had to be flagged, its value
       against the time before the step

.. list-table:: Results at the default size on seed 1 (``make test-top``)
   :header-rows: 1

   * - Test
     - Result
     - CPU time
   * - ``hold_bound``
     - Port 1: 9 windows, every rise at the edge that reaches ``H``. Port 2: rises 6, 5,
       4, 3, 2 and 1 edges after ``H`` where entry ``k - 8`` started 0 to 16 ns before
       it and 21 edges after where it started after ``H``, each at the edge the rule
       gives. Port 4: every rise at the edge that reaches ``H``, frames cut by HOLD ahead
       of only 3 windows, because the short entries bring the fit checks' horizon down to
       the entry in effect at ``H``. 357 gate changes and HOLD falls, 0 off, the last
       preemptable octet 84.0 ns after HOLD at most
     - 34 s
   * - ``hold_bound_zero``
     - Port 1: 9 windows, every rise at the edge that reaches ``H``, 93 gate changes and
       HOLD falls, 0 off, the last preemptable octet 84.7 ns after HOLD at most
     - 31 s
   * - ``hold_zero_ahead``
     - Every rise at the edge that reaches ``H`` in all 4 cycles with 288 and with 285 ns.
       96 gate changes and HOLD falls, 0 off
     - 11 s
   * - ``time_two_step_full``
     - 43 flagged frames, 37 entries, 6 frames dropped at the reset, one frame cut, the
       model allows 0 and ``TWO_STEP_MISSED`` reads 0
     - 23 s
   * - ``time_step_uncertain``
     - 96 receive and 24 two-step stamps that had to be flagged, all flagged with the time
       before the step, 169 and 12 that had to be clear, all clear, marks 18 to 68 edges
       after the step. The nearest flagged stamps were 0.4 ns after ``W+4`` (two-step) and
       15.2 ns before ``m`` (receive), the nearest clear one 1.7 ns after ``m+16``
     - 40 s

Commit at start
---------------

The commit-at-start tests (``dv/tb/top/kt_commit_tests.cpp``) make refusals happen on
purpose. We hold a pMAC stream with the ``HOLD`` bit of ``MM_CTL`` while its gates are
open, so its head frame is picked and fetched but cannot start. The preemptable gates are
then closed, through ``GATE_DEFAULT`` or by a list, and HOLD falls, so the start check
fails and the frame is refused. A refusal cannot be seen at the ports, so the tests check
what it must leave behind. While no frame moves, ``FREE_CELLS``, ``FREE_DESC``,
``RESERVED_DESC``, every ``PORT_CELLS`` and ``CLASS_CELLS``, and ``NONEMPTY`` and
``HEAD_LEN`` of every queue must equal what the model still holds. A refused frame thus
stays at the head of its queue, and its fetched cells are neither released nor freed,
while the other copies of a multicast frame leave. Every test ends with the same registers
at their idle values (``NUM_CELLS`` free cells and descriptors, nothing charged to any port
or class), and the scoreboard's rules hold throughout, so every copy arrives once and in
order.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``commit_multicast``
     - Ports 1 and 3 held while multicast (a static entry to ports 1 to 4) and broadcast
       frames of 64 to 1,518 octets leave ports 2, 4 and 5. The held heads of classes 4, 3
       and 2 are refused in turn, then every class together, then port 1 refuses while
       port 3 sends the same copies.
     - The buffer registers after every round, nothing sent through a closed gate, every
       copy once
   * - ``commit_all_ports``
     - Every port held with four frames from every port (broadcast, unicast, multicast to
       all). Lists with one base hold every port in a 4 us window whose end leaves the
       preemptable gates closed for 15 us, so every held head is refused on the same
       edge. Express frames pass through the window.
     - The buffer registers before and after the refusals, the pins check of the gate
       tests on every port, no loss
   * - ``commit_link_down``
     - Port 4 holds a picked frame and port 5 has refused its head when both partners send
       local fault. Multicast to ports 2, 4 and 5 during the fault and after it.
     - ``DROP`` reason 6 of each port equal to the frames it had queued, ``TX_ABORTS``
       unchanged, the buffer registers idle once both ports are down, no loss after the
       links return
   * - ``commit_domain_resets``
     - A receive reset of port 2 and transmit resets of port 3, each 1.5 us, asserted 0,
       20 and 45 ns after the write that lets HOLD fall on a picked head whose gate is
       closed. A read of the port's ``STATUS`` goes in with the first cycle after each
       release.
     - Drains and ``TX_ABORTS`` of the port add up to the frames it had queued, the read
       answers OKAY, the buffer registers after each reset, the copies to the other port
       delivered
   * - ``commit_core_reset``
     - Ports 1 and 4 refusing multicast frames and other ports busy with 1,500-octet
       frames when the core is reset, with a read of ``ID`` in the first cycle after the
       release
     - The read answers with the identifier, the buffer registers idle after
       ``INIT_DONE``, ``GATE_DEFAULT`` and ``MM_CTL`` at their reset values, no loss after
       a new set-up
   * - ``commit_fit_sweep``
     - Ports 1 and 3 with every class express and ports 2 and 4 with classes 0 to 6
       preemptable run one list, in which each class opens alone for 300 ns (classes 0
       to 2) or 1,200 ns (3 to 6) and then every class opens for 6 us. Each class has
       one frame waiting at its gate, one octet longer in every cycle, from 112 to 159 and
       from 1,225 to 1,288 stored octets over the two pairs of ports.
     - The pins check, each frame started in its own window or in the open entry of its
       cycle, each side of every fit limit reached, and every frame that has at least
       75 ns to spare when its gate opens started in its window

The 75 ns of the sweep are 27 core cycles, the 24 of the start-to-next-frame loop
(``doc/sched.rst``) that bound a pick and its fetch on an idle stream, and the three
that the scheduler adds to ``E``. Spare time here is the window less ``TX_LEAD_NS``,
9 ns and ``F(L)``, which is what the start check would see at the edge on which the
gate opens.

These are the figures of the runs at the default size on seed 1 (``make test-top``, the run
named by each test). Every run passed and took 54 to 92 s of processor time.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``commit_multicast``
     - 24 copies (163 cells) held through five rounds of refusals with every buffer
       register equal to the model, then every copy delivered once
   * - ``commit_all_ports``
     - 72 frames (255 cells) held on six ports before and after the common refusal, 96
       frames checked at the pins without a failure
   * - ``commit_link_down``
     - 6 frames queued on each of ports 4 and 5, 6 drains counted on each, no
       ``TX_ABORTS``
   * - ``commit_domain_resets``
     - 3 frames queued at each of the four resets and 3 drained each time, no
       ``TX_ABORTS``, every read OKAY
   * - ``commit_core_reset``
     - ``ID`` read in the first cycle after the release, buffer registers idle after
       ``INIT_DONE``
   * - ``commit_fit_sweep``
     - The longest frame started in its window had 38 ns to spare at the opening on the
       express ports and 41 ns on the preemptable ports, for both window lengths, and the
       next octet was deferred each time. 224 frames checked at the pins without a
       failure.

Refusals under load
-------------------

The load tests (``dv/tb/top/kt_load_tests.cpp``) bring refusals about through the start
check alone, with every port loaded, and read ``TX_REFUSE`` of every port and stream
before and after. A start-check model (``dv/model/sched/kt_refusal_model.h``) says from the
rules of ``doc/sched.rst`` which streams can refuse a frame over a span of a run. While no
list runs, nothing can fail the start check. With a list, a class can be refused only if
its gate closes, or for a preemptable class HOLD rises, within reach of a start, or if an
entry shorter than 225 ns or a frame longer than the 1,789 ns horizon allows makes the
close time unsure. The pick hands over a shaped frame only once its credit allows the
start, so a shaper never causes a refusal. A preemptable stream that holds a picked frame
under the ``HOLD`` bit of ``MM_CTL``, has the frame's gate closed and then HOLD cleared
refuses it exactly once. Where the model finds no other cause, the count must equal the
frames refused on purpose, zero in most runs. Elsewhere it is open, and ``TX_REFUSE[p][0]`` must still be the sum of
the two streams. Every test also ends with no frame lost by the scoreboard and every
``DROP`` reason, truncation among them, unchanged.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``load_refusals``
     - Preemption active on ports 0 and 3 and off on the others. Ports 0 and 3 first hold
       a picked frame of class 2 each, close its gate through ``GATE_DEFAULT`` and clear
       HOLD. Then every port runs a 3 us
       list (1.6 us open, classes 0 to 2 closed for 400 ns, 400 ns open, a 300 ns express
       window, 300 ns open) and shapes classes 5 and 3 to 2.5 and 1.5 Gb/s. Each partner
       sends 64 frames back to back, to the other five ports in turn, every third one of
       class 7 (64 to 600 octets, express at the ingress where it stands) and the others
       of classes 0 to 6 (60 to 759 octets, and 1,200 to 1,518 in one of five).
     - Exactly one refusal on the pMAC stream of ports 0 and 3 and none elsewhere in the
       first part, the held frames kept until their gates open. Under load, the pins
       check of the gate tests on every port, every frame out once and in order, no
       refusal of class 7 and at least one refusal in 20 frames. No loss and no truncation
       over both parts.
   * - ``load_aligned_starts``
     - 200 frames of 64 octets (60 stored) to each port from the port before it, class 7
       to the even ports and preemptable class 2 to the odd ones. The transmit clocks of
       all ports are stretched so that they pause together for 1.5 us while the first
       frames fill every transmit FIFO, and then run in phase. Each port's transmit
       stream then starts every frame in the same core cycle as the others, and the
       backlog keeps every egress busy until the last frame.
     - Every port's starts 84 octets (67.2 ns) apart on the pins, each round of starts at
       the same instant on all six ports, no refusal, no loss
   * - ``load_shaped_backlog``
     - Port 0 (both classes express) and port 2 (both preemptable) each take a shaped
       class 4 of 400-octet frames (4 Gb/s, ``HI_CREDIT`` 4,934 bits) and a best-effort
       class 1 of 1,000-octet frames, both backlogged. The shaped class gains credit
       behind each best-effort frame, so its next frame would be picked while its own
       frame still has octets to send.
     - No refusal on any stream, the shaped class at no more than its rate and
       interleaved with best effort, no loss

A port starts at most one frame per core cycle, because its transmit MAC Merge takes one
mPacket at a time, so six starts in one cycle is the most the ports can bring about. The
CPU stream was not aligned with them.

These are the figures of the runs at the default size on seed 1 (``make test-top``, the
run named by each test), with the scheduler's settled-credit pick. Every run passed. Outside
CI, all three also passed on seeds 2 and 3, and at eight ports on seed 1 (the harness of
the 8-port build run by hand), with 200 rounds of eight aligned starts and 39 refusals for
512 frames.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Processor time
   * - ``load_refusals``
     - The held frames refused once each. Under load, 384 frames of 197,835 octets
       offered over 28.7 us and out after 48.4 us, 33 refusals (2 to 10 per port, all of
       preemptable frames), none lost or truncated, 384
       frames checked at the pins without a failure
     - 30 s
   * - ``load_aligned_starts``
     - 200 rounds of six starts, every round together on the pins and every start
       67.2 ns after the one before, no refusal, none lost
     - 18 s
   * - ``load_shaped_backlog``
     - 30 shaped frames per port at 4.00 Gb/s with 32 changes of class, no refusal, none
       lost. Before the settled-credit pick the same run refused 14 of the 30 shaped
       frames on each port.
     - 22 s

Streams
-------

The stream path of release 3 has its own reference model (``dv/model/streams``), which the
switch model asks at every frame end, and its own tests (``dv/tb/top/kt_stream_tests.cpp``).
Both are described in ``doc/tb_streams.rst``. ``make test-stream_model`` checks the model
without RTL.

Builds and what CI runs
-----------------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Builds
     - Runs
     - In CI
   * - ``test-top``
     - 6 ports and 16,384 cells in the coverage build (``dv/coverage/coverage.mk``), and
       in the simulator 2 ports and 4,096 cells, 2 ports, 4,096 cells and 64 streams, and 8
       ports and 16,384 cells
     - Every test above at the default size on seed 1, ``smoke`` on seeds 2 to 6 (other
       random start states), ``smoke`` at the two other sizes, ``runt_burst`` at 8 ports,
       and ``stream_table``, ``stream_rv3_5`` and ``stream_sdu`` at 64 streams
     - Yes
   * - ``test-top-sizes``
     - 8 ports and 4,096 cells
     - ``smoke``
     - No
   * - ``test-top-full``
     - 6 ports and 16,384 cells, in the simulator
     - ``line_rate`` and ``line_rate_preempt`` over every size from 64 to 1,522 octets,
       one frame of each size per port (``line_rate_full``, ``line_rate_preempt_full``),
       and ``gate_target``, ``gate_target_nopreempt`` and ``gate_target_nopreempt_af3``
       over 100 schedule cycles
     - No, it simulates a millisecond of traffic per port and takes about an hour of
       processor time

Each run is its own process and writes a log and its pcap files under
``build/top``. It prints ``PASS:`` or ``FAIL:`` with the build and test name, and the make
target fails when any test fails or the decoder finds a bad FCS. A run of the default size
in CI is made once, in the coverage build, with every assertion and the cover modules on.
The same run gives the verdict of ``test-top`` and, when it passes, its line, branch and
cover counts to ``make coverage``, so no run is made twice. ``TOP_SIM=plain`` makes these
runs in the simulator build of that size instead, which compiles in about an eighth of the
time, and the mutant rows use it. The simulator builds are compiled at ``-O1``, which
halves the build time of the full switch against ``-O2`` without slowing the run. The
full sweep regenerates its pcap file with the generator, so it needs scapy.

CI processor time
-----------------

CI gets 120 minutes, and the machine that runs it can have two cores, so we budget CI by
processor time. Each make recipe was timed by a shell wrapper (``SHELL`` given to make),
which logs the processor time of the recipe and its children.

The following keep the processor time down without dropping a test, proof, mutant row,
coverage figure or cover point:

* Each top-level run of the default size is made once, in the coverage build, which gives
  the verdict with every assertion on and the counts (``TOP_SIM``, above).
* The assertions of three checkers of the buffer manager reach tables of all 16,384 cells
  or descriptors. Their lookups are kept as variables of their own in the coverage builds
  (``dv/coverage/kt_cov.vlt``), so each evaluation samples one bit instead of copying the
  tables (112 KiB) into their sampled values.
* The coverage builds compile their per-cycle code at ``-O2``, which runs the top-level
  tests a quarter faster for no more compile time. The time unit and scheduler benches
  stay at ``-O2`` because at ``-O0`` their runs grew by more than their builds saved.
* The FIFO reset proof uses the bounded AIG engine, which reaches its depth of 54 where
  the SMT engine had not after 10 CPU-minutes. The other two long proofs (FIFO start and
  CPU bursts) use the AIG engine as well, which was faster than the SMT engines for both.
* Every C++ compile runs under ccache where it is installed, and ``.ci/run`` installs it.
  The cache is ``build/ccache`` and its base is the tree's root, so it needs no HOME, and a
  mutant's copy of the tree hashes as the tree itself. The coverage builds compile the
  simulator's library once instead of once each (about 18 s of processor time per build),
  and a mutant's copy reuses the harness objects of the tree or of an earlier copy.
* The coverage builds split their generated C++ into files of up to 50,000 statements.
  Every file loads the build's precompiled header of 80 to 100 MB, at about 0.4 s of
  processor time per file.
* Under a parallel make, the Verilator builds take their compile jobs from make's job
  server and the simulator's builds take one job each. A mutant row's builds take the one
  slot that the row holds.

The builds were timed one at a time on commit ee0768e, each with ``/usr/bin/time -v`` (user
and system time of the whole process tree) under ``nice`` on the team's 8-core machine,
while other builds kept its load average between 11 and 16. The load inflates every
figure.

.. list-table:: Builds on commit ee0768e, CPU-minutes on the loaded machine
   :header-rows: 1

   * - Build
     - CPU-minutes
   * - Coverage build of the top-level harness
     - 5.72
   * - Coverage builds of the time unit and scheduler benches
     - 3.90
   * - Coverage builds of the ``kt_rx_mm``, ``kt_tx_mm``, ``kt_fdb``, ``kt_time_local``,
       stream table, stream end and ``kt_frer`` benches
     - 3.76
   * - Coverage builds of the buffer manager, classifier and gate list benches
     - 9.13
   * - Simulator builds of the top-level harness at 2 ports, 8 ports and with 16-entry gate
       lists
     - 1.96
   * - Simulator build of the default top-level harness in a mutant's copy, after another
       copy
     - 0.09

``.ci/run`` was run twice on commit 81bb639, each in a clean clone with an empty HOME and
timed by ``/usr/bin/time -v`` over the whole script. Both passed 128 checks, failed none
and reported one known failure.

.. list-table:: ``.ci/run`` on commit 81bb639
   :header-rows: 1

   * - Cores
     - Wall-clock time (min)
     - User and system time (s)
     - CPU-minutes
   * - 8, the machine otherwise idle
     - 16.0
     - 6,828 and 274
     - 118.4
   * - 2 (``taskset -c 0,1``), the other six cores idle for most of the run
     - 60.7
     - 6,844 and 255
     - 118.3

Results
-------

These are the figures of the last run at the default size (6 ports, 16,384 cells) on
seed 1. Every test also passed on seeds 2, 4, 5 and 7, outside CI, with a worst express
latency of 323 ns.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``line_rate``, stride
     - 378 frames at line rate on six ports, 0 drops, every MAC counter equal to the model
   * - ``line_rate_preempt``, stride
     - 378 frames with 60 express, 49 frames cut, 0 drops, every counter equal to the
       model
   * - ``line_rate_full``
     - 8,784 frames over 964 us, 0 drops
   * - ``line_rate_preempt_full``
     - 8,784 frames with 1,458 express, 558 frames cut, 0 drops
   * - ``latency``
     - 72 express frames within the 600 ns target. The worst and the mean are given with
       the fit checks (``doc/sched.rst``).
   * - ``reassembly``
     - 7 octet faults and 8 dropped mPackets, 6 reassemblies discarded, 9 SMD errors,
       1 FCS error, 1 runt and 1 code error, every port counter equal to the model
   * - ``forwarding``
     - 6 frames of 1,312 octets to the CPU, 3 frames of 460 octets from it and 2
       injection errors, each counter equal to the model
   * - ``preempt_edges``
     - 15 frames cut at port 1, 67 express frames at the minimum fragment, 35 HOLD rises
       counted
   * - ``admission``
     - 45 frames delivered, 45 missing, 45 counted as admission drops
   * - ``bad_repeater``
     - Verification failed, preemption never active, no SMD-S or SMD-C on port 1
   * - ``resets``, ``mode_changes``, ``registers``, ``link_fault``
     - Pass. Six learned entries aged out with a short tick in ``forwarding``.
   * - ``smoke``
     - Pass at 2 ports with 4,096 cells, 6 ports with 16,384, 8 ports with 16,384 and 8
       ports with 4,096, and on start-state seeds 1 to 16 at the default size
   * - ``reset_bursts``
     - 96 resets, 96 reads (every one OKAY) and 216 frames offered at a release. Port 2
       counted 192 good frames against 198 in the shadow receiver (40 uncertain) and 6
       aborts against 24. 1,128 frames received, 1,056 delivered, 51 drops counted (12
       receive errors, 19 decision, 20 drain), 21 ``TX_ABORTS``, 13 frames cut on the
       wire. Seeds 2 to 7 pass as well.
   * - ``core_reset_bursts``
     - 8 resets, 8 reads answered with the identifier, no mPacket after the burst. Seeds
       2 and 3 pass as well.
   * - ``rx_clock_loss``
     - Status 0x000134F9 450 ns after the stop and 0x00001058 at 1.3 us, the link back
       within the 1 us polling step, 4 decision drops as in the model, every counter equal
   * - ``rx_clock_core_reset``
     - Port 1 status 0x00001050 with its clock stopped, 0x00001058 on port 0, ``RX_READY``
       set within 5 us of the clock's return
   * - ``short_gaps``
     - 66 frames, 16 gaps under 5 octets before a lane-4 start and 16 before a lane-0
       start, 8 frames lost as code errors on both sides
   * - ``cpu_stream``
     - 6 stalls inside a frame, 21 frames refused at the CPU queue and 21 missing, no
       abort beat
   * - ``thresholds``
     - 12 admission drops (11 certain in the model), 7 reserve drops (7 certain), one
       frame in the model's margin lost, ``PORT_CELLS`` 40, 92 and 144 within the model's
       bounds
   * - ``traps``
     - 27 frames trapped to the CPU, 19 dropped by a trap, every ``DECISIONS`` counter
       equal to the model
   * - ``corners``
     - Cuts in both lanes at every addFragSize on both sides, 20 HOLD rises (3 cut a
       frame, 4 met a final fragment), ``MM_HOLD`` 20, 8 mPackets dropped as final
       fragment and next start
   * - ``verification``, ``port_registers``, ``host_registers``
     - Pass. After a core reset the waiting read was answered in the 6th core cycle.

Cover points
------------

Each cover point below is a check of the test that names it, so a run that misses it
fails.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Frames cut at the egress with preemption active
     - ``line_rate_preempt``, ``latency``
   * - An express frame on the exact octet at which the open fragment reaches its minimum
     - ``preempt_edges``, and at each addFragSize in ``corners``
   * - Every rise of HOLD counted in ``MM_HOLD``
     - ``preempt_edges``
   * - Each fault kind of the fault link applied, and a reassembly discarded
     - ``reassembly``
   * - An express frame counted as an FCS error, a runt and a code error
     - ``reassembly``
   * - A runt and an oversize frame from the CPU counted in ``CPU_TX_ERRORS``
     - ``forwarding``
   * - Verification succeeded against every partner, and failed through the repeater
     - every preemption test, ``bad_repeater``
   * - LLDP and PTP frames at the CPU with their reasons, and a static entry with the CPU
     - ``forwarding``
   * - A queue's marking changed while it held frames, and the class leaving express after it
     - ``mode_changes``
   * - A reset of each domain in mid-traffic, with an access in its first cycle after
     - ``resets``
   * - Receive and transmit resets in bursts, each before the FIFO handshake of the one
       before has finished, with a read and a frame in the first cycle after each
     - ``reset_bursts``
   * - Core resets in bursts, with a read in the first cycle after each
     - ``core_reset_bursts``
   * - The receive clock lost in mid-frame with a pMAC frame open, and its return
     - ``rx_clock_loss``
   * - A core reset while a receive clock is stopped
     - ``rx_clock_core_reset``
   * - A /T/ dropped before a lane-0 start after a lane-4 start, and gaps under 5 octets
       before a lane-4 start received whole
     - ``short_gaps``
   * - The CPU stalled inside a frame, and the CPU queue refusing frames
     - ``cpu_stream``
   * - A refusal by a class threshold, a port threshold, the reserve and a zero threshold
     - ``thresholds``
   * - Each trap action at the top, with both drop codes and the reset value
     - ``traps``
   * - A cut with the pMAC frame's /S/ in lane 0 and in lane 4 at each addFragSize, at the
       egress and the ingress
     - ``corners``
   * - HOLD rising during a final fragment that then finishes, and HOLD cutting a frame
     - ``corners``
   * - A final fragment lost with the next start at four frame counts
     - ``corners``, ``reassembly``
   * - Verification failed at the attempt limit, restarted by a configuration change and
       by link down, and disabled
     - ``verification``
   * - Every port counter but ``TX_UNDERRUNS``, ``TX_ABORTS`` and ``RX_ABORTS`` moved by a
       frame and compared
     - ``port_registers`` (``RX_ABORTS`` in ``rx_clock_loss``)

Not measured yet: a continuation after each of the four fragment counts, and an express
frame on the exact octet at which the switch's own transmit fragment reaches its minimum
(the receive side of that case is in ``preempt_edges``).

Power
-----

``make power`` measures the power target: flop toggles per core cycle at light load, at
most 15 % of those at full load. The loads, windows and figures are in ``doc/power.rst``.
The simulator of the test flow counts no toggles, so the target builds the default
switch with Verilator itself and ``--coverage-toggle``, as the coverage builds do for
lines. The build defines ``KT_ASAP7_MACROS``, so every array over 4,096 bits is a RAM
macro as in synthesis, and the contents of the macro models are not counted as flops.

Verilator counts toggles per signal bit, on wires as well as flops, so the points are
filtered by a list of the design's flops. ``dv/power/kt_power_flops.py`` takes that list
from Verilator's own elaboration of the same sources and defines (``--json-only``). A
flop is a variable of a module or interface that a process with a clock edge in its
sensitivity list writes. We use the tree of the same Verilator that counts the toggles,
because its instance and generate block names are those of the coverage points. Yosys
with ``read_slang`` would be a second elaborator, and its names for generate blocks and
interface signals would have to be mapped onto Verilator's.

* The list is kept per instance, and the tests write per-instance points. A register bus
  answer is a flop in some units and a continuous assignment in others (the scheduler and
  the time unit), so one interface signal can be a flop in one instance and a wire in
  another. An interface signal is a flop where the unit connected to that instance writes
  it under a clock edge.
* The script also writes a configuration that turns toggle coverage off on every source
  line that declares no flop, which keeps the build small. A wire declared on the line of
  a flop still gets points, and the report drops them.
* The report (``dv/power/kt_power_report.py``) fails when a flop of the list has no
  point, when a line of the counts is not understood, when a run log has no window line or
  when the two windows differ in length. Flops up to 8,192 bits wide get points
  (``--coverage-max-width``).

The bound checkers are left out of this build to keep it cheap. ``test-top`` runs them on
the same kinds of traffic (``line_rate_preempt``). Each run must still pass its own
checks: no frame lost or counted as a drop, every FCS good, every port still up and
verified after the window, and no frame on an idle port of the light load.

Both loads run every port enabled, so the clock gates of a disabled port are checked by a
test of their own, ``port_gate`` and ``port_gate_preempt`` in ``test-top`` (``doc/power.rst``,
Clock gates).

The target prints ``RESULT PASS power`` when the light load is at most 15 % of the full
load. A miss prints ``RESULT FAIL power`` and fails, unless ``POWER_KNOWN_FAIL`` in
``dv/power/power.mk`` names ``power``, as it must while a miss is listed in the README's
known issues. Then it prints ``RESULT KNOWN-FAIL power`` and passes. The list is empty.
A failed run, build or report always fails. ``power`` is a prerequisite of ``test``, so CI
runs it, and its build starts with the other long jobs.

The cost was measured on the 8-core machine of the team, shared with other jobs, with
four compile jobs and the two runs side by side (``make -j2 JOBS=4 power``).

.. list-table::
   :header-rows: 1

   * - Measurement
     - Load average
     - Processor time
     - Wall-clock time
   * - ``make power`` from an empty build folder, one call
     - 17 to 29
     - 595 s (575 s user)
     - 7.5 minutes
   * - The same steps as two calls, the build and then the runs with the report
     - about 33
     - 682 s
     - 15.2 minutes

The target takes about 10 processor-minutes, over the 8 that we aimed at, and most of it
is the build. Each run simulates about 140 us, of which the warm-up and the window are
49 us and the rest is the bring-up, the learning and the drain. A run takes 35 to 45 s of
processor time and the report 16 s.

The per-cycle code of the build is compiled at ``-O1``, because with all code at ``-O0``
the build took 3.4 processor-minutes less but the two runs took 370 s instead of 80 s.

Known failures
--------------

A test that fails on the design is listed in ``TOP_KNOWN_FAIL`` in
``dv/tb/top/test.mk``. It still runs and prints ``RESULT KNOWN-FAIL`` without failing the
target. The list is empty. In the coverage build of ``make test-top``, ``gate_zero_list``
took 10 s of processor time, and ``underrun_gate_default`` and ``underrun_gate_lists`` 11
and 23 s, each measured on an earlier design on which it still failed.

``reset_bursts`` (seeds 1 to 7) and ``core_reset_bursts`` (seeds 1 to 3) may not reach the
reset handshake case of the clock-crossing FIFO in which the write side pushes a word
within a few far-clock edges of a second reset of the read side. At the ports the transmit
FIFO's writer pushes only once the port is up again, and after a core reset the receive
front end is parked because every port is disabled.

What the harness does not check yet:

* The CPU stream's abort beat cannot be provoked through the ports. The buffer manager
  aborts a stream only when its port goes down, and the CPU stream never does. The sink
  recognizes the beat, and ``cpu_stream`` checks that it never comes while the CPU stalls
  inside frames, so ``CPU_RX_ABORTS`` is only checked at zero.
* ``TX_UNDERRUNS`` is only checked at zero, and no test makes it count. An underrun needs
  the buffer manager to deliver a cell of a started frame late, and the read arbiter bounds
  that wait (``doc/bm_egress.rst``, Latency). The underrun tests drive the case that needs
  the bound at six ports, a started multicast pMAC frame whose reads meet the express
  fetches of other ports.
* ``TX_ABORTS`` is only bounded, in ``reset_bursts``.
* The latency figure is taken at word resolution on the receive side plus the lane of
  /S/, so it is exact to one octet time.
