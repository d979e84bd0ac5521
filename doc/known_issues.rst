Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries: a failing test listed here does
not fail ``make test``, and any other failure does. An entry that names builds or simulators
(``PARAMS=set``, ``SIM=name``) covers only those runs.

Failing tests
-------------

- ``ack_read_collide`` fails because a side's ACK section does not show a burst heard during its
  turnaround. The channel sends a clean copy of the peer's burst 1 to 360 idle cycles after it.
  The side waits a turnaround after the copy, as it must, but the section it then sends is exactly
  the receiver's state before the copy. All mismatched sections are of this kind: 36 at the minimum
  build (seed 2), after copies that began 67 to 350 idle cycles after the burst, and 12 at the
  default build (seed 1), after copies that began 101 to 350 cycles after it. No section after a
  copy that began earlier differed. "Acknowledgment" asks for the section built after the last
  burst heard. This is the weakness below of a section read when the answer is decided. The runs
  with and without the receive header queue are identical.

Targets and checks not yet met or not yet run
---------------------------------------------

- ``make coverage`` has no figure for the top level. The Verilator builds of the two-instance
  testbench with coverage did not finish on the shared machine (the front end alone took 13 minutes
  at the minimum build and 29 at the default build, and the C++ build of about 500 files was
  stopped). The decoder's own testbench alone gives 343 of 379 lines (90.5 %) and 191 of 192
  branches of the IRS units. The 90 % target for the whole RTL and the test plan's cover points are
  therefore not checked by coverage, and ``make coverage`` is not in CI.
- ``make mutants`` runs only the IRS codec's rows (``dv/mutants/enabled``) and is not in CI. Of the
  30 rows, run with ``dv/mutants/run.sh`` on the current RTL, 19 are killed, m08 is proved
  equivalent by ``dv/mutants/equiv/m08.sby``, m09 survives and is waived
  (``dv/mutants/waivers.tsv``), and the lines of m13, m19, m21 and m24 were rewritten since the
  draw. Five survive their own tests and have no killing test yet: m16 (transmit-store scan start
  flag set instead of cleared) and m17 (burst FSM section flag) pass ``ack_loss``, m18 (RANGES edge
  position subtracted) passes ``ack_loss``, which rarely builds a RANGES section, m22 (reorder
  completion queue room read from the next class) passes ``smoke``, and m30 (the decoder's and
  receive check's counter increments ANDed into the others) passes ``smoke``, which reads none of
  those counters. ``stats_exact`` and ``ack_scale_256`` are the likely killers of m30 and m18 and
  were not run against them.
- ``make pnr`` does not pass for every unit at the sign-off build (64 KiB, depth 8, four classes).
  The transmit store misses hold by 467 ps at the fast corner after its clock tree (at
  ``u_scan.limit[9]``), and the receive check and the ACK builder were not laid out again after the
  fix of the router's violations at the macro pins. The decoder's root count, Chien-Forney and
  output packer, and the reorder receive, allocation, slot and delivery modules, have not been laid
  out. Ingress is laid out at one class, and the glue of the encoder and decoder around their lanes
  is not laid out. The units that pass are listed in Sign-off, section "Results".
- The gate-level smoke test of the sign-off netlist (``make gl``) has not finished: the simulator ran
  out of the machine's memory with two instances of 832,872 cells each. The reset test from an
  unknown start passed on a netlist of the current receive units (34,292 flop checks and 2,412 port
  checks), run from the same recipe outside ``make gl``. Synthesis of that netlist estimated a miss
  of the clock by 133 ps, on a path that was not recorded.
- The top-level tests run in Verilator only outside CI: ``smoke``, ``ber``, ``reset_clk``,
  ``ack_loss`` and ``expiry`` at ``min`` and default, listed in ``dv/tests/regress_verilator.list``
  (``REGRESS_LIST=dv/tests/regress_verilator.list make test``). The C++ build of the two-instance
  testbench took over an hour at two jobs on this machine, beyond the time CI aims at. These runs
  have not been made on the current RTL.
- ``drr_min_quantum`` shows the scheduler's pick rate only through the link, which never needs a
  pick faster than every 4.56 cycles, so one pick every 4 cycles is not shown directly.

Weaknesses found in the design
------------------------------

- With the simulator the regression counts the design's bound assertions, but a Verilator run of
  ``dv/scripts/run_test.sh`` does not: its filter drops every line naming ``tb_top``, and every
  design assertion message names its instance under ``tb_top``.
- The interface specification does not say whether the response timer of an end runs while its
  ``CTRL.LINK_EN`` is clear, so ``stats_events`` takes the timeout count of that end up again from
  the register after such a step, and does not check its timeout interrupt for that step. The drops
  of a class at a link-down are taken to count fragments, the unit of the drops while looking for a
  frame start. ``relink_traffic`` bounds them from below only by the fragments held at least 32 KiB
  of class stream past the last frame delivered, so the bound is zero in rounds with no held port.
- A burst that starts after our answer is decided but before our burst has gone out holds our
  burst until a turnaround after its end, but our ACK section was read at the decision, so that
  burst's fragments are acknowledged only in the next exchange. In strict alternation this can only
  happen when the peer's timeout races our answer.
- The receive check and the ACK parser each latch the last burst header heard, with identical code,
  and apply it to the next region that leaves the decoder. A burst cut off by a new header before
  its region has left the decoder (a short region under FEC) is therefore parsed with the newer
  header's ACK length, type and epoch. Its fragments and ACK section are then misread and dropped,
  not delivered wrong, because every fragment header and the section carry their own checks. A
  queue of good headers, taken at each region start and handed from the receive check to the ACK
  parser, would fix both.
- A peer ACK section accepted twice queues its missing seqs for retransmission twice, and the next
  burst carries each of them twice (B's burst 5 sent seqs 224 to 248 twice at the minimum build,
  seed 2, cycle 18,522). "Acknowledgment" queues a missing fragment once, and "Burst planning" sends
  no fragment twice in one burst. It was seen in ``ack_read_collide`` when the copies of the
  peer's bursts still carried their ACK sections (``+RXQ_COPY_ACK`` now). By reasoning, not by a
  test, the same repeat arrives when the peer's ACK_REQ after a timeout follows a burst whose answer
  was lost, since the peer heard nothing in between.
- An ACK bitmap read that meets a receive-side read of the same bitmap in one cycle may return zero,
  which reports received seqs as missing, so they are resent. This was found by reading the code and
  is not shown by a test.
- At BER 1e-6 and 1e-5 adaptation with the driver's example table does not settle on FEC off. It
  reaches off after about ten bursts, returns to RS(255,249) after one to three bursts and comes
  back four bursts later (``adapt_goodput``, modes printed by ``make adapt``). A 4 KiB fragment of
  the OFF row carries about 33,000 bits, so at 1e-5 about 28 % of them fail, far above the 3.1 % of
  ``LA_FAIL_LIMIT``, and at 1e-6 about 3.3 %, at the limit. At 1e-6 adaptation reaches 109.50 Gbps
  against 111.60 Gbps with FEC off (98.1 %, ``adapt_goodput`` as run by ``make adapt``, default
  build, seed 1), and before the last change of the adaptation unit it reached only 95.9 %.
- Adaptation holds one burst header until the burst is closed. When a burst is cut off by the next
  burst's header, the cut burst is evaluated with the later header's mode and corrected bits, and the
  later burst finds no header at its close and is left out of adaptation. Telling the two apart needs
  the failed-header event at the adaptation unit, which it does not receive.
- With FEC off, adaptation moves up at most one row per burst, because one corrected header bit
  would otherwise jump straight to RS(255,223), which the reset table never leaves at 1e-3.
- The one-read one-write tables pack up to eight entries into each word of the 128 x 64 register
  file, which takes 568 of these macros in the 2 MiB build (``make synth``). The reorder slot map
  entries hold 224 of them, because every class has a full window of 8,192 entries although the
  store holds at most 8,192 fragments in all. Slot maps of handles into one shared slot table would
  need about 100 fewer macros but add a second dependent read to the lookup. The synthesis area
  does not count the placement halo of each macro, which weighs more on many small macros.
- A flush of a class waits for a gap in that class's input, so a class streaming without gaps closes
  fragments only at full length. Stopping the packer's input while a flush is pending closed
  fragments short while the class was backlogged (``frag_fill``), so that change was taken back.
- Hold repair at the fast corner costs many buffers, because the 50 ps clock uncertainty also
  applies to hold. The burst unit took about 31,000 hold buffers and meets setup at the slow corner
  by only 35.1 ps (``make pnr-burst``).
- The reorder unit had the least timing margin in synthesis: at a 9 % faster clock it missed by
  48 ps.
