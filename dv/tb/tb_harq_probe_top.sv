// Records the burst, IR, ACK and late-verdict events of one RTL instance for the HARQ timeline.
module tb_harq_probe_top
  import bnh_pkg::*;
  import bnh_tb_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               bb_rx_valid,
    input logic                                               bb_rx_first,
    input logic                                               bb_rx_last,
    input logic                                               bb_tx_valid,
    input logic                                               bb_tx_ready,
    input logic                                               bb_tx_first,
    input logic                                               hrx_hqr_start,
    input burst_hdr_t                                         hrx_hqr_hdr,
    input logic                                               rxc_hqr_hold_valid,
    input logic                                               hqr_rxc_hold_room,
    input logic                                               bst_all_linkdown,
    input logic                                               rxc_hqr_ir_end,
    input logic                                               rxc_ack_done,
    input logic          [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ror_rxc_free_blks,
    input logic          [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] ror_ack_freed,
    input logic                                               rxc_ror_late_valid,
    input logic                                               ror_rxc_late_ready,
    input harq_verdict_t                                      rxc_ror_late
);

  int side = -1;

  initial begin
    side = probe_side($sformatf("%m"));
    if (side < 0) $fatal(1, "tb_harq_probe_top: no side in %m");
  end

  always @(posedge clk) begin
    if (side >= 0 && rst_n) begin
      longint free_blks;
      longint freed;

      // Bursts heard
      if (bb_rx_valid && bb_rx_first) bnh_harq_probe::heard_num[side] = -1;
      if (hrx_hqr_start) begin
        bnh_harq_probe::heard_num[side] = int'(hrx_hqr_hdr.burst_num);
        bnh_harq_probe::add(side, "rx_hdr", int'(hrx_hqr_hdr.burst_num),
                            longint'(hrx_hqr_hdr.btype));
      end
      if (bb_rx_valid && bb_rx_last)
        bnh_harq_probe::add(side, "rx_last", bnh_harq_probe::heard_num[side]);
      if (rxc_hqr_hold_valid && hqr_rxc_hold_room && !bst_all_linkdown)
        bnh_harq_probe::add(side, "hold", bnh_harq_probe::heard_num[side]);
      if (rxc_hqr_ir_end) bnh_harq_probe::add(side, "ir_end", bnh_harq_probe::heard_num[side]);

      // Store room and freed blocks when the ACK section for the burst heard is built
      if (rxc_ack_done) begin
        free_blks = 0;
        freed = 0;
        for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
          free_blks += longint'(ror_rxc_free_blks[c]);
          freed += longint'(ror_ack_freed[c]);
        end
        bnh_harq_probe::add(side, "ack_done", bnh_harq_probe::heard_num[side], free_blks, freed);
      end

      // Our bursts
      if (bb_tx_valid && bb_tx_ready && bb_tx_first) bnh_harq_probe::add(side, "tx_first", -1);

      // Late verdicts taken by the reorder store
      if (rxc_ror_late_valid && ror_rxc_late_ready) begin
        bnh_harq_probe::add(side, "late", bnh_harq_probe::replays[side],
                            longint'(rxc_ror_late.deliver), longint'(rxc_ror_late.cls),
                            longint'(rxc_ror_late.class_seq));
        if (rxc_ror_late.deliver && bnh_harq_probe::record)
          bnh_harq_probe::pending[bnh_harq_probe::slot_key(
            side, int'(rxc_ror_late.cls), int'(rxc_ror_late.class_seq)
          )] = bnh_harq_probe::replays[side];
      end
    end
  end

endmodule

bind bnh_top tb_harq_probe_top u_harq_probe_top (
    .clk               (clk),
    .rst_n             (rst_n),
    .bb_rx_valid       (bb_rx_valid),
    .bb_rx_first       (bb_rx_first),
    .bb_rx_last        (bb_rx_last),
    .bb_tx_valid       (bb_tx_valid),
    .bb_tx_ready       (bb_tx_ready),
    .bb_tx_first       (bb_tx_first),
    .hrx_hqr_start     (hrx_hqr_start),
    .hrx_hqr_hdr       (hrx_hqr_hdr),
    .rxc_hqr_hold_valid(rxc_hqr_hold_valid),
    .hqr_rxc_hold_room (hqr_rxc_hold_room),
    .bst_all_linkdown  (bst_all_linkdown),
    .rxc_hqr_ir_end    (rxc_hqr_ir_end),
    .rxc_ack_done      (rxc_ack_done),
    .ror_rxc_free_blks (ror_rxc_free_blks),
    .ror_ack_freed     (ror_ack_freed),
    .rxc_ror_late_valid(rxc_ror_late_valid),
    .ror_rxc_late_ready(ror_rxc_late_ready),
    .rxc_ror_late      (rxc_ror_late)
);
