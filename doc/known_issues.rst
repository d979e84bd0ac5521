Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does. An entry that names builds or simulators
(``PARAMS=set``, ``SIM=name``) covers only those runs.

Failing tests
-------------

- ``ber`` (``PARAMS=small_deep``): with 64 KiB buffers, depth 16 and four classes, FEC off at BER
  1e-4, the ACK unit's bound checker reports ``bitmap_read_in_window`` 38 times at seed 1 (first at
  about cycle 77,000, in both instances) and 25 times at seed 2. The scoreboard and the model find
  nothing wrong, and every frame is delivered once and in order. The same test passes at the
  ``min`` build (64 KiB, depth 8, one class) and at the default build.

Targets and checks not yet met or not yet run
---------------------------------------------

- Adaptation goodput (``make adapt``, default build, seed 1, A's bursts 2 to 21) meets the target at
  BER 1e-6 (109.73 Gbps against 111.60 Gbps with FEC off, 98.3 %), 1e-5 (106.53 against 109.83 Gbps
  in RS(255,249), 97.0 %) and 1e-4 (103.19 against 105.76 Gbps in RS(255,239), 97.6 %). At 1e-3
  adaptation stays on RS(255,223) at 99.51 Gbps, against 62.55 Gbps in RS(255,239). The fixed
  RS(255,223) run at 1e-3 has not finished yet, and the runs with FEC off and RS(255,249) at 1e-3
  delivered nothing but stopped on a class-stream check that the model cannot make past an expired
  unsent fragment (now left to the scoreboard) and are not yet repeated, so the 1e-3 row is not
  complete.
- ``drr_min_quantum`` is not written yet: it needs the lower bound of ``DRR_QUANTUM`` in the
  specification.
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
- In Verilator only ``smoke``, ``ber``, ``reset_clk``, ``ack_loss`` and ``expiry`` run in the
  regression, at ``min`` and default. The other top-level tests run in the simulator only.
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

- At BER 1e-6 and 1e-5 adaptation with the driver's example table does not settle on FEC off. It
  reaches off after about ten bursts, returns to RS(255,249) after one or two bursts and comes back
  four bursts later (``adapt_goodput``, modes printed by ``make adapt``). The specification does not
  say what the metric of a burst sent with FEC off is, so we cannot tell which move is wrong.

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
- With FEC off, adaptation moves up at most one row per burst, because one corrected header bit
  would otherwise jump straight to RS(255,223), which the reset table never leaves at 1e-3.
