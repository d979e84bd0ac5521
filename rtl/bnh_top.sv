// Bonham-DLL top level: thirteen units between the client ports and the baseband.
module bnh_top
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned IRS_DEPTH   = 16,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // APB slave
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // Client ingress
    input  logic [NUM_CLASSES-1:0]                 s_axis_tvalid,
    output logic [NUM_CLASSES-1:0]                 s_axis_tready,
    input  logic [NUM_CLASSES-1:0][    BEAT_W-1:0] s_axis_tdata,
    input  logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic [NUM_CLASSES-1:0]                 s_axis_tlast,
    input  logic [NUM_CLASSES-1:0]                 s_axis_tuser,

    // Client egress
    output logic [NUM_CLASSES-1:0]                 m_axis_tvalid,
    input  logic [NUM_CLASSES-1:0]                 m_axis_tready,
    output logic [NUM_CLASSES-1:0][    BEAT_W-1:0] m_axis_tdata,
    output logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [NUM_CLASSES-1:0]                 m_axis_tlast,
    output logic [NUM_CLASSES-1:0]                 m_axis_tuser,

    // Baseband transmit
    output logic              bb_tx_valid,
    input  logic              bb_tx_ready,
    output logic [BEAT_W-1:0] bb_tx_data,
    output logic              bb_tx_first,
    output logic              bb_tx_last,

    // Baseband receive
    input logic              bb_rx_valid,
    input logic [BEAT_W-1:0] bb_rx_data,
    input logic              bb_rx_first,
    input logic              bb_rx_last
);

  // RESET
  logic rst_core_n;

  bnh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_core_n)
  );

  // REGISTERS AND STATUS
  cfg_t                           cfg;
  status_t                        status;
  cnt_inc_t                       cnt_inc;
  cnt_inc_t                       ing_csr_cnt;
  cnt_inc_t                       buf_csr_cnt;
  cnt_inc_t                       bst_csr_cnt;
  cnt_inc_t                       hrx_csr_cnt;
  cnt_inc_t                       dec_csr_cnt;
  cnt_inc_t                       rxc_csr_cnt;
  cnt_inc_t                       ror_csr_cnt;
  cnt_inc_t                       ack_csr_cnt;
  cnt_inc_t                       hqr_csr_cnt;
  logic                           bst_all_harq;  // HARQ active on the link
  logic        [   TIME_US_W-1:0] csr_all_now_us;
  logic                           ack_csr_lat_valid;
  logic        [            15:0] ack_csr_lat;
  link_state_e                    bst_csr_link_state;
  logic        [     EPOCH_W-1:0] bst_csr_epoch;
  fec_mode_e                      bst_csr_tx_mode;
  logic                           bst_csr_mode_change;
  fec_mode_e                      hrx_csr_rx_mode;
  fec_mode_e                      la_bst_req_mode;
  logic        [FRAG_UNITS_W-1:0] la_bst_req_frag;
  logic        [FRAG_UNITS_W-1:0] bst_ing_frag_units_m1;

  // Each counter lane has exactly one source unit
  assign cnt_inc = ing_csr_cnt | buf_csr_cnt | bst_csr_cnt | hrx_csr_cnt |
                   dec_csr_cnt | rxc_csr_cnt | ror_csr_cnt | ack_csr_cnt | hqr_csr_cnt;

  always_comb begin
    status                  = '0;
    status.link_state       = bst_csr_link_state;
    status.epoch            = bst_csr_epoch;
    status.tx_mode          = bst_csr_tx_mode;
    status.rx_mode          = hrx_csr_rx_mode;
    status.req_mode         = la_bst_req_mode;
    status.tx_frag_units_m1 = bst_ing_frag_units_m1;
    status.ack_lat_last     = ack_csr_lat;
    status.ack_lat_valid    = ack_csr_lat_valid;
    status.harq             = bst_all_harq;
  end

  // LINK EVENTS
  logic bst_all_linkup;  // pulse, counters restart
  logic bst_all_linkdown;  // pulse, sent state dropped
  logic bst_all_linked;
  logic [EPOCH_W-1:0] bst_all_epoch;

  // INGRESS TO TRANSMIT STORE
  logic buf_ing_free_valid;
  logic [BLK_W-1:0] buf_ing_free_blk;
  logic ing_buf_free_pop;
  logic ing_buf_wr_valid;
  logic [BEAT_ADDR_W-1:0] ing_buf_wr_addr;
  logic [BEAT_W-1:0] ing_buf_wr_data;
  logic buf_ing_wr_ready;
  logic ing_buf_link_valid;
  logic [BLK_W-1:0] ing_buf_link_from;
  logic [BLK_W-1:0] ing_buf_link_to;
  logic buf_ing_link_ready;
  logic ing_buf_desc_valid;
  frag_desc_t ing_buf_desc;
  logic buf_ing_desc_ready;
  logic ing_buf_drop_valid;
  logic [BLK_W-1:0] ing_buf_drop_handle;
  logic buf_ing_drop_ready;
  logic buf_ing_freed_valid;
  logic [CLASS_W-1:0] buf_ing_freed_cls;
  logic [FRAG_BLKS_W-1:0] buf_ing_freed_nblk;

  // INGRESS TO PLANNER
  logic [NUM_CLASSES_MAX-1:0] ing_bst_head_valid;
  logic [NUM_CLASSES_MAX-1:0][FRAG_BLKS_W-1:0] ing_bst_head_nblk;
  logic [NUM_CLASSES_MAX-1:0] bst_ing_class_ok;
  logic ing_bst_new_valid;
  new_frag_t ing_bst_new;
  logic bst_ing_new_take;
  logic bst_ing_flush;

  // PLANNER TO TRANSMIT STORE
  logic bst_buf_bind_valid;
  bind_t bst_buf_bind;
  logic buf_bst_rtx_valid;
  logic buf_bst_rtx_idle;
  logic buf_bst_scan_start;
  rtx_frag_t buf_bst_rtx;
  logic bst_buf_rtx_take;
  logic bst_buf_burst_start;
  logic bst_buf_fetch_valid;
  fetch_t bst_buf_fetch;
  logic buf_bst_fetch_ready;
  logic buf_bst_data_valid;
  logic [BEAT_W-1:0] buf_bst_data;
  logic buf_bst_data_last;
  logic bst_buf_data_ready;
  logic [SEQ_W-1:0] buf_bst_oldest_seq;
  logic buf_bst_drain;
  logic [SEQ_W-1:0] bst_buf_next_seq;

  // PLANNER TO ENCODER
  logic bst_enc_valid;
  logic enc_bst_ready;
  logic [BEAT_W-1:0] bst_enc_data;
  logic bst_enc_first;
  logic bst_enc_last;
  logic [$clog2(BEAT_BYTES):0] bst_enc_last_bytes;
  fec_mode_e bst_enc_mode;
  logic enc_bst_tx_end;

  // RECEIVE FRONT END
  logic hrx_dec_valid;
  logic [BEAT_W-1:0] hrx_dec_data;
  logic hrx_dec_first;
  logic hrx_dec_last;
  logic hrx_dec_trunc;
  fec_mode_e hrx_dec_mode;
  logic hrx_hdr_valid;  // to bnh_burst and bnh_la
  logic hrx_hdr_ok;
  burst_hdr_t hrx_hdr;
  logic hrx_rx_active;
  logic hrx_rx_end;
  logic hrx_rx_end_region;
  logic hrx_region_valid;  // to bnh_rxchk
  burst_hdr_t hrx_region_hdr;  // to bnh_rxchk and bnh_ack
  logic hrx_region_cut;  // to bnh_rxchk
  fec_mode_e hrx_rx_end_mode;  // to bnh_rxchk
  logic [5:0] hrx_rx_end_bits;

  // DECODER OUTPUT (to bnh_rxchk and bnh_ack)
  logic dec_rxc_valid;
  logic [BEAT_W-1:0] dec_rxc_data;
  logic [BEAT_BYTES-1:0] dec_rxc_fail;
  logic dec_rxc_first;
  logic dec_rxc_last;
  logic dec_la_stat_valid;
  dec_stat_t dec_la_stat;

  // RECEIVE CHECK TO REORDER
  logic rxc_ror_frag_valid;
  rx_frag_t rxc_ror_frag;
  logic rxc_ror_data_valid;
  logic [BEAT_W-1:0] rxc_ror_data;
  logic rxc_ror_data_last;
  logic rxc_ror_verdict_valid;
  logic rxc_ror_verdict_ok;
  logic rxc_ror_skip_valid;
  rx_skip_t rxc_ror_skip;
  logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ror_rxc_free_blks;

  // BITMAP AND ACK
  logic ack_rxc_bm_rd_en;
  logic [7:0] ack_rxc_bm_rd_addr;
  logic rxc_ack_bm_rd_gnt;
  logic [63:0] rxc_ack_bm_rd_data;
  logic [SEQ_W-1:0] rxc_ack_base;
  logic [SEQ_W-1:0] rxc_ack_end;
  logic rxc_ack_done;
  logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] ror_ack_freed;
  logic rxc_la_valid;
  logic rxc_la_hdr_ok;
  fec_mode_e rxc_la_mode;
  logic [5:0] rxc_la_hdr_bits;
  logic [15:0] rxc_la_frags;
  logic [15:0] rxc_la_frags_failed;

  logic ack_bst_sec_valid;
  logic ack_bst_sec_current;
  logic [15:0] ack_bst_sec_len;
  logic bst_ack_sec_rd_en;
  logic [4:0] bst_ack_sec_rd_addr;
  logic [BEAT_W-1:0] ack_bst_sec_rd_data;
  logic bst_ack_sec_taken;
  logic bst_ack_sec_hold;
  logic ack_bst_peer_done;
  logic ack_bst_peer_ok;
  burst_type_e ack_bst_peer_type;
  logic [EPOCH_W-1:0] ack_bst_peer_epoch;
  logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] ack_bst_peer_freed;
  logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ack_bst_peer_caps;
  logic ack_buf_peer_valid;
  peer_ack_t ack_buf_peer;
  logic buf_ack_pbm_rd_en;
  logic [6:0] buf_ack_pbm_rd_addr;
  logic [63:0] ack_buf_pbm_rd_data;
  logic buf_ack_scan_busy;
  logic ack_la_fail;

  // HARQ SENDER
  logic bst_hrx_harq;
  logic hqt_enc_en;
  logic enc_hqt_valid;
  ir_values_t enc_hqt_values;
  logic bst_hqt_burst_sent;
  logic [BURST_NUM_W-1:0] bst_hqt_sent_num;
  logic [EPOCH_W-1:0] bst_hqt_sent_epoch;
  logic hqt_buf_list_ready;
  logic buf_hqt_held_rd_en;
  logic [6:0] buf_hqt_held_rd_addr;
  logic [63:0] hqt_buf_held_rd_data;
  logic hqt_bst_ir_count_valid;
  logic [IR_CNT_W-1:0] hqt_bst_ir_count;
  logic bst_hqt_ir_take;
  logic [IR_CNT_W-1:0] bst_hqt_ir_take_count;
  logic hqt_bst_ir_valid;
  logic [BEAT_W-1:0] hqt_bst_ir_data;
  logic hqt_bst_ir_last;
  logic bst_hqt_ir_ready;

  // HARQ RECEIVER
  logic hrx_hqr_start;
  burst_hdr_t hrx_hqr_hdr;
  logic [KEEP_CNT_W-1:0] hqr_dec_limit;
  logic [BEAT_BYTES-1:0] dec_rxc_suspect;
  logic [BEAT_BYTES-1:0] dec_rxc_kept;
  logic dec_hqr_valid;
  keep_cw_t dec_hqr_cw;
  logic [BLK_CW_CNT_W-1:0] dec_hqr_kept_inc;
  logic [BLK_CW_CNT_W-1:0] dec_hqr_notkept_inc;
  logic rxc_hqr_hold_valid;
  logic [SEQ_W-1:0] rxc_hqr_held_end;
  hold_rec_t rxc_hqr_hold;
  logic hqr_rxc_hold_room;
  logic rxc_hqr_ir_valid;
  logic [IR_ENTRY_BYTES*8-1:0] rxc_hqr_ir_entry;
  logic rxc_hqr_ir_end;
  logic rxc_hqr_ack_hdr_ok;
  logic hqr_rxc_held_rd_en;
  logic [7:0] hqr_rxc_held_rd_addr;
  logic rxc_hqr_held_rd_gnt;
  logic [63:0] rxc_hqr_held_rd_data;
  logic hqr_bst_req_valid;
  logic [15:0] hqr_bst_req_len;
  logic bst_hqr_req_rd_en;
  logic [6:0] bst_hqr_req_rd_addr;
  logic [BEAT_W-1:0] hqr_bst_req_rd_data;
  logic bst_hqr_req_taken;
  logic bst_hqr_req_hold;
  logic hqr_rxc_verdict_valid;
  harq_verdict_t hqr_rxc_verdict;
  logic rxc_hqr_verdict_ready;
  logic rxc_ror_verdict_hold;
  logic rxc_ror_late_valid;
  harq_verdict_t rxc_ror_late;
  logic ror_rxc_late_ready;
  logic ror_rxc_hold_ok;
  logic hqr_ror_patch_valid;
  patch_addr_t hqr_ror_patch_addr;
  logic [BEAT_BYTES-1:0] hqr_ror_patch_mask;
  logic [BEAT_W-1:0] hqr_ror_patch_xor;
  logic ror_hqr_patch_ready;

  // UNITS
  bnh_csr #(
      .BUF_BYTES  (BUF_BYTES),
      .IRS_DEPTH  (IRS_DEPTH),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .pclk               (pclk),
      .presetn            (presetn),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .csr_all_cfg        (cfg),
      .all_csr_status     (status),
      .all_csr_cnt_inc    (cnt_inc),
      .bst_csr_mode_change(bst_csr_mode_change),
      .csr_all_now_us     (csr_all_now_us)
  );

  bnh_ingress #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_ingress (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .cfg                (cfg),
      .now_us             (csr_all_now_us),
      .frag_units_m1      (bst_ing_frag_units_m1),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tkeep       (s_axis_tkeep),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tuser       (s_axis_tuser),
      .buf_ing_free_valid (buf_ing_free_valid),
      .buf_ing_free_blk   (buf_ing_free_blk),
      .ing_buf_free_pop   (ing_buf_free_pop),
      .ing_buf_wr_valid   (ing_buf_wr_valid),
      .ing_buf_wr_addr    (ing_buf_wr_addr),
      .ing_buf_wr_data    (ing_buf_wr_data),
      .buf_ing_wr_ready   (buf_ing_wr_ready),
      .ing_buf_link_valid (ing_buf_link_valid),
      .ing_buf_link_from  (ing_buf_link_from),
      .ing_buf_link_to    (ing_buf_link_to),
      .buf_ing_link_ready (buf_ing_link_ready),
      .ing_buf_desc_valid (ing_buf_desc_valid),
      .ing_buf_desc       (ing_buf_desc),
      .buf_ing_desc_ready (buf_ing_desc_ready),
      .ing_buf_drop_valid (ing_buf_drop_valid),
      .ing_buf_drop_handle(ing_buf_drop_handle),
      .buf_ing_drop_ready (buf_ing_drop_ready),
      .buf_ing_freed_valid(buf_ing_freed_valid),
      .buf_ing_freed_cls  (buf_ing_freed_cls),
      .buf_ing_freed_nblk (buf_ing_freed_nblk),
      .ing_bst_head_valid (ing_bst_head_valid),
      .ing_bst_head_nblk  (ing_bst_head_nblk),
      .bst_ing_class_ok   (bst_ing_class_ok),
      .ing_bst_new_valid  (ing_bst_new_valid),
      .ing_bst_new        (ing_bst_new),
      .bst_ing_new_take   (bst_ing_new_take),
      .bst_ing_flush      (bst_ing_flush),
      .bst_ing_linkup     (bst_all_linkup),
      .ing_csr_cnt        (ing_csr_cnt)
  );

  bnh_txbuf #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_txbuf (
      .clk                 (clk),
      .rst_n               (rst_core_n),
      .cfg                 (cfg),
      .now_us              (csr_all_now_us),
      .buf_ing_free_valid  (buf_ing_free_valid),
      .buf_ing_free_blk    (buf_ing_free_blk),
      .ing_buf_free_pop    (ing_buf_free_pop),
      .ing_buf_wr_valid    (ing_buf_wr_valid),
      .ing_buf_wr_addr     (ing_buf_wr_addr),
      .ing_buf_wr_data     (ing_buf_wr_data),
      .buf_ing_wr_ready    (buf_ing_wr_ready),
      .ing_buf_link_valid  (ing_buf_link_valid),
      .ing_buf_link_from   (ing_buf_link_from),
      .ing_buf_link_to     (ing_buf_link_to),
      .buf_ing_link_ready  (buf_ing_link_ready),
      .ing_buf_desc_valid  (ing_buf_desc_valid),
      .ing_buf_desc        (ing_buf_desc),
      .buf_ing_desc_ready  (buf_ing_desc_ready),
      .ing_buf_drop_valid  (ing_buf_drop_valid),
      .ing_buf_drop_handle (ing_buf_drop_handle),
      .buf_ing_drop_ready  (buf_ing_drop_ready),
      .buf_ing_freed_valid (buf_ing_freed_valid),
      .buf_ing_freed_cls   (buf_ing_freed_cls),
      .buf_ing_freed_nblk  (buf_ing_freed_nblk),
      .bst_buf_bind_valid  (bst_buf_bind_valid),
      .bst_buf_bind        (bst_buf_bind),
      .buf_bst_rtx_valid   (buf_bst_rtx_valid),
      .buf_bst_rtx_idle    (buf_bst_rtx_idle),
      .buf_bst_scan_start  (buf_bst_scan_start),
      .buf_bst_rtx         (buf_bst_rtx),
      .bst_buf_rtx_take    (bst_buf_rtx_take),
      .bst_buf_burst_start (bst_buf_burst_start),
      .bst_buf_fetch_valid (bst_buf_fetch_valid),
      .bst_buf_fetch       (bst_buf_fetch),
      .buf_bst_fetch_ready (buf_bst_fetch_ready),
      .buf_bst_data_valid  (buf_bst_data_valid),
      .buf_bst_data        (buf_bst_data),
      .buf_bst_data_last   (buf_bst_data_last),
      .bst_buf_data_ready  (bst_buf_data_ready),
      .buf_bst_oldest_seq  (buf_bst_oldest_seq),
      .buf_bst_drain       (buf_bst_drain),
      .bst_buf_next_seq    (bst_buf_next_seq),
      .bst_buf_linkdown    (bst_all_linkdown),
      .ack_buf_peer_valid  (ack_buf_peer_valid),
      .ack_buf_peer        (ack_buf_peer),
      .buf_ack_pbm_rd_en   (buf_ack_pbm_rd_en),
      .buf_ack_pbm_rd_addr (buf_ack_pbm_rd_addr),
      .ack_buf_pbm_rd_data (ack_buf_pbm_rd_data),
      .buf_ack_scan_busy   (buf_ack_scan_busy),
      .hqt_buf_list_ready  (hqt_buf_list_ready),
      .buf_hqt_held_rd_en  (buf_hqt_held_rd_en),
      .buf_hqt_held_rd_addr(buf_hqt_held_rd_addr),
      .hqt_buf_held_rd_data(hqt_buf_held_rd_data),
      .buf_csr_cnt         (buf_csr_cnt)
  );

  bnh_burst #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_burst (
      .clk                   (clk),
      .rst_n                 (rst_core_n),
      .cfg                   (cfg),
      .bst_csr_link_state    (bst_csr_link_state),
      .bst_csr_epoch         (bst_csr_epoch),
      .bst_csr_tx_mode       (bst_csr_tx_mode),
      .bst_csr_mode_change   (bst_csr_mode_change),
      .bst_all_linkup        (bst_all_linkup),
      .bst_all_linkdown      (bst_all_linkdown),
      .bst_all_linked        (bst_all_linked),
      .bst_all_epoch         (bst_all_epoch),
      .bst_all_harq          (bst_all_harq),
      .bst_hrx_harq          (bst_hrx_harq),
      .ing_bst_head_valid    (ing_bst_head_valid),
      .ing_bst_head_nblk     (ing_bst_head_nblk),
      .bst_ing_class_ok      (bst_ing_class_ok),
      .ing_bst_new_valid     (ing_bst_new_valid),
      .ing_bst_new           (ing_bst_new),
      .bst_ing_new_take      (bst_ing_new_take),
      .bst_ing_flush         (bst_ing_flush),
      .bst_ing_frag_units_m1 (bst_ing_frag_units_m1),
      .bst_buf_bind_valid    (bst_buf_bind_valid),
      .bst_buf_bind          (bst_buf_bind),
      .buf_bst_rtx_valid     (buf_bst_rtx_valid),
      .buf_bst_rtx_idle      (buf_bst_rtx_idle),
      .buf_bst_scan_start    (buf_bst_scan_start),
      .buf_bst_rtx           (buf_bst_rtx),
      .bst_buf_rtx_take      (bst_buf_rtx_take),
      .bst_buf_burst_start   (bst_buf_burst_start),
      .bst_buf_fetch_valid   (bst_buf_fetch_valid),
      .bst_buf_fetch         (bst_buf_fetch),
      .buf_bst_fetch_ready   (buf_bst_fetch_ready),
      .buf_bst_data_valid    (buf_bst_data_valid),
      .buf_bst_data          (buf_bst_data),
      .buf_bst_data_last     (buf_bst_data_last),
      .bst_buf_data_ready    (bst_buf_data_ready),
      .buf_bst_oldest_seq    (buf_bst_oldest_seq),
      .buf_bst_drain         (buf_bst_drain),
      .bst_buf_next_seq      (bst_buf_next_seq),
      .ack_bst_sec_valid     (ack_bst_sec_valid),
      .ack_bst_sec_current   (ack_bst_sec_current),
      .ack_bst_sec_len       (ack_bst_sec_len),
      .bst_ack_sec_rd_en     (bst_ack_sec_rd_en),
      .bst_ack_sec_rd_addr   (bst_ack_sec_rd_addr),
      .ack_bst_sec_rd_data   (ack_bst_sec_rd_data),
      .bst_ack_sec_taken     (bst_ack_sec_taken),
      .bst_ack_sec_hold      (bst_ack_sec_hold),
      .ack_bst_peer_done     (ack_bst_peer_done),
      .ack_bst_peer_ok       (ack_bst_peer_ok),
      .ack_bst_peer_type     (ack_bst_peer_type),
      .ack_bst_peer_epoch    (ack_bst_peer_epoch),
      .ack_bst_peer_freed    (ack_bst_peer_freed),
      .ack_bst_peer_caps     (ack_bst_peer_caps),
      .hrx_bst_hdr_valid     (hrx_hdr_valid),
      .hrx_bst_hdr_ok        (hrx_hdr_ok),
      .hrx_bst_hdr           (hrx_hdr),
      .hrx_bst_rx_active     (hrx_rx_active),
      .hrx_bst_rx_end        (hrx_rx_end),
      .la_bst_req_mode       (la_bst_req_mode),
      .la_bst_req_frag       (la_bst_req_frag),
      .bst_enc_valid         (bst_enc_valid),
      .enc_bst_ready         (enc_bst_ready),
      .bst_enc_data          (bst_enc_data),
      .bst_enc_first         (bst_enc_first),
      .bst_enc_last          (bst_enc_last),
      .bst_enc_last_bytes    (bst_enc_last_bytes),
      .bst_enc_mode          (bst_enc_mode),
      .enc_bst_tx_end        (enc_bst_tx_end),
      .bst_hqt_burst_sent    (bst_hqt_burst_sent),
      .bst_hqt_sent_num      (bst_hqt_sent_num),
      .bst_hqt_sent_epoch    (bst_hqt_sent_epoch),
      .hqt_bst_ir_count_valid(hqt_bst_ir_count_valid),
      .hqt_bst_ir_count      (hqt_bst_ir_count),
      .bst_hqt_ir_take       (bst_hqt_ir_take),
      .bst_hqt_ir_take_count (bst_hqt_ir_take_count),
      .hqt_bst_ir_valid      (hqt_bst_ir_valid),
      .hqt_bst_ir_data       (hqt_bst_ir_data),
      .hqt_bst_ir_last       (hqt_bst_ir_last),
      .bst_hqt_ir_ready      (bst_hqt_ir_ready),
      .hqr_bst_req_valid     (hqr_bst_req_valid),
      .hqr_bst_req_len       (hqr_bst_req_len),
      .bst_hqr_req_rd_en     (bst_hqr_req_rd_en),
      .bst_hqr_req_rd_addr   (bst_hqr_req_rd_addr),
      .hqr_bst_req_rd_data   (hqr_bst_req_rd_data),
      .bst_hqr_req_taken     (bst_hqr_req_taken),
      .bst_hqr_req_hold      (bst_hqr_req_hold),
      .bst_csr_cnt           (bst_csr_cnt)
  );

  bnh_irs_enc #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_irs_enc (
      .clk               (clk),
      .rst_n             (rst_core_n),
      .bst_enc_valid     (bst_enc_valid),
      .enc_bst_ready     (enc_bst_ready),
      .bst_enc_data      (bst_enc_data),
      .bst_enc_first     (bst_enc_first),
      .bst_enc_last      (bst_enc_last),
      .bst_enc_last_bytes(bst_enc_last_bytes),
      .bst_enc_mode      (bst_enc_mode),
      .bb_tx_valid       (bb_tx_valid),
      .bb_tx_ready       (bb_tx_ready),
      .bb_tx_data        (bb_tx_data),
      .bb_tx_first       (bb_tx_first),
      .bb_tx_last        (bb_tx_last),
      .hqt_enc_en        (hqt_enc_en),
      .enc_hqt_valid     (enc_hqt_valid),
      .enc_hqt_values    (enc_hqt_values)
  );

  assign enc_bst_tx_end = bb_tx_valid & bb_tx_ready & bb_tx_last;

  bnh_hdr_rx u_hdr_rx (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .cfg              (cfg),
      .bb_rx_valid      (bb_rx_valid),
      .bb_rx_data       (bb_rx_data),
      .bb_rx_first      (bb_rx_first),
      .bb_rx_last       (bb_rx_last),
      .hrx_dec_valid    (hrx_dec_valid),
      .hrx_dec_data     (hrx_dec_data),
      .hrx_dec_first    (hrx_dec_first),
      .hrx_dec_last     (hrx_dec_last),
      .hrx_dec_trunc    (hrx_dec_trunc),
      .hrx_dec_mode     (hrx_dec_mode),
      .dec_hrx_valid    (dec_rxc_valid),
      .dec_hrx_last     (dec_rxc_last),
      .hrx_hdr_valid    (hrx_hdr_valid),
      .hrx_hdr_ok       (hrx_hdr_ok),
      .hrx_hdr          (hrx_hdr),
      .hrx_rx_active    (hrx_rx_active),
      .hrx_rx_end       (hrx_rx_end),
      .hrx_rx_end_region(hrx_rx_end_region),
      .hrx_rx_end_mode  (hrx_rx_end_mode),
      .hrx_rx_end_bits  (hrx_rx_end_bits),
      .hrx_region_valid (hrx_region_valid),
      .hrx_region_hdr   (hrx_region_hdr),
      .hrx_region_cut   (hrx_region_cut),
      .hrx_csr_rx_mode  (hrx_csr_rx_mode),
      .bst_hrx_harq     (bst_hrx_harq),
      .hrx_hqr_start    (hrx_hqr_start),
      .hrx_hqr_hdr      (hrx_hqr_hdr),
      .hrx_csr_cnt      (hrx_csr_cnt)
  );

  bnh_irs_dec #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_irs_dec (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .hrx_dec_valid      (hrx_dec_valid),
      .hrx_dec_data       (hrx_dec_data),
      .hrx_dec_first      (hrx_dec_first),
      .hrx_dec_last       (hrx_dec_last),
      .hrx_dec_trunc      (hrx_dec_trunc),
      .hrx_dec_mode       (hrx_dec_mode),
      .hqr_dec_en         (bst_all_harq),
      .hqr_dec_limit      (hqr_dec_limit),
      .dec_rxc_valid      (dec_rxc_valid),
      .dec_rxc_data       (dec_rxc_data),
      .dec_rxc_fail       (dec_rxc_fail),
      .dec_rxc_first      (dec_rxc_first),
      .dec_rxc_last       (dec_rxc_last),
      .dec_la_stat_valid  (dec_la_stat_valid),
      .dec_la_stat        (dec_la_stat),
      .dec_csr_cnt        (dec_csr_cnt),
      .dec_rxc_suspect    (dec_rxc_suspect),
      .dec_rxc_kept       (dec_rxc_kept),
      .dec_hqr_valid      (dec_hqr_valid),
      .dec_hqr_cw         (dec_hqr_cw),
      .dec_hqr_kept_inc   (dec_hqr_kept_inc),
      .dec_hqr_notkept_inc(dec_hqr_notkept_inc)
  );

  bnh_rxchk #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_rxchk (
      .clk                  (clk),
      .rst_n                (rst_core_n),
      .cfg                  (cfg),
      .bst_rxc_linkup       (bst_all_linkup),
      .bst_rxc_linkdown     (bst_all_linkdown),
      .bst_rxc_linked       (bst_all_linked),
      .bst_rxc_epoch        (bst_all_epoch),
      .hrx_rxc_hdr_valid    (hrx_hdr_valid),
      .hrx_rxc_hdr_ok       (hrx_hdr_ok),
      .hrx_rxc_region_valid (hrx_region_valid),
      .hrx_rxc_region_hdr   (hrx_region_hdr),
      .hrx_rxc_region_cut   (hrx_region_cut),
      .hrx_rxc_rx_end       (hrx_rx_end),
      .hrx_rxc_rx_region    (hrx_rx_end_region),
      .hrx_rxc_rx_mode      (hrx_rx_end_mode),
      .hrx_rxc_rx_bits      (hrx_rx_end_bits),
      .dec_rxc_valid        (dec_rxc_valid),
      .dec_rxc_data         (dec_rxc_data),
      .dec_rxc_fail         (dec_rxc_fail),
      .dec_rxc_first        (dec_rxc_first),
      .dec_rxc_last         (dec_rxc_last),
      .dec_rxc_kept         (dec_rxc_kept),
      .dec_rxc_suspect      (dec_rxc_suspect),
      .bst_all_harq         (bst_all_harq),
      .bst_rxc_sec_taken    (bst_hqr_req_taken),
      .rxc_hqr_hold_valid   (rxc_hqr_hold_valid),
      .rxc_hqr_hold         (rxc_hqr_hold),
      .hqr_rxc_hold_room    (hqr_rxc_hold_room),
      .rxc_hqr_ir_valid     (rxc_hqr_ir_valid),
      .rxc_hqr_ir_entry     (rxc_hqr_ir_entry),
      .rxc_hqr_ir_end       (rxc_hqr_ir_end),
      .rxc_hqr_ack_hdr_ok   (rxc_hqr_ack_hdr_ok),
      .hqr_rxc_held_rd_en   (hqr_rxc_held_rd_en),
      .hqr_rxc_held_rd_addr (hqr_rxc_held_rd_addr),
      .rxc_hqr_held_rd_gnt  (rxc_hqr_held_rd_gnt),
      .rxc_hqr_held_rd_data (rxc_hqr_held_rd_data),
      .hqr_rxc_verdict_valid(hqr_rxc_verdict_valid),
      .hqr_rxc_verdict      (hqr_rxc_verdict),
      .rxc_hqr_verdict_ready(rxc_hqr_verdict_ready),
      .rxc_ror_verdict_hold (rxc_ror_verdict_hold),
      .rxc_ror_late_valid   (rxc_ror_late_valid),
      .rxc_ror_late         (rxc_ror_late),
      .ror_rxc_late_ready   (ror_rxc_late_ready),
      .ror_rxc_hold_ok      (ror_rxc_hold_ok),
      .rxc_ror_frag_valid   (rxc_ror_frag_valid),
      .rxc_ror_frag         (rxc_ror_frag),
      .rxc_ror_data_valid   (rxc_ror_data_valid),
      .rxc_ror_data         (rxc_ror_data),
      .rxc_ror_data_last    (rxc_ror_data_last),
      .rxc_ror_verdict_valid(rxc_ror_verdict_valid),
      .rxc_ror_verdict_ok   (rxc_ror_verdict_ok),
      .rxc_ror_skip_valid   (rxc_ror_skip_valid),
      .rxc_ror_skip         (rxc_ror_skip),
      .ror_rxc_free_blks    (ror_rxc_free_blks),
      .ack_rxc_bm_rd_en     (ack_rxc_bm_rd_en),
      .ack_rxc_bm_rd_addr   (ack_rxc_bm_rd_addr),
      .rxc_ack_bm_rd_gnt    (rxc_ack_bm_rd_gnt),
      .rxc_ack_bm_rd_data   (rxc_ack_bm_rd_data),
      .rxc_ack_base         (rxc_ack_base),
      .rxc_ack_end          (rxc_ack_end),
      .rxc_hqr_held_end     (rxc_hqr_held_end),
      .rxc_ack_done         (rxc_ack_done),
      .rxc_la_valid         (rxc_la_valid),
      .rxc_la_hdr_ok        (rxc_la_hdr_ok),
      .rxc_la_mode          (rxc_la_mode),
      .rxc_la_hdr_bits      (rxc_la_hdr_bits),
      .rxc_la_frags         (rxc_la_frags),
      .rxc_la_frags_failed  (rxc_la_frags_failed),
      .rxc_csr_cnt          (rxc_csr_cnt)
  );

  bnh_reorder #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_reorder (
      .clk                  (clk),
      .rst_n                (rst_core_n),
      .cfg                  (cfg),
      .bst_ror_linkup       (bst_all_linkup),
      .bst_ror_linkdown     (bst_all_linkdown),
      .rxc_ror_frag_valid   (rxc_ror_frag_valid),
      .rxc_ror_frag         (rxc_ror_frag),
      .rxc_ror_data_valid   (rxc_ror_data_valid),
      .rxc_ror_data         (rxc_ror_data),
      .rxc_ror_data_last    (rxc_ror_data_last),
      .rxc_ror_verdict_valid(rxc_ror_verdict_valid),
      .rxc_ror_verdict_ok   (rxc_ror_verdict_ok),
      .rxc_ror_verdict_hold (rxc_ror_verdict_hold),
      .rxc_ror_late_valid   (rxc_ror_late_valid),
      .rxc_ror_late         (rxc_ror_late),
      .ror_rxc_late_ready   (ror_rxc_late_ready),
      .hqr_ror_patch_valid  (hqr_ror_patch_valid),
      .hqr_ror_patch_addr   (hqr_ror_patch_addr),
      .hqr_ror_patch_mask   (hqr_ror_patch_mask),
      .hqr_ror_patch_xor    (hqr_ror_patch_xor),
      .ror_hqr_patch_ready  (ror_hqr_patch_ready),
      .rxc_ror_skip_valid   (rxc_ror_skip_valid),
      .rxc_ror_skip         (rxc_ror_skip),
      .ror_rxc_free_blks    (ror_rxc_free_blks),
      .ror_rxc_hold_ok      (ror_rxc_hold_ok),
      .ror_ack_freed        (ror_ack_freed),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tkeep         (m_axis_tkeep),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .ror_csr_cnt          (ror_csr_cnt)
  );

  bnh_ack #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_ack (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .cfg                (cfg),
      .bst_ack_linkup     (bst_all_linkup),
      .bst_ack_linkdown   (bst_all_linkdown),
      .bst_ack_linked     (bst_all_linked),
      .bst_ack_epoch      (bst_all_epoch),
      .hrx_ack_region_hdr (hrx_region_hdr),
      .hrx_ack_rx_end     (hrx_rx_end),
      .dec_ack_valid      (dec_rxc_valid),
      .dec_ack_data       (dec_rxc_data),
      .dec_ack_fail       (dec_rxc_fail),
      .dec_ack_first      (dec_rxc_first),
      .dec_ack_last       (dec_rxc_last),
      .ack_rxc_bm_rd_en   (ack_rxc_bm_rd_en),
      .ack_rxc_bm_rd_addr (ack_rxc_bm_rd_addr),
      .rxc_ack_bm_rd_gnt  (rxc_ack_bm_rd_gnt),
      .rxc_ack_bm_rd_data (rxc_ack_bm_rd_data),
      .rxc_ack_base       (rxc_ack_base),
      .rxc_ack_end        (rxc_ack_end),
      .rxc_ack_done       (rxc_ack_done),
      .ror_ack_freed      (ror_ack_freed),
      .ack_bst_sec_valid  (ack_bst_sec_valid),
      .ack_bst_sec_current(ack_bst_sec_current),
      .ack_bst_sec_len    (ack_bst_sec_len),
      .bst_ack_sec_rd_en  (bst_ack_sec_rd_en),
      .bst_ack_sec_rd_addr(bst_ack_sec_rd_addr),
      .ack_bst_sec_rd_data(ack_bst_sec_rd_data),
      .bst_ack_sec_taken  (bst_ack_sec_taken),
      .bst_ack_sec_hold   (bst_ack_sec_hold),
      .ack_bst_peer_done  (ack_bst_peer_done),
      .ack_bst_peer_ok    (ack_bst_peer_ok),
      .ack_bst_peer_type  (ack_bst_peer_type),
      .ack_bst_peer_epoch (ack_bst_peer_epoch),
      .ack_bst_peer_freed (ack_bst_peer_freed),
      .ack_bst_peer_caps  (ack_bst_peer_caps),
      .ack_buf_peer_valid (ack_buf_peer_valid),
      .ack_buf_peer       (ack_buf_peer),
      .buf_ack_pbm_rd_en  (buf_ack_pbm_rd_en),
      .buf_ack_pbm_rd_addr(buf_ack_pbm_rd_addr),
      .ack_buf_pbm_rd_data(ack_buf_pbm_rd_data),
      .buf_ack_scan_busy  (buf_ack_scan_busy),
      .ack_la_fail        (ack_la_fail),
      .ack_csr_lat_valid  (ack_csr_lat_valid),
      .ack_csr_lat        (ack_csr_lat),
      .ack_csr_cnt        (ack_csr_cnt)
  );

  bnh_harq_tx #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_harq_tx (
      .clk                   (clk),
      .rst_n                 (rst_core_n),
      .bst_hqt_en            (bst_all_harq),
      .bst_all_linkdown      (bst_all_linkdown),
      .bst_all_epoch         (bst_all_epoch),
      .hqt_enc_en            (hqt_enc_en),
      .bst_hqt_burst_sent    (bst_hqt_burst_sent),
      .bst_hqt_sent_num      (bst_hqt_sent_num),
      .bst_hqt_sent_epoch    (bst_hqt_sent_epoch),
      .enc_hqt_valid         (enc_hqt_valid),
      .enc_hqt_values        (enc_hqt_values),
      .hrx_hqt_region_hdr    (hrx_region_hdr),
      .dec_hqt_valid         (dec_rxc_valid),
      .dec_hqt_data          (dec_rxc_data),
      .dec_hqt_fail          (dec_rxc_fail),
      .dec_hqt_first         (dec_rxc_first),
      .dec_hqt_last          (dec_rxc_last),
      .hqt_buf_list_ready    (hqt_buf_list_ready),
      .buf_hqt_held_rd_en    (buf_hqt_held_rd_en),
      .buf_hqt_held_rd_addr  (buf_hqt_held_rd_addr),
      .hqt_buf_held_rd_data  (hqt_buf_held_rd_data),
      .hqt_bst_ir_count_valid(hqt_bst_ir_count_valid),
      .hqt_bst_ir_count      (hqt_bst_ir_count),
      .bst_hqt_ir_take       (bst_hqt_ir_take),
      .bst_hqt_ir_take_count (bst_hqt_ir_take_count),
      .hqt_bst_ir_valid      (hqt_bst_ir_valid),
      .hqt_bst_ir_data       (hqt_bst_ir_data),
      .hqt_bst_ir_last       (hqt_bst_ir_last),
      .bst_hqt_ir_ready      (bst_hqt_ir_ready)
  );

  bnh_harq_rx #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_harq_rx (
      .clk                  (clk),
      .rst_n                (rst_core_n),
      .bst_all_harq         (bst_all_harq),
      .bst_all_linkdown     (bst_all_linkdown),
      .hrx_hqr_start        (hrx_hqr_start),
      .hrx_hqr_hdr          (hrx_hqr_hdr),
      .hrx_hqr_hdr_valid    (hrx_hdr_valid),
      .hrx_hqr_hdr_ok       (hrx_hdr_ok),
      .hrx_hqr_end          (hrx_rx_end),
      .hrx_hqr_end_region   (hrx_rx_end_region),
      .hqr_dec_limit        (hqr_dec_limit),
      .dec_hqr_valid        (dec_hqr_valid),
      .dec_hqr_cw           (dec_hqr_cw),
      .dec_hqr_kept_inc     (dec_hqr_kept_inc),
      .dec_hqr_notkept_inc  (dec_hqr_notkept_inc),
      .rxc_hqr_hold_valid   (rxc_hqr_hold_valid),
      .rxc_hqr_hold         (rxc_hqr_hold),
      .hqr_rxc_hold_room    (hqr_rxc_hold_room),
      .rxc_hqr_ir_valid     (rxc_hqr_ir_valid),
      .rxc_hqr_ir_entry     (rxc_hqr_ir_entry),
      .rxc_hqr_ir_end       (rxc_hqr_ir_end),
      .rxc_hqr_ack_done     (rxc_ack_done),
      .rxc_hqr_ack_hdr_ok   (rxc_hqr_ack_hdr_ok),
      .rxc_hqr_ack_base     (rxc_ack_base),
      .rxc_hqr_ack_end      (rxc_hqr_held_end),
      .hqr_rxc_held_rd_en   (hqr_rxc_held_rd_en),
      .hqr_rxc_held_rd_addr (hqr_rxc_held_rd_addr),
      .rxc_hqr_held_rd_gnt  (rxc_hqr_held_rd_gnt),
      .rxc_hqr_held_rd_data (rxc_hqr_held_rd_data),
      .hqr_bst_req_valid    (hqr_bst_req_valid),
      .hqr_bst_req_len      (hqr_bst_req_len),
      .bst_hqr_req_rd_en    (bst_hqr_req_rd_en),
      .bst_hqr_req_rd_addr  (bst_hqr_req_rd_addr),
      .hqr_bst_req_rd_data  (hqr_bst_req_rd_data),
      .bst_hqr_req_taken    (bst_hqr_req_taken),
      .bst_hqr_req_hold     (bst_hqr_req_hold),
      .hqr_rxc_verdict_valid(hqr_rxc_verdict_valid),
      .hqr_rxc_verdict      (hqr_rxc_verdict),
      .rxc_hqr_verdict_ready(rxc_hqr_verdict_ready),
      .hqr_ror_patch_valid  (hqr_ror_patch_valid),
      .hqr_ror_patch_addr   (hqr_ror_patch_addr),
      .hqr_ror_patch_mask   (hqr_ror_patch_mask),
      .hqr_ror_patch_xor    (hqr_ror_patch_xor),
      .ror_hqr_patch_ready  (ror_hqr_patch_ready),
      .hqr_csr_cnt          (hqr_csr_cnt)
  );

  bnh_la u_la (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .cfg                (cfg),
      .bst_la_linkup      (bst_all_linkup),
      .dec_la_stat_valid  (dec_la_stat_valid),
      .dec_la_stat        (dec_la_stat),
      .rxc_la_valid       (rxc_la_valid),
      .rxc_la_hdr_ok      (rxc_la_hdr_ok),
      .rxc_la_mode        (rxc_la_mode),
      .rxc_la_hdr_bits    (rxc_la_hdr_bits),
      .rxc_la_frags       (rxc_la_frags),
      .rxc_la_frags_failed(rxc_la_frags_failed),
      .ack_la_fail        (ack_la_fail),
      .la_bst_req_mode    (la_bst_req_mode),
      .la_bst_req_frag    (la_bst_req_frag)
  );

endmodule
