Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does. No test in ``dv/tests/regress.list`` fails at
present.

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

- The receive check and the ACK parser each latch the last burst header heard, with identical code,
  and apply it to the next region that leaves the decoder. A burst cut off by a new header before
  its region has left the decoder (a short region under FEC) is therefore parsed with the newer
  header's ACK length, type and epoch. Its fragments and ACK section are then misread and dropped,
  not delivered wrong, because every fragment header and the section carry their own checks. A
  queue of good headers, taken at each region start and handed from the receive check to the ACK
  parser, would fix both.
- Some bursts carry a whole empty IRS block of fill after the IRS block that holds END (3,832 to
  3,852 bytes seen), where the specification allows fill only to the end of the block holding END.
  No data is lost, but the block costs airtime. A stricter fill check in the testbench shows it on
  ``smoke`` seed 3 and ``hdr_corrupt`` seed 1 with the simulator, and on ``reset_pclk`` and
  ``expiry_held`` seed 3 in Verilator. That check, with exact counter checks in ``ack_loss`` and a
  lower latency bound in ``ack_latency`` that kill mutants m01 and m02, is not yet in the committed
  testbench.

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
- With FEC off, adaptation moves up at most one row per burst, because one corrected header bit
  would otherwise jump straight to RS(255,223), which the reset table never leaves at 1e-3.
