// Bound assertions for the IRS decoder block queue, solver timing and output beats.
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
    input logic [4:0] stat_failed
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

endmodule

`ifndef SYNTHESIS
bind bnh_irs_dec bnh_irs_dec_chk #(
    .IRS_DEPTH(IRS_DEPTH)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid_q       (in_valid_q),
    .in_first_q       (in_first_q),
    .blk_end          (blk_end),
    .blk_beat_zero    (bidx_q == '0),
    .bm_start_q       (bm_start_q),
    .bm_busy_q        (bm_busy_q),
    .bm_done_q        (bm_done_q),
    .cnt_load         (cnt_load),
    .pop              (pop),
    .act_q            (act_q),
    .desc_cnt_q       (desc_cnt_q),
    .wr_ptr_q         (wr_ptr_q),
    .cur_base         (cur_q.base),
    .head_base        (head.base),
    .ob_q             (6'(ob_q)),
    .spill_valid_q    (u_pack.spill_valid_q),
    .pack_emit        (u_pack.emit),
    .dec_rxc_valid    (dec_rxc_valid),
    .dec_rxc_first    (dec_rxc_first),
    .dec_rxc_last     (dec_rxc_last),
    .dec_la_stat_valid(dec_la_stat_valid),
    .stat_codewords   (dec_la_stat.codewords),
    .stat_failed      (dec_la_stat.failed)
);
`endif
