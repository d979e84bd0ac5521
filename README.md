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
- `dv/tests/testplan.rst`: the test plan and its cover points
- `doc/signoff.rst`: unit layouts, routed-netlist equivalence and gate-level tests at the sign-off build
- `doc/known_issues.rst`: failing tests, missed targets and missing features
- `sw/bnh_regs.h`: register map for software
- `tools/README.rst`: which tool runs each step

## Commands

```
make lint                      # Verilator -Wall and slang on each build
make test                      # regression list
make test TEST=smoke SEED=7 BER=1e-4 PARAMS=min
make elab                      # elaboration rules: no latch, loop, undriven or multiply driven net
make model                     # protocol models (rumur), outside CI
make formal                    # SymbiYosys proofs, outside CI
make mutants                   # planted faults of the units whose rows are enabled, outside CI
make synth                     # full-size chip synthesis and timing, outside CI
make pnr                       # unit layouts at the sign-off build, both corners, equivalence, outside CI
make gl                        # sign-off netlist: reset test from unknown state and smoke test, outside CI
```

CI runs `.ci/run`, which calls `make lint test elab`.

## Features that work

All eleven units are built and run end to end between two instances in the top-level testbench:
four classes with strict priority for class 0 and deficit round robin among the rest, byte-packed
class streams with held delimiters, fragments of 256 B to 4 KiB with CRC-32, selective
retransmission and SKIP on expiry out of a 2 MiB store, RS(255,249), RS(255,239) and RS(255,223)
with 16-way (or 8-way) interleaving, the Golay-coded burst and fragment headers, ACK sections in the
ALL, BITMAP and RANGES forms, per-class credit, link-up with epochs and restart, timeouts, ACK
requests and link-down, the hold limit on received bursts, adaptation of the mode from the measured
errors, in-order delivery per class through the 2 MiB reorder store, APB registers with 64-bit
counters and interrupts, and reset of either clock domain alone.

## Measured results

| Figure | Target | Result | Make target |
|---|---|---|---|
| Client goodput, 128 Gbps raw, 1.891 us preamble, 1 us turnaround, 1 MiB bursts, 1 KiB fragments, RS(255,239), BER 1e-4, bursts 2 to 5 | at least 100 Gbps | 105.84 Gbps | `make test TEST=goodput SEED=1 BER=1e-4` |
| ACK section ready after the burst's last beat, every codeword with 16 errors | at most 384 cycles | 120 cycles (ACK_LAT_WORST) | `make test TEST=ack_latency SEED=1` |
| Mode after a step from 1e-6 to 1e-3 | settled within 4 bursts | settled from the first burst after the step, on RS(255,239) | `make test TEST=adapt_step SEED=1` |
| IRS decode latency at t = 16, last input beat to last output beat | at most 128 cycles | asserted in every run | `make test TEST=irs_d16` |
| Clock, whole chip at 2 MiB, depth 16, four classes, ASAP7 slow corner | 2604 ps | met with 197 ps to spare, 1.06 M cells | `make synth` |
| Regression | no unexpected failure | 43 runs, none failing | `make test` |

The goodput and ACK latency figures come from the simulator runs listed in `dv/tests/regress.list`.
The ACK latency run uses short bursts, so it does not exercise a full 8,192-seq span.

## Known issues

See `doc/known_issues.rst`.
