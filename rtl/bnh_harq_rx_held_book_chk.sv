// Bound assertions for the held queue's bookkeeping: every record ends once, banks wait for their replay.
module bnh_harq_rx_held_book_chk
  import bnh_pkg::*;
#(
    parameter int unsigned HARQ_KEEP = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           link_flush,
    input logic                           hold_take,
    input logic          [HELD_IDX_W-1:0] hold_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that a verdict carries are checked
    input hold_rec_t                      rxc_hqr_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           hold_bank,
    input logic                           kept_held_alloc_valid,
    input logic                           kept_held_alloc_bank,
    input logic                           kept_held_feed_start,
    input logic                           kept_held_feed_bank,
    input logic                           replay_finish,
    input logic                           query_take,
    input logic          [HELD_IDX_W-1:0] query_crc_idx,
    input logic                           hqr_rxc_verdict_valid,
    input harq_verdict_t                  hqr_rxc_verdict,
    input logic                           rxc_hqr_verdict_ready
);

  localparam int unsigned HELD = 2 * HARQ_KEEP;
  localparam int unsigned REC_W = $clog2(HELD);
  localparam int unsigned CNT_W = REC_W + 1;

  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   seq;
    logic [SEQ_W-1:0]   class_seq;
  } tag_t;

  logic in_reset;

  assign in_reset = !rst_n;

  // RECORD SHADOW
  // live from the hold, asked from the query until the verdict leaves
  logic [ HELD-1:0]            live_q;
  logic [ HELD-1:0]            asked_q;
  tag_t [ HELD-1:0]            tag_q;
  logic [ HELD-1:0][REC_W-1:0] order_q;  // asked records in verdict order
  logic [CNT_W-1:0]            order_count_q;
  logic                        verdict_go;
  logic [REC_W-1:0]            verdict_rec;
  logic [      1:0]            bank_idle;
  logic [      1:0]            replay_run_q;  // from a replay's start until its resolution ends
  logic                        replay_bank_q;

  assign verdict_go  = hqr_rxc_verdict_valid && rxc_hqr_verdict_ready;
  assign verdict_rec = order_q[0];

  always_comb begin
    bank_idle = '1;
    for (int r = 0; r < HELD; r++) begin
      if (live_q[r]) begin
        bank_idle[r/HARQ_KEEP] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      asked_q       <= '0;
      order_count_q <= '0;
      replay_run_q  <= '0;
      replay_bank_q <= 1'b0;
    end else if (link_flush) begin
      live_q        <= '0;
      asked_q       <= '0;
      order_count_q <= '0;
      replay_run_q  <= '0;
    end else begin
      if (verdict_go) begin
        live_q[verdict_rec]  <= 1'b0;
        asked_q[verdict_rec] <= 1'b0;
        for (int i = 0; i < HELD - 1; i++) begin
          order_q[i] <= order_q[i+1];
        end
      end
      if (hold_take) begin
        live_q[REC_W'(hold_idx)] <= 1'b1;
      end
      if (query_take) begin
        asked_q[REC_W'(query_crc_idx)] <= 1'b1;
        order_q[REC_W'(order_count_q-CNT_W'(verdict_go))] <= REC_W'(query_crc_idx);
      end
      order_count_q <= order_count_q + CNT_W'(query_take) - CNT_W'(verdict_go);

      if (kept_held_feed_start) begin
        replay_run_q  <= kept_held_feed_bank ? 2'b10 : 2'b01;
        replay_bank_q <= kept_held_feed_bank;
      end else if (replay_finish) begin
        replay_run_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_take) begin
      tag_q[REC_W'(hold_idx)] <= '{
          cls: rxc_hqr_hold.cls,
          seq: rxc_hqr_hold.seq,
          class_seq: rxc_hqr_hold.class_seq
      };
    end
  end

  // ASSERTIONS
  // A hold takes an ended record of its burst's bank, never one of a bank under replay
  a_hold_ended_record :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take |-> ((HELD_IDX_W + 1)'(hold_idx) < (HELD_IDX_W + 1)'(HELD)) && !live_q[REC_W'(hold_idx)]);

  a_hold_filling_bank :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take |-> (hold_idx[REC_W-1] == hold_bank));

  a_hold_not_replayed :
  assert property (@(posedge clk) disable iff (in_reset) hold_take |-> !replay_run_q[hold_bank]);

  // Each live record is queried once
  a_query_live_once :
  assert property (@(posedge clk) disable iff (in_reset)
      query_take |-> ((HELD_IDX_W + 1)'(query_crc_idx) < (HELD_IDX_W + 1)'(HELD)) && live_q[REC_W'(query_crc_idx)] &&
          !asked_q[REC_W'(query_crc_idx)]);

  // Each verdict ends the oldest queried record and names it
  a_verdict_asked :
  assert property (@(posedge clk) disable iff (in_reset) verdict_go |-> order_count_q != '0);

  a_verdict_names_record :
  assert property (@(posedge clk) disable iff (in_reset)
      verdict_go && (order_count_q != '0) |->
          (hqr_rxc_verdict.cls == tag_q[verdict_rec].cls) &&
          (hqr_rxc_verdict.seq == tag_q[verdict_rec].seq) &&
          (hqr_rxc_verdict.class_seq == tag_q[verdict_rec].class_seq));

  // A flush ends every record. A verdict taken in its cycle is void, and none is offered after it.
  a_no_verdict_after_flush :
  assert property (@(posedge clk) disable iff (in_reset) link_flush |=> !hqr_rxc_verdict_valid);

  // A replay's resolution ends only once every record of its bank has ended, and the next replay
  // starts only after it
  a_replay_records_ended :
  assert property (@(posedge clk) disable iff (in_reset)
      replay_finish |-> bank_idle[replay_bank_q]);

  a_replay_one_at_a_time :
  assert property (@(posedge clk) disable iff (in_reset)
      kept_held_feed_start && !link_flush |-> replay_run_q == '0);

  // A bank goes to a new burst with its records ended, or under its own replay
  a_alloc_records_ended :
  assert property (@(posedge clk) disable iff (in_reset)
      kept_held_alloc_valid && !link_flush |->
          bank_idle[kept_held_alloc_bank] || replay_run_q[kept_held_alloc_bank]);

  // COVER
  c_verdict_recovered :
  cover property (@(posedge clk) disable iff (in_reset) verdict_go && hqr_rxc_verdict.deliver);

  c_replay_resolved :
  cover property (@(posedge clk) disable iff (in_reset) replay_finish);

endmodule

`ifndef SYNTHESIS
bind bnh_harq_rx_held bnh_harq_rx_held_book_chk #(
    .HARQ_KEEP(HARQ_KEEP)
) u_book_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_flush           (link_flush),
    .hold_take            (hold_take),
    .hold_idx             (hold_idx),
    .rxc_hqr_hold         (rxc_hqr_hold),
    .hold_bank            (hold_bank_q),
    .kept_held_alloc_valid(kept_held_alloc_valid),
    .kept_held_alloc_bank (kept_held_alloc_bank),
    .kept_held_feed_start (kept_held_feed_start),
    .kept_held_feed_bank  (kept_held_feed_bank),
    .replay_finish        (replay_finish),
    .query_take           (query_take),
    .query_crc_idx        (query_crc_idx),
    .hqr_rxc_verdict_valid(hqr_rxc_verdict_valid),
    .hqr_rxc_verdict      (hqr_rxc_verdict),
    .rxc_hqr_verdict_ready(rxc_hqr_verdict_ready)
);
`endif
