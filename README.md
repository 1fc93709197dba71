# Krabi-TSN

Krabi-TSN is a six-port 10 Gb/s time-sensitive Ethernet switch IP in SystemVerilog for the
zonal gateway of a vehicle. It is a store-and-forward switch with a 1 MiB shared buffer, and
every port has an IEEE 802.3br MAC Merge sublayer, so an express frame can cut a preemptable
frame on the wire and the receiver reassembles it. This is the first release's scope:
the whole switch end to end at full size with strict-priority egress. The time unit, gate
control lists, shapers, stream policing and FRER come in later releases.

```
XGMII rx -> FIFO -> kt_rx_mm -+-> express words --+-> kt_bm cell writers -> data RAM (4 banks)
                              +-> pMAC words -----+        |                    |
                                      |                    | frame end          | cell reads
                                      v                    v                    v
                                kt_classifier <-> kt_fdb  enqueue <- decision  readers -> kt_tx_mm -> FIFO -> XGMII tx
                                      |____________________^                    ^
                                                            kt_egress_sched ----+ (dequeue, HOLD)
AXI4-Lite -> kt_host -> register bus to every unit;  AXI4-Stream <-> kt_host <-> CPU context and stream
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
- Port control with the verification state machine, link state from the fault sequences,
  and the MAC Merge and MAC counters.
- Classifier with VLAN and PCP to eight traffic classes, link-local, LLDP and PTP traps.
- Forwarding database of 16,384 entries in four hashed ways with a 32-entry overflow CAM,
  learning, aging and hitless host writes.
- Shared buffer of 16,384 cells of 64 octets (4,096 to 16,384) in four single-port banks,
  with per-port and per-class admission, multicast by reference count and express and
  pMAC writers of one port working at once.
- Strict-priority egress with eight queues per port, each marked express or preemptable.
- AXI4-Lite registers with shadow copies applied together, a register bus whose requests
  carry a tag so that a late answer is discarded and counted, a 64-bit AXI4-Stream CPU
  port and a level interrupt. Software sees the block through `include/kt_switch_regs.h`.

The ports and registers are specified in `doc/interface.rst`, the units in `doc/`, and the
design review with its cases in `doc/design_review.rst`.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Express frame port to port, every egress busy with 1,522-octet preemptable frames | 600 ns | worst 283.4 ns over 72 frames | `make test-top` (latency) |
| Line rate, six ports, uniform unicast, without and with preemption | zero loss | 0 drops, frame sizes 64 to 1,522 in a stride | `make test-top` (line_rate, line_rate_preempt) |
| Same, every frame size from 64 to 1,522 | zero loss | 0 drops over 8,784 frames, without and with preemption | `make test-top-full` (outside CI) |
| Reassembly under injected faults | no bad frame delivered, counters equal to the model | met | `make test-top` (reassembly, corners), `make test-rx_mm` |
| Verification against a repeater that drops preemptable mPackets | preemption never active | met | `make test-top` (bad_repeater) |
| Line and branch coverage of the RTL | 90% per unit | 98.7% of lines and 97.7% of branches over the design, every unit at least 95.4% and 91.1% | `make coverage` |
| Cover points of the test plan | every point hit | 71 of 71 | `make coverage` |
| Protocol models | no error | MAC Merge 76,263 and 62,399 states, FIFO reset handshake 418,947 states, no error | `make model` (outside CI) |
| Core clock at the slow corner, full size, before layout | 2,778 ps | every endpoint met, worst slack 184 ps | `make synth` (outside CI) |
| Cells, flops and macros, full size | | 781,673 cells, 171,503 flops, 408 macros | `make synth` (outside CI) |
| Layout, unit by unit, both corners, equivalence of the routed netlist | no miss | 8 of 17 layouts met and proved | `make pnr` (outside CI) |

Synthesis figures per unit are in `doc/synthesis.rst`, layout figures in `doc/layout.rst`,
coverage in `doc/coverage.rst` and proofs in `doc/formal.rst`.

## Tests

The test command, which CI runs through `.ci/run`:

```
make lint test elab formal mutants coverage
```

- `lint`: Verilator `-Wall` and slang on the shipped builds (default, 2 ports with 4,096
  cells, 8 ports).
- `test`: the self-checking unit testbenches (`kt_rx_mm`, `kt_tx_mm`, `kt_fdb`, `kt_bm`
  with the scheduler, `kt_classifier` with the database, `kt_host`), the package
  code-distance test, the MAC Merge model's own test, the RAM wrappers in both their array
  and macro forms, and the top-level tests with six link partners built from the C++
  reference model. Assertions are on in every run.
- `elab`: synthesis lint of the whole design for latches, loops, and undriven or multiply
  driven nets.
- `formal`: SymbiYosys proofs at small sizes of the descriptor queues, the reference
  counts, the marking-change rule, the classifier's decision order and the clock-crossing
  FIFO, and a seeded simulation of each proof harness with the same assertions
  (`doc/formal.rst`).
- `mutants`: the 30 drawn one-line faults, each run against its test (`doc/mutants.rst`).
- `coverage`: line and branch coverage of the unit and top-level runs, and the cover points
  of the test plan (`doc/coverage.rst`).

A test, proof or cover point that fails on the current design and is listed below as a
known issue is reported as a known failure and does not fail the run. CI prints one line
per target and per mutant and closes with the count of those passed and failed. Outside
CI, `make model` runs the Murphi models of the MAC Merge protocol and of the FIFO reset
handshake, `make synth` synthesizes the full-size design, `make pnr` lays out each unit
(`doc/layout.rst`), `make gls` runs the gate-level checks of the smallest build, and
`make test-top-full` sweeps every frame size. The flow tools and the commands that call
them are described in `tools/README.rst`.

CI installs zlib, scapy, tshark and rumur from Debian's packages.

## Known issues

Each line is a missed target, a feature not yet built, a check not yet met or a weakness
found by a test, a proof or a reading of the design.

- Release 2 and 3 features are not built: the time unit, gate control lists, guard-band
  HOLD, length-aware gating, credit-based shapers, streams with gates and meters, FRER and
  the power work. Their targets (gate changes within one core cycle, timestamps within
  0.8 ns, duplicate elimination, the idle toggle ratio) are not measured. The rules for the
  second review's cases on gating (R2-2, R2-3 in `doc/design_review.rst`) are written in
  `doc/sched.rst` for that release.
- Layout (`make pnr`, `doc/layout.rst`) is done unit by unit, with each port between units
  given half the core period. Eight layouts meet both corners with the routed netlist
  proved equal to its RTL: receive and transmit MAC Merge, port control, scheduler, host,
  the database's learn queue, and the buffer manager's register block (at 4 ports) and
  enqueue engine. The classifier meets timing, but its equivalence check was not decided.
  Seven blocks miss setup, most on a path that runs straight from an input to an output
  and needs a register: buffer manager writer (-129 ps), admission (-249 ps), allocator
  (-388 ps, estimate after global routing, with DRC violations), cell RAM (-159 ps,
  estimate), and the database engine (-620 ps), host block (-202 ps) and register block
  (-185 ps). The buffer manager's egress block left about 3,000 DRC violations. The
  database's lookup pipeline, the 16,384-cell buffer manager and the whole switch have no
  layout. Release 1.0 is therefore not signed off.
- The gate-level reset check from X (`make gls`, gls-reset) passed before the FIFO reset
  handshake was rebuilt and now fails: `xgmii_txc` stays unknown. The request flop of each
  FIFO side is deliberately not reset, because a reset that cuts a request short breaks
  the handshake (the FIFO proof fails at step 25 with it reset). The handshake converges
  from either value of that flop in hardware, and the proof and the model start from any
  value, but a four-state simulation from X never resolves it. The gate-level smoke test
  (gls-top) passes on the netlist with the rebuilt FIFO.
- Gate-level simulation covers only the synthesized netlist of the smallest build (2 ports,
  4,096 cells), with no timing and no bound checkers. The routed netlists and the full size
  are not simulated. The express latency test does not run at 2 ports.
- Timing at 360 MHz, slow corner, before layout: every endpoint meets the core clock with at
  least 150 ps (`make synth`), but a unit's worst slack moves by up to about 380 ps from run
  to run. The synthesis estimate of the layout gives 124 ps on the path from the buffer
  manager's `init_done` to the host's CPU frame slots.
- The CPU port holds each frame start until 38 cycles after the third (or last) word of
  the frame before, so the classifier's CPU record queue cannot overflow (`doc/host.rst`).
  Short CPU frames are thus limited to 8.8 million a second. `formal-classifier-cpu_burst`
  proves this for three CPU frames at 2 ports, bounded at 30 steps. The argument for later
  times and for 3 to 8 ports is written, not proved.
- The classifier's port record queues (depth 2) rest on an average-rate argument. With short
  frames at 8 ports they have not been shown safe against overflow.
- The classifier's bounded decision time is checked only in simulation. The bounded proof
  `formal-classifier-bmc` stops at depth 24, shorter than the bound.
- The register bus tag is one bit per window, so an answer that comes after two further
  time-outs on its window could still be taken (`doc/host.rst`).
- Learning of new stations keeps up with 6 ports of 64-octet frames but not 8 (about
  61 M learns/s against 119 M/s needed). Excess learn requests are dropped and counted.
- A multicast frame that cannot reserve descriptors for all its destinations loses every
  destination. Admission compares counts up to four cycles old, so a threshold can be
  passed by a few cells.
- The scheduler window shows no queue depths, because the scheduler interface carries none.
- `make formal` proves the descriptor queues, the marking-change rule, the classifier and
  the FIFO to bounded depths and the reference counts in full (`doc/formal.rst`). The FIFO
  with resets at any edge is proved to 54 steps, which covers the power-up handshake and a
  second reset anywhere in it but not several complete handshakes. Later resets rest on the
  Murphi model (`make model`, `doc/fifo_reset_model.rst`).
- The FIFO's request and acknowledge flops and its handshake synchronizers are not reset,
  so that a reset never cuts a request short. At power-up the resets of both sides of a
  FIFO must overlap for at least 40 cycles of the slower clock (`doc/interface.rst`).
- Mutants: two rows are waived with reasons (19 and 21) and one is proved equivalent
  (10), see `doc/mutants.rst`.
- The six link partners and the switch's expected values share one C++ MAC Merge model,
  so a misreading of IEEE 802.3br in it would pass on both sides of every link.
- Not reachable from the ports, so tested only in the unit testbenches: transmit underrun
  (`make test-tx_mm`) and the CPU stream's abort beat (`make test-host`). The FIFO fault
  that the earlier handshake had was not reproduced by the top-level reset burst tests,
  which at the ports cannot push words within a few edges of a second read-side reset.
