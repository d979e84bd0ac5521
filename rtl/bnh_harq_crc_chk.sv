// Bound assertions for the held-record CRC table: handshakes, landed updates and verdict order.
module bnh_harq_crc_chk
  import bnh_pkg::*;
#(
    parameter int unsigned HELD = 2 * BUF_BYTES_MAX / HARQ_KEEP_BYTES
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  hold_crc_valid,
    input logic                  crc_hold_ready,
    input logic [HELD_IDX_W-1:0] hold_crc_idx,
    input logic [          31:0] hold_crc_crc,
    input logic [          31:0] hold_crc_trailer,
    input logic                  patch_crc_valid,
    input logic                  crc_patch_ready,
    input logic [HELD_IDX_W-1:0] patch_crc_idx,
    input logic [     LEN_W-1:0] patch_crc_len_m1,
    input logic                  patch_crc_trailer,
    input logic [     LEN_W-1:0] patch_crc_offset,
    input logic [           7:0] patch_crc_value,
    input logic                  query_crc_valid,
    input logic                  crc_query_ready,
    input logic [HELD_IDX_W-1:0] query_crc_idx,
    input logic                  crc_verdict_valid,
    input logic [HELD_IDX_W-1:0] crc_verdict_idx,
    input logic                  crc_verdict_match,
    input logic [          31:0] crc_verdict_crc,
    input logic [          31:0] crc_verdict_trailer,
    input logic                  table_wr_en,
    input logic                  write_is_load,
    input logic [HELD_IDX_W-1:0] write_idx,
    input logic [          63:0] write_base,
    input logic [          63:0] write_word
);

  localparam int unsigned WRITE_LAT = 4;  // cycles from a taken load or correction to its write
  localparam int unsigned VERDICT_LAT = 5;  // cycles from a taken query to its verdict
  localparam int unsigned COUNT_W = 32;

  logic in_reset;
  logic hold_take;
  logic patch_take;
  logic query_take;

  assign in_reset   = !rst_n;
  assign hold_take  = hold_crc_valid && crc_hold_ready;
  assign patch_take = patch_crc_valid && crc_patch_ready;
  assign query_take = query_crc_valid && crc_query_ready;

  // INPUT HANDSHAKES
  a_hold_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_crc_valid && !crc_hold_ready |=> hold_crc_valid && $stable(
      {hold_crc_idx, hold_crc_crc, hold_crc_trailer}
  ))
  else $error("bnh_harq_crc: record load changed while stalled");

  a_patch_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_crc_valid && !crc_patch_ready |=> patch_crc_valid && $stable(
      {patch_crc_idx, patch_crc_len_m1, patch_crc_trailer, patch_crc_offset, patch_crc_value}
  ))
  else $error("bnh_harq_crc: correction changed while stalled");

  a_query_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      query_crc_valid && !crc_query_ready |=> query_crc_valid && $stable(
      query_crc_idx
  ))
  else $error("bnh_harq_crc: query changed while stalled");

  a_one_take :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {hold_take, patch_take, query_take}
  ))
  else $error("bnh_harq_crc: two requests taken in one cycle");

  // REQUEST FIELDS
  a_index_range :
  assert property (@(posedge clk) disable iff (in_reset)
      (!hold_crc_valid || (32'(hold_crc_idx) < HELD)) &&
      (!patch_crc_valid || (32'(patch_crc_idx) < HELD)) &&
      (!query_crc_valid || (32'(query_crc_idx) < HELD)))
  else $error("bnh_harq_crc: record index past the table");

  a_patch_offset :
  assert property (@(posedge clk) disable iff (in_reset)
      patch_crc_valid |-> (patch_crc_trailer ? (patch_crc_offset < LEN_W'(4)) :
                           (patch_crc_offset <= patch_crc_len_m1)))
  else $error("bnh_harq_crc: correction outside its payload or CRC field");

  // LANDED WRITES
  // A shadow of every written record. An update must start from the last word written to its
  // record, which catches a lost or doubled update and a missed forward.
  logic [63:0] shadow_word[HARQ_HELD_MAX];
  logic shadow_loaded[HARQ_HELD_MAX];  // unpacked, as the other checkers' per-entry bits
  logic [COUNT_W-1:0] taken_writes;
  logic [COUNT_W-1:0] landed_writes;
  logic [COUNT_W-1:0] record_need[HARQ_HELD_MAX];  // writes that must land before a verdict
  logic [COUNT_W-1:0] verdict_need[$];
  logic [COUNT_W-1:0] verdict_need_head;
  logic verdict_owed;
  logic [HELD_IDX_W-1:0] take_idx;

  assign take_idx = hold_take ? hold_crc_idx : patch_crc_idx;

  always_comb begin
    verdict_owed      = verdict_need.size() > 0;
    verdict_need_head = '1;
    if (verdict_owed) begin
      verdict_need_head = verdict_need[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_loaded <= '{default: 1'b0};
      taken_writes  <= '0;
      landed_writes <= '0;
      verdict_need.delete();
      for (int r = 0; r < HARQ_HELD_MAX; r++) begin
        record_need[r] <= '0;
      end
    end else begin
      if (hold_take || patch_take) begin
        taken_writes <= taken_writes + 1'b1;
        record_need[take_idx] <= taken_writes + 1'b1;
      end
      if (table_wr_en) begin
        landed_writes <= landed_writes + 1'b1;
        shadow_word[write_idx] <= write_is_load ? write_word : (write_base ^ write_word);
        if (write_is_load) begin
          shadow_loaded[write_idx] <= 1'b1;
        end
      end
      if (crc_verdict_valid && verdict_owed) begin
        void'(verdict_need.pop_front());
      end
      if (query_take) begin
        verdict_need.push_back(record_need[query_crc_idx]);
      end
    end
  end

  a_write_lands :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_take || patch_take |-> ##WRITE_LAT table_wr_en)
  else $error("bnh_harq_crc: a load or correction did not reach the table");

  a_write_count :
  assert property (@(posedge clk) disable iff (in_reset)
      (taken_writes - landed_writes) <= COUNT_W'(WRITE_LAT))
  else $error("bnh_harq_crc: more writes in flight than pipeline stages");

  a_update_loaded :
  assert property (@(posedge clk) disable iff (in_reset)
      table_wr_en && !write_is_load |-> shadow_loaded[write_idx])
  else $error("bnh_harq_crc: correction of a record never loaded");

  a_update_base :
  assert property (@(posedge clk) disable iff (in_reset)
      table_wr_en && !write_is_load && shadow_loaded[write_idx] |->
      write_base == shadow_word[write_idx])
  else $error("bnh_harq_crc: correction of record %0d missed an earlier write", write_idx);

  // VERDICT ORDER
  // A verdict covers every load and correction taken before its query and none taken after.
  a_verdict_lat :
  assert property (@(posedge clk) disable iff (in_reset)
      query_take |-> ##VERDICT_LAT crc_verdict_valid)
  else $error("bnh_harq_crc: query without a verdict");

  a_verdict_after_updates :
  assert property (@(posedge clk) disable iff (in_reset)
      crc_verdict_valid |-> verdict_owed && (landed_writes >= verdict_need_head))
  else $error("bnh_harq_crc: verdict on record %0d before its updates landed", crc_verdict_idx);

  a_verdict_value :
  assert property (@(posedge clk) disable iff (in_reset)
      crc_verdict_valid && shadow_loaded[crc_verdict_idx] |->
      {crc_verdict_trailer, crc_verdict_crc} == shadow_word[crc_verdict_idx] &&
      crc_verdict_match == (crc_verdict_trailer == crc_verdict_crc))
  else $error("bnh_harq_crc: verdict on record %0d does not match its word", crc_verdict_idx);

endmodule

`ifndef SYNTHESIS
bind bnh_harq_crc bnh_harq_crc_chk #(
    .HELD(HELD)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .hold_crc_valid     (hold_crc_valid),
    .crc_hold_ready     (crc_hold_ready),
    .hold_crc_idx       (hold_crc_idx),
    .hold_crc_crc       (hold_crc_crc),
    .hold_crc_trailer   (hold_crc_trailer),
    .patch_crc_valid    (patch_crc_valid),
    .crc_patch_ready    (crc_patch_ready),
    .patch_crc_idx      (patch_crc_idx),
    .patch_crc_len_m1   (patch_crc_len_m1),
    .patch_crc_trailer  (patch_crc_trailer),
    .patch_crc_offset   (patch_crc_offset),
    .patch_crc_value    (patch_crc_value),
    .query_crc_valid    (query_crc_valid),
    .crc_query_ready    (crc_query_ready),
    .query_crc_idx      (query_crc_idx),
    .crc_verdict_valid  (crc_verdict_valid),
    .crc_verdict_idx    (crc_verdict_idx),
    .crc_verdict_match  (crc_verdict_match),
    .crc_verdict_crc    (crc_verdict_crc),
    .crc_verdict_trailer(crc_verdict_trailer),
    .table_wr_en        (table_wr_en),
    .write_is_load      (upd_op_p4 == OP_LOAD),
    .write_idx          (upd_idx_p4),
    .write_base         (base_word),
    .write_word         (upd_word_p4)
);
`endif
