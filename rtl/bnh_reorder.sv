// Reorder store: per-class in-order delivery of received fragments as client frames.
module bnh_reorder
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Link events
    input logic bst_ror_linkup,
    input logic bst_ror_linkdown,

    // From bnh_rxchk
    input  logic                                          rxc_ror_frag_valid,
    input  rx_frag_t                                      rxc_ror_frag,
    input  logic                                          rxc_ror_data_valid,
    input  logic     [         BEAT_W-1:0]                rxc_ror_data,
    input  logic                                          rxc_ror_data_last,
    input  logic                                          rxc_ror_verdict_valid,
    input  logic                                          rxc_ror_verdict_ok,
    input  logic                                          rxc_ror_verdict_hold,
    input  logic                                          rxc_ror_skip_valid,
    input  rx_skip_t                                      rxc_ror_skip,
    output logic     [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ror_rxc_free_blks,
    output logic                                          ror_rxc_hold_ok,

    // Late verdicts on held slots
    input  logic          rxc_ror_late_valid,
    input  harq_verdict_t rxc_ror_late,
    output logic          ror_rxc_late_ready,

    // Beat patches of held payloads
    input  logic                         hqr_ror_patch_valid,
    input  patch_addr_t                  hqr_ror_patch_addr,
    input  logic        [BEAT_BYTES-1:0] hqr_ror_patch_mask,
    input  logic        [    BEAT_W-1:0] hqr_ror_patch_xor,
    output logic                         ror_hqr_patch_ready,

    // To bnh_ack
    output logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] ror_ack_freed,

    // Client egress
    output logic [NUM_CLASSES-1:0]                 m_axis_tvalid,
    input  logic [NUM_CLASSES-1:0]                 m_axis_tready,
    output logic [NUM_CLASSES-1:0][    BEAT_W-1:0] m_axis_tdata,
    output logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [NUM_CLASSES-1:0]                 m_axis_tlast,
    output logic [NUM_CLASSES-1:0]                 m_axis_tuser,

    output cnt_inc_t ror_csr_cnt
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned WINDOW = BLOCKS;
  localparam int unsigned BI_W = $clog2(BLOCKS);
  localparam int unsigned BC_W = BI_W + 1;
  localparam int unsigned SADDR_W = BI_W + 2;
  localparam int unsigned SLOT_W = 1 + 2 * BI_W + 2 * LEN_W + 2;
  localparam int unsigned RAW_DEPTH = 8;
  localparam int unsigned HOLD_W = CLASS_W + SEQ_W + 2 * BI_W + 2 * FRAG_BLKS_W + 2 * LEN_W + 2 +
      FRAG_BLKS_MAX * BI_W;

  // LINK STATE
  // Link-up and link-down both flush the store. Events that arrive while the
  // link is down are dropped.
  logic flush;
  logic link_up;

  assign flush = bst_ror_linkup || bst_ror_linkdown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up <= 1'b0;
    end else if (bst_ror_linkdown) begin
      link_up <= 1'b0;
    end else if (bst_ror_linkup) begin
      link_up <= 1'b1;
    end
  end

  // UNIT WIRING
  logic                                  rx_st_wr_valid;
  logic [      SADDR_W-1:0]              rx_st_wr_addr;
  logic [       BEAT_W-1:0]              rx_st_wr_data;
  logic                                  alc_rx_valid;
  logic [         BI_W-1:0]              alc_rx_blk;
  logic                                  rx_alc_pop;
  logic                                  rx_alc_link_valid;
  logic [         BI_W-1:0]              rx_alc_link_from;
  logic [         BI_W-1:0]              rx_alc_link_to;
  logic                                  rx_alc_free_valid;
  logic [      CLASS_W-1:0]              rx_alc_free_cls;
  logic [         BI_W-1:0]              rx_alc_free_first;
  logic [         BI_W-1:0]              rx_alc_free_last;
  logic [  FRAG_BLKS_W-1:0]              rx_alc_free_nblk;
  logic [  FRAG_BLKS_W-1:0]              rx_alc_free_rel;
  logic [              1:0]              rx_sl_wr_valid;
  logic [              1:0][CLASS_W-1:0] rx_sl_wr_cls;
  logic [              1:0][  SEQ_W-1:0] rx_sl_wr_seq;
  logic [              1:0][ SLOT_W-1:0] rx_sl_wr_slot;
  logic                                  rx_hq_hold_valid;
  logic [       HOLD_W-1:0]              rx_hq_hold;
  logic                                  rx_all_rsv_valid;
  logic [      CLASS_W-1:0]              rx_all_rsv_cls;
  logic [  FRAG_BLKS_W-1:0]              rx_all_rsv_blks;
  logic                                  rx_all_held_valid;
  logic                                  rx_all_lost_valid;
  logic [      CLASS_W-1:0]              rx_all_cls;

  logic                                  dlv_alc_free_valid;
  logic                                  alc_dlv_free_ready;
  logic [      CLASS_W-1:0]              dlv_alc_free_cls;
  logic [         BI_W-1:0]              dlv_alc_free_first;
  logic [         BI_W-1:0]              dlv_alc_free_last;
  logic [  FRAG_BLKS_W-1:0]              dlv_alc_free_nblk;
  logic                                  dlv_alc_lrd_en;
  logic [         BI_W-1:0]              dlv_alc_lrd_addr;
  logic [         BI_W-1:0]              alc_dlv_lrd_data;
  logic                                  alc_all_rel_valid;
  logic [      CLASS_W-1:0]              alc_all_rel_cls;
  logic [  FRAG_BLKS_W-1:0]              alc_all_rel_blks;

  logic                                  lk_sl_valid;
  logic [      CLASS_W-1:0]              lk_sl_cls;
  logic [        SEQ_W-1:0]              lk_sl_seq;
  logic                                  sl_lk_hit;
  logic [       SLOT_W-1:0]              sl_lk_slot;
  logic                                  sl_lk_ev_valid;
  logic [      CLASS_W-1:0]              sl_lk_ev_cls;
  logic [        SEQ_W-1:0]              sl_lk_ev_seq;
  logic [       SLOT_W-1:0]              sl_lk_ev_slot;
  logic [           NC-1:0]              lk_dlv_job_valid;
  logic [           NC-1:0][ SLOT_W-1:0] lk_dlv_job_slot;
  logic [           NC-1:0][  SEQ_W-1:0] lk_dlv_job_seq;
  logic [           NC-1:0]              dlv_lk_job_pop;

  logic                                  alc_free_valid;
  logic [      CLASS_W-1:0]              alc_free_cls;
  logic [         BI_W-1:0]              alc_free_first;
  logic [         BI_W-1:0]              alc_free_last;
  logic [  FRAG_BLKS_W-1:0]              alc_free_nblk;
  logic [  FRAG_BLKS_W-1:0]              alc_free_rel;
  logic                                  sl_wr1_valid;
  logic [      CLASS_W-1:0]              sl_wr1_cls;
  logic [        SEQ_W-1:0]              sl_wr1_seq;
  logic [       SLOT_W-1:0]              sl_wr1_slot;
  logic                                  hq_alc_free_valid;
  logic                                  alc_hq_free_ready;
  logic [      CLASS_W-1:0]              hq_alc_free_cls;
  logic [         BI_W-1:0]              hq_alc_free_first;
  logic [         BI_W-1:0]              hq_alc_free_last;
  logic [  FRAG_BLKS_W-1:0]              hq_alc_free_nblk;
  logic [  FRAG_BLKS_W-1:0]              hq_alc_free_rel;
  logic                                  hq_all_held_valid;
  logic [      CLASS_W-1:0]              hq_all_cls;
  logic                                  hq_st_rd_valid;
  logic                                  st_hq_rd_ready;
  logic [      SADDR_W-1:0]              hq_st_rd_addr;
  logic                                  hq_st_wr_valid;
  logic                                  st_hq_wr_ready;
  logic [      SADDR_W-1:0]              hq_st_wr_addr;
  logic [       BEAT_W-1:0]              hq_st_wr_data;

  logic                                  dlv_st_rd_valid;
  logic                                  st_dlv_rd_ready;
  logic [      SADDR_W-1:0]              dlv_st_rd_addr;
  logic [       BEAT_W-1:0]              st_dlv_rd_data;
  logic [           NC-1:0]              dlv_eg_valid;
  logic                                  dlv_eg_marker;
  logic [              6:0]              dlv_eg_nbytes;
  logic                                  dlv_eg_start_valid;
  logic [              5:0]              dlv_eg_start_lane;
  logic [           NC-1:0]              eg_dlv_pop;
  logic [           NC-1:0]              dlv_all_done_held;
  logic [           NC-1:0]              dlv_all_discard;
  logic [           NC-1:0][        6:0] eg_all_bytes;
  logic [           NC-1:0]              eg_all_bad;

  // CHECKER TAPS
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                                  st_rx_wr_ready;
  logic                                  rx_chk_pend_ovf;
  logic                                  rx_chk_verdict_orphan;
  logic                                  rx_chk_alloc_fail;
  logic [         BC_W-1:0]              alc_chk_list_cnt;
  logic [         BC_W-1:0]              alc_chk_fresh;
  logic [              1:0]              alc_chk_buf_cnt;
  logic                                  alc_chk_rxq_ovf;
  logic [         BC_W-1:0]              alc_chk_push_blks;
  logic                                  sl_chk_wq_ovf;
  logic                                  st_dlv_rd_data_valid;
  logic [           NC-1:0]              dlv_all_done;
  logic [           NC-1:0][  SEQ_W-1:0] dlv_all_done_seq;
  logic [           NC-1:0][  SEQ_W-1:0] dlv_all_dp;
  logic [           NC-1:0]              eg_chk_raw_overflow;
  logic                                  hq_chk_init;
  logic                                  hq_chk_pool_empty;
  logic                                  hq_chk_end_valid;
  logic                                  hq_chk_end_free;
  logic [      CLASS_W-1:0]              hq_chk_end_cls;
  logic [        SEQ_W-1:0]              hq_chk_end_seq;
  logic [  FRAG_BLKS_W-1:0]              hq_chk_end_nblk;
  logic [FRAG_BLKS_MAX-1:0][   BI_W-1:0] hq_chk_end_blks;
  logic                                  hq_chk_late_miss;
  logic                                  hq_chk_patch_drop;
  logic [              4:0]              hq_chk_patch_cnt;
  // verilator lint_on UNUSEDSIGNAL

  // RECEIVE SIDE
  bnh_reorder_rx #(
      .BLOCKS     (BLOCKS),
      .NUM_CLASSES(NC),
      .SLOT_W     (SLOT_W),
      .HOLD_W     (HOLD_W)
  ) u_rx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .link_up              (link_up),
      .rxc_ror_frag_valid   (rxc_ror_frag_valid),
      .rxc_ror_frag         (rxc_ror_frag),
      .rxc_ror_data_valid   (rxc_ror_data_valid),
      .rxc_ror_data         (rxc_ror_data),
      .rxc_ror_data_last    (rxc_ror_data_last),
      .rxc_ror_verdict_valid(rxc_ror_verdict_valid),
      .rxc_ror_verdict_ok   (rxc_ror_verdict_ok),
      .rxc_ror_verdict_hold (rxc_ror_verdict_hold),
      .rxc_ror_skip_valid   (rxc_ror_skip_valid),
      .rxc_ror_skip         (rxc_ror_skip),
      .rx_st_wr_valid       (rx_st_wr_valid),
      .rx_st_wr_addr        (rx_st_wr_addr),
      .rx_st_wr_data        (rx_st_wr_data),
      .alc_rx_valid         (alc_rx_valid),
      .alc_rx_blk           (alc_rx_blk),
      .rx_alc_pop           (rx_alc_pop),
      .rx_alc_link_valid    (rx_alc_link_valid),
      .rx_alc_link_from     (rx_alc_link_from),
      .rx_alc_link_to       (rx_alc_link_to),
      .rx_alc_free_valid    (rx_alc_free_valid),
      .rx_alc_free_cls      (rx_alc_free_cls),
      .rx_alc_free_first    (rx_alc_free_first),
      .rx_alc_free_last     (rx_alc_free_last),
      .rx_alc_free_nblk     (rx_alc_free_nblk),
      .rx_alc_free_rel      (rx_alc_free_rel),
      .rx_sl_wr_valid       (rx_sl_wr_valid),
      .rx_sl_wr_cls         (rx_sl_wr_cls),
      .rx_sl_wr_seq         (rx_sl_wr_seq),
      .rx_sl_wr_slot        (rx_sl_wr_slot),
      .rx_hq_hold_valid     (rx_hq_hold_valid),
      .rx_hq_hold           (rx_hq_hold),
      .rx_all_rsv_valid     (rx_all_rsv_valid),
      .rx_all_rsv_cls       (rx_all_rsv_cls),
      .rx_all_rsv_blks      (rx_all_rsv_blks),
      .rx_all_held_valid    (rx_all_held_valid),
      .rx_all_lost_valid    (rx_all_lost_valid),
      .rx_all_cls           (rx_all_cls),
      .rx_chk_pend_ovf      (rx_chk_pend_ovf),
      .rx_chk_verdict_orphan(rx_chk_verdict_orphan),
      .rx_chk_alloc_fail    (rx_chk_alloc_fail)
  );

  // STORE
  // Receive writes are registered once and win bank conflicts, because the
  // receive side cannot stall. Nothing reads a block before its fragment's
  // verdict, several cycles after the last write.
  logic               st_wr_valid;
  logic [SADDR_W-1:0] st_wr_addr;
  logic [ BEAT_W-1:0] st_wr_data;
  logic               st_rd_valid;
  logic               st_rd_ready;
  logic [SADDR_W-1:0] st_rd_addr;
  logic [ BEAT_W-1:0] st_rd_data;
  logic               rd_patch_turn;
  logic               rd_patch_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_wr_valid <= 1'b0;
    end else begin
      st_wr_valid <= rx_st_wr_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_st_wr_valid) begin
      st_wr_addr <= rx_st_wr_addr;
      st_wr_data <= rx_st_wr_data;
    end
  end

  // Delivery and patch reads take turns when both ask
  assign rd_patch_wins = hq_st_rd_valid && (!dlv_st_rd_valid || rd_patch_turn);
  assign st_rd_valid = dlv_st_rd_valid || hq_st_rd_valid;
  assign st_rd_addr = rd_patch_wins ? hq_st_rd_addr : dlv_st_rd_addr;
  assign st_dlv_rd_ready = st_rd_ready && !rd_patch_wins;
  assign st_hq_rd_ready = st_rd_ready && rd_patch_wins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_patch_turn <= 1'b0;
    end else if (dlv_st_rd_valid && hq_st_rd_valid && st_rd_ready) begin
      rd_patch_turn <= !rd_patch_wins;
    end
  end

  bnh_reorder_store #(
      .DEPTH(BLOCKS * BEATS_PER_BLOCK),
      .WIDTH(BEAT_W)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (st_wr_valid),
      .wr_ready     (st_rx_wr_ready),
      .wr_addr      (st_wr_addr),
      .wr_data      (st_wr_data),
      .pw_valid     (hq_st_wr_valid),
      .pw_ready     (st_hq_wr_ready),
      .pw_addr      (hq_st_wr_addr),
      .pw_data      (hq_st_wr_data),
      .rd_valid     (st_rd_valid),
      .rd_ready     (st_rd_ready),
      .rd_addr      (st_rd_addr),
      .rd_data_valid(st_dlv_rd_data_valid),
      .rd_data      (st_rd_data)
  );

  assign st_dlv_rd_data = st_rd_data;

  // HELD SLOTS AND PATCHES
  bnh_reorder_harq #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NC),
      .SLOT_W     (SLOT_W),
      .HOLD_W     (HOLD_W)
  ) u_harq (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .rx_hq_hold_valid   (rx_hq_hold_valid),
      .rx_hq_hold         (rx_hq_hold),
      .hq_rx_hold_ok      (ror_rxc_hold_ok),
      .rx_hq_skip_valid   (rx_sl_wr_valid[1]),
      .rx_hq_skip_cls     (rx_sl_wr_cls[1]),
      .rx_hq_skip_seq     (rx_sl_wr_seq[1]),
      .rx_hq_skip_slot    (rx_sl_wr_slot[1]),
      .rxc_ror_late_valid (rxc_ror_late_valid),
      .rxc_ror_late       (rxc_ror_late),
      .ror_rxc_late_ready (ror_rxc_late_ready),
      .hqr_ror_patch_valid(hqr_ror_patch_valid),
      .hqr_ror_patch_addr (hqr_ror_patch_addr),
      .hqr_ror_patch_mask (hqr_ror_patch_mask),
      .hqr_ror_patch_xor  (hqr_ror_patch_xor),
      .ror_hqr_patch_ready(ror_hqr_patch_ready),
      .hq_sl_wr_valid     (sl_wr1_valid),
      .hq_sl_wr_cls       (sl_wr1_cls),
      .hq_sl_wr_seq       (sl_wr1_seq),
      .hq_sl_wr_slot      (sl_wr1_slot),
      .hq_alc_free_valid  (hq_alc_free_valid),
      .alc_hq_free_ready  (alc_hq_free_ready),
      .hq_alc_free_cls    (hq_alc_free_cls),
      .hq_alc_free_first  (hq_alc_free_first),
      .hq_alc_free_last   (hq_alc_free_last),
      .hq_alc_free_nblk   (hq_alc_free_nblk),
      .hq_alc_free_rel    (hq_alc_free_rel),
      .hq_all_held_valid  (hq_all_held_valid),
      .hq_all_cls         (hq_all_cls),
      .hq_st_rd_valid     (hq_st_rd_valid),
      .st_hq_rd_ready     (st_hq_rd_ready),
      .hq_st_rd_addr      (hq_st_rd_addr),
      .st_hq_rd_data      (st_rd_data),
      .hq_st_wr_valid     (hq_st_wr_valid),
      .st_hq_wr_ready     (st_hq_wr_ready),
      .hq_st_wr_addr      (hq_st_wr_addr),
      .hq_st_wr_data      (hq_st_wr_data),
      .hq_chk_init        (hq_chk_init),
      .hq_chk_pool_empty  (hq_chk_pool_empty),
      .hq_chk_end_valid   (hq_chk_end_valid),
      .hq_chk_end_free    (hq_chk_end_free),
      .hq_chk_end_cls     (hq_chk_end_cls),
      .hq_chk_end_seq     (hq_chk_end_seq),
      .hq_chk_end_nblk    (hq_chk_end_nblk),
      .hq_chk_end_blks    (hq_chk_end_blks),
      .hq_chk_late_miss   (hq_chk_late_miss),
      .hq_chk_patch_drop  (hq_chk_patch_drop),
      .hq_chk_patch_cnt   (hq_chk_patch_cnt)
  );

  // Receive frees first, held slots' frees in a cycle without one
  assign alc_hq_free_ready = !rx_alc_free_valid;
  assign alc_free_valid = rx_alc_free_valid || hq_alc_free_valid;
  assign alc_free_cls = rx_alc_free_valid ? rx_alc_free_cls : hq_alc_free_cls;
  assign alc_free_first = rx_alc_free_valid ? rx_alc_free_first : hq_alc_free_first;
  assign alc_free_last = rx_alc_free_valid ? rx_alc_free_last : hq_alc_free_last;
  assign alc_free_nblk = rx_alc_free_valid ? rx_alc_free_nblk : hq_alc_free_nblk;
  assign alc_free_rel = rx_alc_free_valid ? rx_alc_free_rel : hq_alc_free_rel;

  // BLOCK ALLOCATOR
  bnh_reorder_alloc #(
      .BLOCKS(BLOCKS)
  ) u_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .alc_rx_valid      (alc_rx_valid),
      .alc_rx_blk        (alc_rx_blk),
      .rx_alc_pop        (rx_alc_pop),
      .rx_alc_link_valid (rx_alc_link_valid),
      .rx_alc_link_from  (rx_alc_link_from),
      .rx_alc_link_to    (rx_alc_link_to),
      .rx_alc_free_valid (alc_free_valid),
      .rx_alc_free_cls   (alc_free_cls),
      .rx_alc_free_first (alc_free_first),
      .rx_alc_free_last  (alc_free_last),
      .rx_alc_free_nblk  (alc_free_nblk),
      .rx_alc_free_rel   (alc_free_rel),
      .dlv_alc_free_valid(dlv_alc_free_valid),
      .alc_dlv_free_ready(alc_dlv_free_ready),
      .dlv_alc_free_cls  (dlv_alc_free_cls),
      .dlv_alc_free_first(dlv_alc_free_first),
      .dlv_alc_free_last (dlv_alc_free_last),
      .dlv_alc_free_nblk (dlv_alc_free_nblk),
      .dlv_alc_lrd_en    (dlv_alc_lrd_en),
      .dlv_alc_lrd_addr  (dlv_alc_lrd_addr),
      .alc_dlv_lrd_data  (alc_dlv_lrd_data),
      .alc_all_rel_valid (alc_all_rel_valid),
      .alc_all_rel_cls   (alc_all_rel_cls),
      .alc_all_rel_blks  (alc_all_rel_blks),
      .alc_chk_list_cnt  (alc_chk_list_cnt),
      .alc_chk_fresh     (alc_chk_fresh),
      .alc_chk_buf_cnt   (alc_chk_buf_cnt),
      .alc_chk_rxq_ovf   (alc_chk_rxq_ovf),
      .alc_chk_push_blks (alc_chk_push_blks)
  );

  // SLOT MAPS
  bnh_reorder_slots #(
      .WINDOW     (WINDOW),
      .NUM_CLASSES(NC),
      .SLOT_W     (SLOT_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .rx_sl_wr_valid({sl_wr1_valid, rx_sl_wr_valid[0]}),
      .rx_sl_wr_cls  ({sl_wr1_cls, rx_sl_wr_cls[0]}),
      .rx_sl_wr_seq  ({sl_wr1_seq, rx_sl_wr_seq[0]}),
      .rx_sl_wr_slot ({sl_wr1_slot, rx_sl_wr_slot[0]}),
      .lk_sl_valid   (lk_sl_valid),
      .lk_sl_cls     (lk_sl_cls),
      .lk_sl_seq     (lk_sl_seq),
      .sl_lk_hit     (sl_lk_hit),
      .sl_lk_slot    (sl_lk_slot),
      .sl_lk_ev_valid(sl_lk_ev_valid),
      .sl_lk_ev_cls  (sl_lk_ev_cls),
      .sl_lk_ev_seq  (sl_lk_ev_seq),
      .sl_lk_ev_slot (sl_lk_ev_slot),
      .sl_chk_wq_ovf (sl_chk_wq_ovf)
  );

  // SLOT WALK
  bnh_reorder_lookup #(
      .NUM_CLASSES(NC),
      .SLOT_W     (SLOT_W)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .lk_sl_valid     (lk_sl_valid),
      .lk_sl_cls       (lk_sl_cls),
      .lk_sl_seq       (lk_sl_seq),
      .sl_lk_hit       (sl_lk_hit),
      .sl_lk_slot      (sl_lk_slot),
      .sl_lk_ev_valid  (sl_lk_ev_valid),
      .sl_lk_ev_cls    (sl_lk_ev_cls),
      .sl_lk_ev_seq    (sl_lk_ev_seq),
      .sl_lk_ev_slot   (sl_lk_ev_slot),
      .lk_dlv_job_valid(lk_dlv_job_valid),
      .lk_dlv_job_slot (lk_dlv_job_slot),
      .lk_dlv_job_seq  (lk_dlv_job_seq),
      .dlv_lk_job_pop  (dlv_lk_job_pop)
  );

  // DELIVERY
  bnh_reorder_deliver #(
      .BLOCKS     (BLOCKS),
      .NUM_CLASSES(NC),
      .SLOT_W     (SLOT_W),
      .RAW_DEPTH  (RAW_DEPTH)
  ) u_deliver (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .lk_dlv_job_valid  (lk_dlv_job_valid),
      .lk_dlv_job_slot   (lk_dlv_job_slot),
      .lk_dlv_job_seq    (lk_dlv_job_seq),
      .dlv_lk_job_pop    (dlv_lk_job_pop),
      .dlv_alc_lrd_en    (dlv_alc_lrd_en),
      .dlv_alc_lrd_addr  (dlv_alc_lrd_addr),
      .alc_dlv_lrd_data  (alc_dlv_lrd_data),
      .dlv_st_rd_valid   (dlv_st_rd_valid),
      .st_dlv_rd_ready   (st_dlv_rd_ready),
      .dlv_st_rd_addr    (dlv_st_rd_addr),
      .dlv_eg_valid      (dlv_eg_valid),
      .dlv_eg_marker     (dlv_eg_marker),
      .dlv_eg_nbytes     (dlv_eg_nbytes),
      .dlv_eg_start_valid(dlv_eg_start_valid),
      .dlv_eg_start_lane (dlv_eg_start_lane),
      .eg_dlv_pop        (eg_dlv_pop),
      .dlv_alc_free_valid(dlv_alc_free_valid),
      .alc_dlv_free_ready(alc_dlv_free_ready),
      .dlv_alc_free_cls  (dlv_alc_free_cls),
      .dlv_alc_free_first(dlv_alc_free_first),
      .dlv_alc_free_last (dlv_alc_free_last),
      .dlv_alc_free_nblk (dlv_alc_free_nblk),
      .dlv_all_freed     (ror_ack_freed),
      .dlv_all_done      (dlv_all_done),
      .dlv_all_done_held (dlv_all_done_held),
      .dlv_all_discard   (dlv_all_discard),
      .dlv_all_done_seq  (dlv_all_done_seq),
      .dlv_all_dp        (dlv_all_dp)
  );

  // CLASS EGRESS PORTS
  for (genvar c = 0; c < NC; c++) begin : g_egress
    bnh_reorder_egress #(
        .RAW_DEPTH(RAW_DEPTH)
    ) u_egress (
        .clk                (clk),
        .rst_n              (rst_n),
        .flush              (flush),
        .dlv_eg_valid       (dlv_eg_valid[c]),
        .dlv_eg_data        (st_dlv_rd_data),
        .dlv_eg_marker      (dlv_eg_marker),
        .dlv_eg_nbytes      (dlv_eg_nbytes),
        .dlv_eg_start_valid (dlv_eg_start_valid),
        .dlv_eg_start_lane  (dlv_eg_start_lane),
        .eg_dlv_pop         (eg_dlv_pop[c]),
        .m_axis_tvalid      (m_axis_tvalid[c]),
        .m_axis_tready      (m_axis_tready[c]),
        .m_axis_tdata       (m_axis_tdata[c]),
        .m_axis_tkeep       (m_axis_tkeep[c]),
        .m_axis_tlast       (m_axis_tlast[c]),
        .m_axis_tuser       (m_axis_tuser[c]),
        .eg_all_bytes       (eg_all_bytes[c]),
        .eg_all_bad         (eg_all_bad[c]),
        .eg_chk_raw_overflow(eg_chk_raw_overflow[c])
    );
  end

  // CLASS ACCOUNTING
  // used counts blocks reserved at the fragment header until they return to
  // the free list. held counts fragments recorded in a slot and not yet
  // passed, which a flush drops.
  logic [NC-1:0][BLK_CNT_W-1:0] used;
  logic [NC-1:0][    SEQ_W-1:0] held;
  logic [NC-1:0][CNT_INC_W-1:0] drop_inc;
  logic [NC-1:0]                held_dec;  // passed last cycle, still counted in held

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_dec <= '0;
    end else begin
      held_dec <= flush ? '0 : dlv_all_done_held;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
      held <= '0;
    end else if (flush) begin
      used <= '0;
      held <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        logic [BLK_CNT_W-1:0] add;
        logic [BLK_CNT_W-1:0] sub;
        add = (rx_all_rsv_valid && (rx_all_rsv_cls == CLASS_W'(c))) ?
            BLK_CNT_W'(rx_all_rsv_blks) : '0;
        sub = (alc_all_rel_valid && (alc_all_rel_cls == CLASS_W'(c))) ?
            BLK_CNT_W'(alc_all_rel_blks) : '0;
        used[c] <= used[c] + add - sub;
        held[c] <= held[c] + SEQ_W'(rx_all_held_valid && (rx_all_cls == CLASS_W'(c))) +
            SEQ_W'(hq_all_held_valid && (hq_all_cls == CLASS_W'(c))) - SEQ_W'(held_dec[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ror_rxc_free_blks <= '0;
    end else begin
      ror_rxc_free_blks <= '0;
      for (int c = 0; c < NC; c++) begin
        if (cfg.class_en[c] && (cfg.rx_cap[c] > used[c])) begin
          ror_rxc_free_blks[c] <= cfg.rx_cap[c] - used[c];
        end
      end
    end
  end

  // COUNTERS
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      drop_inc[c] = CNT_INC_W'(dlv_all_discard[c]) +
          CNT_INC_W'(rx_all_lost_valid && (rx_all_cls == CLASS_W'(c)));
      if (flush) begin
        drop_inc[c] = drop_inc[c] + CNT_INC_W'(held[c]) - CNT_INC_W'(held_dec[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ror_csr_cnt <= '0;
    end else begin
      logic [CNT_INC_W-1:0] bytes;
      logic [CNT_INC_W-1:0] bad;
      bytes = '0;
      bad   = '0;
      for (int c = 0; c < NC; c++) begin
        bytes = bytes + CNT_INC_W'(eg_all_bytes[c]);
        bad   = bad + CNT_INC_W'(eg_all_bad[c]);
      end
      ror_csr_cnt                    <= '0;
      ror_csr_cnt[CNT_GOODPUT_BYTES] <= bytes;
      ror_csr_cnt[CNT_FRAME_BAD]     <= bad;
      for (int c = 0; c < NC; c++) begin
        ror_csr_cnt[int'(CNT_DROP_C0)+c] <= drop_inc[c];
      end
    end
  end

endmodule
