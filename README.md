# Bonham-DLL

Bonham-DLL is a 100 Gbps data link layer for half-duplex sub-terahertz backhaul radios, in
SystemVerilog. It sits between four client classes on 512-bit AXI4-Stream and the baseband's
512-bit data port. Both ends of a link are this block. It carries client frames in bursts of
CRC-32-protected fragments under 16-way interleaved RS(255,k) coding at four rates, repeats lost
fragments selectively out of a 2 MiB store, acknowledges with compressed block ACKs, adapts the
code rate to the measured errors and delivers each class in order through a 2 MiB reorder store.

```
 class ports ─► bnh_ingress ─► bnh_txbuf ─► bnh_burst ─► bnh_irs_enc ─► baseband TX
  (AXI4-S)      frames to       2 MiB store  exchange,     16 x RS(255,k)
                fragments,      descriptors, planner,      encoders
                DRR scheduler   ACK scan     assembler
                                   ▲            ▲   ▲
                         peer ACK  │   own ACK  │   │ requested mode
 class ports ◄─ bnh_reorder ◄─ bnh_rxchk ◄─ bnh_irs_dec ◄─ bnh_hdr ◄─ baseband RX
  (AXI4-S)      per-class       CRC, dedup,  16 decoders    burst header
                order, credit   bitmap                      decode and strip
                              bnh_ack: builds our ACK section, parses the peer's
 bnh_la: adaptation from decoder, header and fragment statistics
 bnh_csr: APB registers, 64-bit counters, interrupts
```


## Documents

- `doc/interface.rst`: ports, burst format, protocol, resets and registers, the specification
- `doc/microarchitecture.rst`: units and the rules of their connections
- `doc/design_review.rst`: review findings and what covers them
- `doc/protocol_models.rst`: the rumur models and what they found
- `doc/verification.rst`: the proofs and the mutants
- `dv/tests/testplan.rst`: the test plan, its cover points and the measurements
- `dv/coverage/notes.rst`: the Verilator builds, what sets their size, and coverage
- `doc/signoff.rst`: unit layouts, routed-netlist equivalence and gate-level tests at the sign-off build
- `doc/known_issues.rst`: failing tests, missed targets and missing features
- `sw/bnh_regs.h`: register map for software
- `tools/README.rst`: which tool runs each step

## Commands

```
make lint                      # Verilator -Wall and slang on each build
make test                      # regression list
make test TEST=ack_loss SEED=7 BER=1e-4
make test PARAMS=min           # the regression rows of one build
make elab                      # elaboration rules: no latch, loop, undriven or multiply driven net
make formal                    # SymbiYosys proofs
make adapt                     # adaptive goodput against every fixed mode at four BERs, outside CI
make model                     # protocol models (rumur), outside CI
make mutants                   # every planted fault against its own test
make coverage                  # Verilator line and branch coverage, and the Verilator runs
make synth                     # full-size chip synthesis and timing, outside CI
make pnr                       # unit layouts at the sign-off build, both corners, equivalence, outside CI
make gl                        # sign-off netlist (gl-netlist), reset test and smoke test (gl-sim), outside CI
```

The builds are `min` (64 KiB, depth 8, one class), `default` and `max` (2 MiB, depth 16, four
classes), `small_deep` (64 KiB, depth 16, four classes), `large_shallow` (2 MiB, depth 8, two
classes) and `mid_three` (256 KiB, depth 8, three classes). The sign-off build of `make pnr` and
`make gl` is 64 KiB, depth 8, four classes.

CI runs `.ci/run`. The proofs start beside `make lint` and `make elab`; once lint and elab pass,
`make coverage`, `make mutants` and `make test` run side by side. The regression runs at a lower
priority, longest run first, so that its many short runs fill the cores that coverage (one long
chain of model builds and runs) and the planted faults leave idle. A regression row that a
planted-fault baseline has already run with the same test, seed, error rate and build, and passed,
takes that run's log. A last step merges the cover points of the coverage runs and of the regression
and fails when a point of the test plan was not hit or a report is missing. Each step prints its wall
and CPU seconds, and each simulation takes one thread on one CPU (`tools/`). The Verilator runs of the
top-level testbench (smoke, ber, reset_clk, ack_loss and expiry at `min` and `small_deep`) are the
rows of `make coverage`, which builds them with coverage and fails a run on a design assertion as
the regression does. The same runs without coverage are
`REGRESS_LIST=dv/tests/regress_verilator.list make test`.

We keep CI under 100 minutes on a machine of two cores and aim at 30 minutes on eight. The steps
took these times:

| Step | Last run before these changes, 8 cores: wall, CPU seconds | `taskset -c 0,1 bash .ci/run`, 2 cores: wall, CPU seconds | Expected CPU seconds on 2 cores |
|---|---|---|---|
| `make lint` (five builds, beside elab and the proofs) | 206, 270 | 969, 442 | 270 to 442 |
| `make elab` | 20, 7 | 90, 13 | 13 |
| `make formal` (beside lint and elab) | 689, 322 | 2,661, 507 | 322 |
| `make coverage` | 1,587, 5,836 | stopped, 2,269 spent | 5,836 |
| `make mutants` | 1,255, 1,327 | stopped, 746 spent | about 1,050 |
| `make test` (131 runs) | 1,484, 7,164 | stopped, 178 spent | about 4,900 |
| cover points of the test plan, merged | none | not reached | under 5 |
| all | | | about 12,400 |

The first column is `.ci/run` on a clean clone with an empty HOME, on the 8-core machine shared
with layout and simulation jobs. The second is `taskset -c 0,1 bash .ci/run` on a clean clone with an
empty HOME (`nproc` gives 2), taken before the regression list was reordered and before the
baseline rows and the cover-point merge were added, on the same 8-core machine while other jobs kept a
load average of 25 to 35 on it, so the two pinned cores gave the run a fraction of their time (lint
used 442 CPU seconds in 969 s) and its wall times do not stand for a 2-core machine of its own. Under
that load even the CPU seconds of the unchanged steps grew, by 1.6 times for lint and the proofs. That
run was stopped after 63 minutes, 47 of them in the side steps. Coverage had built part of its
models, the planted faults had run their 13 baselines and 11 of 30 rows, and the regression, at its
low priority against the other jobs, 9 short rows. No 8-core run was made after these changes.

The expected figures are therefore a projection from measured parts, not a measurement. The
regression and the planted faults run in the simulator, whose runs now stay on one CPU each: two
runs of `smoke` at `min` sharing two cores took 27 CPU seconds each against 37 and 38 before, so the
regression's 7,164 CPU seconds come to about 5,200, and about 300 less with the ten rows that the
planted-fault baselines run already. The planted faults' 1,327 come to about 1,050 the same way,
their proofs unchanged. Coverage, lint and the proofs are unchanged. About 12,400 CPU seconds
on two cores that never idle is about 103 minutes, short of the 100 aimed at. The regression at low
priority keeps both cores busy to its end, longest run first, so little is lost to an idle core. The
largest rows by the cycle counts of their `make test` runs are `adapt_goodput` (650,000 to 860,000
cycles at `default`), the three `relink_traffic` rows at `default` (about 450,000 each) and
`cw_fail_rate` (420,000 to 570,000 at `min`), by those counts more than half of the regression's CPU
time.

The Verilator models build at these times (`dv/coverage/notes.rst` has the causes of their size):
`min` with coverage 203 s and `small_deep` with coverage 309 s at eight jobs (`make coverage`), and
`default` without coverage 479 s wall, 960 CPU seconds at four jobs
(`SIM=verilator BUILD_ONLY=1 JOBS=4 PARAMS=default dv/scripts/run_test.sh`), on a loaded machine.

## Features that work

All eleven units are built and run end to end between two instances in the top-level testbench:
four classes with strict priority for class 0 and deficit round robin among the rest, byte-packed
class streams with held delimiters, fragments of 256 B to 4 KiB with CRC-32, selective
retransmission and SKIP on expiry out of a 2 MiB store, RS(255,249), RS(255,239) and RS(255,223)
with 16-way (or 8-way) interleaving, the Golay-coded burst and fragment headers, ACK sections in the
ALL, BITMAP and RANGES forms, per-class credit, link-up with epochs and restart, timeouts, ACK
requests and link-down, the hold limit on received bursts, adaptation of the mode and fragment
length from the measured errors, in-order delivery per class through the 2 MiB reorder store, APB
registers with 64-bit counters and interrupts, and reset of either clock domain alone.

## Measured results

Every figure was measured in the simulator or the named tool on this repository, with the make
target given. The regression runs each test at the seeds of `dv/tests/regress.list`.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Client goodput, 128 Gbps raw, 1.891 us preamble, 1 us turnaround, 1 MiB bursts, 1 KiB fragments, RS(255,239), BER 1e-4, bursts 2 to 5 | at least 100 Gbps | 104.96 Gbps, lowest of seeds 1 to 3 (105.18, 104.96, 105.24) | `make test TEST=goodput SEED=1 BER=1e-4` (seeds 1 to 3) |
| The same with the driver's example configuration (adaptive, four classes, lifetime 500 us) | at least 100 Gbps | 101.56 Gbps | `make test TEST=goodput_driver SEED=1 BER=1e-4` |
| Adaptive goodput against the best fixed mode, BER 1e-6, 1e-5, 1e-4, 1e-3 | at least 95 % at each | 96.8 %, 97.1 %, 99.9 %, 97.9 % (adaptive 105.67, 106.01, 109.04, 104.03 Gbps against 109.17, 109.12, 109.18 for RS(255,249) and 106.25 for RS(255,239)), one table from one RTL. The FEC-off run at 1e-3 fails its scoreboard check (listed) | `make adapt` |
| Mode after a step from 1e-6 to 1e-3, and goodput over bursts 5 to 12 after it | settled within 4 bursts on the best fixed mode at 1e-3 (RS(255,239)), at least 95 % of its goodput | settled from the third burst, 109.10 Gbps against 101.84 Gbps for RS(255,239) through the same step (107.1 %). The minimum build reaches 94.6 % (listed) | `make test TEST=adapt_step SEED=1` |
| Codeword failures and corrected symbols against the binomial law, each mode at 1e-4, 1e-3 and the highest BER it is counted at | within five standard deviations | every point within (table in the test plan) | `make test TEST=cw_fail_rate` (rows of the regression list) |
| ACK section ready after the burst's last beat, 16 errors in every RS(255,223) codeword, 1 MiB bursts, 256 B fragments, RANGES section with 255 ranges over 8,191 seqs | at most 384 cycles | 275 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_256 SEED=1` |
| The same with 1 KiB fragments | at most 384 cycles | 163 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_1k SEED=1` |
| IRS decode latency at t = 16, last input beat to last output beat | at most 128 cycles | asserted in every run | `make test TEST=irs_d16` |
| DRR at the smallest quantum (256 B) with 256 B fragments at 160 Gbps | every burst filled, a pick within 4 cycles of a request | 18 of 18 bursts filled, shares 0.143, 0.286, 0.571 for quanta 1:2:4; the pick bound is asserted in every run | `make test TEST=drr_min_quantum SEED=1` |
| Clock, whole chip at 2 MiB, depth 16, four classes, ASAP7 slow corner | 2,604 ps | met with 235 ps to spare by the layout estimate, 1.17 M cells, on the RTL before the latest receive-path and exchange changes; the sign-off build on the current RTL meets it with 171 ps (`make gl-netlist`) | `make synth` |
| Unit layouts at the sign-off build, both corners, equivalence | every unit passes | 16 layouts pass, every unit laid out whole or by its modules except the decoder's glue around its lanes (see Sign-off and the known issues) | `make pnr` |
| Gate level, sign-off netlist | reset test and smoke test pass | reset test passes on the whole netlist of the current RTL (34,536 flop checks, every control output known), smoke test not passed (memory, listed) | `make gl` |
| Line and branch coverage of the RTL | at least 90 % of each | 93.2 % of lines (2,532 of 2,716) and 94.6 % of branches (1,548 of 1,636), exclusions listed by the target; 11 of the 24 cover points of the test plan hit by its rows (the others by the regression's corner tests in the simulator) | `make coverage` |
| Planted faults | every row killed, at most two waived | 35 rows drawn, 30 with their line: 26 killed, 2 proved equivalent (m08, m17), 2 waived (m09, m32). m22 is killed only at the minimum build (listed) | `make mutants` |
| Proofs | every task decided and passing | every task passes (689 s in CI) | `make formal` |
| Regression | no unexpected failure | 131 runs, all passing but `adapt_step` at the minimum build and `ack_read_collide` at the default build, which fail and are listed (1,484 s, 7,098 CPU seconds in CI) | `make test` |

## Release

Version 1.0 is not declared. Every feature of the requirements is present and the known-issues
list holds no data corruption or hang, but the release checks are not all met: the gate-level smoke
test has not passed, the decoder's glue around its lanes is not laid out, and `adapt_step` at the
minimum build and the FEC-off run of `make adapt` at 1e-3 fail. `doc/known_issues.rst` lists each
with its reason.

## Known issues

See `doc/known_issues.rst`.
