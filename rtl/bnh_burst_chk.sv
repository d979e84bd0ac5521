// Bound checks of the burst unit: encoder stream, handshakes, credit and window.
module bnh_burst_chk
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    // Encoder stream
    input logic                             bst_enc_valid,
    input logic                             enc_bst_ready,
    input logic      [          BEAT_W-1:0] bst_enc_data,
    input logic                             bst_enc_first,
    input logic                             bst_enc_last,
    input logic      [$clog2(BEAT_BYTES):0] bst_enc_last_bytes,
    input fec_mode_e                        bst_enc_mode,

    // Planner handshakes
    input logic                            bst_buf_fetch_valid,
    input fetch_t                          bst_buf_fetch,
    input logic                            buf_bst_fetch_ready,
    input logic                            bst_buf_rtx_take,
    input logic                            buf_bst_rtx_valid,
    input rtx_frag_t                       buf_bst_rtx,
    input rtx_frag_t                       rtx_copy,
    input logic                            bst_ing_new_take,
    input logic                            ing_bst_new_valid,
    input new_frag_t                       ing_bst_new,
    input new_frag_t                       new_copy,
    input logic      [        CLASS_W-1:0] ing_bst_new_cls,
    input logic      [NUM_CLASSES_MAX-1:0] bst_ing_class_ok,
    input logic                            bst_buf_data_ready,
    input logic                            buf_bst_data_valid,
    input logic                            buf_bst_data_last,
    input logic                            pay_last,
    input logic                            bst_ack_sec_rd_en,
    input logic      [                4:0] bst_ack_sec_rd_addr,

    // Link, credit and window
    input logic bst_all_linkup,
    input logic bst_all_linkdown,
    input logic bst_all_linked,
    input logic bst_all_harq,

    // HARQ request section and entries
    input logic hqr_bst_req_valid,
    input logic [15:0] hqr_bst_req_len,
    input logic bst_hqr_req_rd_en,
    input logic bst_hqr_req_taken,
    input logic bst_ack_sec_taken,
    input logic hqt_bst_ir_count_valid,
    input logic [IR_CNT_W-1:0] hqt_bst_ir_count,
    input logic bst_hqt_ir_take,
    input logic [IR_CNT_W-1:0] bst_hqt_ir_take_count,
    input logic [IR_CNT_W-1:0] ir_count_copy,
    input logic ir_pending,  // entries of the burst not yet placed
    // Classes past NUM_CLASSES are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] credit_reserved,
    input logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] credit_freed,
    input logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] credit_cap,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SEQ_W-1:0] bst_buf_next_seq,
    input logic [SEQ_W-1:0] buf_bst_oldest_seq,
    input logic buf_bst_drain,

    // Link counters and the mode of the next data burst
    input logic        cnt_link_down,
    input logic        cnt_restart,
    input logic        cnt_timeout,
    input logic        send_q,
    input burst_type_e send_type,
    input fec_mode_e   bst_csr_tx_mode,
    input logic        bst_csr_mode_change,
    input logic        fec_adaptive,
    input fec_mode_e   fec_fixed,

    // Internal queues
    input logic       slot_push,
    input logic       slot_pop,
    input logic [2:0] slot_count,
    input logic       fifo_wr,
    input logic [7:0] fifo_level,

    // Composer
    input logic        tx_start,
    input logic        hdr_go,
    input logic        has_slot,
    input logic        compose_valid,
    input logic [15:0] word_ack,
    input logic [15:0] word_hdr,
    input logic [15:0] word_res,
    input logic [15:0] word_cur,
    input logic [15:0] word_nxt,
    input logic [15:0] word_req,
    input logic [15:0] word_ir,
    input logic        crc_cur,
    input logic [ 3:0] crc_cur_pos,
    input logic        crc_nxt,
    input logic [ 3:0] crc_nxt_pos,
    input logic        slot_ahead,
    input logic [ 2:0] intake_beats,
    input logic [ 1:0] intake_crcs,
    input logic [ 1:0] intake_lens
);

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned SETTLE = 3;  // cycles for the counters to restart after link-up

  // BURST TRACKING
  logic       in_burst_q;
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
      settle_q   <= '0;
    end else begin
      if (bst_enc_valid && enc_bst_ready && bst_enc_last) begin
        in_burst_q <= 1'b0;
      end else if (bst_enc_valid && enc_bst_ready && bst_enc_first) begin
        in_burst_q <= 1'b1;
      end
      if (bst_all_linkup) begin
        settle_q <= 2'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // ENCODER STREAM
  ap_enc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_enc_valid && !enc_bst_ready |=> bst_enc_valid && $stable(
      bst_enc_data
  ) && $stable(
      bst_enc_first
  ) && $stable(
      bst_enc_last
  ) && $stable(
      bst_enc_mode
  ));

  ap_enc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_burst_q |-> bst_enc_valid);

  ap_enc_first_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_enc_valid && bst_enc_first |-> !in_burst_q && !bst_enc_last);

  ap_enc_last_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_enc_valid && bst_enc_last |-> (bst_enc_last_bytes[1:0] == '0) &&
      (bst_enc_last_bytes != '0) && (bst_enc_last_bytes <= 7'(BEAT_BYTES)));

  ap_enc_mode_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) in_burst_q |-> $stable(bst_enc_mode));

  // The header names the mode, so no first slot is taken after it
  logic hdr_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_sent_q <= 1'b0;
    end else if (tx_start) begin
      hdr_sent_q <= 1'b0;
    end else if (hdr_go) begin
      hdr_sent_q <= 1'b1;
    end
  end

  ap_slot_before_header :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(has_slot) |-> !hdr_sent_q);

  // PLANNER HANDSHAKES
  ap_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_buf_fetch_valid && !buf_bst_fetch_ready |=> bst_buf_fetch_valid &&
      $stable(
      bst_buf_fetch
  ));

  ap_rtx_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bst_buf_rtx_take |-> buf_bst_rtx_valid);

  ap_new_take_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_ing_new_take |-> ing_bst_new_valid && bst_ing_class_ok[ing_bst_new_cls]);

  // Takes are decided on copies of the offers from the cycle before, which
  // must still be the offers when the take is given
  ap_rtx_take_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_buf_rtx_take |-> (buf_bst_rtx == rtx_copy));

  ap_new_take_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_ing_new_take |-> (ing_bst_new == new_copy));

  for (genvar c = NUM_CLASSES; c < NUM_CLASSES_MAX; c++) begin : g_class_absent
    ap_class_ok_in_build :
    assert property (@(posedge clk) disable iff (!rst_n) !bst_ing_class_ok[c]);
  end

  // The store and the planner agree on every fragment's beat count
  ap_payload_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_buf_data_ready && buf_bst_data_valid |-> (buf_bst_data_last == pay_last));

  ap_ack_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_ack_sec_rd_en |-> (bst_ack_sec_rd_addr < 5'(ACK_SEC_BEATS_MAX)));

  // LINK EVENTS
  ap_link_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(bst_all_linkup && bst_all_linkdown));

  ap_linkup_linked :
  assert property (@(posedge clk) disable iff (!rst_n) bst_all_linkup |-> bst_all_linked);

  ap_linkdown_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) bst_all_linkdown |-> !bst_all_linked);

  // Every link-down is counted once, and only a passage from up to down is one
  ap_linkdown_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_link_down |=> bst_all_linkdown);

  ap_linkdown_from_count :
  assert property (@(posedge clk) disable iff (!rst_n) bst_all_linkdown |-> $past(cnt_link_down));

  ap_linkdown_was_up :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_link_down |-> bst_all_linked);

  ap_restart_linkdown :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_restart |-> cnt_link_down);

  // The last of TRIES timeouts while linked takes the link down without an ACK_REQ
  ap_timeout_down_no_send :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_timeout && cnt_link_down |=> !send_q);

  ap_ack_req_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_q && (send_type == BURST_ACK_REQ) |-> bst_all_linked);

  // HARQ
  // Active only while linked, and raised only by the link-up
  logic harq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harq_q <= 1'b0;
    end else begin
      harq_q <= bst_all_harq;
    end
  end

  ap_harq_linked :
  assert property (@(posedge clk) disable iff (!rst_n) bst_all_harq |-> bst_all_linked);

  ap_harq_rise_linkup :
  assert property (@(posedge clk) disable iff (!rst_n) bst_all_harq && !harq_q |-> bst_all_linkup);

  ap_harq_fall_linkdown :
  assert property (@(posedge clk) disable iff (!rst_n) !bst_all_harq && harq_q |-> bst_all_linkdown);

  ap_req_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bst_hqr_req_rd_en |-> hqr_bst_req_valid);

  ap_req_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bst_hqr_req_taken |-> hqr_bst_req_valid);

  // With the request at most the largest slot, the sections and END fit in any allowed BURST_MAX
  ap_req_len_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      hqr_bst_req_valid |-> 32'(hqr_bst_req_len) <= REQ_LEN_MAX);

  // The request is taken once both sections are copied, so never before the ACK section
  logic ack_copied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_copied_q <= 1'b0;
    end else if (bst_hqr_req_taken) begin
      ack_copied_q <= 1'b0;
    end else if (bst_ack_sec_taken) begin
      ack_copied_q <= 1'b1;
    end
  end

  ap_req_taken_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_hqr_req_taken |-> ack_copied_q || bst_ack_sec_taken);

  ap_ir_take_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_hqt_ir_take |-> bst_all_harq && hqt_bst_ir_count_valid &&
      (bst_hqt_ir_take_count <= hqt_bst_ir_count));

  ap_ir_harq_held :
  assert property (@(posedge clk) disable iff (!rst_n) ir_pending |-> bst_all_harq);

  ap_ir_take_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_hqt_ir_take |-> (hqt_bst_ir_count == ir_count_copy));

  ap_ir_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bst_hqt_ir_take |-> !ir_pending);

  // MODE CHANGE
  // Last cycle's link, mode and FEC settings
  logic      linked_q;
  logic      linkup_q;
  logic      adaptive_q;
  fec_mode_e fixed_q;
  fec_mode_e tx_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_q   <= 1'b0;
      linkup_q   <= 1'b0;
      adaptive_q <= 1'b0;
      fixed_q    <= MODE_OFF;
      tx_mode_q  <= MODE_OFF;
    end else begin
      linked_q   <= bst_all_linked;
      linkup_q   <= bst_all_linkup;
      adaptive_q <= fec_adaptive;
      fixed_q    <= fec_fixed;
      tx_mode_q  <= bst_csr_tx_mode;
    end
  end

  ap_mode_change_adaptive :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_csr_mode_change |-> linked_q && adaptive_q);

  ap_mode_change_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_csr_mode_change && (fec_adaptive == adaptive_q) |-> (bst_csr_tx_mode != tx_mode_q));

  ap_mode_moved_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
      linked_q && !linkup_q && (fec_adaptive == adaptive_q) && (fec_fixed == fixed_q) &&
      (bst_csr_tx_mode != tx_mode_q) |-> bst_csr_mode_change);

  // CREDIT AND WINDOW
  // The new capacities are loaded by the link-up cycle, and the closing epoch's
  // counters are cleared only after it
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit
    ap_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        bst_all_linked && !bst_all_linkup && (settle_q == '0) |->
        ({1'b0, credit_reserved[c] - credit_freed[c]} <= (CREDIT_W + 1)'(credit_cap[c])));
  end

  // Both seqs restart at 0 at link-down, so the rule holds linked or not
  ap_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, bst_buf_next_seq - buf_bst_oldest_seq} < 17'(WINDOW));

  ap_drain_shut :
  assert property (@(posedge clk) disable iff (!rst_n) buf_bst_drain |-> !bst_ing_new_take);

  // QUEUES
  ap_slot_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_push && !slot_pop |-> (slot_count < 3'd4));

  ap_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr |-> (fifo_level < 8'd128));

  // COMPOSER
  // Every region word has at most one source
  logic [15:0] word_crc;
  logic        word_clash;

  always_comb begin
    word_crc   = '0;
    word_clash = 1'b0;
    if (crc_cur) word_crc[crc_cur_pos] = 1'b1;
    if (crc_nxt) word_clash = word_crc[crc_nxt_pos];
    if (crc_nxt) word_crc[crc_nxt_pos] = 1'b1;
    for (int w = 0; w < 16; w++) begin
      if (($countones(
              {
                word_ack[w],
                word_req[w],
                word_ir[w],
                word_hdr[w],
                word_res[w],
                word_cur[w],
                word_nxt[w],
                word_crc[w]
              }
          ) > 1)) begin
        word_clash = 1'b1;
      end
    end
  end

  ap_word_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) compose_valid |-> !word_clash);

  // A burst starts with nothing left over from the last one
  ap_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_start |-> !slot_ahead && (intake_beats == '0) && (intake_crcs == '0) &&
      (intake_lens == '0));

  ap_intake_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (intake_beats <= 3'd4) && (intake_crcs <= 2'd2) && (intake_lens <= 2'd2));

endmodule

`ifndef SYNTHESIS
bind bnh_burst bnh_burst_chk #(
    .BUF_BYTES  (BUF_BYTES),
    .NUM_CLASSES(NUM_CLASSES)
) u_burst_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bst_enc_valid         (bst_enc_valid),
    .enc_bst_ready         (enc_bst_ready),
    .bst_enc_data          (bst_enc_data),
    .bst_enc_first         (bst_enc_first),
    .bst_enc_last          (bst_enc_last),
    .bst_enc_last_bytes    (bst_enc_last_bytes),
    .bst_enc_mode          (bst_enc_mode),
    .bst_buf_fetch_valid   (bst_buf_fetch_valid),
    .bst_buf_fetch         (bst_buf_fetch),
    .buf_bst_fetch_ready   (buf_bst_fetch_ready),
    .bst_buf_rtx_take      (bst_buf_rtx_take),
    .buf_bst_rtx_valid     (buf_bst_rtx_valid),
    .buf_bst_rtx           (buf_bst_rtx),
    .rtx_copy              (u_plan.rtx_q),
    .bst_ing_new_take      (bst_ing_new_take),
    .ing_bst_new_valid     (ing_bst_new_valid),
    .ing_bst_new           (ing_bst_new),
    .new_copy              (u_plan.new_q),
    .ing_bst_new_cls       (ing_bst_new.cls),
    .bst_ing_class_ok      (bst_ing_class_ok),
    .bst_buf_data_ready    (bst_buf_data_ready),
    .buf_bst_data_valid    (buf_bst_data_valid),
    .buf_bst_data_last     (buf_bst_data_last),
    .pay_last              (u_asm.pay_last),
    .bst_ack_sec_rd_en     (bst_ack_sec_rd_en),
    .bst_ack_sec_rd_addr   (bst_ack_sec_rd_addr),
    .bst_all_linkup        (bst_all_linkup),
    .bst_all_linkdown      (bst_all_linkdown),
    .bst_all_linked        (bst_all_linked),
    .bst_all_harq          (bst_all_harq),
    .hqr_bst_req_valid     (hqr_bst_req_valid),
    .hqr_bst_req_len       (hqr_bst_req_len),
    .bst_hqr_req_rd_en     (bst_hqr_req_rd_en),
    .bst_hqr_req_taken     (bst_hqr_req_taken),
    .bst_ack_sec_taken     (bst_ack_sec_taken),
    .hqt_bst_ir_count_valid(hqt_bst_ir_count_valid),
    .hqt_bst_ir_count      (hqt_bst_ir_count),
    .bst_hqt_ir_take       (bst_hqt_ir_take),
    .bst_hqt_ir_take_count (bst_hqt_ir_take_count),
    .ir_count_copy         (u_plan.ir_count_q),
    .ir_pending            (u_asm.ir_left_q != '0),
    .cnt_link_down         (cnt_link_down),
    .cnt_restart           (cnt_restart),
    .cnt_timeout           (cnt_timeout),
    .send_q                (u_fsm.send_q),
    .send_type             (u_fsm.send_type_q),
    .bst_csr_tx_mode       (bst_csr_tx_mode),
    .bst_csr_mode_change   (bst_csr_mode_change),
    .fec_adaptive          (u_plan.fec_adaptive_q),
    .fec_fixed             (u_plan.fec_fixed_q),
    .credit_reserved       (u_plan.reserved_q),
    .credit_freed          (u_plan.freed_q),
    .credit_cap            (u_plan.caps_q),
    .bst_buf_next_seq      (bst_buf_next_seq),
    .buf_bst_oldest_seq    (buf_bst_oldest_seq),
    .buf_bst_drain         (buf_bst_drain),
    .slot_push             (u_plan.queue_push),
    .slot_pop              (u_plan.queue_pop),
    .slot_count            (u_plan.queue_count),
    .fifo_wr               (u_asm.fifo_wr),
    .fifo_level            (u_asm.fifo_level),
    .tx_start              (u_asm.tx_start),
    .hdr_go                (hdr_go),
    .has_slot              (has_slot),
    .compose_valid         (u_asm.b_valid_q),
    .word_ack              (u_asm.b_beat_q.ack),
    .word_hdr              (u_asm.b_beat_q.hdr),
    .word_res              (u_asm.b_beat_q.res),
    .word_cur              (u_asm.b_beat_q.cur),
    .word_nxt              (u_asm.b_beat_q.nxt),
    .word_req              (u_asm.b_beat_q.req),
    .word_ir               (u_asm.b_beat_q.ir),
    .crc_cur               (u_asm.b_beat_q.crc_cur),
    .crc_cur_pos           (u_asm.b_beat_q.crc_cur_pos),
    .crc_nxt               (u_asm.b_beat_q.crc_nxt),
    .crc_nxt_pos           (u_asm.b_beat_q.crc_nxt_pos),
    .slot_ahead            (u_asm.nxt_valid_q),
    .intake_beats          (u_asm.u_intake.beat_count_q),
    .intake_crcs           (u_asm.u_intake.crc_count_q),
    .intake_lens           (u_asm.u_intake.len_count)
);
`endif
