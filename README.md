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
- `doc/signoff.rst`: unit layouts, routed-netlist equivalence, synthesis and gate-level tests
- `doc/known_issues.rst`: missed targets, checks not run and weaknesses
- `sw/bnh_regs.h`: register map for software
- `tools/README.rst`: which tool runs each step

## Commands

```
make lint                      # Verilator -Wall and slang on each build
make test                      # CI's regression list: every test once, every build at least once
make test LIST=full            # the full regression list, outside CI, run whole before a release
make test TEST=ack_loss SEED=7 BER=1e-4
make test PARAMS=min           # the regression rows of one build
make elab                      # elaboration rules: no latch, loop, undriven or multiply driven net
make formal                    # SymbiYosys proofs, and the cover points their cover tasks reach
make adapt                     # adaptive goodput against every fixed mode at four BERs, outside CI
make model                     # protocol models (rumur), outside CI
make mutants                   # every planted fault against its own test
make coverage                  # Verilator line and branch coverage, and the cover points with those of the last make test and make formal
make synth                     # full-size chip synthesis and timing, outside CI
make pnr                       # unit layouts at the sign-off build, both corners, equivalence, outside CI
make gl                        # sign-off netlist (gl-netlist), reset test and smoke test (gl-sim), outside CI
make irs-enc                   # HARQ unit testbenches, each at two builds: the encoder's redundancy values
make harq-crc harq-kept harq-patch harq-rx harq-rx-req   # the receiver's parts and the receiver
make txbuf-harq rxchk-harq reorder-harq burst-harq      # the HARQ changes of the older units
make test TEST=harq_replay     # a unit testbench as a regression row (also harq_tx, harq_rx, ...)
make test TEST=harq_recover    # a top-level HARQ test (harq_*, doc: dv/tests/testplan.rst)
```

The builds are `min` (64 KiB, depth 8, one class), `default` and `max` (2 MiB, depth 16, four
classes), `small_deep` (64 KiB, depth 16, four classes), `large_shallow` (2 MiB, depth 8, two
classes) and `mid_three` (256 KiB, depth 8, three classes). The sign-off build of `make pnr` and
`make gl` is 64 KiB, depth 8, four classes.

CI runs `.ci/run`: the proofs beside `make lint` and `make elab`, then `make coverage`, `make
mutants` and `make test` side by side, and a last step that merges the cover points of the coverage
runs, the regression and the proofs. Each step prints its wall and CPU seconds. CI must finish
within 100 minutes on two cores, aims at 30 minutes on eight and at most 10,000 CPU seconds over
its steps. `make test` in CI runs CI's list (144 rows: every test once but three that repeat a
cheaper row's check, every build at least once, the HARQ unit testbenches at two builds, and
`harq_recover` at `small_deep` in Verilator). A test runs there at the default build only where it
measures a target or needs the 2 MiB sizes, and otherwise at `min` or, with four classes,
`small_deep`. The full list (288 rows) runs with `make test LIST=full` outside CI. `make coverage`
builds one top-level model, at `min`, and the decoder's testbench at depth 8.

The runs below were made on clean clones with an empty HOME and no other job of ours on the
machine: on all eight cores of the tree with the registered unit ports (the commits after it change
documents only), and pinned to two cores of an earlier tree, before that change, which was not run
again on two cores. Both passed. On eight cores the run took 40 minutes, over the 30 aimed at, and
17,194 CPU seconds over its steps, over the 10,000 allowed. The same tests of the earlier and the
current tree, run one after the other on the same machine, took the same CPU time within 7 %
(`ack_scale_1k` 140 and 144 s, `smoke` 55 and 51 s), so the rise from the earlier run's 10,625
lies with the machine on that day and not with the RTL (known issues). On two cores the earlier
tree took 86 minutes, within the 100 allowed, with 10,279 CPU seconds.

| Step | 8 cores (`bash .ci/run`): wall, CPU seconds | 2 cores (`taskset -c 0,1 bash .ci/run`), earlier tree: wall, CPU seconds |
|---|---|---|
| `make lint` (five builds and the HARQ units) | 234, 639 | 285, 395 |
| `make elab` | 34, 33 | 50, 16 |
| `make formal` (beside lint and elab) | 769, 891 | 820, 460 |
| `make mutants` | 1,085, 2,546, passed | 2,330, 1,568, passed |
| `make coverage` | 1,348, 3,698, passed | 2,460, 2,559, passed |
| `make test` | 2,181, 9,387 (145 runs, no unexpected failure, `harq_recovery_1e3` known) | 4,885, 5,281 (145 runs, no unexpected failure) |
| cover points merged | 0, 0 (every point hit) | 0, 0 (every point hit) |
| whole run | 2,414 s (40 minutes), 17,194 CPU seconds, passed | 5,170 s (86 minutes), 10,279 CPU seconds, passed |

## Features that work

All eleven units of release 1.0 are built and run end to end between two instances in the top-level testbench:
four classes with strict priority for class 0 and deficit round robin among the rest, byte-packed
class streams with held delimiters, fragments of 256 B to 4 KiB with CRC-32, selective
retransmission and SKIP on expiry out of a 2 MiB store, RS(255,249), RS(255,239) and RS(255,223)
with 16-way (or 8-way) interleaving, the Golay-coded burst and fragment headers, ACK sections in the
ALL, BITMAP and RANGES forms, per-class credit, link-up with epochs and restart, timeouts, ACK
requests and link-down, the hold limit on received bursts, adaptation of the mode and fragment
length from the measured errors, in-order delivery per class through the 2 MiB reorder store, APB
registers with 64-bit counters and interrupts, and reset of either clock domain alone.

Incremental-redundancy HARQ is built end to end and runs between the two instances when
`FEC.HARQ` is set at both ends (`STATUS.HARQ` shows it): the decoder keeps failed and, at
RS(255,249), suspect codewords as their syndromes, the receive check holds the fragments over them,
the request section names the kept codewords and held seqs, the sender answers with one IR entry of
16 redundancy values per codeword in its next burst, and the receiver combines, decodes again,
patches the held payloads in the reorder store, updates their CRCs by linearity and delivers or
releases them. Thirteen units now make the block: the HARQ sender `bnh_harq_tx` and receiver
`bnh_harq_rx` joined the eleven. With HARQ off the block behaves as release 1.0. The HARQ targets
of goodput at 5e-4 and of the replay rate are met. The recovery target at 1e-3 is missed at seed
1: its codewords are all recovered and no fragment is sent again, but its goodput of 103.28 Gbps
falls below the 105.61 Gbps of HARQ off, because of the held fragments that wait at its window's
edges (`doc/known_issues.rst`); seeds 2 and 3 meet it. The HARQ closure is not finished: gate level
and the adaptation target with HARQ on are not done. No path runs combinationally
from one unit's input to its output, so every unit layout meets the sign-off constraints, and the
full-size synthesis meets the clock.

## Measured results

Every figure was measured in the simulator or the named tool, with the make target given, on the
current RTL unless its row says otherwise. The gate-level row was measured on the release 1.0 RTL.
The rows of adaptation, the binomial check and the replay rate were measured before this
revision's registered handshakes between the units and the earlier fixes to the APB bridge, the
burst unit's answer, the decoder's kept mark and the receive check's cut counting, and their figures
were not taken again; the second and third seeds of the goodput row and the second of the HARQ
goodput row were measured on earlier RTL as well. The regression runs each test at the seeds of
`dv/tests/regress.list`.

| Figure | Target | Result | Make target |
|---|---|---|---|
| Client goodput, 128 Gbps raw, 1.891 us preamble, 1 us turnaround, 1 MiB bursts, 1 KiB fragments, RS(255,239), BER 1e-4, bursts 2 to 5 | at least 100 Gbps | 105.30 Gbps at seed 1; seeds 2 and 3 gave 105.25 and 105.25 on earlier RTL | `make test TEST=goodput SEED=1 BER=1e-4` (seeds 1 to 3) |
| The same with the driver's example configuration (adaptive, four classes, lifetime 500 us) | at least 100 Gbps | 102.02 Gbps | `make test TEST=goodput_driver SEED=1 BER=1e-4` |
| Adaptive goodput against the best fixed mode, BER 1e-6, 1e-5, 1e-4, 1e-3 | at least 95 % at each | 98.3 %, 97.3 %, 97.9 %, 97.4 % (adaptive 109.21, 106.42, 109.03, 104.24 Gbps against 111.08 for FEC off, 109.37 and 111.35 for RS(255,249), 107.06 for RS(255,239)), every fixed mode measured at every BER in one run | `make adapt` |
| Mode after a step from 1e-6 to 1e-3, and goodput over bursts 5 to 12 after it | settled within 4 bursts on the best fixed mode at 1e-3 (RS(255,239)), at least 95 % of its goodput | settled from the second burst, 109.44 against 110.02 Gbps (99.5 %); the minimum build (seed 2) settled from the second burst, 15.89 against 16.12 Gbps (98.6 %), on earlier RTL | `make test TEST=adapt_step SEED=1` |
| Codeword failures and corrected symbols against the binomial law, each mode at 1e-4, 1e-3 and the highest BER it is counted at | within five standard deviations | every point within (table in the test plan) | `make test LIST=full` (the `cw_fail_rate` rows; CI runs seed 1 at 1e-3 at `min`) |
| ACK section ready after the burst's last beat, 16 errors in every RS(255,223) codeword, 1 MiB bursts, 256 B fragments, RANGES section with 255 ranges over 8,191 seqs | at most 384 cycles | 272 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_256 SEED=1` |
| The same with 1 KiB fragments | at most 384 cycles | 164 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_1k SEED=1` |
| IRS decode latency at t = 16, last input beat to last output beat | at most 128 cycles | asserted in every run | `make test TEST=irs_d16` |
| DRR at the smallest quantum (256 B) with 256 B fragments at 160 Gbps | every burst filled, a pick within 4 cycles of a request | 18 of 18 bursts filled, shares 0.143, 0.286, 0.571 for quanta 1:2:4; the pick bound is asserted in every run | `make test TEST=drr_min_quantum SEED=1` |
| Clock, whole chip at 2 MiB, depth 16, four classes, ASAP7 slow corner | 2,604 ps | met with 203 ps to spare by the layout estimate, 1,690,021 cells (`tools/synth_summary.txt`); the netlist's own timing, longer wires and no repair, still shows two multiplier paths of the HARQ receiver short at this size (known issues) | `make synth` |
| Unit layouts at the sign-off build, both corners, equivalence, on the current RTL and constraints (both delays of a clk port from the clock's arrival at a register of the unit, unit port budgets of half a period on each side, clk and pclk paths bounded to one period) | every unit passes | all 20 rows pass every check in one `make pnr`: no router DRC violation, no unrouted net, every routed netlist proved equal to its RTL; worst setup slack at WC +72.2 ps (registers), +78.6 (ACK unit), +89.6 (burst unit), the whole decoder flat at `IRS_DEPTH=8` (379,458 cells and 22 macros) +112.6, the HARQ receiver (355,366 cells and 32 macros) +187.6, its equivalence check about 10 minutes on three threads; worst hold at BC +3.7 ps (ingress) and +4.2 (reorder store, whose row repairs hold to 25 ps). The top's own glue between the units is laid out in no row (known issues); `doc/signoff.rst` has every row | `make pnr` (`make pnr-UNIT` for each row) |
| Gate level, sign-off netlist (release 1.0 RTL) | reset test and smoke test pass | both pass: reset from an unknown start with 35,630 flop checks and every control output known; smoke test with the netlist as instance A, 81,032 cycles, 100 frames each way on four classes, no scoreboard error or design assertion failure (in Verilator, `tools/README.rst` says why) | `make gl` |
| Line and branch coverage of the RTL, the HARQ units included | at least 90 % of each, every cover point of the test plan | 92.2 % of lines (4,054 of 4,399) and 93.9 % of branches (2,506 of 2,668), one top-level model at `min` and the decoder's testbench at depth 8 (`dv/coverage/notes.rst` gives the earlier per-unit figures); the merge of the cover points with the regression's and the proofs' is CI's last step | `make coverage` |
| Planted faults | every row killed, at most two waived | 46 rows drawn, 36 with their line (the lines of m08 and m17 are gone): 31 killed, 2 proved equivalent (m38, m46), 2 waived (m09, m32), 1 open and listed (m39 on the HARQ sender), missed | `make mutants` |
| Proofs | every task decided and passing | every task passes, with the HARQ held queue (14 cycles) and the reorder store's held slots (18 cycles) as bounded tasks with cover tasks; bounded tasks state their depth (`doc/verification.rst`) | `make formal` |
| HARQ goodput, BER 5e-4, RS(255,249) fixed, HARQ at both ends, bursts 3 to 10, setup of the goodput row above | at least 105 Gbps, HARQ off at the same seed beside it | 106.94 Gbps at seed 1 (HARQ off 74.10 Gbps); seed 2 (106.52, HARQ off 62.42) was measured on earlier RTL | `make test TEST=harq_goodput_5e4` (seeds 1 and 2) |
| HARQ recovery, BER 1e-3, RS(255,239) fixed | at least 99 % of failed codewords recovered, resends at most 10 % of HARQ off, goodput not below HARQ off | 100 % (18 of 18 failed codewords recovered), 0 fragments sent again against 81 with HARQ off; goodput missed at seed 1, 103.28 Gbps against 105.61, by the edges of its window (known issues), met at seeds 2 and 3 (105.37 against 104.82, 102.37 against 100.66; `SEED=2`, `SEED=3`) | `make test TEST=harq_recovery_1e3` |
| HARQ replay rate, patch writes and CRC updates included, receive stream running | one kept codeword per 36 cycles or better at t = 3 and 8, per 52 at t = 16 | replay decoder alone 32.00, 33.00 and 49.00 cycles per codeword at t = 3, 8 and 16 with the patch side always ready, up to 34.53 at t = 8 with it ready half the time; the HARQ receiver with patch writes and CRC updates and the patch port ready in half the cycles 30.27 to 31.13, 32.79 to 33.40 and 48.40 to 49.00 (worst of each build, seeds 1 to 3, both builds); met, but only while the reorder store takes a patch in about a third of the cycles or more (known issues) | `make test TEST=harq_replay`, `make harq-rx SEED=1` (2, 3) |
| Regression | no unexpected failure | CI's list, 144 rows (145 runs): every row passed but `harq_recovery_1e3` at seed 1 (its goodput comparison, listed in the known issues); the five tests of the full list that drive link-downs, register writes and ready patterns across the handshakes between the units (`ldn_decision`, `tight_pace`, `live_fec`, `live_link`, `harq_ldn_replay`) pass at seeds 1 and 2; the full list was not run whole on the current RTL | `make test`, `make test LIST=full` |

## Release

Version 1.0 is declared (tag `v1.0`). It holds every feature of the requirements, and at release
every target of the requirements was met at the default build, the regression had no failing test,
every row of `make pnr` and both tests of `make gl` passed, and the known-issues list held no data
corruption or hang. Since then the main branch carries incremental-redundancy HARQ, built end to
end, the adaptation fix for a late section failure, and fixes to the APB bridge's reset crossings,
a LINK_EN clear undone within a burst, the answer after a cut burst, HARQ at a link-down, the kept
mark of a beat shared by two blocks and the counts of a cut FEC-off burst. Version 1.1 (HARQ) is
not declared: one planted fault is open, gate level was not run on the current RTL, the HARQ
recovery row's goodput comparison misses at seed 1, and the adaptation target and every
requirement target with HARQ on were not measured (`doc/known_issues.rst`).

## Known issues

See `doc/known_issues.rst`.
