// Bound assertions for the HARQ kept store: bank reuse, offers, done records and link-down.
module bnh_harq_kept_chk
  import bnh_pkg::*;
#(
    parameter int unsigned HARQ_KEEP = 16,
    parameter int unsigned COUNT_W   = 5,
    parameter int unsigned KEEP_W    = 4,
    parameter int unsigned OWED_W    = 6
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        ctl_hqr_linkdown,
    input logic                                        hdr_hqr_start,
    input logic                                        dec_hqr_valid,
    input logic        [KEEP_CNT_W-1:0]                hqr_dec_limit,
    input logic                                        hqr_ptc_valid,
    input logic                                        ptc_hqr_ready,
    input logic                                        hqr_ptc_done,
    input logic                                        hqr_ptc_replay_end,
    input logic        [           1:0][          2:0] bank_state,
    input logic        [           1:0][  COUNT_W-1:0] bank_count,
    input logic        [           1:0][HARQ_KEEP-1:0] bank_got,
    input logic                                        alloc_ok,
    input logic                                        alloc_bank,
    input logic                                        feed_start,
    input logic                                        feed_finish,
    input logic                                        feed_bank,
    input logic                                        feed_skip,
    input logic        [           1:0]                bank_any,
    input logic        [           1:0][          2:0] bank_skip,
    input logic        [           2:0]                owed_pulses,
    input logic                                        span_valid,
    input logic        [ IRS_BLK_W-1:0]                span_first,
    input logic        [ IRS_BLK_W-1:0]                span_last,
    input int unsigned                                 span_blocks,
    input logic                                        accept_f,
    input logic                                        bank_f,
    input logic        [    KEEP_W-1:0]                index_f,
    input logic                                        ir_end_f,
    input logic        [    OWED_W-1:0]                owed
);

  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] FILL = 3'd1;
  localparam logic [2:0] WAIT = 3'd2;
  localparam logic [2:0] FEED = 3'd4;

  logic             in_reset;
  logic             fill_any;
  logic             fill_bank;
  logic             done_out;
  logic [COUNT_W:0] dones_q;  // done records of the bank being fed
  logic [COUNT_W:0] skips_q;  // codewords of that bank left without a decode

  assign in_reset  = !rst_n;
  assign fill_any  = (bank_state[0] == FILL) || (bank_state[1] == FILL);
  assign fill_bank = bank_state[0] != FILL;
  assign done_out  = hqr_ptc_valid && ptc_hqr_ready && hqr_ptc_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dones_q <= '0;
      skips_q <= '0;
    end else if (ctl_hqr_linkdown || feed_start) begin
      dones_q <= '0;
      skips_q <= '0;
    end else begin
      dones_q <= dones_q + (COUNT_W + 1)'(done_out);
      skips_q <= skips_q + (COUNT_W + 1)'(feed_skip);
    end
  end

  // BANKS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset)
      alloc_ok |-> (bank_state[alloc_bank] == FREE) ||
                   ((bank_state[alloc_bank] == FILL) && (bank_count[alloc_bank] == '0)))
  else $error("bnh_harq_kept: bank given to a burst while in use");

  a_feed_no_reuse :
  assert property (@(posedge clk) disable iff (in_reset)
      bank_state[0] == FEED |=> (bank_state[0] == FEED) || (bank_state[0] == FREE))
  else $error("bnh_harq_kept: bank 0 left its replay other than by freeing");

  a_feed_no_reuse_1 :
  assert property (@(posedge clk) disable iff (in_reset)
      bank_state[1] == FEED |=> (bank_state[1] == FEED) || (bank_state[1] == FREE))
  else $error("bnh_harq_kept: bank 1 left its replay other than by freeing");

  a_one_fill :
  assert property (@(posedge clk) disable iff (in_reset)
      !((bank_state[0] == FILL) && (bank_state[1] == FILL)))
  else $error("bnh_harq_kept: both banks filling");

  // Both banks wait only when a burst was heard before the end pulse of the one before it, and
  // then for different pulses
  a_waits_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      (bank_state[0] == WAIT) && (bank_state[1] == WAIT) |-> bank_skip[0] != bank_skip[1])
  else $error("bnh_harq_kept: both banks wait for the same end pulse");

  a_span_marked_whole :
  assert property (@(posedge clk) disable iff (in_reset)
      span_valid |-> (span_first <= span_last) && (32'(span_last - span_first) < span_blocks))
  else $error("bnh_harq_kept: held fragment spans more blocks than are marked");

  a_owed_pulses_bound :
  assert property (@(posedge clk) disable iff (in_reset) owed_pulses != '1)
  else $error("bnh_harq_kept: end pulse count overflow");

  a_one_feed :
  assert property (@(posedge clk) disable iff (in_reset)
      !((bank_state[0] == FEED) && (bank_state[1] == FEED)))
  else $error("bnh_harq_kept: both banks feeding the replay decoder");

  // OFFERS
  a_offer_in_limit :
  assert property (@(posedge clk) disable iff (in_reset)
      dec_hqr_valid && !ctl_hqr_linkdown |-> fill_any &&
          (32'(bank_count[fill_bank]) < 32'(hqr_dec_limit)))
  else $error("bnh_harq_kept: offer beyond the limit");

  a_limit_values :
  assert property (@(posedge clk) disable iff (in_reset)
      (hqr_dec_limit == '0) || (32'(hqr_dec_limit) == HARQ_KEEP))
  else $error("bnh_harq_kept: limit neither zero nor HARQ_KEEP");

  // IR ENTRIES
  a_accept_kept :
  assert property (@(posedge clk) disable iff (in_reset)
      accept_f |-> (bank_state[bank_f] == WAIT) && (32'(index_f) < 32'(bank_count[bank_f])) &&
          !bank_got[bank_f][index_f])
  else $error("bnh_harq_kept: entry accepted for a codeword not kept or already given one");

  // DONE RECORDS
  a_one_done_each :
  assert property (@(posedge clk) disable iff (in_reset)
      feed_finish && !ctl_hqr_linkdown && bank_any[feed_bank] |->
          32'(dones_q) + 32'(skips_q) == 32'(bank_count[feed_bank]))
  else $error("bnh_harq_kept: replay ended with done records and skips unlike the kept count");

  a_none_no_done :
  assert property (@(posedge clk) disable iff (in_reset)
      feed_finish && !ctl_hqr_linkdown && !bank_any[feed_bank] |->
          (dones_q == '0) && (skips_q == '0))
  else $error("bnh_harq_kept: a bank without entries was replayed");

  a_no_extra_done :
  assert property (@(posedge clk) disable iff (in_reset)
      done_out |-> (bank_state[feed_bank] == FEED) &&
          (32'(dones_q) + 32'(skips_q) < 32'(bank_count[feed_bank])))
  else $error("bnh_harq_kept: done record beyond the kept codewords");

  a_owed_bound :
  assert property (@(posedge clk) disable iff (in_reset) owed != '1)
  else $error("bnh_harq_kept: owed count overflow");

  // LINK-DOWN
  a_linkdown_clears :
  assert property (@(posedge clk) disable iff (in_reset)
      ctl_hqr_linkdown |=> (bank_state[0] == FREE) && (bank_state[1] == FREE) &&
          !hqr_ptc_valid && (hqr_dec_limit == '0) && (bank_got == '0) && !hqr_ptc_replay_end)
  else $error("bnh_harq_kept: link-down left state behind");

  // COVERAGE
  c_both_busy :
  cover property (@(posedge clk) disable iff (in_reset) hdr_hqr_start && !alloc_ok &&
      (bank_state[0] != FREE) && (bank_state[1] != FREE));

  c_both_wait :
  cover property (@(posedge clk) disable iff (in_reset)
      (bank_state[0] == WAIT) && (bank_state[1] == WAIT));

  c_end_empty :
  cover property (@(posedge clk) disable iff (in_reset) ir_end_f &&
      ((bank_state[0] == WAIT) || (bank_state[1] == WAIT)));

  c_output_stall :
  cover property (@(posedge clk) disable iff (in_reset) hqr_ptc_valid && !ptc_hqr_ready);

endmodule

`ifndef SYNTHESIS
bind bnh_harq_kept bnh_harq_kept_chk #(
    .HARQ_KEEP(HARQ_KEEP),
    .COUNT_W  (COUNT_W),
    .KEEP_W   (KEEP_W),
    .OWED_W   (OWED_W)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_hqr_linkdown  (ctl_hqr_linkdown),
    .hdr_hqr_start     (hdr_hqr_start),
    .dec_hqr_valid     (dec_hqr_valid),
    .hqr_dec_limit     (hqr_dec_limit),
    .hqr_ptc_valid     (hqr_ptc_valid),
    .ptc_hqr_ready     (ptc_hqr_ready),
    .hqr_ptc_done      (hqr_ptc_done),
    .hqr_ptc_replay_end(hqr_ptc_replay_end),
    .bank_state        (bank_state_q),
    .bank_count        (bank_count_q),
    .bank_got          (bank_got_q),
    .alloc_ok          (alloc_ok),
    .alloc_bank        (alloc_bank),
    .feed_start        (feed_start),
    .feed_finish       (feed_finish),
    .feed_bank         (feed_bank),
    .feed_skip         (feed_skip),
    .bank_any          (bank_any_q),
    .bank_skip         (bank_skip_q),
    .owed_pulses       (owed_pulses_q),
    .span_valid        (span_valid_q),
    .span_first        (span_first_q),
    .span_last         (span_last_q),
    .span_blocks       (SPAN_BLOCKS),
    .accept_f          (accept_f),
    .bank_f            (bank_f),
    .index_f           (index_f),
    .ir_end_f          (ir_end_f),
    .owed              (owed_q)
);
`endif
