Microarchitecture
=================

The block is eleven units in one clock domain (clk), with only the APB front end of bnh_csr in pclk.
Every datapath moves one 64-byte beat per cycle. The shared package ``bnh_pkg`` holds the widths,
header structs and unit-to-unit transactions, and ``bnh_top`` wires the units by name. This note
gives the rules of each connection that a unit designer on either side relies on. The formats seen
on the link and the registers are in the interface specification.

Conventions
-----------

Signals are named ``source_destination_meaning``, with ``all`` as the destination of a broadcast.
Unit abbreviations are ``ing`` (bnh_ingress), ``buf`` (bnh_txbuf), ``bst`` (bnh_burst), ``enc``
(bnh_irs_enc), ``hrx`` (the burst header front end of bnh_hdr), ``dec`` (bnh_irs_dec), ``rxc``
(bnh_rxchk), ``ror`` (bnh_reorder), ``ack`` (bnh_ack), ``la`` (bnh_la), ``csr`` (bnh_csr), ``hqt``
(bnh_harq_tx) and ``hqr`` (bnh_harq_rx).

Unless stated otherwise:

- A ``valid``/``ready`` pair is an AXI-style handshake. A transfer happens in a cycle with both high.
  valid must not fall and the payload must not change until the transfer.
- A ``valid`` without ``ready`` is a one-cycle event that the receiver must take.
- A ``rd_en``/``rd_addr`` read port returns ``rd_data`` in the next cycle.
- Widths in the package are sized for the largest build. Smaller builds drive the upper bits as zero.
- The register struct ``cfg_t`` goes to every unit. A unit reads only its own fields.
- Each unit drives a ``cnt_inc_t`` vector of counter increments, and only in the lanes it owns. The
  top ORs the vectors together.

Link events
-----------

bnh_burst owns the link state. It drives ``bst_all_linked`` and ``bst_all_epoch``, and one-cycle
pulses ``bst_all_linkup`` (the link has just come up, so sequence numbers, class sequence numbers,
credit counters, bitmaps and ACK state restart at zero) and ``bst_all_linkdown`` (every sent fragment
is dropped in bnh_txbuf, the reorder store is flushed, a partial egress frame ends with tuser set).
A restart on a new SETUP is a link-down pulse followed by a link-up pulse at least one cycle later.

Transmit side
-------------

bnh_ingress and bnh_txbuf
~~~~~~~~~~~~~~~~~~~~~~~~~

The transmit store is BLOCKS blocks of 256 B, each four beats. A beat address is
``{block, beat}``. A fragment is a chain of blocks, and its first block is its handle.

.. list-table::
   :header-rows: 1

   * - Connection
     - Rule
   * - ``buf_ing_free_*``, ``ing_buf_free_pop``
     - The head of the free list. ``ing_buf_free_pop`` takes ``buf_ing_free_blk`` while
       ``buf_ing_free_valid`` is high. Ownership of the block passes to bnh_ingress. A shown head
       stays until it is popped, so bnh_ingress pops a head that was shown in the cycle before and
       not popped there, at most every other cycle.
   * - ``ing_buf_wr_*``
     - Beat writes into owned blocks, valid/ready. A beat is taken into a write stage and written
       from there. Reads of the store take priority, so the stage waits on a bank conflict and
       ``buf_ing_wr_ready`` is low meanwhile. A read of the staged beat is served from the stage.
   * - ``ing_buf_link_*``
     - Writes the link ``from -> to`` of a chain, valid/ready.
   * - ``ing_buf_desc_*``
     - A finished fragment: descriptor written at its handle (``frag_desc_t``), valid/ready. Every
       data beat and link of the fragment is written before its descriptor.
   * - ``ing_buf_drop_*``
     - An unsent fragment expired at the head of its queue. bnh_txbuf frees its chain. valid/ready.
       A drop is taken in the cycle of a bind too, and reads its descriptor after the bind.
   * - ``buf_ing_freed_*``
     - Event for every fragment freed (acknowledged, expired or dropped at link-down), with its class
       and block count, so bnh_ingress keeps the per-class count of blocks held in the store.

bnh_ingress and bnh_burst
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Connection
     - Rule
   * - ``ing_bst_head_valid[c]``, ``ing_bst_head_nblk[c]``
     - Class c has an eligible fragment at the head of its queue, of that many blocks.
   * - ``bst_ing_class_ok[c]``
     - The planner allows class c now (credit for the head fragment of the cycle before, or for the
       largest fragment while that cycle showed none, window, burst_max).
   * - ``ing_bst_new_*``, ``bst_ing_new_take``
     - The scheduler's pick among allowed classes (class 0 strict, DRR among the rest), valid/ready
       with take as ready. ``ing_bst_new.brk`` is set on the first fragment of each class after
       link-up and after an unsent fragment of the class expired. After the take the fragment leaves
       bnh_ingress.
   * - ``bst_ing_flush``
     - Pulse when a burst that may carry fragments is prepared, before its first take (see
       bnh_burst). Open fragments with data are closed short, as on the idle timeout.
   * - ``bst_ing_frag_units_m1``
     - Fragment length in 256 B units minus one that new fragments use (the peer's request under
       adaptation, else the register).

bnh_burst and bnh_txbuf
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Connection
     - Rule
   * - ``bst_buf_bind_*``
     - Event: the planner took a new fragment and gave it ``seq`` and ``class_seq``. The seq map entry
       ``seq mod WINDOW`` is set and the descriptor updated.
   * - ``buf_bst_rtx_*``, ``bst_buf_rtx_take``
     - The next retransmission candidate, re-checked against its descriptor just before it is shown.
       valid/ready. An expired candidate has ``expired`` set. Its blocks are already freed and the
       planner sends a SKIP for it.
   * - ``bst_buf_burst_start``
     - Pulse with ``bst_ing_flush``, before the first take of a burst that may carry fragments. A
       descriptor taken once is not offered again in the same burst.
   * - ``bst_buf_fetch_*``, ``buf_bst_data_*``
     - The planner asks for a fragment's payload by handle and length. bnh_txbuf follows the chain
       and returns ``ceil(len/64)`` beats in order, with ``buf_bst_data_last`` on the last. Payload
       byte 0 is byte 0 of the first beat. Fetches are served in order.
   * - ``buf_bst_rtx_idle``
     - No further candidate can appear in this burst: the walk is past the last queued seq, nothing
       is in flight, and no scan is running (or a link-down drop has left nothing). The planner takes
       new fragments only while it is high, so retransmissions always come first. The flag comes
       from flops, so in the cycle of ``bst_buf_burst_start`` or ``bst_all_linkdown`` it still
       shows the walk before the restart, and the planner masks it in both cycles.
   * - ``buf_bst_scan_start``
     - Pulse in the cycle after the scan of a newly accepted peer ACK starts, in which the shown
       candidates are withdrawn. From the acceptance until this pulse the planner reads no
       candidate. The scan starts in the cycle the ACK is offered, or in the cycle the peer-held list
       turns ready, and ``buf_bst_rtx_idle`` is low from the next cycle.
   * - ``buf_bst_oldest_seq``, ``bst_buf_next_seq``
     - The oldest unresolved seq and the next seq to assign. The planner keeps
       ``next_seq - oldest < WINDOW`` in every cycle. Both return to 0 at link-down.
   * - ``buf_bst_drain``
     - High from the cycle after ``bst_all_linkdown`` until the link-down walk has returned every
       dropped chain. The planner takes no new fragment while it is high, because a bind could
       overwrite a seq map entry that is still being read.

bnh_burst and bnh_irs_enc
~~~~~~~~~~~~~~~~~~~~~~~~~

A burst enters the encoder as the burst header beat (``bst_enc_first``, with ``bst_enc_mode``)
followed by the coded region as a dense byte stream of full beats, ``bst_enc_last`` on the last.
``bst_enc_last_bytes`` gives the bytes of that beat up to the end of END (4 to 64). The rest of the
beat is zero pad, which the encoder drops when it would open a new IRS block, so the burst ends with
the block that holds END. The encoder passes the header beat unchanged, fills the data slots of
each IRS block, adds pad and parity, completes the last block with zero fill and drives the
baseband port. ``enc_bst_tx_end`` is the handshake of ``bb_tx_last``. The planner's prefetch FIFO is
large enough that the encoder input never runs dry between the header beat and the last region beat.

bnh_irs_enc and bnh_harq_tx
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For incremental redundancy the encoder hands the redundancy store the values
``c(alpha^(2t+j))``, j = 0 to 15, of every lane codeword it sends, where t is the burst's mode.
There is no ready, because the store always accepts.

.. list-table::
   :header-rows: 1

   * - Connection
     - Rule
   * - ``enc_hqt_valid``, ``enc_hqt_values``
     - One ``ir_values_t`` per cycle. The codewords of an IRS block come in lane order, lane L in the
       (L + 1)-th cycle after the baseband takes the block's last beat. ``block`` counts the burst's
       coded blocks from 0, ``mode`` is the burst's mode, value j is in element j, and ``first``
       marks the first codeword sent for the burst (lane 0 of block 0 when HARQ was on throughout).
       Nothing is sent for the header beat or with FEC off.
   * - ``hqt_enc_en``
     - HARQ active on the link, from a flop of the sender. A block's values are sent only if it was
       high for every beat of the block, and a drain stops in the cycle after the first cycle it is
       low, so it can still give a value in that cycle. ``enc_hqt_valid`` comes from the drain flop
       alone. While the enable is low the evaluators hold. Every other output of the encoder is the
       same, cycle for cycle, whatever its level.

The evaluators take each beat from the output register as the baseband accepts it, so they sit
beside the parity loop and not behind it. For each lane and root r, a beat of symbols s_0 to
s_(P-1) (s_0 sent first) updates the sum v to ``v r^P + s_0 r^(P-1) + ... + s_(P-1)``, with a
set of constant multipliers per mode selected by the burst's mode. The first beat of a block starts
from zero, and the pad slot, sent as zero, adds nothing. At the block's last beat the sums of all
lanes are loaded into a snapshot that shifts down one lane per cycle onto the port. A block lasts
256 / P beats and its drain IRS_DEPTH cycles, so one snapshot is enough, and a bound assertion
checks that each drain ends before the next block's values are loaded.

Receive side
------------

Front end and decoder
~~~~~~~~~~~~~~~~~~~~~

bnh_hdr_rx takes the burst header beat on ``bb_rx_first``, decodes either copy in at most four
cycles and delays the coded beats so that the mode reaches the decoder with ``hrx_dec_first``. It
broadcasts ``hrx_hdr_valid`` with ``hrx_hdr_ok`` and the header fields. A failed header drops the
burst: no beat reaches the decoder. ``hrx_rx_active`` is high from ``bb_rx_first`` to the end of the
burst, and ``hrx_rx_end`` pulses at the end of every burst heard, good or not. A burst that outlasts
``rx_hold_max`` cycles, or that a new ``bb_rx_first`` cuts off, is ended internally: the decoder gets
``hrx_dec_last`` with ``hrx_dec_trunc``. A burst whose header beat carries ``bb_rx_last`` sends
nothing to the decoder and is counted as cut off.

The header of every region sent to the decoder waits in a queue in bnh_hdr_rx until the region's last
beat leaves the decoder. The head of the queue, ``hrx_region_hdr`` with ``hrx_region_valid``, is
therefore the header of the region now leaving the decoder, however many bursts have started since.
bnh_rxchk and bnh_ack read it at the region's first beat. ``hrx_rx_end`` of a burst that sent a
region comes with its mode and the bits corrected in the header copy used (``hrx_rx_end_mode``,
``hrx_rx_end_bits``), which bnh_rxchk keeps with the burst end for bnh_la.

The decoder output is the dense region byte stream with pad and parity removed, ``dec_rxc_fail[i]``
set where byte i belongs to a codeword that failed. It goes to bnh_rxchk and bnh_ack alike.

bnh_rxchk, bnh_reorder and bnh_ack
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Connection
     - Rule
   * - ``rxc_ror_frag_*``
     - Event at a fragment's header, after the duplicate check passed and bnh_reorder reported room
       for it (``ror_rxc_free_blks[c]`` at least its blocks).
   * - ``rxc_ror_data_*``
     - The payload beats, realigned so that payload byte 0 is byte 0 of the first beat,
       ``ceil(len/64)`` beats, the last flagged. The first beat may come in the cycle of the
       fragment's ``rxc_ror_frag`` event.
   * - ``rxc_ror_verdict_*``
     - Event after the last data beat: keep the fragment (CRC good, no failed byte) or free it.
       Exactly one verdict follows each ``rxc_ror_frag`` event, in order.
   * - ``rxc_ror_skip_*``
     - Event: a SKIP for an unresolved seq. The class slot is marked skipped.
   * - ``ror_ack_freed[c]``
     - Cumulative freed-block count of class c, modulo 2^20, for the ACK section.
   * - ``ack_rxc_bm_*``, ``rxc_ack_bm_rd_gnt``
     - Read port of the receive bitmap, 64 bits a word; word w holds the seqs whose
       ``(seq mod 2*WINDOW) / 64`` is w, bit ``seq mod 64``. A read is taken in a cycle with
       ``rxc_ack_bm_rd_gnt`` high and returns the word in the next cycle. A read that is not granted
       is asked again, for the same word, in the next cycle.
   * - ``rxc_ack_base``, ``rxc_ack_end``, ``rxc_ack_done``
     - base, end and a pulse once every verdict of the burst just heard is final, for every burst
       heard. bnh_ack then builds the ACK section for our next burst.
   * - ``rxc_la_valid``, ``rxc_la_hdr_ok``
     - The same pulse for bnh_la, with the fragment counts of the burst, its mode and header bits
       corrected, and whether it is to be evaluated: it sent a region and its header was decided
       after the last link-up. Bursts are reported in the order heard.
   * - ``ack_bst_sec_*``, ``bst_ack_sec_*``
     - The built section: length in bytes, read by beat, and a pulse when the planner has copied it.
       ``current`` is high while the section on offer was built after the last ``hrx_rx_end``.
       ``hold`` is high from the cycle after a burst is decided until its section is taken, and no
       new build starts meanwhile.
   * - ``ack_bst_peer_*``
     - The peer's section just parsed: done pulse, CRC result, freed counts and capacities.
   * - ``ack_buf_peer_*``, ``buf_ack_pbm_*``, ``buf_ack_scan_busy``
     - The peer's ACK, accepted and expanded. The peer bitmap word layout matches the receive
       bitmap. Bits of seqs in ``[base, end)`` are valid. The next expansion waits while the scan
       of the last ACK is busy.

HARQ connections
----------------

Incremental-redundancy HARQ adds two units, ``hqt`` (bnh_harq_tx) and ``hqr`` (bnh_harq_rx), and
changes seven. Not all of it is built yet (see the known issues), and HARQ stays inactive until it
is. The table fixes the connections that the units on either side rely on.

.. list-table::
   :header-rows: 1

   * - Signals
     - Rule
   * - ``enc_hqt_valid``, ``enc_hqt_values`` (``ir_values_t``)
     - One codeword's 16 redundancy values a cycle after each IRS block's last beat, lanes in
       order. ``first`` marks a burst's first codeword, and the store switches banks on it. There is
       no ready: the drain of a block takes ``IRS_DEPTH`` cycles, less than a block period.
   * - ``hqt_enc_en``
     - ``bst_hqt_en`` a cycle later. While low the evaluators hold, and a drain under way gives one
       more value at most, in the first cycle that it is low.
   * - ``dec_hqr_valid``, ``dec_hqr_cw`` (``keep_cw_t``)
     - One failed or suspect codeword a cycle, with its ``2t + 16`` syndromes of the word as
       received and a suspect's first correction. No ready: the kept store has room for every
       offer, because the decoder keeps a block only within ``hqr_dec_limit``.
   * - ``hqr_dec_en``, ``hqr_dec_limit``
     - HARQ active, and the kept codewords the store can take in this burst, steady during a burst.
       ``hqr_dec_en`` is ``bst_all_harq`` itself, which is already low in a link-down cycle.
       The decoder counts the burst's kept codewords from the burst's first beat and keeps a
       block's failed and suspect codewords all or none.
   * - ``dec_rxc_kept``, ``dec_rxc_suspect``
     - With each output beat, one bit per byte: the byte belongs to a failed or suspect codeword
       that was kept, and the byte belongs to a suspect codeword. Both are zero with HARQ inactive.
   * - ``rxc_hqr_hold`` (``hold_rec_t``)
     - A fragment held by the receive check, with its CRC field and the CRC-32 of its payload as
       received.
   * - ``hqr_ror_patch_*`` (``patch_addr_t``)
     - Read and write of one beat of a held payload by class, class_seq and beat. Receive writes
       win the store's write port. Patch and delivery reads alternate on the read port.
   * - ``hqr_rxc_verdict`` (``harq_verdict_t``)
     - The late verdict on a held seq: set its bitmap bit (recovered) or clear its held bit
       (released). It passes through the receive check's normal verdict path.
   * - ``bst_hqt_en``
     - HARQ active on the link. While low the sender stores nothing, its list is empty and it
       offers no entry. ``hqt_enc_en`` is its flop. The level never changes while our burst's beats
       go out, so the encoder's extra cycle only lets a drain run on after a link-down. The sender
       drops every value that comes while ``bst_hqt_en`` or ``hqt_enc_en`` is low, which keeps the
       store exactly as with the enable passed straight through.
   * - ``bst_hqt_burst_sent``, ``bst_hqt_sent_num``, ``bst_hqt_sent_epoch``
     - One pulse for each burst we send, with its burst_num and epoch, no later than its header
       beat and so before the encoder's first values of that burst. The next ``first`` ties the
       new write bank to this burst. A burst without values (FEC off) leaves no bank to serve.
   * - ``hrx_hqt_region_hdr``, ``dec_hqt_valid``, ``dec_hqt_data``, ``dec_hqt_fail``,
       ``dec_hqt_first``, ``dec_hqt_last``
     - The decoded region and its burst header, exactly as bnh_ack takes them. Every region ends
       with its last beat before the next one starts.
   * - ``hqt_buf_list_ready``
     - Low from the first beat of a DATA or ACK_REQ region of the current epoch until its request
       section is judged and its peer-held list is in place, and high while HARQ is inactive. The
       ACK scan of that burst starts only with it high.
   * - ``buf_hqt_held_rd_en``, ``buf_hqt_held_rd_addr``, ``hqt_buf_held_rd_data``
     - The held seqs of one 64-seq word, addressed like the peer bitmap (``seq mod WINDOW``),
       returned the next cycle, one read a cycle. Bit b is set when seq ``64 * addr + b`` is in the
       list. The data is zero without a read.
   * - ``hqt_bst_ir_count_valid``, ``hqt_bst_ir_count``
     - The entries of the request waiting to be sent, up to 4,095, and zero without one. The count
       is final while ``hqt_bst_ir_count_valid`` is high, which it is except while a request of
       ours is being judged.
   * - ``bst_hqt_ir_take``, ``bst_hqt_ir_take_count``
     - One pulse when the planner decides the burst, with the entries that fit (at most the
       count, and zero when none fit). The take spends the request. It is not given while entries
       of the last take are still going out.
   * - ``hqt_bst_ir_valid``, ``hqt_bst_ir_data``, ``hqt_bst_ir_last``, ``bst_hqt_ir_ready``
     - The taken entries in request order, one 64-byte entry a beat (the half-0 code block in bytes
       0 to 31), valid/ready, ``hqt_bst_ir_last`` with the last one. A link-down or HARQ going
       inactive ends the stream at once.
   * - ``bst_all_harq``
     - HARQ active on the link. bnh_burst raises it with ``bst_all_linkup`` when ``FEC.HARQ`` and the
       ``harq`` bits of the SETUP exchange allow it (see the interface specification), and drops it
       with ``bst_all_linkdown``. Every HARQ unit is idle while it is low. ``bst_hqt_en`` is this
       signal.
   * - ``bst_hrx_harq``
     - The same level for the header front end, which registers it. While the registered level is
       high, a DATA or ACK_REQ header may carry a non-zero ``req_len`` and ``ir_count``.
   * - ``hrx_hqr_start``, ``hrx_hqr_hdr``
     - Pulse with the header of every burst whose header decoded and whose region goes to the
       decoder, at least one cycle before that region's ``hrx_dec_first``, so that
       ``hqr_dec_limit`` is steady when the decoder takes it.
   * - ``dec_hqr_kept_inc``, ``dec_hqr_notkept_inc``
     - Codewords kept and failed codewords not kept, per block. bnh_harq_rx puts them in counters 36
       and 37.
   * - ``rxc_hqr_hold_valid``, ``rxc_hqr_hold`` (``hold_rec_t``)
     - Offer to hold a fragment, driven from registers, one cycle before the fragment's verdict to
       bnh_reorder, in region order, and only while ``ror_rxc_hold_ok`` was high in the cycle
       before. bnh_harq_rx takes it when ``hqr_rxc_hold_room`` is high in the same cycle and no
       link-down comes with it. The receive check holds the fragment (``rxc_ror_verdict_hold``)
       by the same rule, so an offer that is not taken is dropped on both sides.
   * - ``hqr_rxc_hold_room``
     - The held queue takes a record now. It falls in the cycle after the hold that fills the
       queue, so holds can come in consecutive cycles. It is low while the burst that the receive
       check works on has no kept-store bank, and while a later burst with a region has started
       before the receive check's done pulse for that burst. It comes from registers, so it can be
       high in a link-down cycle, in which neither side takes a hold.
   * - ``ror_rxc_hold_ok``
     - The reorder store can take a held fragment now. It is low from reset until the store's
       held-slot index table is clear, and high from then until the next reset.
   * - ``rxc_hqr_ir_valid``, ``rxc_hqr_ir_entry``
     - One IR entry of the region a cycle, realigned so that the entry's byte 0 is byte 0 of the
       data, in section order. Entries of a region that ended early stop there.
   * - ``hrx_hqr_hdr_valid``, ``hrx_hqr_hdr_ok``, ``hrx_hqr_end``, ``hrx_hqr_end_region``
     - Every burst header decision and every burst end of the header front end, as bnh_rxchk takes
       them. bnh_harq_rx counts the bursts heard without a region from them, and orders its holds
       by burst.
   * - ``rxc_hqr_ir_end``
     - One pulse for every burst heard whose burst header decoded, in the order heard. For a burst
       with a region it comes once the region's IR section has passed: after the last IR entry,
       after the ACK and request sections when ``ir_count`` is 0, or after the region's last beat
       when the region ends first. For a burst without a region it comes at the burst's end, once
       every burst before it has had its pulse. It ends the wait for IR of the kept bank that
       waits.
   * - ``hqr_rxc_held_rd_*``, ``rxc_hqr_held_rd_*``
     - Read port of the held bitmap, with the word layout and grant rules of the receive bitmap's
       port to bnh_ack. A bit is set while its seq is held and not resolved by a SKIP.
   * - ``rxc_hqr_ack_done`` (``rxc_ack_done``), ``rxc_ack_base``, ``rxc_ack_end``
     - The request section for the burst just heard is built from this pulse on, in parallel with the
       ACK section, from the held bitmap in ``[base, end)`` and the kept codewords of that burst.
   * - ``rxc_hqr_ack_hdr_ok``
     - With ``rxc_hqr_ack_done``: the burst's header decoded, so the burst had its
       ``hrx_hqr_start`` or, without a region, a header decision with ``hrx_hqr_hdr_ok``. Only such
       a done pulse is paired with the oldest burst in the order queue. It is read only while HARQ is
       active.
   * - ``hqr_bst_req_valid``, ``hqr_bst_req_len``, ``bst_hqr_req_rd_*``, ``hqr_bst_req_rd_data``,
       ``bst_hqr_req_taken``
     - The request section, with the rules of the ACK section's port: ``valid`` falls with each
       ``rxc_ack_done`` and rises once the section for the newest one is built (length zero when
       nothing is held). After reset and link-down the empty section is on offer. The planner reads
       it by beat (byte 0 in byte 0 of beat 0) after its ACK section, and ``taken`` pulses when it has
       copied both. The planner waits for both sections before it decides a burst, SETUP included.
       While ``bst_hqr_req_hold`` is high (from the cycle after the decision until ``taken``) the
       section stays on offer unchanged: a done pulse withdraws it only once the hold ends.
   * - ``hqr_rxc_verdict_valid``, ``hqr_rxc_verdict`` (``harq_verdict_t``), ``rxc_hqr_verdict_ready``
     - The late verdict on a held seq, valid/ready, recovered (``deliver``) or released, exactly one for
       every held record that the flush does not end, and only after every patch write of its
       payload was taken by bnh_reorder. A verdict can be on offer in a link-down cycle, where a
       take is void on both sides, and the queue is empty after it. bnh_rxchk takes none from the
       cycle before its ``rxc_ack_done`` until the next ``bst_hqr_req_taken`` (its input
       ``bst_rxc_sec_taken``), so that the ACK and request sections are built from one state of
       its two bitmaps. Its ready comes from registers, so it takes a verdict from the cycle after
       the verdict is first offered. It sets the bitmap bit of a recovered seq that is still held,
       clears the held bit, counts the verdict unless a SKIP resolved the seq first, and passes it
       on to bnh_reorder.
   * - ``rxc_ror_verdict_hold``
     - With ``rxc_ror_verdict_valid``: the fragment is held. Its slot keeps its blocks and stays a hole
       until its late verdict. ``rxc_ror_verdict_ok`` is low with it.
   * - ``rxc_ror_late_valid``, ``rxc_ror_late`` (``harq_verdict_t``), ``ror_rxc_late_ready``
     - The late verdict on a held slot, valid/ready: deliver it in order, or free its blocks and leave
       the hole, so that a copy sent again can take the slot.
       A held slot that a SKIP marked skipped is freed and passed whatever the verdict.
   * - ``hqr_ror_patch_valid``, ``hqr_ror_patch_addr`` (``patch_addr_t``), ``hqr_ror_patch_mask``,
       ``hqr_ror_patch_xor``, ``ror_hqr_patch_ready``
     - XOR ``hqr_ror_patch_xor`` into the bytes of ``hqr_ror_patch_mask`` in one beat of a held
       payload, valid/ready. bnh_reorder reads the beat (sharing the read port with delivery round
       robin), merges and writes it back (after receive writes). A write lands before any late
       verdict taken after it. Every accepted and unwritten patch is dropped in the cycle of the
       link-down flush. A patch is only sent for a slot that is held.
   * - ``hqr_csr_cnt``
     - Counters 36, 37, 42, 43 and 44. bnh_rxchk counts 38 to 40 and bnh_burst 41.

Units
-----

bnh_ingress
~~~~~~~~~~~

One packer per class takes AXI4-Stream beats, cuts frames at ``MAX_FRAME``, and merges delimiters and
frame bytes into 64-byte store beats with one rotate and merge per cycle. A delimiter can straddle
two beats, so up to two beats per class are held until the frame's tlast patches its length and
error flag. Fragments are cut at the fragment length or closed by a flush, and each takes whole
256-byte blocks from the free list. Completed fragments wait in per-class queues kept as linked
lists in one RAM indexed by handle, and a fragment whose held beat is not yet written stays
ineligible together with everything behind it. The scheduler picks among allowed class heads, class
0 first and deficit round robin among the rest. When a visit ends, the pointer moves in one cycle to
the next DRR class with an allowed head, so the register's 256-byte minimum quantum gives a pick
within two cycles of the planner allowing a class. The pick is held until the planner takes it,
and a link-up withdraws it with a refund of the deficit it was charged. Lifetime is checked at
the head of each queue, and only eligible fragments can expire. The head on offer is exempt until
it is taken or withdrawn. A class holding ``TX_LIMIT`` blocks
is backpressured on its own port.

bnh_txbuf
~~~~~~~~~

The data store is four single-port banks with reads first. Block links and the free list share one
link RAM. A fresh-block counter hands out never-used blocks before recycled ones, so there is no
initialisation pass after reset. Freeing a fragment is one splice of its chain. Descriptors of
unsent fragments are indexed by handle. At bind, the descriptor with its seq, class_seq and break
flag is copied into a table indexed by ``seq mod WINDOW``, because an expired fragment frees its
blocks (handle included) while its SKIP is still pending.

Per-seq state (live, queued, skip pending, awaiting free) is kept in 64-seq words. The ACK scan
reads one word per cycle from the oldest unresolved seq up to the next_seq latched when the ACK was
accepted, and sends resolved seqs to the free walk and missing ones to the retransmission queue. The
free walk frees one fragment per cycle behind the scan. The candidate walk waits for the scan to
complete, re-reads each candidate's state before offering it, and checks its lifetime there. After a
newer ACK the walk resumes at the first seq not yet taken in the burst, and it stops at the first
seq bound in the burst. An ACK accepted while a burst is planned cannot show that burst's new
fragments, so it queues them as missing, and they wait for the next burst instead of going twice
into this one. ``buf_bst_oldest_seq`` is the lower of the last scan's base and the oldest seq not
yet freed, so a bind can never overwrite a seq the free walk still has to read. Binds arriving
during a scan wait in a 16-entry queue. At link-down the scan walks every state word and marks each
live seq for release, and the walker then returns every chain from seq 0 up to ``WINDOW``. A seq
dropped this way keeps its live bit beside its release bit until the walker reads its word, so the
walker tags its chain as dropped, and the store counts it in the link-down drop counter of its
class when the chain goes back. A SKIP-pending seq is cleared without a release, because its chain
went back at expiry. The oldest seq is 0 from the link-down on, and ``buf_bst_drain`` shuts the
window until the walk is done. The planner restarts its next seq at link-down as well as at
link-up, so the span is 0 when the link comes back.

With HARQ active, the scan also reads the peer-held list of ``bnh_harq_tx``, one word with each peer
bitmap word and at the same address. An ACK that arrives while ``hqt_buf_list_ready`` is low keeps
its base, end and limit and waits. ``buf_ack_scan_busy`` stays high meanwhile, so bnh_ack holds the
next section. The scan starts in the cycle the list is ready, ``buf_bst_scan_start`` follows a cycle
later, and the 160-cycle budget counts from the list. With HARQ inactive the list is always ready and empty, and the scan is unchanged.

The state word carries a fifth field, held, which is set only together with queued:

- an acknowledged seq is freed as before, listed or not.
- a missing seq that is not listed is queued for a resend, and its held bit is cleared.
- a missing seq that is listed is queued with its held bit set, unless it is SKIP pending or was
  queued without the held bit by an earlier scan. Such a seq keeps its queued bit and is sent.

A seq at or above the section's end counts as missing, and the scan reads the list over every word
up to the limit. The last seqs of a burst, when the peer holds them above its end, are therefore
kept back like any other listed seq. The unit testbench checks this with an ACK that ends below a
held tail (``make test TEST=txbuf_harq``).

The candidate walk reads a held seq's lifetime as for any candidate. The claim then drops it,
clearing queued and held, unless it has expired or is SKIP pending, in which case it goes out as a
SKIP. A take, an acknowledgment and a link-down clear the held bit. A held seq is never resolved
by the scan, so ``buf_bst_oldest_seq`` stays at or below it and the window rule is unchanged.

The scan reads the list as it goes, so the list must not change while a scan runs. The bound
checker flags a list that turns ready during a scan, since a new or emptied list comes in only that
way. The extra field takes the state RAM from four to five register-file macros at 2 MiB. Each
listed seq that is still missing passes through the candidate walk once per ACK, and the walk picks
at most one seq every other cycle, so a long list delays the first new fragment after the scan by
up to two cycles for each such seq.

bnh_burst
~~~~~~~~~

The exchange state machine owns the link state, the epoch, the response timer and the tries. A burst
counts as heard from ``hrx_rx_active`` until its ``hrx_rx_end``, which comes a few cycles after the
last beat. A peer section result (credit, freed counts, SETUP and SETUP_ACK) is applied with the
type and epoch that bnh_ack hands on with it, because the section of a burst cut off by the next
header is checked only after that header is heard. The answer alone follows the last header heard,
so a responder does not answer when that header was a SETUP whose section failed. The answer is
decided only once the turnaround has passed and no burst is heard. It also waits for an ACK section
built after the last burst end. bnh_ack counts the burst ends against the done pulses that start its
builds, which follow the ends one for one and in order, and marks its section current only when no
end waits for its pulse and no build is pending. A burst cut off by the next header can have its
build start after that header's burst has ended, so a fall and rise of valid alone does not show the
build of the last burst. The request section falls with every done pulse and rises only with its
newest build, which ends before the ACK section is current again. A cut-off burst therefore gets no
answer of its own when the next burst follows at once: the answer covers both. The region is built
from the decision on, starting with the ACK section, so deciding at the end of the turnaround lets a
burst that starts within it (a repeated burst, or the peer's ACK_REQ after a timeout) restart the
wait, and the answer carries the section built after that burst. The header then waits for the
prefetch FIFO below to hold 96 beats or the whole region, so an answer with fragments starts that
fill time after the turnaround. The header names the mode, which is RS(255,223) for a burst without
fragments. With HARQ the sections and IR entries alone can fill those 96 beats before the planner
has decided on its first slot, so the header also waits until the planner has taken a slot or has
ended the slot list. A burst whose end is reported after the decision and before our header has gone
out still restarts the turnaround, so we never transmit during a reception, but that answer carries
the older section. From the decision until our burst has ended, the state machine marks no burst end
as owed an answer and takes no section result of SETUP or SETUP_ACK (``tx_busy_q``). A burst that
ends in that time gets no answer, and a SETUP or SETUP_ACK whose section result comes in that time
neither brings the link up nor restarts it. From the cycle after the decision until each section is
taken, bnh_burst holds it (``bst_ack_sec_hold``, ``bst_hqr_req_hold``), so a build asked for
meanwhile starts only after the section has been read. The planner takes its first fragment when the
answer is decided, takes retransmissions first and then new fragments under per-class credit, the
window and ``BURST_MAX``, at most one take every two cycles, and queues slot headers for the
assembler. Every take and class check is decided on copies of the offers, the queue heads and the IR
count registered one cycle earlier, so that no output of bnh_burst follows an input in the same
cycle. The offers are held until they are taken, and the idle cycle after each take skips the stale
copy of the offer just taken. A candidate withdrawn by a scan or a burst start is not taken from its
copy, and nothing is taken in the cycle in which ``bst_buf_burst_start`` is shown, one cycle after
it is decided. Each take therefore comes one cycle later after its offer than a take on the offer
itself would. The planner also copies the ``FEC`` and ``FRAG`` settings at its edge, so a write of
them takes effect there one cycle later. When the answer waits only for the turnaround and would be
a DATA burst, the planner is prepared: it closes the open fragments and counts the cycles without
any candidate (no retransmission, no queued fragment in any class, no scan pending) toward its
64-cycle wait for the first slot, up to 56 of them. It takes nothing and the ACK section is not read
before the decision, so a burst heard within the turnaround still restarts the wait and is covered
by the section sent, and the preparation starts again after it. An answer without fragments then
starts about 16 cycles after the turnaround instead of 72. The assembler builds the header beat with
two header encoders and builds the coded region one full beat per cycle. It holds the next slot
header in a lookahead register, so the slot that owns the first word of a beat and the slot that
starts inside it are both known. Each beat is merged word by word from the ACK section, the rotated
header, the payload beat of each of the two slots (each rotated by its own offset), the payload
words carried over from the previous store beat and up to two CRC words, with zero fill elsewhere.
The payload intake in front of it trims each fragment's last beat, computes the CRC-32 as the beats
arrive and keeps up to four beats, because a beat that ends one fragment and starts the next takes
two store beats. The intake takes one store beat per cycle, so only fragments of 257 to 260 bytes
can outrun it: five store beats feed 4.6 region beats, which bounds back-to-back slots of that
length to 0.925 region beats per cycle, above the 0.9 that FEC off needs at 90 % baseband duty. A
128-beat prefetch FIFO is filled before the header beat goes out, so the encoder input never runs
dry between the header and the last region beat.

A peer ACK is accepted at its section's CRC check, but bnh_txbuf scans it only once bnh_ack has
expanded the peer bitmap, which takes up to about 420 cycles for a RANGES body with the most
ranges. From the acceptance until ``buf_bst_scan_start`` the planner reads no candidate, and after
it ``buf_bst_rtx_idle`` holds new fragments back until the scan and the candidate walk are done, so
every retransmission of the ACK is queued ahead of the first new fragment. The wait ends without a
scan after 1,024 cycles, so a burst whose expansion was abandoned still starts. At the shortest
turnaround (384 cycles), after a section of 255 ranges over 8,191 seqs, the scan started 417 cycles
after the acceptance and 376 cycles after the planner had started, and the next burst resent all
255 missing seqs (``make test TEST=ack_scale_256 PARAMS=default``). That burst began 1,038 cycles
after the start of the peer burst it answered, 351 cycles later than an answer that needs no wait.
These figures were taken while the answer was still decided before the end of the turnaround.

The state machine raises one link-down event for every passage from up to down: the last of
``TRIES`` timeouts in a row while linked, ``CTRL.LINK_EN`` cleared while linked, or a restart. A clear
of ``CTRL.LINK_EN`` is kept in a flop until the link has gone down, so a clear undone during our
burst still takes the link down once the burst has ended, and the state machine reads the enable as
clear meanwhile. The initiator's SETUP then waits for the peer's answer to that burst or for its own
response timeout, so the ends still alternate. An enable set again only after the link has gone
down finds the response timer cleared, and the SETUP goes out at once. That
event both sets ``bst_all_linkdown`` in the next cycle and counts a link-down, so the counter and the
pulse never disagree. A SETUP epoch given up while setting up drops no sent state, so it is neither.
The timeout counter takes every expiry, the last of ``TRIES`` included, but only the first
``TRIES - 1`` queue an ACK_REQ or a repeated SETUP. The planner counts a fragment as sent when it
takes a new fragment and gives it a seq, and as resent when it takes a retransmission candidate
that has not expired.

HARQ is agreed in the SETUP exchange. The initiator puts ``FEC.HARQ`` in the ``harq`` bit of every
SETUP and keeps the bit it sent. Each end takes the peer's bit from the last good SETUP or SETUP_ACK
header heard, because the section result that brings the link up carries only the type and epoch of
its burst. At the link-up the responder sets ``bst_all_harq`` to its own ``FEC.HARQ`` and the SETUP's
bit and sends that level in its SETUP_ACK, and the initiator sets it to the bit it sent and the
SETUP_ACK's bit. A restart takes the level agreed with the SETUP that caused it. The level drops with
``bst_all_linkdown`` and does not change while linked, so a write of ``FEC.HARQ`` acts at the next
link-up. If another SETUP or SETUP_ACK header arrives between a cut-off SETUP and its late section
result, the later header's bit is used.

With HARQ active a DATA or ACK_REQ burst carries the request section of ``hqr_bst_req_*`` after its
ACK section, and a DATA burst carries the IR entries after that. The specification does not say
whether an ACK_REQ carries IR entries. We send none, because an ACK_REQ follows our own timeout and
answers no request. SETUP and SETUP_ACK carry neither section. The exchange waits for ``hqr_bst_req_valid``
together with ``ack_bst_sec_valid``. The request port is valid with length zero while HARQ is
inactive, so the wait costs no cycle there.

A DATA burst with HARQ active gives the planner one extra cycle before its first candidate, and
without HARQ the planner never enters it. In that cycle the room that ``BURST_MAX`` leaves after the
ACK section, the request section and END gives the number of entries that fit, at most
``hqt_bst_ir_count``, and ``bst_hqt_ir_take`` pulses with it, zero included. The fragments then get
the room that is left. The take is given only while ``hqt_bst_ir_count_valid`` is high. A burst
decided while our own request is being judged carries no entry, and the sender's request is spent
by ``bst_hqt_burst_sent`` as usual.

The request builder keeps its section within 4,132 bytes (``REQ_LEN_MAX``, the largest slot), so
the ACK and request sections with END always fit in an allowed ``BURST_MAX``. At the smallest
``BURST_MAX`` of the 2 MiB build (5,232 bytes) a full-window ACK section and a request section at
its limit leave no room, and the burst carries no entry and no fragment. The room is still taken
as zero when the sections and END reach ``BURST_MAX``, and the bound checker asserts that
``hqr_bst_req_len`` never passes ``REQ_LEN_MAX``.

The assembler treats the three sections as one run of words from word 0 of the region, and the first
slot header starts where it ends. In each beat the ACK words come from the ACK section's read port,
the request words from the request beat read for that beat, rotated by the ACK section's word
offset, and the IR words from the entry taken for that beat, rotated by the offset of both sections
together. The words that a rotated beat or entry pushes past the end of a beat are kept in one
residue register per section. Word positions are 19 bits wide, which covers 4,095 entries. An entry
is taken in the beat in which it starts. The stream enters a two-entry queue whose ready depends
only on its count, and the assembler stalls while the queue is empty.
HARQ cannot drop while a burst is built, because every link-down waits for our burst to end, so the
stream always delivers every entry taken. A bound assertion checks this.

``bst_hqr_req_taken`` pulses when the last request beat has been merged, or with
``bst_ack_sec_taken`` when the request section is empty. ``bst_hqt_burst_sent`` follows the start of
the header encode by one cycle, at least one cycle before the header beat, with the burst's number and
epoch. It
pulses for every burst, SETUP and SETUP_ACK included. Counter 41
counts every IR entry taken from the stream.

bnh_hdr
~~~~~~~

The extended Golay decoder is algebraic. Stage 1 computes the syndrome and its transpose, stage 2
runs the 26 weight tests of each word in parallel and merges the hits, and stage 3 checks the CRC-16
and adds up the corrected bits. The decoder takes a block every cycle with a latency of three. The
front end decodes both header copies at once, delays the coded beats by three cycles so the mode
reaches the decoder with the first coded beat, and ends a burst internally on the hold limit or a
new ``bb_rx_first``.

Each header copy is also checked against the HARQ field rules. The ``harq`` bit is allowed only in
SETUP and SETUP_ACK, and a non-zero ``req_len`` or ``ir_count`` only in DATA and ACK_REQ while
``bst_hrx_harq`` is high. Otherwise those bits fail the copy like a spare bit. The rules read
``bst_hrx_harq`` from a register, so that no path runs from it to ``hrx_hqr_start`` or
``hrx_hqr_hdr``. The level changes only at link-up and link-down, so a header decided in the cycle
after a change is judged as one decided a cycle earlier would have been. ``hrx_hqr_start`` and
``hrx_hqr_hdr`` come straight from the decoders' decision, in the cycle in which the region's first
beat leaves the delay line, so the start comes one cycle ahead of ``hrx_dec_first``. A header beat
that carried ``bb_rx_last`` sends no region and gives no start.

The region header queue is a ``bnh_fifo`` of 16 entries of 78 bits (every field below the ``harq``
bit, so the request and IR counts reach the receive side). An entry is pushed as the region's first
beat goes to the decoder and popped when its last beat comes out, so the queue holds one entry for each region
between those two points. We count them at the decoder's stages:

- 2 regions whose last beat has not yet ended a block: one in the front end's output register and
  one in the decoder's input register.
- 8 regions in the decoder's block queue. It has 8 entries, every region ends with a block of its
  own, and its bound assertion checks that it never overflows.
- 1 region being read out of the codeword buffer.
- 3 regions in the five stages of the correction pipeline and output packer. A region's last block
  is never chained to the next block, so region ends leave the read-out at most every second cycle.

That is 14 regions at most, against 16 entries. The receive check's burst-end bookkeeping, which
holds four ended bursts, keeps the count lower in practice, but the queue does not rely on it. A
bound assertion checks that a push never meets a full queue, and another that every region leaving
the decoder has its header.

bnh_irs_enc and bnh_irs_dec
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The encoder scatters the region's bytes into the data slots of each lane and runs one parity
register per lane, P symbols per cycle. It has three stages, each moving a beat whenever the next
one is free, so one beat passes per cycle. Stage 1 packs the region into the data slots of the
beat (the gearbox), stage 2 scatters the slots to the lanes and registers each lane's message
product, and stage 3 updates the parity registers and loads the output register.

The parity update is in look-ahead form. With S the register, its top P symbols taken as a vector
and m the beat's P message symbols, the register after the beat is S shifted up by P symbols plus
``C (m + top P symbols of S)``, where C is a constant matrix per mode (``gf_lookahead`` in
``bnh_rs_pkg``, built at elaboration by running the serial LFSR from zero on one symbol at a time).
``C m`` depends on the beat alone, so it is computed and registered in stage 2. The loop through
the parity register is then a constant multiply of the top P symbols, an XOR of P + 2 symbols and
the mode and beat-type select. The last data beat of RS(255,249) carries two message symbols per
lane and uses a two-symbol matrix of its own. The first beat of a block takes the registered
message product as the new state. Laid out alone at the slow corner, the lane meets the clock with
508.1 ps of setup slack at P = 8 and 546.9 ps at P = 4 (``make pnr-enc_lane``, the second with
``P=4`` in place of the unit's ``P=8``), worst on the message product behind the 30 % input budget.

The decoder computes P-parallel syndromes while the block arrives, runs one
pipelined inversionless Berlekamp-Massey solver per lane, counts the roots of each error locator at
16 slots per cycle (a codeword can only be marked failed once every slot has been checked, and the
flag must travel with its bytes), and then corrects the block with P-parallel Chien search and Forney
as it leaves the codeword buffer. The buffer is one 256-beat by 512-bit 1R1W RAM used as a ring. The
output packer removes pad and parity and emits the dense byte stream with a failure flag per byte.

For HARQ the syndrome accumulators compute ``S_0`` to ``S_47`` of every lane (``NUM_SYN`` of
``bnh_rs_syndrome``), and the decoder reads ``hqr_dec_en`` and ``hqr_dec_limit`` at each burst's
first beat and holds them for the burst. ``bnh_irs_dec_keep`` copies a block's ``D x 48`` syndromes
when the block closes, keeps them in a store of 64 words of 384 bits (four block slots at depth 16,
eight at depth 8) until the block's verdicts are known, and captures a suspect's three corrections
as the Chien search finds them. A block is kept when every failed and suspect codeword fits within
the burst's limit. Its offers leave one a cycle after the block's output beats, up to about
``D + 5`` cycles after its last beat. A truncated block is never kept, because its syndromes are
incomplete. At depth 16 and RS(255,249), a kept block with a suspect reads one more beat (slots
252 to 255) through Chien and Forney, so that corrections in parity slots are captured. The packer
carries ``dec_rxc_suspect`` and ``dec_rxc_kept`` per byte beside the failure flags. A suspect's
bytes are marked suspect whether or not its block was kept, and the bytes of a kept block's failed
and suspect codewords are marked kept. A beat shared by two blocks therefore carries the marks of
each.

bnh_rxchk and bnh_ack
~~~~~~~~~~~~~~~~~~~~~

The receive check walks the fragment headers through a two-beat window of the decoded stream,
decodes each header with a header decoder, and checks its seq against the bitmap and the pending
verdicts. The payload walk then realigns each accepted payload to byte 0 from a 128-beat window,
computes its CRC-32 and gathers the per-byte failure flags into a verdict. Each window beat carries
the start of its region, so the bytes of a payload cut off by the end of its region read as failed,
however many regions have started since, and the next region is parsed from its first beat. A header
decode still in flight when a new region starts is reported for its own region.

A burst with FEC off that is cut off ends in a zero beat, whose bytes read as failed and which holds
no header. The walk settles each cut once. A header that the cut leaves incomplete is reported as a
failed fragment header without a decode. When the cut falls inside the DATA fragment before that
header, before the end of its CRC, the walk reports the cut instead, and three cycles later the
receive check reads the answer of the last DATA header check. An accepted fragment fails its own
verdict, and one that was dropped as a duplicate or for lack of room counts the failed fragment
(counter 9, and one fragment checked and failed for adaptation). A cut in the fill after a short
fragment's CRC, or in a SKIP's fill, loses the next header. If the next region starts while the
header before the cut still decodes, the walk has already left the cut region, so that decode is
marked with the bytes received from its header on, and its fields decide the same outcomes when it
comes out. With FEC on the closing beat is not marked, because a coded burst's cut is counted by its
codewords. The bound checker asserts that every cut reaching a running walk is settled exactly once,
that the answer read is that of the fragment at the cut, and that an accepted fragment at a cut
fails its verdict. The unit testbench drives such cuts with and without HARQ, also with the next
region in the cycle after the zero beat (``make rxchk-harq``).

The receive bitmap is 64-bit words in a 1R1W RAM, each with a live flag, so link-up, link-down and
the words that base leaves are cleared without a RAM loop. It covers two windows of seqs, so that a
word never holds seqs of two laps and every seq in ``[base, base + WINDOW)`` is accepted whatever
the alignment of base. base moves past set bits one word per cycle.

The receive path never stalls, so the buffers between the header check and the verdict are sized
for the worst stream the specification allows. A fragment of L bytes needs ``ceil(L/64)`` walk
steps of one cycle, one beat to the reorder store each, and occupies a slot of S bytes, at least 288
and at least ``36 + 4*ceil(L/4)``. So ``64*ceil(L/64) <= S + 24``, and at one decoded beat per cycle
the walk falls behind by at most 24/64 of a cycle per fragment. The worst shape is
``L = 64m + 1`` (m at least 4), with m + 1 steps against a slot of m + 0.625 beats, and no walk can
keep pace with a long run of it at one beat per cycle, because the reorder store takes one beat per
cycle. The lag is bounded by the rate of the stream instead:

- With FEC on, the decoder emits at most one block's data at one beat per cycle (62.25 beats at
  depth 16 and RS(255,249), 31.1 at depth 8), and blocks arrive at most once per 78.6 cycles (39.3
  at depth 8) at the 160 Gbps raw ceiling. A block brings at most 13.5 fragments, so the walk lags
  by at most 5.1 cycles (2.5 at depth 8) and catches up in the 16-cycle (8-cycle) gap before the
  next block.
- With FEC off, beats arrive on at most 82 % of cycles, and a fragment's slot then lasts at least
  ``(m + 0.625) / 0.814`` cycles, more than its m + 1 steps for every m, so the walk never lags.

A fragment stays pending from its header check to its verdict, about 13 cycles plus its steps plus
the lag. At one fragment per 4.5 cycles that is at most 5 pending at zero lag. We hold 16 pending
verdicts, 16 queued fragments and 16 queued verdicts (a fragment is queued only while it is pending,
so the two queues can never hold more than the table), and a 128-beat window, which is the depth of
the register-file macro and costs nothing over 32. The table then covers a lag of about 50 cycles and
the window one of about 115, ten times the worst lag of a legal stream. Beyond that nothing is
corrupted. A fragment that meets a full table is refused and counted as dropped without room, and a
beat that the stream may already have overwritten reads as failed, so its fragment fails. Bound
assertions report either event.

The ACK builder scans the bitmap from base to end one word per cycle, its word address wrapping
within the two windows, and builds the BITMAP body and the RANGES body at once, several range edges
per cycle, and keeps the shorter. The receive side keeps priority on the bitmap's read port, and the
builder's read is granted only in a cycle without a receive-side read. A read that is not granted is
asked again in the next cycle and the scan waits for it, so no word is lost, which a bound assertion
checks. The build starts when every verdict of the burst is final, so the two only meet when the
next burst arrives during the scan, and each lost cycle delays the section by one. The RAM returns
the old word when the receive side writes it in the cycle of the read, so that write is forwarded to
the builder. A word that base has passed since the builder took its copy of base has lost its live
flag, and it is read as all ones, because every seq below base is resolved. The section therefore
shows every seq resolved when the build started. A seq resolved during the scan can show as resolved
too. The parser checks the peer's section and expands it into the peer bitmap for the transmit
store. It takes the type and epoch of the section's burst from the region header queue at the
region's first beat and carries them down its pipeline with the section, and the result goes to
the exchange state machine with them. A BITMAP body is copied one word per cycle. A RANGES body is read ahead two beats at a time,
and each cycle either takes a beat whose ranges all end in the current word, merging its 16 ranges
into that word, or writes the word. The expansion therefore takes one cycle per word plus one per
beat. A full window from an unaligned base is 129 words, and a RANGES body shorter than the BITMAP
body has at most 255 ranges in 17 beats, so the peer ACK is handed on at most 149 cycles after the
section's CRC check (129 + 17 and 3 cycles to start). A RANGES body whose ranges are empty, out of
order or past end is not applied.

A burst cut off by the next header can end right after its section, so the next region's first
beat may arrive in the cycle of the section's check. The section store therefore has two banks,
and each region captures into the other bank. A section judged whole is applied in the order of
the checks. An ALL section is handed on at once, and any other section starts its expansion in
the cycle after the check. A section waits in a one-entry slot while the previous expansion runs,
and while bnh_txbuf still scans the last peer ACK (``buf_ack_scan_busy``), because an expansion
would overwrite peer bitmap words that the scan has not yet read. The next region's capture resets
neither. The check takes the section length from its own pipeline
stage, so a new region's first beat does not change it.

Two sections can be held, one expanding and one waiting. The second region after a section must
therefore not start before that section's expansion ends, which holds when the region between
them, with the gaps on either side, lasts longer than one expansion (149 cycles) and the scan
before it. A
region that starts in the bank of a section not yet applied drops that section rather than expand
overwritten beats. The ACK unit's bound checker reports such a drop, and it checks that every
section judged whole is applied exactly once and that each expansion runs to its last word.

With HARQ active (``bst_all_harq``) the header walk starts after the IR section, at
``ack_len + req_len + 64 * ir_count``, so the request section is skipped. A second walk over the
same two-beat window takes the IR entries. The entries lie back to back from ``ack_len + req_len``,
so every beat of the section completes exactly one entry, which is shifted to byte 0 by a word
select and sent on ``rxc_hqr_ir_*`` in the next cycle. An entry that starts on a beat boundary is
taken from the newer beat alone. A region that ends early ends the walk, and the entries it did not
complete are never sent.

The window cells also carry the decoder's kept and suspect flags of each byte, both forced to zero
while HARQ is inactive, which widens a cell to 720 bits. The payload walk shifts them with the
failure flags and gathers three more flags over the payload and the CRC field: a failed byte that
was not kept, a suspect byte, and a suspect byte that was not kept. The hold rule is then decided with the CRC compare,
and the record is registered. The hold is offered in the next cycle if ``ror_rxc_hold_ok`` was
high in the cycle before, and it is taken if ``hqr_rxc_hold_room`` is high in that cycle and no
link event comes with it. The verdicts to bnh_reorder and to the bitmap follow a cycle later, with
``rxc_ror_verdict_hold`` set exactly when the hold was taken. The offer does not wait for the room,
because a port of the receive check must not depend on its inputs in the same cycle. The record's offset is the header offset plus 32 and its CRC is the CRC-32 computed for the
verdict, so both are taken from the fragment as received.

Verdicts come in consecutive cycles when a fragment of one walk step follows a longer one. The room
falls in the cycle after a hold that fills the held queue, so sampling it in the hold's own cycle
lets the second of two such fragments be held when a record is left, and refuses it when the first
took the last one. The room reaches the hold event and the held queue's take through a few gates in
this unit, and the hold verdict to bnh_reorder stays registered. The unit testbench models the held
queue's room as a record count against a capacity, fills the queue within bursts of long and short
damaged fragments, and fails on any fragment refused while the queue had room (``make test
TEST=rxchk_harq PARAMS=min SEED=n``). With seeds 1 to 5 it saw 3, 7, 6, 8 and 6 holds in the cycle
after a hold, and 1, 3, 1, 2 and 3 fragments refused in the cycle after the hold that filled the
queue.

The held bitmap is a second 1R1W RAM beside the receive bitmap with the same word layout, read in
the same cycle as the receive word and with its own write forwarding. A held bit is cleared by the
seq's late verdict or by a SKIP before base can pass it, so its words need live flags only for the
link events. A header check treats a held seq like a pending one, so a copy sent again is dropped as
a duplicate. A SKIP of a held seq is accepted like any other and clears the held bit in the same
cycle as it sets the receive bit. A hold sets the held bit and moves end like a receive write, so
the request section built from ``[base, end)`` names every held seq.

A late verdict from bnh_harq_rx is one more kind of access to the bitmap RAMs, below header checks
and queued verdicts and above base steps. It is taken when that slot is free, the one-entry
register towards bnh_reorder is empty, and the verdict was already on offer in the cycle before.
The ready then comes from registers, and the builder's reads and the held bitmap reads are not
granted in a cycle of that ready. bnh_reorder takes a late verdict at most every third cycle, so the
wait for an empty register costs no verdict rate. A recovered
seq that is still held gets its receive bit and loses its held bit, a released one loses its held
bit, and counters 39 and 40 count only these. A verdict on a seq that a SKIP resolved first changes
no bit and counts nothing. Every verdict is passed on, and a link event drops the one waiting.

The header walk reports the end of the IR section for every region, parsed or not: in the cycle of
the last entry, at the beat where the section would start when the region has no entries, or at
the region's last beat when it ends first. The link events do not stop this report, so there is
exactly one per region. ``rxc_hqr_ir_end`` follows it by two cycles, so the replay of N starts
while the rest of N + 1 is still being received, and the ACK section answering N + 1 can credit
what the replay recovered. The unit testbench checks the pulse five cycles after the beat where the
section ends is driven (``make rxchk-harq``).

The pulses keep burst order through a second four-entry queue beside the burst-end queue. It takes
every burst whose header decoded, from ``hrx_rxc_rx_region`` or from ``hrx_rxc_hdr_ok`` (the front
end's decision with ``hrx_rxc_hdr_valid``, a port of bnh_rxchk beside those of the connections
table), and pops one entry a cycle. An entry without a region pulses when it reaches the head, so
after the IR ends of every region before it. An entry with a region pops against a report of its
IR section. A report can come before the burst's own end is queued, because a long burst's IR
section leaves the decoder before the burst ends. When the queue is empty, such a report pulses at
once and is counted as paid, and the burst's entry later pops without a pulse.
``rxc_hqr_ack_hdr_ok`` comes with ``rxc_ack_done`` from the decoded flag of the burst-end queue.

bnh_reorder
~~~~~~~~~~~

The allocator mirrors the transmit store's: a free list linked through a link RAM, kept in two copies
so that the free-list head and delivery each have a read port, and a fresh-block counter. The slot
maps of all classes share one entry RAM indexed by class and seq, with one valid bit per slot kept
in 64-bit RAM words that each carry a flop flag, so a flush clears every map at once. Delivery
reads slots ahead of each class's pointer, and the shared store read port serves class 0 first and
the others round robin. A class requests a read only when its own FIFO has room, so a stalled port
never holds the read port. Each class has a frame extractor (one rotate and merge per cycle) and a
4-entry output FIFO.

The room reported to the receive check is the class's capacity less its used blocks. The capacities
come from a copy in bnh_csr that follows ``RX_CAP`` only while the link is down, so the store
enforces exactly what the last SETUP or SETUP_ACK carried, and a write while linked cannot drop
fragments that the peer's credit allows. A bound assertion checks that the copy holds while linked.

A held fragment keeps its blocks and its reservation, and no slot is written for it, so delivery
waits at it as at a hole. The receive side lists the blocks of every fragment in flight (eight lists
of 16 blocks), so a held fragment hands its whole chain over with its verdict. The HARQ part,
``bnh_reorder_harq``, keeps one record per held fragment: class, class_seq, chain ends, block
counts, slot fields and the 16 block numbers. Records sit in a RAM of ``HARQ_HELD + 4`` entries with
valid and skipped flags in flops. The four spare records cover late verdicts still in flight after
the held queue took a new hold. Record indices come from a fresh counter and then from a FIFO of
ended records, and the next one is ready before a hold needs it.

A table with one entry per slot (class and ``class_seq mod WINDOW``) names the record of a held slot.
It is cleared once after reset, one entry a cycle in ``NUM_CLASSES * WINDOW`` cycles (32,768 at
2 MiB), and never at a flush. A link can come up and hold fragments well before the clear ends at
2 MiB, so ``ror_rxc_hold_ok`` stays low until it ends, and the receive check drops a fragment it
would have held in that time. The table is a one-write-port RAM, so a faster clear would need a
wider word or more write ports. An entry counts only when its record is valid and carries the same
class and class_seq, so stale entries are harmless.

SKIPs, late verdicts and patches share one three-stage lookup (table, record, action), in that
priority. A SKIP is registered at the store's edge, so the late verdict and patch readies are
decided from flops alone, and a link event in the cycle of a take drops what was taken. While no
record is held and the lookup is empty, a SKIP goes straight to the slot maps, one cycle after the
receive check sent it. A SKIP that finds a held record only marks it skipped. Patches are refused
from the cycle after a late verdict is first offered, and the verdict is taken from that cycle on
once every accepted patch has been written, so the two readies are never high together and the
patches drain. The verdict then writes the slot (recovered), frees the chain (released), or frees
the chain and writes a SKIP slot (skipped, whatever the verdict), and returns the record index. Its
free enters the allocator's receive queue in a cycle without a receive free, and it returns the
reservation like any failed fragment. Credit is returned when delivery passes the slot, as for any
slot.

Beat b of a held payload lies in block ``b / 4`` of the record's list, so the record read gives the
store address and no chain is walked. A patch whose record is missing or whose beat lies past the
payload is dropped. Patch bytes wait in a four-entry FIFO from acceptance and addresses in a second
one from the lookup. Delivery and patch reads take turns on the store's read port when both ask.
The read beat is merged and waits in one of two write buffers. The reorder store
(``bnh_reorder_store``) has a second write port for patches: of its four single-port banks, a
receive write takes one, the read another, and a patch write a third. One patch read is in flight at
a time, and a patch does not read a beat that is still waiting for its write, so two patches of one
beat merge in order, and a patch read issues at most every second cycle. With receive beats in 98 %
of cycles and delivery reading the other classes, the testbench measures 256 patch beats in 798 to
804 cycles (``make reorder-harq``), against the target of one beat every four cycles.

A flush clears the records, the index FIFO, the lookup, both patch queues, the read in flight and
the write buffers in its cycle, so no patch accepted before it is written after it. Held records are
not counted as link-down drops, because their fragments never had a good verdict.

The bound checker keeps its own map of held slots and of their blocks. It asserts that patches and
late verdicts come only for held slots, that a late verdict is taken only with no patch unwritten,
that every patch write lands in a held block and follows an accepted patch, and that the blocks of
a held slot are freed neither by a verdict nor by delivery, but only after its late verdict or by
the flush.

bnh_la and bnh_csr
~~~~~~~~~~~~~~~~~~

Adaptation accumulates the decoder's per-block counts. When bnh_rxchk reports a burst done, the
burst is closed: its figures (symbol errors, codewords, failed units and units) are computed in that
cycle from the mode and corrected header bits reported with it, so that bursts received in different
modes can be added together. These travel in the receive check's four-entry queue of burst ends, so
adaptation keeps no queue of its own. A burst that sent no region (a failed header, or a header beat
with ``bb_rx_last``) carries no figures and is dropped at its close. The receive check marks the
ends queued at a link-up, and the end of a burst whose header was decided before it, so that these
bursts are dropped at their close too.

The parser judges an ACK section three cycles after the section's last beat, and the receive check
closes a burst two cycles after its region's last beat at the earliest, because both its count of
ended regions and ``rxc_la_valid`` are registered. A burst's section verdict therefore arrives by
the cycle after its close. A failure in the close cycle enters the close figures, and one in the
next cycle is added to the closed figures as they are taken for evaluation or into the waiting
burst, so the evaluation keeps its timing. Closes are at least two cycles apart, so that cycle never
belongs to another close. Failures heard before the close are counted in a two-bit register, which
a bound assertion checks against its own count of every failure.

One closed burst waits
while another is evaluated, and a burst closed while one already waits is added into it with
saturating sums, so none is lost. An evaluation decays and updates the smoothed sums and then
compares by multiplication on two shared 16-by-16 multipliers. The row changes 13 cycles after the
close. The register block sits in clk behind the APB bridge. Counters add their increment into the
low half and carry into the high half a cycle later, so no adder is longer than 32 bits.

Most interrupt bits are raised by a nonzero increment of their counter. The link-up bit is raised
when ``STATUS`` enters the linked state, which a restart also does after its one cycle down. The
mode-change bit comes from ``bst_csr_mode_change``, a registered pulse from the planner in the cycle
in which an accepted peer request under ``FEC.ADAPTIVE`` changes the mode of the next data burst.
The mode loaded at link-up and a write of ``FEC`` change that mode without the pulse, and a change of
the mode heard never raises the bit.

Clock crossings
~~~~~~~~~~~~~~~

Only the APB bridge crosses between pclk and clk. It is built from three wrappers:

- ``bnh_sync_bit``: a two-flop synchronizer of levels, reset by the receiving domain's reset to a
  value given per bit.
- ``bnh_rst_sync``: asserts asynchronously and releases after two edges of its clock. The core reset
  (``clk``) and the APB reset (``pclk``) each pass through one, so every flop is reset by its own
  domain.
- ``bnh_sync_rst``: brings the other domain's reset level across as a condition. A flop cleared by
  that reset holds a short pulse until the next edge, and a single flop samples it, so the level falls
  at the first edge after the reset asserts and one edge ahead of a two-flop synchronizer of anything
  the same reset changes. It releases after two edges. Its output is never used as a reset.

``bnh_sync_pulse`` (not used by bnh_top) needs both sides reset together. A reset of one side alone
gives one extra pulse when the source side had taken an odd number of pulses since its last reset.

The bridge carries one access at a time with a four-phase level handshake, and each domain resets
only its own side. When an access starts, the pclk side loads the request fields (write, address,
data) into registers with an enable and no reset, and raises ``req_q``. The clk side sees the level
through ``bnh_sync_bit`` and pulses ``apb_reg_req`` once, with the fields read straight from the pclk
registers. They do not change until the pclk side has seen the acknowledgment. At ``reg_apb_done``
the clk side captures the read data (again a data register without reset) and raises ``ack_c_q``.
The pclk side answers OKAY with that data at the first edge that sees the acknowledgment, and drops
``req_q``. The clk side drops ``ack_c_q`` once it sees the request low, and the pclk side starts
the next access only after it has seen the acknowledgment low.

Resets break the handshake in two ways. presetn can drop a request that the clk synchronizer still
holds, so the clk side may take and acknowledge it after the pclk side has forgotten it. A clk reset
can meet a request that the pclk side raised on an edge where it did not yet know of the reset. We
therefore add a second level pair, ``align_q`` and ``align_ack_c_q``. After presetn, and after every
clk reset that the pclk side sees, the pclk side raises ``align_q`` once and starts no access until
the clk side has answered it and the answer has fallen again. The clk side answers only while it
holds no request, no access and no acknowledgment, so any late access has been done and acknowledged
by then, and the late acknowledgment is never taken for a new access.

The clk side's view of the pclk levels, and both its acknowledgments, reset to 1. After rst_n it
therefore takes nothing and raises no answer until it has seen the levels low, and a request held
across the reset is never done a second time. ``core_up_p`` is the clk side's "up" flag, set three
clk edges after the release (the edge at which the clk side first acts on real samples), brought to
pclk through ``bnh_sync_rst``. While it is low an access is refused with PSLVERR, an access in
flight is answered with PSLVERR, and no answer from the clk side is read, so no value that the reset
alone set is taken for an answer. The pclk side's views of both acknowledgments reset to 1 after
presetn, so it waits for the real levels.

The safety proof of the bridge (``csr_apb``) holds for any ratio of the two clocks when a further
reset of either domain follows the release of the last one only after at least 12 turns in which
both clocks have risen. With resets closer together than that the proof finds accesses completed
without being performed, so this spacing is a limit of the design.

bnh_harq_tx
~~~~~~~~~~~

The HARQ sender keeps the redundancy values of our bursts, reads the peer's request section out of
the decoded region, answers the transmit store's held-seq reads and sends the IR section. The top
holds the redundancy store and the request being served. ``bnh_harq_tx_frame`` and
``bnh_harq_tx_req`` parse the request, ``bnh_harq_tx_held`` keeps the peer-held list and
``bnh_harq_tx_ir`` sends the entries.

Each bank of the redundancy store is a single-port RAM with two codewords a word, so the pair of an
even and an odd lane is written when the odd lane arrives, and the IR source reads the other bank.
A bank holds the blocks that cover the first ``min(BUF_BYTES, 1 MiB)`` region bytes at RS(255,223):
294 blocks of 16 lanes in the 2 MiB build and 37 of 8 lanes at 64 KiB with depth 8. A codeword is
stored only when its block covers some of those bytes in its own mode (264, 275 and 294 blocks at
RS(255,249), RS(255,239) and RS(255,223) in the 2 MiB build). The bank keeps the burst's mode and the
number of blocks stored. A burst is announced with its header beat, and the next ``first`` switches
the write bank and ties it to that burst, so the bank of our last burst sent is known only when that
burst had values. Only a request for that burst, in the current epoch, is served.

The parser takes the request section from the same decoded region as bnh_ack, for DATA and ACK_REQ
bursts of the current epoch. The words of a beat from word ``ack_len / 4`` on are shifted down to
word 0, so that the first beat starts with the head, and each word is classed as head, block entry,
range entry or trailer. The CRC-32 takes the words before the trailer as they pass. A section passes
when its CRC matches, none of its bytes came from a failed codeword, the region did not end inside
it, ``req_len`` is ``12 + 4 * (B + R)``, bytes 6 and 7 are zero, block entries rise strictly with bits
15:12 zero, and ranges rise within one window of the first range's first seq, each at least one seq
long. We hold a section with a good CRC that breaks these rules to be corrupt, and treat it as
failed. The verdict comes five cycles after the section's last beat.

While the section arrives, its burst_num is compared with our last burst sent, and each block
entry's lanes are masked to the lanes we hold values for (below ``IRS_DEPTH``, in blocks below the
bank's count). The masked entries of one beat make one word of the block list, with the number of
their codewords, and the counts add up to the entry count, which saturates at 4,095. The block list
has two banks: the parser writes one while the other holds the request waiting to be taken or being
sent. A request that passes while entries are going out is not served, so the bank being read is
never written. A take spends the request, and so does a burst sent while it waits, because the
request then names an older burst.

The IR source reads the list one word ahead and picks, each cycle, the lowest requested lane of the
first entry that has one, so entries leave in request order and each once. The store returns the
pair and the lane's half is kept. The values wait in a four-entry FIFO whose head two header
encoders turn into the output register. A pick is made only while the FIFO has room for every entry
in flight, so the stream runs at one entry a cycle and holds its beat while the assembler stalls.

The peer-held list is a bitmap of ``WINDOW`` seqs, taken modulo ``WINDOW`` like the peer bitmap, in
two banks of one 1R1W RAM. Reads use the active bank while the ranges of a new request are swept
into the other, and a word that the last sweep did not write reads as zero through a flag per word,
so a new list needs no clearing pass. The ranges come up to 16 a beat, as first and end relative to
the word of the first range's first seq, and wait in a FIFO of ``HARQ_HELD / 16 + 2`` beats in a
1R1W RAM. The sweep writes one word a cycle. It ORs into the current word the part of each range of
its beat that lies there, moves on to the next beat when none of the beat's ranges runs past the
word, and otherwise writes the word and jumps to the first word that a range still open touches.
Ranges rise, so no word is written twice, except that the word one window past the first lies on
the same bank word as the first, and takes its bits too. A sweep costs at most one cycle a beat and
one a word, so the largest list of the 2 MiB build (1,024 ranges) needs about 200 cycles in the
worst order. The list swaps in when a passed request's sweep has finished, and a failed or empty
request empties it at once.

bnh_harq_rx: held-record CRC table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bnh_harq_crc`` keeps the two CRC words of every held record, the CRC-32 of the payload as
received and the CRC field as received, in one ``bnh_ram_1r1w`` table of ``HARQ_HELD`` x 64 bits
(flops up to 64 records, register-file macros above). The payload is never read back. A correction
of byte ``e`` at payload offset ``o`` of an ``n``-byte payload changes the CRC by
``CRC0(e) * x^(8d) mod G`` with ``d = n - 1 - o``, where ``CRC0`` runs the CRC register from zero
without the final inversion. Polynomials are kept in zlib's reflected order. A correction of a CRC
field byte is XORed into the field word, byte 0 being the low byte.

The unit takes one request a cycle from three ports, a record load from the receive check first,
then a correction from the replay, then a verdict query. All three go down one five-stage pipeline
that never stalls:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Request register
   * - 2
     - ``d`` by one 12-bit subtraction, three table factors ``x^(8 v 16^j)`` chosen by the
       nibbles of ``d``, and ``CRC0(e)`` by a constant 32 x 8 matrix
   * - 3
     - Two products mod G, the two low factors and the high factor with ``CRC0(e)``
   * - 4
     - The last product mod G, which is the delta, and the record read
   * - 5
     - Record word XOR delta, or the loaded word, written back; a query compares the two words

The 48 table entries and the reduction rows of the products are constant functions evaluated at
elaboration. Each product is a carry-less 32 x 32 product folded by the constant rows of
``x^k mod G``, about a dozen XOR levels.

A request's write lands four cycles after it is taken and a verdict leaves five cycles after its
query. A read issued in the cycle that writes the same record returns the old word, so that written
word is forwarded to the next stage. Because requests land in the order taken, a verdict covers
every load and correction taken before its query and none taken after. The replay must therefore
offer a record's query only after its last correction has been taken. The verdict port has no
ready, and it also returns both words.

The bound checker keeps a shadow of every written word. It asserts that each correction starts from
the last word written to its record, that every taken load or correction is written after four
cycles, that each verdict follows all writes taken before its query and matches the shadow, and that
inputs hold while stalled.

bnh_harq_rx: kept store and replay feed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bnh_harq_kept`` holds the kept codewords of two bursts, one bank each, with ``HARQ_KEEP`` entries
a bank. A bank is given to a DATA burst at its start (``hdr_hqr_start`` with ``hdr_hqr_data``) when it
is free, and ``hqr_dec_limit`` is then ``HARQ_KEEP`` for that burst, or 0 when both banks are busy.
Offers from the decoder are written in arrival order, which is block order with lanes rising. A bank
that ends its burst with no kept codeword is free again at the next start without a replay.

IR entries arrive one a beat. Two header-code decoders take the entry's halves, and a three-stage
pipeline applies the accept rules. The kept entry of ``(block, lane)`` is found without a search: a
per-bank map indexed by block gives the block's first kept index and its lane mask, and the index is
that first index plus the count of mask bits below the lane. A flag per block and bank, cleared when
the bank is taken, marks the map entries written in this burst, because the map RAM is never
cleared. The 16 values of an accepted entry go to a value RAM of their own, and an "entry received"
flag per kept codeword, read and set in one stage, rejects a second entry for the same codeword
without forwarding. The values are added into ``S_2t`` to ``S_(2t+15)`` when the codeword is read out
for the replay, which gives the same combined syndromes as adding them on arrival.

Each hold also marks, in a flag per block and bank, the blocks from its first payload byte to the
last byte of its CRC field, which are the blocks the request section asks for. The block is found by
the reciprocal multiply of the request builder, with the mode of the bank's burst, three cycles after
the hold, and a span marks at most four blocks at depth 8 and three at depth 16.

After the IR section's end pulse the bank's codewords go to ``bnh_harq_replay`` in kept order. A
codeword whose block has no held flag is dropped when it is read, without a tag or a done record,
which costs the feed three cycles and the decoder none. One with the flag and without an accepted
entry is reported as failed again without a decode. A bank that accepted no entry at all is not
read: its replay ends at once, and the start tells the held queue to release every record. Every codeword read for the
replay leaves a tag in an eight-entry order FIFO, and a codeword without an entry is reported when
its tag reaches the head, so it waits behind the decodes before it but never for the decoder to
drain. The output stream carries the replay's corrections and done records in kept order, and the
bank is freed with a ``replay_end`` pulse when its last codeword is done. The next bank's replay
starts only while the held queue does not hold it back (see below). A link-down clears both banks and drops the
stream in flight.

The end pulses of the receive check come one for every burst heard with a decoded header, in the
order heard, but a burst cut off by the next header can get its own pulse after the next burst has
started. The kept store therefore counts the pulses owed: one at every start, one at the end of a
burst with a decoded header and no region (``hrx_hqr_end`` without ``hrx_hqr_end_region``, the
header decision taken from ``hrx_hqr_hdr_valid`` and ``hrx_hqr_hdr_ok``), less one at every pulse.
A filling bank waits from the next burst heard, and skips the pulses owed then, so the pulse that
ends its wait is that burst's own. An entry at the first accept stage serves the waiting bank whose
count of pulses still to skip equals the pulses ahead of the entry in the pipeline, so the two banks
can wait at once.

bnh_harq_rx: replay decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bnh_harq_replay`` decodes the kept codewords one after another from their ``2t + 16`` combined
syndromes. It has four stages that hold four codewords at once, each handing its result to the
next through a register:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Cycles per codeword
   * - Berlekamp-Massey
     - The decoder lane's inversionless solver, one iteration a cycle, ``2t + 16`` iterations
     - 23, 33 and 49 at t = 3, 8 and 16
   * - Root count
     - 16 slots a cycle over slots 1 to 255; the codeword fails unless both the roots found and
       the locator's degree equal its length
     - 18
   * - Chien search and Forney
     - 8 slots a cycle, each error value three cycles after its beat; the Forney division reads
       the inverse of the locator's odd part from a constant 256-entry table, one per slot
     - 32, or one for a failed codeword
   * - Output
     - The corrections of each beat from a 20-entry queue, lowest slot first, one a cycle, then the
       done record
     - one per correction and one for the done record

The slowest stage sets the rate: the Chien search at t = 3 (32 cycles) and the solver at t = 8 and
16 (33 and 49). The solver starts its next codeword one cycle after the root count has taken its
result, which keeps the count stage's state off the select path into the solver's array, so a
codeword costs it ``2t + 17`` cycles. A suspect's first correction is XORed into the error values
of its slots as they leave the Chien search. The Chien search waits only while the queue held more
than 15 entries in the cycle before, which leaves room for the three beats in flight, the next, and
the entry that cycle may have added. The room is registered so that the queue count stays off the
select path into the Chien search, whose eight slots and step load the locator from it. Laid out
on its own, the decoder has 57,613 cells and meets the 2,604 ps clock with 864.4 ps to spare at the
slow corner (``make pnr-harq_replay``).

The patch mapper takes one correction a cycle through five stages. Each payload correction goes to
the CRC table, which also takes one a cycle, and into a beat patch, and corrections in one record
beat in a row share a patch. A codeword that is not a suspect therefore needs at most t + 8
read-modify-write beats, and a suspect up to three more for its undone first correction. A done
record leaves only after the codeword's last patch has been taken. With the reorder store taking a
patch every second cycle, t + 8 beats take 22, 32 and 48 cycles, so at t = 8 and 16 a run of
codewords that all carry t + 8 corrections in held payloads leaves only a few cycles of the 36 and
52.

The rate is taken between the done records of decoded codewords, in the replay decoder's own
testbench at the output port and in the HARQ receiver's at the held queue, after the patches of each
codeword have reached the bench's reorder store. The receiver's runs give every kept codeword an
entry, keep every lane of each block, and let the reorder store take a patch in a random half of
the cycles. Holds come in consecutive cycles at random, and in these runs every kept codeword lay
under a held fragment, so none was dropped:

.. list-table::
   :header-rows: 1

   * - Mode
     - Target, cycles per codeword
     - Replay decoder alone, patch side ready always and half the time
     - HARQ receiver, seeds 1 to 3 at both builds
   * - RS(255,249)
     - 36
     - 32.00 and 32.00
     - 29.20 to 31.93
   * - RS(255,239)
     - 36
     - 33.00 and 34.53 to 34.75
     - 32.14 to 33.79
   * - RS(255,223)
     - 52
     - 49.00 and 49.08 to 49.10
     - 48.57 to 49.73

The decoder's figures are from ``make test TEST=harq_replay`` and ``make test TEST=harq_replay
SEED=2 PARAMS=min``, and the receiver's from ``make harq-rx SEED=n``. The decoder alone sends
each correction on its own, and the RS(255,239) words of its vector file end with seven words of
16 corrections, which take 34 cycles at the output when the patch side is ready half the time.

A dropped codeword costs the feed three cycles, which the rate runs above do not reach. As a probe,
``dv/harq/run_rx.sh +RATE_SPARSE`` holds a quarter of the fragments in the rate runs. At seed 1
four runs at RS(255,249) and RS(255,239) dropped 8 to 16 of their 16 to 80 kept codewords and gave
29.80 to 32.93 cycles per decoded codeword. The t = 16 runs dropped none, and one 64 KiB run had
too few decoded codewords to measure, which fails the probe.

bnh_harq_rx
~~~~~~~~~~~

The HARQ receiver joins the kept store, the replay decoder, the patch mapper, the CRC table, the
held queue ``bnh_harq_rx_held`` and the request builder ``bnh_harq_rx_req``. The kept store reports
its bank events to the held queue: a bank given to a burst, the bank being filled, a bank waiting
for IR, and the start of a replay. Its output stream goes to the patch mapper, whose payload patches
and done records go to the held queue.

Late verdicts are held from each ``rxc_hqr_ack_done`` until ``bst_hqr_req_taken``, so that the ACK
section and the request section answering a burst are built from one state of the receive and held
bitmaps. Without the hold, a seq recovered between the two builds reads as neither received nor
held at the peer, and is sent again. The hold is cleared by link-down and while HARQ is inactive.

.. list-table::
   :header-rows: 1

   * - Counter
     - Source
   * - 36, 37
     - ``dec_hqr_kept_inc`` and ``dec_hqr_notkept_inc``, registered
   * - 42, 43
     - entries accepted and rejected by the kept store, not counted in a link-down cycle
   * - 44
     - done records of the kept store marked failed again, with or without a decode (a dropped
       codeword and a bank without entries give no done record)

bnh_harq_rx: held queue
~~~~~~~~~~~~~~~~~~~~~~~

Each bank has ``HARQ_KEEP`` records, half of ``HARQ_HELD``, at indices ``bank * HARQ_KEEP`` upward
in arrival order. A hold goes to the bank of the burst that the receive check is working on, and its
payload offset and length go on to the kept store, which marks the blocks under it.

The held queue follows the bursts heard in the order of the receive check's done pulses
(``rxc_hqr_ack_done``), one each. A burst with a region enters an eight-entry queue at its start
(``hrx_hqr_start``), with its kept-store bank if it got one, and any other burst at its end
(``hrx_hqr_end`` without ``hrx_hqr_end_region``). Each done pulse retires the oldest entry. A hold
belongs to the oldest burst with a region not yet retired, because the receive check gives a
burst's holds before its done pulse. While only one burst with a region is unretired, that burst is
the newest start, so its bank is known. While two are, which happens when a burst is cut off by the
next header and the receive check is still behind, a hold could belong to either, and none is taken.
The bank of an unretired burst is also kept from its replay (``hld_hqr_feed_hold``), so no hold
reaches a bank being replayed. A link-down clears the banks of the entries, but the entries stay
until their done pulses come.

``hqr_rxc_hold_room`` is high while exactly one burst with a region is unretired, that burst has a
bank, the bank has a free record, the held queue is not still resolving the bank's last replay, and
no request to empty the bank's patch table is waiting. It comes from registers only. A bank given
to a new burst in the same cycle is not looked at, because a held fragment lies over kept
codewords that the decoder offers before the next burst is heard, so the hold bank is not free
then. A hold in a link-down cycle is dropped. A hold loads the
patch mapper's table and the CRC table in the same cycle (both always take a load). Class, seq and
class_seq go to a ``HARQ_HELD`` x 34 table read by the verdicts, and class and class_seq to a
``HARQ_HELD`` x 18 table read by the patch addressing, so neither read waits for the other.

A bank's patch table is emptied when the bank is given to a new burst. When the kept store frees a
bank while the held queue still resolves it, the table is emptied when that resolution ends
instead. The patch mapper takes one table a cycle, so a second request waits one cycle.

At a replay's start the held queue takes the bank's record count and starts the patch mapper on
that bank a cycle later. It holds the kept store's next replay start until it has sent the last
verdict of this one, so the patch mapper works on one bank at a time and never sees two banks'
codewords in its pipeline.

Done records leave the patch mapper in kept order with the first and last record that the
codeword's lane spans. Neither ever falls, so every record below the latest first record is
complete, and every record is complete once the kept store's ``replay_end`` has come and every done
record it sent has left the patch mapper. A done record is taken only while no payload patch is in
the held queue's lookup stage or output register. The patch mapper sends a done record only after
its last patch was taken, so a record is complete only after bnh_reorder has taken its every patch.

Spans of records under a codeword that failed again wait in a four-entry queue, and a span that
touches the newest is merged into it. Records are queried in index order, one a cycle. Spans that
end below the next record leave the queue first, and the record is failed when the oldest span left
starts at or below it. The query goes to the CRC table, which answers exactly five cycles later
without a stall, so the failed flag travels beside it in a shift register. The answer reads the
record table, and the verdict (``deliver`` when the CRC matches and the record did not fail) enters
an eight-entry queue to the receive check. Queries stop while eight verdicts are queried and not
yet sent, so an answer always finds room.

A bank that accepted no IR entry sends no done record. Its start sets a release flag, every record
is queried as failed, one a cycle, and every record is released.

Room does not wait for the bank's first kept codeword, because a fragment in the first block can
end before that block's offers arrive. The receive check takes no late verdict from its done pulse
until the planner has copied the sections that answer the burst (see bnh_rxchk), so verdicts then
wait in the queue, and queries go on until eight wait, as above. Since the next replay starts only
after the last verdict of this one, a replay can wait for the planner's copy. The releases of a
bank that got no IR are therefore applied after the sections answering that burst are copied, and
those sections still list the records as held.

A payload patch from the patch mapper names its record index and beat. The held queue reads the
record's class and class_seq in one stage and sends ``hqr_ror_patch_*`` from an output register,
valid/ready. Both stages move together, so the path takes one patch a cycle.

``bst_all_linkdown`` empties both banks' records, the patch tables, the patch addressing stages,
the verdict queries in flight and the verdict queue in that cycle. An answer of the CRC table for a
query from before the flush is ignored. A verdict can still be on offer in the link-down cycle,
where the queue's clear wins over a pop and the receive check drops a take, and none is sent for a
flushed record.

``bnh_harq_rx_chk`` keeps a shadow of every live record. It asserts that holds come only with room
and into a free index of the filling bank, never into a bank being resolved or given to a new burst
in that cycle, that a patch is sent and taken only for a live record not yet queried, that a query
is taken only for a live record with no patch left in the held queue or offered to it, that each
answer follows its query after exactly five cycles and ends a live record, that the verdict queue
never overflows and holds its output while stalled, and that every record of a bank has ended when
its resolution ends.
bnh_harq_rx: request section
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bnh_harq_rx_req`` builds the request section for every ``rxc_hqr_ack_done``. The block entries of
a burst are found while the burst arrives, and only the range entries and the CRC are left for
after the done pulse. The unit is split into a bank module (``bnh_harq_rx_req_bank``, one per
bank), the held bitmap scan (``bnh_harq_rx_req_scan``) and the CRC (``bnh_harq_rx_req_crc``).

Every burst with a region (``hrx_hqr_start``) joins a four-entry order queue with its burst_num and
mode, and so does a burst heard as its header alone, without a bank, a cycle after its header
decision (``hrx_hqr_hdr_valid`` and ``hrx_hqr_hdr_ok`` without a start the cycle before), so that
its done pulse pops its own entry and not that of a burst started since. A burst with a region
takes one of two banks when HARQ is active and a bank is neither filling nor waiting for
its build. Offers from the decoder go to the bank of the newest start, as in the kept store. Holds
belong to the oldest burst in the queue. A done pulse with ``rxc_hqr_ack_hdr_ok`` pops that burst,
and one without it, from a burst whose header failed, leaves the queue alone and asks for a section
with range entries only. Either way a build request with base and end goes to a two-entry queue.
While HARQ is inactive every done pulse pops, and every section is empty.

Valid falls with every done pulse. A build that ends while a newer request waits is not offered,
because the newer section replaces it, so valid rises only with the section of the newest done
pulse and the section never changes while offered. A bank that holds the section on offer can be
taken by a new burst, and the section is then withdrawn (valid falls), because a newer done pulse
will replace it. While the section is being sent (``bst_hqr_req_hold``) no build starts, no new
burst takes its bank, and valid stays high. A done pulse seen meanwhile waits in the request queue,
which withdraws the section once the hold ends. After reset and link-down the empty section is on offer, as the ACK builder offers
its own, because the planner waits for both sections before any burst.

We keep a bank's block entries in three steps:

- Offers of one block are gathered into a lane mask, and each finished block goes to a kept list
  (``HARQ_KEEP`` entries of block and lanes in a ``bnh_ram_1r1w``, never wrapped in a burst), read
  through a two-entry head queue.
- A hold record becomes a span of blocks, from the block of its first payload byte to the block of
  the last byte of its CRC field (at ``offset + 4 * floor(len_m1 / 4) + 7``, after the padding).
  The block is ``offset / (IRS_DEPTH * k)``, taken as a multiply by a rounded-up reciprocal of
  ``2^35`` in 23 x 9, 23 x 8 and 23 x 8 products and a sum, three cycles after the hold. The product
  is exact for every offset below ``2^23`` at the three modes and both depths. Spans that overlap or
  touch are merged, and the others wait in a 16-entry FIFO.
- A join compares the head of the kept list with the oldest span, or with the span still growing
  when the FIFO is empty. A block inside the span is written as an entry, one below it is dropped,
  because later spans only start higher, and a span below the block is popped. A block above the
  growing span waits, since that span can still grow.

The entries are written into the bank's section RAM from word 2, a beat at a time from a register
of 16 words. The bank is sealed ``IRS_DEPTH + 2`` cycles after the done pulse and the last span, and
once no offer has come for ``IRS_DEPTH + 2`` cycles. The decoder starts the offer round of the
region's last block no later than the done pulse, but offers lane L of the round L + 3 cycles after
its start, so the last lane can come ``IRS_DEPTH + 2`` cycles after the pulse. The seal closes the
open block and span, and the bank is done once the span FIFO or the kept list is empty. The blocks
left in the kept list are then not held over.

The build waits for its bank to be done, then takes the bank's word position and partial beat and
scans ``[base, end)`` of the held bitmap:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Read
     - One word a cycle from the word of base, repeated until granted, as in the ACK builder's scan
   * - Chunk
     - 64 seqs from base out of two words, masked at end, into a four-entry queue
   * - 1
     - Run starts and ends, with the run still open from the chunk before, and their counts in
       groups of eight seqs
   * - 2
     - Ranks of starts and ends, each the sum of the groups below it plus the edges before it in
       its group, in a window of the current chunk and the next
   * - 3
     - The start and end of 16 entries by rank, the rest of the current chunk first and then the
       first of the next
   * - 4
     - Entries of first seq and count, the start of a run open from an earlier chunk in the
       entry that closes it
   * - Pack
     - Up to 16 entries a cycle at the word position, a beat written when full

Range entries stop where the section would pass ``REQ_LEN_MAX`` (4,132 bytes), at
``B + R = 1030``. The build loads the number of ranges still allowed, ``min(HARQ_HELD, 1030 - B)``,
into a register when it starts and counts it down by the entries packed, so the pack compares the
chunk's count with one register only. The runs of a chunk beyond the limit, and every later chunk,
are dropped while the scan goes on to the end of the window, so a cut section takes no longer than
an uncut one. Only the 2 MiB build can reach the limit, because elsewhere ``HARQ_KEEP`` block
entries and ``HARQ_HELD`` ranges take at most 3,084 bytes. ``HARQ_HELD`` is also the most seqs the
held queue can hold, so the section always fits its RAM of
``ceil((12 + 4 * (HARQ_KEEP + HARQ_HELD)) / 64)`` beats (97 at 2 MiB, 4 at 64 KiB).

The CRC is run as the beats are written, each beat read back once a later one has been started, so
that the last beat is known when it is read. Beat 0 goes in with its head, but with R as zero,
since R is only known at the end. R's share is then added by linearity: its two bytes run from a
zero register, and the result is advanced over the ``2 + 4 * (B + R)`` bytes after them by
conditional constant matrices of ``4 * 2^j`` zero bytes, one a cycle for eleven cycles, while the
last beats go through the CRC. The head and the CRC are put into the beats as they are read, so
the RAM never holds them.

The window moves on by at most one chunk a cycle and sends at most 16 entries a cycle. A chunk of
17 to 32 runs therefore costs no extra cycle when the chunks around it leave room, and extra
cycles come only where the runs average more than 16 a chunk. The worst case is 32 chunks of 32
runs, which take 64 cycles and so add 32 cycles to the 128 chunks of a full window.

The receive check leaves the held bitmap port free for the whole build. It is idle at its done
pulse, it holds late verdicts from that pulse until our request section is taken, and a burst
arrives before our answer has gone out only as a SETUP that the initiator sends at once (its
``LINK_EN`` set again after its link went down, or after its clk reset), because otherwise the peer
transmits only after hearing our answer or on its own timeout, which covers two turnarounds and its
longest burst. Header checks, queued verdicts and base steps of the burst heard all end before the
done pulse, so in the usual exchange no read of the build is refused. A read can be refused only
when a new burst arrives during the build, after a burst was cut off, on the peer's timeout or as
such a SETUP, and then each refused read adds a cycle, as in the ACK builder. No section is then due
within the budget, because the answer waits for the new burst.

We measure from the done pulse to valid, over seeds 1 to 8 of the unit's testbench in the
simulator (``make harq-rx-req SEED=n``), at 2 MiB and depth 16:

.. list-table::
   :header-rows: 1

   * - Largest section
     - Port free
     - Port shared as the receive check shares it
     - 30 % of reads refused at random
   * - 512 block entries, 1,024 runs in 32 chunks of 32 over a full window, 518 ranges listed
     - 205
     - 205
     - 234 to 254
   * - 512 block entries, 1,024 runs in 60 chunks of 17 and one of 4, 518 ranges listed
     - 177 to 178
     - 177
     - 212 to 236

The done pulse comes up to 143 cycles after ``bb_rx_last``, which leaves 241 cycles of the 384-cycle
ACK budget. The testbench fails a build of either largest section that takes longer, with the port
free and with the port shared as the receive check shares it (granted from the done pulse until the
section is taken, refused on every other cycle). The random refusals are not a legal stream and are
reported without a budget. Of the cycles, 21 are the seal's wait, 129 the bitmap words and 32
the extra cycles of the 32 chunks of 32 runs. Before the window, a chunk of 17 to 32 runs took a
second pass of its own, and the chunks of 17 took 223 to 231 cycles with the port free (with a seal
wait of 8 cycles after the done pulse, 10 fewer than now at depth 16).

The bound checker asserts that valid rises only after a done pulse or a link-down, that a done
pulse withdraws the section on offer, that the section on offer does not change, that a section
with entries is ``12 + 4 * (B + R)`` bytes with B and R within ``HARQ_KEEP`` and ``HARQ_HELD``,
that the section is at most ``REQ_LEN_MAX`` bytes, that ranges are cut only where ``B + R`` reaches
1030, that the planner reads and takes only while valid and inside the length,
that the empty section is offered after link-down, that a refused bitmap read is asked again for
the same word, that the order, build and chunk queues never overflow, and that the scan's window
holds a next chunk only behind a current one whose sent and remaining entries add up to its count.
It also asserts that no kept codeword is offered to a bank after its seal.

These limits are known and not handled:

- The pairing of done pulses with the order queue relies on ``rxc_hqr_ack_hdr_ok`` being high
  exactly for the bursts that queued an entry, and on a header alone never sharing a cycle with
  the next start (asserted). A burst whose header decoded but whose region never reached the decoder
  would break it.
- The seal's two waits are taken from the decoder's offer round (one lane a cycle) and rely on the
  last block's round starting no later than the done pulse. They are not taken from a measured
  bound, but the bound checker fails any offer that comes after the seal.
- A burst that starts while both banks wait for their build gets no bank, and its section has no
  block entries. It is built in a free bank if one is free by its done pulse, else sent empty.
- The span FIFO holds 16 spans. Holds that run more than 16 unmerged spans ahead of their blocks'
  offers overflow it, which the FIFO's checker reports.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits (2 MiB build)
     - Wrapper and macros
   * - Transmit and reorder data stores
     - 32,768 x 512 each, four banks
     - ``bnh_ram_banked`` and ``bnh_reorder_store`` on ``bnh_ram_sp``, 256 fakeram7_256x256 each
   * - Transmit link table
     - 8,192 x 13
     - ``bnh_ram_1r1w``, 4 entries a macro word, 16 macros
   * - Transmit descriptors
     - 8,192 x 61
     - ``bnh_ram_1r1w``, 64 macros
   * - Transmit seq table
     - 8,192 x 91
     - ``bnh_ram_1r1w``, 2 entries in 3 columns, 96 macros
   * - Transmit seq state
     - 128 x 256
     - ``bnh_ram_1r1w``, 4 macros
   * - Reorder links, two copies
     - 8,192 x 13 each
     - ``bnh_ram_1r1w``, 4 entries a macro word, 16 macros each
   * - Reorder slot map entries
     - 32,768 x 56
     - ``bnh_ram_1r1w``, 8 entries in 7 columns, 224 macros
   * - Reorder slot valid words, two copies
     - 512 x 64 each
     - ``bnh_ram_1r1w``, 4 macros each
   * - Reorder held-slot index
     - 32,768 x 12
     - ``bnh_ram_1r1w``, 4 entries a macro word, 64 macros
   * - Reorder held records
     - 1,028 x 288
     - ``bnh_ram_1r1w``, 45 macros
   * - Reorder free record indices
     - 2,048 x 11
     - ``bnh_ram_1r1w``, 4 entries a macro word, 4 macros
   * - Ingress class queue links
     - 8,192 x 54
     - ``bnh_ram_1r1w``, 8 entries in 7 columns, 56 macros
   * - Receive bitmap, peer bitmap
     - 256 x 64, 128 x 64
     - ``bnh_ram_1r1w``, 2 macros and 1 macro
   * - ACK sections, built and received
     - 18 x 512 each
     - ``bnh_ram_1r1w``, 8 macros each
   * - Receive check window
     - 32 x 576, two copies
     - ``bnh_ram_1r1w``, 9 macros each
   * - IRS codeword buffer
     - 256 x 512
     - ``bnh_ram_1r1w``, 16 macros
   * - Encoder prefetch FIFO
     - 128 x 512
     - ``bnh_ram_1r1w``, 8 macros
   * - HARQ redundancy store
     - 2,352 x 256 each, two banks
     - ``bnh_ram_sp``, 10 fakeram7_256x256 each
   * - HARQ block list
     - 64 x 409
     - ``bnh_ram_1r1w``, 7 macros
   * - HARQ range FIFO
     - 66 x 464
     - ``bnh_ram_1r1w``, 8 macros
   * - HARQ peer-held bitmap
     - 256 x 64
     - ``bnh_ram_1r1w``, 2 macros
   * - HARQ request sections, two banks
     - 97 x 512 each
     - ``bnh_ram_1r1w``, 8 macros each
   * - HARQ kept block lists, two banks
     - 512 x 28 each
     - ``bnh_ram_1r1w``, 2 entries a macro word, 2 macros each

Every 1R1W table sits on the 128 x 64 register file, the largest two-port macro of the kit. It has
a bit write mask, and by the kit's Liberty areas it is also the densest macro per bit: 29.8 bits a
unit of area, against 23.8 for every fakeram7 size and 17.9 for the smaller register files. A
narrow table therefore packs entries rather than moving to a banked single-port macro.

``bnh_ram_1r1w`` stores a power of two of entries, up to eight, in each macro word, choosing the
count that takes the fewest macros. A write repeats its data in every lane of the word and opens
only the addressed lane with the write mask, so no write needs a read first. A read returns the
whole word, and the lane is chosen after the macro by the low address bits, registered with the
read. Each table keeps one read and one write a cycle, and a read of an entry in the cycle that
writes it still returns the old value. The transmit descriptor leaves out its first block, which
is its address and is restored from the registered read address.

A table of up to 4,096 bits is built of flops. When its entry count is not a power of two, a read
past its end returns zero, as a read past the last macro row does, so that simulation and every
netlist agree there. At 256 KiB with three classes this applies to the reorder slot valid words (48
entries) and the HARQ range FIFO (10 entries). Neither forms such an address: the receive check
drops a fragment or SKIP whose class is not below ``NUM_CLASSES``, the lookups walk only those
classes, and the FIFO pointers wrap at its depth.

The full-size chip uses 512 fakeram7_256x256 and 568 fakeregfile_128x64 macros, against 848
register files with one entry a word (``make synth``, see ``tools/synth_summary.txt``).

FIFOs
-----

Flop queues are ``bnh_fifo``: any depth, occupancy count, synchronous clear, a push taken with
room or together with a pop, and a pop only when valid. Its bound checker asserts both handshakes,
the count bounds and a stable head. Four queues of the reorder unit are not plain FIFOs and stay
hand-written: the receive side's pending verdicts and the slot maps' write queue take two pushes a
cycle, delivery's completion queues clear a flag in every entry when a read finishes, and the
egress output queue keeps the beat on the port through a flush, as AXI requires. Two queues of the
burst intake pop two entries a cycle and stay hand-written as well: the payload beats, because a
region beat can take the last beat of one fragment and the first of the next, and the CRCs, because
two slots can end in one region beat. The two-entry output stage of the prefetch FIFO belongs to its
RAM read pipeline.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Budget
     - Limit
     - Design
   * - IRS decode latency, last input beat to last output beat, t = 16
     - 128 cycles
     - asserted by the decoder's own testbench (``make test TEST=irs_d16``)
   * - ACK section ready after ``bb_rx_last``
     - 384 cycles
     - header 4, decode up to 128, verdict and done about 11, build up to 163, plus one cycle for
       each bitmap read that meets a receive-side read
   * - Request section ready after ``bb_rx_last``, largest section at 2 MiB
     - 384 cycles
     - done up to 143, build up to 205 (``make harq-rx-req``), no held bitmap read refused from the
       done pulse until the section is taken
   * - Peer ACK expansion after the section's CRC check, RANGES body
     - 160 cycles
     - at most 149 (129 words, 17 beats, 3 to start)
   * - Retransmission queue complete after the ACK's CRC check
     - 160 cycles
     - full-window scan of 128 words
   * - Receive control path
     - one fragment per 4 cycles
     - 288-byte minimum slot
   * - Burst assembler output
     - 0.9 region beats per cycle (FEC off, 90 % duty)
     - one beat per cycle, 0.925 with back-to-back fragments of 257 to 260 bytes
   * - New-fragment decision
     - one per 4 cycles with 256-byte fragments
     - quantum of at least 256 bytes, pointer moves to the next allowed class in one cycle
   * - Clock at the slow corner
     - 2,604 ps
     - whole chip met with 203 ps to spare by the layout estimate (``make synth``, see
       ``tools/synth_summary.txt``)

Stores
------

Both stores use single-port macros behind ``bnh_ram_banked``, four banks selected by the low beat
address bits, so that a sequential read stream and a sequential write stream collide at most once
and then run side by side. The transmit store gives reads priority and backpressures ingress. The
reorder store gives receive writes priority and stalls egress, and a patch write of a held payload
takes a bank that neither the receive write nor the read uses.
