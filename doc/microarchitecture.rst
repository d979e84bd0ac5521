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
(bnh_rxchk), ``ror`` (bnh_reorder), ``ack`` (bnh_ack), ``la`` (bnh_la) and ``csr`` (bnh_csr).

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
       ``buf_ing_free_valid`` is high. Ownership of the block passes to bnh_ingress.
   * - ``ing_buf_wr_*``
     - Beat writes into owned blocks, valid/ready. Reads of the store take priority, so
       ``buf_ing_wr_ready`` falls on a bank conflict.
   * - ``ing_buf_link_*``
     - Writes the link ``from -> to`` of a chain, valid/ready.
   * - ``ing_buf_desc_*``
     - A finished fragment: descriptor written at its handle (``frag_desc_t``), valid/ready. Every
       data beat and link of the fragment is written before its descriptor.
   * - ``ing_buf_drop_*``
     - An unsent fragment expired at the head of its queue. bnh_txbuf frees its chain. valid/ready.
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
     - The planner allows class c now (credit for the head fragment, window, burst_max).
   * - ``ing_bst_new_*``, ``bst_ing_new_take``
     - The scheduler's pick among allowed classes (class 0 strict, DRR among the rest), valid/ready
       with take as ready. ``ing_bst_new.brk`` is set on the first fragment of each class after
       link-up and after an unsent fragment of the class expired. After the take the fragment leaves
       bnh_ingress.
   * - ``bst_ing_flush``
     - Pulse when a burst is being planned. Open fragments with data are closed short, as on the
       idle timeout.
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
     - Pulse at the start of planning each burst. A descriptor taken once is not offered again in
       the same burst.
   * - ``bst_buf_fetch_*``, ``buf_bst_data_*``
     - The planner asks for a fragment's payload by handle and length. bnh_txbuf follows the chain
       and returns ``ceil(len/64)`` beats in order, with ``buf_bst_data_last`` on the last. Payload
       byte 0 is byte 0 of the first beat. Fetches are served in order.
   * - ``buf_bst_oldest_seq``, ``bst_buf_next_seq``
     - The oldest unresolved seq and the next seq to assign. The planner keeps
       ``next_seq - oldest < WINDOW``.

bnh_burst and bnh_irs_enc
~~~~~~~~~~~~~~~~~~~~~~~~~

A burst enters the encoder as the burst header beat (``bst_enc_first``, with ``bst_enc_mode``)
followed by the coded region as a dense byte stream of full beats, ``bst_enc_last`` on the last.
The encoder passes the header beat unchanged, fills the data slots of each IRS block, adds pad and
parity, completes the last block with zero fill and drives the baseband port. ``enc_bst_tx_end`` is
the handshake of ``bb_tx_last``. The planner's prefetch FIFO is large enough that the encoder input
never runs dry between the header beat and the last region beat.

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
``hrx_dec_last`` with ``hrx_dec_trunc``.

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
   * - ``ack_rxc_bm_*``
     - Read port of the receive bitmap, 64 bits a word; word w holds the seqs whose
       ``(seq mod WINDOW) / 64`` is w, bit ``seq mod 64``.
   * - ``rxc_ack_base``, ``rxc_ack_end``, ``rxc_ack_done``
     - base, end and a pulse once every verdict of the burst just heard is final, for every burst
       heard. bnh_ack then builds the ACK section for our next burst.
   * - ``ack_bst_sec_*``, ``bst_ack_sec_*``
     - The built section: length in bytes, read by beat, and a pulse when the planner has copied it.
   * - ``ack_bst_peer_*``
     - The peer's section just parsed: done pulse, CRC result, freed counts and capacities.
   * - ``ack_buf_peer_*``, ``buf_ack_pbm_*``
     - The peer's ACK, accepted and expanded. The peer bitmap word layout matches the receive
       bitmap. Bits of seqs in ``[base, end)`` are valid.

Stores and RAMs
---------------

Both stores use single-port macros behind ``bnh_ram_banked``, four banks selected by the low beat
address bits, so that a sequential read stream and a sequential write stream collide at most once
and then run side by side. The transmit store gives reads priority and backpressures ingress. The
reorder store gives writes priority and stalls egress.
