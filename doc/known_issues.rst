Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does. An entry that names builds or simulators
(``PARAMS=set``, ``SIM=name``) covers only those runs.

Failing tests
-------------

The receive tests below were run with the simulator at seed 1 (default build) and seed 2 (minimum
build), as listed in the regression.

- ``rx_region_after_cut`` fails at the minimum build (seed 2) in the receive check. In three of six
  cases (cut 4 beats into block 3 with 5 idle cycles, 6 beats into block 3 with 24, and 2 beats into
  block 1 with 95) B counts none of the later burst's fragments received, so that region is not
  parsed and B's ACK leaves out its 30 fragments, which A then resends. B answers only after the
  later burst has ended, and the default build (seed 1) passes.

- ``rx_cap_live`` fails at the default build (seed 1, about cycle 11,307). B's ``RX_CAP[3]`` is
  written to 8 while the link is up and class 3's egress is stalled. The new capacity takes effect
  at once in the reorder store, which drops seqs 2 to 6 for lack of room, where the specification
  lets a capacity change take effect only at the next link-up.
- ``irq_sources`` fails at the minimum build (seed 2) on the bound assertion ``ap_window`` of
  ``bnh_burst_chk``, in B at cycle 164,289 and in A at cycle 165,462, while the link comes back up
  after B's ``CTRL.LINK_EN`` was cleared with class 0 held at egress. Every interrupt and counter
  check of the test passes, and every frame not in flight at the link-down is delivered.
- ``reset_ports`` fails at both builds on the bound assertion ``ap_window`` of ``bnh_burst_chk``
  (31 times at the minimum build from cycle 37,906, 582 times at the default build): after A's clk
  reset, B's restart on A's new SETUP leaves B's next seq more than ``WINDOW`` ahead of its oldest
  for a while. Every frame sent after the relink is delivered, and the port and APB checks pass.
not fail ``make test``, and any other failure does. The failing tests of ``dv/tests/regress.list``
are listed under Failing tests.

Targets and checks not yet met or not yet run
---------------------------------------------

- ``make coverage`` is not built, so line and branch coverage of the RTL is unmeasured and the 90 %
  target is not checked.
- ``make pnr`` fails at the sign-off build (64 KiB, depth 8, four classes). Of the units laid
  out, ``bnh_la``, ``bnh_csr``, the decoder's ``bnh_rs_bm`` and ``bnh_rs_syndrome`` and the
  reorder lookup pass every check. ``bnh_hdr_rx``
  misses hold at the fast corner by 6.7 ps. The IRS encoder lane at depth 8 misses setup at the
  slow corner by 284.6 ps (``msg`` to ``parity_q``), and synthesis of the whole chip misses the
  clock by 47 ps on the same kind of path. Every unit with macros (burst, receive check, ingress,
  transmit store, ACK builder) ends with router DRC violations at the macros' pin edges, so its
  slack is not signed off. The other decoder, reorder and ACK modules have not been laid out. The figures and
  the list are in Sign-off, section "Results".
- ``gl_reset`` (``make gl``) fails: 31 flops with a reset turn unknown after reset from an unknown
  start (``u_rxchk.u_data.vop_seq``, ``u_ack.u_build.u_ranges.e_count``, ``u_rxchk.sent_blocks``,
  ``u_rxchk.sent_cls``, ``u_rxchk.u_bitmap.m_ok`` and ``m_room``), because each reloads every
  cycle without an enable from a stage that holds no reset. No output port is unknown.
- The smoke test on the gate-level netlist of the whole top (``make gl``) has not finished: the
  simulator ran out of the machine's memory with two instances of 832,872 cells each.
- The SymbiYosys proof of the header code (tasks ``header`` and ``word`` of ``formal/hdr/hdr.sby``)
  did not finish within 28 minutes on any engine tried, so it is undecided, which counts as failed,
  and ``make formal`` fails on it. The four other proofs pass in ``make formal``.
  The Golay word decoder is instead checked by an exhaustive simulation of all 2^24 received words
  (``formal/hdr/tb_golay_word.sv``), run by hand and not in CI.
- The ACK latency target is measured only with short bursts (``ack_latency``), not with a full
  8,192-seq span at the top level.
- In Verilator only ``smoke``, ``ber``, ``reset_clk``, ``ack_loss`` and ``expiry`` run in the
  regression, at ``min`` and default. The other top-level tests run in the simulator only.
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

- The interface specification leaves these counter and interrupt events open, and the tests accept
  either reading: whether fragments sent include resends (the design counts them), whether a SETUP
  epoch given up after ``TRIES`` more timeouts counts as another link-down (the design counts one
  per epoch), whether a restart counts as a link-down (the design does not), and whether the
  ``TRIES``-th timeout still sends an ACK_REQ (the design sends ``TRIES`` - 1 and then goes down).
  It does not say which change raises the mode-change interrupt (bit 5), and both ends raise it with
  FEC fixed, so ``stats_exact`` leaves that bit out.
- A burst that starts after our answer is decided but before our burst has gone out holds our
  burst until a turnaround after its end, but our ACK section was read at the decision, so that
  burst's fragments are acknowledged only in the next exchange. In strict alternation this can only
  happen when the peer's timeout races our answer.
- With the simulator the regression counts the design's bound assertions, but a Verilator run of
  ``dv/scripts/run_test.sh`` does not: its filter drops every line naming ``tb_top``, and every
  design assertion message names its instance under ``tb_top``. A Verilator run also reports
  ``ap_tready_reset`` of ``bnh_ingress_chk`` at cycle 1302, during the first reset.
- At BER 1e-6 and 1e-5 adaptation with the driver's example table does not settle on FEC off. It
  reaches off after about ten bursts, returns to RS(255,249) after one or two bursts and comes back
  four bursts later (``adapt_goodput``, modes printed by ``make adapt``). The specification does not
  say what the metric of a burst sent with FEC off is, so we cannot tell which move is wrong.
- (measured) It reaches off after about ten bursts, returns to RS(255,249) after one to three bursts and comes
  back four bursts later (``adapt_goodput``, modes printed by ``make adapt``). At 1e-6 this costs
  most of the margin: 106.46 Gbps against 111.04 Gbps with FEC off (95.9 %, default build, seed 1).
  The specification does not say what the metric of a burst sent with FEC off is, so we cannot tell
  which move is wrong.
- The peer ACK expansion of a RANGES body can take about 420 cycles, slower than the 160-cycle scan
  figure of the plan, though still inside the time before our next burst's first fragment.

- (la)   four bursts later (``adapt_goodput``, modes printed by ``make adapt``). Both moves follow the
  rules. A 4 KiB fragment of the OFF row carries about 33,000 bits, so at 1e-5 about 28 % of them
  fail, far above the 3.1 % of ``LA_FAIL_LIMIT``, and at 1e-6 about 3.3 %, at the limit. RS(255,249)
  is then left again after its four bursts because its ``leave_below`` (0.05) is above the metric at
  1e-5 (0.02). Adaptation still meets the target at both BERs (98.3 % and 97.0 %).
- The one-read one-write tables pack up to eight entries into each word of the 128 x 64 register
  file, which takes 568 of these macros in the 2 MiB build (``make synth``). The reorder slot map
  entries hold 224 of them, because every class has a full window of 8,192 entries although the
  store holds at most 8,192 fragments in all. Slot maps of handles into one shared slot table would
  need about 100 fewer macros but add a second dependent read to the lookup. The synthesis area
  does not count the placement halo of each macro, which weighs more on many small macros.
- The receive check and the ACK parser each latch the last burst header heard, with identical code,
  and apply it to the next region that leaves the decoder. A burst cut off by a new header before
  its region has left the decoder (a short region under FEC) is therefore parsed with the newer
  header's ACK length, type and epoch. Its fragments and ACK section are then misread and dropped,
  not delivered wrong, because every fragment header and the section carry their own checks. A
  queue of good headers, taken at each region start and handed from the receive check to the ACK
  parser, would fix both.
- The reorder unit has the least timing margin: at a 9 % faster clock it missed by 48 ps.
- Adaptation holds one burst header until the burst is closed. When a burst is cut off by the next
  burst's header, the cut burst is evaluated with the later header's mode and corrected bits, and the
  later burst finds no header at its close and is left out of adaptation. Telling the two apart needs
  the failed-header event at the adaptation unit, which it does not receive.
- With FEC off the metric rests on one header copy of 240 bits, which cannot tell 1e-4 from 1e-3,
  so such a burst moves the row up one row at most. After a step from 1e-6 to 1e-3 the first burst
  therefore goes from FEC off to RS(255,249) only, and the next one on to RS(255,239) (``adapt_step``,
  settled two bursts after the step). At a constant 1e-3 adaptation never reaches FEC off, so the
  rule costs nothing there.
- After a step to 1e-3 the reset table settles on RS(255,239), since a metric of about 2.0 lies
  between the ``enter_above`` of RS(255,239) (1.0) and of RS(255,223) (3.0). In this design that
  mode gives 62.55 Gbps at 1e-3 against 99.39 Gbps in RS(255,223) (``make adapt``, default build),
  because a failed codeword under a fragment header drops the rest of its burst (14 failed fragment
  headers for 19 failed codewords in that run), which the failed-codeword fraction does not show.
  Starting at 1e-3 from link-up, adaptation stays on the initial RS(255,223) (99.51 Gbps).
