// Assertions for the reorder store, bound into bnh_reorder.
module bnh_reorder_chk
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4,
    localparam int unsigned NC = NUM_CLASSES,
    localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES,
    localparam int unsigned BI_W = $clog2(BLOCKS),
    localparam int unsigned BC_W = BI_W + 1,
    localparam int unsigned SADDR_W = BI_W + 2,
    localparam int unsigned HOLD_W = CLASS_W + SEQ_W + 2 * BI_W + 2 * FRAG_BLKS_W + 2 * LEN_W + 2 +
        FRAG_BLKS_MAX * BI_W
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] cfg_rx_cap,
    input logic flush,
    input logic link_up,

    input logic                                      rxc_ror_frag_valid,
    input logic [        CLASS_W-1:0]                rxc_ror_frag_cls,
    input logic [          LEN_W-1:0]                rxc_ror_frag_len_m1,
    input logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ror_rxc_free_blks,
    input logic [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] ror_ack_freed,

    input logic [NC-1:0]                 m_axis_tvalid,
    input logic [NC-1:0]                 m_axis_tready,
    input logic [NC-1:0][    BEAT_W-1:0] m_axis_tdata,
    input logic [NC-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    input logic [NC-1:0]                 m_axis_tlast,
    input logic [NC-1:0]                 m_axis_tuser,

    input logic                           st_wr_valid,
    input logic                           st_rx_wr_ready,
    input logic                           rx_alc_pop,
    input logic                           rx_chk_pend_ovf,
    input logic                           rx_chk_verdict_orphan,
    input logic                           rx_chk_alloc_fail,
    input logic [BC_W-1:0]                alc_chk_list_cnt,
    input logic [BC_W-1:0]                alc_chk_fresh,
    input logic [     1:0]                alc_chk_buf_cnt,
    input logic                           alc_chk_rxq_ovf,
    input logic [BC_W-1:0]                alc_chk_push_blks,
    input logic                           sl_chk_wq_ovf,
    input logic [  NC-1:0]                eg_chk_raw_overflow,
    input logic                           dlv_st_rd_valid,
    input logic                           st_dlv_rd_ready,
    input logic                           st_dlv_rd_data_valid,
    input logic [  NC-1:0]                dlv_eg_valid,
    input logic                           dlv_eg_marker,
    input logic [  NC-1:0]                dlv_all_done,
    input logic [  NC-1:0][    SEQ_W-1:0] dlv_all_done_seq,
    input logic [  NC-1:0][    SEQ_W-1:0] dlv_all_dp,
    input logic [  NC-1:0][BLK_CNT_W-1:0] used,

    // Held slots and patches
    // verilator lint_off UNUSEDSIGNAL
    input logic                                        hold_valid,
    input logic          [       HOLD_W-1:0]           hold,
    input logic                                        late_valid,
    input logic                                        late_ready,
    input harq_verdict_t                               late,
    input logic                                        patch_valid,
    input logic                                        patch_ready,
    input patch_addr_t                                 patch_addr,
    input logic                                        patch_wr_valid,
    input logic                                        patch_wr_ready,
    input logic          [      SADDR_W-1:0]           patch_wr_addr,
    input logic                                        rx_free_valid,
    input logic          [         BI_W-1:0]           rx_free_first,
    input logic                                        dlv_free_valid,
    input logic                                        dlv_free_ready,
    input logic          [         BI_W-1:0]           dlv_free_first,
    input logic                                        hq_free_valid,
    input logic                                        hq_free_ready,
    input logic          [         BI_W-1:0]           hq_free_first,
    input logic                                        hq_chk_init,
    input logic                                        hq_chk_pool_empty,
    input logic                                        hq_chk_end_valid,
    input logic                                        hq_chk_end_free,
    input logic          [      CLASS_W-1:0]           hq_chk_end_cls,
    input logic          [        SEQ_W-1:0]           hq_chk_end_seq,
    input logic          [  FRAG_BLKS_W-1:0]           hq_chk_end_nblk,
    input logic          [FRAG_BLKS_MAX-1:0][BI_W-1:0] hq_chk_end_blks,
    input logic                                        hq_chk_late_miss,
    input logic                                        hq_chk_patch_drop,
    input logic          [              4:0]           hq_chk_patch_cnt
    // verilator lint_on UNUSEDSIGNAL
);

  // SHADOW STATE
  // Blocks handed to the receive side and not yet back on the free list
  logic [BC_W-1:0] out_blks;
  // Classes whose fragments all fit the room reported to bnh_rxchk
  logic [NC-1:0] rx_kept_room;
  logic [BLK_CNT_W+2:0] used_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_blks <= '0;
    end else if (flush) begin
      out_blks <= '0;
    end else begin
      out_blks <= out_blks + BC_W'(rx_alc_pop) - alc_chk_push_blks;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_kept_room <= '1;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (rxc_ror_frag_valid && link_up && !flush && (rxc_ror_frag_cls == CLASS_W'(c)) &&
            (ror_rxc_free_blks[c] < BLK_CNT_W'(len_blocks(
                rxc_ror_frag_len_m1
            )))) begin
          rx_kept_room[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    used_sum = '0;
    for (int c = 0; c < NC; c++) begin
      used_sum = used_sum + (BLK_CNT_W + 3)'(used[c]);
    end
  end

  // HELD SLOTS
  // Held fragment, same layout as in the design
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

  localparam int unsigned WIN_W = BI_W;

  // verilator lint_off UNUSEDSIGNAL
  hold_t hold_rec;
  // verilator lint_on UNUSEDSIGNAL
  logic held_slot[NC*BLOCKS];  // by class and class_seq mod WINDOW
  logic blk_held[BLOCKS];  // blocks of held slots
  logic blk_ended[BLOCKS];  // first blocks of ended held slots, not yet freed
  logic [5:0] pend_patches;  // accepted, not yet written or dropped
  logic hold_take;
  logic late_take;
  logic patch_take;
  logic patch_write;

  assign hold_rec = hold_t'(hold);
  assign hold_take = hold_valid && !flush;
  assign late_take = late_valid && late_ready;
  assign patch_take = patch_valid && patch_ready;
  assign patch_write = patch_wr_valid && patch_wr_ready;

  function automatic int unsigned slot_idx(logic [CLASS_W-1:0] cls, logic [WIN_W-1:0] idx);
    return int'(cls) * BLOCKS + int'(idx);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_slot    <= '{default: 1'b0};
      blk_held     <= '{default: 1'b0};
      blk_ended    <= '{default: 1'b0};
      pend_patches <= '0;
    end else if (flush) begin
      held_slot    <= '{default: 1'b0};
      blk_held     <= '{default: 1'b0};
      blk_ended    <= '{default: 1'b0};
      pend_patches <= '0;
    end else begin
      if (hq_chk_end_valid) begin
        held_slot[slot_idx(hq_chk_end_cls, hq_chk_end_seq[WIN_W-1:0])] <= 1'b0;
        for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
          if (i < int'(hq_chk_end_nblk)) begin
            blk_held[hq_chk_end_blks[i]] <= 1'b0;
          end
        end
        if (hq_chk_end_free) begin
          blk_ended[hq_chk_end_blks[0]] <= 1'b1;
        end
      end
      if (hq_free_valid && hq_free_ready) begin
        blk_ended[hq_free_first] <= 1'b0;
      end
      if (hold_take) begin
        held_slot[slot_idx(hold_rec.cls, hold_rec.class_seq[WIN_W-1:0])] <= 1'b1;
        for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
          if (i < int'(hold_rec.nblk)) begin
            blk_held[hold_rec.blks[i]] <= 1'b1;
          end
        end
      end
      pend_patches <= pend_patches + 6'(patch_take) - 6'(patch_write) - 6'(hq_chk_patch_drop);
    end
  end

  a_no_hold_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> !hq_chk_init);

  a_hold_has_index :
  assert property (@(posedge clk) disable iff (!rst_n) !hq_chk_pool_empty);

  a_hold_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> !held_slot[slot_idx(
      hold_rec.cls, hold_rec.class_seq[WIN_W-1:0]
  )]);

  a_patch_only_for_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n) patch_take && !flush |-> held_slot[slot_idx(
      patch_addr.cls, patch_addr.class_seq[WIN_W-1:0]
  )]);

  a_late_only_for_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n) late_take && !flush |-> held_slot[slot_idx(
      late.cls, late.class_seq[WIN_W-1:0]
  )]);

  a_late_finds_record :
  assert property (@(posedge clk) disable iff (!rst_n) !hq_chk_late_miss);

  a_late_after_patches_written :
  assert property (@(posedge clk) disable iff (!rst_n) late_take |-> pend_patches == '0);

  a_patch_write_into_held_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_write |-> blk_held[patch_wr_addr[SADDR_W-1:2]]);

  a_patch_write_was_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_write || hq_chk_patch_drop |-> pend_patches != '0);

  a_patch_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 6'(hq_chk_patch_cnt) == pend_patches);

  a_held_blocks_not_freed_by_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_free_valid && !flush |-> !blk_held[rx_free_first]);

  a_held_blocks_not_freed_by_delivery :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_free_valid && dlv_free_ready |-> !blk_held[dlv_free_first] && !blk_ended[dlv_free_first]);

  a_held_blocks_freed_after_late_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_free_valid && hq_free_ready |-> blk_ended[hq_free_first]);

  // STORE AND FREE LIST
  a_store_write_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) st_wr_valid |-> st_rx_wr_ready);

  a_free_list_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((BC_W + 1)'(alc_chk_list_cnt) + (BC_W + 1)'(alc_chk_buf_cnt) +
       (BC_W + 1)'(BLOCKS) - (BC_W + 1)'(alc_chk_fresh) + (BC_W + 1)'(out_blks)) ==
      (BC_W + 1)'(BLOCKS));

  a_fresh_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) alc_chk_fresh <= BC_W'(BLOCKS));

  a_outstanding_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (BLK_CNT_W + 3)'(out_blks) <= used_sum);

  a_alloc_fails_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_chk_alloc_fail |-> (alc_chk_list_cnt == '0) && (alc_chk_fresh == BC_W'(BLOCKS)));

  // QUEUES
  a_pending_verdicts_fit :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_chk_pend_ovf);

  a_verdict_has_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_chk_verdict_orphan);

  a_rx_free_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !alc_chk_rxq_ovf);

  a_slot_write_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !sl_chk_wq_ovf);

  a_raw_fifo_fits :
  assert property (@(posedge clk) disable iff (!rst_n) eg_chk_raw_overflow == '0);

  a_read_data_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dlv_eg_valid != '0) && !dlv_eg_marker) |-> st_dlv_rd_data_valid);

  a_read_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      dlv_st_rd_valid && !st_dlv_rd_ready && !flush |=> dlv_st_rd_valid);

  // PER CLASS
  for (genvar c = 0; c < NC; c++) begin : g_class
    a_axis_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[c] && !m_axis_tready[c] |=>
        m_axis_tvalid[c] && $stable(
        m_axis_tdata[c]
    ) && $stable(
        m_axis_tkeep[c]
    ) && $stable(
        m_axis_tlast[c]
    ) && $stable(
        m_axis_tuser[c]
    ));

    a_axis_keep_full_inside_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[c] && !m_axis_tlast[c] |-> &m_axis_tkeep[c]);

    a_axis_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[c] |-> (m_axis_tkeep[c][0] ||
        (m_axis_tlast[c] && m_axis_tuser[c] && (m_axis_tkeep[c] == '0))) &&
        ((m_axis_tkeep[c] & (m_axis_tkeep[c] + BEAT_BYTES'(1))) == '0));

    a_pass_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        dlv_all_done[c] |-> dlv_all_done_seq[c] == dlv_all_dp[c]);

    a_pointer_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n) !flush && !dlv_all_done[c] |=> $stable(
        dlv_all_dp[c]
    ));

    a_pointer_advances :
    assert property (@(posedge clk) disable iff (!rst_n)
        !flush && dlv_all_done[c] |=> dlv_all_dp[c] == $past(
        dlv_all_dp[c]
    ) + SEQ_W'(1));

    a_freed_moves_with_pointer :
    assert property (@(posedge clk) disable iff (!rst_n) !flush && !dlv_all_done[c] |=> $stable(
        ror_ack_freed[c]
    ));

    a_capacity_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_kept_room[c] |-> used[c] <= cfg_rx_cap[c]);
  end

  // The capacities heard by the peer at SETUP hold until link-down
  a_capacity_held_while_linked :
  assert property (@(posedge clk) disable iff (!rst_n) link_up && $past(
      link_up
  ) |-> $stable(
      cfg_rx_cap
  ));

  for (genvar c = NC; c < NUM_CLASSES_MAX; c++) begin : g_unused
    a_unused_class_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ror_rxc_free_blks[c] == '0) && (ror_ack_freed[c] == '0));
  end

endmodule

`ifndef SYNTHESIS
bind bnh_reorder bnh_reorder_chk #(
    .BUF_BYTES  (BUF_BYTES),
    .NUM_CLASSES(NUM_CLASSES)
) u_reorder_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_rx_cap           (cfg.rx_cap),
    .flush                (flush),
    .link_up              (link_up),
    .rxc_ror_frag_valid   (rxc_ror_frag_valid),
    .rxc_ror_frag_cls     (rxc_ror_frag.cls),
    .rxc_ror_frag_len_m1  (rxc_ror_frag.len_m1),
    .ror_rxc_free_blks    (ror_rxc_free_blks),
    .ror_ack_freed        (ror_ack_freed),
    .m_axis_tvalid        (m_axis_tvalid),
    .m_axis_tready        (m_axis_tready),
    .m_axis_tdata         (m_axis_tdata),
    .m_axis_tkeep         (m_axis_tkeep),
    .m_axis_tlast         (m_axis_tlast),
    .m_axis_tuser         (m_axis_tuser),
    .st_wr_valid          (st_wr_valid),
    .st_rx_wr_ready       (st_rx_wr_ready),
    .rx_alc_pop           (rx_alc_pop),
    .rx_chk_pend_ovf      (rx_chk_pend_ovf),
    .rx_chk_verdict_orphan(rx_chk_verdict_orphan),
    .rx_chk_alloc_fail    (rx_chk_alloc_fail),
    .alc_chk_list_cnt     (alc_chk_list_cnt),
    .alc_chk_fresh        (alc_chk_fresh),
    .alc_chk_buf_cnt      (alc_chk_buf_cnt),
    .alc_chk_rxq_ovf      (alc_chk_rxq_ovf),
    .alc_chk_push_blks    (alc_chk_push_blks),
    .sl_chk_wq_ovf        (sl_chk_wq_ovf),
    .eg_chk_raw_overflow  (eg_chk_raw_overflow),
    .dlv_st_rd_valid      (dlv_st_rd_valid),
    .st_dlv_rd_ready      (st_dlv_rd_ready),
    .st_dlv_rd_data_valid (st_dlv_rd_data_valid),
    .dlv_eg_valid         (dlv_eg_valid),
    .dlv_eg_marker        (dlv_eg_marker),
    .dlv_all_done         (dlv_all_done),
    .dlv_all_done_seq     (dlv_all_done_seq),
    .dlv_all_dp           (dlv_all_dp),
    .used                 (used),
    .hold_valid           (rx_hq_hold_valid),
    .hold                 (rx_hq_hold),
    .late_valid           (rxc_ror_late_valid),
    .late_ready           (ror_rxc_late_ready),
    .late                 (rxc_ror_late),
    .patch_valid          (hqr_ror_patch_valid),
    .patch_ready          (ror_hqr_patch_ready),
    .patch_addr           (hqr_ror_patch_addr),
    .patch_wr_valid       (hq_st_wr_valid),
    .patch_wr_ready       (st_hq_wr_ready),
    .patch_wr_addr        (hq_st_wr_addr),
    .rx_free_valid        (rx_alc_free_valid),
    .rx_free_first        (rx_alc_free_first),
    .dlv_free_valid       (dlv_alc_free_valid),
    .dlv_free_ready       (alc_dlv_free_ready),
    .dlv_free_first       (dlv_alc_free_first),
    .hq_free_valid        (hq_alc_free_valid),
    .hq_free_ready        (alc_hq_free_ready),
    .hq_free_first        (hq_alc_free_first),
    .hq_chk_init          (hq_chk_init),
    .hq_chk_pool_empty    (hq_chk_pool_empty),
    .hq_chk_end_valid     (hq_chk_end_valid),
    .hq_chk_end_free      (hq_chk_end_free),
    .hq_chk_end_cls       (hq_chk_end_cls),
    .hq_chk_end_seq       (hq_chk_end_seq),
    .hq_chk_end_nblk      (hq_chk_end_nblk),
    .hq_chk_end_blks      (hq_chk_end_blks),
    .hq_chk_late_miss     (hq_chk_late_miss),
    .hq_chk_patch_drop    (hq_chk_patch_drop),
    .hq_chk_patch_cnt     (hq_chk_patch_cnt)
);
`endif
