# Caloocan-IST

Caloocan-IST is an in-system self-test manager for a 64-core RV64 many-core.
It screens every worker core for permanent faults in the field by running
short self-test snippets in the cores' idle gaps, and fences off a core that
fails twice. The RTL is hand-written SystemVerilog for one 333 MHz clock on
ASAP7, with the snippet buffers, scratch RAMs and tables in SRAM macros.

The interface specification is [doc/interface.rst](doc/interface.rst). The
review record of the architecture is [doc/design_review.rst](doc/design_review.rst).

## Block diagram

```
            APB4            AXI4 read 128b             wrapper serial port
             |                   |                     (WSI, WSO, WSC)
   +---------v-------+  +--------v---------+          +-------v--------+
   | cist_regfile    |  | cist_lib_fetch   |<---------| cist_wrapper   |
   | descriptors,    |  | CRC-32C, 4 x 16  |  image   | WIR, WBY, WDR, |
   | rotation, irq   |  | beat bursts      |  words   | CDC            |
   +---+--------^----+  +--------+---------+          +-------+--------+
       |        |                | 64b words                  | register port
   +---v--------+----+  +--------v---------+                  |
   | cist_sequencer  |->| cist_ring_head   |<-----------------+ (to regfile)
   | epochs, windows |  | commands, slots  |
   +-----------------+  +--+------------^--+
   | cist_fault_mgr  |<----|  verdicts  |
   | bitmaps, retry, |     |            |
   | syndrome log    |     v   64b ring |
   +-----------------+  +-----------+   |     x NUM_CLUSTERS (16)
                        | cluster   |---+--> next cluster ... back to head
                        | tester    |  two buffers x two 64x256 banks,
                        | + stop    |  bank arbiters, scheduling, verdicts
                        +-----+-----+
                              | x4
                        +-----v------------------------------+
                        | cist_core_slice                    |
                        |  cist_core_iso   claim, drain,     |
                        |                  gating, abort     |
                        |  cist_core_steer local AXI slave,  |
                        |                  scratch, checks   |
                        |  cist_misr       retire and store  |
                        |                  signature         |
                        +---^-------------------^------------+
                  core AXI I and D ports    network AXI I and D ports
                  retire trace, core reset  dispatcher claim handshake
```

## Features

- 16 cluster testers of four cores each (`NUM_CLUSTERS` 1 to 16), 256-entry
  snippet library in DRAM, windows rotated from a 256-entry rotation table.
- Library fetch: AXI4 128-bit read manager, 16-beat INCR bursts, four
  outstanding, CRC-32C at 128 bits a cycle, bad images never run or blamed.
- 64-bit broadcast ring with one register stage per cluster, commands, and
  two-flit verdict slots reserved at the head.
- Double-buffered 4 KiB snippet buffer per cluster in two banks of
  64 x 256 SRAM, round-robin bank arbitration, 32-byte line buffer per port.
- Per-core isolation: pass-through without an added cycle, drain of presented
  traffic, core reset and test boot, local AXI4 subordinate with 1 KiB
  scratch, errant stores blocked with DECERR, abort within 48 cycles.
- 64-bit retire and store MISRs, retire count and cycle watchdog.
- Suspect and quarantine state per core that survives a manager reset, retry
  of first failures in a later window, syndrome log over APB.
- IEEE 1500-style test-access wrapper on its own clock with register access
  and image loading (`WRAPPER_EN`).

## Running

Everything runs from the repository root.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds (wrapper on and off) |
| `make test` | unit tests and one-cluster top-level tests, in both simulators |
| `make elab` | structural check: no latch, loop, undriven or multiply driven net |
| `make test-vl` | the one-cluster top-level tests in Verilator |
| `make coverage` | line, branch and cover-point coverage in Verilator |
| `make formal` | formal proofs and the same properties in simulation |
| `make mutants` | the 36 deliberate test bugs of `dv/mutants/mutants.tsv` |
| `make model` | Murphi models of the claim protocol and buffer handoff (outside CI) |
| `make synth` | full-size synthesis and timing at the ASAP7 slow corner |
| `make pnr-layout` | synthesis, layout and sign-off table of every unit (outside CI); `make pnr-<unit>` runs one |
| `make pnr-eqv` | equivalence of each unit's routed netlist with its RTL, after the layout in the same clone |
| `make synth-eqv` | the same on each unit synthesized alone, without a layout |
| `make gate-smoke` | `t_smoke` on the one-cluster netlist from a random start state |
| `make gate-xreset` | the one-cluster netlist started from X, with every control output checked after reset |
| `make test-full` | top-level tests at 16 clusters |
| `make abort-full`, `make jobloss`, `make coverage-target`, `make stretch`, `make delivery`, `make campaign` | the full-size measurements below |
| `make images` | snippets, commit logs, golden signatures and images |
| `bash .ci/run` | what CI runs, ending with `N passed, N failed` |

The house tools and their commands are in [tools/](tools/README.rst).

The snippets are built with `gcc-riscv64-unknown-elf` from Debian. Debian does
not serve Spike, so the golden flow uses the Spike binary shipped in the PyPI
package `spike` (0.0.5.dev20), which gives `--log-commits` traces with
write-back values and memory accesses. It needs Debian's
`device-tree-compiler`. `.ci/run` installs all three.

## Measured results

Each figure below was measured by the make target beside it, on the fixed
seeds of the tests. Full-size runs use 16 clusters (64 cores).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Job request to claim request low, worst abort | 48 cycles | 33 cycles (RST_PULSE 32), 17 (RST_PULSE 16), at 1 and 16 clusters | `make abort-full` |
| Jobs lost to testing at 70% load | under 1% | 0.00% (7,793 jobs completed with and without testing in 1 M cycles) | `make jobloss` |
| Core-snippet pairs passed within 3 M cycles | 99% | 100%, 99% reached after 1,540,927 cycles | `make coverage-target` |
| Stochastic model prediction of the 99% point | | 1.494 M cycles (Monte Carlo, median of 20 runs with queued jobs), 1.310 M (analytic chain, exponential busy periods) | `make coverage-target` |
| Run-time stretch under bank contention | | 1.004 overall, 1.010 worst snippet | `make stretch` |
| 4 KiB image, first R beat to last cluster claiming | about 530 cycles | 545 cycles (530 at one cluster) | `make delivery` |
| Clock, full size, slow corner, before layout | 333 MHz (3000 ps) | worst slack +545 ps on clk, +6799 ps on wrck (one thread) | `make synth SYN_THREADS=1` |
| Area, full size | | 969,158 cells, 225,320 flops, 133 macros | `make synth SYN_THREADS=1` |

A core no longer runs a snippet whose pass it has already given
(specification, section 9.2). The run now gives 1,024 pass verdicts for its
1,024 pairs, where it gave 1,026 before that change, and its 99% point is the
same 1,540,927 cycles. The difference from the model comes from the job load
instead. The testbench queues the jobs of each core, so a busy period has the
mean of an exponential one and a much longer tail, and a core that misses a
window can still be busy at the next window of that snippet. The Monte Carlo
runs of the model draw busy periods from such a queue. The analytic chain
keeps exponential ones and is optimistic.

## Layout

The full-size design has about 962,000 cells, so it is laid out unit by unit.
`make pnr-layout` synthesizes, places and routes every module that `cist_top`
instantiates on its own, with its own macros, at the parameters of the
16-cluster build with the wrapper. The core slice is core 63 and the cluster
tester is cluster 15. Interface ports become one port per modport member, as
in synthesis, and no logic is added. One flow configuration
(`pnr/config.mk`) and one constraint file (`pnr/cist_unit.sdc`) serve every
unit. Each unit is timed at 3000 ps on `clk` and 10,000 ps on `wrck`, at the
slow (WC) and fast (BC) corners after extraction. Every data port has a
maximum delay of 20% of its clock's period and a minimum delay of 50 ps.
These delays are counted from the clock at the neighbouring registers, so they
are set on virtual clocks that follow the unit's clock tree. The only timing
exception is the asynchronous grouping of `clk` and `wrck`.

Each unit's files are in `build/pnr/<unit>/`, with the routed netlist in
`results/asap7/<unit>/base/6_final.v`. The table below gives the figures
that `make pnr-layout` printed, with `cist_cluster_tester` from a later
`make pnr-cist_cluster_tester`. Slack is the worst over all endpoints, and
the total negative slack was 0 ps at both corners for every unit.

| Unit | Cells | Macros | Area (um2) | Utilisation | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted nets | Missing grid vias |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `cist_core_slice` | 12,545 | 1 | 2,006 | 50.1% | 911.3 | 8.8 | 1,516.3 | 27.3 | 0 | 0 | 0 |
| `cist_cluster_tester` | 17,325 | 4 | 8,311 | 47.4% | 872.5 | 37.2 | 1,303.5 | 15.6 | 0 | 0 | 0 |
| `cist_regfile` | 17,575 | 1 | 3,814 | 47.1% | 1,299.2 | 56.0 | 1,522.2 | 20.7 | 0 | 0 | 0 |
| `cist_sequencer` | 2,877 | 0 | 348 | 54.8% | 1,427.1 | 24.6 | 1,603.9 | 35.9 | 0 | 0 | 0 |
| `cist_lib_fetch` | 3,956 | 2 | 997 | 47.7% | 1,443.6 | 31.7 | 1,604.9 | 16.3 | 0 | 0 | 0 |
| `cist_ring_head` | 5,133 | 0 | 713 | 49.8% | 1,496.7 | 21.7 | 1,621.0 | 34.0 | 0 | 0 | 0 |
| `cist_fault_mgr` | 11,286 | 2 | 2,976 | 46.8% | 1,412.0 | 40.6 | 1,580.0 | 41.2 | 0 | 0 | 0 |
| `cist_wrapper` | 2,326 | 0 | 336 | 48.7% | 1,990.7 | 29.8 | 2,169.6 | 27.2 | 0 | 0 | 0 |

Cells include the buffers of the layout and leave out fillers and taps. The
whole run took 17 minutes with two units at a time on three cores each.

The bank macros of `cist_cluster_tester` are kept one halo inside the core
and then moved onto the 5.4 um pitch of the M5 power straps
(`pnr/macro_fence.tcl`, `pnr/macro_align.tcl`). The M4 supply pins of each
bank then end clear of the straps. Where a pin end lies partly under a strap,
the power grid finds no room for the via there and leaves that crossing
unconnected. The sign-off table counts such vias from the power grid log and
fails a unit that has any.

Each bank has all 521 signal pins on one side edge, and the macro placer puts
the side halo on that edge. The banks of `cist_cluster_tester` have a 4 um
side halo, so two banks whose pin edges face each other are at least 8 um
apart. With the 2 um halo of the other units, two facing banks were left 4 um
apart, and the router ended with a short on M4 in that channel, which then
stopped extraction in the final report. The sign-off table also reads the
extraction log of the final report and fails a unit in which a net touches
metal of another net, or in which extraction did not finish. The alignment
hook takes as a bank's halo the smallest of its blockages that encloses it,
because the placer can also tie channel blockages to a bank.

## Verification

The testbench is SystemVerilog with plain classes. Core models replay Spike
commit logs of the project's own RV64IM snippets and carry four injectable
faults, a dispatcher model issues seeded jobs, a DRAM model adds latency and
read errors, and network sinks flag any transfer of a granted core. Golden
signatures come from the commit logs through the reference model
(`dv/ref/cist_ref_pkg.sv`), never from the RTL. Every test runs in the
simulator and in Verilator at one cluster, on fixed seeds, with the bound
checkers on. Full-size runs use the simulator.

| Check | Result | Make target |
|---|---|---|
| Unit tests of register file, sequencer with fault manager, library fetch, ring head, cluster tester, core slice and wrapper | pass | `make test` |
| Top-level tests at one cluster (smoke, pass-through, AXI latency, image errors, resets, aborts, rotation, epochs, faults, wrapper, targets) | pass | `make test` |
| Fault campaign at 16 clusters: 16 permanent faults (4 of each kind) under 70% load | all 16 quarantined in their first epoch, none in the fault-free run | `make campaign` |
| Formal proofs (ownership, abort bound, slot accounting, FIFOs, exactly-once recording) | 25 of 25 | `make formal` |
| Line and branch coverage of `rtl/` in Verilator, unit and one-cluster top-level tests | 99.8% of lines, 99.2% of branches, 73 of 75 cover points | `make coverage` |
| Mutants (36 deliberate test bugs, 6 of them in the wrapper) | 33 killed, 3 proved equivalent | `make mutants` |
| Murphi models of the claim protocol and the buffer handoff | pass, with every switched-off rule failing as expected | `make model` |
| Equivalence of each unit's routed netlist with its RTL, 8 units at the 16-cluster parameters | 8 of 8 equivalent | `make pnr-eqv` |
| `t_smoke` and `t_wrapper_flow` on the one-cluster netlists, cell flip-flops at random start values | pass | `make gate-smoke` |
| One-cluster netlist started from X, control outputs checked in each of 20,000 cycles after reset | all known, but the run fails on unknown RAM enables in the first reset cycle (known issue) | `make gate-xreset` |

The fault campaign injects a permanent fault of each kind into four cores
on different clusters under 70% job load (`make campaign`, 16 clusters). The
table gives the cycles from the epoch open to the quarantine. "Runs passed"
counts passing runs of the faulty core before its quarantine, on snippets that
do not exercise the fault (the errant store on a snippet without stores).

| Fault | Cores | First failure and quarantine | Cycles to quarantine | Runs passed first |
|---|---|---|---|---|
| stuck write-back bit | 0, 17, 34, 51 | epoch 1 | 28,492 to 76,494 | 0 |
| wrong branch target | 4, 21, 38, 55 | epoch 1 | 28,498 to 209,932 | 0 |
| hang | 8, 25, 42, 59 | epoch 1 | 86,297 to 626,173 | 0 |
| errant store | 12, 29, 46, 63 | epoch 1 | 22,512 to 63,721 | 1 each |

The fault-free run on the same seed logged and quarantined nothing.

The review record in [doc/design_review.rst](doc/design_review.rst) names the
test or run that covers each finding.

## Known issues

| Item | Reason |
|---|---|
| RAM enables unknown at the first edge of reset | the scratch RAM of each core slice and the pass-map RAMs of the fault manager take their request from registers that the reset has not yet set, so the first reset cycle can start an access, and `gate-xreset` fails on the macro models' check. Qualifying both requests with `rst_ni` clears it |
| Area above the plan | one cluster with its four cores is about 53,000 cells against the plan's 45,000. The core slice holds two 32-byte line buffers and a registered header copy, and keeping register polarity adds an inverter after every flop |
| Analytic coverage model | the chain assumes exponential busy periods and predicts 99% of pairs after 1.31 M cycles where 1.54 M were measured. The Monte Carlo runs queue the jobs as the testbench does and predict 1.49 M |
| Loose cycle limits | the image builder sets 8 x retire count + 4000 cycles, 2.3 to 4.6 times the measured runs, which delays hang detection |
| Retry queue full | covered only by the reference model's self-test, because at the top level each window adds at most one retry |
| Two cover points not hit | a grant in the same cycle as a rotate command (`c_rotate_bind`) and a full retry queue (`c_retry_full`) have no test yet, so the `coverage` check fails and is listed in `dv/known_issues.lst` |
| Wrapper crossing after resets | the formal check of image token order finds a case in which a wrapper reset takes a stale confirmation of an ended clear and clears the write pointer while the reader runs, so a token can leave out of push order or a never-written slot can be handed over. The image CRC then marks the image bad. `formal-wrapper-cdc-order` fails |
| Testbench shortcuts | the core model finds its snippet by reading header word 0, and the job-loss test writes into the dispatcher model to replay one trace |
| Full-size top-level suite | `make test-full` takes about 45 minutes with the checkers on and is not in CI |
