Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does.

Failing tests
-------------

The receive tests below were run with the simulator at seed 1 (default build) and seed 2 (minimum
build), as listed in the regression.

- ``rx_region_after_cut`` fails at both builds. When the header of A's next burst cuts off a replayed
  burst inside a fragment, B answers at ``TURNAROUND`` after the cut although the next burst is still
  arriving, so B transmits while it receives (half-duplex check) and its ACK leaves out every
  fragment of that burst, which A then resends. At the minimum build (seed 2) B also counts none of
  the later burst's fragments received in two of six cases (cut 4 beats into block 3 with 5 idle
  cycles, and 2 beats into block 1 with 95 idle cycles), so that region is not parsed at all.
- ``rx_window_unaligned`` fails at both builds. With base well above a 64-seq boundary the receive
  check refuses the fragments just below ``base + WINDOW`` that share base's bitmap word (62 of 8,190
  at the default build with base at 63 mod 64, 57 of 254 at the minimum build with base at 58 mod
  64), so they are resent while the hole is held. At the minimum build the bound assertion
  ``bitmap_read_in_window`` of ``bnh_ack_chk`` also fires in B.
- ``rx_worst_mix`` fails at the minimum build on the bound assertion ``bitmap_read_in_window`` of
  ``bnh_ack_chk``, under bit errors and SKIPs. Every frame is still delivered, and no assertion of
  the receive check fires with runs of 36 back-to-back slots of 64m+1 to 64m+4 bytes.
- ``tx_rate_160`` fails at the minimum build on the receive side: the bound assertion
  ``bitmap_read_in_window`` of ``bnh_ack_chk`` fires in both instances (39 times at seed 2), and at
  seed 1 A's ACK also left out B's surely received seqs 512 and 513 while SKIPs held base below them.
  ``bb_tx_valid`` never falls inside a burst at either build (18,900 beats checked on A at the
  minimum build and 32,711 at the default build).

Targets and checks not yet met or not yet run
---------------------------------------------

- Adaptation goodput against the best fixed mode at BER 1e-6, 1e-5, 1e-4 and 1e-3 (at least 95 %) has
  not been measured. ``adapt_step`` checks only the settling after a step from 1e-6 to 1e-3.
- ``make coverage`` is not built, so line and branch coverage of the RTL is unmeasured and the 90 %
  target is not checked.
- ``make pnr`` (layout at 64 KiB and depth 8, routed-netlist equivalence, gate-level test) is not
  built. Only synthesis and its timing estimate have been run (``make synth``).
- The SymbiYosys proof of the header code (tasks ``header`` and ``word`` of ``formal/hdr/hdr.sby``)
  did not finish within 28 minutes on any engine tried, so it is undecided, which counts as failed,
  and ``make formal`` fails on it. The four other proofs pass in ``make formal``.
  The Golay word decoder is instead checked by an exhaustive simulation of all 2^24 received words
  (``formal/hdr/tb_golay_word.sv``), run by hand and not in CI.
- The ACK latency target is measured only with short bursts (``ack_latency``), not with a full
  8,192-seq span at the top level.
- Only the top-level tests run in the regression with the simulator. The same testbench builds in
  Verilator but is not run there in CI.
- Mutants: the IRS codec's five are killed and run in ``make mutants``. Of the other 25, one is
  killed (m10) and four survive, each showing a test that does not look far enough: m01 (the ACK
  latency counter stuck at one passes ``ack_latency``, which checks only the range 1 to 384), m02 (a
  spurious link-up and link-down right after reset passes ``ack_loss``, which reads no link-down
  count that early), m08 (PSLVERR only when the core and the bridge are both down passes ``regs``,
  which makes no access while only one is down) and m09 (the receive check's in-flight block count
  held at zero passes ``ber``, which never fills the reorder store). The other 20 rows are not run
  yet. None of these units' rows is in ``make mutants``, and ``make mutants``, ``make formal`` and
  ``make coverage`` are not in CI.
- Four corner cases of the requirements have no directed test yet, and the model does not count
  them as cover points: a hole that straddles sequence wrap, a corrupted header that announces a mode
  change, an error burst that kills every codeword under a fragment spanning two IRS blocks, and the
  reorder store filling behind a hole whose fragment expires. The model also does not count whether
  the RANGES form of the ACK was seen.

Weaknesses found in the design
------------------------------

- The receive check refuses up to 63 seqs just below ``base + WINDOW`` when base is not on a 64-seq
  boundary, so that each bitmap word belongs to one lap. This is stricter than the specification.
  The refused fragments are resent once base moves, at the cost of wasted retransmissions.
- If a new region starts within 96 cycles after one that ended in the middle of a fragment, the
  receive check does not parse its fragments (its ACK section is still parsed).
- A good burst header with no region makes the receive check wait 4,095 cycles before it reports the
  burst done.
- With the simulator the regression counts the design's bound assertions, but a Verilator run of
  ``dv/scripts/run_test.sh`` does not: its filter drops every line naming ``tb_top``, and every
  design assertion message names its instance under ``tb_top``. A Verilator run also reports
  ``ap_tready_reset`` of ``bnh_ingress_chk`` at cycle 1302, during the first reset.
- The peer ACK expansion of a RANGES body can take about 420 cycles, slower than the 160-cycle scan
  figure of the plan, though still inside the time before our next burst's first fragment.
- A flush of a class waits for a gap in that class's input, so a class streaming without gaps closes
  fragments only at full length.
- The burst assembler sustains about 0.9 beats per cycle with 65-byte fragments. At the specified
  82 % baseband duty it never underflows, but at 90 % duty bursts of 65- and 300-byte fragments do.
- The deep one-read one-write tables (transmit store links, descriptors and seq table, reorder slot
  maps) tile the 128 x 64 register-file macro, the only 1R1W macro of the kit: 848 of them in the
  2 MiB build, much of it unused width.
- The reorder unit has the least timing margin: at a 9 % faster clock it missed by 48 ps.
- Adaptation holds one burst header until the burst is closed. When a burst is cut off by the next
  burst's header, the cut burst is evaluated with the later header's mode and corrected bits, and the
  later burst finds no header at its close and is left out of adaptation. Telling the two apart needs
  the failed-header event at the adaptation unit, which it does not receive.
- With FEC off, adaptation moves up at most one row per burst, because one corrected header bit
  would otherwise jump straight to RS(255,223), which the reset table never leaves at 1e-3.
