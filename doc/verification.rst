Verification
============

Formal proofs
-------------

We prove at small sizes what simulation reaches least easily: ordering,
exclusive ownership, nothing lost or duplicated, and progress within a bound.
Each proof wraps one unit in a module under ``formal/<unit>/`` that drives its
inputs from free variables, constrains them with assumptions to what a legal
neighbour would do, and checks immediate assertions. ``make formal`` runs every
task of every ``formal/*/*.sby`` with SymbiYosys and prints one line per task.
A task that fails, is undecided, times out or does not run fails the target.

A proof marked unbounded was closed by property-directed reachability (abc
pdr) or by k-induction, so it holds from reset for any number of cycles. A bounded proof holds
for the stated number of cycles from reset and says nothing beyond. Each proof
also has a cover task that reaches the interesting cases (a completed read, a
recycled block, a deep wait), so that its assumptions are known not to rule
them out.

Some properties are stated about one watched item chosen freely by the
solver: one APB access, one store block, one scheduler class. Because the
choice is free, the property holds for every item.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof (task)
     - Unit and size
     - Properties
     - Depth
   * - ``csr_apb`` (safe)
     - ``bnh_csr_apb`` with its synchronizers; two free clocks at any
       interleaving and two free resets, a reset of either domain following
       the last release only after 12 turns in which both clocks have risen
     - A core access is an APB access in its access phase or one that presetn
       cut off, clk was out of reset at some point of it, its write, address
       and data are the master's, and it is performed once. A completion
       without PSLVERR was performed, and a read returns the data the core
       gave. The request fields change only while the clk side holds no
       request that it would take. PSLVERR is raised at most 2 pclk edges
       after the clk side has been out of reset for 3 clk edges.
     - unbounded
   * - ``csr_apb`` (live)
     - same, each clock rising at least every 6 proof steps, so one clock is
       at most 3 times faster than the other
     - An access waits at most 25 pclk edges for PREADY while both domains are
       out of reset, including the handshake restart after a reset. Not
       decided for the current bridge: the task gave no result within 3000 s,
       and the alignment after a reset can make an access wait longer than 25
       pclk edges at the slowest clock ratio, so the bound is open. The task is
       kept in the harness (``FAIR_CLOCKS``) but is not among the tasks that
       ``make formal`` runs.
     - not run
   * - ``txbuf_free`` (prove8)
     - ``bnh_txbuf_free`` at 8 blocks; an ingress model that pops blocks,
       links them into two chains of up to 8 blocks and returns whole chains
       in any order, with free payload link reads
     - A block is never handed out while the ingress owns it, and every
       hand-out comes from the prefetch queue. Free plus owned blocks equal
       the store size. A freed block is handed out again after at most 7
       other blocks (one less than the store size). With blocks counted
       free, one is at the head within 3 cycles free of fetch reads and
       returns.
     - unbounded (k-induction, 3 steps)
   * - ``txbuf_free`` (bmc4)
     - same at 4 blocks, chains of up to 16 blocks
     - same properties without the induction invariants
     - 13 cycles
   * - ``ingress_sched`` (safe)
     - ``bnh_ingress_sched`` with 4 classes; quanta 1 to 2 bytes and
       fragments 1 to 2 bytes, heads busy up to 2 cycles after a pop, the
       planner taking an offer within 1 cycle
     - The cycle after the scheduler goes idle with class 0 allowed, it offers
       class 0's head. An offer is always of an allowed head, never of another
       class while class 0 is allowed, and carries that head's length.
     - unbounded
   * - ``ingress_sched`` (live)
     - same, a DRR class with a valid head always allowed, class 0 idle while
       a DRR class waits
     - A DRR deficit stays below one quantum plus one fragment. A DRR class
       that stays allowed is picked by the second visit of the pointer, and
       the scheduler offers or moves on at least every 4 cycles meanwhile.
     - unbounded
   * - ``reorder_lookup`` (prove)
     - ``bnh_reorder_lookup`` with 4 classes and 3-bit slot entries; a slot
       table that answers each read and writes entries at random, the
       watched entry written once and found only after it was written
     - Each class's jobs are delivered in sequence order from 0 after reset
       or flush, every number exactly once. The watched entry is delivered
       from its own slot and only after it was written. The job queue holds
       at most 2 jobs.
     - unbounded (k-induction, 8 steps)
   * - ``hdr`` (header)
     - ``bnh_hdr_enc`` into ``bnh_hdr_dec`` with a free error pattern on the
       code block; the outputs of the ten Golay word decoders are cut and
       constrained by the word contract below
     - A block with at most three errors in every Golay word returns the
       fields with ok, and the count of corrected bits is the number of
       errors. A block with four errors in one word and at most four in
       every other is refused.
     - unbounded (k-induction, 8 steps)
   * - ``hdr`` (encoder)
     - ``bnh_hdr_enc`` with free fields
     - Every Golay word of the encoded block is a codeword. The header task
       assumes this.
     - unbounded (k-induction, 4 steps)
   * - ``golay_word`` (exhaustive simulation)
     - ``bnh_golay_dec`` alone, every one of the 2^24 received words, in
       Verilator (``formal/hdr/tb_golay_word.sv``, regression row
       ``golay_word``)
     - A word that is accepted lies within three bits of a codeword and the
       count is that distance. Exactly the 4,096 x 2,325 words within three
       bits of a codeword are accepted. Both facts hold for every word, so
       the decoder returns the nearest codeword's message and distance within
       three bits and refuses every word at four bits.
     - all inputs
   * - ``rxchk_bitmap`` (bmc)
     - ``bnh_rxchk_bitmap`` at its smallest window (256 seqs, 8 words,
       16 pending verdicts) with HARQ inactive (no hold, late verdict or
       held-bitmap read); free header checks, SKIPs and verdicts, a
       builder that asks again for a refused word, one watched bit of the
       ring of two windows
     - A granted read returns the watched bit as the specification defines
       it in the cycle of the grant, with the write of that cycle. A read is
       granted in every cycle without a header check, queued verdict or base
       step. base steps only past resolved seqs and by at most a window.
     - 9 cycles
   * - ``rxchk_bitmap`` (builder)
     - ``bnh_ack_build`` at a window of 256 seqs and one class, with a
       receive side that grants at random, free starts and restarts, and
       free base and end at most a window apart
     - A refused bitmap read is asked again, for the same word, in the next
       cycle, except across a restart. Its cover task (``builder_cover``)
       reaches a refused read granted on its retry at cycle 3.
     - 24 cycles
   * - ``harq_rx_held`` (bmc)
     - ``bnh_harq_rx_held`` at 8 KiB (two banks of two records); a kept
       store that gives, fills, queues and replays the banks at random, bursts
       heard and done pulses in order, a patch mapper whose done records never
       fall, a CRC table that answers after exactly five cycles, free holds,
       patches, stalls and link-downs
     - A hold takes a record that has ended, in its burst's bank, never in a
       bank whose replay still has records to resolve. Each record is queried
       once, while live, and each verdict ends the oldest queried record and
       carries its class, seq and class_seq. No verdict leaves in a link-down
       cycle. A replay starts only once the last one's records have all
       ended, and a bank goes to a new burst only with its records ended or
       under its own replay.
     - 14 cycles
   * - ``reorder_harq`` (bmc)
     - ``bnh_reorder_harq`` at 2 KiB and one class (8 blocks, 8 slots, 5
       records); free holds over distinct blocks that no held slot owns, SKIPs,
       one late verdict per held slot, free patches, store, allocator and
       link-downs
     - Patch reads and writes land only in blocks of a held slot. A held slot
       is not written before its late verdict. A chain is freed only as a
       released or skipped slot's verdict owes it, whole, one at a time, and
       never in a flush cycle.
     - 18 cycles

The header proof does not decode the Golay words itself. Checking ten word
decoders at once, or even one word decoder with a free message and error,
was left undecided by every engine we tried (bitwuzla, yices, abc pdr and
dprove): more than 28 minutes for the old header task, and more than 15
minutes on the loaded machine for one word with the message fixed and the
errors limited to four chosen bit positions. The solvers have to rediscover
the code's minimum distance for every case, which an exhaustive simulation
of the 2^24 words settles in one pass. The proof therefore cuts the
decoders' outputs and assumes the word contract: for the codeword c of the
message the harness expects in word w, if the word the decoder instance
received lies within three bits of c, the instance returns c's message, ok
and the distance, and at exactly four bits it refuses the word. The
contract holds for every codeword, so it is true of the real decoder by the
exhaustive simulation, and a wiring fault between the block and a decoder
makes the distance large and leaves the outputs free, which fails the
proof. The proof then covers the interleave, the CRC-16 on both sides, the
sum of the counts and the valid pipeline.

The bounds of ``ingress_sched`` (1 visit before the one that picks, 4
cycles) are the smallest that pass: one less fails the proof. For
``csr_apb`` we checked the refusal bound (2 pclk edges) that way; the wait
bound of the live task (25 pclk edges) was not lowered to test it.
An induction proof that a planted bug leaves undecided still fails the
target; the bounded task of the same unit gives the counterexample.

HARQ held records and held slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/harqrx/harq_rx_held.sby`` follows every record of the held queue
through idle, live (from its hold) and queried (from its CRC query until its
verdict leaves), and ends every record at a link-down. A record that ended
twice, or was overwritten before it ended, fails one of its assertions, and
so does a verdict whose fields are not those of the oldest queried record. A
replay counts as running from its start until the kept store's end pulse has
come, the patch mapper holds no done record and every record of the bank has
ended, and no hold may enter the bank in that time. The environment follows
the Interface specification (section "Hold") and the Microarchitecture
(sections "bnh_harq_rx: kept store and replay feed" and "bnh_harq_rx: held
queue"):

- holds come only with room, and a held fragment lies over a kept codeword
  of its burst, which the decoder offers before the next burst is heard;
- the receive check finishes the bursts heard in order, one done pulse each;
- the kept store starts a replay only while the held queue does not hold it
  back, sends done records only during a replay and its end pulse after the
  last one;
- done records name records below the bank's count, and their first and last
  records never fall within a replay;
- the CRC table answers every query exactly five cycles later.

``formal/reorder/reorder_harq.sby`` keeps a map of held slots and of the
blocks each one owns. A slot is held from its hold until the store takes its
late verdict; a verdict that releases the fragment, or finds it skipped, owes
one free of its chain with the chain ends and block count of the hold. The
environment follows the Interface specification (sections "End of holding"
and "Link-down, restart and resets") and the Microarchitecture (section
"bnh_reorder"): holds come with ``hq_rx_hold_ok``, for a slot that is not
held, over blocks of their own, never in or right after a link-down; one
late verdict comes for each held slot; a slot resolved by a SKIP or a verdict
is not held again within two cycles, and a SKIP and a hold of one slot do
not meet. We also limit the held slots to ``HARQ_HELD + 1``, so the four
spare records for verdicts in flight are not exercised. Holds right after a
link-down are left out because the index pool is refilled then, and the bound
checker asserts instead that a hold always finds an index.

Both proofs are bounded. In one ``make formal`` run the held queue's bounded
task took 9 CPU seconds at 14 cycles, enough to reach a recovered verdict at
cycle 14 in the cover task, while cycle 16 alone took the solver over 7
minutes. The reorder store's task spends its first 8 cycles clearing the index
table and took 50 CPU seconds at 18 cycles. The two cover tasks took 23 and 16
CPU seconds. Neither has an induction task. Closing them would need invariants that
tie the record RAMs, the verdict queue and the lookup pipeline to the
harness's shadow, which the harnesses do not state.

The same properties run in simulation as concurrent assertions in
``bnh_harq_rx_held_book_chk`` and ``bnh_reorder_harq_book_chk``, bound to the
two units. The simulation checkers keep their own record and slot shadows
from the units' ports, and judge a replay's end by the unit's own resolution
pulse.

Receive bitmap read port
~~~~~~~~~~~~~~~~~~~~~~~~

The ACK builder's bitmap read meets the receive side in two ways that no
top-level test reaches: it is refused while a duplicate check, verdict or
base step holds the RAM port, and it is granted in the cycle that writes its
word. ``formal/rxchk/rxchk_bitmap.sby`` checks both at the smallest window
(``BUF_BYTES`` of 64 KiB, so 256 seqs in 8 words of 64 bits, and the
fixed 16 pending verdicts).

The harness keeps its own copy of the bitmap for one watched bit of the ring
of two windows. A SKIP in the window and a good verdict set it, in the cycle
the receive side would write it, and it is cleared when base steps so far
that the position leaves the seqs behind base. It is kept as the builder
must read it by the Interface specification (sections "Acknowledgment" and
"Receive") and the Microarchitecture (sections "bnh_rxchk, bnh_reorder and
bnh_ack" and "bnh_rxchk and bnh_ack"): the resolved flag for a seq in
``[base, base + WINDOW)``, one for a seq behind base, because every seq
below base is resolved, and zero for a seq past the window. The word of the
grant cycle includes that cycle's write. The window is measured from the
unit's own base, and the harness asserts that base only passes resolved
seqs. Its environment gives each verdict to the oldest accepted fragment
without one (accepted as the unit answered), never sends a SKIP for a seq
whose fragment is still pending, and, as the builder does, presents a
refused read again with the same word unless a link-up or link-down
intervenes. The builder task checks that last point of ``bnh_ack_build``
itself, to 24 cycles from reset.

The cover task reaches a refused read (``read_refused``), a refused read of
the word that the receive side writes in that cycle
(``read_refused_while_written``) and a granted read forwarded from the write
of its cycle (``read_forwarded``), each within 4 cycles of reset. These
three hit the test plan's cover point for the meeting (Verilator builds and
coverage, section "Cover points"). Two more show that the word check sees
the rules for seqs outside the window: a granted read of a word behind base
that is not live and returns ones (``read_behind_base``), and a granted read
of a bit that base has stepped past inside its word
(``read_after_base_step``). A cover statement that is not reached fails
the task.

The word check is bounded at 9 cycles from reset (bitwuzla). The tenth
cycle took the solver about four times as long as the first nine, and
property-directed reachability had not converged after 3 minutes on the
word check or 10 minutes on the grant and base properties. Closing it would need
invariants that tie the RAM words, the forward registers and the base
search pipeline to the copy, which the harness does not state. Within 9
cycles base moves inside its first word only, so a word that base has passed
is not reached, and the all-ones rule is checked only for the words behind
base at reset. The grant and base properties are checked to the same depth.
The builder task is bounded at 24 cycles, 21 cycles past the first retry
that its cover task reaches. Property-directed reachability closed it unbounded in 58 s
on one core, but in a 2-core CI run it had not finished after 28 minutes and
the task timed out, so the bounded form (30 s, bitwuzla) is what the target
runs.

What the proofs leave out
-------------------------

- ``csr_apb`` models the register file as a one-cycle responder with one
  bit of read data and the APB master with two address bits and one data bit.
  The watch mark rides in write data bit 0, which the bridge carries like
  any other. Metastability is not modelled; the synchronizers are ideal
  two-flop delays. The safe task assumes that a reset of either domain comes
  at least 12 turns of both clocks after the last release. Without that
  assumption the proof finds, with four resets within a few cycles of the
  slower clock, a completion without PSLVERR of an access that was not
  performed.
- ``txbuf_free`` closes by induction only with a shadow location for every
  block (fresh, prefetch queue, list position from the head, or chain
  position from the first block) and invariants that tie the link RAM,
  the prefetch queue and the counts to it. These invariants are asserted in
  the wrapper, so a wrong one fails the proof instead of weakening it. Plain
  bounded checking and property-directed reachability without them stopped
  near 13 cycles and did not converge. The proof does not cover 16 or more
  blocks; the bounded task at 4 blocks reaches recycling by the fifth cycle.
- ``ingress_sched`` scales quanta and lengths down to bytes so that the
  bounds stay small; the 17-bit deficit saturation is not exercised. The
  live task assumes that a DRR class with a valid head is allowed, so a
  class leaves its visit only by running empty or out of deficit. Without
  that assumption the deficit bound fails (see below). The safe task has no
  such assumption.
- ``reorder_lookup`` covers the lookup only. The slot table, the delivery
  contexts and the egress of ``bnh_reorder`` have no proof, and the model
  writes each entry at most once between flushes, as the receive side drops
  duplicates. Its induction rests on invariants stated as assertions in the
  wrapper (the lookup runs ahead of delivery by the queued jobs, which hold
  the next numbers in order).
- ``rxchk_bitmap`` checks the word returned only within 9 cycles of reset,
  so not after base has left its first word. It states no bound on how long
  the receive side may keep the port when checks and verdicts keep coming,
  only that a read is granted in the first cycle the port is free. Its
  verdicts take the order of the unit's own answers, so it does not check
  the duplicate check itself.
- ``hdr`` rests on the word contract, which holds by the exhaustive
  simulation ``golay_word`` and by no proof. The simulation takes about 40 s
  of processor time in Verilator. The header task also assumes that the
  encoder's words are codewords, which the encoder task proves.

Simulation counterparts
-----------------------

Every proved property that does not rest on a proof-only assumption should
also be a concurrent assertion in a bound checker that runs in the
top-level tests. We checked each one against the checker files and the file
lists of the top-level testbench (``rtl/bnh_sim.f``), where the checkers are
bound outside ``SYNTHESIS``.

.. list-table:: Proved properties in the top-level tests
   :header-rows: 1

   * - Proof
     - Checker assertions
     - In the top-level tests
   * - ``csr_apb``
     - ``bnh_csr_chk``: ``ap_req_is_access_in_flight``, ``ap_req_once``,
       ``ap_ok_was_performed``, ``ap_err_near_core_reset``, ``ap_ready_bound``,
       ``ap_req_fields_stable``
     - yes
   * - ``txbuf_free``
     - ``bnh_txbuf_chk``: ``assert_no_double_alloc``, ``assert_free_count``,
       ``assert_free_order``, ``assert_free_head_progress``
     - yes
   * - ``ingress_sched``
     - ``bnh_ingress_chk``: ``ap_class0_first``, ``ap_offer_allowed``
     - yes
   * - ``reorder_lookup``
     - ``bnh_reorder_lookup_chk`` (``formal/reorder/``): ``ap_job_in_order``,
       ``ap_job_queue_bound``
     - yes, bound through the simulation file list ``rtl/bnh_sim.f``
   * - ``rxchk_bitmap``
     - ``bnh_rxchk_chk``: ``builder_read_served``, ``builder_read_never_lost``,
       ``builder_read_granted_when_free``, ``builder_read_forwarded``;
       ``bnh_ack_chk``: ``bitmap_read_presented_again``
     - yes, but no top-level test makes the reads meet, so the retry and
       forward assertions never trigger there
   * - ``hdr``
     - ``bnh_hdr_code_chk`` (``formal/hdr/``): ``correct_a``, ``detect_a``;
       ``bnh_hdr_dec_chk``: ``good_is_near_a``, ``latency_a``
     - partly: ``correct_a`` and ``detect_a`` need the injected error
       pattern, which only the harness knows, so they run as SVA only in
       ``formal/hdr/tb_hdr_code.sv``, which is not in the regression. In the
       top-level tests ``good_is_near_a`` checks that every good header lies
       within three bits of the received block in every word with the count
       of corrected bits, and ``hdr_corrupt`` checks that headers with four
       flips in a word are refused and counted.

The word check of ``rxchk_bitmap`` needs the harness's copy of the bitmap,
so it is proof-only. In simulation ``builder_read_forwarded`` checks the
forwarded word and ``builder_read_granted_when_free`` the grant, and the
assertion on base, ``span_within_window``, bounds end against base only.

The deficit bound and the scheduler's liveness rest on the assumption on
class_ok above, which the full design does not meet, so they are proof-only.
The watched-entry slot property of the lookup needs the slot table's
contents, so it is proof-only. The word contract of ``hdr`` is checked by
the exhaustive simulation, not by a checker. The APB checker is exercised by
``formal/csr/tb_csr_apb.sv`` (file list ``formal/csr/tb_csr_apb.f``, top
``tb_csr_apb``), which drives random reads and writes into ``bnh_csr`` while
either domain is reset at random times, also in the middle of an access, and
fails unless at least half the accesses complete and some are refused. Its
wait bound of 25 pclk edges holds for clocks within a factor of three of each
other.

Planted bugs
------------

To show that each proof can fail, we applied the one-line changes below to
copies of the RTL and ran the proof on the copy. These are deliberate test
bugs and never part of the product.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Unit
     - Change
     - Caught by
   * - ``bnh_csr_apb``
     - alignment after a reset skipped (``align_need_q`` left out of
       ``ready_p``)
     - safe: request fields change only while the clk side holds no request
   * - ``bnh_csr_apb``
     - clk side's acknowledgment reset to 0, so it takes the level it sees
       right after its reset
     - safe: access in flight, clk out of reset during it
   * - ``bnh_csr_apb``
     - read data not returned (``prdata <= '0`` on completion)
     - safe: read returns the core's data
   * - ``bnh_csr_apb``
     - ``!busy_c_q`` dropped from ``apb_reg_req``
     - safe: completion without PSLVERR performed once
   * - ``bnh_txbuf_free``
     - last list block not counted off (``walk_ret`` only)
     - bmc4: free plus owned equals the store size; prove8 undecided
   * - ``bnh_txbuf_free``
     - splice onto an empty list keeps the old head
     - bmc4: no hand-out of an owned block; prove8 undecided
   * - ``bnh_txbuf_free``
     - list walk not held off by a payload link read
     - bmc4: no hand-out of an owned block; prove8 undecided
   * - ``bnh_ingress_sched``
     - pick always from the DRR pointer (``pick_cls = ptr_q``)
     - safe: class 0 first
   * - ``bnh_ingress_sched``
     - a busy head counted as a candidate
     - safe: only allowed heads offered
   * - ``bnh_ingress_sched``
     - deficit not carried when the head does not fit
     - live: picked by the second visit
   * - ``bnh_reorder_lookup``
     - job pushed into a full queue
     - prove: queue holds at most 2 jobs, lookup ahead by the queued jobs
   * - ``bnh_reorder_lookup``
     - lookup number advanced by 2
     - prove: lookup ahead of delivery by the queued jobs
   * - ``bnh_reorder_lookup``
     - a snooped write takes the read's slot instead of its own
     - prove: watched entry delivered from its own slot

   * - ``bnh_rxchk_bitmap``
     - same-cycle write not forwarded to the builder (``ack_byp_q <= 1'b0``)
     - bmc: watched bit of a granted read, at step 3
   * - ``bnh_ack_build``
     - scan steps on a refused read (``rd_issue = rd_want``)
     - the builder harness run bounded: refused read asked again, at step 3
   * - ``bnh_hdr_dec``
     - Golay words taken from the block in reverse order
     - header: fields returned
   * - ``bnh_hdr_dec``
     - count of corrected bits without the last word
     - header: count of corrected bits
   * - ``bnh_golay_dec``
     - row test of the message half at one parity error instead of two
     - ``golay_word``: ``correct_a`` in simulation

One change was not caught: taking ``core_up_p`` from ``rst_n`` instead of
the clk side's up flag in ``bnh_csr_apb``. The safe task passes with and
without it, because under its reset spacing no alignment is in progress
when clk is reset, so the flag only matters for resets closer together than
the proof allows. No planted bug of the current bridge was run against the
live task.

Coverage
--------

``make coverage`` builds the top-level testbench once per parameter set of
the regression list (min and default) and the IRS testbench at depths 8 and
16, all in Verilator with line coverage, which also counts every branch of
an ``if`` or ``case``. Toggle coverage is off. Every top-level row of the
regression list and every IRS row runs with its own seed, error rate and
build, and the points of all runs, both builds and both instances of the
two-instance testbench are merged, so a line counts as hit when any
instance reached it in any run. A run counts only if it passes or is a
listed known issue. ``COV_JOBS`` sets the runs and compile jobs at a time,
``COV_PLUSARGS`` adds plusargs to every top-level run, and the target fails
below ``COV_MIN`` (90 %) on lines or branches.

The C++ of the coverage builds is compiled at -O0 under one make, so the
jobs are shared between the builds. The compile dominates the target: the
design alone gives about 190 MB of C++ at the default sizes and 100 MB at
the minimum sizes.

Excluded as groups, by ``dv/coverage/bnh_cov.vlt``:

- the testbenches (``dv/``) and formal harnesses (``formal/``), which are not
  the design;
- the bound checkers (``rtl/*_chk.sv``), which only observe;
- the RAM macro simulation models (``rtl/models/``), which stand in for the
  PDK's macros and are not taped out.

Nothing else is excluded. The target prints lines and branches hit per unit
(units as in the mutant table, with the RAM wrappers, synchronizers and
package under ``ram``, ``sync``, ``rst`` and ``pkg``), writes the lines never
reached to ``build/cov/missed_lines.txt``, and sums the model's cover counts
over all logs. The cover points that the model does not count yet are
printed as not known to be hit.

We have not yet completed ``make coverage`` on the shared machine. With the
eight cores loaded by other work (load average 60 to 90), Verilator took 6,
11, 13 and 29 minutes for the IRS builds at depths 8 and 16 and the
top-level builds at the minimum and default sizes, and the C++ compile at
three jobs had finished about 60 of its 500 files after 18 minutes, so we
stopped it. The top-level rows therefore have no figure yet, and neither
has the 90 % target. Only the IRS testbench rows ran:

.. list-table:: Coverage of the IRS testbench rows (irs_d8 seeds 3 and 4, irs_d16 seeds 1 and 2)
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - ``irs_dec``
     - 225 of 251 (89.6 %)
     - 150 of 150 (100 %)
   * - ``irs_enc``
     - 117 of 127 (92.1 %)
     - 39 of 40 (97.5 %)
   * - ``ram``
     - 1 of 1
     - 2 of 2
   * - all
     - 343 of 379 (90.5 %)
     - 191 of 192 (99.5 %)

Of the 36 lines missed, 34 are in functions (``bnh_rs_chien_forney``,
``bnh_rs_enc_lane``, ``bnh_rs_root_count``, ``bnh_rs_syndrome``) that
Verilator evaluates at elaboration or folds into their callers, so their
own lines never count as run. The other two are default arms of case
statements in ``bnh_irs_enc`` that no legal state reaches. We have not
excluded any of them, because an exclusion by line number would go stale
with every edit.

The model's cover counts come from the top-level logs only, so none were
read.

Mutants
-------

The mutants are deliberate test bugs: one-line faults of the RTL, each
applied only to its own copy of the tree under ``build/mut/``, never to the
product. ``dv/mutants/draw.sh`` drew the lines once with ``shuf`` across the
units, half in control logic, and picked each line's fault from the fixed
list of operators in ``dv/mutants/mutants.py``. The table
``dv/mutants/mutants.tsv`` keeps every row's old and new text, the test
that kills it and its last result. It was committed before any run. A row
leaves it only when it no longer builds or its line is gone, and later draws
only add rows.

``make mutants`` runs every row, two at a time (``JOBS``). The runs of each
row are in ``dv/mutants/tests.tsv``: test, seed, error rate, build and a
cycle cap, tried in order until one fails. Each is the shortest run we found
that kills the row, at ``min`` where that build kills it. The cap is about
1.5 times the cycles of the same run on the unchanged RTL and is enforced by
the testbench's cycle watchdog (``+MAX_CYCLES``), so a mutant that hangs is
killed by the watchdog. A row on a HARQ unit runs that unit's own testbench
(``harq_tx``, ``harq_kept``, ``harq_rx_req`` and the others of the regression
list) at the buffer size and depth of the run's build, under the bench's own
cycle watchdog, so its cap is ``-``. The script that runs each bench is the
one the regression uses (``dv/scripts/unit_bench.sh``). Every run must first
pass on an unchanged copy. A
mutant run gets ten times that run's wall time plus two minutes, and a
wall-clock time-out is not a kill, nor is a build error. A failing check, a
bound assertion or the watchdog kills a mutant.

A survivor with a proof ``dv/mutants/equiv/ID.sby`` is run against the
unchanged RTL by SymbiYosys with every input and reset free, and counts as
equivalent when the proof passes. A proof ``dv/mutants/equiv/ID.ys`` is a
Yosys script instead: it matches every register and output of the unchanged
module and of the mutant copy by name and proves them equal over two steps
and then by induction (``equiv_simple``, ``equiv_induct``), and the row counts
as equivalent only when every ``equiv_status -assert`` of the script
reports every cell proven. This kind of proof needs the two copies to keep
the same registers with the same reset values. A register that the mutant
changes can be left unmatched by naming it in ``dv/mutants/equiv/ID.blacklist``,
and the induction must then show that it reaches no matched point. At most two survivors may be waived, each
with its reason in ``dv/mutants/waivers.tsv``. A row whose line is gone stays
in the table as ``line-gone`` and counts as gone only while the line is
still missing. The target fails on any other survivor, on a third waiver,
and when fewer than 30 rows have their line.

The lines of m13, m19, m21 and m24 were rewritten after the first draw. We
drew four more rows, m31 to m34, with ``dv/mutants/draw.sh --add 4
dv/mutants/draw2.rand``, whose random source is ``draw.sh --new-source
"bonham-dll mutants second draw"``, and committed them before their first
run. The script's unit shares gave one row each to the reorder, ACK, burst
and top units, three in control logic and one in data, because every
candidate line of the top unit is control logic. The line of m27 was
rewritten later, and ``draw.sh --add 1 dv/mutants/draw3.rand`` (phrase
"bonham-dll mutants third draw") added m35, again in the top unit. Of the 30
rows that had their line then, 17 were in control logic and 13 in data, because
the five rows lost (two control, three data) were replaced through the
script's unit shares, which do not look at the class of the rows lost.
The line of m26 changed when the Berlekamp-Massey solver gained the replay decoder's extra
correction, and ``draw.sh --add 1 dv/mutants/draw4.rand`` (phrase "bonham harq draw four") added
m36, in the top unit. It was run once before it was committed: it survived ``smoke`` seed 2 at
``min``, which does not read the counters its fault merges, and its test was then set to
``mut_counters``, which kills it. Of the 30 rows that now have their line, 18 are in control
logic and 12 in data.

The counter merge of the top gained the HARQ receiver's vector, so the lines of m30 and m36 are
gone too, and 28 rows kept their line. We then let the draw reach the HARQ units: their file list
``rtl/harq.f`` is among the candidate lists, each file's unit is named after it (``harq_tx`` for the
sender's five files, ``harq_rx_req`` for the request builder's four, ``harq_rx`` for the receiver
and its held list, and ``harq_kept``, ``harq_replay``, ``harq_patch``, ``harq_crc``), and each unit's
row is killed by its own testbench. ``draw.sh --add 10 dv/mutants/draw5.rand 'harq_*'`` (phrase
"bonham harq draw five") drew m37 to m46 from the 1,199 candidate lines of these units alone. The
unit shares gave one row to each of the seven units and the three spare rows to the three largest
(sender, request builder and patch mapper), five in control logic and five in data. Each row runs
its bench at ``min`` seed 2 and then at ``default`` seed 1, the two rows of CI's list, and the rows
were committed before their first run. Of the 38 rows that now have their line, 21 are in control
logic and 17 in data.

The table below gives the results of the last ``make mutants`` run on the
current RTL, which ``dv/mutants/mutants.tsv`` records in its status column.
A result "within N cycles" ran under that cycle cap. m06, m07, m14, m15 and
m29 were killed by the cap itself: their tests ran past 1.5 times their
cycles on the unchanged RTL. The run before it, without caps, killed each of
them with the same test. The other kills are failing checks or bound
assertions.

.. list-table:: Mutant rows on the current RTL (make mutants)
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Fault
     - Result
   * - m01
     - ack
     - control
     - ne_to_eq
     - killed by ``ack_latency`` seed 1 min within 60000 cycles
   * - m02
     - burst
     - control
     - zero_to_one
     - killed by ``ack_loss`` seed 2 min within 120000 cycles
   * - m03
     - rxchk
     - data
     - add_to_sub
     - killed by ``ber`` seed 2 min within 120000 cycles
   * - m04
     - reorder
     - control
     - index_plus_one
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m05
     - irs_dec
     - control
     - eq_to_ne
     - killed by ``irs_d8`` seed 3 min
   * - m06
     - hdr
     - control
     - negate_condition
     - killed by ``hdr_corrupt`` seed 2 min within 140000 cycles
   * - m07
     - ack
     - data
     - sub_to_add
     - killed by ``ack_loss`` seed 2 min within 120000 cycles
   * - m08
     - csr
     - control
     - lor_to_land
     - line gone (the bridge now carries accesses by a level handshake); proved
       equivalent while it stood (``dv/mutants/equiv/m08.sby``)
   * - m09
     - rxchk
     - control
     - negate_condition
     - survives ber seed 2 min within 120000 cycles; waived
   * - m10
     - reorder
     - data
     - sub_to_add
     - killed by ``egress_stall`` seed 1 min within 320000 cycles
   * - m11
     - ingress
     - control
     - add_to_sub
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m12
     - rxchk
     - data
     - drop_not
     - killed by ``ber`` seed 2 min within 120000 cycles
   * - m13
     - ingress
     - control
     - eq_to_ne
     - line gone
   * - m14
     - txbuf
     - control
     - one_to_zero
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m15
     - hdr
     - data
     - index_plus_one
     - killed by ``hdr_corrupt`` seed 2 min within 140000 cycles
   * - m16
     - txbuf
     - control
     - zero_to_one
     - killed by ``reset_clk`` seed 2 min within 170000 cycles
   * - m17
     - burst
     - control
     - zero_to_one
     - line gone (the section flag left the burst FSM); proved equivalent while it stood
       (``dv/mutants/equiv/m17.sby``)
   * - m18
     - ack
     - data
     - add_to_sub
     - killed by ``mut_ranges`` seed 1 min within 70000 cycles
   * - m19
     - ingress
     - data
     - index_plus_one
     - line gone
   * - m20
     - irs_enc
     - control
     - negate_condition
     - killed by ``irs_d8`` seed 3 min
   * - m21
     - la
     - control
     - negate_condition
     - line gone
   * - m22
     - reorder
     - data
     - index_plus_one
     - killed by ``cq_full_other_class`` seed 1 default within 300000 cycles
   * - m23
     - burst
     - data
     - eq_to_ne
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m24
     - la
     - data
     - add_to_sub
     - line gone
   * - m25
     - irs_enc
     - data
     - sub_to_add
     - killed by ``irs_d8`` seed 3 min
   * - m26
     - irs_dec
     - data
     - sub_to_add
     - line gone: the locator length now adds the replay decoder's eight extra symbols of
       correction (``EXTRA / 2``), 0 in the decoder (killed by ``irs_d8`` seed 3 min before)
   * - m27
     - irs_dec
     - data
     - index_plus_one
     - line gone
   * - m28
     - csr
     - data
     - index_plus_one
     - killed by ``regs`` seed 2 min within 12000 cycles
   * - m29
     - txbuf
     - data
     - sub_to_add
     - killed by ``ack_loss`` seed 2 min within 120000 cycles
   * - m30
     - top
     - control
     - or_to_and
     - line gone: the merge gained ``hqr_csr_cnt`` (killed by ``mut_counters`` seed 1 min before)
   * - m31
     - reorder
     - control
     - drop_not
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m32
     - ack
     - control
     - zero_to_one
     - survives mut_ack_lat seed 1 min within 65000 cycles; waived
   * - m33
     - burst
     - data
     - land_to_lor
     - killed by ``rx_cap_live`` seed 1 small_deep within 200000 cycles (its own run,
       ``dv/mutants/run.sh m33``, after its line moved)
   * - m34
     - top
     - control
     - and_to_or
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m35
     - top
     - control
     - or_to_and
     - killed by ``smoke`` seed 2 min within 60000 cycles
   * - m36
     - top
     - control
     - or_to_and
     - line gone, as m30 (killed by ``mut_counters`` seed 1 min before, survived ``smoke`` seed 2
       min)
   * - m37
     - harq_patch
     - control
     - add_to_sub
     - killed by ``harq_patch`` seed 2 min
   * - m38
     - harq_rx_req
     - control
     - zero_to_one
     - equivalent (``dv/mutants/equiv/m38.ys``)
   * - m39
     - harq_tx
     - control
     - zero_to_one
     - survives ``harq_tx`` seed 2 min and seed 1 default; not waived, no proof
   * - m40
     - harq_kept
     - control
     - land_to_lor
     - killed by ``harq_kept`` seed 2 min
   * - m41
     - harq_tx
     - data
     - zero_to_one
     - killed by ``harq_tx`` seed 2 min
   * - m42
     - harq_rx_req
     - data
     - index_plus_one
     - killed by ``harq_rx_req`` seed 2 min
   * - m43
     - harq_replay
     - control
     - negate_condition
     - killed by ``harq_replay`` seed 1 default (the bench's watchdog)
   * - m44
     - harq_rx
     - data
     - index_plus_one
     - killed by ``harq_rx`` seed 2 min
   * - m45
     - harq_crc
     - data
     - shr_to_shl
     - killed by ``harq_crc`` seed 2 min
   * - m46
     - harq_patch
     - data
     - eq_to_ne
     - equivalent (``dv/mutants/equiv/m46.ys``)

- m08 changed, before the bridge's level handshake removed its line, the
  refusal of an access in flight from "clk or the
  handshake is in reset" to "both are in reset". Both signals fall together
  with ``rst_n`` and an access is in flight only while both are up, so the
  two conditions agree in every reachable state. The proof
  ``dv/mutants/equiv/m08.sby`` (abc pdr) shows that the bridge and the
  mutant give the same outputs for any inputs, clocks and resets after a
  common reset. Its negative control, the refusal removed, fails the same
  proof with a trace in which an access cut off by ``rst_n`` completes
  without PSLVERR.
- m09 holds the receive check's count of blocks in flight to the store at
  zero. The count matters only when a class's store room is below the
  credit that the peer holds. ``store_full`` fills a 24-block class store
  through the credit and drains it at 5 % egress without one fragment
  resent, and passes with and without the mutant. A capacity lowered while
  linked does not reach the case either, because the store keeps the
  capacities of the link-up until the next link-down (``rx_cap_live``).
  ``make mutants`` runs only ``ber`` on this row.
- m17 reset the burst FSM's section flag to 1 instead of 0. Its line is gone,
  because the answer now waits for the ACK builder's current-section flag, and
  the proof below ran on the RTL that had it. The flag was
  read only when an answer is pending, and the only event that makes an
  answer pending, the end of a received burst, clears the flag in the same
  cycle, so the reset value is never read. The proof
  ``dv/mutants/equiv/m17.sby`` (abc pdr) shows that the FSM and the mutant
  give the same outputs for any inputs and resets after a common reset. Its
  negative control, the flag set instead of cleared at the end of a
  received burst, fails the same proof at step 2.

- m32 resets the ACK latency run flag to 1, so its count runs from reset
  until the first burst heard. A section is built only after a build
  start, which the receive check gives only for a burst end that it has
  counted, and that same burst end loads the count with 1 in both copies.
  The first section built after reset therefore reads the same count with
  and without the mutant. ``mut_ack_lat`` reads A's ``ACK_LAT_LAST`` and
  ``ACK_LAT_WORST`` after its first SETUP has gone out with nothing heard,
  and passes with and without the mutant. The row is waived with this
  reasoning. It is a reading of the RTL and not a proof, because ``bnh_ack``
  with its section builder is too large for the kind of proof used for m08
  and m17.
- m38 raises the CRC input valid of the request builder's CRC for one cycle
  after every clear (a build start or link-down) instead of dropping it. The
  clear also zeroes the beat's byte count and drops ``in_first`` and
  ``in_last``, and a beat of no bytes leaves the CRC state as it is and raises
  no result. ``dv/mutants/equiv/m38.ys`` proves the unit and the mutant equal
  at the 64 KiB and 2 MiB builds (``SEC_AW``, ``WORD_W`` and ``RANGE_CNT_W``
  of 2, 7, 6 and 7, 11, 11). The input valid is the only register left
  unmatched (``m38.blacklist``), every other register and output is proved
  equal over two steps, and identical logic of the two copies is shared
  forward only (``equiv_struct`` with multiplexers, flops and ANDs kept out of
  backward merges), because a backward merge ties the two input valids
  together and leaves the constants 0 and 1 to be proved equal. The script
  took 205 s. Its control, the 64 KiB half of the same script over a copy
  whose input valid is always raised, reports the 32 bits of the CRC state
  unproven and fails.
- m39 resets the sender's held-list read flag (``fifo_rd_pend``) to 1. For
  one cycle after reset the sweep sees a beat from the range FIFO that was
  never written, and the head register keeps it as valid. Nothing reads the
  head before the next request's ``start``, because the sweep steps only
  while a list is building, and ``start`` drops the head and clears the flag.
  We found no run that could see it. A proof would need to keep the two
  range FIFOs equal over free read data, since the reset values differ and
  registers cannot be matched. A SymbiYosys wrapper at the 64 KiB build
  (window of 256, four FIFO beats) that asserts the invariants of this
  reading (list state, sweep and written bitmap words always equal, the FIFO,
  head and pending read equal on their live entries while a list is building
  or closing) passed its base case but did not decide. Induction with yices
  had not finished after 10 minutes and abc pdr after 15, so it is not part
  of the tree and the row stays a survivor. This is a reading of the RTL.
- m46 inverts the patch mapper's last-beat test for RS(255,223), so every
  later beat but the last is taken as the last one and the last as an
  ordinary one. At both legal depths 223 mod P + 1 equals P (8 at depth 8,
  4 at depth 16), so the last beat's lane base equals the other beats' and
  the data index is the same. ``dv/mutants/equiv/m46.ys`` proves the mapper
  and the mutant equal at depths 8 and 16 (64 KiB, where the table is a flop
  array). Its control, the depth-8 half of the same script over m37, reports
  23 cells unproven and fails.

m22 reads a class's completion-queue room from the next class. The case it
changes is a class's completion queue full while another fragment of that
class finishes without a pop, for a class other than the last. The longer
tests never met it: a full queue was seen only while one incoming fragment
held both the store's read port and its free port, so the queue drained
before the class could issue again. ``cq_full_other_class`` reaches it at
the default build with short flushed fragments on class 1, 12 to 16 cycles
apart, while B holds that class's egress for 25,000 cycles at a time and
the other classes keep flowing. On the mutant its exact freed-count check
fails (class 1 expected 7,800 blocks at rest, 7,795 seen) and the reorder
checker's in-order assertion fires from about cycle 142,000.
``dv/mutants/run.sh m22`` killed it within its 300,000-cycle cap (the
unchanged RTL passes in 270,433 cycles), in 171 CPU seconds for the
baseline and the mutant together. An earlier row ran ``smoke`` seed 3 at
``min``, where the one class reads outside the array and the simulator's
two-state value for that read stalled delivery. That kill rested on the
simulator's value for an undefined read, and is replaced.

One run of ``make mutants`` (``JOBS=2``, ``SIM_THREADS=1``) took 1,735 CPU
seconds (1,671 user and 64 system, as ``time`` counted them for the whole
target) and 1,300 s of wall time on the shared machine, under a load
average near 20. It ran 13 baselines, the 30 rows that have their line,
the check of the five gone lines and the proofs of m08 and m17, and failed
on m22 only, before m22's run was changed to ``smoke`` seed 3 at ``min``.
That run alone (its baseline and the mutant) took 44 and 51 CPU seconds
in two runs (user and system time of ``run.sh m22``). The 110-minute CI
budget on two cores leaves about 7,400 CPU seconds beside the regression's
5,800. The run
before it, without cycle caps, with 16 baselines (some at the default
build) and with ``store_full`` still on m09, took 2,446 CPU seconds.

The last run of the whole table, with the HARQ rows (``dv/mutants/run.sh --ci --record``,
``JOBS=2``), took about 7.5 minutes of wall time under a load average near 5. It ran 25 baselines,
all of which passed, and the proofs of m08, m17 and m46, and it found m38 and m39 surviving. They
are listed as open in the known issues, which ``make mutants`` reads, so it reports them and does
not fail on them; they are not waivers. Its CPU time was not counted. ``dv/mutants/run.sh --record
m38 m39`` then ran the four bench baselines, both rows on their benches and the proof of m38 in 3.5
minutes of wall time, and ended with m38 equivalent and m39 survived.

HARQ codec and receive-side testbenches
---------------------------------------

Each HARQ part has a testbench of its own that checks it against an independent reference, beside
the top-level HARQ tests of the test plan. Expected values come from
Python galois (0.4.12) or zlib through generators kept in ``dv/scripts/``, whose vectors are kept in
``dv/tests/cases/``, or from models written in the bench from the interface specification. Each
bench binds the unit's checker and runs in the simulator and in Verilator.

.. list-table::
   :header-rows: 1

   * - Bench (command)
     - Unit
     - What it checks
   * - ``tb_irs_enc`` (``make irs-enc``, both depths)
     - ``bnh_irs_enc``
     - Every beat sent and every redundancy value against ``gen_ir_vectors.py`` (galois), and every
       value again from the captured coded beats with the bench's own field tables. The exact
       cycle of each value. A second encoder with HARQ tied off runs beside it, and every other
       output must match in every cycle, with HARQ on, off and switched at random, and across two
       resets in mid-block.
   * - ``tb_harq_replay`` (``dv/irs/run_replay.sh``)
     - ``bnh_harq_replay``
     - Corrections and done records of 258 codewords a seed from ``gen_harq_vectors.py`` (galois,
       checked against reedsolo): every mode, t+1 to t+8 errors, errors in parity slots,
       miscorrected and correct RS(255,249) suspects, and words that fail again. Each mode's
       decodable words run back to back with the patch side always ready and ready half the time,
       and the rate is asserted at 36 cycles per codeword at t = 3 and 8 and 52 at t = 16.
   * - ``tb_harq_crc`` (``make harq-crc``, 64 KiB and 2 MiB)
     - ``bnh_harq_crc``
     - Final CRC words and verdicts of records with payloads of 1 to 4,096 bytes and several
       corrections each (same record back to back, interleaved records, trailer bytes), against a
       CRC-32 of the corrected payload recomputed in the bench and 12 records from
       ``gen_harq_crc_vectors.py`` (zlib).
   * - ``tb_irs`` (``make test TEST=irs_d8``, ``irs_d16``)
     - ``bnh_irs_dec``
     - The decoder's own testbench, with HARQ vectors from ``gen_irs_vectors.py`` (galois and
       reedsolo) beside the earlier ones: every mode at both depths with failed words of each of
       t+1 to t+8 errors, errors in parity slots, RS(255,249) words with 4 to 8 errors that decode
       wrongly in exactly three symbols and right three-error words, limits of 5, 2 and 0, a
       truncated burst and FEC off with HARQ on. Every offer's syndromes, suspect flag and fix
       positions and values, the all-or-none rule, the kept and suspect flags of the output beats
       and the counts are checked, and with HARQ off the earlier bursts give the earlier outputs.
   * - ``tb_harq_patch`` (``make harq-patch``, 64 KiB depth 8 and 2 MiB depth 16)
     - ``bnh_harq_patch``
     - Random regions of held and unheld fragments laid out by the slot rules in every mode, with
       random corrections and backpressure on both outputs. Every CRC-table request, merged beat
       patch and done record is checked against offsets computed the plain way in the bench.
   * - ``tb_harq_kept`` (``make harq-kept``, 64 KiB depth 8 and 2 MiB depth 16)
     - ``bnh_harq_kept``
     - Bursts of kept codewords whose syndromes come from the replay vectors, split into the
       first-reception part and 16 IR values, with IR sections in request order and entries
       corrupted past the header code, duplicated, for the wrong burst or missing. The corrections
       and done records, the fails of codewords without an entry, and the accepted and rejected
       counts are checked against the bench's model, as are bursts refused a bank.
   * - ``tb_harq_rx`` (``make harq-rx``, 64 KiB depth 8 and 2 MiB depth 16)
     - ``bnh_harq_rx``
     - Bursts of random fragments over blocks with kept codewords from the replay vectors, each
       received with the vector's errors (or two damaged bytes for a word that fails again) and held
       with its received CRC-32 and CRC field. The bench keeps each held payload as the reorder
       store would and applies every patch to it, with IR sections of good, corrupted and missing
       entries and bursts with no section. Each held record must get exactly one verdict, recovered
       exactly when none of the kept codewords in its payload, padding or CRC field failed again,
       and a recovered payload must equal the one sent. Also checked are patches only for held
       records, no verdict in a link-down cycle and nothing after three link-downs in mid-replay,
       every output idle while HARQ is inactive, and counters 36, 37 and 42 to 44. Holds come in
       consecutive cycles at random, and some bursts hold only part of their fragments, so kept
       codewords that no held fragment lies over must be dropped without a done record or a count.
       A bank without an accepted entry must release its records within 64 cycles over one a
       record, bursts heard as their header alone must end a bank's wait, and holds that trail the
       next burst's start must be refused. Two rate runs a
       mode give every kept codeword an IR entry, with the patch port ready in a random half of the
       cycles, and the rate taken between done records of decoded codewords must be 36 cycles per
       codeword at t = 3 and 8 and 52 at t = 16. Done pulses are spaced at least one IRS block
       apart.

Results of the runs made for this note, all passing:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make irs-enc SEED=2``
     - depth 8 and depth 16 pass; at depth 16, 1,185 codeword values and 16,751 cycles compared
       with the encoder with HARQ off
   * - ``SIM=tools SIM_CMD=tools/simulate SEED=3 dv/irs/run_replay.sh``
     - pass (four-slot decoder of the earlier RTL): 13,514 corrections and 830 done records (64
       failed, 47 suspects). With eight slots, ``make test TEST=harq_replay`` gives 32.00, 33.00
       and 49.00 cycles per codeword at t = 3, 8 and 16 always ready, and up to 34.53 at t = 8
       with ready half the time
   * - ``make test TEST=irs_d8 SEED=3 PARAMS=min``, ``TEST=irs_d16 SEED=1``
     - both pass; 103 and 174 kept-store offers checked
   * - ``make harq-patch SEED=3``
     - both sizes pass; at 2 MiB 4,754 corrections, 2,002 in payloads and 16 in CRC fields, 493
       merged into 1,509 beat patches, 576 done records
   * - ``make harq-kept SEED=2``
     - both sizes pass; at 2 MiB 5,367 corrections and 712 done records (271 without an entry), 500
       entries accepted and 347 rejected as the model expects
   * - ``make harq-rx SEED=2``
     - both sizes pass; at 2 MiB 764 holds (113 in consecutive cycles), 71 recovered, 626 released,
       67 flushed, 4,173 patches, 124 codewords failed again as the model expects, 61 kept
       codewords dropped under no held fragment, at most 30.45, 33.00 and 49.13 cycles per kept
       codeword at t = 3, 8 and 16, and a verdict tail of up to 14 cycles (30.20, 33.79, 49.27 and
       13 at 64 KiB)

HARQ sender testbench
---------------------

``bnh_harq_tx`` is not in ``bnh_top`` yet, so it has a testbench of its own, ``dv/harq/tb_harq_tx.sv``
(file list ``dv/harq/tb_harq_tx.f``, run script ``dv/harq/run.sh``). It runs in the simulator and in
Verilator, and the regression runs it in the simulator at the builds ``default``, ``min``,
``small_deep`` and ``large_shallow`` (``make test TEST=harq_tx PARAMS=min SEED=2``). The unit's
checker is bound in every run.

The bench keeps its own copy of both redundancy banks, of the request waiting to be served and of
the peer-held list. Its header code (CRC-16, Golay words and interleave) and its CRC-32 are written
from the interface specification, and before the first cycle it checks them against the three
worked blocks of the section "Header code" and the CRC-32 of ``123456789``. It opens with a burst of
every stored block at RS(255,223) and a request for every codeword, taken whole, which saturates the
count at 4,095 in the 2 MiB builds. Each exchange after that sends one of our bursts, in a random mode
or with FEC off and often with a block count around the mode's stored limit, and then a region of
the peer's with one of these requests:

- good, naming our last burst, with block entries at random, around the last stored block or past
  it, and lanes above ``IRS_DEPTH``;
- a good CRC over a wrong burst_num;
- a bad CRC, a failed byte inside the section, a region cut inside or before it, an empty section;
- a section with a good CRC that breaks the format (falling or overlapping ranges, a range of no
  seqs or past the window, falling blocks, bits 15:12 of a block entry, bytes 6 and 7 of the head,
  ``req_len`` or ``ack_len`` not a multiple of four);
- a SETUP, SETUP_ACK or another epoch's burst, which must change nothing.

The lists hold from no range to ``HARQ_HELD`` ranges, packed or spread, including one range over the
whole window from an unaligned seq and the order that fills the range FIFO most. The request starts
at any word of its beat and beats come with gaps. After each region the bench waits for
``hqt_buf_list_ready``, compares the count, and reads every word of the list through the query port.
Then it takes the request whole or in part while our next burst's values are written, takes it with
the stream stalled while another good request arrives (which must not be served), lets the next
burst drop it, takes the link down (also in the middle of a stream), or turns HARQ off for a burst.
Every IR beat is compared byte for byte with the entry built from the bench's values, with
``hqt_bst_ir_last`` on the last taken entry and nothing more.

By hand we applied the one-line changes below to copies of ``rtl/`` and ran the bench on each copy
in the simulator, 80 exchanges from seed 1 up to seed 5 until one failed. These are deliberate test
bugs and never part of the product, and they are not rows of ``make mutants``. Every one was
caught, by the bench's model or by the checker.

.. list-table:: Deliberate test bugs in the HARQ sender
   :header-rows: 1

   * - Change
     - Caught by
   * - highest lane first within a block
     - ``entries_in_request_order``
   * - value halves of a pair swapped
     - the bytes of the first entry
   * - the last flag one entry early
     - ``last_entry_is_the_count``
   * - the IR output register cleared while stalled
     - ``ir_stable_while_stalled``
   * - CRC, failed bytes, epoch, burst type, head bytes 6 and 7, or the rule on ``req_len`` and
       ``ack_len`` not checked
     - the count after that request, at seed 1
   * - block order or zero-length ranges not checked
     - the count after a malformed request, at seed 2
   * - the window limit of ranges not checked
     - the count after a malformed request, at seed 1
   * - a region cut inside the section not seen
     - the wait for ``hqt_buf_list_ready`` (the verdict never came)
   * - RS(255,249) stored up to the RS(255,223) limit
     - the count, at seed 3
   * - a lane bit above bit 15 of the entry let through
     - the count
   * - count not saturated (2 MiB)
     - the count of the opening full burst (608 against 4,095)
   * - served while entries go out
     - ``served_only_when_idle``
   * - the take's count ignored
     - the number of entries
   * - a request kept over our next burst
     - the count after that burst
   * - our last burst kept over a link-down
     - ``linkdown_clears_all``
   * - word flags kept from the last sweep
     - ``held_word_written_once``
   * - the word past the window without the first word's bits; a range ending one bit late
     - the held words
   * - range FIFO bypassed while beats wait, or a beat read from it not swept at once (2 MiB)
     - the held words

Three more changes are equivalent and were not counted: the top's second comparison of the request's
burst_num with our last burst (the parser's comparison at the head decides), the shortcut that ends a
range at a word boundary one word early (the sweep then visits one more word and writes the same
bits), and the bank of a burst's first codeword (it is an even lane, which is written only with its
odd partner, after the switch).

No line or branch coverage was measured for this testbench, and no proof covers the unit.

Known weaknesses found
----------------------

- ``bnh_ingress_sched`` keeps a class's deficit when the class is visited with
  a valid head that is not allowed (class_ok low or head expired). A class
  whose class_ok drops after each pick therefore keeps what it did not spend
  in every round, up to the saturation at 131071 bytes, and can later take
  that many bytes in one visit while the other DRR classes wait. Without the
  assumption on class_ok the deficit bound fails after 19 cycles, with a
  deficit of 4 bytes against 2-byte quanta and 1-byte fragments. Resetting the
  deficit whenever a class leaves its visit without being served would bound
  it by one quantum plus one fragment.
