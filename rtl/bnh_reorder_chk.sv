// Assertions for the reorder store, bound into bnh_reorder.
module bnh_reorder_chk
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4,
    localparam int unsigned NC = NUM_CLASSES,
    localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES,
    localparam int unsigned BC_W = $clog2(BLOCKS) + 1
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
    input logic [  NC-1:0][BLK_CNT_W-1:0] used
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
    .used                 (used)
);
`endif
