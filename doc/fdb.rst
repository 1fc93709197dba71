Forwarding database
===================

``kt_fdb`` holds 16,384 entries keyed by MAC address and VID. The table is four ways of
4,096 rows, each way indexed by its own hash of the key, plus a 32-entry overflow CAM. A
lookup reads the candidate row of every way and compares the whole CAM, so every key has
exactly four candidate slots in the ways and may also sit in any CAM entry. Lookups enter
a fixed pipeline at up to one per core cycle and their results leave it exactly
``FDB_LOOKUP_LATENCY`` (6) cycles later. Everything that writes the table goes through a
single write engine, which uses the cycles that lookups leave free.

Each way is a single-port RAM of 4,096 entries of 71 bits (``kt_ram_sp``), so that it maps
onto the one-port SRAM macros. Its age bits are a separate 4,096-bit array with its own
write port (``kt_ram_1r1w``). The CAM is built from registers.

Entries
-------

The key is the 60-bit value ``{VID, MAC}``, with the VID in bits 59:48. A MAC address is
written as a 48-bit number whose bits 47:40 are the first octet on the wire, so
01-80-C2-00-00-0E is ``0x0180C200000E``.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - The slot holds an entry.
   * - static
     - 1
     - Written by the host. Never changed by learning, aging or a flush.
   * - VID
     - 12
     - Part of the key.
   * - MAC
     - 48
     - Part of the key.
   * - destination
     - 9
     - Port mask, bit p for port p and bit ``NUM_PORTS`` for the CPU. A learned entry has
       exactly one port bit set. A static entry may hold any mask.

Every slot also has an age bit, kept in its own array so that setting it never rewrites the
entry. An entry is written together with its age bit set, so a new entry always starts a
full aging period.

Hash functions
--------------

The key is cut into five 12-bit chunks, chunk c being key bits 12c+11 to 12c, so chunk 4 is
the VID. The row in way w is the XOR of the five chunks, each rotated left within 12 bits
by the amount in the table. The amount is c times 1, 5, 7 or 11, modulo 12.

.. list-table::
   :header-rows: 1

   * - Way
     - Chunk 0
     - Chunk 1
     - Chunk 2
     - Chunk 3
     - Chunk 4
   * - 0
     - 0
     - 1
     - 2
     - 3
     - 4
   * - 1
     - 0
     - 5
     - 10
     - 3
     - 8
   * - 2
     - 0
     - 7
     - 2
     - 9
     - 4
   * - 3
     - 0
     - 11
     - 10
     - 9
     - 8

Some keys and their rows, in hexadecimal, for checking a model, are listed below.

.. list-table::
   :header-rows: 1

   * - MAC
     - VID
     - Way 0
     - Way 1
     - Way 2
     - Way 3
   * - 0180C200000E
     - 1
     - 3D6
     - 9FE
     - 315
     - 93D
   * - 020000000001
     - 1
     - 111
     - 001
     - 015
     - 105
   * - 001122334455
     - 100
     - 0FD
     - E95
     - E84
     - B81

Lookup
------

A lookup request is accepted in every cycle. Its result appears exactly 6 cycles later
with the request's tag.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - ``rsp_hit``
     - A valid entry with the same MAC and VID is in one of the four candidate slots or
       in the CAM.
   * - ``rsp_dest``
     - The entry's mask, or zero on a miss.
   * - ``rsp_static``
     - The entry is static.
   * - ``rsp_aged``
     - The entry is learned and its age bit is clear. Zero for static entries and misses.

Inside the pipeline the way RAMs are read in the cycle after the request, the four way
compares take the next stage, and the CAM is compared two cycles later in a stage of its
own. Every write replaces a whole entry in one cycle, so a lookup that meets a write to
its entry returns either the old entry or the new one, never a mixture. Lookups are never
delayed by learning, aging or host commands.

With no lookups and no other engine work, a learn request posted in cycle c is seen by a
lookup requested in cycle c+8 or later. Every lookup in between delays it.

Placement
---------

A key that is already in the table is always updated where it is. A new key goes to the
lowest-numbered way whose candidate slot is empty. Only when all four candidate slots hold
other keys does it go to the CAM, into the lowest-numbered free CAM entry. When the CAM is
full as well, a learn request is dropped and counted in ``TABLE_FULL``, and a host commit
ends with the result ``FULL``. A key is never held in two places.

Learning
--------

Learn requests wait in a queue of 8. A request that arrives while 8 are waiting is dropped
and counted in ``LEARN_DROPS``, even if one leaves the queue in the same cycle. A request
that the engine has taken no longer waits, although its pop reaches the queue a cycle
later. For each request the engine finds the key and acts as follows.

.. list-table::
   :header-rows: 1

   * - Key found
     - Action
     - Counter
   * - nowhere
     - Insert a learned entry for the port, age bit set.
     - ``LEARNED``
   * - static entry
     - Nothing.
     -
   * - learned entry, other port
     - Rewrite the entry with the new port (a station move), age bit set.
     - ``MOVED``
   * - learned entry, same port, age bit clear
     - Set the age bit only.
     -
   * - learned entry, same port, age bit set
     - Nothing.
     -

The classifier posts a request for an SA hit whose age bit is clear, which is how a
station that keeps sending stays in the table.

Aging
-----

The aging sweep visits one row per tick, where a tick is ``AGE_TICK`` core cycles (0 and 1
both mean every cycle). A step at row r looks at the four slots of row r and, when r is
below 32, CAM entry r. For each valid learned entry it clears the age bit if it is set,
and removes the entry if it is clear, counting it in ``AGED``. Static entries are never
touched. The row number then advances, wrapping after 4,095.

One period is 4,096 ticks. An entry that is not refreshed is removed between one and two
periods after it was last written or refreshed. Clearing ``AGE_CTRL.ENABLE`` stops the
timer and the sweep where they are. Writing ``AGE_TICK`` restarts the timer from the new
value. A tick that comes while the previous step still waits for the table is lost, so a
table kept busy by lookups ages more slowly but never faster. After reset the period is
about 300 s.

With ``AGE_TICK`` 0 or 1 a step is pending in every cycle. Learning and host commands
still get every other engine operation (see Write engine), and the sweep slows down
while they wait.

Write engine
------------

The engine holds one candidate operation. A pending aging step is taken first, unless the
operation taken last was also an aging step and a host command or learn request waits.
Host commands and learn requests alternate when both wait. The sweep therefore takes at
most every other operation while other work waits, so learning and host commands keep
moving at any ``AGE_TICK``.

A candidate enters the pipeline in a cycle with no lookup request and no waiting entry
write, reads the candidate slots of all four ways, passes the same compare stages as a
lookup, and is decided three cycles after its read. Its CAM write takes effect at the end
of the decision cycle and its age-bit writes in the cycle after.

The engine, the pipeline, the host sequencer, the learn queue and the register block are
laid out apart (``doc/layout.rst``), so no path runs through one of them from an input to
an output. The engine therefore keeps its own copy of pipeline stage 4 for its operations
and compares the CAM, which it holds, itself. It follows the writers in flight and the
table reads from the operations it started, and the decision reaches the host sequencer
a cycle after it is made. The engine's pops of the learn queue and of the host sequencer
are registered. A request is taken in the cycle before its pop arrives, so in the cycle
of a pop the engine may take the request behind it: the next row of a flush, or the
second request in the learn queue.

An entry write needs the single port of the way RAMs, which lookups and engine reads
keep busy. It waits in a queue of 8 until a cycle in which nothing entered the pipeline
the cycle before, and then writes every way it names at once. While any entry write
waits, no new operation starts, so the queue never holds more than the five operations
that can be in flight.

These rules keep every decision on current data:

- An operation that can write (learn, aging step, commit, delete, flush step) waits while
  any writing operation that read one of the same slots, meaning the same row in the same
  way, is between its read and its decision. Operations on different slots follow each
  other at one per cycle, as long as no entry write waits.
- The CAM is compared one cycle before the decision and decided against its current
  contents. A CAM entry whose key changed at the edge before the decision is treated as
  no match. Because a key is held at most once, the decision takes the CAM hit's slot
  number and contents as an OR over the matching slots rather than through a priority
  select.
- Free slots are taken from the data of the deciding operation, so two operations never
  claim one free slot, and a key is never inserted twice.
- Static entries are written only by host commits and deletes.

Host commands
-------------

The host stages a whole entry in ``ENTRY_MAC_LO``, ``ENTRY_MAC_HI``, ``ENTRY_VID`` and
``ENTRY_DEST`` and writes ``COMMAND``. The staged values are copied when the command is
accepted, so they may be changed while it runs. A command written while ``STATUS.BUSY`` is
set is ignored. The command reaches the sequencer a cycle after the write, and from that
cycle on ``STATUS`` reads as busy. ``STATUS.DONE`` clears when a command is accepted and
sets when it has finished and its writes have reached the table, so a lookup requested
after that sees the new contents. ``BUSY`` clears in the same cycle as ``DONE`` sets. The
result fields are valid while ``DONE`` is set and read as zero while a command runs.

.. list-table::
   :header-rows: 1

   * - Command
     - Code
     - Action
     - Results
   * - ``COMMIT``
     - 1
     - Write the staged entry in one RAM write, where the key is or by the placement rule.
       The age bit is set. Static or learned is taken from ``ENTRY_DEST.STATIC``. For a
       learned entry software must stage exactly one port bit.
     - ``INSERTED`` or ``REPLACED`` with the location, ``FULL``
   * - ``DELETE``
     - 2
     - Remove the entry with the staged key, static or learned.
     - ``DELETED`` with the location and the old entry, ``NOT_FOUND``
   * - ``LOOKUP``
     - 3
     - Find the staged key.
     - ``FOUND`` with the location, entry and age bit, ``NOT_FOUND``
   * - ``READ``
     - 4
     - Read way ``LOCATION`` (0 to 3) at ``ROW``, or CAM entry ``ROW`` when
       ``LOCATION`` is 4.
     - ``READ`` with the entry, valid or not, and its age bit
   * - ``FLUSH_ALL``
     - 5
     - Remove every learned entry, row by row as the aging sweep does. The step at row r
       also covers CAM entry r when r is below 32.
     - ``FLUSHED``
   * - ``FLUSH_PORT``
     - 6
     - Remove every learned entry of port ``PORT``.
     - ``FLUSHED``

Any other code, a ``READ`` with ``LOCATION`` above 4 or a CAM index above 31, and a
``FLUSH_PORT`` of a port at or above ``NUM_PORTS`` finish at once with ``BAD_COMMAND``.
A flush takes at least 4,096 engine slots. Single-entry commands take a few tens of
cycles when lookups leave the read port free.

Reset
-----

The RAMs hold random data after power-up. After reset the engine writes every row of the
four ways empty, one row per cycle, for 4,096 cycles. During the clear every lookup misses,
``STATUS.BUSY`` is set, commands are ignored, and learn requests fill the queue and are then
dropped and counted. The CAM is emptied by the reset itself.

Requests that meet
------------------

All writes come from the engine, so every race between writers is settled by the order in
which their operations are decided.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Host commit and learning of the same key
     - The operation decided second sees the first. A learn after a static commit does
       nothing, a learn after a learned commit with another port is a station move, and a
       commit after a learn replaces the learned entry.
   * - Host commit and aging of the same slot
     - A commit writes its entry with the age bit set, so an aging step decided after it
       only clears the bit. An aging step that read the slot before the commit is decided
       before the commit reads it, so aging never removes an entry the host has just
       committed. A delete or commit of an entry that aging removed first ends with
       ``NOT_FOUND`` or ``INSERTED``.
   * - Two learns of one key in consecutive cycles
     - The second waits for the first to be decided, finds the key and does nothing. There
       is one entry, and ``LEARNED`` counts one.
   * - Two new keys whose candidate slots share the only free slot
     - The key decided first takes it. The second takes its next free way or a CAM entry,
       or is counted in ``TABLE_FULL``.
   * - Flush by port under traffic
     - The flush steps through rows 0 to 4,095 and interleaves with learning. An entry of
       the flushed port that is learned, or moved to it, in a row the flush has already
       passed survives. One in a row not yet passed is removed.
   * - Lookup and any write of its entry
     - The old entry or the new one, as described under Lookup.
   * - Two host commands
     - Cannot meet, because a command is ignored while another is busy.

Throughput
----------

Lookups are served at one per cycle without stalls, and the engine gets only the cycles
they leave free. An operation that writes an entry (a new station, a move, a removal)
needs at least two free cycles, one to read and one to write. One that sets or clears age
bits only, or changes nothing, needs one. The engine starts no operation while an entry
write waits, and a free cycle in which the last waiting write is made goes unused, so
writing operations take more than two free cycles each on average.

At 6 ports of 64-octet frames at line rate, with a DA and an SA lookup per frame, lookups
take 179 M of the 360 M cycles per second, and the 181 M free cycles leave just over two
for each of the 89 M frames. When every frame brings a new station, about 92% of the
stations are learned (82 M per second). The rest are dropped at the full learn queue,
counted in ``LEARN_DROPS``, and learned from a later frame of the station. At 5 ports
every new station is learned. At 8 ports the free cycles fall to 122 M, enough for 122 M
age-bit refreshes per second, and about 46% of the new stations are learned (55 M of
119 M per second). Repeated requests for one key also wait for each other.

These rates were measured at the top level, with every port receiving 120 back-to-back
64-octet frames, each from a new station and to a static entry. At 6 ports 665 to 667 of
the 720 stations were learned over three seeds, and at 8 ports 441 and 442 of 960 over
two. With 5 of the 6 ports sending, all 600 were learned. A second frame of every
station, sent later one port at a time, was learned in every case. This run is not one of
the test targets.

Verification notes
------------------

The checker bound to ``kt_fdb`` asserts the fixed lookup latency and tag, the learn and
entry-write queue limits, that an entry write never meets a table read after the clear,
that no two writing operations in flight read the same slot, that no key is found in two
places, that learning and aging never write a static entry, that the CAM use count
matches the valid CAM entries, and that ``STATUS`` never shows ``BUSY`` with ``DONE`` or
a result before ``DONE``. It also asserts that the engine's own record of the writers in
flight and of the table reads matches the pipeline, and that the learn queue and the host
sequencer are popped only while they offer a request.
