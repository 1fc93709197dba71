# Krabi-TSN

Krabi-TSN is a six-port 10 Gb/s time-sensitive Ethernet switch IP in SystemVerilog for the
zonal gateway of a vehicle. It is a store-and-forward switch with a 1 MiB shared buffer, and
every port has an IEEE 802.3br MAC Merge sublayer, so an express frame can cut a preemptable
frame on the wire and the receiver reassembles it.

This tree holds release 2 and the first part of release 3. Release 2 is release 1.0 (the
whole switch end to end at full size) with the time unit (PTP clock, frame stamps at the
SMD, two-step FIFO, pps), gate control lists, guard-band HOLD, length-aware gating with
commit at start and credit-based shapers. Of release 3 the stream path is built and wired:
stream identification, a switch-wide stream gate list, the maximum-SDU filter, a two-rate
three-color meter, per-stream counters and the verdict that the buffer manager waits for
before it enqueues a stream frame (`doc/streams.rst`). The sequence generation and
recovery unit `kt_frer` and the transmit side's R-TAG edit are built and tested as units
but not yet connected (`doc/frer.rst`, `doc/tx_mm.rst`). Of the power work, an idle port's
fit checks are held, a disabled port's MAC Merge halves, verification and counters stop
their core clock, and every RAM is checked for selects without an access (`make power`).

```
XGMII rx -> FIFO -> kt_rx_mm -> runt filter -+-> express words --+-> kt_bm cell writers -> data RAM (4 banks)
   (local time, stamps)                      +-> pMAC words -----+        |                    |
                                                     |                    | frame end          | cell reads
                                                     v                    v                    v
                                               kt_classifier <-> kt_fdb  enqueue <- decision  readers -> kt_tx_mm -> FIFO -> XGMII tx
                                                (stream table,    end events |  ^ verdict          ^     (local time, two-step stamps,
                                                 meters, verdicts) <---------+--+                  |      R-TAG edit)
                                                     ^ stream lines                                |
                                                    gate lists, shapers -> kt_egress_sched --------+ (pick, start permit, HOLD)
AXI4-Lite -> kt_host -> register bus to every unit;  AXI4-Stream <-> kt_host <-> CPU context and stream
kt_time: PTP clock -> time bus to the scheduler and host, marks to every MAC Merge unit; two-step FIFO <- kt_tx_mm; pps
```

## Features

- Six ports by default (2 to 8), each with XGMII receive and transmit clocks of its own and a
  core clock of 360 MHz.
- MAC Merge on every port: SMD-E, SMD-S and SMD-C with frame and fragment counts modulo 4,
  MCRC, cuts once the fragment and the remainder both meet the minimum, HOLD and RELEASE,
  verify and response mPackets, and a receiver that keeps the express frame and the pMAC
  reassembly side by side and discards a reassembly on any gap.
- Clock-crossing FIFOs whose reset handshake survives resets of either side at any time,
  however short or frequent (`doc/rx_mm.rst`, `doc/fifo_reset_model.rst`).
- A runt filter on every receive context, so frames of fewer than 60 stored octets never
  reach the classifier or the buffer, however fast they come.
- Port control with the verification state machine, link state from the fault sequences,
  and the MAC Merge and MAC counters.
- Classifier with VLAN and PCP to eight traffic classes, link-local, LLDP and PTP traps.
- 1,024 streams (64 to 1,024), identified by destination or source MAC and VID in a table
  of four hashed ways of two-entry rows and a 16-entry CAM, with hitless host inserts and
  deletes. Each stream has a gate (open, closed, or a line of the stream gate list, with a
  close-on-invalid latch), an IPV, an optional destination mask, a maximum SDU with its
  block latch, a two-rate three-color meter after IEEE Std 802.1Qci with coupling, color
  awareness, drop on yellow and mark-all-red, and six 48-bit counters read atomically. The
  meter and counters are updated after the frame's end, only for frames that ended good
  (and for the meter, were stored), and the buffer manager holds a stream frame until its
  verdict (`doc/streams.rst`).
- Forwarding database of 16,384 entries in four hashed ways with a 32-entry overflow CAM,
  learning, aging and hitless host writes.
- Shared buffer of 16,384 cells of 64 octets (4,096 to 16,384) in four single-port banks,
  with per-port and per-class admission, multicast by reference count and express and
  pMAC writers of one port working at once. Each frame keeps a 64-bit meta word (its
  receive stamp, or the CPU's control beat) beside its first cell.
- Egress with eight queues per port, each marked express or preemptable, served by strict
  priority among open gates, frames that fit and shapers that allow them
  (`doc/sched.rst`).
- A gate control list per port in two banks of 256 entries (16 to 256), switched over
  exactly at a base time, with entry times kept exact in whole nanoseconds of PTP time
  and a lookahead that reads across an armed switchover. HOLD rises a guard band before
  each express window, and the smallest safe guard band is specified for every
  addFragSize. One more list of the same block drives the eight lines of the stream
  gates.
- Length-aware gating judged at the pins, at the pick and again when the frame is about to
  start. A frame leaves its queue only when it starts, so a frame that no longer fits is
  refused and stays queued, and a lower class never slips in between the frames of a
  backlogged higher class.
- Two credit-based shapers per port after IEEE 802.1Q, and shadowed settings that apply
  on a command or at a programmed PTP time.
- Built as units, not yet connected: `kt_frer` with 256 sequence generation functions and
  256 vector recovery functions after IEEE Std 802.1CB (history 1 to 32, individual and
  compound recovery, reset timeout, latent error detection, counters), in a
  read-modify-write pipeline with the forwards that the Murphi model decided
  (`doc/frer.rst`), and the transmit MAC Merge's realigner that inserts, rewrites or
  removes an R-TAG ahead of the FCS and the cut logic and pads a frame that a removal
  shortens (`doc/tx_mm.rst`).
- Time unit (`doc/time.rst`): PTP clock with a fractional-nanosecond increment, rate
  change and step at a stated cycle and atomic reads, a local time in every XGMII domain
  locked to it by a tracking loop (`doc/time_local.rst`), receive stamps at the SMD to the
  CPU in a second metadata beat, transmit stamps of frames that the CPU flags for two-step
  in a 16-entry FIFO with its interrupt, and a `pps` output.
- AXI4-Lite registers with shadow copies applied together, a register bus whose requests
  carry a tag so that a late answer is discarded and counted, a 64-bit AXI4-Stream CPU
  port and a level interrupt. Software sees the block through `include/kt_switch_regs.h`.

The ports and registers are specified in `doc/interface.rst`, the units in `doc/`, and the
design review with its cases in `doc/design_review.rst`.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Express frame port to port, every egress busy with 1,522-octet preemptable frames | 600 ns | worst 308.6 ns over 72 frames | `make test-top` (latency) |
| Line rate, six ports, uniform unicast, without and with preemption | zero loss | 0 drops, frame sizes 64 to 1,522 in a stride | `make test-top` (line_rate, line_rate_preempt) |
| Same, every frame size from 64 to 1,522 | zero loss | 0 drops over 8,784 frames, without and with preemption | `make test-top-full` (outside CI, commit f22b80d) |
| Reassembly under injected faults | no bad frame delivered, counters equal to the model | met | `make test-top` (reassembly, corners), `make test-rx_mm` |
| Verification against a repeater that drops preemptable mPackets | preemption never active | met | `make test-top` (bad_repeater) |
| Timestamps against the model | within 0.8 ns | worst 0.184 ns over 144 stamps of the scheduled workload, 0.422 ns with XGMII clocks 100 ppm off, rate changes and steps, 0.121 ns for two-step stamps | `make test-top` (time_workload, time_rx_stamps, time_two_step) |
| Gate changes and HOLD edges against the model's PTP schedule, 100 cycles of a 31.25 us list with the scheduled workload on every port | within one core cycle | every change at the first edge at which its time is reached (0 edges off) over 3,608 gate changes and 2,409 HOLD edges per run of 100 cycles, with preemption active and not, addFragSize 0 and 3. CI runs gate_target_af3 for 100 cycles and the other three for 25 (908 changes and 609 edges each) | `make test-top` (gate_target_af3; gate_target, gate_target_nopreempt, gate_target_nopreempt_af3 at 25 cycles), `make test-top-full` (those three at 100 cycles, outside CI) |
| Preemptable octets inside an express window at the pins, and frames started that do not fit their gate | none | none over 7,800 frames per run of 100 cycles and 1,950 per run of 25. Closest preemptable end before a window 92.2 ns (preemption active, guard band 224 ns) and 67.1 ns (not active) | same |
| Shaper rates, two shapers of 2 and 3 Gb/s with backlogged classes | the idle slope, within the credit limits' bound | 2.0095 and 3.0358 Gb/s | `make test-top` (shaper_rates) |
| Shaped frames at 0.8 Gb/s under a 1 Gb/s idle slope | no wait for credit beyond the model | worst 152.2 ns after the model allows the frame | `make test-top` (shaper_rv2_5) |
| Strict priority, two backlogged classes of one- and two-cell frames on one stream | no lower-class frame between two higher-class frames | none over 120 and 160 frames, express and preemptable | `make test-top` (strict_two_classes) |
| Start of a frame to the next frame's first two cells in the transmit MAC Merge | 24 core cycles | 12 cycles for 64-octet frames, 17 for 128-octet frames. With one start per port and the CPU's in one cycle, 17 cycles at six ports and 19 at eight. With every stream starting at once, 23 at six ports and 27 at eight (known issue) | `make test-bm` (start_loop, start_aligned_ports, start_aligned) |
| Frames truncated with six ports at line rate in and out and sinks refusing half the frames | none | none, 1,074 refusals for 900 frames | `make test-bm` (refuse_line_rate) |
| Frames lost to a transmit underrun, a multicast pMAC frame started behind the express fetches of other ports, gates opened by `GATE_DEFAULT` six cycles apart or by lists 1 to 40 ns apart, preemption not active | zero loss | none, `TX_UNDERRUNS` 0 on every port, in one run and 20 rounds | `make test-top` (underrun_gate_default, underrun_gate_lists) |
| Reads of started multicast pMAC frames while the express streams of every other port request a read in every cycle | no underrun | none at six and at eight ports | `make test-bm` (urgent_multicast) |
| Frames lost or truncated, six ports at line rate in with a gate list and two shapers per port, express frames among the others | zero loss | none, 33 refusals at the start check for 384 frames, none of the express class, and a held frame refused exactly once on each of two ports | `make test-top` (load_refusals) |
| 64-octet frames at line rate with the starts of all six ports aligned | zero loss, line rate out | none lost, 200 rounds of six starts, every start 67.2 ns after the one before | `make test-top` (load_aligned_starts) |
| Frames of a backlogged shaped class refused for their credit | none | none of 60 on two ports, express and preemptable | `make test-top` (load_shaped_backlog) |
| Timed apply against its PTP time | within one core cycle | every pulse at the edge at which the time is reached | `make test-host` |
| pps against the model's second boundaries | within one core cycle | every edge in the first core cycle after the boundary | `make test-top` (time_pps) |
| Local time of an XGMII domain, locked | within 0.4 ns, lock in 40 us | worst 0.332 ns, lock in at most 18.1 us after a reset, relock after a step with clocks 100 ppm off in at most 17.9 us | `make test-time_local`, `make test-top` (time_resets, time_rx_stamps) |
| Stream keys placed in the table, `NUM_STREAMS` random keys (RV3-1) | every key placed | every key placed with no `FULL` at 64, 256 and 1,024 streams, at most 3 in the CAM in the model's 2,000 draws per size; at the top 1,024 keys placed, looked up and found by their frames, and `FULL` with event 3 once rows and CAM are crowded on purpose | `make test-stream_table` (fill), `make test-top` (stream_table at 1,024 and 64 streams), `make test-stream_model` |
| Meter colors, buckets and counters against the model, color-blind and color-aware, coupling, drop on yellow, mark-all-red, frames of one stream ending in consecutive cycles | equal to the model | every color equal to the model | `make test-stream_end`, `make test-top` (stream_meter, stream_dr13, stream_counters) |
| Stream frames held for their verdict: verdict after the end event, 17 contexts ending at once; 8 ports of 64-octet stream frames with aligned ends and verdicts 54 cycles late | within 54 cycles, no refusal | 25 cycles worst; no refusal, every drop verdict frees exactly its cells | `make test-stream_end` (latency), `make test-bm` (rv3_2) |
| Express frame of a metered stream, 128 octets, every egress busy with 1,522-octet preemptable frames | 600 ns | worst 342.5 ns | `make test-top` (stream_latency) |
| R-TAG insert, rewrite and removal on the transmit side, padding below 60 octets, cuts around the inserted octets | frames equal to the model's | 81 of 81 tests pass, the 57 older ones unchanged | `make test-tx_mm` (edit_*) |
| Flop toggles per core cycle, two ports at 10% load and four idle, against every port at line rate with preemption | at most 15% | 10.76% (487.4 against 4,531.4 toggles per core cycle), met | `make power` |
| Line and branch coverage of the RTL | 90% per unit | 99.1% of lines and 98.1% of branches over the design, every unit at least 95.8% and 93.5% | `make coverage` |
| Cover points of the test plan | every point hit | 115 of 115 | `make coverage` |
| FRER result after E0, 8 ports of 64-octet frames with aligned ends and two recovery updates each | 20 cycles | 20 cycles worst, 27 cycles after the end event (budget 54), no end lost, every result and counter equal to the model | `make test-frer` (line_rate) |
| Protocol models | no error | MAC Merge 76,263 and 62,399 states, FIFO reset handshake 418,947 states, FRER recovery pipeline 10,350,131 states, no error | `make model` (outside CI) |
| Core clock at the slow corner, full size, before layout | 2,778 ps, 150 ps kept for layout | missed, `make synth` fails: worst -312 ps, 1,668 endpoints miss, in the stream end pipeline (age table -312 ps, meter -303 ps), the scheduler from `core_rst_n` (-95 ps) and the buffer manager from `core_rst_n` (-15 ps). The transmit MAC Merge keeps 139 ps, and every crossing meets its bound. The estimate also calls the clock missed by 194 ps on a reset path (known issues) | `make synth` (outside CI, commit b69aca3) |
| Cells, flops and macros, full size | | 1,535,237 cells, 326,289 flops, 668 macros | `make synth` (outside CI, commit b69aca3) |
| Layout, unit by unit, both corners, equivalence of the routed netlist | no miss | missed: on this tree's RTL (commit f22b80d) 23 of 24 layouts are routed with no DRC violation, meet both corners and are proved, among them the classifier with the stream path (441 ps of setup slack at the slow corner), the scheduler with the zero-interval search (408 ps) and both MAC Merge units with every crossing bound. The whole cell RAM misses (known issue) | `make pnr` (outside CI) |
| Gate-level reset from X, and a top-level test on the netlist (commit b69aca3) | every control output known, test passes | reset passes over 8 start seeds of the 96 FIFO handshake flops (2 ports, pps and the gate and HOLD outputs checked too), smoke (2 ports) and express latency (3 ports, worst 340.6 ns) pass | `make gls` (outside CI) |

Synthesis figures per unit are in `doc/synthesis.rst`, layout figures in `doc/layout.rst`,
coverage in `doc/coverage.rst` and proofs in `doc/formal.rst`.

## Release 1.0

Release 1.0 is release 1 with its sign-off runs. The whole switch is synthesized and timed
at full size (`make synth`). Its units are laid out one by one from one config and SDC
(`make pnr`): each per-port unit once for its six instances, the buffer manager's
blocks at 4,096 cells and its register block at 4 ports, and the database's lookup
pipeline as one way standing for four and the stages around them. `doc/layout.rst` lists
the layouts that make up the release. Each routed netlist is checked for equivalence, and
the gate-level checks run on the smallest builds (`make gls`). The whole switch and the
buffer manager at 16,384 cells are not laid out. The release's misses are in the known
issues below, each with its figure. None of the known issues is a data corruption or a
hang.

## Release 2

Release 2 adds the time unit, gate control lists, guard-band HOLD, length-aware gating with
commit at start and the credit-based shapers. It proves the gate target (gate changes and
HOLD within one core cycle of the PTP schedule over 100 cycles of a 31.25 us list, no
preemptable octet in an express window) with preemption active and not active and
addFragSize 0 and 3, timestamps within one 0.8 ns octet time of the model, and the
release-2 review cases (`doc/design_review.rst`), and release 1's line-rate and latency
tests still pass with commit at start. The whole switch is synthesized with the release-2
logic and meets the core clock at the slow corner, with the buffer manager and the
scheduler keeping less than the margin that we keep for layout (known issues). Its units
are laid out on this tree's RTL (Measured results).

## Release 3 (in progress)

Release 3 adds stream policing, replication and elimination, and the power work. This tree
holds its stream path, wired at the top and tested there against the C++ reference model
(`doc/tb_streams.rst`): identification, the stream gate list, the SDU filter, the meter,
the counters and the verdict join in the buffer manager. The decision of every frame now
leaves 13 cycles after its record wins the classifier's arbiter (10 before), and release 1
and 2's tests pass with it. `kt_frer` and the transmit side's R-TAG edit are built and pass
their unit testbenches, but neither the recovery unit nor the edit is connected to the
verdict, so duplicate elimination, release 3's FRER target, is not yet measured. The
units that hold the release-3 logic are laid out on this tree's RTL and meet both corners:
the classifier with the stream table and the stream end pipeline, the scheduler with the
stream gate list, the cell writer and the enqueue engine with the verdict join, and the
transmit MAC Merge with the realigner of the R-TAG edit. The full-size synthesis misses
the core clock in the stream end pipeline by the layout estimate (known issues).

## Tests

The test command, which CI runs through `.ci/run`:

```
make long-first lint test elab formal mutants coverage
```

CI runs it with `-k -j$(nproc)`. The goal `long-first` starts the longest jobs (the
top-level runs, the coverage builds of the switch, the buffer manager and the toggle count
and the three longest proofs) ahead of the others, so that they do not finish last. Each
top-level run of the default size is made once, in the coverage build with every
assertion on, and gives both its verdict and its coverage counts (`doc/verification.rst`).
`.ci/run` in a clean clone with an empty HOME took 60.7 minutes on two cores and
16.0 minutes on eight, 118 CPU-minutes each (commit 81bb639, `doc/verification.rst`).
The builds share compiled C++ through ccache, which `.ci/run` installs, and take their
compile jobs from make's job server (known issues).

- `lint`: Verilator `-Wall` and slang on the shipped builds (default, 2 ports with 4,096
  cells, 8 ports).
- `test`: the self-checking unit testbenches (`kt_rx_mm`, `kt_tx_mm`, `kt_fdb`, `kt_bm`
  with the scheduler, `kt_classifier` with the database, `kt_host`, `kt_time`,
  `kt_time_local`, the scheduler and its gate lists, the stream table, the stream end
  pipeline, `kt_frer`), the package code-distance test, the own tests of the MAC Merge,
  PTP, gate list and stream models, the RAM wrappers in both their
  array and macro forms, and the top-level tests with six link partners built from the C++
  reference model, the time, gate, shaper, commit-at-start, release-2 register, load and
  stream tests among them, a 2-port build with 16-entry gate lists and a 2-port build with
  64 streams.
  Assertions are on in every run.
- `elab`: synthesis lint of the whole design for latches, loops, and undriven or multiply
  driven nets.
- `formal`: SymbiYosys proofs at small sizes of the descriptor queues and the reference
  counts under commit at start, a stream reader with starts, refusals and link drops, the
  marking-change rule, the classifier's decision order (with stream identification
  enables changing in every cycle) and the clock-crossing FIFO, and a seeded simulation of each proof harness with the same assertions
  (`doc/formal.rst`).
- `mutants`: the 52 drawn one-line faults, each run against its test (`doc/mutants.rst`).
- `power`, a prerequisite of `test`: flop toggles per core cycle at full and light load,
  counted by Verilator's toggle coverage against the power target (`doc/power.rst`).
- `coverage`: line and branch coverage of the unit and top-level runs, and the cover points
  of the test plan (`doc/coverage.rst`).

A test, proof or cover point that fails on the current design and is listed below as a
known issue is reported as a known failure and does not fail the run. CI prints one line
per target and per mutant and closes with the count of those passed and failed. Outside
CI, `make model` runs the Murphi models of the MAC Merge protocol, of the FIFO reset
handshake and of the FRER recovery pipeline (`doc/frer_model.rst`), `make synth`
synthesizes the full-size design, `make pnr` lays out each unit
(`doc/layout.rst`), `make gls` runs the gate-level checks of the smallest builds,
`make test-top-full` sweeps every frame size, `make test-top-gcl-sweep` runs gate lists of
16, 64 and 256 entries, and `make test-time_local-sweep` and `make test-time_local-wide`
sweep the local time over clock offsets and phases. The flow tools and the commands that call
them are described in `tools/README.rst`.

CI installs zlib, scapy, tshark and rumur from Debian's packages.

## Known issues

Each line is a missed target, a feature not yet built, a check not yet met or a weakness
found by a test, a proof or a reading of the design.

- Release 3 is not complete. `kt_frer` has no registers and is not connected to the end
  pipeline, so no stream frame is numbered or eliminated, no verdict is `VERDICT_DISCARD`,
  and duplicate elimination over two paths (release 3's FRER target) is not measured at
  the top. The buffer manager takes no edit from the verdict, so the descriptors and the
  head cache carry no R-TAG edit and every frame leaves unedited. The fit sweep with
  removed tags near a window (RV3-4) is not run, and the head cache's length rule of
  RV3-4 is built only on the transmit side. The CPU stream ignores the edit fields. An
  insert into a frame of 1,518 stored octets would leave 1,528 octets on the wire, which
  no rule prevents yet. There is no make target that sweeps the stream count from 64 to
  1,024 (CI runs 64 and 1,024).
- A `kt_frer` result can come more than 20 cycles after E0. `make test-frer` measures
  21 cycles in back_to_back (seed 3) and 22 in not_kept, against 20 in the 8-port
  line-rate tests of the target. `doc/frer.rst` gives one cause, more than eight two-slot
  ends taken back to back. In both the time from the end event, 14 and 15 cycles, stays
  within its budget of 54.
- `kt_frer` is not laid out, and the stream end pipeline is laid out only inside the
  classifier at 6 ports. Synthesized alone at 360 MHz (`make pnr-synth-<unit>`, outside
  CI, slack by the layout estimate, commit f22b80d), `kt_frer` keeps 27 ps and the
  stream end pipeline at 8 ports and 1,024 streams 8 ps (meter, `s7` to the excess
  product), both less than the 150 ps held back for layout. A further stage in the meter
  is the likely fix for the latter.
- The stream end pipeline writes back every stream frame's meter and counter words
  (392 bits) whether they change or not, and holds about 14,400 flops at 8 ports and
  1,024 streams, a third of them the record tables. A host `READ` of a stream's
  configuration waits for a cycle without a header read. The writer's eight frame slots
  add about 111,000 cells at six ports.
- Stream cases not run at the top (`doc/tb_streams.rst`): RV3-2 (run in `make test-bm`
  rv3_2 and `make test-stream_end` latency), RV3-3 with a copy refused at its start or
  truncated (only the copy not admitted runs), DR-13 on the two contexts of one port and
  with rates set, a meter idle past 2^31 cycles (run in `make test-stream_end` idle), the
  stream gate list's stop on a PTP step (run in `make test-sched` stream_step), a lookup
  in the cycle of an entry write (run in `make test-stream_table` race) and a command
  written while one is busy. The top-level stream_table test takes about 100 CPU seconds.
- The classifier testbench (`make test-classifier`) gives end events for every frame and
  checks every verdict, but it names verdict reasons other than `VERDICT_PASS` and
  `VERDICT_NOT_KEPT` only in stream_verdicts, whose meter has both rates at 0. Its CPU
  context starts frames every 9 to 12 cycles, faster than the host's 38 and the 21 that
  the record tables rest on. The classifier proofs (`make formal`) see the stream lookups
  miss, because the table is empty for the proofs' depth, so no stream record reaches the
  end arbiter there. With the stream table and end pipeline in them, they take 1.6 to 2.8
  times as long as before (`doc/formal.rst`).
- A header whose port enables only source identification makes its lookup in the first
  lookup slot, 3 cycles after the grant, rather than the 4 that `doc/streams.rst` gives for
  a source lookup, so that it cannot meet the next grant's destination lookup
  (`doc/classifier.rst`).
- The top-level stream tests and their model (`dv/model/streams`) were written from the
  specification apart from the RTL. The unit testbenches of the stream table, the end
  pipeline and `kt_frer` each carry a model written together with the unit from the same
  specification, and the end pipeline's bench reads a few internals for E0 order and the
  E2 time.
- Power: a disabled port's XGMII local times and its slice of the scheduler keep their
  clocks, because a stopped local time would have to lock again after every enable and the
  gate list runs on the schedule whatever the enable (`doc/power.rst`, Clock gates). The
  local times, the PTP clock, the host's and the schedule clock's copies of the time still
  toggle in every cycle at light load.
- Commit at start: the queue proofs cover picks, refusals and pops at start (bounded,
  depths 22 and 14), and the reference counts with count-only and tentative reads and one
  stream reader with starts, refusals, link drops and held cells are proved in full
  (`make formal`). The pops of several streams and the free slot of held cells in
  `kt_bm_egress` have no proof and are checked in simulation (`make test-bm` refuse_random,
  refuse_link_down, `make test-top` commit_multicast, commit_all_ports, commit_link_down,
  commit_domain_resets, commit_core_reset, commit_fit_sweep). Refusals are counted per
  port and per stream (`TX_REFUSE`), and the load tests compare them with the model
  (`make test-top` load_refusals, load_shaped_backlog). The fetches that refusals repeat take read slots but no cell write slot, and
  with six ports at line rate and half the frames refused no frame is truncated
  (`doc/bm_egress.rst` gives the reason, which needs a free cell in one of the three banks
  that a read leaves, and the reserve does not ensure that for a nearly full buffer). Starts that meet are served one pop,
  pick and cell read per cycle, so if every stream starts in one cycle the last port
  stream's start-to-next-cells loop is 23 cycles at six ports and 27 at eight, past its
  24-cycle budget (`start_aligned` at eight ports, a known failure). That needs both
  streams of a port to start in one cycle, which the transmit MAC Merge never does. With
  one start per port the loop is at most 17 cycles at six ports and 19 at eight. Pops of a
  draining port are served ahead of higher streams and are not covered by that bound.
- A shaped class is picked only once its credit holds every octet of its frames out, so a
  backlogged shaped class has one frame out at a time. After a frame of the class whose
  credit is not negative while it settles, its stream loses the pick and fetch of the next
  frame on the wire (`doc/sched.rst`). A shaped
  frame is still refused for its credit if its shaper's settings are applied between its
  pick and its start.
- Gate lists (`doc/sched.rst`): the scheduled HOLD rises on time only when at most seven
  entries whose interval is not zero start between 16.7 ns before ``H`` and the window.
  With more, it rises six core cycles after the eighth such entry before the window's
  SET_AND_HOLD entry takes effect (`make test-sched_gcl` hold_bound, hold_past). A third
  entry within one core cycle takes effect one edge late, and HOLD can stay high one cycle
  after a one-cycle window. A step of the PTP time stops the lists, and software
  arms them again. The unit testbench of the gate lists and its model were written
  together from the specification. The top-level gate tests and their model were written
  apart from the RTL.
- The gate lists keep a bit per entry that marks an interval of zero, in flops beside each
  list RAM (512 per list, seven lists), with the search for the next entry that has an
  interval. They added about 27,800 cells to the scheduler's synthesis, which has 251,539
  cells on commit f22b80d (`make pnr-synth-kt_egress_sched`). No smaller store for the
  bits was tried.
- The timed apply predicts the PTP time five increments ahead, so a step back within five
  core cycles before an armed time can fire it early, and a step past the time fires it
  five cycles after the step (`doc/host.rst`).
- The transmit MAC Merge's wait figures are checked against the pins with at least 28.6 ns
  of slack (`make test-tx_mm`). The measured lead (76.8 ns) stays well under
  `TX_LEAD_NS` (112 ns), so a figure short by fewer than about 35 octets would pass.
- CI runs three of the four gate target runs (gate_target, gate_target_nopreempt,
  gate_target_nopreempt_af3) over 25 schedule cycles instead of 100, to keep its processor
  time. gate_target_af3 runs all 100, and `make test-top-full` runs the other three over 100
  outside CI (all passed on commit f22b80d).
- Layout (`make pnr`) is done unit by unit, with each port between units given half the
  core period, and the whole switch and the buffer manager at 16,384 cells are not laid
  out. The whole cell RAM misses after two attempts: detailed routing leaves 108 DRC
  violations at macro pins and unrouted nets, after global routing met setup by 218 ps and
  hold by 20 ps. Its parts, one data bank standing for four and the link RAM, meet and are
  proved, but leave out its bank select, read multiplexer and output registers. The
  transmit MAC Merge's `mark` bound has little margin, and a run that placed the unit
  differently missed it. What the layouts do not check (wires between units, the time
  bus's bounds outside the MAC Merge units, paths into the other synchronizers, the ports
  of the blocks with many macros timed from their own tree, which only a layout of the
  whole switch can confirm) is listed in `doc/layout.rst`.
- Timing at 360 MHz, slow corner, before layout (`make synth`, `doc/synthesis.rst`): on
  commit b69aca3, with the release-3 logic, the clock crossings bounded and the resets
  timed, 1,668 endpoints miss the core clock and the target fails. The stream end pipeline
  misses by up to 312 ps at 1,425 age entries (the carry of the meter time's increment
  selects the update of all 1,024, and `core_rst_n` loads them directly, -152 ps) and by up
  to 303 ps at 135 endpoints of its meter (`s6`, `s7` and the products). The scheduler
  misses by 95 ps at 107 endpoints of `started_q`, from `core_rst_n` through the reset's
  fan-out, and the buffer manager by 15 ps at `pop_queue_q`, from `core_rst_n` through the
  transmit MAC Merge's handshake. Two attempts were made at the meter's sums and two at
  the scheduler's window start, which no longer shows among the 200
  worst endpoints. The age table, scheduler and buffer manager paths were not attempted.
  The transmit MAC Merge keeps 139 ps, under the 150 ps held back for layout. The layouts
  of the classifier and the scheduler, which hold the age table, the meter and
  `started_q` at the same size, meet the core clock after routing (Measured results),
  their `core_rst_n` taking the input budget of `doc/layout.rst`. No layout of the whole
  switch settles which of the two holds at the top. The layout
  estimate also calls the core clock missed by 194 ps on the path from `xgmii_rx_rst_n` to
  the first flop of a synchronizer (`steps_sync`), because it holds each pin to one
  required time and takes the crossing bound for the reset, which the timing of the
  endpoint meets with 2,700 ps or more. Scratch runs on one FIFO found no exception that
  the estimate reads other than a false path or a multicycle from the reset input to its
  whole clock, which would leave the rest of the domain's reset paths untimed. A
  synchronizer whose first flop has no reset would take the reset off that pin, but needs
  the FIFO reset handshake proved again, and was not tried.
- The local time's error has the least margin where the marks' catch phase repeats every
  18 to 20 marks (XGMII offsets of -116, -18.3 and +69.6 ppm against a 360 MHz core
  clock). In `make test-time_local-wide` (outside CI, clocks up to 200 ppm apart) one run
  of 405 reaches 0.417 ns at -115 ppm, against 0.4 ns, and is listed as a known failure.
  Within 100 ppm (`make test-time_local-sweep`) and in `make test-top` every run meets
  0.4 ns and 40 us. Marks at a pseudo-random period were tried and were worse.
- A domain learns a step's new time only from its next time mark. The stamps that it takes
  in between carry the old time, flagged UNCERTAIN by a step count that the time bus sends
  ahead of the step (`doc/time.rst`). That the count always arrives in time rests on the
  worst catch of its synchronizer, which simulation does not show, so the receive and
  transmit paths hold each stamp one XGMII cycle before it is settled. A step of less than
  4.4 ns never unlocks a domain, one of 11.6 ns or more always does, and between the two
  the catch phase of the domain's mark against the 8 ns capture limit decides. After its
  mark a domain that stays locked gives stamps that carry the remaining phase error
  without the flag until the loop has followed it.
- A frame flagged for two-step that finds the transmit tag queue of its port full (four
  frames stamped and not yet paired) gets no two-step entry. `TWO_STEP_MISSED` counts such
  frames over all ports, so software learns neither the port nor the tag. The count is
  tested in the time unit's testbench from its input pulses. The pulse of the transmit MAC
  Merge has no unit test.
- The receive and transmit stamps refer the local time to the pins with a constant of zero,
  because the pad and clock tree delays are known only from a layout of the whole switch.
- The FIFO's request and acknowledge flops and its handshake synchronizers are not reset,
  the one exception to the rule that control state is reset, because a reset that cuts a
  request short breaks the handshake. A reset of the request that a four-state simulation
  could resolve failed the Murphi model. At power-up the resets of both sides of a FIFO
  must overlap for at least 40 cycles of the slower clock (`doc/interface.rst`), and the
  gate-level reset check starts these flops at 0 or 1 over eight seeds and every other
  flop at X.
- Gate-level simulation covers the synthesized netlists of 2 ports (smoke, reset from X)
  and 3 ports (express latency) with 4,096 cells, with no timing and no bound checkers.
  The routed netlists and the full size are not simulated.
- The layout equivalence checks of the classifier, the allocator and the egress block take
  the reference's reads past the end of an array as any value, so they say nothing about
  such reads (`doc/layout.rst`). In the egress block some of these indices come from the
  scheduler and the enqueue engine, and the argument that they stay below the last queue
  rests on those units.
- The CPU port holds each frame start until 38 cycles after the third (or last) word of
  the frame before, so the classifier's CPU record queue cannot overflow (`doc/host.rst`).
  Short CPU frames are thus limited to 8.8 million a second. `formal-classifier-cpu_burst`
  proves this for three CPU frames at 2 ports, bounded at 30 steps. The argument for later
  times and for 3 to 8 ports is written, not proved.
- The classifier's port record queues (depth 2) are safe by a bound on the records offered
  (`doc/classifier.rst`), which rests on the runt filter, and are tested with back-to-back
  runts on every port at 6 and 8 ports (`runt_burst`). It is not proved.
- The classifier's bounded decision time is checked only in simulation. The bounded proof
  `formal-classifier-bmc` stops at depth 24, shorter than the bound.
- Write strobes: a gate list's `ENTRY_CTL` (of every port and of the stream gate list) is
  written whole by a write with any strobe set, and the command registers of the
  database (`COMMAND`) and of the stream table (`TABLE_CMD`, `CFG_CMD`) take an octet
  whose strobe is low as zero, so a write with the strobe of octet 0 low still starts a
  command, with code 0 (`doc/interface.rst`, Register map). Found by reading the
  register blocks, not by a test.
- The register bus tag is one bit per window, so an answer that comes after two further
  time-outs on its window could still be taken (`doc/host.rst`).
- Learning of new stations keeps up with 5 ports of 64-octet frames but not 6 or 8. When
  every frame brings a new station, about 92% of the stations are learned at 6 ports and
  46% at 8 (`doc/fdb.rst`, measured by a top-level run that is not a test target). The
  rest are dropped, counted in `LEARN_DROPS` and learned from a later frame of the
  station.
- A multicast frame that cannot reserve descriptors for all its destinations loses every
  destination. Admission compares counts up to four cycles old, so a threshold can be
  passed by a few cells.
- The scheduler window shows no queue depths, because the scheduler interface carries none.
- `make formal` proves the descriptor queues, the marking-change rule, the classifier and
  the FIFO to bounded depths, and the reference counts and a stream reader in full
  (`doc/formal.rst`). The FIFO with resets at any edge is proved to 54 steps, which covers
  the power-up handshake and a second reset anywhere in it but not several complete
  handshakes. Later resets rest on the Murphi model (`make model`,
  `doc/fifo_reset_model.rst`). The time unit has no proof.
- Mutants: two rows are waived with reasons (19 and 21) and three are proved equivalent
  (10, 27 and 43), see `doc/mutants.rst`.
- The six link partners and the switch's expected values share one C++ MAC Merge model,
  so a misreading of IEEE 802.3br in it would pass on both sides of every link.
- Not reachable from the ports, so tested only in the unit testbench: the CPU stream's
  abort beat (`make test-host`). The FIFO fault
  that the earlier handshake had was not reproduced by the top-level reset burst tests,
  which at the ports cannot push words within a few edges of a second read-side reset.
- Started frames: the read arbiter serves the reads of a started frame that runs short of
  cells ahead of express reads, and `doc/bm_egress.rst` bounds their wait at two to eight
  ports against the time the held cells last on the wire. By reasoning, with
  preemption active, a pMAC frame cut before its count-only reads are done is not covered
  by that bound. The delay that the urgent reads add to an express frame is bounded only on
  paper (484 ns with the 308.6 ns measured at six ports, 589 ns at eight ports, where the
  latency test does not run).
- The count of two-step frames that find the transmit tag queue full is checked at the top
  level only at zero (`time_two_step_full`). By the latencies of `doc/tx_mm.rst` a flagged
  frame's tag waits at most about 140 ns and flagged frames on the pins are at least
  67.2 ns apart, so no more than two tags wait and the queue of four never fills from the
  ports. `make test-time` (test `missed`) counts pulses driven by its testbench, and no
  testbench fills the queue of a transmit MAC Merge.
