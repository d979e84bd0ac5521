// Burst unit: exchange state machine, planner and transmit assembler.
module bnh_burst
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Status and link events
    output link_state_e               bst_csr_link_state,
    output logic        [EPOCH_W-1:0] bst_csr_epoch,
    output fec_mode_e                 bst_csr_tx_mode,
    output logic                      bst_csr_mode_change,
    output logic                      bst_all_linkup,
    output logic                      bst_all_linkdown,
    output logic                      bst_all_linked,
    output logic        [EPOCH_W-1:0] bst_all_epoch,
    output logic                      bst_all_harq,
    output logic                      bst_hrx_harq,

    // Ingress
    input  logic      [NUM_CLASSES_MAX-1:0]                  ing_bst_head_valid,
    input  logic      [NUM_CLASSES_MAX-1:0][FRAG_BLKS_W-1:0] ing_bst_head_nblk,
    output logic      [NUM_CLASSES_MAX-1:0]                  bst_ing_class_ok,
    input  logic                                             ing_bst_new_valid,
    input  new_frag_t                                        ing_bst_new,
    output logic                                             bst_ing_new_take,
    output logic                                             bst_ing_flush,
    output logic      [   FRAG_UNITS_W-1:0]                  bst_ing_frag_units_m1,

    // Transmit store
    output logic                   bst_buf_bind_valid,
    output bind_t                  bst_buf_bind,
    input  logic                   buf_bst_rtx_valid,
    input  logic                   buf_bst_rtx_idle,
    input  logic                   buf_bst_scan_start,
    input  rtx_frag_t              buf_bst_rtx,
    output logic                   bst_buf_rtx_take,
    output logic                   bst_buf_burst_start,
    output logic                   bst_buf_fetch_valid,
    output fetch_t                 bst_buf_fetch,
    input  logic                   buf_bst_fetch_ready,
    input  logic                   buf_bst_data_valid,
    input  logic      [BEAT_W-1:0] buf_bst_data,
    // Read only by the bound checker, which compares it with the planned length
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   buf_bst_data_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   bst_buf_data_ready,
    input  logic      [ SEQ_W-1:0] buf_bst_oldest_seq,
    input  logic                   buf_bst_drain,
    output logic      [ SEQ_W-1:0] bst_buf_next_seq,

    // ACK sections
    input  logic                                             ack_bst_sec_valid,
    input  logic                                             ack_bst_sec_current,
    input  logic        [               15:0]                ack_bst_sec_len,
    output logic                                             bst_ack_sec_rd_en,
    output logic        [                4:0]                bst_ack_sec_rd_addr,
    input  logic        [         BEAT_W-1:0]                ack_bst_sec_rd_data,
    output logic                                             bst_ack_sec_taken,
    output logic                                             bst_ack_sec_hold,
    input  logic                                             ack_bst_peer_done,
    input  logic                                             ack_bst_peer_ok,
    input  burst_type_e                                      ack_bst_peer_type,
    input  logic        [        EPOCH_W-1:0]                ack_bst_peer_epoch,
    input  logic        [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] ack_bst_peer_freed,
    input  logic        [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ack_bst_peer_caps,

    // HARQ request section
    input  logic              hqr_bst_req_valid,
    input  logic [      15:0] hqr_bst_req_len,
    output logic              bst_hqr_req_rd_en,
    output logic [       6:0] bst_hqr_req_rd_addr,
    input  logic [BEAT_W-1:0] hqr_bst_req_rd_data,
    output logic              bst_hqr_req_taken,
    output logic              bst_hqr_req_hold,

    // HARQ sender
    output logic                   bst_hqt_burst_sent,
    output logic [BURST_NUM_W-1:0] bst_hqt_sent_num,
    output logic [    EPOCH_W-1:0] bst_hqt_sent_epoch,
    input  logic                   hqt_bst_ir_count_valid,
    input  logic [   IR_CNT_W-1:0] hqt_bst_ir_count,
    output logic                   bst_hqt_ir_take,
    output logic [   IR_CNT_W-1:0] bst_hqt_ir_take_count,
    input  logic                   hqt_bst_ir_valid,
    input  logic [     BEAT_W-1:0] hqt_bst_ir_data,
    // The entry count is known from the take
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   hqt_bst_ir_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   bst_hqt_ir_ready,

    // Burst header front end
    input logic       hrx_bst_hdr_valid,
    input logic       hrx_bst_hdr_ok,
    // Only type, epoch, the harq bit and the peer requests are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_hdr_t hrx_bst_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       hrx_bst_rx_active,
    input logic       hrx_bst_rx_end,

    // Link adaptation
    input fec_mode_e                    la_bst_req_mode,
    input logic      [FRAG_UNITS_W-1:0] la_bst_req_frag,

    // Encoder
    output logic                             bst_enc_valid,
    input  logic                             enc_bst_ready,
    output logic      [          BEAT_W-1:0] bst_enc_data,
    output logic                             bst_enc_first,
    output logic                             bst_enc_last,
    output logic      [$clog2(BEAT_BYTES):0] bst_enc_last_bytes,
    output fec_mode_e                        bst_enc_mode,
    input  logic                             enc_bst_tx_end,

    output cnt_inc_t bst_csr_cnt
);

  // EXCHANGE
  logic                          tx_start;
  burst_type_e                   tx_type;
  logic                          tx_frags;
  logic                          tx_prepare;
  logic                          tx_turn_ok;
  link_state_e                   link_state;
  logic        [    EPOCH_W-1:0] epoch;
  logic                          linked;
  logic                          linkup;
  logic                          linkdown;
  logic        [BURST_NUM_W-1:0] burst_num;
  logic                          caps_load;
  logic                          freed_load;
  logic                          req_load;
  logic                          cnt_timeout;
  logic                          cnt_link_down;
  logic                          cnt_epoch_drop;
  logic                          cnt_restart;
  logic                          harq;
  logic                          harq_offer;
  logic                          sec_valid;
  logic        [           15:0] req_len;
  logic        [           15:0] plan_req_len;
  logic                          hdr_harq;

  // Both sections must be ready before a burst is decided. The request
  // section is sent only in DATA and ACK_REQ bursts while HARQ is active.
  assign sec_valid = ack_bst_sec_valid && hqr_bst_req_valid;
  assign req_len = (harq && ((tx_type == BURST_DATA) || (tx_type == BURST_ACK_REQ))) ?
      hqr_bst_req_len : '0;

  // The planner uses its room only for DATA, so its length skips the type
  // decode and stays off the decision's path
  assign plan_req_len = harq ? hqr_bst_req_len : '0;
  assign hdr_harq = ((tx_type == BURST_SETUP) || (tx_type == BURST_SETUP_ACK)) && harq_offer;

  bnh_burst_fsm u_fsm (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .hrx_hdr_valid (hrx_bst_hdr_valid),
      .hrx_hdr_ok    (hrx_bst_hdr_ok),
      .hrx_btype     (hrx_bst_hdr.btype),
      .hrx_epoch     (hrx_bst_hdr.epoch),
      .hrx_harq      (hrx_bst_hdr.harq),
      .hrx_rx_active (hrx_bst_rx_active),
      .hrx_rx_end    (hrx_bst_rx_end),
      .ack_peer_done (ack_bst_peer_done),
      .ack_peer_ok   (ack_bst_peer_ok),
      .ack_peer_type (ack_bst_peer_type),
      .ack_peer_epoch(ack_bst_peer_epoch),
      .ack_sec_valid (sec_valid),
      .ack_sec_newest(ack_bst_sec_current),
      .tx_start      (tx_start),
      .tx_type       (tx_type),
      .tx_frags      (tx_frags),
      .tx_prepare    (tx_prepare),
      .tx_turn_ok    (tx_turn_ok),
      .tx_end        (enc_bst_tx_end),
      .link_state    (link_state),
      .epoch         (epoch),
      .linked        (linked),
      .linkup        (linkup),
      .linkdown      (linkdown),
      .burst_num     (burst_num),
      .caps_load     (caps_load),
      .freed_load    (freed_load),
      .req_load      (req_load),
      .harq          (harq),
      .harq_offer    (harq_offer),
      .cnt_timeout   (cnt_timeout),
      .cnt_link_down (cnt_link_down),
      .cnt_epoch_drop(cnt_epoch_drop),
      .cnt_restart   (cnt_restart)
  );

  // PLANNER
  logic      slot_valid;
  frag_hdr_t slot_hdr;
  logic      slot_ready;
  logic      has_slot;
  logic      slots_open;
  fec_mode_e data_mode;
  logic      mode_change;
  logic      cnt_frag_sent;
  logic      cnt_frag_resent;
  logic      cnt_skip_sent;
  logic      ir_decide;

  bnh_burst_plan #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .linkup           (linkup),
      .linkdown         (linkdown),
      .caps_load        (caps_load),
      .freed_load       (freed_load),
      .req_load         (req_load),
      .req_mode_in      (hrx_bst_hdr.req_mode),
      .req_frag_in      (hrx_bst_hdr.req_frag),
      .peer_caps        (ack_bst_peer_caps),
      .peer_freed       (ack_bst_peer_freed),
      .plan_start       (tx_start),
      .plan_frags       (tx_frags),
      .plan_prepare     (tx_prepare),
      .ack_len          (ack_bst_sec_len),
      .req_len          (plan_req_len),
      .harq             (harq),
      .ir_count_valid   (hqt_bst_ir_count_valid),
      .ir_count         (hqt_bst_ir_count),
      .ir_decide        (ir_decide),
      .ir_take          (bst_hqt_ir_take),
      .ir_take_count    (bst_hqt_ir_take_count),
      .ing_head_valid   (ing_bst_head_valid),
      .ing_head_nblk    (ing_bst_head_nblk),
      .ing_class_ok     (bst_ing_class_ok),
      .ing_new_valid    (ing_bst_new_valid),
      .ing_new          (ing_bst_new),
      .ing_new_take     (bst_ing_new_take),
      .ing_flush        (bst_ing_flush),
      .ing_frag_units_m1(bst_ing_frag_units_m1),
      .buf_bind_valid   (bst_buf_bind_valid),
      .buf_bind         (bst_buf_bind),
      .buf_rtx_valid    (buf_bst_rtx_valid),
      // The store's idle flag comes from its flops and shows the restart of
      // the walk at a burst start or link-down only from the next cycle
      .buf_rtx_idle     (buf_bst_rtx_idle && !bst_buf_burst_start && !linkdown),
      .buf_scan_start   (buf_bst_scan_start),
      .buf_rtx          (buf_bst_rtx),
      .buf_rtx_take     (bst_buf_rtx_take),
      .buf_burst_start  (bst_buf_burst_start),
      .buf_fetch_valid  (bst_buf_fetch_valid),
      .buf_fetch        (bst_buf_fetch),
      .buf_fetch_ready  (buf_bst_fetch_ready),
      .buf_oldest_seq   (buf_bst_oldest_seq),
      .buf_drain        (buf_bst_drain),
      .buf_next_seq     (bst_buf_next_seq),
      .slot_valid       (slot_valid),
      .slot_hdr         (slot_hdr),
      .slot_ready       (slot_ready),
      .has_slot         (has_slot),
      .slots_open       (slots_open),
      .data_mode        (data_mode),
      .mode_change      (mode_change),
      .cnt_frag_sent    (cnt_frag_sent),
      .cnt_frag_resent  (cnt_frag_resent),
      .cnt_skip_sent    (cnt_skip_sent)
  );

  // ASSEMBLER
  logic hdr_go;
  logic ir_placed;

  bnh_burst_asm u_asm (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_start      (tx_start),
      .tx_type       (tx_type),
      .tx_turn_ok    (tx_turn_ok),
      .epoch         (epoch),
      .burst_num     (burst_num),
      .data_mode     (data_mode),
      .has_slot      (has_slot),
      .slots_open    (slots_open),
      .req_mode      (la_bst_req_mode),
      .req_frag      (la_bst_req_frag),
      .ack_len       (ack_bst_sec_len),
      .req_len       (req_len),
      .hdr_harq      (hdr_harq),
      .harq          (harq),
      .ir_decide     (ir_decide),
      .ir_count      (bst_hqt_ir_take_count),
      .slot_valid    (slot_valid),
      .slot_hdr      (slot_hdr),
      .slot_ready    (slot_ready),
      .ack_rd_en     (bst_ack_sec_rd_en),
      .ack_rd_addr   (bst_ack_sec_rd_addr),
      .ack_rd_data   (ack_bst_sec_rd_data),
      .ack_taken     (bst_ack_sec_taken),
      .req_rd_en     (bst_hqr_req_rd_en),
      .req_rd_addr   (bst_hqr_req_rd_addr),
      .req_rd_data   (hqr_bst_req_rd_data),
      .req_taken     (bst_hqr_req_taken),
      .ir_valid      (hqt_bst_ir_valid),
      .ir_data       (hqt_bst_ir_data),
      .ir_ready      (bst_hqt_ir_ready),
      .ir_placed     (ir_placed),
      .data_valid    (buf_bst_data_valid),
      .data          (buf_bst_data),
      .data_ready    (bst_buf_data_ready),
      .enc_valid     (bst_enc_valid),
      .enc_ready     (enc_bst_ready),
      .enc_data      (bst_enc_data),
      .enc_first     (bst_enc_first),
      .enc_last      (bst_enc_last),
      .enc_last_bytes(bst_enc_last_bytes),
      .enc_mode      (bst_enc_mode),
      .hdr_go        (hdr_go)
  );

  // SECTIONS IN USE
  // Each section is held from the decision until the assembler has taken it, so that
  // no rebuild starts under the read. The decision itself waits for a section that
  // no build is about to replace.
  logic ack_hold_q;
  logic req_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_hold_q <= 1'b0;
      req_hold_q <= 1'b0;
    end else begin
      if (tx_start) begin
        ack_hold_q <= 1'b1;
      end else if (bst_ack_sec_taken || enc_bst_tx_end) begin
        ack_hold_q <= 1'b0;
      end
      if (tx_start) begin
        req_hold_q <= 1'b1;
      end else if (bst_hqr_req_taken || enc_bst_tx_end) begin
        req_hold_q <= 1'b0;
      end
    end
  end

  assign bst_ack_sec_hold   = ack_hold_q;
  assign bst_hqr_req_hold   = req_hold_q;

  // STATUS
  assign bst_csr_link_state = link_state;
  assign bst_csr_epoch      = epoch;
  assign bst_csr_tx_mode    = data_mode;
  assign bst_all_linkup     = linkup;
  assign bst_all_linkdown   = linkdown;
  assign bst_all_linked     = linked;
  assign bst_all_epoch      = epoch;
  assign bst_all_harq       = harq;
  assign bst_hrx_harq       = harq;

  // HARQ SENDER
  // The header encode starts two cycles before the header beat, so the
  // registered event still comes before it
  logic sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= hdr_go;
    end
  end

  assign bst_hqt_burst_sent = sent_q;
  assign bst_hqt_sent_num   = burst_num;
  assign bst_hqt_sent_epoch = epoch;

  // COUNTERS
  burst_type_e go_type_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_type_q <= BURST_DATA;
    end else if (tx_start) begin
      go_type_q <= tx_type;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bst_csr_cnt         <= '0;
      bst_csr_mode_change <= 1'b0;
    end else begin
      bst_csr_mode_change          <= mode_change;
      bst_csr_cnt                  <= '0;
      bst_csr_cnt[CNT_FRAG_SENT]   <= CNT_INC_W'(cnt_frag_sent);
      bst_csr_cnt[CNT_FRAG_RESENT] <= CNT_INC_W'(cnt_frag_resent);
      bst_csr_cnt[CNT_SKIP_SENT]   <= CNT_INC_W'(cnt_skip_sent);
      bst_csr_cnt[CNT_TIMEOUT]     <= CNT_INC_W'(cnt_timeout);
      bst_csr_cnt[CNT_LINK_DOWN]   <= CNT_INC_W'(cnt_link_down);
      bst_csr_cnt[CNT_BURST_TX]    <= CNT_INC_W'(hdr_go);
      bst_csr_cnt[CNT_EPOCH_DROP]  <= CNT_INC_W'(cnt_epoch_drop);
      bst_csr_cnt[CNT_ACK_ONLY_TX] <= CNT_INC_W'(hdr_go && !has_slot);
      bst_csr_cnt[CNT_SETUP_TX]    <= CNT_INC_W'(hdr_go && (go_type_q == BURST_SETUP));
      bst_csr_cnt[CNT_RESTART]     <= CNT_INC_W'(cnt_restart);
      bst_csr_cnt[CNT_IR_SENT]     <= CNT_INC_W'(ir_placed);
    end
  end

endmodule
