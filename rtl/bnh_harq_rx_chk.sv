// Bound assertions for the HARQ receiver's held queue: record life, patch and verdict order.
module bnh_harq_rx_chk
  import bnh_pkg::*;
#(
    parameter int unsigned HARQ_KEEP = 16,
    parameter int unsigned CRC_LAT   = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           link_flush,
    input logic                           rxc_hqr_hold_valid,
    input logic                           hqr_rxc_hold_room,
    input logic                           hold_take,
    input logic          [HELD_IDX_W-1:0] hold_idx,
    input logic                           hold_bank,
    input logic          [           3:0] regions,
    input logic                           heard_full,
    input logic                           kept_held_feed_start,
    input logic                           kept_held_alloc_valid,
    input logic                           kept_held_alloc_bank,
    input logic                           patch_ro_valid,
    input logic                           ro_patch_ready,
    input logic          [HELD_IDX_W-1:0] patch_ro_idx,
    input logic                           hqr_ror_patch_valid,
    input logic                           ror_hqr_patch_ready,
    input patch_addr_t                    hqr_ror_patch_addr,
    input logic                           query_take,
    input logic          [HELD_IDX_W-1:0] query_crc_idx,
    input logic                           crc_verdict_valid,
    input logic          [HELD_IDX_W-1:0] crc_verdict_idx,
    input logic                           answer,
    input logic                           hqr_rxc_verdict_valid,
    input harq_verdict_t                  hqr_rxc_verdict,
    input logic                           rxc_hqr_verdict_ready,
    input logic                           verdict_push,
    input logic                           verdict_push_ready,
    input logic                           replay_active,
    input logic                           replay_bank,
    input logic                           replay_finish,
    input logic                           done_take
);

  localparam int unsigned KEEP_W = $clog2(HARQ_KEEP);

  logic in_reset;

  assign in_reset = !rst_n;

  // RECORD SHADOW
  // live: held and not yet ended; asked: its verdict query was taken
  // Unpacked, with a live count per bank, because packed 1,024-bit vectors read at a variable
  // index slow the simulator down at 2 MiB
  logic live_q[HARQ_HELD_MAX];
  logic asked_q[HARQ_HELD_MAX];
  logic [1:0][KEEP_W:0] live_count_q;
  logic [HELD_IDX_W-1:0] lookup_idx_q;
  logic lookup_q;
  logic [HELD_IDX_W-1:0] out_idx_q;
  logic patch_take;
  logic lookup_move;
  logic [KEEP_W:0] bank_live;

  assign patch_take  = patch_ro_valid && ro_patch_ready;
  assign lookup_move = lookup_q && (!hqr_ror_patch_valid || ror_hqr_patch_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '{default: 1'b0};
      asked_q      <= '{default: 1'b0};
      live_count_q <= '0;
      lookup_q     <= 1'b0;
    end else if (link_flush) begin
      live_q       <= '{default: 1'b0};
      asked_q      <= '{default: 1'b0};
      live_count_q <= '0;
      lookup_q     <= 1'b0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        live_count_q[bank] <= live_count_q[bank]
            + (KEEP_W + 1)'(hold_take && (hold_idx[KEEP_W] == 1'(bank)))
            - (KEEP_W + 1)'(answer && (crc_verdict_idx[KEEP_W] == 1'(bank)));
      end
      if (hold_take) begin
        live_q[hold_idx]  <= 1'b1;
        asked_q[hold_idx] <= 1'b0;
      end
      if (query_take) begin
        asked_q[query_crc_idx] <= 1'b1;
      end
      if (answer) begin
        live_q[crc_verdict_idx] <= 1'b0;
      end
      if (patch_take) begin
        lookup_q <= 1'b1;
      end else if (lookup_move) begin
        lookup_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (patch_take) begin
      lookup_idx_q <= patch_ro_idx;
    end
    if (lookup_move) begin
      out_idx_q <= lookup_idx_q;
    end
  end

  assign bank_live = live_count_q[replay_bank];

  // INTAKE
  // A hold is an offer, taken exactly when the queue has room and no link-down drops it
  a_room_respected :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take == (rxc_hqr_hold_valid && hqr_rxc_hold_room && !link_flush));

  a_hold_new_record :
  assert property (@(posedge clk) disable iff (in_reset) hold_take |-> !live_q[hold_idx]);

  a_hold_bank :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take |-> (hold_idx[KEEP_W] == hold_bank));

  a_no_hold_into_replay :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take |-> !(replay_active && (replay_bank == hold_bank)));

  // Room does not look at a bank given away in its cycle. The decoder offers a burst's kept
  // codewords before the next burst is heard, so the bank of a burst with a hold is not free then.
  a_hold_bank_kept :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take |-> !(kept_held_alloc_valid && (kept_held_alloc_bank == hold_bank)));

  a_hold_one_burst :
  assert property (@(posedge clk) disable iff (in_reset) hold_take |-> (regions == 4'd1));

  a_heard_room :
  assert property (@(posedge clk) disable iff (in_reset) !heard_full)
  else $error("bnh_harq_rx_held: more bursts heard and unfinished than the queue holds");

  // PATCHES
  a_patch_live :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_take |-> (live_q[patch_ro_idx] && !asked_q[patch_ro_idx]));

  a_patch_held :
  assert property (@(posedge clk) disable iff (in_reset) hqr_ror_patch_valid |-> live_q[out_idx_q]);

  // A link-down ends the patch and verdict offers at the end of its cycle, where a take is void,
  // so a stall in that cycle carries nothing into the next
  a_patch_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_ror_patch_valid && !ror_hqr_patch_ready && !link_flush |=>
      hqr_ror_patch_valid && $stable(
      hqr_ror_patch_addr
  ));

  // VERDICTS
  a_query_live :
  assert property (@(posedge clk) disable iff (in_reset)
      query_take |-> (live_q[query_crc_idx] && !asked_q[query_crc_idx]));

  a_query_after_patches :
  assert property (@(posedge clk) disable iff (in_reset)
      query_take |-> !(lookup_q && (lookup_idx_q == query_crc_idx)) &&
      !(hqr_ror_patch_valid && (out_idx_q == query_crc_idx)) &&
      !(patch_ro_valid && (patch_ro_idx == query_crc_idx)));

  a_query_replay_bank :
  assert property (@(posedge clk) disable iff (in_reset)
      query_take |-> replay_active && (query_crc_idx[KEEP_W] == replay_bank));

  a_answer_expected :
  assert property (@(posedge clk) disable iff (in_reset)
      answer |-> (live_q[crc_verdict_idx] && asked_q[crc_verdict_idx]));

  a_answer_latency :
  assert property (@(posedge clk) disable iff (in_reset || link_flush)
      query_take |-> ##CRC_LAT (crc_verdict_valid && (crc_verdict_idx == $past(
      query_crc_idx, CRC_LAT
  ))));

  a_verdict_room :
  assert property (@(posedge clk) disable iff (in_reset) verdict_push |-> verdict_push_ready);

  a_verdict_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_rxc_verdict_valid && !rxc_hqr_verdict_ready && !link_flush |=>
      hqr_rxc_verdict_valid && $stable(
      hqr_rxc_verdict
  ));

  a_done_in_replay :
  assert property (@(posedge clk) disable iff (in_reset) done_take |-> replay_active);

  // Every record of the replayed bank has ended when its replay is resolved
  a_bank_resolved :
  assert property (@(posedge clk) disable iff (in_reset) replay_finish |-> (bank_live == '0));

  a_feed_idle :
  assert property (@(posedge clk) disable iff (in_reset) kept_held_feed_start |-> !replay_active);

  a_alloc_resolved :
  assert property (@(posedge clk) disable iff (in_reset)
      kept_held_alloc_valid && replay_active && (kept_held_alloc_bank == replay_bank) |->
      !hold_take);

  // COVERAGE
  c_patch_stall :
  cover property (@(posedge clk) disable iff (in_reset) hqr_ror_patch_valid && !ror_hqr_patch_ready);

  c_verdict_stall :
  cover property (@(posedge clk) disable iff (in_reset)
      hqr_rxc_verdict_valid && !rxc_hqr_verdict_ready);

  c_deliver :
  cover property (@(posedge clk) disable iff (in_reset)
      hqr_rxc_verdict_valid && rxc_hqr_verdict_ready && hqr_rxc_verdict.deliver);

  c_release :
  cover property (@(posedge clk) disable iff (in_reset)
      hqr_rxc_verdict_valid && rxc_hqr_verdict_ready && !hqr_rxc_verdict.deliver);

  c_flush_live :
  cover property (@(posedge clk) disable iff (in_reset) link_flush && (live_count_q != '0));

endmodule

`ifndef SYNTHESIS
bind bnh_harq_rx_held bnh_harq_rx_chk #(
    .HARQ_KEEP(HARQ_KEEP),
    .CRC_LAT  (CRC_LAT)
) u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_flush           (link_flush),
    .rxc_hqr_hold_valid   (rxc_hqr_hold_valid),
    .hqr_rxc_hold_room    (hqr_rxc_hold_room),
    .hold_take            (hold_take),
    .hold_idx             (hold_idx),
    .hold_bank            (hold_bank_q),
    .regions              (4'(regions_q)),
    .heard_full           (heard_q[heard_tail_q].valid && (hrx_held_start || plain_push)),
    .kept_held_feed_start (kept_held_feed_start),
    .kept_held_alloc_valid(kept_held_alloc_valid),
    .kept_held_alloc_bank (kept_held_alloc_bank),
    .patch_ro_valid       (patch_ro_valid),
    .ro_patch_ready       (ro_patch_ready),
    .patch_ro_idx         (patch_ro_idx),
    .hqr_ror_patch_valid  (hqr_ror_patch_valid),
    .ror_hqr_patch_ready  (ror_hqr_patch_ready),
    .hqr_ror_patch_addr   (hqr_ror_patch_addr),
    .query_take           (query_take),
    .query_crc_idx        (query_crc_idx),
    .crc_verdict_valid    (crc_verdict_valid),
    .crc_verdict_idx      (crc_verdict_idx),
    .answer               (answer),
    .hqr_rxc_verdict_valid(hqr_rxc_verdict_valid),
    .hqr_rxc_verdict      (hqr_rxc_verdict),
    .rxc_hqr_verdict_ready(rxc_hqr_verdict_ready),
    .verdict_push         (answer_valid_q),
    .verdict_push_ready   (verdict_push_ready),
    .replay_active        (replay_active_q),
    .replay_bank          (replay_bank_q),
    .replay_finish        (replay_finish),
    .done_take            (done_take)
);
`endif
