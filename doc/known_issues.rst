Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does. The failing tests of ``dv/tests/regress.list``
are listed under Failing tests.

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
- The ACK latency target is met at full scale: with 1 MiB bursts and 16 symbol errors in every
  codeword, the worst ``ACK_LAT_WORST`` of B was 277 cycles with 256 B fragments, after the
  RS(255,223) burst that filled the 8,192-seq window and whose section was RANGES with 255 ranges
  (``make test TEST=ack_scale_256 PARAMS=default``), and 163 cycles with 1 KiB fragments
  (``ack_scale_1k``). ``ack_scale_256`` still fails for the reasons under Failing tests.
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

Failing tests
-------------

- ``seq_wrap`` fails at ``PARAMS=min`` (seed 2) on the design's own ACK checker. With a hole at seq
  65535 and seqs past 0 resolved, the assertion ``bitmap_read_in_window`` of B's ACK checker fails
  193 times, from cycle 781,775 to cycle 972,620, about once for every RANGES section built while the
  hole stands, until the SKIP of 65535 closes it. The sections on air are what the model expects,
  and every frame is delivered. The default build (seed 1) passes.
- ``newer_scan`` fails at ``PARAMS=min`` (seed 2) on the same assertion of B's ACK checker, once, at
  cycle 39,742, after single fragments were lost with FEC off. Every model and scoreboard check
  passes, and the default build (seed 1) passes.
- ``scan_after_ack`` fails at ``PARAMS=min`` (seed 2) on the same assertion, once, at cycle 28,808,
  after one fragment was lost with FEC off. Every model and scoreboard check passes, and the default
  build (seed 1) passes.
- ``ack_scale_256`` fails (default build, seed 1) because A does not take retransmissions first at
  the shortest turnaround (384 cycles). After the RANGES section that reported a whole lost 1 MiB
  burst (3,590 missing seqs), A's next burst (ending at cycle 123,532) began with 12 new fragments,
  then resent 3,578 seqs and left the last 12 for the burst after. After a BITMAP section with 132
  missing seqs over 3,553, the next burst (ending at cycle 216,739) began with new seqs 18977 to
  18979, then resent the 132, and sent 18977 to 18979 again later in the same burst. After the
  RANGES section with 255 ranges over 8,191 seqs, A's next burst (ending at cycle 228,925) carried
  none of the 255 missing seqs, although its window was full and the burst held only 76 bytes, and
  the burst after it carried all 255. The specification requires the retransmission queue of a full
  window within 160 cycles of the section's CRC check, candidates before new fragments, and no
  fragment twice in one burst.

Weaknesses found in the design
------------------------------

- The receive check refuses up to 63 seqs just below ``base + WINDOW`` when base is not on a 64-seq
  boundary, so that each bitmap word belongs to one lap. This is stricter than the specification.
  The refused fragments are resent once base moves, at the cost of wasted retransmissions.
- The receive check holds 8 pending verdicts, 8 queued fragments and a 32-beat window. About 20
  back-to-back short fragments of 64m+1 to 64m+4 bytes (which only flushes produce) would overflow
  them. A bound assertion reports it, but the design does not guard it, so it could corrupt data.
- If a new region starts within 96 cycles after one that ended in the middle of a fragment, the
  receive check does not parse its fragments (its ACK section is still parsed).
- A good burst header with no region makes the receive check wait 4,095 cycles before it reports the
  burst done.
- The peer ACK expansion of a RANGES body can take about 420 cycles, slower than the 160-cycle scan
  figure of the plan, though still inside the time before our next burst's first fragment.
- A flush of a class waits for a gap in that class's input, so a class streaming without gaps closes
  fragments only at full length.
- The ingress DRR scheduler visits one class per cycle, so with a quantum much smaller than a
  fragment a pick takes about three cycles per quantum.
- The burst assembler sustains about 0.9 beats per cycle with 65-byte fragments. At the specified
  82 % baseband duty it never underflows, but at 90 % duty bursts of 65- and 300-byte fragments do.
- The deep one-read one-write tables (transmit store links, descriptors and seq table, reorder slot
  maps) tile the 128 x 64 register-file macro, the only 1R1W macro of the kit: 848 of them in the
  2 MiB build, much of it unused width.
- The reorder unit has the least timing margin: at a 9 % faster clock it missed by 48 ps.
- After a burst of A without fragments, sent in RS(255,223) with exactly 2 symbol errors in every
  codeword (metric 2.0, above the 1.0 ``enter_above`` of RS(255,239)), B requested RS(255,249), one
  row below its previous request. The move-up rule requires at least RS(255,239). It was seen twice
  (cycles 23,053 and 29,269 of ``PARAMS=min`` seed 1) in a run of ``mode_hdr`` whose hook then
  also spoilt the headers of bursts without fragments, each time after B's previous request header
  had been lost. No test in the list holds this case yet.
- With FEC off, adaptation moves up at most one row per burst, because one corrected header bit
  would otherwise jump straight to RS(255,223), which the reset table never leaves at 1e-3.
