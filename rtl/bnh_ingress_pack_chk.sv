// Bound assertions for one class packer: held beats and the block limit.
module bnh_ingress_pack_chk
  import bnh_pkg::*;
#(
    parameter int unsigned FID_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                              go,
    input logic                              to_hold0,
    input logic                              to_hold1,
    input logic                              hold0_patch,
    input logic                              hold1_patch,
    input logic [            1:0]            hold_valid_q,
    input logic [            1:0]            hold_final_q,
    input logic [            1:0][FID_W-1:0] hold_fid_q,
    input logic                              wr_gnt,
    input logic [            1:0]            wsel,
    input logic                              desc_gnt,
    input logic [      FID_W-1:0]            desc_fid,
    input logic                              blk_gnt,
    input logic [  BLK_CNT_W-1:0]            held_blks_q,
    input logic [  BLK_CNT_W-1:0]            tx_limit,
    input logic                              freed_valid,
    input logic [FRAG_BLKS_W-1:0]            freed_nblk
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions are off in reset; a separate net keeps rst_n a pure asynchronous reset
  logic chk_off;

  assign chk_off = !rst_n;

  default disable iff (chk_off);

  // HELD BEATS: filled once, patched once, written once
  ap_hold0_free :
  assert property (go && to_hold0 |-> (hold_valid_q == 2'b00));
  ap_hold1_free :
  assert property (go && to_hold1 |-> !hold_valid_q[1]);
  ap_hold0_patch :
  assert property (go && hold0_patch |-> hold_valid_q[0] && !hold_final_q[0]);
  ap_hold1_patch :
  assert property (go && hold1_patch |-> hold_valid_q[1] && !hold_final_q[1]);
  ap_hold_write_final :
  assert property (wr_gnt && (wsel != 2'd2) |-> hold_valid_q[wsel[0]] && hold_final_q[wsel[0]]);

  // No descriptor while a held beat of its fragment is unwritten
  for (genvar h = 0; h < 2; h++) begin : g_hold
    ap_hold_write_clears :
    assert property (wr_gnt && (wsel == 2'(h)) |=> !hold_valid_q[h]);
    ap_desc_after_hold :
    assert property (desc_gnt |-> !(hold_valid_q[h] && (hold_fid_q[h] == desc_fid)));
  end

  // BLOCK LIMIT
  ap_blk_limit :
  assert property (blk_gnt |-> (held_blks_q < tx_limit));
  ap_freed_held :
  assert property (freed_valid |-> (32'(held_blks_q) + 32'(blk_gnt) >= 32'(freed_nblk)));

endmodule

`ifndef SYNTHESIS
bind bnh_ingress_pack bnh_ingress_pack_chk #(
    .FID_W(FID_W)
) u_pack_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .go          (go),
    .to_hold0    (to_hold0),
    .to_hold1    (to_hold1),
    .hold0_patch (hold0_patch),
    .hold1_patch (hold1_patch),
    .hold_valid_q(hold_valid_q),
    .hold_final_q(hold_final_q),
    .hold_fid_q  (hold_fid_q),
    .wr_gnt      (wr_gnt),
    .wsel        (wsel),
    .desc_gnt    (desc_gnt),
    .desc_fid    (dsel ? pk_head.fid : cf_head.fid),
    .blk_gnt     (blk_gnt),
    .held_blks_q (held_blks_q),
    .tx_limit    (tx_limit),
    .freed_valid (freed_valid),
    .freed_nblk  (freed_nblk)
);
`endif
