Known issues
============

Each entry is a test that fails, a missed target or a feature not yet built, with its reason. The
regression runner reads the test names at the start of the entries of "Failing tests" only: a
failing test listed there does not fail ``make test``, and any other failure does. An entry that
names builds, simulators or seeds (``PARAMS=set``, ``SIM=name``, ``SEED=n``) covers only those runs.
An entry that names error kinds (``ERRORS=kind``, several joined by "; ") covers only a run that
ends on the test's result line with no assertion failure and whose error summary counts nothing
but those kinds; the coverage report excuses no such entry. The planted-fault run reads "Open
planted faults" the same way.

Failing tests
-------------

- ``harq_recovery_1e3`` (``PARAMS=default``, ``SIM=sim``, ``SEED=1``, ``ERRORS=HARQ goodput``)
  misses its goodput comparison at seed 1: 103.28 Gbps with HARQ against 105.61 Gbps without,
  over the window from the start of A's 3rd burst with fragments to the start of its 11th (``make
  test TEST=harq_recovery_1e3``). Only that comparison is excused: a run of it with any other
  error, with an assertion failure, or that ends without its result line fails ``make test``. The
  rest of the row is met at seed 1: 18 of 18 failed codewords recovered, no fragment sent again
  against 81 without HARQ. Seeds 2 and 3 meet the comparison, 105.37 against 104.82 and 102.37
  against 100.66 Gbps. The miss lies in the window's edges. Scratch dumps of B's egress and of A's
  fragments, added to the testbench for one run and not kept, give for the part with HARQ: the
  window opens 1,030 cycles before the verdicts of the eight held fragments of the burst before
  it, all of class 0, while 395,954 bytes wait in B's reorder store, and closes about 1,000 cycles
  before those of the four held fragments of its last burst, of classes 0, 2 and 3, while 557,319
  bytes wait; those 161,365 bytes are what B's egress lacks of the 8,100,864 bytes of fragments
  that reach B inside the window. Every held fragment of the part is recovered and delivered at
  least 15,747 cycles before the next burst ends, and the same window moved one burst earlier or
  later gives 106.79 or 114.05 Gbps.

No other test of CI's list is known to fail. The full list was not run whole on the current RTL.

Targets and checks not yet met or not yet run
---------------------------------------------

- The HARQ closure is not done. ``make gl`` was not run on the current RTL. The
  adaptation target with HARQ on, and every target of the requirements with HARQ on at both ends
  (the ACK latency also with the request section at its largest), were not measured at the top
  level. The combined decode of one lane is not proved against the syndrome definition; the replay
  decoder's testbench checks it against vectors from galois and reedsolo. No planted-fault rows
  were drawn on the RTL of this change.
- ``make synth`` meets the clock by the layout estimate that it judges (FLOW-040, 203 ps to spare
  at 1,690,021 cells). The timing of the netlist as synthesized, which synthesis reports beside it
  with longer wires and without the repair that layout makes, was read on the HARQ receiver alone
  at the full size (2 MiB, depth 16): there the kept store's and the request builder's block
  multipliers still end 186.8 and 60.8 ps short, from a mode decode that drives 84 and 112 loads
  unbuffered, and 68.9 ps to spare on the request scan. No layout of the full-size receiver was
  made. The README's gate-level row is that of the release 1.0 RTL.
- ``make pnr`` passes every one of its 20 rows (one run on the final RTL, ``doc/signoff.rst``),
  but with small hold margins at the fast corner in two units: ingress +3.7 ps and the reorder
  store +4.2 ps. The reorder store's row repairs hold to 25 ps instead of 10 (its receive-data
  flops missed hold by 1.3 ps at WC and 3.3 ps at BC with 10 ps), which took 26,041 hold buffers
  against 3,499. The top's own logic between the units, which packs the status word, ORs the
  counter increments and ands ``bb_tx_ready`` into the end of a sent burst, is laid out in no row,
  so a path between two units through it is timed in neither layout.
- The planner decides its takes on copies of the offers of ingress, the transmit store and the HARQ
  sender from the cycle before, and its bound checker asserts that each take answers the offer
  still shown (``ap_rtx_take_copy``, ``ap_new_take_copy``, ``ap_ir_take_copy``), which held in
  every run. Three parts of this rest on reading the RTL only: no test reaches a candidate that a
  scan start or a burst start withdraws in the cycle after its copy (``rtx_gone_q``; removing it
  changed no result of ``scan_after_ack`` or ``newer_scan``); a candidate withdrawn at link-down is
  not taken because the planner masks the store's idle flag in that cycle and a link-down does not
  fall in a burst's take phase; and the HARQ sender's count is valid in the planner's take cycle
  only while no request of ours opens in the cycle before the IR decision (its checker's
  ``take_when_counted``). The copied FEC and fragment settings have no reset and follow the
  registers from the first clock.
- The hold between the receive check and the HARQ receiver is an offer taken on both sides by one
  rule, but the two rules differ in a link-up cycle: the receive check takes no hold in any link
  event (its clear is link-up or link-down), while the held queue drops only at link-down. A
  restart raises link-up without link-down and may keep HARQ on, so an offer in that cycle, with
  room in the held queue, would leave a record that the receive check does not count as held. We
  expect that the offer cannot come then, since it follows the check of a data fragment by one
  cycle and a restart's link-up follows the header of a later SETUP burst, but that rests on the
  decoder's latency staying below the gap between two bursts heard, which was not checked. No
  assertion states it and no test reaches it.
- Registering these handshakes costs cycles that no target measures: by reading the RTL, new
  fragments of one class are taken at most every 4 cycles instead of 3, ingress pops the transmit
  store's free list at most every other cycle (the first fill from blocks never used is slower),
  a late verdict waits one cycle more in the receive check and in the reorder store, and IR
  entries and the burst-sent event reach the HARQ sender a cycle later. The targets rerun on this
  RTL are met but for the one failing test above (goodput, ACK latency, DRR shares, the HARQ
  goodput at 5e-4). ``tx_rate_160`` checks that A's ACK body holds at least 32 bytes, and seed 2 at
  ``min`` gives exactly 32; a version of the transmit store that started its scan a cycle after
  the ACK gave 28 at seeds 1 to 3, so that check sits at its threshold.
- The regression runner counts design assertion failures only in Verilator's message form; a
  failed assertion with its own message in the simulator's log fails the run (the simulator exits
  1) but is counted as zero in its result line.
- CI's CPU seconds are over its budget, and its wall time over the 30 minutes aimed at.
  ``.ci/run`` on a clean clone of the tree with the registered unit ports, with an empty HOME and
  no other job of ours, passed on eight cores in 2,414 s with 17,194 CPU seconds over its steps
  (lint 639, elaboration 33, proofs 891, planted faults 2,546, coverage 3,698, regression 9,387);
  runs of the earlier tree took 9,758 to 10,980. The same two tests of the earlier and the current
  tree, run one after the other, took 140 and 144 CPU seconds (``ack_scale_1k`` at the default
  build) and 55 and 51 (``smoke``), so the simulator is not slower on the new RTL, and the rise is
  taken to be the machine's on that day. The two-core run (86 minutes, 10,279 CPU seconds) is of
  the earlier tree and was not repeated; at this run's CPU sum two cores would need over 140
  minutes, past the 100 allowed. The allowed sum is 10,000. The Verilator build of the
  ``small_deep`` model for the regression's one Verilator row took 1,363 of them. Nothing was
  trimmed.
- Mutant m32 is waived by reading the RTL (it changes only the latency count before the first burst is
  heard, when no ACK section is built), not by a proof.
- Planted fault m39 on the HARQ sender survives and is neither proved equivalent nor waived (both
  waivers are taken), so the target of every row killed with at most two waived is not met. ``make
  mutants`` reports it as open and does not fail on it while it is listed under "Open planted
  faults" below. By our reading of the RTL m39 cannot be seen at the ports, but its proof did not
  decide (k-induction ran out of time). m22, open before, is killed again by
  ``cq_full_other_class`` (``default`` seed 1) in this revision's ``make mutants``, which was not
  analysed further. The planted-fault section of the verification notes gives the details.

Open planted faults
-------------------

- ``m39`` (``rtl/bnh_harq_tx_held.sv``, the reset value of ``fifo_rd_pend`` set): after reset a
  never-written range beat becomes the head, and the next request's start drops it.

Weaknesses found in the design
------------------------------

- The APB bridge relies on a reset of either domain following the release of the previous reset
  by at least 12 cycles of the slower clock, with both clocks running (specification, Resets). Its
  safety proof (``csr_apb``, ``make formal``) assumes that spacing and fails without it: four
  resets within a few cycles of the slower clock let an access complete OKAY that was not
  performed. The bridge's liveness task, an access waiting at most 25 pclk edges for ``pready``,
  gave no result within 3,000 s on the level handshake and is left out of ``make formal``, so the
  wait bound after a reset is not proved. The bound checker's ``ap_ready_bound`` runs in simulation.
- A SETUP or SETUP_ACK heard while our own decided burst is on air, whose end comes before ours
  has ended and whose section result comes after it, is taken (a restart, or the link coming up)
  although its end was not marked as owed an answer: ``tx_busy_q`` masks the end of a burst heard
  and its section result each in its own cycle. No answer follows it, and the exchange goes on only
  at the next burst heard or on a response timeout. Found by reading the exchange state machine; no
  test reaches it and no assertion states it.
- The delay of 1,400 cycles from the end of the turnaround to the answer's first beat that the
  specification gives (Exchange) is a sum of the design's waits, taken by reading the burst unit.
  No test measures it at its worst and no assertion bounds it.
- In a coded burst cut off inside a block, a fragment header in the unfinished block is still
  decoded as it arrives, zero bytes included, and can add to counter 8. The receive check cannot
  tell where the closing zero beat's bytes sit in the decoder's compacted output. Adaptation is not
  affected, because a coded burst's figures come from its codewords.
- The receive check's window cell grew from 657 to 720 bits with the per-byte kept mark, which by
  reading the RAM wrapper takes 12 register-file macros per window copy instead of 11. Synthesis
  was not run on it, so the macro counts of the microarchitecture note are those before the change.
- The replay rate holds only while the reorder store takes a patch in about a third of the
  cycles. ``make harq-rx`` asserts 36 and 52 cycles per kept codeword with the patch port ready in a
  random half of the cycles. With ``+RATE_PATCH_PCT=25`` on ``dv/harq/run_rx.sh`` it measured up to
  40.87 cycles at RS(255,239) and 62.94 at RS(255,223), and with 18, the share of write cycles the
  receive stream leaves free at worst, up to 52.70 and 89.65 (seeds 1 to 3, both builds). Each
  correction in a held payload costs a read-modify-write beat, up to t + 8 a codeword, and the
  reorder store's testbench takes one patch beat every 3.1 cycles with receive beats in 98 % of
  cycles. A suspect codeword can need up to t + 11 patch beats (14 at RS(255,249)), three more than
  the budget of t + 8.
- The HARQ receiver's testbench spaces done pulses at least one IRS block apart. With bursts
  without a region 14 cycles apart, the request builder's checker fired ``a_request_room`` (a third
  done pulse while two builds wait; 2 MiB, seed 1). Whether real bursts can come faster than two
  section builds has not been settled.
- With HARQ the burst header waits until the planner has taken its first slot or ended the slot
  list, because the request and IR sections alone can fill the 96 beats it waits for, and a header
  sent before the first slot would announce a burst without fragments in RS(255,223). A HARQ burst
  can therefore start up to the planner's first-slot wait (64 cycles) plus the ACK expansion wait
  (up to about 420 cycles) later than before. This is by reasoning and was not measured on its own;
  in ``harq_goodput_5e4`` the IR section arrived 150 to 250 cycles later than before the change.
- After the IR section of N arrives, delivering N's backlog is limited by the reorder store's read
  port. At 5e-4 the last held fragment of N is delivered about 21,000 cycles after N's last beat,
  with the eight-slot replay as with the four-slot one, against the ACK section for N + 1 at about
  28,800 (``make test TEST=harq_goodput_5e4``, its timeline lines), so the margin is 5,000 to 7,800
  cycles at seeds 1 and 2.
- No top-level test reaches a kept codeword that is asked for only through a held fragment's block
  span (in a block of the fragment's span but under none of its bytes): the count of such
  codewords was 0 in every HARQ test run. The request builder's and the kept store's testbenches
  drive such spans.
- No top-level test is known to hold a fragment whose verdict is decided by a kept codeword
  that holds none of its bytes (a payload and CRC field shorter than a beat, with another kept
  lane of its block failing again). The patch mapper's testbench checks the records that each
  codeword's done record names by this rule, with fragments of 1 to 64 bytes among its own.
- No test counts timeouts of one SETUP epoch with good burst headers heard between them, or a row
  of timeouts while linked with only another epoch's headers heard: ``link_tries`` loses every
  burst while it counts.
- ``harq_recovery_1e3`` takes the codewords recovered as counter 36 less counter 44. Since counter
  44 leaves out kept codewords not asked for and those of a wait without accepted entries, these
  count as recovered in its figure, which can therefore overstate the recovery.
- The request builder seals a bank ``IRS_DEPTH + 2`` cycles after the done pulse. This relies on the
  decoder starting the offer round of the region's last block no later than that pulse, which is
  taken from the offer round's timing, not from a measured bound. The request builder's bound
  checker fails any offer that reaches a sealed bank.
- A hold in the cycle after a link-down's flush takes a stale record index in the reorder store's
  held-slot part, because ``hq_rx_hold_ok`` does not wait for the index pool to be ready; the
  bounded proof ``reorder_harq`` found it at step 17, where a SKIP of the first held slot then wrote
  the slot while it was still held. It cannot happen while a link-up after a link-down takes a SETUP
  exchange, the reorder checker asserts the pool is not empty at a hold, and the proof assumes it
  away.
- A SKIP and a hold of one slot in the same cycle are treated two ways by the reorder store's
  held-slot part: with other records held the new record is marked skipped, and with none held the
  SKIP goes to the slot map, so the slot becomes held over a SKIP already written. Whether the
  receive side can produce this has not been checked, and the proof assumes it never happens.
- The HARQ bookkeeping proofs are bounded only, at 14 cycles for the held queue (2 banks of 2
  records) and 18 for the reorder store's held slots (one class, 8 blocks), and the latter does
  not exercise more than ``HARQ_HELD + 1`` held slots (``make formal``).
- The reorder store clears its held-slot table one entry a cycle after a reset of clk, so no
  fragment is held for ``NUM_CLASSES * WINDOW`` cycles (32,768 at 2 MiB), which the specification
  states. A link that comes up sooner loses HARQ for its first bursts.

- At 2 MiB a request section with more than ``1030 - B`` held runs leaves the highest runs out,
  so that it stays within ``REQ_LEN_MAX`` (4,132 bytes). Their seqs are sent again and dropped as
  duplicates while held, which costs bandwidth only. The request builder's testbench reaches the cut
  (16 to 28 sections per seed at 2 MiB, ``make harq-rx-req SEED=n``), but no top-level test does,
  and the top-level model still expects every held seq in the ranges.
- No top-level test is known to hold in consecutive cycles, so only the receive check's testbench
  covers a hold taken in the cycle after another (``make test TEST=rxchk_harq``).
- The decoder's HARQ store assumes that a block's offers leave before its slot is needed again
  (four block slots at depth 16, eight at depth 8, asserted in the decoder's checker). The patch
  mapper assumes blocks in increasing order within a burst, a replay started only while its
  pipeline is empty, no record loaded into the bank being replayed, and at most 15 records over
  one block (all asserted, not handled).
- While two bursts with a region are unfinished in the receive check, as when a burst is cut off
  by the next header and the receive check is still behind, the HARQ receiver takes no hold. The
  fragments of the cut burst that arrive then, and any early ones of the burst after it, are
  dropped and sent again as without HARQ. A bank's replay also waits for its burst's done pulse, so
  a cut burst followed by a continuous region replays late.
- The request builder queues an entry for every burst heard with a decoded header, one for a burst
  heard as its header alone a cycle after its header decision. A header alone and the start of the
  next burst in the same cycle would lose one entry. Bursts are a preamble apart, so this is not
  expected, and the request builder's checker asserts that it does not happen.


- The peer-held list of the largest requests is in place later than the transmit store's scan is
  meant to wait. The sweep writes one list word a cycle, so a list of 1,024 ranges (the 2 MiB
  build's ``HARQ_HELD``) spread over the window takes up to about 200 cycles after its request, and
  the unit testbench saw 135 cycles from the region's last beat to ``hqt_buf_list_ready``
  (``make test TEST=harq_tx PARAMS=default SEED=1``). Lists of a few ranges are in place about 11
  cycles after the region.
- A request judged while entries of the last take are still going out is not served, and neither
  is one judged in the cycle of a take or of our next burst's announcement. Its list still applies.
- The ACK section is read only once the turnaround has passed, so that a burst heard within it is
  covered, and the header then waits for 96 region beats, so an answer with fragments starts about
  100 cycles after the turnaround. At the minimum build the fixed RS(255,239) run of ``adapt_step``
  takes 22,888 cycles for bursts 5 to 12 after the step (2,861 per exchange of bursts of 289 beats),
  against 2,741 per exchange when the region was built during the turnaround (``make test
  TEST=adapt_step SEED=2 PARAMS=min``). The test passes there at 98.6 %, but its ratio counts whole
  delivered frames of up to 9,000 B in an eight-burst window and moves by about 3 points between
  runs of equal burst timing. The same seed gave 94.6 % while the answer without fragments also
  waited 64 cycles after the turnaround for the first slot, at 2,917 cycles per exchange.
- The ACK parser holds two peer sections, one expanding and one waiting, each in its own bank of
  the section store. A region that starts in the bank of a section not yet applied drops that
  section, which the bound assertion ``section_not_lost`` reports. This needs the region after a
  section, with the gaps on either side, to last less than one expansion (up to 149 cycles) and
  the transmit store's scan of the section before. The interface rules do not exclude it for
  bursts cut off by the next header, although no test reaches it.
- No top-level test reaches a peer section whose burst is cut off right after it with the next
  region's first beat in the cycle of the section's check. In ``cut_after_section`` the next
  header follows the last section beat at once, but the next region's first beat reaches the
  parser too late to meet the check or a short expansion, and the test passes without the fix as
  well. The fix is therefore shown only by the bound assertions of the ACK unit, which hold in every
  run but are not exercised at that cycle.
- A burst that starts after the turnaround has passed but before our header goes out (while the
  transmit FIFO fills) still holds our answer, whose ACK section was read before that burst, so that
  burst's fragments are acknowledged only in the next exchange. In strict alternation this can
  only happen when the peer's timeout races our answer.
- Fragments queued for retransmission by a peer ACK that arrives while a burst is being planned
  wait for the next burst. If the peer's next ACK never arrives they are then resent although they
  may have been received. Each is still sent at most once per burst.
- The ACK builder's bitmap read is retried when the receive side holds the port, and sees the write
  of the same cycle. The proof ``rxchk_bitmap`` (``make formal``, Verification, section "Formal
  proofs") checks this on the receive bitmap at its smallest window and proves that the builder
  asks again for a refused word, and its cover task reaches a refused read, a refused read of the
  word being written and a granted read forwarded from that write. Its check of the word returned
  is bounded at 9 cycles from reset, so it does not reach a word that base has passed. Bound
  assertions in the receive check and the ACK unit state the retry and the forward in simulation,
  where they never trigger. No top-level simulation reaches the meeting:
  ``bitmap_read_meet`` (copies of bursts 0 to 95 idle cycles after the original, default seed 1,
  ``small_deep`` seed 2), ``ack_read_collide``, ``rx_worst_mix``, ``rx_region_after_cut``,
  ``rx_burst_shapes`` and ``skip_lost`` at ``min`` all count 0 for the cover point "ACK builder's
  bitmap read meets a receive-side access", and so did a form of ``bitmap_read_meet`` with 16 KiB
  bursts and five times the traffic (``min``, seed 2), which was not kept. The build starts only
  once the receive check is idle and reads one bitmap word a cycle, so a meeting needs the next
  region's first fragment within the few cycles of a scan over a wide open span (many unresolved
  seqs between base and end), which these tests do not build. The point is required by ``make
  coverage`` and CI, and is hit by the proof's cover task only.
- With the reset table, RS(255,223) is left below 2.5 symbol errors per codeword, close to its
  entry at 3.0. Bursts of one IRS block at 2.3 to 2.5 errors per codeword can move between
  RS(255,239) and RS(255,223) every few bursts (modelled at up to 77 changes per 1,000 such bursts,
  each raising the mode-change interrupt). Bursts of 1 MiB stay stable.
- At BER 1e-6 and 1e-5 adaptation with the reset table does not settle on FEC off. At 1e-6 it
  reaches off on the eleventh burst, returns to RS(255,249) after two bursts and comes back four
  bursts later, and at 1e-5 it tries off for one burst in every five (``make adapt``,
  default build, seed 1, modes printed by the target). A 4 KiB fragment of the OFF row carries about
  33,000 bits, so at 1e-5 about 28 % of them fail, far above the 3.1 % of ``LA_FAIL_LIMIT``, and at
  1e-6 about 3.3 %, at the limit. Adaptation reaches 98.3 % and 97.3 % of the best fixed mode there.
- With FEC off, adaptation moves up at most one row per burst, because one corrected header bit
  would otherwise jump straight to RS(255,223).
- Adaptation assigns an ACK-section failure to a burst by its time of arrival. A failure that
  arrives before the receive check closes the burst before it is counted for that earlier burst.
  This would take the next region's section to end while the receive check still works through the
  previous region, which can close up to 30 cycles after its last beat (``rx_burst_shapes``,
  ``min``, seed 2). No test has been seen to reach it, and none was written for it.
- No test checks the denominator of a coded burst's failed fraction. The planted fault that makes
  it the codewords less one instead of plus one (the fault of mutant m24, redrawn on the line that
  now computes it) survived ``adapt_step`` (``min`` seed 2 and ``default`` seed 1, each run to its
  end) and ``la_cut_burst`` (``min`` seed 2 and ``default`` seed 1). The fraction differs only near
  the limit, for example one failed codeword in 33 at the reset limit of 3.1 %. The table keeps m24
  on its old line, where it is recorded as gone, until a test kills it.
- A link-down while the transmit store is still applying an accepted ACK section (64 seqs a cycle)
  counts the seqs not yet reached as link-down drops, although the section resolved them. The
  specification states this. ``ldn_during_ack_apply`` reaches the case: at ``min`` seed 2 the
  link-down ended the pass after 64 of 220 seqs, and A counted the other 156 as dropped although B
  had delivered all their frames. At the default build (seed 1) it ended after 832 of 1,977 seqs.
- The one-read one-write tables pack up to eight entries into each word of the 128 x 64 register
  file, which takes 568 of these macros in the 2 MiB build (``make synth``). The reorder slot map
  entries hold 224 of them, because every class has a full window of 8,192 entries although the
  store holds at most 8,192 fragments in all. Slot maps of handles into one shared slot table would
  need about 100 fewer macros but add a second dependent read to the lookup. The synthesis area
  does not count the placement halo of each macro, which weighs more on many small macros.
- A flush of a class waits for a gap in that class's input, so a class streaming without gaps closes
  fragments only at full length. Stopping the packer's input while a flush is pending closed
  fragments short while the class was backlogged (``frag_fill``), so that change was taken back.
- The reorder unit had the least timing margin in synthesis: at a 9 % faster clock it missed by
  48 ps.

