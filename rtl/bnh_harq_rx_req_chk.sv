// Bound assertions for the HARQ request section: offers per ack_done, length, sizes and reads.
module bnh_harq_rx_req_chk
  import bnh_pkg::*;
#(
    parameter int unsigned HARQ_KEEP = 16,
    parameter int unsigned HARQ_HELD = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             bst_all_linkdown,
    input logic             hrx_hqr_start,
    input logic             rxc_hqr_ack_done,
    input logic             hqr_rxc_held_rd_en,
    input logic      [ 7:0] hqr_rxc_held_rd_addr,
    input logic             rxc_hqr_held_rd_gnt,
    input logic             hqr_bst_req_valid,
    input logic      [15:0] hqr_bst_req_len,
    input logic             bst_hqr_req_rd_en,
    input logic      [ 6:0] bst_hqr_req_rd_addr,
    input logic             bst_hqr_req_taken,
    input logic             bst_hqr_req_hold,
    /* verilator lint_off UNUSEDSIGNAL */
    input req_head_t        sec_head,              // burst_num is the model's to check
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             order_ready,
    input logic             order_hdr_alone,       // entry of a burst heard as its header alone
    input logic             req_ready,
    input logic             scan_valid,
    input logic             scan_taking,
    input logic      [ 4:0] scan_count,
    input logic      [ 4:0] take,
    input logic      [15:0] blocks,                // block entries of the build
    input logic      [15:0] ranges,                // range entries written so far
    input logic             cq_overflow,
    input logic             window_current,        // the scan holds a current chunk
    input logic             window_next,           // and the one after it
    input logic             window_count,          // its sent and left entries add up
    input logic             offer_late             // a kept codeword offered to a sealed bank
);

  localparam int unsigned ENTRIES_MAX = (REQ_LEN_MAX - REQ_HEAD_BYTES - CRC32_BYTES) / REQ_ENTRY_BYTES;

  logic             in_reset;
  logic             owed_q;  // an ack_done not yet answered by a section
  logic             valid_q;
  logic             rise;
  logic             linkdown_q;
  logic             steady;  // offered in this cycle and the last, no link-down between
  logic      [15:0] len_q;
  req_head_t        head_q;

  assign in_reset = !rst_n;
  assign rise     = hqr_bst_req_valid && !valid_q;
  assign steady   = hqr_bst_req_valid && valid_q && !linkdown_q;

  always_ff @(posedge clk) begin
    len_q  <= hqr_bst_req_len;
    head_q <= sec_head;
  end

  // A section answers the newest ack_done, so one rise can answer several
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q     <= 1'b0;
      valid_q    <= 1'b1;
      linkdown_q <= 1'b0;
    end else begin
      valid_q    <= hqr_bst_req_valid;
      linkdown_q <= bst_all_linkdown;
      if (bst_all_linkdown) begin
        owed_q <= 1'b0;
      end else if (rxc_hqr_ack_done) begin
        owed_q <= 1'b1;
      end else if (rise) begin
        owed_q <= 1'b0;
      end
    end
  end

  // SECTIONS
  a_rise_owed :
  assert property (@(posedge clk) disable iff (in_reset) rise |-> owed_q || linkdown_q)
  else $error("bnh_harq_rx_req: section offered without an ack_done or a link-down");

  a_done_withdraws :
  assert property (@(posedge clk) disable iff (in_reset)
      rxc_hqr_ack_done && !bst_all_linkdown |=> !hqr_bst_req_valid)
  else $error("bnh_harq_rx_req: a section still offered after a newer ack_done");

  a_offer_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      steady |-> (hqr_bst_req_len == len_q) && (sec_head == head_q))
  else $error("bnh_harq_rx_req: the section on offer changed while valid");

  a_len_rule :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_bst_req_valid && (hqr_bst_req_len != '0) |->
          32'(hqr_bst_req_len) ==
          REQ_HEAD_BYTES + CRC32_BYTES + 4 * (32'(sec_head.blocks) + 32'(sec_head.ranges)))
  else $error("bnh_harq_rx_req: req_len is not 12 + 4 * (B + R)");

  a_not_empty :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_bst_req_valid && (hqr_bst_req_len != '0) |->
          (sec_head.blocks != '0) || (sec_head.ranges != '0))
  else $error("bnh_harq_rx_req: a section with no entry is not empty");

  a_sizes :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_bst_req_valid |-> (32'(sec_head.blocks) <= HARQ_KEEP) &&
          (32'(sec_head.ranges) <= HARQ_HELD) && (sec_head.zero == '0))
  else $error("bnh_harq_rx_req: more block or range entries than can be held");

  a_linkdown :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_all_linkdown |=> hqr_bst_req_valid && (hqr_bst_req_len == '0))
  else $error("bnh_harq_rx_req: a section other than the empty one offered after link-down");

  a_len_max :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_bst_req_valid |-> 32'(hqr_bst_req_len) <= REQ_LEN_MAX)
  else $error("bnh_harq_rx_req: req_len over REQ_LEN_MAX");

  a_range_cut_at_limit :
  assert property (@(posedge clk) disable iff (in_reset)
      scan_valid && scan_taking && (take != scan_count) |->
          32'(blocks) + 32'(ranges) + 32'(take) == ENTRIES_MAX)
  else $error("bnh_harq_rx_req: held ranges cut before the section's length limit");

  // PLANNER READS
  a_read_valid :
  assert property (@(posedge clk) disable iff (in_reset) bst_hqr_req_rd_en |-> hqr_bst_req_valid)
  else $error("bnh_harq_rx_req: section read while none is offered");

  a_read_inside :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_hqr_req_rd_en |-> 32'(bst_hqr_req_rd_addr) * BEAT_BYTES < 32'(hqr_bst_req_len))
  else $error("bnh_harq_rx_req: section read past its length");

  a_taken_valid :
  assert property (@(posedge clk) disable iff (in_reset) bst_hqr_req_taken |-> hqr_bst_req_valid)
  else $error("bnh_harq_rx_req: section taken while none is offered");

  // The section being sent stays on offer, unchanged, until it is taken
  a_kept_while_sent :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_hqr_req_hold && hqr_bst_req_valid |=> hqr_bst_req_valid && $stable(
      hqr_bst_req_len
  ) && $stable(
      sec_head
  ))
  else $error("bnh_harq_rx_req: section changed while it is sent");

  // HELD BITMAP READS
  a_held_retry :
  assert property (@(posedge clk) disable iff (in_reset)
      hqr_rxc_held_rd_en && !rxc_hqr_held_rd_gnt && !bst_all_linkdown |=>
          bst_all_linkdown || (hqr_rxc_held_rd_en && $stable(
      hqr_rxc_held_rd_addr
  )))
  else $error("bnh_harq_rx_req: refused held bitmap read not asked again");

  a_chunk_room :
  assert property (@(posedge clk) disable iff (in_reset) !cq_overflow)
  else $error("bnh_harq_rx_req: chunk queue overflow");

  a_window_order :
  assert property (@(posedge clk) disable iff (in_reset) window_next |-> window_current)
  else $error("bnh_harq_rx_req: scan window holds a next chunk without a current one");

  a_window_count :
  assert property (@(posedge clk) disable iff (in_reset) window_current |-> window_count)
  else $error("bnh_harq_rx_req: scan window lost count of the current chunk's entries");

  // KEPT BLOCKS
  a_offer_before_seal :
  assert property (@(posedge clk) disable iff (in_reset) !offer_late)
  else $error("bnh_harq_rx_req: kept codeword offered after its bank was sealed");

  // QUEUES
  a_order_room :
  assert property (@(posedge clk) disable iff (in_reset) hrx_hqr_start |-> order_ready)
  else $error("bnh_harq_rx_req: more than four bursts started without their ack_done");

  // Bursts are a preamble apart, so a header alone and the next start never share a cycle
  a_order_one_push :
  assert property (@(posedge clk) disable iff (in_reset) !(hrx_hqr_start && order_hdr_alone))
  else $error("bnh_harq_rx_req: a header alone and a start in the same cycle");

  a_order_room_hdr_alone :
  assert property (@(posedge clk) disable iff (in_reset) order_hdr_alone |-> order_ready)
  else $error("bnh_harq_rx_req: burst order queue full at a header alone");

  a_request_room :
  assert property (@(posedge clk) disable iff (in_reset) rxc_hqr_ack_done |-> req_ready)
  else $error("bnh_harq_rx_req: a third ack_done while two builds wait");

endmodule

`ifndef SYNTHESIS
bind bnh_harq_rx_req bnh_harq_rx_req_chk #(
    .HARQ_KEEP(HARQ_KEEP),
    .HARQ_HELD(HARQ_HELD)
) u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bst_all_linkdown    (bst_all_linkdown),
    .hrx_hqr_start       (hrx_hqr_start),
    .rxc_hqr_ack_done    (rxc_hqr_ack_done),
    .hqr_rxc_held_rd_en  (hqr_rxc_held_rd_en),
    .hqr_rxc_held_rd_addr(hqr_rxc_held_rd_addr),
    .rxc_hqr_held_rd_gnt (rxc_hqr_held_rd_gnt),
    .hqr_bst_req_valid   (hqr_bst_req_valid),
    .hqr_bst_req_len     (hqr_bst_req_len),
    .bst_hqr_req_rd_en   (bst_hqr_req_rd_en),
    .bst_hqr_req_rd_addr (bst_hqr_req_rd_addr),
    .bst_hqr_req_taken   (bst_hqr_req_taken),
    .bst_hqr_req_hold    (bst_hqr_req_hold),
    .sec_head            (sec_head_q),
    .order_ready         (order_ready),
    .order_hdr_alone     (hdr_alone),
    .req_ready           (req_ready),
    .scan_valid          (scan_valid),
    .scan_taking         (phase_q == PH_SCAN),
    .scan_count          (scan_count),
    .take                (take),
    .blocks              (16'(blocks_q)),
    .ranges              (16'(ranges_q)),
    .cq_overflow         (u_scan.cq_overflow),
    .window_current      (u_scan.cur_valid_q),
    .window_next         (u_scan.nxt_valid_q),
    .window_count        (u_scan.used_q + u_scan.rem_q == u_scan.cur_q.count),
    .offer_late          (g_bank[0].u_bank.offer_late || g_bank[1].u_bank.offer_late)
);
`endif
