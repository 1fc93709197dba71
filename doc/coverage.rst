Code coverage
=============

We measure line and branch coverage of the RTL with Verilator, on the tests that the unit
and top-level testbenches already run, and count the cover points of the test plan in the
same runs. The target is 90 % of lines and 90 % of branches in every unit and over the
whole design, and at least one hit of every cover point. Every exclusion carries its
reason.

``make coverage`` builds a coverage variant of each testbench under ``build/cov``, runs its
tests, merges the counts with ``verilator_coverage`` and prints one row per unit, a row for
the whole design, the lines and branches missed in every unit under the target, and every
cover point with its count. The report is also written to ``build/cov/report.rst``, and
the merged counts to ``build/cov/merged.dat``. The target prints ``RESULT PASS coverage``
or ``RESULT FAIL coverage`` and fails when a unit or the design is under the target, a
cover point was never hit, a run failed or an exclusion matches no point. ``make
coverage-annotate`` writes the sources with every missed point marked to
``build/cov/annotated``, and ``make coverage-report`` repeats the report from the counts
already collected.

Builds and tests
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Testbench and size
     - Tests run
   * - ``coverage-top``
     - top-level harness, 6 ports, 16,384 cells
     - every run of ``test-top`` at that size (``TOP_TESTS``, the gate target with the
       schedule cycles that CI gives it), and ``smoke`` from five more random start
       states. These are the runs of ``test-top`` themselves, made once in this build
   * - ``coverage-rx_mm``
     - receive MAC Merge
     - every test the harness lists
   * - ``coverage-tx_mm``
     - transmit MAC Merge
     - every test the harness lists
   * - ``coverage-fdb``
     - forwarding database, 6 ports
     - every test the harness lists
   * - ``coverage-classifier``
     - classifier with the forwarding database, 6 ports
     - every test of ``test-classifier`` at that size
   * - ``coverage-bm``
     - buffer manager with the egress scheduler, 6 ports, 4,096 cells
     - the tests of that build in ``test-bm``, without the test that must stop on an
       assertion
   * - ``coverage-sched``
     - egress scheduler with its gate lists, fit checks and shapers, 2 ports
     - every test the testbench lists
   * - ``coverage-sched_gcl``
     - the gate list of one port with the schedule clock, 256 entries
     - every test the testbench lists, seed 1
   * - ``coverage-stream_table``
     - stream table with its write engine, 64 streams
     - every test of ``test-stream_table``, seed 1
   * - ``coverage-stream_end``
     - stream end pipeline with the meter and the records, 64 streams
     - every test of ``test-stream_end``, seed 1
   * - ``coverage-frer``
     - ``kt_frer`` with its recovery and generation
     - every test of ``test-frer``, seed 1

The three stream benches are built at one size each, 64 streams being the size at which
the table fills soonest. Their random tests run with seed 1 only, because with that seed
alone every line, branch and cover point of their files is hit. The stream table and the
end pipeline are files of ``rtl/classifier``, so they count towards ``kt_classifier``.

The buffer manager is measured at two sizes, 4,096 cells in its own testbench and 16,384
cells in the top-level harness, and its figure merges both. Only the default size of the
top level is built, because every top-level test but ``smoke`` needs six ports. The
default build's own tests keep running under ``make test`` with the simulator of the test
flow.

Method
------

The simulator of the test flow counts no coverage, so the coverage builds call Verilator
itself (``$(VERILATOR)``) with the file lists, checkers and flags of each test build, plus
``--coverage-line`` and ``--coverage-user``. Toggle coverage is off. The checkers stay in,
so every run is checked as in the test flow. Only files under ``rtl/`` count, and the
checkers (``*_chk.sv``) and the cover modules are left out of the figures. Testbench
files are not instrumented at all (``dv/coverage/kt_cov.vlt``).

Verilator gives two kinds of points:

* line points, one per block of statements, carrying the source lines of the block,
* branch points, one per side of every ``if`` and ``?:``.

It also gives a line point to every arm of an ``if`` chain and every ``case`` item. We
count these arms as branches as well, because each is one outcome of a decision. A
source line is covered when a point that holds it was hit, and a point is hit when any
instance hit it, so the figures are per source line and not per instance. The row
``design`` adds up the units. ``kt_switch`` holds only instances and continuous
assignments, which carry no point, so its row reads "no points" and does not count
against the target.

A run adds its counts only when it passes. The counts of a failing run are set aside in
``build/cov/failed`` and the run is listed under the table, which fails the target. A
test that its bench lists as a known failure (``RX_MM_KNOWN_FAIL``, ``TX_MM_KNOWN_FAIL``)
is set aside in the same way but listed as a known failure, so it does not fail the
target on its own.

The C++ harnesses create their own simulation context and never write its counts. We
bind a small module (``kt_cov_dump``) into the harness top in the coverage builds only.
Its ``final`` block calls a DPI function that writes the counts to the file named by
``KT_COV_FILE``. The SystemVerilog testbenches write theirs from the generated ``main``,
named with ``+verilator+coverage+file+``.

Build time
----------

A coverage build of the full switch registers about 35,000 points in generated functions
that run once. The earlier flow meant to compile those at ``-O0`` with ``OPT_SLOW``, but
the ``-CFLAGS "-O2"`` of the common Verilator flags lands after ``OPT_SLOW`` on the
compiler's command line, so everything was still compiled at ``-O2`` and the build did not
finish. The coverage builds now drop that flag, so ``OPT_FAST=-O1`` and ``OPT_SLOW=-O0``
take effect. They also split generated functions at 1,000 statements and files at 50,000
(``--output-split-cfuncs``, ``--output-split``) and turn off Verilator's grouping of files
(``--output-groups 0``), so the pieces compile in parallel. Files are not made smaller than
that, because every file loads the build's precompiled header of 80 to 100 MB, at about
0.4 s of processor time each. Where ccache is installed, builds that compile the
simulator's library with the same flags compile it once between them
(``doc/verification.rst``, CI processor time). None of this changes what is counted.

The buffer manager testbench runs its tests from one ``initial`` block, which Verilator
turns into a single coroutine of about 118,000 lines that cannot be split. At ``-O1`` that
file alone compiled for over 20 minutes without finishing, so this one build compiles all
of its code at ``-O0``.

The figures below come from one ``make -j2 BUILD=build/coverage JOBS=3 coverage`` from an
empty build folder, on the 8-core machine of the team while other jobs kept its load
average between 17 and 26. Two builds ran at a time, each compiling with three jobs, and
every figure is wall-clock time. The builds then split files at 5,000 statements, and
no cache was shared, so the processor time of the builds is now lower
(``doc/verification.rst``, CI processor time).

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build
     - Runs
     - Run time, sum
     - Longest run
   * - top level, 6 ports, 16,384 cells
     - 412 s
     - 29
     - 839 s
     - 69 s (``corners``)
   * - receive MAC Merge
     - 109 s
     - 56
     - 26 s
     - 11 s
   * - transmit MAC Merge
     - 105 s
     - 51
     - 71 s
     - 6 s
   * - forwarding database
     - 67 s
     - 18
     - 4 s
     - 1 s
   * - classifier
     - 223 s
     - 13
     - 19 s
     - 8 s
   * - buffer manager, 4,096 cells
     - 301 s
     - 9
     - 82 s
     - 23 s

The stream benches came later and were measured on their own, with
``make -j2 JOBS=1 coverage-stream_table coverage-stream_end coverage-frer`` from an empty
build folder while the load average stood near 10. Their runs last a second or less at
``-O2``, so these three builds compile all of their code at ``-O0``
(``COV_UNIT_FLAGS``). That took 272 s of processor time for the three builds and all their
runs, against 508 s for the same builds with the flags of the other benches.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build
     - Runs
     - Run time, sum
     - Longest run
   * - stream table, 64 streams
     - 98 s
     - 8
     - 2 s
     - 1 s
   * - stream end pipeline, 64 streams
     - 131 s
     - 14
     - 3 s
     - 1 s
   * - ``kt_frer``
     - 63 s
     - 21
     - 98 s
     - 29 s (``line_rate``)

We did not time the builds of the buffer manager and the scheduler without their new cover
modules, which add four properties to builds of several thousand points.

The whole target took 19 minutes 12 seconds and 1,511 s of processor time (1,406 s user,
105 s system). An earlier top-level build with the same flags, with three jobs and mostly
alone among our builds, took 225 s. Before the fix, one of its generated files had been
compiling for more than 15 minutes without finishing.

CI
--

CI can run the target with the others:

``make -k -j"$(nproc)" lint test elab formal mutants coverage``

It prints one ``RESULT`` line, which the CI script counts with the rest. We did not run
this line on an idle machine. The three stream suites add about 4.5 minutes of processor
time to it (272 s, measured above), and mutant rows 45 to 52 about 3.5 minutes to
``mutants``. From the figures above, coverage needs about 25 minutes of
processor time, and its longest chain is the top-level build followed by its longest run
(together under 8 minutes on the loaded machine). On eight idle cores next to the 11
minutes of the other five targets, we expect the whole line to take 15 to 20 minutes,
inside the budget of half an hour.

Cover points
------------

The cover points of the test plan are ``cover property`` statements in modules of our own
under ``dv/coverage``, bound into the RTL in the coverage builds only. Each module reads
the unit's own signals through its bind port list. Every property is a plain boolean or a
two-cycle sequence (``##1``), which Verilator counts with ``--coverage-user``. The report
reads the counts from the merged coverage data (page ``v_user``), sums every instance and
bench, and fails on a point at zero.

.. list-table::
   :header-rows: 1

   * - Module, bound to
     - Points
   * - ``kt_cover_rx_mm``, every ``kt_rx_mm``
     - corner cases at the receiver, every SMD kind and frame count, every fragment count,
       every reassembly discard reason, every receive error kind
   * - ``kt_cover_tx_mm``, every ``kt_tx_mm``
     - corner cases at the transmitter, cuts by lane of /S/ and ``addFragSize``
   * - ``kt_cover_bm``, ``kt_bm``
     - every drop reason
   * - ``kt_cover_port_ctl``, every ``kt_port_ctl_verify``
     - every verification state and transition
   * - ``kt_cover_switch``, ``kt_switch``
     - each reset alone with a frame in flight
   * - ``kt_cover_stream_table``, ``kt_classifier_stream_table``
     - an insert into the CAM, FULL, REPLACED, a lookup racing a write of its key
   * - ``kt_cover_stream_end``, ``kt_classifier_stream_meter``
     - every forward taken at E2, E5 and E6, every verdict reason of the pipeline, a host
       operation between two frames of its stream, two frames of one stream in consecutive
       cycles
   * - ``kt_cover_frer``, ``kt_frer``
     - every recovery outcome, every source of the state and counters at S1 and S2, a sweep
       slot right behind a frame slot of its function, every R-TAG edit
   * - ``kt_cover_bm_writer``, every ``kt_bm_writer``
     - a drop verdict that frees a frame, a verdict taken for a refused flagged frame, a
       pending frame that waits for its verdict
   * - ``kt_cover_sched_gcl``, every ``kt_egress_sched_gcl``
     - a switchover of the stream gate list

The receive and transmit modules are also bound in their unit testbenches, and the buffer
manager module in its own, so a point counts when any bench hits it. The corner cases are
taken from the requirements and read as follows.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition watched
   * - ``rx_express_at_fragment_minimum``
     - SMD-E starts while the reassembly is open and its last mPacket ended after exactly
       64 octets (decode stage of ``kt_rx_mm``)
   * - ``tx_express_at_fragment_minimum``
     - an express frame becomes ready while the word holding the cut minimum is the next
       word of a preemptable mPacket (``kt_tx_mm_ctl``: ``emac_ready`` rises with
       ``word_q == cut_low_word_q``)
   * - ``tx_hold_in_final_fragment``
     - a continuation ends with its FCS after HOLD was asserted during it
   * - ``rx_final_and_start_lost``
     - with the reassembly open, an SMD-C of the next frame count or an SMD-S two frame
       counts on arrives, so the open frame is discarded
   * - ``tx_edge_frame_offered_not_cut``
     - a preemptable frame of 123 to 130 octets with its FCS, sent with preemption active
       while an express frame waited, ends without a cut
   * - ``tx_cut_lane{0,4}_size{0..3}``
     - a cut of an mPacket whose /S/ was in lane 0 or 4, for each ``addFragSize``
   * - ``reset_core_in_frame``, ``reset_rx_in_frame``, ``reset_tx_in_frame``
     - the core reset, one receive reset or one transmit reset asserted while every other
       reset is released and frame octets were on the receive or transmit pins of the port
       (of any port for the core) in the core cycle before

The discard reasons of ``kt_rx_mm`` are an SMD-S during a reassembly, an SMD-C with the
wrong frame count, an SMD-C with the wrong or an invalid fragment count, the input stopped
(reset, ``rx_enable`` low or clock lost), an mPacket end with neither a good MCRC nor a
good FCS, a fragment under the minimum with a good MCRC, a code error, an abort and an
oversize frame. The receive errors are the frame end statuses FCS, assembly, code, runt,
oversize and abort, and the SMD error event. The drop reasons of ``kt_bm`` are receive
error, reserve, pending queue full, truncation, admission, decision and drain.

The points of the release-3 logic are bound in the unit builds only: the stream table,
end pipeline and ``kt_frer`` modules in their own benches, the writer module in the buffer
manager bench and the gate list module in the scheduler bench. They read these signals.

.. list-table::
   :header-rows: 1

   * - Point
     - Condition watched
   * - ``stream_table_insert_cam``
     - the engine writes the CAM for a command whose result is INSERTED
   * - ``stream_table_lookup_races_write``
     - a way or CAM write commits while a lookup of the same key is between L1 and L4
   * - ``stream_end_e2_from_e{3..8}``
     - a frame at E2 takes its early state from the stage named (``e2_same``)
   * - ``stream_end_e5_from_e6``, ``stream_end_e5_from_e7``, ``stream_end_e6_from_e7``
     - the committed level at E5 from E6, the late state at E5 from E7, and the late state
       at E6 from E7
   * - ``stream_end_verdict_*``
     - a frame leaves E8 with PASS, NOT_KEPT, SDU, BLOCKED, RED or YELLOW
   * - ``stream_end_op_between_frames``
     - between E2 and E8 a host operation sits between two frames of its handle
   * - ``stream_end_back_to_back``
     - frames of one handle at E2 and E3
   * - ``frer_*`` outcomes
     - a frame slot at S2 passes in order, passes with take-any, is discarded as a
       duplicate or as rogue, passes out of order, passes with frames lost, or is tagless
       and passes or is discarded
   * - ``frer_state_from_*``, ``frer_counters_again``, ``frer_read_meets_write``
     - the state at S1 from the RAM, S2, S3 or the write-back register, the counters at S2
       from S3, and a RAM read in the cycle of a write of the same function
   * - ``frer_sweep_after_frame``
     - a sweep slot at S1 takes its state from a frame slot of its function at S2 that
       changed that state
   * - ``frer_edit_*``
     - a result with each of the four R-TAG edits
   * - ``bm_verdict_drop_frees_frame``
     - a drop verdict is applied to a frame slot that was not already dropped
   * - ``bm_verdict_for_refused_frame``
     - a verdict is taken for a frame whose decision was ignored because it was refused
       at its start, or is applied to a slot that was dropped while it owed its verdict
   * - ``bm_pending_waits_for_verdict``
     - a slot in the pending FIFO still owes its verdict
   * - ``sched_stream_list_switchover``
     - the stream gate list raises its switch event

The report marks a corner case that only a unit testbench hit as ``NOT AT TOP`` and fails
on it like on a point at zero. Every point, with its count and the benches that hit it, is
listed in ``build/cov/report.rst``.

Results
-------

The last ``make coverage`` was run by ``.ci/run`` in a clean clone of the release-2 tree.
All 257 runs passed and none was set aside, 27 points were excluded, and all 71 cover
points were hit, each corner case at the top level. Every unit and the whole design meet
the target of 90 % of lines and of branches.

::

  ===============  =========  ======  =========  ========  ===========  =================================
  Unit             Lines      Line %  Branches   Branch %  Target 90 %  Benches
  ===============  =========  ======  =========  ========  ===========  =================================
  kt_rx_mm         627/629    99.7    293/294    99.7      PASS         rx_mm, top
  kt_tx_mm         690/691    99.9    342/345    99.1      PASS         top, tx_mm
  kt_port_ctl      273/275    99.3    145/148    98.0      PASS         top
  kt_classifier    463/471    98.3    251/254    98.8      PASS         classifier, top
  kt_fdb           713/715    99.7    345/351    98.3      PASS         classifier, fdb, top
  kt_bm            1160/1177  98.6    627/641    97.8      PASS         bm, top
  kt_egress_sched  1182/1192  99.2    418/436    95.9      PASS         bm, sched, sched_gcl, top
  kt_host          529/547    96.7    273/292    93.5      PASS         top
  kt_time          425/433    98.2    216/216    100.0     PASS         rx_mm, time, time_local, top, tx_mm
  kt_switch        no points          no points            n/a          top
  common           82/82      100.0   41/41      100.0     PASS         every bench
  ===============  =========  ======  =========  ========  ===========  =================================
  design           6144/6212  98.9    2951/3018  97.8      PASS         every bench
  ===============  =========  ======  =========  ========  ===========  =================================

The host is the unit closest to the target and is reached by the top-level harness only.
In the release-1 run its missed points were in the CPU stream input
(``kt_host_cpu_in.sv``: the ``tkeep`` patterns of a last beat, a bad ``tkeep`` and the
discard state), the null beat that closes an aborted frame at the CPU output
(``kt_host_cpu_out.sv``), the carry into the high word of a counter, a unit answer after
the time-out (``kt_host_regs.sv``) and ``bready`` or ``rready`` held low while a response
waits (``kt_host_axil.sv``). We did not list them again for this run.

The release-3 suites have not yet had a full ``make coverage``. We ran
``coverage-stream_table``, ``coverage-stream_end``, ``coverage-frer``, ``coverage-bm``,
``coverage-sched`` and ``coverage-classifier`` and printed the report from their counts.
All 93 runs passed. ``kt_frer`` reached 343 of 343 lines and 142 of 142 branches, and the
stream table and end pipeline files every line and branch, so ``kt_classifier`` reads
1358/1382 lines (98.3 %) and 662/673 branches (98.4 %) with the classifier bench. No
exclusion was needed. All 51 cover points of the buffer manager and the release-3 modules
were hit, the rarest being ``stream_table_full`` (once) and
``sched_stream_list_switchover`` (4 times). Two runs of the buffer manager bench
(``verdict_drop``, ``verdict_early``) failed in the coverage build at first, because its
verdict source gave a verdict due in the cycle of its end event one cycle late when
Verilator ran that process before the end-event monitor. The source now runs in the
monitor's process, and both runs pass in the coverage build and in the test flow. The
coverage build of the classifier bench stopped with an internal error of Verilator 5.052 on
a struct typedef inside the ``stream_regs`` task, so that type is now declared beside the
task.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one point per line with its
reason. An excluded point leaves both the count and the total. We exclude only points
that no input can reach and points that the simulator does not count. A point that is
reachable but not reached stays in the figures. The entries name source lines, so they
were checked again against the tree of the final run, and the report prints the source
text of every point it leaves out.

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``kt_fdb_host.sv``, default of the state ``case``
     - The four states fill the two-bit encoding.
   * - ``kt_fdb_engine.sv``, default of the operation ``case``
     - Only ``OP_LOOKUP`` is left for it, and no lookup reaches this ``case``.
   * - ``kt_host_axil.sv``, default of the state ``case``
     - The state register is reset to ``ST_IDLE`` and only assigned listed states, so
       encodings 6 and 7 never occur.
   * - ``kt_tx_mm_ctl.sv``, default of the state ``case``
     - The state register is only assigned listed states, so encodings 6 and 7 never
       occur.
   * - ``kt_tx_mm_frame.sv``, the nine items of ``crc_update``
     - Verilator 5.052 leaves the items of a ``case`` that returns from a function at zero
       while the function runs, which a ten-line example shows. The CRC is checked on
       every frame by the transmit testbench.

Not run
-------

* The other sizes of the top-level harness (2 and 8 ports, 4,096 cells), of the
  classifier, of the forwarding database and of the stream table and end pipeline
  (256 and 1,024 streams). Code that only another size elaborates is not
  counted.
* The long runs outside CI: ``test-top-full``, ``test-bm-soak``, ``test-rx_mm-sweep``,
  ``test-tx_mm-sweep``, ``test-fdb-soak`` and ``test-classifier-long``.
* The RAM wrapper and package testbenches, whose RTL the other testbenches cover.
* Expression, toggle and FSM coverage.
