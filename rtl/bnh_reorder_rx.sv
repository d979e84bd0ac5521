// Reorder store receive side: block allocation, beat writes, verdicts and skips.
module bnh_reorder_rx
  import bnh_pkg::*;
#(
    parameter int unsigned BLOCKS = 8192,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned SLOT_W = 64,
    parameter int unsigned HOLD_W = 64,
    localparam int unsigned BI_W = $clog2(BLOCKS),
    localparam int unsigned SADDR_W = BI_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic link_up,

    // From bnh_rxchk
    input logic                  rxc_ror_frag_valid,
    input rx_frag_t              rxc_ror_frag,
    input logic                  rxc_ror_data_valid,
    input logic     [BEAT_W-1:0] rxc_ror_data,
    input logic                  rxc_ror_data_last,
    input logic                  rxc_ror_verdict_valid,
    input logic                  rxc_ror_verdict_ok,
    input logic                  rxc_ror_verdict_hold,
    input logic                  rxc_ror_skip_valid,
    input rx_skip_t              rxc_ror_skip,

    // Store writes
    output logic               rx_st_wr_valid,
    output logic [SADDR_W-1:0] rx_st_wr_addr,
    output logic [ BEAT_W-1:0] rx_st_wr_data,

    // Allocator
    input  logic                   alc_rx_valid,
    input  logic [       BI_W-1:0] alc_rx_blk,
    output logic                   rx_alc_pop,
    output logic                   rx_alc_link_valid,
    output logic [       BI_W-1:0] rx_alc_link_from,
    output logic [       BI_W-1:0] rx_alc_link_to,
    output logic                   rx_alc_free_valid,
    output logic [    CLASS_W-1:0] rx_alc_free_cls,
    output logic [       BI_W-1:0] rx_alc_free_first,
    output logic [       BI_W-1:0] rx_alc_free_last,
    output logic [FRAG_BLKS_W-1:0] rx_alc_free_nblk,
    output logic [FRAG_BLKS_W-1:0] rx_alc_free_rel,

    // Slot writes: port 0 verdicts, port 1 skips
    output logic [1:0]              rx_sl_wr_valid,
    output logic [1:0][CLASS_W-1:0] rx_sl_wr_cls,
    output logic [1:0][  SEQ_W-1:0] rx_sl_wr_seq,
    output logic [1:0][ SLOT_W-1:0] rx_sl_wr_slot,

    // Held fragments
    output logic              rx_hq_hold_valid,
    output logic [HOLD_W-1:0] rx_hq_hold,

    // Class accounting events
    output logic                   rx_all_rsv_valid,
    output logic [    CLASS_W-1:0] rx_all_rsv_cls,
    output logic [FRAG_BLKS_W-1:0] rx_all_rsv_blks,
    output logic                   rx_all_held_valid,
    output logic                   rx_all_lost_valid,
    output logic [    CLASS_W-1:0] rx_all_cls,

    output logic rx_chk_pend_ovf,
    output logic rx_chk_verdict_orphan,
    output logic rx_chk_alloc_fail
);

  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH);
  localparam int unsigned BEAT_IDX_W = LEN_W - 6;
  localparam int unsigned BL_DEPTH = 8;
  localparam int unsigned BL_W = $clog2(BL_DEPTH);
  localparam int unsigned BN_W = $clog2(FRAG_BLKS_MAX);

  // Slot entry, same layout as in delivery
  typedef struct packed {
    logic             skip;
    logic [BI_W-1:0]  first;
    logic [BI_W-1:0]  last;
    logic [LEN_W-1:0] len_m1;
    logic             ffo_valid;
    logic [LEN_W-1:0] ffo;
    logic             brk;
  } slot_t;

  // Fragment written or waiting for its verdict
  typedef struct packed {
    logic                   dead;   // arrived with the link down, nothing stored
    logic                   bad;    // out of blocks or cut short
    rx_frag_t               frag;
    logic [BI_W-1:0]        first;
    logic [BI_W-1:0]        last;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic [FRAG_BLKS_W-1:0] rsv;
    logic [BL_W-1:0]        bl;     // block list entry
  } pend_t;

  // Held fragment, same layout as in the HARQ part
  typedef struct packed {
    logic [CLASS_W-1:0]                 cls;
    logic [SEQ_W-1:0]                   class_seq;
    logic [BI_W-1:0]                    first;
    logic [BI_W-1:0]                    last;
    logic [FRAG_BLKS_W-1:0]             nblk;
    logic [FRAG_BLKS_W-1:0]             rsv;
    logic [LEN_W-1:0]                   len_m1;
    logic                               ffo_valid;
    logic [LEN_W-1:0]                   ffo;
    logic                               brk;
    logic [FRAG_BLKS_MAX-1:0][BI_W-1:0] blks;
  } hold_t;

  // BLOCK LISTS
  logic [BL_DEPTH-1:0][FRAG_BLKS_MAX-1:0][BI_W-1:0] bl_blks;
  logic [BL_W-1:0] bl_wr;

  // CURRENT FRAGMENT
  logic cur_act;
  pend_t cur;
  logic [BEAT_IDX_W-1:0] cur_beat;
  pend_t new_frag;
  logic cls_ok;

  // FRAGMENT OF THIS CYCLE'S BEAT
  logic bf_act;
  pend_t bf;
  logic [BEAT_IDX_W-1:0] bf_beat;
  pend_t bf_upd;
  logic beat_take;
  logic beat_new_blk;
  logic beat_got_blk;
  logic end_last;

  // PENDING VERDICTS
  pend_t [PEND_DEPTH-1:0] pend;
  logic [PEND_W-1:0] pend_wr_ptr;
  logic [PEND_W-1:0] pend_rd_ptr;
  logic [PEND_W:0] pend_cnt;
  logic [1:0] pend_push;
  pend_t [1:0] pend_push_data;
  logic [PEND_W:0] pend_push_cnt;
  logic pend_pop;
  logic vd_from_cur;
  logic kill_cur;
  logic stale;  // flushed, verdicts of lost fragments may follow
  pend_t vd;
  logic vd_valid;

  assign cls_ok = (32'(rxc_ror_frag.cls) < NUM_CLASSES);

  always_comb begin
    new_frag      = '0;
    new_frag.dead = flush || !link_up || !cls_ok;
    new_frag.frag = rxc_ror_frag;
    new_frag.rsv  = len_blocks(rxc_ror_frag.len_m1);
    new_frag.bl   = bl_wr;
  end

  // BLOCK LISTS
  // Every fragment in flight records its blocks in order, so that a held
  // fragment hands its whole list over at its verdict.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bl_wr <= '0;
    end else if (flush) begin
      bl_wr <= '0;
    end else if (rxc_ror_frag_valid) begin
      bl_wr <= bl_wr + BL_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rx_alc_pop) begin
      bl_blks[bf.bl][BN_W'(bf.nblk)] <= alc_rx_blk;
    end
  end

  // BEAT WRITES
  // A beat in the cycle of a header belongs to the new fragment, because
  // the first beat comes with its header event.
  assign bf_act = rxc_ror_frag_valid || cur_act;
  assign bf = rxc_ror_frag_valid ? new_frag : cur;
  assign bf_beat = rxc_ror_frag_valid ? '0 : cur_beat;

  assign beat_take = rxc_ror_data_valid && bf_act;
  assign beat_new_blk = (bf_beat[1:0] == 2'd0);
  assign beat_got_blk = beat_new_blk && !bf.dead && !bf.bad && alc_rx_valid;

  assign rx_alc_pop = beat_take && beat_got_blk && !flush;
  assign rx_alc_link_valid = rx_alc_pop && (bf_beat != '0);
  assign rx_alc_link_from = bf.last;
  assign rx_alc_link_to = alc_rx_blk;

  assign rx_st_wr_valid = beat_take && !bf.dead && !flush &&
      (beat_got_blk || (!beat_new_blk && !bf.bad));
  assign rx_st_wr_addr = {(beat_new_blk ? alc_rx_blk : bf.last), bf_beat[1:0]};
  assign rx_st_wr_data = rxc_ror_data;

  always_comb begin
    bf_upd = bf;
    if (beat_take && !bf.dead && !bf.bad && beat_new_blk) begin
      if (alc_rx_valid) begin
        bf_upd.last = alc_rx_blk;
        bf_upd.nblk = bf.nblk + FRAG_BLKS_W'(1);
        if (bf_beat == '0) begin
          bf_upd.first = alc_rx_blk;
        end
      end else begin
        bf_upd.bad = 1'b1;
      end
    end
    if (flush) begin
      bf_upd.dead = 1'b1;
    end
  end

  assign rx_chk_alloc_fail = beat_take && beat_new_blk && !bf.dead && !bf.bad && !alc_rx_valid;

  // FRAGMENT ENDS
  // A fragment ends at its last beat. One cut short ends at its verdict or
  // at the next header, and is then dropped. A verdict with nothing pending
  // belongs to the fragment still being written.
  assign end_last = beat_take && rxc_ror_data_last;
  assign vd_from_cur = rxc_ror_verdict_valid && (pend_cnt == '0) && cur_act;
  assign kill_cur = rxc_ror_frag_valid && cur_act && !vd_from_cur;

  always_comb begin
    pend_push[0]          = kill_cur;
    pend_push_data[0]     = cur;
    pend_push_data[0].bad = 1'b1;
    pend_push[1]          = end_last && !(vd_from_cur && !rxc_ror_frag_valid);
    pend_push_data[1]     = bf_upd;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_act  <= 1'b0;
      cur_beat <= '0;
      stale    <= 1'b0;
    end else if (flush) begin
      cur_act <= 1'b0;
      stale   <= 1'b1;
    end else begin
      if (rxc_ror_frag_valid) begin
        stale <= 1'b0;
      end
      if (rxc_ror_frag_valid) begin
        cur_act <= !end_last;
      end else if (end_last || vd_from_cur) begin
        cur_act <= 1'b0;
      end
      cur_beat <= bf_beat + BEAT_IDX_W'(beat_take);
    end
  end

  always_ff @(posedge clk) begin
    cur <= bf_upd;
  end

  // PENDING VERDICTS
  // A flush forgets every fragment in flight, and verdicts that still arrive
  // for them before the next header are ignored.
  assign pend_pop = rxc_ror_verdict_valid && (pend_cnt != '0);
  assign vd_valid = pend_pop || vd_from_cur;
  assign pend_push_cnt = (PEND_W + 1)'(pend_push[0]) + (PEND_W + 1)'(pend_push[1]);

  always_comb begin
    if (pend_cnt != '0) begin
      vd = pend[pend_rd_ptr];
    end else if (rxc_ror_frag_valid) begin
      vd = cur;
      vd.bad = 1'b1;
    end else begin
      vd = bf_upd;
      vd.bad = bf_upd.bad || !end_last;
    end
    if (flush) begin
      vd.dead = 1'b1;
    end
  end

  assign rx_chk_verdict_orphan = rxc_ror_verdict_valid && !vd_valid && !stale;
  assign rx_chk_pend_ovf = ((PEND_W + 2)'(pend_cnt) + (PEND_W + 2)'(pend_push_cnt) -
      (PEND_W + 2)'(pend_pop)) > (PEND_W + 2)'(PEND_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr_ptr <= '0;
      pend_rd_ptr <= '0;
      pend_cnt    <= '0;
    end else if (flush) begin
      pend_wr_ptr <= '0;
      pend_rd_ptr <= '0;
      pend_cnt    <= '0;
    end else begin
      pend_wr_ptr <= pend_wr_ptr + PEND_W'(pend_push_cnt);
      if (pend_pop) begin
        pend_rd_ptr <= pend_rd_ptr + PEND_W'(1);
      end
      pend_cnt <= pend_cnt + pend_push_cnt - (PEND_W + 1)'(pend_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pend_push[0]) begin
      pend[pend_wr_ptr] <= pend_push_data[0];
    end
    if (pend_push[1]) begin
      pend[pend_wr_ptr+PEND_W'(pend_push[0])] <= pend_push_data[1];
    end
  end

  // VERDICT ACTIONS
  logic vd_keep;
  logic vd_lost;
  logic vd_hold;
  logic vd_free;

  assign vd_keep = vd_valid && !vd.dead && rxc_ror_verdict_ok && !vd.bad;
  assign vd_lost = vd_valid && !vd.dead && rxc_ror_verdict_ok && vd.bad;
  assign vd_hold = vd_valid && !vd.dead && rxc_ror_verdict_hold && !vd.bad;
  assign vd_free = vd_valid && !vd.dead && !vd_keep && !vd_hold;

  assign rx_alc_free_valid = vd_free;
  assign rx_alc_free_cls = vd.frag.cls;
  assign rx_alc_free_first = vd.first;
  assign rx_alc_free_last = vd.last;
  assign rx_alc_free_nblk = vd.nblk;
  assign rx_alc_free_rel = vd.rsv;

  // SLOT WRITES
  // A kept fragment that ran out of blocks is recorded as skipped, so that
  // delivery breaks the stream there and still returns its credit.
  slot_t vd_slot;
  slot_t skip_slot;

  always_comb begin
    vd_slot.skip      = vd_lost;
    vd_slot.first     = vd.first;
    vd_slot.last      = vd.last;
    vd_slot.len_m1    = vd.frag.len_m1;
    vd_slot.ffo_valid = vd.frag.ffo_valid;
    vd_slot.ffo       = vd.frag.ffo;
    vd_slot.brk       = vd.frag.brk;

    skip_slot         = '0;
    skip_slot.skip    = 1'b1;
    skip_slot.len_m1  = rxc_ror_skip.len_m1;
  end

  assign rx_sl_wr_valid[0] = vd_keep || vd_lost;
  assign rx_sl_wr_cls[0]   = vd.frag.cls;
  assign rx_sl_wr_seq[0]   = vd.frag.class_seq;
  assign rx_sl_wr_slot[0]  = vd_slot;

  // A SKIP is registered here, because the HARQ part's late verdict and patch
  // readies depend on it and must come from flops. It reaches the slot maps
  // one cycle later.
  logic                skip_valid_q;
  logic  [CLASS_W-1:0] skip_cls_q;
  logic  [  SEQ_W-1:0] skip_seq_q;
  slot_t               skip_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q <= 1'b0;
    end else begin
      skip_valid_q <= rxc_ror_skip_valid && link_up && !flush &&
          (32'(rxc_ror_skip.cls) < NUM_CLASSES);
    end
  end

  always_ff @(posedge clk) begin
    if (rxc_ror_skip_valid) begin
      skip_cls_q  <= rxc_ror_skip.cls;
      skip_seq_q  <= rxc_ror_skip.class_seq;
      skip_slot_q <= skip_slot;
    end
  end

  assign rx_sl_wr_valid[1] = skip_valid_q;
  assign rx_sl_wr_cls[1]   = skip_cls_q;
  assign rx_sl_wr_seq[1]   = skip_seq_q;
  assign rx_sl_wr_slot[1]  = skip_slot_q;

  // HELD FRAGMENTS
  // A held fragment keeps its blocks and its reservation, and no slot is
  // written. One cut short or out of blocks cannot be held and is freed.
  hold_t hold;

  always_comb begin
    hold.cls       = vd.frag.cls;
    hold.class_seq = vd.frag.class_seq;
    hold.first     = vd.first;
    hold.last      = vd.last;
    hold.nblk      = vd.nblk;
    hold.rsv       = vd.rsv;
    hold.len_m1    = vd.frag.len_m1;
    hold.ffo_valid = vd.frag.ffo_valid;
    hold.ffo       = vd.frag.ffo;
    hold.brk       = vd.frag.brk;
    hold.blks      = bl_blks[vd.bl];
    // The last block can be taken in the cycle of the verdict
    if (rx_alc_pop && (bf.bl == vd.bl)) begin
      hold.blks[BN_W'(bf.nblk)] = alc_rx_blk;
    end
  end

  assign rx_hq_hold_valid = vd_hold && !flush;
  assign rx_hq_hold = HOLD_W'(hold);

  // CLASS ACCOUNTING
  assign rx_all_rsv_valid = rxc_ror_frag_valid && link_up && !flush && cls_ok;
  assign rx_all_rsv_cls = rxc_ror_frag.cls;
  assign rx_all_rsv_blks = len_blocks(rxc_ror_frag.len_m1);
  assign rx_all_held_valid = vd_keep;
  assign rx_all_lost_valid = vd_lost;
  assign rx_all_cls = vd.frag.cls;

endmodule
