// Assertions on the HARQ sender: neighbour contracts, IR stream, store banks and the held list.
module bnh_harq_tx_chk
  import bnh_pkg::*;
#(
    parameter int unsigned IRS_DEPTH   = 16,
    parameter int unsigned BLK_IDX_W   = 9,
    parameter int unsigned WORDS       = 128,
    parameter int unsigned RANGE_BEATS = 66
) (
    input logic clk,
    input logic rst_n,

    // Neighbours
    input logic bst_hqt_en,
    input logic bst_all_linkdown,
    input logic hqt_enc_en,
    input logic bst_hqt_burst_sent,
    input logic enc_hqt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input ir_values_t enc_hqt_values,  // the values themselves are the testbench's
    /* verilator lint_on UNUSEDSIGNAL */
    input logic dec_hqt_valid,
    input logic dec_hqt_first,
    input logic dec_hqt_last,
    input logic buf_hqt_held_rd_en,
    input logic [63:0] hqt_buf_held_rd_data,
    input logic hqt_buf_list_ready,
    input logic hqt_bst_ir_count_valid,
    input logic [IR_CNT_W-1:0] hqt_bst_ir_count,
    input logic bst_hqt_ir_take,
    input logic [IR_CNT_W-1:0] bst_hqt_ir_take_count,
    input logic hqt_bst_ir_valid,
    input logic [BEAT_W-1:0] hqt_bst_ir_data,
    input logic hqt_bst_ir_last,
    input logic bst_hqt_ir_ready,

    // Inside
    input logic                  clr,
    input logic                  wr_valid,
    input logic                  wr_first,
    input logic                  wr_bank_write,      // a codeword pair goes into a bank
    input logic                  wr_bank_now,
    input logic                  sent_open,
    input logic                  last_valid,
    input logic                  pend,
    input logic                  served,
    input logic                  take_go,
    input logic [  IR_CNT_W-1:0] take_count,
    input logic                  ir_busy,
    input logic                  store_rd_bank,
    input logic                  list_wr_en,
    input logic                  parse_bank_now,
    input logic                  srv_bank,
    input logic                  req_opened,
    input logic                  req_start,
    input logic                  req_done,
    input logic                  req_pass,
    input logic                  emit,
    input logic [ BLK_IDX_W-1:0] emit_block,
    input logic [LANE_IDX_W-1:0] emit_lane,
    input logic                  walk_dry,
    input logic                  held_building,
    input logic                  held_active_valid,
    input logic                  held_map_wr_en,
    input logic                  held_map_wr_wrap,
    input logic                  held_written,       // the word being written was written already
    input logic                  held_push_lost
);

  localparam int unsigned SWEEP_MAX = 2 * RANGE_BEATS + WORDS + 8;

  logic in_reset;

  assign in_reset = !rst_n;

  // ENCODER VALUES
  // One codeword a cycle, lanes of a block back to back in order, and a
  // burst's first codeword only after the burst was announced. HARQ becomes
  // inactive only at a link-down, which clears both banks, so a drain may stop
  // there, in the cycle after the encoder's enable, a flop of bst_hqt_en, is
  // low. A drain never resumes: it always starts at lane 0.
  enc_lanes_back_to_back :
  assert property (@(posedge clk) disable iff (in_reset)
      enc_hqt_valid && hqt_enc_en && (enc_hqt_values.lane != LANE_IDX_W'(IRS_DEPTH - 1)) |=>
      (enc_hqt_valid && (enc_hqt_values.lane == $past(
      enc_hqt_values.lane
  ) + LANE_IDX_W'(1)) && (enc_hqt_values.block == $past(
      enc_hqt_values.block
  )) && !enc_hqt_values.first));

  logic enc_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid_q <= 1'b0;
    end else begin
      enc_valid_q <= enc_hqt_valid;
    end
  end

  enc_drain_from_lane_zero :
  assert property (@(posedge clk) disable iff (in_reset)
      enc_hqt_valid && !enc_valid_q |-> enc_hqt_values.lane == '0);

  enc_lane_in_depth :
  assert property (@(posedge clk) disable iff (in_reset)
      enc_hqt_valid |-> (32'(enc_hqt_values.lane) < IRS_DEPTH));

  enc_first_at_block_zero :
  assert property (@(posedge clk) disable iff (in_reset)
      enc_hqt_valid && enc_hqt_values.first |->
      (enc_hqt_values.lane == '0) && (enc_hqt_values.block == '0));

  enc_no_values_fec_off :
  assert property (@(posedge clk) disable iff (in_reset)
      enc_hqt_valid |-> (enc_hqt_values.mode != MODE_OFF));

  enc_first_after_announce :
  assert property (@(posedge clk) disable iff (in_reset) wr_first |-> sent_open);

  // REGION
  // Every region ends with its last beat before the next one starts
  logic in_region;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_region <= 1'b0;
    end else if (dec_hqt_valid) begin
      in_region <= !dec_hqt_last;
    end
  end

  region_ends_before_next :
  assert property (@(posedge clk) disable iff (in_reset)
      dec_hqt_valid && dec_hqt_first |-> !in_region);

  // PLANNER
  take_when_counted :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_hqt_ir_take |-> hqt_bst_ir_count_valid && (bst_hqt_ir_take_count <= hqt_bst_ir_count));

  take_not_while_sending :
  assert property (@(posedge clk) disable iff (in_reset) bst_hqt_ir_take |-> !ir_busy);

  // IR STREAM
  ir_stable_while_stalled :
  assert property (@(posedge clk) disable iff (in_reset)
      hqt_bst_ir_valid && !bst_hqt_ir_ready && !clr |=>
      hqt_bst_ir_valid && $stable(
      hqt_bst_ir_data
  ) && $stable(
      hqt_bst_ir_last
  ));

  ir_only_while_sending :
  assert property (@(posedge clk) disable iff (in_reset) hqt_bst_ir_valid |-> ir_busy);

  // Entries leave in request order: blocks rising, lanes rising within a
  // block, so each codeword once
  logic [BLK_IDX_W+LANE_IDX_W-1:0] last_key;
  logic                            key_seen;
  logic [            IR_CNT_W-1:0] sent_count;
  logic [            IR_CNT_W-1:0] stream_count;
  logic                            ir_go;

  assign ir_go = hqt_bst_ir_valid && bst_hqt_ir_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_key     <= '0;
      key_seen     <= 1'b0;
      sent_count   <= '0;
      stream_count <= '0;
    end else if (take_go) begin
      key_seen     <= 1'b0;
      sent_count   <= '0;
      stream_count <= take_count;
    end else begin
      if (emit) begin
        last_key <= {emit_block, emit_lane};
        key_seen <= 1'b1;
      end
      if (ir_go) begin
        sent_count <= sent_count + IR_CNT_W'(1);
      end
    end
  end

  entries_in_request_order :
  assert property (@(posedge clk) disable iff (in_reset)
      emit && key_seen && !take_go |-> ({emit_block, emit_lane} > last_key));

  entry_lane_in_depth :
  assert property (@(posedge clk) disable iff (in_reset) emit |-> (32'(emit_lane) < IRS_DEPTH));

  last_entry_is_the_count :
  assert property (@(posedge clk) disable iff (in_reset)
      ir_go |-> (hqt_bst_ir_last == (sent_count + IR_CNT_W'(1) == stream_count)));

  no_entry_past_the_count :
  assert property (@(posedge clk) disable iff (in_reset) ir_go |-> (sent_count < stream_count));

  walk_never_runs_dry :
  assert property (@(posedge clk) disable iff (in_reset) !walk_dry);

  // STORE BANKS
  no_write_to_bank_being_read :
  assert property (@(posedge clk) disable iff (in_reset)
      wr_bank_write && ir_busy |-> (wr_bank_now != store_rd_bank));

  nothing_stored_while_inactive :
  assert property (@(posedge clk) disable iff (in_reset) !bst_hqt_en |-> !wr_bank_write);

  // Values drained while the encoder's enable is low are dropped
  drain_after_fall_dropped :
  assert property (@(posedge clk) disable iff (in_reset) !hqt_enc_en |=> !wr_valid);

  // SERVED REQUESTS
  served_after_a_pass :
  assert property (@(posedge clk) disable iff (in_reset) served |-> req_done && req_pass);

  served_only_when_idle :
  assert property (@(posedge clk) disable iff (in_reset) served |-> !ir_busy && last_valid);

  take_spends_the_request :
  assert property (@(posedge clk) disable iff (in_reset) bst_hqt_ir_take |=> !pend);

  count_zero_without_request :
  assert property (@(posedge clk) disable iff (in_reset) !pend |-> (hqt_bst_ir_count == '0));

  list_bank_in_use_not_written :
  assert property (@(posedge clk) disable iff (in_reset)
      list_wr_en && (pend || ir_busy) |-> (parse_bank_now != srv_bank));

  // LINK-DOWN AND HARQ INACTIVE
  linkdown_clears_all :
  assert property (@(posedge clk) disable iff (in_reset)
      bst_all_linkdown |=> !pend && !last_valid && !held_active_valid && !held_building &&
      !hqt_bst_ir_valid && !ir_busy && (hqt_bst_ir_count == '0));

  inactive_list_empty :
  assert property (@(posedge clk) disable iff (in_reset)
      !bst_hqt_en |=> (hqt_buf_held_rd_data == '0) && hqt_buf_list_ready && !hqt_bst_ir_valid);

  no_held_bits_unasked :
  assert property (@(posedge clk) disable iff (in_reset)
      !buf_hqt_held_rd_en |=> (hqt_buf_held_rd_data == '0));

  // REQUEST AND LIST
  request_opened_not_ready :
  assert property (@(posedge clk) disable iff (in_reset)
      req_opened && !clr |=> !hqt_buf_list_ready && !hqt_bst_ir_count_valid);

  start_before_verdict :
  assert property (@(posedge clk) disable iff (in_reset) req_done |-> held_building || req_start);

  // Each bank word is written once a sweep; the word past the window shares
  // its bank word with relative word 0
  held_word_written_once :
  assert property (@(posedge clk) disable iff (in_reset)
      held_map_wr_en && !held_map_wr_wrap |-> !held_written);

  held_fifo_holds_the_list :
  assert property (@(posedge clk) disable iff (in_reset) !held_push_lost);

  held_list_in_time :
  assert property (@(posedge clk) disable iff (in_reset)
      req_done && req_pass |-> ##[0:SWEEP_MAX] (!held_building || req_start || clr));

  // COVERAGE
  cover_served :
  cover property (@(posedge clk) disable iff (in_reset) served);

  cover_take_fewer :
  cover property (@(posedge clk) disable iff (in_reset) take_go && (take_count < hqt_bst_ir_count));

  cover_ir_stalled :
  cover property (@(posedge clk) disable iff (in_reset) hqt_bst_ir_valid && !bst_hqt_ir_ready);

  cover_write_while_streaming :
  cover property (@(posedge clk) disable iff (in_reset) wr_bank_write && ir_busy);

  cover_wrap_word :
  cover property (@(posedge clk) disable iff (in_reset) held_map_wr_en && held_map_wr_wrap);

  cover_linkdown_streaming :
  cover property (@(posedge clk) disable iff (in_reset) bst_all_linkdown && hqt_bst_ir_valid);

  cover_burst_sent_drops_request :
  cover property (@(posedge clk) disable iff (in_reset) bst_hqt_burst_sent && pend && !bst_hqt_ir_take);

endmodule

`ifndef SYNTHESIS
bind bnh_harq_tx bnh_harq_tx_chk #(
    .IRS_DEPTH  (IRS_DEPTH),
    .BLK_IDX_W  (BLK_IDX_W),
    .WORDS      (WINDOW / 64),
    .RANGE_BEATS(RANGE_BEATS)
) u_harq_tx_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bst_hqt_en            (bst_hqt_en),
    .bst_all_linkdown      (bst_all_linkdown),
    .hqt_enc_en            (hqt_enc_en),
    .bst_hqt_burst_sent    (bst_hqt_burst_sent),
    .enc_hqt_valid         (enc_hqt_valid),
    .enc_hqt_values        (enc_hqt_values),
    .dec_hqt_valid         (dec_hqt_valid),
    .dec_hqt_first         (dec_hqt_first),
    .dec_hqt_last          (dec_hqt_last),
    .buf_hqt_held_rd_en    (buf_hqt_held_rd_en),
    .hqt_buf_held_rd_data  (hqt_buf_held_rd_data),
    .hqt_buf_list_ready    (hqt_buf_list_ready),
    .hqt_bst_ir_count_valid(hqt_bst_ir_count_valid),
    .hqt_bst_ir_count      (hqt_bst_ir_count),
    .bst_hqt_ir_take       (bst_hqt_ir_take),
    .bst_hqt_ir_take_count (bst_hqt_ir_take_count),
    .hqt_bst_ir_valid      (hqt_bst_ir_valid),
    .hqt_bst_ir_data       (hqt_bst_ir_data),
    .hqt_bst_ir_last       (hqt_bst_ir_last),
    .bst_hqt_ir_ready      (bst_hqt_ir_ready),
    .clr                   (clr),
    .wr_valid              (wr_valid),
    .wr_first              (wr_first),
    .wr_bank_write         (wr_store && wr_odd),
    .wr_bank_now           (wr_bank_now),
    .sent_open             (sent_open),
    .last_valid            (last_valid),
    .pend                  (pend),
    .served                (served),
    .take_go               (take_go),
    .take_count            (take_count),
    .ir_busy               (ir_busy),
    .store_rd_bank         (store_rd_bank),
    .list_wr_en            (list_wr_en),
    .parse_bank_now        (parse_bank_now),
    .srv_bank              (srv_bank),
    .req_opened            (req_opened),
    .req_start             (req_start),
    .req_done              (req_done),
    .req_pass              (req_pass),
    .emit                  (u_ir.emit),
    .emit_block            (u_ir.block_pick),
    .emit_lane             (LANE_IDX_W'(u_ir.lane_index)),
    .walk_dry              (u_ir.walk_dry),
    .held_building         (held_building),
    .held_active_valid     (u_held.active_valid),
    .held_map_wr_en        (u_held.map_wr_en),
    .held_map_wr_wrap      (u_held.cur == (WORD_AW + 1)'(WINDOW / 64)),
    .held_written          (u_held.written[!u_held.active_bank][u_held.map_wr_word]),
    .held_push_lost        (u_held.push_lost)
);
`endif
