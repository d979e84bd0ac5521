Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, with only the
requirements and the plan in hand. They worked concrete cases through it and reported faults they
could show. A second reading of the plan added cases R-1 to R-6, and the protocol models added M-1
to M-3. Later changes to the receive path, the exchange, adaptation and the scheduler were reviewed
the same way, and the new tests at the ports found the cases L-1 to L-16 along with that review.
Row F-1 states the case of L-4 in full, with the port hold and the write of the same cycle, as a
proof covers it. Each row gives the failing case, its severity, the change made and the test or run
that covers it. The status of each covering test is in the known-issues list when it does not pass.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A candidate queued by one ACK walk is queued again by the next, sent twice in one burst, and
       both copies pass the receiver's duplicate check before either verdict sets the bitmap.
     - high
     - Queued flag per descriptor, no descriptor twice in a burst, duplicate check against pending
       verdicts too.
     - pipeline model (``make model``), bound assertions in the transmit store, tests ``ack_loss`` and ``ber``
   * - DR-02
     - An ACK walk at one seq per cycle takes thousands of cycles, so retransmissions slip an
       exchange.
     - medium
     - Peer-bitmap scan at 64 seqs per cycle, queue complete within 160 cycles, frees behind it.
     - test ``ber``, pipeline model
   * - DR-03
     - A clk reset of the initiator alone makes it relink with the same epoch, and the responder keeps
       its old state, so credit underflows and nothing moves.
     - high
     - A SETUP while linked restarts the link unless it repeats the epoch before any DATA or arrives
       while the responder's own burst is decided or on air, and then the initiator's next SETUP
       restarts it.
     - test ``reset_clk``
   * - DR-04
     - Data kept over a link-down overflows the reorder store after link-up and aliases slots.
     - high
     - Link-down flushes the reorder store, counted per class; break flag after link-up.
     - test ``reset_clk``, message model
   * - DR-05
     - A SKIP returned credit while its slot was still held, and discarded fragments never returned
       theirs.
     - high
     - Credit returns exactly when the delivery pointer passes a slot.
     - message model (credit invariant), test ``expiry``
   * - DR-06
     - Both ends time out together and both ACK requests are lost.
     - medium
     - Responder timeout at least twice the initiator's plus a preamble, an ACK_REQ burst and a
       turnaround, and the timer is held from the start of each burst heard until its answer is
       decided.
     - test ``ack_loss``
   * - DR-07
     - One shared credit pool lets a stalled class starve class 0.
     - medium
     - Per-class capacities, reserved and freed counts.
     - test ``egress_stall``
   * - DR-08
     - A delimiter is written before tlast, so a fragment leaves with an unknown length.
     - medium
     - The beat with an open delimiter is held until tlast, and a fragment is eligible only when its
       delimiters are final.
     - test ``maxframe``
   * - DR-09
     - A burst of back-to-back SKIP headers outruns the receive control path and underflows the
       transmit prefetch.
     - high
     - Minimum slot of 288 bytes, counted against ``BURST_MAX``.
     - test ``expiry``
   * - DR-10
     - The corrected-symbol metric saturates in weak modes, so the adaptation table can never move up.
     - high
     - Failed codewords count as t+1, immediate moves up, moves down one row after a hold.
     - test ``adapt_step``
   * - DR-11
     - The ACK-only direction drifts to FEC off and loses its ACK sections when errors rise.
     - medium
     - Bursts without fragments always go in RS(255,223); failed ACK sections feed adaptation.
     - test ``ber``
   * - DR-12
     - With 64-byte frames the delimiters alone cost more than the goodput margin.
     - low
     - The goodput test draws frames uniformly from 64 B to 9,000 B.
     - test ``goodput``
   * - R-1
     - Fragments lost at the end of a burst (a fragment header fails) are never reported missing, so
       they are never resent and can hang the link.
     - high
     - Every sent seq from base up to next_seq that the ACK does not show resolved is missing.
     - message model (fails without the rule), test ``frag_lost``
   * - R-2
     - An unsent fragment expires while its delimiter beat is still held, and the held write lands in
       a block that another class reused.
     - high
     - A fragment is never expired while one of its delimiters is open.
     - test ``expiry_held``
   * - R-3
     - A burst cut off mid-way holds the response timer for ever.
     - high
     - The hold ends at ``RX_HOLD_MAX`` or a new ``bb_rx_first``; the burst is ended internally.
     - test ``cut_burst``
   * - R-4
     - A SETUP whose section is destroyed is still answered, so the link comes up without capacities.
     - high
     - SETUP and SETUP_ACK are accepted only when their section passes its CRC.
     - test ``setup_lost``, message model
   * - R-5
     - A class whose peer stalls fills the shared transmit store and holds class 0 off.
     - medium
     - Per-class transmit-store limits ``TX_LIMIT``.
     - test ``egress_stall``
   * - R-6
     - After a reset of one domain the APB toggle handshake replays a refused or completed write.
     - high
     - Both toggles and their synchronizers are reset by either domain's reset.
     - tests ``reset_clk``, ``reset_pclk``
   * - M-1
     - A lost SKIP is never sent again, so its hole never closes and the window stalls.
     - high
     - A SKIP-pending seq that an ACK shows missing is queued again as a SKIP.
     - message model
   * - M-2
     - The planner reads a candidate in the cycle a newer ACK's scan marks it resolved, and its blocks
       are recycled while its payload is fetched.
     - high
     - Candidates are read only after the latest scan completes and are checked again at the take.
     - pipeline model
   * - M-3
     - A fragment first sent during a scan is judged by an ACK that predates it and freed.
     - high
     - The scan stops at the next_seq of the moment its ACK was accepted.
     - pipeline model
   * - L-1
     - A peer ACK section heard twice (a repeated burst, or an ACK_REQ after a lost answer) is
       accepted while a burst is being planned, and its scan treats the new seqs just taken into
       that burst as missing, so the same burst carries them twice.
     - high
     - The candidate walk stops at the first seq bound in the burst, and seqs queued by a mid-plan
       ACK wait for the next burst.
     - bound assertion that no seq is taken twice into one burst (every test),
       ``ack_read_collide`` with ``+RXQ_COPY_ACK`` run by hand
   * - L-2
     - The answer takes its ACK section when it is decided, so a burst heard later in the turnaround
       is left out of the section sent.
     - medium
     - The answer is decided only once the turnaround has passed.
     - test ``ack_read_collide``
   * - L-3
     - A burst cut off by the next header before its short region has left the decoder is parsed
       with the newer header, so its fragments and ACK section are dropped, and adaptation counts it
       in the later burst's mode.
     - medium
     - One queue of region headers from the header front end feeds the receive check, the ACK parser
       and adaptation, and adaptation gets every header decision.
     - tests ``cut_short_fec``, ``la_cut_burst``
   * - L-4
     - The ACK builder's bitmap read returns zero when it meets a receive-side read, so received
       seqs are reported missing and resent.
     - medium
     - The read is retried until granted and sees the write of the same cycle.
     - bound assertions in the receive check (no top-level test makes the reads meet)
   * - L-5
     - A fragment header with a byte from a failed codeword is failed although it decodes good,
       which ends the burst and cost about 30 % of goodput at RS(255,239) and 1e-3.
     - high
     - A fragment header is judged by its own code and fields.
     - ``make adapt``, tests ``cw_fail_rate``, ``adapt_goodput``
   * - L-6
     - With RS(255,223) left only below 1.0 symbol errors per codeword, adaptation stays there at
       1e-3, where RS(255,239) delivers more.
     - medium
     - Reset value of that row's leave threshold 2.5. One-block bursts near 2.5 can then move
       between the two rows every few bursts (listed).
     - test ``adapt_step``, ``make adapt``
   * - L-7
     - The exchange state machine judges an ACK section with the last header it latched, which for a
       cut burst is the next burst's header: a responder restarts on a DATA section cut by a SETUP
       whose own section failed, takes its capacities from the cut section, and an initiator comes
       up on a SETUP_ACK whose section failed.
     - medium
     - The ACK parser carries each section's own type and epoch with its result, and the state
       machine applies credit, freed counts, SETUP and SETUP_ACK with them. Only the answer follows
       the last header heard.
     - tests ``section_own_hdr``, ``hdr_own_section``
   * - L-8
     - A header beat carrying ``bb_rx_last`` counts ``IRS_DEPTH`` failed codewords and a failed ACK
       section, is not counted as cut off, and moves adaptation up at its close.
     - low
     - Such a burst sends nothing to the decoder. It counts as cut off and adds no codeword, ACK
       section or adaptation step.
     - tests ``no_region_burst``, ``header_alone_burst``, ``cut_short_fec``, ``rx_burst_shapes``;
       bound assertions ``empty_sends_nothing_a``, ``empty_counts_cut_a``
   * - L-9
     - The window assertion took the transmit store's drain from a seq value and missed the planner's
       next seq, which was not restarted at link-down.
     - low
     - The store hands its drain state to the planner and the checker, next seq restarts at
       link-down, and the window rule is asserted in every cycle.
     - tests ``irq_sources``, ``relink_traffic``
   * - L-10
     - The scheduler waited while the visited DRR class's head was busy. A run of expired heads kept
       that class busy at the store for several cycles, so an allowed head of another class waited
       past the 4-cycle pick bound and could leave the planner idle long enough to end the burst.
     - medium
     - A busy class 0 or visited class is waited for once per request, then passed by. A move to the
       next DRR class picks its head in the same cycle.
     - bound assertion ``ap_pick_rate``, tests ``sched_busy_visit`` (default, small_deep),
       ``ack_read_collide``, ``fecoff_flood``, proof ``ingress_sched``
   * - L-11
     - The transmit store dropped every sent and unresolved fragment at a link-down without counting
       it, so frames lost at a link-down could be reconciled only by bounds.
     - low
     - Counters 32 to 35 count these drops per class. The link-down pass leaves the live bit set
       beside the release bit of each dropped seq, the walker tags that chain, and the store counts
       it as the chain goes back. SKIP-pending seqs are not counted.
     - tests ``relink_traffic`` (exact per class against the model), ``stats_exact``,
       ``ldn_drop_regs``
   * - L-12
     - ``adapt_goodput`` with FEC off at BER 1e-3 counted 34 frames lost that the peer delivered
       later. The test's finish step measured its quiet time from a last delivery at cycle 0 and
       settled the scoreboard while those frames, unexpired, were still being resent.
     - testbench only
     - The finish step counts its quiet time from the later of the clean channel and the last
       delivery. The delivered frames were checked byte for byte and were never skipped.
     - ``adapt_goodput`` with ``+FEC=0`` at 1e-3, tests ``fecoff_expiry``, ``fecoff_flood``
   * - L-13
     - A repeated older ACK section (a replayed burst cut off by the next header) loaded freed counts
       older than those held, which gave back credit and broke the credit bound until a newer
       section arrived.
     - low
     - A class's freed count is taken only when it is not behind the one held (modulo 2^20).
     - test ``hdr_own_section``, bound assertion ``ap_credit``
   * - L-14
     - Adaptation kept its own four-entry queue of region modes and counts of open and stale bursts
       in step with the receive check's burst ends only by argument. A slip would judge a burst in
       another burst's mode.
     - low
     - The receive check's burst-end entry carries the mode, the corrected header bits and a flag
       for a header decided before the last link-up. Adaptation keeps no queue or count of its own.
     - ``make adapt``, tests ``adapt_step``, ``la_cut_burst``, ``cut_short_fec``, ``cut_burst``
   * - F-1
     - The ACK builder's bitmap read meets the receive side: it is refused while a duplicate check,
       verdict or base step holds the RAM port, or it is granted in the cycle that writes its word,
       and the RAM returns the old word. A read dropped on refusal or a stale word reports received
       seqs missing, and they are resent.
     - medium
     - A refused read is asked again for the same word in the next cycle, and the write of the
       cycle of a granted read is forwarded to the builder.
     - proof ``rxchk_bitmap`` (``make formal``), bound assertions ``builder_read_served``,
       ``builder_read_never_lost``, ``builder_read_granted_when_free``, ``builder_read_forwarded``
       and ``bitmap_read_presented_again`` (no top-level test makes the reads meet)
   * - L-15
     - A peer DATA burst with FEC off cut off by the next header right after its ACK section: the
       next region's first beat arrived in the cycle of the section's check, which dropped an ALL
       result and reset a BITMAP or RANGES expansion. The result was still counted, so the planner
       waited up to 1,023 cycles for a scan, freed fragments stayed held and missing ones were not
       queued until a later section arrived.
     - low
     - The section store has a bank per region, and one judged section waits while the previous
       one expands or the transmit store still scans it. The check no longer reads the capture's
       length register.
     - bound assertions ``section_applied_after_judged``, ``expansion_runs_to_end``,
       ``section_applied_in_time`` and ``section_not_lost`` in the ACK unit's checker, test
       ``cut_after_section`` (the closest case the ports allow, which does not reach the check
       cycle)
   * - L-16
     - The scheduler held its pick until the planner took it, and a pick left at a burst end stayed
       across a link-down. When the peer came up again with that class's ``RX_CAP`` at 0, the pick
       was never taken and, being held, never expired. No head of another class was offered, so
       class 0 lost its priority and every port was backpressured at its ``TX_LIMIT``.
     - high
     - A link-up withdraws the pick. The scheduler picks again against the new capacities, the
       head can expire again, and a DRR class gets back the deficit charged for the pick and keeps
       its visit. The burst checker's credit bound skips the link-up cycle, in which the new
       capacities meet the closing epoch's counters.
     - test ``held_pick_linkup``, bound assertions ``ap_new_withdrawn``, ``ap_take_not_linkup`` and
       ``ap_credit``, the scheduler's formal task

The HARQ plan was reviewed the same way by a reviewer who had no part in it, working ordinary
operation, limits and errors, and budgets (rows H-1 to H-5), and the HARQ protocol model added M-4.
The results of the tests named here are in the regression (``make test``) and the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H-1
     - At RS(255,249) about 16 % of words with four or more errors are corrected wrongly without a
       failure flag (0.32 % of codewords at 5e-4). Their fragments fail CRC with no failed codeword
       under them, are never held and go again, about 4.8 % of fragments, which puts the 105 Gbps
       target at 5e-4 out of reach.
     - high
     - At RS(255,249) a codeword corrected in exactly three symbols is suspect and kept with its
       correction. A fragment that fails its CRC over kept suspects is held, and the replay undoes
       the first correction. Suspects are asked for only under a held fragment.
     - test ``harq_suspect`` (suspects kept at RS(255,249) and their fragments recovered, against
       the reference model), the receive check's testbench (holds over suspect bytes), and the
       replay testbench (``dv/irs/run_replay.sh``): miscorrected RS(255,249) words undone and
       decoded, correct suspects with an empty net correction
   * - H-2
     - The trailer of a held fragment in the reorder store needs a block that credit did not
       reserve, so at the 64 KiB build with one class ten held 1 KiB fragments behind a hole need
       262 of 256 blocks and a live block is overwritten.
     - high
     - The CRC field as received, and the CRC computed on arrival, go in the held record. The
       store holds payload only.
     - test ``harq_trailer_hole`` at the 64 KiB build with one class (CRC fields in failed
       codewords, delivery in order behind the held slots), the CRC table testbench (``make
       harq-crc``, trailer corrections applied to the record), and the reorder store's bound
       assertion that patch writes land only in a held slot's blocks
   * - H-3
     - A held seq expires at the sender and its SKIP arrives while a patch write to one of its
       blocks waits behind receive writes. The SKIP frees the slot, the block goes to the next
       fragment, and the late write corrupts it.
     - high
     - A SKIP marks a held slot skipped, and its blocks stay until the record retires after its
       last pending write. Link-down drops pending writes with the flush.
     - the reorder store's testbench (``make reorder-harq``: SKIPs of held
       slots meeting unwritten patches in every run, checked), the bound assertions that a held
       slot's blocks are freed only by its late verdict or the flush, and the HARQ protocol model
       (``make model``) with its rule-removal copy of a SKIP that frees at once. The top-level test
       ``harq_skip_held`` reaches SKIPs that meet held records before their verdict (a pending
       patch write itself cannot be seen at the ports)
   * - H-4
     - The transmit store's scan of a peer ACK ends before the same burst's request replaces the
       held list, so a seq released by the replay is masked as held by the stale list and goes
       again two bursts later.
     - medium
     - The scan starts once the same burst's request section has been checked, and uses its list
       (empty if it failed).
     - test ``harq_release_scan``, the transmit store's testbench (``make txbuf-harq``: a list
       ready late, held seqs neither resent nor freed), its bound assertion that the scan starts
       only with the list ready, and the HARQ sender testbench (``make test TEST=harq_tx``) for
       the list-ready signal
   * - H-5
     - The replay rate left out the CRC check of held fragments, which needs each patched fragment
       read back, about 86 read cycles per kept codeword at 1e-3 and RS(255,239).
     - high
     - The held record keeps the CRC computed on arrival, and each correction updates it by
       linearity. The replay reads and writes only corrected beats.
     - replay testbench (36 cycles per kept codeword at t = 3 and 8 and 52 at t = 16, asserted),
       the HARQ receiver's testbench (``make harq-rx``: the same limits with patch writes and CRC
       updates and the patch port ready half the time, asserted), CRC table testbench (updates by linearity checked against a recomputed CRC and
       zlib vectors), test ``harq_recovery_1e3``
   * - M-4
     - A held fragment's verdict follows as soon as its last codeword is done. A release frees its
       blocks while a patch write into them still waits behind receive writes, and the write lands
       in a block given to another fragment. A deliver verdict lets delivery read unpatched data.
     - high
     - Every verdict takes effect only once the last patch write into the held payload has been
       written.
     - the reorder store's testbench (late verdicts that wait for patch writes in every run) and
       its bound assertion that a late verdict is taken only once every earlier patch is written,
       the HARQ receiver's assertion that a record is queried only after all its patches were
       taken, and the HARQ protocol model (``make model``)
