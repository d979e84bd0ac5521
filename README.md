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
make coverage                  # Verilator line and branch coverage, and the cover points with those of the last make test and make formal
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
takes that run's log. A last step merges the cover points of the coverage runs, of the regression and
of the proofs' cover tasks, and fails when a point of the test plan was not hit or a report is
missing. Each step prints its wall and CPU seconds, and each simulation takes one thread on one CPU (`tools/`). The Verilator runs of the
top-level testbench (smoke, ber, reset_clk, ack_loss and expiry at `min` and `small_deep`) are the
rows of `make coverage`, which builds them with coverage and fails a run on a design assertion as
the regression does. The same runs without coverage are
`REGRESS_LIST=dv/tests/regress_verilator.list make test`.

CI must finish within 100 minutes on a machine of two cores and aims at 30 minutes on eight. It
does not yet meet either (listed). The last runs, each on a clean clone with an empty HOME on this
8-core machine, took these times:

| Step | `taskset -c 2-7 bash .ci/run` (`nproc` 6): wall, CPU seconds | `taskset -c 0,1 bash .ci/run` (`nproc` 2): wall, CPU seconds |
|---|---|---|
| `make formal` (beside lint and elab) | 308, 416 | 1,155, 483 |
| `make lint` (five builds) | 160, 394 | 346, 414 |
| `make elab` | 14, 11 | 38, 12 |
| `make mutants` | 1,463, 1,659 | 3,514, 1,793 |
| `make coverage` | 3,099, 7,542 | stopped after 82 minutes, its four models built and 8 of its 12 runs done |
| `make test` | stopped at about 4,740 s wall with 148 of its 151 rows done and passing but `adapt_step` at `min` (listed), 10,958 CPU seconds by the rows' own counts; the other three rows and the cover-point merge were then run on the same tree (below) | stopped after 82 minutes, 5 rows done |
| cover points merged | run by hand on the same tree, see below | not reached |

Both runs were made side by side, each pinned to its own cores, with `make adapt` and layouts at
the lowest priority on the six cores of the first, and both were stopped together at 82 minutes by
one signal meant for the 2-core run alone. In both, the regression list held 74 of its rows twice
(the same test, seed and build), which has since been mended, so their test steps ran about half as
many rows again as the list now holds. On the 6-core run the steps add up to about 20,980 CPU
seconds (the test step by its rows), which would be about 175 minutes on two cores that never idle.
The CPU seconds grow under load: the same lint took 270 CPU seconds in a run on a quiet machine and
394 here, and coverage 5,836 against 7,542.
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
| Adaptive goodput against the best fixed mode, BER 1e-6, 1e-5, 1e-4, 1e-3 | at least 95 % at each | 96.8 %, 97.2 %, 98.9 %, 97.9 % (adaptive 105.67, 106.10, 107.95, 104.03 Gbps against 109.21, 109.16, 109.18 for RS(255,249) and 106.25 for RS(255,239)); every fixed mode, FEC off included, measured at every BER, one table from one run on the current RTL | `make adapt` |
| Mode after a step from 1e-6 to 1e-3, and goodput over bursts 5 to 12 after it | settled within 4 bursts on the best fixed mode at 1e-3 (RS(255,239)), at least 95 % of its goodput | settled from the third burst, 109.10 Gbps against 101.84 Gbps for RS(255,239) through the same step (107.1 %). The minimum build settles from the second burst and reaches 94.6 % (listed, cause traced) | `make test TEST=adapt_step SEED=1` |
| Codeword failures and corrected symbols against the binomial law, each mode at 1e-4, 1e-3 and the highest BER it is counted at | within five standard deviations | every point within (table in the test plan) | `make test TEST=cw_fail_rate` (rows of the regression list) |
| ACK section ready after the burst's last beat, 16 errors in every RS(255,223) codeword, 1 MiB bursts, 256 B fragments, RANGES section with 255 ranges over 8,191 seqs | at most 384 cycles | 275 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_256 SEED=1` |
| The same with 1 KiB fragments | at most 384 cycles | 163 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_1k SEED=1` |
| IRS decode latency at t = 16, last input beat to last output beat | at most 128 cycles | asserted in every run | `make test TEST=irs_d16` |
| DRR at the smallest quantum (256 B) with 256 B fragments at 160 Gbps | every burst filled, a pick within 4 cycles of a request | 18 of 18 bursts filled, shares 0.143, 0.286, 0.571 for quanta 1:2:4; the pick bound is asserted in every run, and `sched_busy_visit` (default, `small_deep`) reaches a busy visited class beside other candidates | `make test TEST=drr_min_quantum SEED=1` |
| Clock, whole chip at 2 MiB, depth 16, four classes, ASAP7 slow corner | 2,604 ps | met with 235 ps to spare by the layout estimate, 1.17 M cells, on the RTL before the latest receive-path and exchange changes; the sign-off build on the current RTL meets it with 171 ps (`make gl-netlist`) | `make synth` |
| Unit layouts at the sign-off build, both corners, equivalence | every unit passes | 17 layouts pass, every unit laid out whole, the decoder flat at `IRS_DEPTH=8` (334,960 cells and 16 macros, 1,993 hold buffers, setup met by 774.9 ps at WC); the client and baseband ports now take the clock tree's arrival as the reference of their minimum delays, which took ingress from 46,248 to 4,630 hold buffers. Three rows (ingress, ACK, reorder) are not yet on the current RTL and constraints (listed) | `make pnr` |
| Gate level, sign-off netlist | reset test and smoke test pass | reset test passes on the whole netlist of the current RTL (34,536 flop checks, every control output known), smoke test not passed (memory, listed) | `make gl` |
| Line and branch coverage of the RTL | at least 90 % of each, every cover point of the test plan | 93.2 % of lines (2,559 of 2,745) and 94.7 % of branches (1,574 of 1,662), exclusions listed by the target; all 24 cover points of the test plan hit by the coverage runs and the regression together, merged in CI (`python3 dv/coverage/points.py merge build/cov build/regress build/formal` after `make test` and `make formal`); the design point of the ACK builder's bitmap read meeting a receive-side access, now required as well, is reported by every run and hit by none (listed), and is hit by the cover task of the proof `rxchk_bitmap` | `make coverage` |
| Planted faults | every row killed, at most two waived | 35 rows drawn, 30 with their line: 26 killed, 2 proved equivalent (m08, m17), 2 waived (m09, m32). m22 is killed at the default build by `cq_full_other_class`, on a class other than the last | `make mutants` |
| Proofs | every task decided and passing | every task passes (689 s in CI); with the receive bitmap proof `rxchk_bitmap` added since, the whole target passes in 479 s wall on the loaded 8-core machine, 98 s of it in the three tasks of `rxchk_bitmap` side by side (142 process seconds), whose word check is bounded at 9 cycles | `make formal` |
| Regression | no unexpected failure | 151 runs, all passing but `adapt_step` at the minimum build, which fails and is listed (the CI run described above) | `make test` |

## Release

Version 1.0 is not declared. Every feature of the requirements is present and the known-issues
list holds no data corruption or hang, but the release checks are not all met: the gate-level smoke
test has not passed, three layout rows are not on the current RTL and constraints, `adapt_step` at
the minimum build fails by a small margin, and CI does not meet its time limits.
`doc/known_issues.rst` lists each with its reason.

## Known issues

See `doc/known_issues.rst`.
