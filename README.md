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
make mutants                   # planted faults of the units whose rows are enabled, outside CI
make coverage                  # Verilator line and branch coverage, outside CI
make synth                     # full-size chip synthesis and timing, outside CI
make pnr                       # unit layouts at the sign-off build, both corners, equivalence, outside CI
make gl                        # sign-off netlist: reset test from unknown state and smoke test, outside CI
```

The builds are `min` (64 KiB, depth 8, one class), `default` and `max` (2 MiB, depth 16, four
classes), `small_deep` (64 KiB, depth 16, four classes), `large_shallow` (2 MiB, depth 8, two
classes) and `mid_three` (256 KiB, depth 8, three classes). The sign-off build of `make pnr` and
`make gl` is 64 KiB, depth 8, four classes.

CI runs `.ci/run`, which calls `make lint` beside `make elab`, then `make formal` beside
`make test`. The Verilator runs of the top-level tests (`REGRESS_LIST=dv/tests/regress_verilator.list
make test`), `make coverage` and `make mutants` run outside CI. The C++ build of the two-instance
testbench in Verilator took over an hour at two jobs on this machine, with or without coverage, and
the mutant rows of the units other than the IRS codec need about 60 top-level simulations of 4 to
10 minutes each.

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
| Client goodput, 128 Gbps raw, 1.891 us preamble, 1 us turnaround, 1 MiB bursts, 1 KiB fragments, RS(255,239), BER 1e-4, bursts 2 to 5 | at least 100 Gbps | 105.61 Gbps, lowest of seeds 1 to 3 (105.85, 105.61, 105.66) | `make test TEST=goodput SEED=1 BER=1e-4` (seeds 1 to 3) |
| The same with the driver's example configuration (adaptive, four classes, lifetime 500 us) | at least 100 Gbps | 102.77 Gbps | `make test TEST=goodput_driver SEED=1 BER=1e-4` |
| Adaptive goodput against the best fixed mode, BER 1e-6, 1e-5, 1e-4, 1e-3 | at least 95 % at each | 98.1 %, 97.3 %, 101.2 %, 100.0 % (adaptive 109.50, 106.87, 107.03, 99.40 Gbps). The adaptive runs follow the last change of the adaptation unit, and the fixed-mode runs, which that unit does not steer, come from before it | `make adapt` |
| Mode after a step from 1e-6 to 1e-3 | settled within 4 bursts | on RS(255,239) from the third burst after the step | `make test TEST=adapt_step SEED=1` |
| ACK section ready after the burst's last beat, 16 errors in every RS(255,223) codeword, 1 MiB bursts, 256 B fragments, RANGES section with 255 ranges over 8,191 seqs | at most 384 cycles | 272 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_256 SEED=1` |
| The same with 1 KiB fragments | at most 384 cycles | 163 cycles (ACK_LAT_WORST) | `make test TEST=ack_scale_1k SEED=1` |
| IRS decode latency at t = 16, last input beat to last output beat | at most 128 cycles | asserted in every run | `make test TEST=irs_d16` |
| DRR at the smallest quantum (256 B) with 256 B fragments at 160 Gbps | every burst filled | 18 of 18 bursts filled, shares 0.143, 0.286, 0.572 for quanta 1:2:4 | `make test TEST=drr_min_quantum SEED=1` |
| Clock, whole chip at 2 MiB, depth 16, four classes, ASAP7 slow corner | 2,604 ps | met with 226 ps to spare by the layout estimate, 1.17 M cells | `make synth` |
| Unit layouts at the sign-off build, both corners, equivalence | every unit passes | 13 layouts pass (see Sign-off), the transmit store, receive check and ACK builder do not yet, 7 modules not laid out | `make pnr` |
| Proofs | every task decided and passing | every task passes (689 s in CI) | `make formal` |
| Regression | no unexpected failure | 105 runs, none failing unexpectedly, `irq_sources` failing and listed (942 s in CI) | `make test` |

## Release

Version 1.0 is not declared yet. The features of the requirements are all present and the
known-issues list holds no data corruption or hang, but the release checks are not all met: `make
pnr` does not pass for every unit, the gate-level smoke test has not finished, and line and branch
coverage has no figure for the top level. `doc/known_issues.rst` lists each with its reason.

## Known issues

See `doc/known_issues.rst`.
