// Bound checker for bnh_txbuf: handshakes, free list, window and release rules.
module bnh_txbuf_chk
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES = 2 * 1024 * 1024,
    localparam int unsigned BLOCKS    = BUF_BYTES / BLOCK_BYTES,
    localparam int unsigned WINDOW    = BLOCKS,
    localparam int unsigned BLK_AW    = $clog2(BLOCKS),
    localparam int unsigned SLOT_W    = $clog2(WINDOW)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_US_W-1:0] now_us,
    input logic [TIME_US_W-1:0] lifetime_us,

    // Ports
    input logic                    buf_ing_free_valid,
    input logic       [ BLK_W-1:0] buf_ing_free_blk,
    input logic                    ing_buf_free_pop,
    input logic                    ing_buf_link_valid,
    input logic                    buf_ing_link_ready,
    input logic       [ BLK_W-1:0] ing_buf_link_from,
    input logic       [ BLK_W-1:0] ing_buf_link_to,
    input logic                    ing_buf_desc_valid,
    input frag_desc_t              ing_buf_desc,
    input logic       [ BLK_W-1:0] ing_buf_drop_handle,
    input logic                    bst_buf_bind_valid,
    input bind_t                   bst_buf_bind,
    input logic                    buf_bst_rtx_valid,
    input rtx_frag_t               buf_bst_rtx,
    input logic                    bst_buf_rtx_take,
    input logic                    bst_buf_burst_start,
    input logic                    bst_buf_fetch_valid,
    input logic                    buf_bst_fetch_ready,
    input logic                    buf_bst_data_valid,
    input logic       [BEAT_W-1:0] buf_bst_data,
    input logic                    buf_bst_data_last,
    input logic                    bst_buf_data_ready,
    input logic       [ SEQ_W-1:0] buf_bst_oldest_seq,
    input logic                    bst_buf_linkdown,
    input peer_ack_t               ack_buf_peer,
    input logic                    buf_ack_pbm_rd_en,
    input logic       [       6:0] buf_ack_pbm_rd_addr,
    input logic       [      63:0] ack_buf_pbm_rd_data,
    input logic                    hqt_buf_list_ready,
    input logic       [      63:0] hqt_buf_held_rd_data,

    // Internals
    input logic                   store_rd_valid,
    input logic                   store_rd_ready,
    input logic                   splice_valid,
    input logic                   splice_go,
    input logic                   fetch_link_rd_en,
    input logic [     BLK_AW-1:0] splice_first,
    input logic [     BLK_AW-1:0] splice_last,
    input logic [FRAG_BLKS_W-1:0] splice_nblk,
    input logic [       BLK_AW:0] free_blocks,
    input logic                   scan_start,
    input logic                   scan_shown,        // candidates withdrawn for the scan
    input logic                   scan_busy,
    input logic                   drain,
    input logic                   walk_pick,
    input logic [     SLOT_W-1:0] walk_pick_slot,
    input logic                   expire_set,
    input logic [      SEQ_W-1:0] expire_seq,
    input logic                   drop_go,
    input logic                   bind_push,
    input logic                   bind_pop,
    input logic [            4:0] bind_count,
    input logic [            2:0] state_op,
    input logic [          319:0] state_word,
    input logic [           63:0] state_onehot
);

  localparam logic [2:0] OP_BIND = 3'd2;

  logic in_reset;

  assign in_reset = !rst_n;

  logic bind_overflow;
  logic bind_slot_dirty;

  assign bind_overflow = bind_push && !bind_pop && (bind_count == 5'd16);
  assign bind_slot_dirty = (state_op == OP_BIND) &&
      (|((state_word[63:0] | state_word[127:64] | state_word[191:128] | state_word[255:192] |
          state_word[319:256]) & state_onehot));

  // HANDSHAKES
  assert_data_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_bst_data_valid && !bst_buf_data_ready |=>
      buf_bst_data_valid && $stable(
      buf_bst_data
  ) && $stable(
      buf_bst_data_last
  ));

  assert_free_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_ing_free_valid && !ing_buf_free_pop |=> buf_ing_free_valid && $stable(
      buf_ing_free_blk
  ));

  assert_pop_valid :
  assert property (@(posedge clk) disable iff (in_reset) ing_buf_free_pop |-> buf_ing_free_valid);

  // A candidate is withdrawn only at a burst start, the shown start of a scan or link-down
  assert_rtx_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_bst_rtx_valid && !bst_buf_rtx_take && !bst_buf_burst_start && !scan_shown &&
      !bst_buf_linkdown |=> buf_bst_rtx_valid && $stable(
      buf_bst_rtx
  ));

  assert_take_valid :
  assert property (@(posedge clk) disable iff (in_reset) bst_buf_rtx_take |-> buf_bst_rtx_valid);

  assert_store_read :
  assert property (@(posedge clk) disable iff (in_reset) store_rd_valid |-> store_rd_ready);

  assert_bind_queue :
  assert property (@(posedge clk) disable iff (in_reset) !bind_overflow);

  assert_fetch_in_link :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_buf_fetch_valid && !buf_bst_fetch_ready |=> bst_buf_fetch_valid);

  // WINDOW
  assert_window :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_buf_bind_valid |-> ((bst_buf_bind.seq - buf_bst_oldest_seq) < SEQ_W'(WINDOW)));

  // A bound slot must be clean: its previous seq resolved and its chain read
  assert_slot_clean :
  assert property (@(posedge clk) disable iff (in_reset) !bind_slot_dirty);

  assert_oldest_forward :
  assert property (@(posedge clk) disable iff (in_reset) !drain && !$past(
      drain
  ) && !$past(
      bst_buf_linkdown
  ) |-> !seq_lt(
      buf_bst_oldest_seq, $past(buf_bst_oldest_seq)
  ));

  // SHADOW BLOCK OWNERSHIP
  // Blocks held outside the free list, followed through the chain links
  logic [BLOCKS-1:0] owned;
  logic [BLK_AW-1:0] shadow_link[BLOCKS];
  logic [BLK_CNT_W-1:0] outstanding;
  logic [31:0] pop_total;  // blocks handed out since reset
  logic [31:0] freed_at[BLOCKS];  // pop_total when the block went back
  logic pop_ok;
  logic splice_ok;

  // Strict compares, so an unknown shadow entry fails instead of passing
  assign pop_ok = (owned[BLK_AW'(buf_ing_free_blk)] === 1'b0);

  always_comb begin
    logic [BLK_AW-1:0] blk;
    splice_ok = 1'b1;
    blk = splice_first;
    for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
      if (i < int'(splice_nblk)) begin
        if (owned[blk] !== 1'b1) begin
          splice_ok = 1'b0;
        end
        if ((i == int'(splice_nblk) - 1) && (blk !== splice_last)) begin
          splice_ok = 1'b0;
        end
        blk = shadow_link[blk];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned       <= '0;
      outstanding <= '0;
      pop_total   <= '0;
      for (int b = 0; b < BLOCKS; b++) begin
        freed_at[b] <= '0;
      end
    end else begin
      logic [BLK_AW-1:0] blk;
      if (ing_buf_free_pop) begin
        owned[BLK_AW'(buf_ing_free_blk)] <= 1'b1;
        pop_total <= pop_total + 32'd1;
      end
      if (splice_go) begin
        blk = splice_first;
        for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
          if (i < int'(splice_nblk)) begin
            owned[blk]    <= 1'b0;
            freed_at[blk] <= pop_total + 32'(ing_buf_free_pop);
            blk = shadow_link[blk];
          end
        end
      end
      outstanding <= outstanding + BLK_CNT_W'(ing_buf_free_pop) -
                     (splice_go ? BLK_CNT_W'(splice_nblk) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (ing_buf_link_valid && buf_ing_link_ready) begin
      shadow_link[BLK_AW'(ing_buf_link_from)] <= BLK_AW'(ing_buf_link_to);
    end
  end

  assert_no_double_alloc :
  assert property (@(posedge clk) disable iff (in_reset) ing_buf_free_pop |-> pop_ok);

  assert_no_double_free :
  assert property (@(posedge clk) disable iff (in_reset) splice_go |-> splice_ok);

  // The free list is first in, first out, so a freed block is handed out
  // again before BLOCKS other blocks are
  assert_free_order :
  assert property (@(posedge clk) disable iff (in_reset) ing_buf_free_pop |->
      (pop_total - freed_at[BLK_AW'(buf_ing_free_blk)]) < 32'(BLOCKS));

  // Quiet cycles with a block counted free but none at the head
  logic [2:0] free_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_quiet <= '0;
    end else if (buf_ing_free_valid || (free_blocks == '0)) begin
      free_quiet <= '0;
    end else if (!fetch_link_rd_en && !splice_valid && (free_quiet != '1)) begin
      free_quiet <= free_quiet + 3'd1;
    end
  end

  assert_free_head_progress :
  assert property (@(posedge clk) disable iff (in_reset) free_quiet <= 3'd3);

  assert_free_count :
  assert property (@(posedge clk) disable iff (in_reset)
      BLK_CNT_W'(free_blocks) + outstanding == BLK_CNT_W'(BLOCKS));

  // SHADOW FRAGMENT STATE
  // A chain goes back only when the peer's ACK covered its seq, it expired,
  // ingress dropped it unsent, or the link went down.
  logic                 unsent      [BLOCKS];
  logic [TIME_US_W-1:0] created     [BLOCKS];
  logic                 slot_live   [WINDOW];
  logic                 slot_covered[WINDOW];
  logic                 slot_dropped[WINDOW];
  logic [    SEQ_W-1:0] slot_seq    [WINDOW];
  logic [   BLK_AW-1:0] slot_handle [WINDOW];
  logic [    SEQ_W-1:0] ack_base;
  logic [    SEQ_W-1:0] ack_end;
  logic                 pbm_ret;
  logic [          6:0] pbm_word;
  logic                 expire_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent       <= '{default: 1'b0};
      slot_live    <= '{default: 1'b0};
      slot_covered <= '{default: 1'b0};
      slot_dropped <= '{default: 1'b0};
      ack_base     <= '0;
      ack_end      <= '0;
      pbm_ret      <= 1'b0;
    end else begin
      pbm_ret <= buf_ack_pbm_rd_en;
      if (ing_buf_desc_valid) begin
        unsent[BLK_AW'(ing_buf_desc.first_blk)] <= 1'b1;
      end
      if (drop_go) begin
        unsent[BLK_AW'(ing_buf_drop_handle)] <= 1'b0;
      end
      if (bst_buf_bind_valid) begin
        unsent[BLK_AW'(bst_buf_bind.handle)]    <= 1'b0;
        slot_live[SLOT_W'(bst_buf_bind.seq)]    <= 1'b1;
        slot_covered[SLOT_W'(bst_buf_bind.seq)] <= 1'b0;
        slot_dropped[SLOT_W'(bst_buf_bind.seq)] <= 1'b0;
      end
      if (scan_start) begin
        ack_base <= ack_buf_peer.base;
        ack_end  <= ack_buf_peer.end_seq;
        for (int s = 0; s < WINDOW; s++) begin
          if (slot_live[s] && seq_lt(slot_seq[s], ack_buf_peer.base)) begin
            slot_covered[s] <= 1'b1;
          end
        end
      end
      if (pbm_ret) begin
        for (int b = 0; b < 64; b++) begin
          logic [SLOT_W-1:0] slot;
          slot = SLOT_W'({pbm_word, 6'(b)});
          if (slot_live[slot] && ack_buf_pbm_rd_data[b] && !seq_lt(
                  slot_seq[slot], ack_base
              ) && seq_lt(
                  slot_seq[slot], ack_end
              )) begin
            slot_covered[slot] <= 1'b1;
          end
        end
      end
      if (bst_buf_linkdown) begin
        for (int s = 0; s < WINDOW; s++) begin
          slot_dropped[s] <= slot_live[s];
        end
      end
      if (walk_pick) begin
        slot_live[walk_pick_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ing_buf_desc_valid) begin
      created[BLK_AW'(ing_buf_desc.first_blk)] <= ing_buf_desc.created_us;
    end
    if (bst_buf_bind_valid) begin
      slot_seq[SLOT_W'(bst_buf_bind.seq)]    <= bst_buf_bind.seq;
      slot_handle[SLOT_W'(bst_buf_bind.seq)] <= BLK_AW'(bst_buf_bind.handle);
    end
    if (buf_ack_pbm_rd_en) begin
      pbm_word <= buf_ack_pbm_rd_addr;
    end
  end

  assign expire_ok = (slot_live[SLOT_W'(expire_seq)] === 1'b1) &&
                     ((now_us - created[slot_handle[SLOT_W'(expire_seq)]]) > lifetime_us);

  assert_release_covered :
  assert property (@(posedge clk) disable iff (in_reset)
      walk_pick |-> (slot_live[walk_pick_slot] === 1'b1) &&
      ((slot_covered[walk_pick_slot] === 1'b1) || (slot_dropped[walk_pick_slot] === 1'b1)));

  assert_expire_aged :
  assert property (@(posedge clk) disable iff (in_reset) expire_set |-> expire_ok);

  assert_drop_unsent :
  assert property (@(posedge clk) disable iff (in_reset)
      drop_go |-> (unsent[BLK_AW'(ing_buf_drop_handle)] === 1'b1));

  // ONE TAKE PER BURST
  // Every seq goes at most once into a burst, new or resent
  logic burst_taken[WINDOW];
  logic take_again;

  assign take_again = (bst_buf_rtx_take && (burst_taken[SLOT_W'(buf_bst_rtx.seq)] !== 1'b0)) ||
      (bst_buf_bind_valid && (burst_taken[SLOT_W'(bst_buf_bind.seq)] !== 1'b0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_taken <= '{default: 1'b0};
    end else if (bst_buf_burst_start || bst_buf_linkdown) begin
      burst_taken <= '{default: 1'b0};
    end else begin
      if (bst_buf_rtx_take) begin
        burst_taken[SLOT_W'(buf_bst_rtx.seq)] <= 1'b1;
      end
      if (bst_buf_bind_valid) begin
        burst_taken[SLOT_W'(bst_buf_bind.seq)] <= 1'b1;
      end
    end
  end

  assert_take_once :
  assert property (@(posedge clk) disable iff (in_reset) !take_again);

  // PEER-HELD LIST
  // A seq that the last scan of its word found listed and not acknowledged is
  // not resent, unless a scan had queued it before the list named it. It may
  // still go as a SKIP. That it is not freed follows from the release and
  // expiry rules above, which hold for every seq.
  // Unpacked: as packed 8,192-bit vectors read at a variable index, these made a 2 MiB run
  // in the simulator about four times slower
  logic slot_listed      [WINDOW];
  logic slot_resend      [WINDOW];  // queued for a resend by a scan, not yet taken
  logic slot_scanned     [WINDOW];  // live when the scan started
  logic held_listed_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_listed  <= '{default: 1'b0};
      slot_resend  <= '{default: 1'b0};
      slot_scanned <= '{default: 1'b0};
    end else if (bst_buf_linkdown) begin
      slot_listed  <= '{default: 1'b0};
      slot_resend  <= '{default: 1'b0};
      slot_scanned <= '{default: 1'b0};
    end else begin
      if (scan_start) begin
        for (int s = 0; s < WINDOW; s++) begin
          slot_scanned[s] <= slot_live[s];
        end
      end
      if (pbm_ret) begin
        for (int b = 0; b < 64; b++) begin
          logic [SLOT_W-1:0] slot;
          logic              acked;
          slot = SLOT_W'({pbm_word, 6'(b)});
          acked = slot_covered[slot] || (ack_buf_pbm_rd_data[b] && !seq_lt(slot_seq[slot], ack_base)
                                         && seq_lt(slot_seq[slot], ack_end));
          if (slot_live[slot] && slot_scanned[slot] && !acked) begin
            slot_listed[slot] <= hqt_buf_held_rd_data[b];
            if (!hqt_buf_held_rd_data[b]) begin
              slot_resend[slot] <= 1'b1;
            end
          end else begin
            slot_listed[slot] <= 1'b0;
          end
        end
      end
      if (bst_buf_rtx_take) begin
        slot_resend[SLOT_W'(buf_bst_rtx.seq)] <= 1'b0;
      end
      if (bst_buf_bind_valid) begin
        slot_listed[SLOT_W'(bst_buf_bind.seq)]  <= 1'b0;
        slot_resend[SLOT_W'(bst_buf_bind.seq)]  <= 1'b0;
        slot_scanned[SLOT_W'(bst_buf_bind.seq)] <= 1'b0;
      end
    end
  end

  assign held_listed_take = bst_buf_rtx_take && !buf_bst_rtx.expired &&
      (slot_listed[SLOT_W'(buf_bst_rtx.seq)] === 1'b1) &&
      (slot_resend[SLOT_W'(buf_bst_rtx.seq)] !== 1'b1);

  assert_held_not_resent :
  assert property (@(posedge clk) disable iff (in_reset) !held_listed_take);

  // The scan waits for the list of its own burst
  assert_scan_list_ready :
  assert property (@(posedge clk) disable iff (in_reset) scan_start |-> hqt_buf_list_ready);

  // The scan reads the list word by word as it goes, so the list must not
  // change under it. A new or emptied list comes in as the list turns ready.
  assert_list_steady_in_scan :
  assert property (@(posedge clk) disable iff (in_reset)
      scan_busy && !scan_start && !bst_buf_linkdown |-> !(hqt_buf_list_ready && !$past(
      hqt_buf_list_ready
  )));

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_chk;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_chk = ^{
    ing_buf_link_from, ing_buf_link_to, ing_buf_desc, ing_buf_drop_handle, bst_buf_bind, expire_seq
  };

  // COVERAGE
  cover_scan_restart :
  cover property (@(posedge clk) disable iff (in_reset) scan_start && $past(scan_start, 2));

  cover_expiry :
  cover property (@(posedge clk) disable iff (in_reset) expire_set);

  cover_scan_waits_list :
  cover property (@(posedge clk) disable iff (in_reset) scan_start && $past(!hqt_buf_list_ready));

  cover_held_skip :
  cover property (@(posedge clk) disable iff (in_reset)
      bst_buf_rtx_take && buf_bst_rtx.expired && slot_listed[SLOT_W'(buf_bst_rtx.seq)]);

  cover_back_to_back :
  cover property (@(posedge clk) disable iff (in_reset)
      buf_bst_data_valid && buf_bst_data_last && bst_buf_data_ready ##1 buf_bst_data_valid);

endmodule

`ifndef SYNTHESIS
bind bnh_txbuf bnh_txbuf_chk #(
    .BUF_BYTES(BUF_BYTES)
) u_txbuf_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .now_us              (now_us),
    .lifetime_us         (cfg.lifetime_us),
    .buf_ing_free_valid  (buf_ing_free_valid),
    .buf_ing_free_blk    (buf_ing_free_blk),
    .ing_buf_free_pop    (ing_buf_free_pop),
    .ing_buf_link_valid  (ing_buf_link_valid),
    .buf_ing_link_ready  (buf_ing_link_ready),
    .ing_buf_link_from   (ing_buf_link_from),
    .ing_buf_link_to     (ing_buf_link_to),
    .ing_buf_desc_valid  (ing_buf_desc_valid),
    .ing_buf_desc        (ing_buf_desc),
    .ing_buf_drop_handle (ing_buf_drop_handle),
    .bst_buf_bind_valid  (bst_buf_bind_valid),
    .bst_buf_bind        (bst_buf_bind),
    .buf_bst_rtx_valid   (buf_bst_rtx_valid),
    .buf_bst_rtx         (buf_bst_rtx),
    .bst_buf_rtx_take    (bst_buf_rtx_take),
    .bst_buf_burst_start (bst_buf_burst_start),
    .bst_buf_fetch_valid (bst_buf_fetch_valid),
    .buf_bst_fetch_ready (buf_bst_fetch_ready),
    .buf_bst_data_valid  (buf_bst_data_valid),
    .buf_bst_data        (buf_bst_data),
    .buf_bst_data_last   (buf_bst_data_last),
    .bst_buf_data_ready  (bst_buf_data_ready),
    .buf_bst_oldest_seq  (buf_bst_oldest_seq),
    .bst_buf_linkdown    (bst_buf_linkdown),
    .ack_buf_peer        (ack_buf_peer),
    .buf_ack_pbm_rd_en   (buf_ack_pbm_rd_en),
    .buf_ack_pbm_rd_addr (buf_ack_pbm_rd_addr),
    .ack_buf_pbm_rd_data (ack_buf_pbm_rd_data),
    .hqt_buf_list_ready  (hqt_buf_list_ready),
    .hqt_buf_held_rd_data(hqt_buf_held_rd_data),
    .store_rd_valid      (store_rd_valid),
    .store_rd_ready      (store_rd_ready),
    .splice_valid        (splice_valid),
    .splice_go           (splice_go),
    .fetch_link_rd_en    (fetch_link_rd_en),
    .splice_first        (splice_first),
    .splice_last         (splice_last),
    .splice_nblk         (splice_nblk),
    .free_blocks         (free_blocks),
    .scan_start          (scan_start),
    .scan_shown          (buf_bst_scan_start),
    .scan_busy           (scan_busy),
    .drain               (drain),
    .walk_pick           (u_walk.pick),
    .walk_pick_slot      (u_walk.table_rd_slot),
    .expire_set          (u_rtx.expire_set),
    .expire_seq          (u_rtx.c2.seq),
    .drop_go             (drop_go),
    .bind_push           (bst_buf_bind_valid),
    .bind_pop            (u_state.bind_pop),
    .bind_count          (u_state.bind_count),
    .state_op            (u_state.op_e1),
    .state_word          (u_state.cur_e1),
    .state_onehot        (u_state.onehot_e1)
);
`endif
