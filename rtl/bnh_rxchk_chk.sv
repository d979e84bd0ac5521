// Assertions on the receive check: reorder handshake, bitmap bounds, queue limits, cut counts.
module bnh_rxchk_chk
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW     = 8192,
    parameter  int unsigned PEND_DEPTH = 16,
    parameter  int unsigned WIN_DEPTH  = 128,
    localparam int unsigned PEND_AW    = $clog2(PEND_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic frag_valid,
    input logic data_valid,
    input logic data_last,
    input logic verdict_valid,
    input logic done,
    input logic la_valid,
    input logic [SEQ_W-1:0] base,
    input logic [SEQ_W-1:0] end_seq,
    input cnt_inc_t cnt,
    input logic [PEND_DEPTH-1:0] pend_valid,
    input logic pend_check,
    input logic search_valid,
    input logic search_found,  // a fresh fragment meets the pending table
    input logic [PEND_AW:0] vq_count,
    input logic clear,
    input logic ack_rd_en,
    input logic [7:0] ack_rd_addr,
    input logic ack_rd_gnt,
    input logic ram_rd_en,
    input logic [7:0] ram_rd_addr,
    input logic ram_wr_en,
    input logic [7:0] ram_wr_addr,
    input logic [63:0] ram_wr_data,
    input logic hop_valid,  // duplicate check of a header
    input logic base_req,  // base step waiting for the port
    input logic [63:0] ack_rd_data,
    input logic vop_valid,
    input logic [PEND_AW:0] dq_count,
    input logic desc_valid,
    input logic step,
    input logic beat0_virtual,
    input logic [15:0] beat0_abs,
    input logic [15:0] wr_next,
    input logic seek,
    input logic header_missed,
    input logic [2:0] end_count,
    input logic region_first,
    input logic region_hdr_valid,
    input logic rx_end,
    // Cut of a FEC-off burst
    input logic zero_in,  // the zero beat of a cut FEC-off burst enters the walk
    input logic walk_live,  // the header walk is running
    input logic walk_busy,
    input logic cut_seek,  // the walk meets the cut while it looks for a header
    input logic own_done,  // the walk's own decode comes out, no new region starting
    input logic after_cut,  // the walk's last beat is the zero beat
    input logic walk_ends,  // the decode is an END or a failed header
    input logic cut_mark,  // the next region starts while the cut region's last header decodes
    input logic cut_mark_open,  // and the cut falls inside that header's smallest slot
    input logic mark_waiting,  // a marked decode is still two or more cycles from its end
    input logic cut_tag,  // a decode marked with its region's cut comes out
    input logic cut_valid,
    input logic cut_data,
    input logic cut_resolve,  // a cut inside a DATA slot reads its header check
    input logic data_taken,
    input logic data_check,  // a DATA header goes to the bitmap
    input logic data_result,  // and its check answers
    input logic vop_ok,
    // HARQ
    input logic harq,
    input logic hold_room,
    input logic hold_ok,  // the reorder store takes a held fragment
    input logic hold_valid,
    input logic verdict_hold,
    input logic verdict_ok,
    input logic late_offer,  // late verdict on offer
    input logic late_in,  // late verdict taken
    input harq_verdict_t late_in_verdict,
    input logic late_out_valid,
    input harq_verdict_t late_out,
    input logic late_out_ready,
    input logic ir_valid,
    input logic ir_end,
    input logic ir_push,  // a burst with a decoded header queued for its IR end
    input logic [2:0] ir_queued,
    input logic ir_section_done,
    input logic [1:0] ir_owed,
    input logic [1:0] ir_paid,
    input logic held_rd_gnt,
    input logic verdict_ready,
    input logic bitmap_op,  // the bitmap's modify stage acts
    input logic [63:0] received_word,  // a word after that stage's writes
    input logic [63:0] held_word  // the held word after them
);

  function automatic cnt_inc_t own_lanes();
    cnt_inc_t lanes;
    lanes                     = '0;
    lanes[CNT_FHDR_FAIL]      = '1;
    lanes[CNT_CRC_FAIL]       = '1;
    lanes[CNT_DUP_DROP]       = '1;
    lanes[CNT_FRAG_RCVD]      = '1;
    lanes[CNT_SKIP_RCVD]      = '1;
    lanes[CNT_RX_NOSPACE]     = '1;
    lanes[CNT_FRAG_HELD]      = '1;
    lanes[CNT_HELD_RECOVERED] = '1;
    lanes[CNT_HELD_RELEASED]  = '1;
    return lanes;
  endfunction

  localparam cnt_inc_t OWN_LANES = own_lanes();

  // FRAGMENT ORDER SEEN BY THE REORDER STORE
  logic        in_frag;  // between a frag event and its last beat
  logic [15:0] ended;  // fragments whose last beat went out, verdict not yet given

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frag <= 1'b0;
      ended   <= '0;
    end else begin
      if (data_valid && data_last) begin
        in_frag <= 1'b0;
      end else if (frag_valid) begin
        in_frag <= 1'b1;
      end
      ended <= ended + 16'(data_valid && data_last) - 16'(verdict_valid);
    end
  end

  frag_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frag_valid |-> data_valid);

  last_is_a_beat :
  assert property (@(posedge clk) disable iff (!rst_n) data_last |-> data_valid);

  beats_inside_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) (data_valid && !frag_valid) |-> in_frag);

  no_frag_inside_fragment :
  assert property (@(posedge clk) disable iff (!rst_n) frag_valid |-> !in_frag);

  verdict_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> (ended != '0));

  // BURST END AND STATISTICS
  done_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  statistics_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) la_valid == done);

  // Every region out of the decoder is parsed with its own queued header
  region_has_header :
  assert property (@(posedge clk) disable iff (!rst_n) region_first |-> region_hdr_valid);

  burst_ends_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end |-> (end_count < 3'd4));

  // BITMAP
  span_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) 16'(end_seq - base) <= 16'(WINDOW));

  // The table is sized so that its refusal never fires on a legal stream
  // Words more than a window past base are never set, so base always has somewhere to go
  base_search_finds :
  assert property (@(posedge clk) disable iff (!rst_n) search_valid |-> search_found);

  pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_check |-> !(&pend_valid));

  verdict_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) vop_valid |-> (32'(vq_count) < PEND_DEPTH));

  // A builder read either gets the RAM port in its cycle or is asked again, for
  // the same word, in the next
  builder_read_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && ack_rd_gnt |-> ram_rd_en && (ram_rd_addr == ack_rd_addr));

  builder_read_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && !ack_rd_gnt && !clear |=> ack_rd_en && $stable(
      ack_rd_addr
  ));

  // The port is the builder's in every cycle without a header check, queued
  // verdict, base step or late verdict's turn, and a granted read of the word
  // written in its cycle returns that write
  builder_read_granted_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && !hop_valid && (vq_count == '0) && !base_req && !verdict_ready |-> ack_rd_gnt);

  builder_read_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && ack_rd_gnt && ram_wr_en && (ram_wr_addr == ack_rd_addr) |=> ack_rd_data == $past(
      ram_wr_data
  ));

  // Where the builder's read meets the receive side: the port is held by a
  // duplicate check, verdict or base step, on the same word or another, or
  // the read is granted while the word it names is written
  cover_builder_read_retried :
  cover property (@(posedge clk) disable iff (!rst_n) ack_rd_en && !ack_rd_gnt && !clear);

  // Counted as well for the test plan's cover points, because Verilator runs
  // no cover action; the count starts again at each reset
  int unsigned builder_read_retried_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      builder_read_retried_count <= 0;
    end else if (ack_rd_en && !ack_rd_gnt && !clear) begin
      builder_read_retried_count <= builder_read_retried_count + 1;
    end
  end
  final
    $display(
        "cover point %s: %0d",
        "ACK builder's bitmap read meets a receive-side access",
        builder_read_retried_count
    );

  cover_builder_read_retried_same_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && !ack_rd_gnt && !clear && (ram_rd_addr == ack_rd_addr));

  cover_builder_read_retried_while_written :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && !ack_rd_gnt && !clear && ram_wr_en && (ram_wr_addr == ack_rd_addr));

  cover_builder_read_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      ack_rd_en && ack_rd_gnt && ram_wr_en && (ram_wr_addr == ack_rd_addr));

  // PAYLOAD PATH
  descriptor_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> (32'(dq_count) < PEND_DEPTH));

  // A beat read for a payload must still be in the window
  window_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step && !beat0_virtual) |-> (32'(16'(wr_next - beat0_abs)) < WIN_DEPTH));

  header_never_late :
  assert property (@(posedge clk) disable iff (!rst_n) seek |-> !header_missed);

  // CUT OF A FEC-OFF BURST
  // Each zero beat that reaches a running walk is settled once: where the walk meets it, by the
  // decode after it, or by the decode it marked when the next region started
  logic [1:0] cut_owed;
  logic       zero_seen;
  logic [2:0] owed_sum;
  logic [2:0] settled;
  logic       cut_own;  // a decode after the cut ends the walk

  assign cut_own  = own_done && after_cut && walk_ends;

  assign owed_sum = 3'(cut_owed) + 3'(zero_seen && walk_live);
  assign settled  = 3'(cut_seek) + 3'(cut_own) + 3'(cut_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_owed  <= '0;
      zero_seen <= 1'b0;
    end else if (clear) begin
      cut_owed  <= '0;
      zero_seen <= 1'b0;
    end else begin
      cut_owed  <= 2'(owed_sum - settled);
      zero_seen <= zero_in;
    end
  end

  cut_settled_once :
  assert property (@(posedge clk) disable iff (!rst_n || clear) settled <= owed_sum);

  cut_never_left :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !walk_busy |-> (cut_owed == '0));

  cut_mark_inside_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cut_mark |-> cut_mark_open);

  // The bytes received at a mark are held once, for the decode that comes out next
  cut_mark_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cut_mark |-> !mark_waiting);

  // The answer read for a cut inside a DATA slot is that of the fragment at the cut, the last
  // DATA header checked up to the report, and an accepted one fails its own verdict
  logic [ 3:0]      data_checks;
  logic [ 3:0]      data_results;
  logic [ 2:0][3:0] cut_checks;
  logic [ 3:0]      accepted;
  logic [ 3:0]      judged;
  logic [15:0]      must_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_checks  <= '0;
      data_results <= '0;
      cut_checks   <= '0;
      accepted     <= '0;
      judged       <= '0;
      must_fail    <= '0;
    end else if (clear) begin
      data_checks  <= '0;
      data_results <= '0;
      cut_checks   <= '0;
      accepted     <= '0;
      judged       <= '0;
      must_fail    <= '0;
    end else begin
      data_checks  <= data_checks + 4'(data_check);
      data_results <= data_results + 4'(data_result);
      cut_checks   <= {cut_checks[1:0], data_checks + 4'(data_check)};
      accepted     <= accepted + 4'(desc_valid);
      judged       <= judged + 4'(vop_valid);
      if (cut_resolve && data_taken) begin
        must_fail[accepted-4'd1] <= 1'b1;
      end
      if (vop_valid) begin
        must_fail[judged] <= 1'b0;
      end
    end
  end

  cut_reads_own_check :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      cut_resolve |-> (data_results == cut_checks[2]));

  cut_fragment_not_judged :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      cut_resolve && data_taken |-> (judged != accepted));

  cut_fragment_fails :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      vop_valid && must_fail[judged] |-> !vop_ok);

  // A report comes from the walk meeting the cut, and one for a lost header only from a marked
  // decode, because the walk reports its own lost headers through the header events
  cut_report_from_walk :
  assert property (@(posedge clk) disable iff (!rst_n) cut_valid |-> $past(cut_seek || cut_tag));

  cut_header_report_from_mark :
  assert property (@(posedge clk) disable iff (!rst_n) cut_valid && !cut_data |-> $past(cut_tag));

  // HARQ
  held_never_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      bitmap_op |-> ((received_word & held_word) == '0));

  // A hold is offered, and taken with the held queue's room of its own cycle outside a link
  // event. Exactly the holds taken are held.
  logic hold_take;

  assign hold_take = hold_valid && hold_room && !clear;

  hold_only_with_harq :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> $past(harq));

  hold_taken_with_harq :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> harq);

  hold_only_when_store_ready :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> hold_ok);

  hold_then_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_take |=> (verdict_valid && !verdict_ok && verdict_hold));

  verdict_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_hold |-> $past(hold_take));

  // The ports to the HARQ receiver take the HARQ level of the last cycle, which is safe only
  // because the level moves with a link event
  harq_moves_with_link :
  assert property (@(posedge clk) disable iff (!rst_n) (harq != $past(harq)) |-> clear);

  // The late verdict port is ready only for a verdict on offer, so its turn on the bitmap's port
  // is not lost
  late_ready_on_offer :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_ready |-> (late_offer || clear));

  // Every late verdict taken is shown once to the reorder store and held there until taken,
  // unless a link event drops it with everything else
  late_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_in |-> (!late_out_valid || late_out_ready));

  late_passed_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_in |=> late_out_valid && (late_out == $past(
      late_in_verdict
  )));

  late_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_out_valid && !late_out_ready && !clear |=> late_out_valid && $stable(
      late_out
  ));

  late_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_out_valid && late_out_ready && !late_in |=> !late_out_valid);

  ir_only_with_harq :
  assert property (@(posedge clk) disable iff (!rst_n) (ir_valid || ir_end) |-> $past(harq));

  // The IR ends follow the burst ends with at most one burst in progress
  ir_end_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ir_push |-> (ir_queued < 3'd4));

  ir_sections_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ir_section_done |-> (ir_owed < 2'd2));

  ir_ends_ahead_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ir_paid < 2'd2);

  harq_outputs_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !harq && !$past(
      harq
  ) |-> !(hold_valid || verdict_hold || ir_valid || ir_end || held_rd_gnt || verdict_ready ||
          late_out_valid));

  // COUNTERS
  own_counter_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) (cnt & ~OWN_LANES) == '0);

endmodule

`ifndef SYNTHESIS
bind bnh_rxchk bnh_rxchk_chk #(
    .WINDOW    (BUF_BYTES / BLOCK_BYTES),
    .PEND_DEPTH(PEND_DEPTH),
    .WIN_DEPTH (WIN_DEPTH)
) u_rxchk_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .frag_valid      (rxc_ror_frag_valid),
    .data_valid      (rxc_ror_data_valid),
    .data_last       (rxc_ror_data_last),
    .verdict_valid   (rxc_ror_verdict_valid),
    .done            (rxc_ack_done),
    .la_valid        (rxc_la_valid),
    .base            (rxc_ack_base),
    .end_seq         (rxc_ack_end),
    .cnt             (rxc_csr_cnt),
    .pend_valid      (u_bitmap.pend_valid),
    .search_valid    (u_bitmap.s1_valid),
    .search_found    (u_bitmap.s1_found),
    .pend_check      (u_bitmap.m_valid && (u_bitmap.m_kind == 3'd0) && u_bitmap.m_fresh),
    .vq_count        (u_bitmap.vq_count),
    .clear           (clear),
    .ack_rd_en       (ack_rxc_bm_rd_en),
    .ack_rd_addr     (ack_rxc_bm_rd_addr),
    .ack_rd_gnt      (rxc_ack_bm_rd_gnt),
    .ram_rd_en       (u_bitmap.u_bitmap.rd_en),
    .ram_rd_addr     (8'(u_bitmap.u_bitmap.rd_addr)),
    .ram_wr_en       (u_bitmap.ram_wr_en),
    .ram_wr_addr     (8'(u_bitmap.ram_wr_addr)),
    .ram_wr_data     (u_bitmap.ram_wr_data),
    .hop_valid       (u_bitmap.hop_valid),
    .base_req        (u_bitmap.base_req),
    .ack_rd_data     (rxc_ack_bm_rd_data),
    .vop_valid       (vop_valid),
    .dq_count        (u_data.dq_count),
    .desc_valid      (desc_valid),
    .step            (u_data.step),
    .beat0_virtual   (u_data.beat0_virtual),
    .beat0_abs       (u_data.beat0_abs),
    .wr_next         (u_data.wr_next),
    .seek            (u_parse.state == 2'd1),
    .header_missed   (u_parse.w0_valid && (u_parse.w0_idx > u_parse.end_idx)),
    .end_count       (end_count),
    .region_first    (dec_rxc_valid && dec_rxc_first),
    .region_hdr_valid(hrx_rxc_region_valid),
    .rx_end          (hrx_rxc_rx_end),
    .zero_in         (zero_beat),
    .walk_live       (u_parse.state != 2'd0),
    .walk_busy       (parse_busy),
    .cut_seek        (u_parse.cut_off && u_parse.w0_cut),
    .own_done        (u_parse.dec_own && !u_parse.new_region && (u_parse.state == 2'd2)),
    .after_cut       (u_parse.w0_cut),
    .walk_ends       (!u_parse.fields_good || (u_parse.dec_fields.ftype == bnh_pkg::FRAG_END)),
    .cut_mark        (u_parse.cut_mark),
    .cut_mark_open   (32'(u_parse.w0_idx) * 64 < 32'(u_parse.hdr_off) + bnh_pkg::SLOT_MIN_BYTES),
    .mark_waiting    (u_parse.dec_tag[1].cut),
    .cut_tag         (u_parse.dec_done && u_parse.tag_cut),
    .cut_valid       (cut_valid),
    .cut_data        (cut_data),
    .cut_resolve     (cut_wait[2]),
    .data_taken      (data_taken),
    .data_check      (u_bitmap.hop_valid && !u_bitmap.hop_skip),
    .data_result     (hres_valid && !hres_skip),
    .vop_ok          (vop_ok),
    .harq            (bst_all_harq),
    .hold_room       (hqr_rxc_hold_room),
    .hold_ok         (ror_rxc_hold_ok),
    .hold_valid      (rxc_hqr_hold_valid),
    .verdict_hold    (rxc_ror_verdict_hold),
    .verdict_ok      (rxc_ror_verdict_ok),
    .late_offer      (hqr_rxc_verdict_valid),
    .late_in         (lop_valid),
    .late_in_verdict (hqr_rxc_verdict),
    .late_out_valid  (rxc_ror_late_valid),
    .late_out        (rxc_ror_late),
    .late_out_ready  (ror_rxc_late_ready),
    .ir_valid        (rxc_hqr_ir_valid),
    .ir_end          (rxc_hqr_ir_end),
    .ir_push         (irq_push),
    .ir_queued       (irq_count),
    .ir_section_done (ir_section_done),
    .ir_owed         (ir_owed),
    .ir_paid         (ir_paid),
    .held_rd_gnt     (rxc_hqr_held_rd_gnt),
    .verdict_ready   (rxc_hqr_verdict_ready),
    .bitmap_op       (u_bitmap.m_valid && !clear),
    .received_word   (u_bitmap.ram_wr_en ? u_bitmap.ram_wr_data : u_bitmap.m_word),
    .held_word       (u_bitmap.held_wr_en ? u_bitmap.held_wr_data : u_bitmap.m_held_word)
);
`endif
