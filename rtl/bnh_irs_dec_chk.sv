// Bound assertions for the IRS decoder block queue, solver timing, output beats and kept codewords.
module bnh_irs_dec_chk
  import bnh_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid_q,
    input logic       in_first_q,
    input logic       blk_end,
    input logic       blk_beat_zero,
    input logic       bm_start_q,
    input logic       bm_busy_q,
    input logic       bm_done_q,
    input logic       cnt_load,
    input logic       pop,
    input logic       act_q,
    input logic [3:0] desc_cnt_q,
    input logic [7:0] wr_ptr_q,
    input logic [7:0] cur_base,
    input logic [7:0] head_base,
    input logic [5:0] ob_q,
    input logic       spill_valid_q,
    input logic       pack_emit,
    input logic       dec_rxc_valid,
    input logic       dec_rxc_first,
    input logic       dec_rxc_last,
    input logic       dec_la_stat_valid,
    input logic [4:0] stat_codewords,
    input logic [4:0] stat_failed,

    // kept codewords
    input logic                       harq_en,             // low at a link-down
    input logic                       head_harq,
    input logic                       head_trunc,
    input fec_mode_e                  head_mode,
    input logic      [ IRS_BLK_W-1:0] head_index,
    input logic      [KEEP_CNT_W-1:0] head_limit,
    input logic                       head_keep,
    input logic                       head_any_suspect,
    input logic      [           4:0] head_flagged,
    input logic      [KEEP_CNT_W-1:0] keep_total_q,
    input logic                       tag_valid,
    input logic                       tag_first,
    input logic                       tag_keep,
    input logic                       tag_chien,
    input logic                       tag_capture,
    input logic                       snap_en,
    input logic      [           2:0] snap_slot,
    input logic                       slot_free,            // read-out over, block not kept
    input logic      [           2:0] free_slot,
    input logic                       round_end,
    input logic      [           2:0] round_slot,
    input logic                       round_start,
    input logic                       round_act_q,
    input logic                       store_rd_en,
    input logic                       store_rd_drain,       // read of the slot being written
    input logic                       dec_hqr_valid,
    input logic      [ IRS_BLK_W-1:0] dec_hqr_block,
    input logic                       dec_hqr_suspect,
    input fec_mode_e                  dec_hqr_mode,
    input logic      [           4:0] dec_hqr_kept_inc,
    input logic      [           4:0] dec_hqr_notkept_inc,
    input logic      [BEAT_BYTES-1:0] dec_rxc_fail,
    input logic      [BEAT_BYTES-1:0] dec_rxc_suspect,
    input logic      [BEAT_BYTES-1:0] dec_rxc_kept
);

  localparam int unsigned DESC_DEPTH = 8;

  // The receive side cannot be stalled, so every one of these is a lost block
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_end && !pop |-> 32'(desc_cnt_q) < DESC_DEPTH)
  else $error("bnh_irs_dec: block queue overflow");

  // Beats between the oldest unread one and the write pointer
  logic [7:0] oldest;
  logic [7:0] in_use;

  assign oldest = act_q ? (cur_base + 8'(ob_q)) : (desc_cnt_q != '0) ? head_base : wr_ptr_q;
  assign in_use = wr_ptr_q - oldest;

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_q && (act_q || (desc_cnt_q != '0)) |-> in_use != '0)
  else $error("bnh_irs_dec: delay buffer overrun");

  a_bm_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_start_q |-> !bm_busy_q && (!bm_done_q || cnt_load))
  else $error("bnh_irs_dec: BM started before its last result was taken");

  a_spill_slot :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid_q |-> !pack_emit)
  else $error("bnh_irs_dec: flush beat collides with a new beat");

  // INPUT FRAMING
  a_first_at_block :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_q && in_first_q |-> blk_beat_zero)
  else $error("bnh_irs_dec: region started inside a block");

  // OUTPUT
  a_flags_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_rxc_first || dec_rxc_last) |-> dec_rxc_valid)
  else $error("bnh_irs_dec: first or last without valid");

  a_stat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_la_stat_valid |-> (stat_failed <= stat_codewords) && (stat_codewords == 5'(IRS_DEPTH)))
  else $error("bnh_irs_dec: block statistics out of range");

  // KEEP DECISION
  a_keep_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_keep |-> head_harq && !head_trunc && (head_flagged != '0))
  else $error("bnh_irs_dec: block kept without HARQ or without a failed or suspect codeword");

  a_suspect_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_any_suspect |-> head_harq && (head_mode == MODE_RS249))
  else $error("bnh_irs_dec: suspect codeword outside RS(255,249) with HARQ on");

  a_keep_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> keep_total_q <= $past(head_limit))
  else $error("bnh_irs_dec: kept codewords of the burst over its limit");

  a_kept_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_hqr_kept_inc != '0 || dec_hqr_notkept_inc != '0 |-> dec_la_stat_valid &&
      (dec_hqr_kept_inc == '0 || dec_hqr_notkept_inc == '0) &&
      (dec_hqr_kept_inc <= stat_codewords) && (dec_hqr_notkept_inc <= stat_failed))
  else $error("bnh_irs_dec: kept and not-kept counts out of range");

  // Nothing is offered or counted once the enable has fallen at a link-down
  a_quiet_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !harq_en |=> !dec_hqr_valid && (dec_hqr_kept_inc == '0) && (dec_hqr_notkept_inc == '0))
  else $error("bnh_irs_dec: codeword offered or counted after the HARQ enable fell");

  // The kept mark stays the same over the data beats of a block, except that a link-down clears it
  logic tag_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_keep_q <= 1'b0;
    end else if (tag_valid || !harq_en) begin
      tag_keep_q <= tag_keep && harq_en;
    end
  end

  a_kept_flag_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid && !tag_first |-> tag_keep == tag_keep_q)
  else $error("bnh_irs_dec: kept flag changed within a block");

  // Only failed and suspect bytes can be kept
  a_kept_bytes_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_rxc_valid |-> (dec_rxc_kept & ~(dec_rxc_fail | dec_rxc_suspect)) == '0)
  else $error("bnh_irs_dec: kept mark on a byte neither failed nor suspect");

  a_parity_read_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tag_chien && !tag_valid |-> tag_capture)
  else $error("bnh_irs_dec: parity beat read for a block without a kept suspect");

  // SYNDROME STORE AND OFFERS
  // A store slot is busy from its snapshot to the end of its block's read-out, or of its offers
  logic [7:0] slot_busy_q;
  logic [7:0] slot_set;
  logic [7:0] slot_clr;

  always_comb begin
    slot_set = '0;
    slot_clr = '0;
    if (snap_en) begin
      slot_set[snap_slot] = 1'b1;
    end
    if (slot_free) begin
      slot_clr[free_slot] = 1'b1;
    end
    if (round_end) begin
      slot_clr[round_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_clr) | slot_set;
    end
  end

  a_store_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) snap_en |-> !slot_busy_q[snap_slot])
  else $error("bnh_irs_dec: syndrome store slot overwritten before its block was offered");

  a_store_written :
  assert property (@(posedge clk) disable iff (!rst_n) store_rd_en |-> !store_rd_drain)
  else $error("bnh_irs_dec: syndromes read before they were written");

  a_round_free :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> !round_act_q)
  else $error("bnh_irs_dec: offer round started over a running one");

  // Offers follow the kept decisions, each kept block with exactly its failed and suspect codewords.
  // A link-down drops the kept blocks still waiting for their offers.
  localparam int unsigned KEPT_DEPTH = 4;

  logic      [KEPT_DEPTH-1:0][IRS_BLK_W-1:0] kept_index_q;
  logic      [KEPT_DEPTH-1:0][          4:0] kept_left_q;
  fec_mode_e [KEPT_DEPTH-1:0]                kept_mode_q;
  logic      [           2:0]                kept_cnt_q;
  logic                                      kept_push;
  logic                                      kept_pop;
  logic                                      kept_started_q;  // the oldest kept block has offered

  assign kept_push = pop && head_keep;
  assign kept_pop  = dec_hqr_valid && (kept_cnt_q != '0) && (kept_left_q[0] == 5'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_index_q <= '0;
      kept_left_q  <= '0;
      kept_mode_q  <= '{default: MODE_OFF};
      kept_cnt_q   <= '0;
    end else if (!harq_en) begin
      kept_cnt_q <= '0;
    end else begin
      if (dec_hqr_valid && (kept_cnt_q != '0)) begin
        kept_left_q[0] <= kept_left_q[0] - 5'd1;
      end
      if (kept_pop) begin
        for (int unsigned i = 0; i + 1 < KEPT_DEPTH; i++) begin
          kept_index_q[i] <= kept_index_q[i+1];
          kept_left_q[i]  <= kept_left_q[i+1];
          kept_mode_q[i]  <= kept_mode_q[i+1];
        end
      end
      if (kept_push) begin
        kept_index_q[3'(kept_cnt_q)-3'(kept_pop)] <= head_index;
        kept_left_q[3'(kept_cnt_q)-3'(kept_pop)]  <= head_flagged;
        kept_mode_q[3'(kept_cnt_q)-3'(kept_pop)]  <= head_mode;
      end
      kept_cnt_q <= kept_cnt_q + 3'(kept_push) - 3'(kept_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_started_q <= 1'b0;
    end else if (kept_pop || !harq_en) begin
      kept_started_q <= 1'b0;
    end else if (dec_hqr_valid) begin
      kept_started_q <= 1'b1;
    end
  end

  a_kept_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) kept_push |-> 32'(kept_cnt_q) < KEPT_DEPTH)
  else $error("bnh_irs_dec: more kept blocks waiting for their offers than expected");

  a_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_hqr_valid |-> (kept_cnt_q != '0) && (dec_hqr_block == kept_index_q[0]) &&
      (dec_hqr_mode == kept_mode_q[0]))
  else $error("bnh_irs_dec: codeword offered outside a kept block");

  a_offer_suspect_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_hqr_valid && dec_hqr_suspect |-> dec_hqr_mode == MODE_RS249)
  else $error("bnh_irs_dec: suspect offered outside RS(255,249)");

  // Rounds are far apart, so the last round's offers are all out when the next one starts
  a_offer_whole :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> !kept_started_q)
  else $error("bnh_irs_dec: block offered in part");

endmodule

`ifndef SYNTHESIS
bind bnh_irs_dec bnh_irs_dec_chk #(
    .IRS_DEPTH(IRS_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_q(in_valid_q),
    .in_first_q(in_first_q),
    .blk_end(blk_end),
    .blk_beat_zero(bidx_q == '0),
    .bm_start_q(bm_start_q),
    .bm_busy_q(bm_busy_q),
    .bm_done_q(bm_done_q),
    .cnt_load(cnt_load),
    .pop(pop),
    .act_q(act_q),
    .desc_cnt_q(desc_cnt_q),
    .wr_ptr_q(wr_ptr_q),
    .cur_base(cur_q.base),
    .head_base(head.base),
    .ob_q(6'(ob_q)),
    .spill_valid_q(u_pack.spill_valid_q),
    .pack_emit(u_pack.emit),
    .dec_rxc_valid(dec_rxc_valid),
    .dec_rxc_first(dec_rxc_first),
    .dec_rxc_last(dec_rxc_last),
    .dec_la_stat_valid(dec_la_stat_valid),
    .stat_codewords(dec_la_stat.codewords),
    .stat_failed(dec_la_stat.failed),
    .harq_en(hqr_dec_en),
    .head_harq(head_harq),
    .head_trunc(head.trunc),
    .head_mode(head.mode),
    .head_index(head.index),
    .head_limit(head.limit),
    .head_keep(head_keep),
    .head_any_suspect(head_suspect != '0),
    .head_flagged(5'(head_flagged)),
    .keep_total_q(keep_total_q),
    .tag_valid(tag_q[2].valid),
    .tag_first(tag_q[2].first),
    .tag_keep(tag_q[2].keep),
    .tag_chien(tag_q[2].chien),
    .tag_capture(tag_q[2].capture),
    .snap_en(u_keep.snap_en),
    .snap_slot(3'(u_keep.snap_slot_q)),
    .slot_free(u_keep.beat_valid && u_keep.beat_last && u_keep.blk_stored && !u_keep.blk_keep),
    .free_slot(3'(u_keep.rd_slot_q)),
    .round_end(u_keep.round_act_q && ((u_keep.round_lane_q == '1) || u_keep.flush)),
    .round_slot(3'(u_keep.bank_slot_q)),
    .round_start(u_keep.round_start),
    .round_act_q(u_keep.round_act_q),
    .store_rd_en(u_keep.rd_en),
    .store_rd_drain(u_keep.drain_act_q && (u_keep.bank_slot_q == u_keep.drain_slot_q)),
    .dec_hqr_valid(dec_hqr_valid),
    .dec_hqr_block(dec_hqr_cw.block),
    .dec_hqr_suspect(dec_hqr_cw.suspect),
    .dec_hqr_mode(dec_hqr_cw.mode),
    .dec_hqr_kept_inc(dec_hqr_kept_inc),
    .dec_hqr_notkept_inc(dec_hqr_notkept_inc),
    .dec_rxc_fail(dec_rxc_fail),
    .dec_rxc_suspect(dec_rxc_suspect),
    .dec_rxc_kept(dec_rxc_kept)
);
`endif
