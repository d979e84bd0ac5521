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
```

CI runs `.ci/run`, which calls `make lint test elab`.

## Status

The specification, package, wrappers, register block and protocol models are in place. The units
and their results are listed below as they pass.

## Known issues

See `doc/known_issues.rst`.
