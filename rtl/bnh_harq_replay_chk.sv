// Bound assertions for the HARQ replay decoder: handshakes, done records and correction order.
module bnh_harq_replay_chk
  import bnh_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       kept_rpl_valid,
    input logic                       rpl_kept_ready,
    input keep_cw_t                   kept_rpl_cw,
    input logic                       rpl_patch_valid,
    input logic                       patch_rpl_ready,
    input logic                       rpl_patch_done,
    input logic                       rpl_patch_failed,
    input logic      [   COUNT_W-1:0] rpl_patch_count,
    input logic      [           7:0] rpl_patch_slot,
    input logic      [           7:0] rpl_patch_value,
    input fec_mode_e                  rpl_patch_mode,
    input logic      [ IRS_BLK_W-1:0] rpl_patch_block,
    input logic      [LANE_IDX_W-1:0] rpl_patch_lane,
    input logic                       push,
    input logic                       push_ready,
    input logic                       issue_room,
    input logic                       bm_start,
    input logic                       bm_busy_q,
    input logic                       chien_load,
    input logic                       chien_busy_q
);

  // Codewords between the input and the done record: input register, BM, count, Chien search,
  // three beats in flight, 20 queue entries and the output register
  localparam int unsigned OWED_MAX = 28;

  logic in_reset;
  logic cw_taken;
  logic out_taken;
  logic fix_taken;
  logic done_taken;

  assign in_reset   = !rst_n;
  assign cw_taken   = kept_rpl_valid && rpl_kept_ready;
  assign out_taken  = rpl_patch_valid && patch_rpl_ready;
  assign fix_taken  = out_taken && !rpl_patch_done;
  assign done_taken = out_taken && rpl_patch_done;

  // INPUT HANDSHAKE
  a_input_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      kept_rpl_valid && !rpl_kept_ready |=> kept_rpl_valid && $stable(
      kept_rpl_cw
  ))
  else $error("bnh_harq_replay: kept codeword changed while stalled");

  a_input_mode :
  assert property (@(posedge clk) disable iff (in_reset)
      kept_rpl_valid |-> kept_rpl_cw.mode != MODE_OFF)
  else $error("bnh_harq_replay: kept codeword without a code");

  // OUTPUT HANDSHAKE
  localparam int unsigned OUT_W = 2 + COUNT_W + 16 + $bits(fec_mode_e) + IRS_BLK_W + LANE_IDX_W;

  logic [OUT_W-1:0] out_fields;

  assign out_fields = {
    rpl_patch_done,
    rpl_patch_failed,
    rpl_patch_count,
    rpl_patch_slot,
    rpl_patch_value,
    rpl_patch_mode,
    rpl_patch_block,
    rpl_patch_lane
  };

  a_output_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rpl_patch_valid && !patch_rpl_ready |=> rpl_patch_valid && $stable(
      out_fields
  ))
  else $error("bnh_harq_replay: output changed while stalled");

  // ONE DONE RECORD PER CODEWORD TAKEN
  logic [7:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 8'(cw_taken) - 8'(done_taken);
    end
  end

  a_done_owed :
  assert property (@(posedge clk) disable iff (in_reset) out_taken |-> owed_q != '0)
  else $error("bnh_harq_replay: output with no codeword taken");

  a_owed_bound :
  assert property (@(posedge clk) disable iff (in_reset) 32'(owed_q) <= OWED_MAX)
  else $error("bnh_harq_replay: more codewords in flight than stages");

  // CORRECTIONS OF A CODEWORD
  logic      [           7:0] last_slot_q;  // 0 until the codeword's first correction
  logic      [   COUNT_W-1:0] fixes_q;
  logic                       tag_valid_q;
  fec_mode_e                  tag_mode_q;
  logic      [ IRS_BLK_W-1:0] tag_block_q;
  logic      [LANE_IDX_W-1:0] tag_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_slot_q <= '0;
      fixes_q     <= '0;
      tag_valid_q <= 1'b0;
      tag_mode_q  <= MODE_OFF;
      tag_block_q <= '0;
      tag_lane_q  <= '0;
    end else if (out_taken) begin
      last_slot_q <= rpl_patch_done ? '0 : rpl_patch_slot;
      fixes_q     <= rpl_patch_done ? '0 : fixes_q + COUNT_W'(1);
      tag_valid_q <= !rpl_patch_done;
      tag_mode_q  <= rpl_patch_mode;
      tag_block_q <= rpl_patch_block;
      tag_lane_q  <= rpl_patch_lane;
    end
  end

  a_slot_not_zero :
  assert property (@(posedge clk) disable iff (in_reset) fix_taken |-> rpl_patch_slot != '0)
  else $error("bnh_harq_replay: correction at slot 0");

  a_slot_order :
  assert property (@(posedge clk) disable iff (in_reset) fix_taken |-> rpl_patch_slot > last_slot_q)
  else $error("bnh_harq_replay: corrections out of slot order");

  a_value_not_zero :
  assert property (@(posedge clk) disable iff (in_reset) fix_taken |-> rpl_patch_value != '0)
  else $error("bnh_harq_replay: correction of value zero");

  a_same_codeword :
  assert property (@(posedge clk) disable iff (in_reset)
      out_taken && tag_valid_q |-> (rpl_patch_mode == tag_mode_q) &&
      (rpl_patch_block == tag_block_q) && (rpl_patch_lane == tag_lane_q))
  else $error("bnh_harq_replay: codeword changed before its done record");

  a_done_count :
  assert property (@(posedge clk) disable iff (in_reset)
      done_taken |-> (rpl_patch_count == fixes_q) && (!rpl_patch_failed || (fixes_q == '0)))
  else $error("bnh_harq_replay: done record count differs from the corrections sent");

  // PIPELINE
  a_queue_room :
  assert property (@(posedge clk) disable iff (in_reset) push |-> push_ready)
  else $error("bnh_harq_replay: output queue overflow");

  a_bm_free :
  assert property (@(posedge clk) disable iff (in_reset) bm_start |-> !bm_busy_q)
  else $error("bnh_harq_replay: BM started while busy");

  a_chien_free :
  assert property (@(posedge clk) disable iff (in_reset) chien_load |-> !chien_busy_q)
  else $error("bnh_harq_replay: Chien search started while busy");

  // COVERAGE
  c_suspect_taken :
  cover property (@(posedge clk) disable iff (in_reset) cw_taken && kept_rpl_cw.suspect);

  c_failed_done :
  cover property (@(posedge clk) disable iff (in_reset) done_taken && rpl_patch_failed);

  c_queue_stall :
  cover property (@(posedge clk) disable iff (in_reset) chien_busy_q && !issue_room);

  c_output_stall :
  cover property (@(posedge clk) disable iff (in_reset) rpl_patch_valid && !patch_rpl_ready);

endmodule

`ifndef SYNTHESIS
bind bnh_harq_replay bnh_harq_replay_chk #(
    .COUNT_W(COUNT_W)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .kept_rpl_valid  (kept_rpl_valid),
    .rpl_kept_ready  (rpl_kept_ready),
    .kept_rpl_cw     (kept_rpl_cw),
    .rpl_patch_valid (rpl_patch_valid),
    .patch_rpl_ready (patch_rpl_ready),
    .rpl_patch_done  (rpl_patch_done),
    .rpl_patch_failed(rpl_patch_failed),
    .rpl_patch_count (rpl_patch_count),
    .rpl_patch_slot  (rpl_patch_slot),
    .rpl_patch_value (rpl_patch_value),
    .rpl_patch_mode  (rpl_patch_mode),
    .rpl_patch_block (rpl_patch_block),
    .rpl_patch_lane  (rpl_patch_lane),
    .push            (push),
    .push_ready      (fifo_push_ready),
    .issue_room      (issue_room),
    .bm_start        (bm_start),
    .bm_busy_q       (bm_busy_q),
    .chien_load      (chien_load),
    .chien_busy_q    (chien_busy_q)
);
`endif
