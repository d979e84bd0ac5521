// Bound assertions for the HARQ patch mapper: handshakes, ranges, beat merges and window cover.
module bnh_harq_patch_chk
  import bnh_pkg::*;
#(
    parameter int unsigned HELD      = 2 * BUF_BYTES_MAX / HARQ_KEEP_BYTES,
    parameter int unsigned OFF_W     = IRS_BLK_W + 12,
    parameter int unsigned CNT_W     = 11,
    parameter int unsigned WIN_CNT_W = 5,
    parameter int unsigned WINDOW    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic link_flush,
    input logic hold_patch_valid,
    input logic patch_hold_ready,
    input logic hold_patch_bank,
    input logic start_patch_valid,
    input logic rpl_patch_valid,
    input logic patch_rpl_ready,
    input logic rpl_patch_done,
    input logic rpl_patch_failed,
    input logic [7:0] rpl_patch_slot,
    input logic [7:0] rpl_patch_value,
    input fec_mode_e rpl_patch_mode,
    input logic [IRS_BLK_W-1:0] rpl_patch_block,
    input logic [LANE_IDX_W-1:0] rpl_patch_lane,
    input logic patch_crc_valid,
    input logic crc_patch_ready,
    input logic [HELD_IDX_W-1:0] patch_crc_idx,
    input logic [LEN_W-1:0] patch_crc_len_m1,
    input logic patch_crc_trailer,
    input logic [LEN_W-1:0] patch_crc_offset,
    input logic [7:0] patch_crc_value,
    input logic patch_ro_valid,
    input logic ro_patch_ready,
    input logic [HELD_IDX_W-1:0] patch_ro_idx,
    input logic [LEN_W-BEAT_W_LOG-1:0] patch_ro_beat,
    input logic [BEAT_BYTES-1:0] patch_ro_mask,
    input logic [BEAT_W-1:0] patch_ro_xor,
    input logic patch_done_valid,
    input logic done_patch_ready,
    input logic patch_done_failed,
    input logic patch_done_hit,
    input logic [HELD_IDX_W-1:0] patch_done_first,
    input logic [HELD_IDX_W-1:0] patch_done_last,
    input logic started,
    input logic active_bank,
    input logic [CNT_W-1:0] load_count_bank,
    input logic pipe_busy,
    input logic open_valid,
    input logic compare,  // stage 3 passes to stage 4
    input logic compare_done,
    input logic compare_data,
    input logic [IRS_BLK_W-1:0] compare_block,
    input logic [OFF_W-1:0] compare_byte,
    input logic [OFF_W-1:0] block_start,
    input logic [OFF_W-1:0] block_end,
    input logic [WIN_CNT_W-1:0] win_count,
    input logic [OFF_W-1:0] head_crc_end,
    input logic [OFF_W-1:0] tail_start,
    input logic win_drop,
    input logic merge_payload,  // payload correction taken at the output
    input logic merge_flush,
    input logic [HELD_IDX_W-1:0] merge_idx,
    input logic [LEN_W-BEAT_W_LOG-1:0] merge_beat,
    input logic [LEN_W-1:0] merge_rel,
    input logic [LEN_W-1:0] merge_len_m1,
    input logic [HELD_IDX_W-1:0] open_idx,
    input logic [LEN_W-BEAT_W_LOG-1:0] open_beat
);

  logic in_reset;

  assign in_reset = !rst_n;

  // HANDSHAKES
  // A link-down ends every offer at the end of its cycle, where a take is void, so a stall in that
  // cycle carries nothing into the next. The offer must still hold into the link-down cycle.
  a_rpl_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      rpl_patch_valid && !patch_rpl_ready && !link_flush |=> rpl_patch_valid && $stable(
      {rpl_patch_done, rpl_patch_failed, rpl_patch_slot, rpl_patch_value, rpl_patch_mode,
       rpl_patch_block, rpl_patch_lane}
  ))
  else $error("bnh_harq_patch: correction changed while stalled");

  a_crc_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_crc_valid && !crc_patch_ready && !link_flush |=> patch_crc_valid && $stable(
      {patch_crc_idx, patch_crc_len_m1, patch_crc_trailer, patch_crc_offset, patch_crc_value}
  ))
  else $error("bnh_harq_patch: CRC request changed while stalled");

  a_ro_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_ro_valid && !ro_patch_ready && !link_flush |=> patch_ro_valid && $stable(
      {patch_ro_idx, patch_ro_beat, patch_ro_mask, patch_ro_xor}
  ))
  else $error("bnh_harq_patch: beat patch changed while stalled");

  a_done_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_done_valid && !done_patch_ready && !link_flush |=> patch_done_valid && $stable(
      {patch_done_failed, patch_done_hit, patch_done_first, patch_done_last}
  ))
  else $error("bnh_harq_patch: done record changed while stalled");

  // TABLE USE
  a_load_room :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_patch_valid && patch_hold_ready |-> 32'(load_count_bank) < HELD)
  else $error("bnh_harq_patch: more held records than the table holds");

  a_load_not_active :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_patch_valid && started |-> hold_patch_bank != active_bank)
  else $error("bnh_harq_patch: record loaded into the table being replayed");

  a_start_idle :
  assert property (@(posedge clk) disable iff (in_reset)
      start_patch_valid |-> !pipe_busy && !open_valid)
  else $error("bnh_harq_patch: replay started with corrections in flight");

  // REQUESTS INSIDE HELD RECORDS
  a_crc_offset :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_crc_valid |-> (patch_crc_trailer ? (patch_crc_offset < LEN_W'(CRC32_BYTES)) :
                           (patch_crc_offset <= patch_crc_len_m1)))
  else $error("bnh_harq_patch: CRC request outside its payload or CRC field");

  a_payload_offset :
  assert property (@(posedge clk) disable iff (in_reset)
      merge_payload |-> merge_rel <= merge_len_m1)
  else $error("bnh_harq_patch: payload patch past the payload");

  a_ro_mask :
  assert property (@(posedge clk) disable iff (in_reset) patch_ro_valid |-> patch_ro_mask != '0)
  else $error("bnh_harq_patch: beat patch without a byte");

  // MERGES
  a_merge_same_beat :
  assert property (@(posedge clk) disable iff (in_reset)
      merge_payload && open_valid && !merge_flush |->
      (open_idx == merge_idx) && (open_beat == merge_beat))
  else $error("bnh_harq_patch: correction merged into another record or beat");

  a_merge_flush_differs :
  assert property (@(posedge clk) disable iff (in_reset)
      merge_payload && merge_flush |-> (open_idx != merge_idx) || (open_beat != merge_beat))
  else $error("bnh_harq_patch: beat patch split within one record and beat");

  // DONE AFTER ITS WRITES
  // A new done record finds both request outputs empty, so every request of its codeword was taken
  logic done_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_held_q <= 1'b0;
    end else begin
      done_held_q <= patch_done_valid && !done_patch_ready;
    end
  end

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_done_valid && !done_held_q |-> !patch_crc_valid && !patch_ro_valid)
  else $error("bnh_harq_patch: done record ahead of a request of its codeword");

  // WINDOW COVER
  // With blocks in order, every held record that can hold a byte of the block is in the window
  // when a correction is compared, so no correction in a held record is dropped
  logic                 seen_q;
  logic [IRS_BLK_W-1:0] last_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= 1'b0;
      last_block_q <= '0;
    end else if (start_patch_valid || link_flush) begin
      seen_q <= 1'b0;
    end else if (compare) begin
      seen_q       <= 1'b1;
      last_block_q <= compare_block;
    end
  end

  a_block_order :
  assert property (@(posedge clk) disable iff (in_reset)
      compare && seen_q |-> compare_block >= last_block_q)
  else $error("bnh_harq_patch: block before the last one, whose records left the window");

  a_byte_in_block :
  assert property (@(posedge clk) disable iff (in_reset)
      compare && !compare_done && compare_data |->
      (compare_byte >= block_start) && (compare_byte < block_end))
  else $error("bnh_harq_patch: correction outside its block");

  a_window_head :
  assert property (@(posedge clk) disable iff (in_reset)
      compare |-> (win_count == '0) || (head_crc_end > block_start))
  else $error("bnh_harq_patch: window holds a record that ends before the block");

  a_window_tail :
  assert property (@(posedge clk) disable iff (in_reset)
      compare && (32'(win_count) == WINDOW) |-> tail_start >= block_end)
  else $error("bnh_harq_patch: more held records over one block than the window holds");

  a_window_drop :
  assert property (@(posedge clk) disable iff (in_reset) win_drop |-> head_crc_end <= block_start)
  else $error("bnh_harq_patch: record left the window while it overlaps the block");

  a_window_started :
  assert property (@(posedge clk) disable iff (in_reset) compare |-> started)
  else $error("bnh_harq_patch: correction compared before the replay started");

endmodule

`ifndef SYNTHESIS
bind bnh_harq_patch bnh_harq_patch_chk #(
    .HELD     (HELD),
    .OFF_W    (OFF_W),
    .CNT_W    (HELD_CNT_W),
    .WIN_CNT_W(WIN_CNT_W),
    .WINDOW   (WINDOW)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_flush       (link_flush),
    .hold_patch_valid (hold_patch_valid),
    .patch_hold_ready (patch_hold_ready),
    .hold_patch_bank  (hold_patch_bank),
    .start_patch_valid(start_patch_valid),
    .rpl_patch_valid  (rpl_patch_valid),
    .patch_rpl_ready  (patch_rpl_ready),
    .rpl_patch_done   (rpl_patch_done),
    .rpl_patch_failed (rpl_patch_failed),
    .rpl_patch_slot   (rpl_patch_slot),
    .rpl_patch_value  (rpl_patch_value),
    .rpl_patch_mode   (rpl_patch_mode),
    .rpl_patch_block  (rpl_patch_block),
    .rpl_patch_lane   (rpl_patch_lane),
    .patch_crc_valid  (patch_crc_valid),
    .crc_patch_ready  (crc_patch_ready),
    .patch_crc_idx    (patch_crc_idx),
    .patch_crc_len_m1 (patch_crc_len_m1),
    .patch_crc_trailer(patch_crc_trailer),
    .patch_crc_offset (patch_crc_offset),
    .patch_crc_value  (patch_crc_value),
    .patch_ro_valid   (patch_ro_valid),
    .ro_patch_ready   (ro_patch_ready),
    .patch_ro_idx     (patch_ro_idx),
    .patch_ro_beat    (patch_ro_beat),
    .patch_ro_mask    (patch_ro_mask),
    .patch_ro_xor     (patch_ro_xor),
    .patch_done_valid (patch_done_valid),
    .done_patch_ready (done_patch_ready),
    .patch_done_failed(patch_done_failed),
    .patch_done_hit   (patch_done_hit),
    .patch_done_first (patch_done_first),
    .patch_done_last  (patch_done_last),
    .started          (started_q),
    .active_bank      (active_bank_q),
    .load_count_bank  (load_count_q[hold_patch_bank]),
    .pipe_busy        (p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q || p5_valid_q),
    .open_valid       (open_valid_q),
    .compare          (p3_valid_q && p4_free && win_ready),
    .compare_done     (corr_p3.done),
    .compare_data     (data_p3),
    .compare_block    (corr_p3.block),
    .compare_byte     (first_p3),
    .block_start      (block_start_p3),
    .block_end        (block_end_p3),
    .win_count        (win_count_q),
    .head_crc_end     (win_q[0].crc_end),
    .tail_start       (tail_start),
    .win_drop         (win_drop),
    .merge_payload    (out_take && (kind_p5 == KIND_PAYLOAD)),
    .merge_flush      (flush_open),
    .merge_idx        (idx_p5),
    .merge_beat       (beat_p5),
    .merge_rel        (rel_p5),
    .merge_len_m1     (len_m1_p5),
    .open_idx         (open_idx_q),
    .open_beat        (open_beat_q)
);
`endif
