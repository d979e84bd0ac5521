// HARQ receiver: kept store, replay, patches, held queue, CRC verdicts and the request section.
module bnh_harq_rx
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES  = BUF_BYTES_MAX,
    parameter  int unsigned IRS_DEPTH  = IRS_DEPTH_MAX,
    localparam int unsigned PAY_BEAT_W = LEN_W - BEAT_W_LOG
) (
    input logic clk,
    input logic rst_n,

    // Link
    input logic bst_all_harq,
    input logic bst_all_linkdown,

    // Bursts heard with a decoded header
    input logic       hrx_hqr_start,
    input burst_hdr_t hrx_hqr_hdr,

    // Every burst heard: header decisions and ends
    input logic hrx_hqr_hdr_valid,
    input logic hrx_hqr_hdr_ok,
    input logic hrx_hqr_end,
    input logic hrx_hqr_end_region, // with end: the burst sent a region to the decoder

    // Decoder
    output logic     [  KEEP_CNT_W-1:0] hqr_dec_limit,
    input  logic                        dec_hqr_valid,
    input  keep_cw_t                    dec_hqr_cw,
    /* verilator lint_off UNUSEDSIGNAL */
    // Counter 36 counts what the kept store takes, which a link-down can cut short
    input  logic     [BLK_CW_CNT_W-1:0] dec_hqr_kept_inc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [BLK_CW_CNT_W-1:0] dec_hqr_notkept_inc,

    // Receive check: holds, IR entries, ACK section built, held bitmap
    input  logic                             rxc_hqr_hold_valid,
    input  hold_rec_t                        rxc_hqr_hold,
    output logic                             hqr_rxc_hold_room,
    input  logic                             rxc_hqr_ir_valid,
    input  logic      [IR_ENTRY_BYTES*8-1:0] rxc_hqr_ir_entry,
    input  logic                             rxc_hqr_ir_end,
    input  logic                             rxc_hqr_ack_done,
    input  logic                             rxc_hqr_ack_hdr_ok,
    input  logic      [           SEQ_W-1:0] rxc_hqr_ack_base,
    input  logic      [           SEQ_W-1:0] rxc_hqr_ack_end,
    output logic                             hqr_rxc_held_rd_en,
    output logic      [                 7:0] hqr_rxc_held_rd_addr,
    input  logic                             rxc_hqr_held_rd_gnt,
    input  logic      [                63:0] rxc_hqr_held_rd_data,

    // Request section to the planner
    output logic              hqr_bst_req_valid,
    output logic [      15:0] hqr_bst_req_len,
    input  logic              bst_hqr_req_rd_en,
    input  logic [       6:0] bst_hqr_req_rd_addr,
    output logic [BEAT_W-1:0] hqr_bst_req_rd_data,
    input  logic              bst_hqr_req_taken,
    input  logic              bst_hqr_req_hold,

    // Late verdicts
    output logic          hqr_rxc_verdict_valid,
    output harq_verdict_t hqr_rxc_verdict,
    input  logic          rxc_hqr_verdict_ready,

    // Payload patches to the reorder store
    output logic                         hqr_ror_patch_valid,
    output patch_addr_t                  hqr_ror_patch_addr,
    output logic        [BEAT_BYTES-1:0] hqr_ror_patch_mask,
    output logic        [    BEAT_W-1:0] hqr_ror_patch_xor,
    input  logic                         ror_hqr_patch_ready,

    // Counters 36, 37, 42, 43 and 44
    output cnt_inc_t hqr_csr_cnt
);

  // KEPT STORE AND REPLAY
  logic                        kept_patch_valid;
  logic                        patch_kept_ready;
  logic                        kept_patch_done;
  logic                        kept_patch_failed;
  logic      [  IRS_BLK_W-1:0] kept_patch_block;
  logic      [ LANE_IDX_W-1:0] kept_patch_lane;
  logic      [            7:0] kept_patch_slot;
  logic      [            7:0] kept_patch_value;
  logic                        kept_replay_end;
  logic                        kept_ir_accept;
  logic                        kept_ir_reject;
  logic                        kept_held_alloc_valid;
  logic                        kept_held_alloc_bank;
  logic                        kept_held_feed_start;
  logic                        kept_held_feed_bank;
  logic                        kept_held_feed_none;
  logic                        held_kept_feed_hold;
  logic                        held_kept_span_valid;
  logic                        held_kept_span_bank;
  logic      [ BYTE_CNT_W-1:0] held_kept_span_offset;
  logic      [      LEN_W-1:0] held_kept_span_len_m1;
  logic                        kept_done_taken;
  fec_mode_e                   kept_patch_mode;
  logic                        kept_cnt_cw_kept;

  /* verilator lint_off UNUSEDSIGNAL */
  logic      [BURST_NUM_W-1:0] kept_replay_burst_num;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_harq_kept #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_kept (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_hqr_en              (bst_all_harq),
      .ctl_hqr_linkdown        (bst_all_linkdown),
      .hdr_hqr_start           (hrx_hqr_start),
      .hdr_hqr_data            (hrx_hqr_hdr.btype == BURST_DATA),
      .hdr_hqr_burst_num       (hrx_hqr_hdr.burst_num),
      .hdr_hqr_mode            (hrx_hqr_hdr.mode),
      .hdr_hqr_hdr_valid       (hrx_hqr_hdr_valid),
      .hdr_hqr_hdr_ok          (hrx_hqr_hdr_ok),
      .hdr_hqr_end             (hrx_hqr_end),
      .hdr_hqr_end_region      (hrx_hqr_end_region),
      .hqr_dec_limit           (hqr_dec_limit),
      .dec_hqr_valid           (dec_hqr_valid),
      .dec_hqr_cw              (dec_hqr_cw),
      .hqr_cnt_cw_kept         (kept_cnt_cw_kept),
      .hld_hqr_span_valid      (held_kept_span_valid),
      .hld_hqr_span_bank       (held_kept_span_bank),
      .hld_hqr_span_offset     (held_kept_span_offset),
      .hld_hqr_span_len_m1     (held_kept_span_len_m1),
      .rxc_hqr_ir_valid        (rxc_hqr_ir_valid),
      .rxc_hqr_ir_entry        (rxc_hqr_ir_entry),
      .rxc_hqr_ir_end          (rxc_hqr_ir_end),
      .hqr_cnt_ir_accept       (kept_ir_accept),
      .hqr_cnt_ir_reject       (kept_ir_reject),
      .hqr_ptc_valid           (kept_patch_valid),
      .ptc_hqr_ready           (patch_kept_ready),
      .hqr_ptc_done            (kept_patch_done),
      .hqr_ptc_failed          (kept_patch_failed),
      .hqr_ptc_block           (kept_patch_block),
      .hqr_ptc_lane            (kept_patch_lane),
      .hqr_ptc_slot            (kept_patch_slot),
      .hqr_ptc_value           (kept_patch_value),
      .hqr_ptc_mode            (kept_patch_mode),
      .hqr_ptc_replay_end      (kept_replay_end),
      .hqr_ptc_replay_burst_num(kept_replay_burst_num),
      .hqr_hld_alloc_valid     (kept_held_alloc_valid),
      .hqr_hld_alloc_bank      (kept_held_alloc_bank),
      .hqr_hld_feed_start      (kept_held_feed_start),
      .hqr_hld_feed_bank       (kept_held_feed_bank),
      .hqr_hld_feed_none       (kept_held_feed_none),
      .hld_hqr_feed_hold       (held_kept_feed_hold)
  );

  assign kept_done_taken = kept_patch_valid && patch_kept_ready && kept_patch_done;

  // PATCH MAPPER
  logic                       hold_patch_valid;
  logic                       hold_patch_bank;
  logic      [HELD_IDX_W-1:0] hold_patch_idx;
  logic      [BYTE_CNT_W-1:0] hold_patch_offset;
  logic      [     LEN_W-1:0] hold_patch_len_m1;
  logic                       clear_patch_valid;
  logic                       clear_patch_bank;
  logic                       start_patch_valid;
  logic                       start_patch_bank;
  logic                       patch_crc_valid;
  logic                       crc_patch_ready;
  logic      [HELD_IDX_W-1:0] patch_crc_idx;
  logic      [     LEN_W-1:0] patch_crc_len_m1;
  logic                       patch_crc_trailer;
  logic      [     LEN_W-1:0] patch_crc_offset;
  logic      [           7:0] patch_crc_value;
  logic                       patch_ro_valid;
  logic                       ro_patch_ready;
  logic      [HELD_IDX_W-1:0] patch_ro_idx;
  logic      [PAY_BEAT_W-1:0] patch_ro_beat;
  logic      [BEAT_BYTES-1:0] patch_ro_mask;
  logic      [    BEAT_W-1:0] patch_ro_xor;
  logic                       patch_done_valid;
  logic                       done_patch_ready;
  logic                       patch_done_failed;
  logic                       patch_done_hit;
  logic      [HELD_IDX_W-1:0] patch_done_first;
  logic      [HELD_IDX_W-1:0] patch_done_last;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                       hold_patch_ready;
  fec_mode_e                  patch_done_mode;
  logic      [ IRS_BLK_W-1:0] patch_done_block;
  logic      [LANE_IDX_W-1:0] patch_done_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_harq_patch #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_patch (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold_patch_valid (hold_patch_valid),
      .patch_hold_ready (hold_patch_ready),
      .hold_patch_bank  (hold_patch_bank),
      .hold_patch_idx   (hold_patch_idx),
      .hold_patch_offset(hold_patch_offset),
      .hold_patch_len_m1(hold_patch_len_m1),
      .clear_patch_valid(clear_patch_valid),
      .clear_patch_bank (clear_patch_bank),
      .start_patch_valid(start_patch_valid),
      .start_patch_bank (start_patch_bank),
      .link_flush       (bst_all_linkdown),
      .rpl_patch_valid  (kept_patch_valid),
      .patch_rpl_ready  (patch_kept_ready),
      .rpl_patch_done   (kept_patch_done),
      .rpl_patch_failed (kept_patch_failed),
      .rpl_patch_slot   (kept_patch_slot),
      .rpl_patch_value  (kept_patch_value),
      .rpl_patch_mode   (kept_patch_mode),
      .rpl_patch_block  (kept_patch_block),
      .rpl_patch_lane   (kept_patch_lane),
      .patch_crc_valid  (patch_crc_valid),
      .crc_patch_ready  (crc_patch_ready),
      .patch_crc_idx    (patch_crc_idx),
      .patch_crc_len_m1 (patch_crc_len_m1),
      .patch_crc_trailer(patch_crc_trailer),
      .patch_crc_offset (patch_crc_offset),
      .patch_crc_value  (patch_crc_value),
      .patch_ro_valid   (patch_ro_valid),
      .ro_patch_ready   (ro_patch_ready),
      .patch_ro_idx     (patch_ro_idx),
      .patch_ro_beat    (patch_ro_beat),
      .patch_ro_mask    (patch_ro_mask),
      .patch_ro_xor     (patch_ro_xor),
      .patch_done_valid (patch_done_valid),
      .done_patch_ready (done_patch_ready),
      .patch_done_failed(patch_done_failed),
      .patch_done_mode  (patch_done_mode),
      .patch_done_block (patch_done_block),
      .patch_done_lane  (patch_done_lane),
      .patch_done_hit   (patch_done_hit),
      .patch_done_first (patch_done_first),
      .patch_done_last  (patch_done_last)
  );

  // CRC TABLE
  logic                  hold_crc_valid;
  logic [HELD_IDX_W-1:0] hold_crc_idx;
  logic [          31:0] hold_crc_crc;
  logic [          31:0] hold_crc_trailer;
  logic                  query_crc_valid;
  logic                  crc_query_ready;
  logic [HELD_IDX_W-1:0] query_crc_idx;
  logic                  crc_verdict_valid;
  logic [HELD_IDX_W-1:0] crc_verdict_idx;
  logic                  crc_verdict_match;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                  crc_hold_ready;
  logic [          31:0] crc_verdict_crc;
  logic [          31:0] crc_verdict_trailer;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_harq_crc #(
      .BUF_BYTES(BUF_BYTES)
  ) u_crc (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold_crc_valid     (hold_crc_valid),
      .crc_hold_ready     (crc_hold_ready),
      .hold_crc_idx       (hold_crc_idx),
      .hold_crc_crc       (hold_crc_crc),
      .hold_crc_trailer   (hold_crc_trailer),
      .patch_crc_valid    (patch_crc_valid),
      .crc_patch_ready    (crc_patch_ready),
      .patch_crc_idx      (patch_crc_idx),
      .patch_crc_len_m1   (patch_crc_len_m1),
      .patch_crc_trailer  (patch_crc_trailer),
      .patch_crc_offset   (patch_crc_offset),
      .patch_crc_value    (patch_crc_value),
      .query_crc_valid    (query_crc_valid),
      .crc_query_ready    (crc_query_ready),
      .query_crc_idx      (query_crc_idx),
      .crc_verdict_valid  (crc_verdict_valid),
      .crc_verdict_idx    (crc_verdict_idx),
      .crc_verdict_match  (crc_verdict_match),
      .crc_verdict_crc    (crc_verdict_crc),
      .crc_verdict_trailer(crc_verdict_trailer)
  );

  // HELD QUEUE

  bnh_harq_rx_held #(
      .BUF_BYTES(BUF_BYTES)
  ) u_held (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_flush           (bst_all_linkdown),
      .kept_held_alloc_valid(kept_held_alloc_valid),
      .kept_held_alloc_bank (kept_held_alloc_bank),
      .hrx_held_start       (hrx_hqr_start),
      .hrx_held_end         (hrx_hqr_end),
      .hrx_held_end_region  (hrx_hqr_end_region),
      .rxc_held_done        (rxc_hqr_ack_done),
      .kept_held_feed_start (kept_held_feed_start),
      .kept_held_feed_bank  (kept_held_feed_bank),
      .kept_held_feed_none  (kept_held_feed_none),
      .kept_held_replay_end (kept_replay_end),
      .kept_held_done_taken (kept_done_taken),
      .held_kept_feed_hold  (held_kept_feed_hold),
      .rxc_hqr_hold_valid   (rxc_hqr_hold_valid),
      .rxc_hqr_hold         (rxc_hqr_hold),
      .hqr_rxc_hold_room    (hqr_rxc_hold_room),
      .held_kept_span_valid (held_kept_span_valid),
      .held_kept_span_bank  (held_kept_span_bank),
      .held_kept_span_offset(held_kept_span_offset),
      .held_kept_span_len_m1(held_kept_span_len_m1),
      .hold_patch_valid     (hold_patch_valid),
      .hold_patch_bank      (hold_patch_bank),
      .hold_patch_idx       (hold_patch_idx),
      .hold_patch_offset    (hold_patch_offset),
      .hold_patch_len_m1    (hold_patch_len_m1),
      .clear_patch_valid    (clear_patch_valid),
      .clear_patch_bank     (clear_patch_bank),
      .start_patch_valid    (start_patch_valid),
      .start_patch_bank     (start_patch_bank),
      .patch_ro_valid       (patch_ro_valid),
      .ro_patch_ready       (ro_patch_ready),
      .patch_ro_idx         (patch_ro_idx),
      .patch_ro_beat        (patch_ro_beat),
      .patch_ro_mask        (patch_ro_mask),
      .patch_ro_xor         (patch_ro_xor),
      .patch_done_valid     (patch_done_valid),
      .done_patch_ready     (done_patch_ready),
      .patch_done_failed    (patch_done_failed),
      .patch_done_hit       (patch_done_hit),
      .patch_done_first     (patch_done_first),
      .patch_done_last      (patch_done_last),
      .hold_crc_valid       (hold_crc_valid),
      .hold_crc_idx         (hold_crc_idx),
      .hold_crc_crc         (hold_crc_crc),
      .hold_crc_trailer     (hold_crc_trailer),
      .query_crc_valid      (query_crc_valid),
      .crc_query_ready      (crc_query_ready),
      .query_crc_idx        (query_crc_idx),
      .crc_verdict_valid    (crc_verdict_valid),
      .crc_verdict_idx      (crc_verdict_idx),
      .crc_verdict_match    (crc_verdict_match),
      .hqr_ror_patch_valid  (hqr_ror_patch_valid),
      .hqr_ror_patch_addr   (hqr_ror_patch_addr),
      .hqr_ror_patch_mask   (hqr_ror_patch_mask),
      .hqr_ror_patch_xor    (hqr_ror_patch_xor),
      .ror_hqr_patch_ready  (ror_hqr_patch_ready),
      .hqr_rxc_verdict_valid(hqr_rxc_verdict_valid),
      .hqr_rxc_verdict      (hqr_rxc_verdict),
      .rxc_hqr_verdict_ready(rxc_hqr_verdict_ready)
  );

  // REQUEST SECTION
  bnh_harq_rx_req #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bst_all_harq        (bst_all_harq),
      .bst_all_linkdown    (bst_all_linkdown),
      .hrx_hqr_start       (hrx_hqr_start),
      .hrx_hqr_hdr_valid   (hrx_hqr_hdr_valid),
      .hrx_hqr_hdr_ok      (hrx_hqr_hdr_ok),
      .hrx_hqr_hdr         (hrx_hqr_hdr),
      .dec_hqr_valid       (dec_hqr_valid),
      .dec_hqr_cw          (dec_hqr_cw),
      .rxc_hqr_hold_valid  (rxc_hqr_hold_valid && hqr_rxc_hold_room),
      .rxc_hqr_hold        (rxc_hqr_hold),
      .rxc_hqr_ack_done    (rxc_hqr_ack_done),
      .rxc_hqr_ack_hdr_ok  (rxc_hqr_ack_hdr_ok),
      .rxc_hqr_ack_base    (rxc_hqr_ack_base),
      .rxc_hqr_ack_end     (rxc_hqr_ack_end),
      .hqr_rxc_held_rd_en  (hqr_rxc_held_rd_en),
      .hqr_rxc_held_rd_addr(hqr_rxc_held_rd_addr),
      .rxc_hqr_held_rd_gnt (rxc_hqr_held_rd_gnt),
      .rxc_hqr_held_rd_data(rxc_hqr_held_rd_data),
      .hqr_bst_req_valid   (hqr_bst_req_valid),
      .hqr_bst_req_len     (hqr_bst_req_len),
      .bst_hqr_req_rd_en   (bst_hqr_req_rd_en),
      .bst_hqr_req_rd_addr (bst_hqr_req_rd_addr),
      .hqr_bst_req_rd_data (hqr_bst_req_rd_data),
      .bst_hqr_req_taken   (bst_hqr_req_taken),
      .bst_hqr_req_hold    (bst_hqr_req_hold)
  );

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hqr_csr_cnt <= '0;
    end else begin
      hqr_csr_cnt                      <= '0;
      hqr_csr_cnt[CNT_CW_KEPT]         <= CNT_INC_W'(kept_cnt_cw_kept);
      hqr_csr_cnt[CNT_CW_NOT_KEPT]     <= CNT_INC_W'(dec_hqr_notkept_inc);
      hqr_csr_cnt[CNT_IR_ACCEPTED]     <= CNT_INC_W'(kept_ir_accept && !bst_all_linkdown);
      hqr_csr_cnt[CNT_IR_REJECTED]     <= CNT_INC_W'(kept_ir_reject && !bst_all_linkdown);
      hqr_csr_cnt[CNT_CW_FAILED_AGAIN] <= CNT_INC_W'(kept_done_taken && kept_patch_failed);
    end
  end

endmodule
