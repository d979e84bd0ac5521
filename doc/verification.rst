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
     - ``bnh_csr_apb`` with its synchronizers; two free clocks and two free
       resets at any interleaving
     - A core access is the APB access in flight, that access started with clk
       out of reset and clk has not been reset since, its write, address and
       data are the master's, and it is performed once. A completion without
       PSLVERR was performed, and a read returns the data the core gave.
       PSLVERR is raised at most 2 pclk edges after a clk reset was released.
     - unbounded
   * - ``csr_apb`` (live)
     - same, each clock rising at least every 6 proof steps, so one clock is
       at most 3 times faster than the other
     - An access waits at most 25 pclk edges for PREADY while both domains are
       out of reset, including the handshake restart after a reset.
     - unbounded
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
   * - ``hdr`` (word, header)
     - header code of the header unit
     - Golay word and header round trip with injected errors (written with the
       header unit)
     - word: k-induction, 4 steps; header: 8 cycles

The bounds of ``csr_apb`` (2 and 25 pclk edges) and ``ingress_sched`` (2
visits, 4 cycles) are the smallest that pass: one less fails the proof.
An induction proof that a planted bug leaves undecided still fails the
target; the bounded task of the same unit gives the counterexample.

What the proofs leave out
-------------------------

- ``csr_apb`` models the register file as a one-cycle responder with one
  bit of read data and the APB master with two address bits and one data bit.
  The watch mark rides in write data bit 0, which the bridge carries like
  any other. Metastability is not modelled; the synchronizers are ideal
  two-flop delays.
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

Simulation counterparts
-----------------------

Every proved property that does not rest on a proof-only assumption is also
a concurrent assertion in the unit's bound checker, so that it is checked in
every simulation.

.. list-table:: Assertions in the bound checkers
   :header-rows: 1

   * - Proof
     - Checker assertions
   * - ``csr_apb``
     - ``bnh_csr_chk``: ``ap_req_is_access_in_flight``, ``ap_req_once``,
       ``ap_ok_was_performed``, ``ap_err_near_core_reset``, ``ap_ready_bound``
   * - ``txbuf_free``
     - ``bnh_txbuf_chk``: ``assert_no_double_alloc``, ``assert_free_count``,
       ``assert_free_order``, ``assert_free_head_progress``
   * - ``ingress_sched``
     - ``bnh_ingress_chk``: ``ap_class0_first``, ``ap_offer_allowed``
   * - ``reorder_lookup``
     - ``bnh_reorder_lookup_chk`` (``formal/reorder/``): ``ap_job_in_order``,
       ``ap_job_queue_bound``

The deficit bound and the scheduler's liveness rest on the assumption on
class_ok above, which the full design does not meet, so they are proof-only.
The watched-entry slot property of the lookup needs the slot table's
contents, so it is proof-only; the lookup checker is not in the file lists
of the full design yet. The APB checker is exercised by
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
     - handshake toggles of the pclk side reset by presetn only
       (``hs_rst_p_in_n = presetn``), so a clk reset replays the last access
     - safe: access in flight, access performed once
   * - ``bnh_csr_apb``
     - handshake toggles of the clk side reset by rst_n only
     - safe: access in flight, started clean
   * - ``bnh_csr_apb``
     - seen toggle never updated (``seen_toggle_c_q <= seen_toggle_c_q``)
     - safe: access performed once
   * - ``bnh_csr_apb``
     - refusal while the core is not ready instead of while clk is in reset
     - safe: PSLVERR only after a clk reset
   * - ``bnh_csr_apb``
     - read data not returned (``prdata <= '0`` on completion)
     - safe: read returns the core's data
   * - ``bnh_csr_apb``
     - core ready never synchronized into pclk
     - live: PREADY within 25 pclk edges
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

One change was not caught: dropping ``!busy_c_q`` from ``apb_reg_req`` in
``bnh_csr_apb``. The seen toggle is updated with every request, so we take
the term to be redundant; the safe task passes with and without it.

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
