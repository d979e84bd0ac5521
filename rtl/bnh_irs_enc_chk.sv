// Bound assertions for the IRS encoder handshakes and block framing.
module bnh_irs_enc_chk
  import bnh_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       bst_enc_valid,
    input logic                       enc_bst_ready,
    input logic      [    BEAT_W-1:0] bst_enc_data,
    input logic                       bst_enc_first,
    input logic                       bst_enc_last,
    input fec_mode_e                  bst_enc_mode,
    input logic                       bb_tx_valid,
    input logic                       bb_tx_ready,
    input logic      [    BEAT_W-1:0] bb_tx_data,
    input logic                       bb_tx_first,
    input logic                       bb_tx_last,
    input logic      [           1:0] state_q,
    input logic      [           6:0] avail_q,
    input logic                       s2_valid_q,
    input logic      [           2:0] s2_type_q,
    input logic                       hqt_enc_en,
    input logic                       enc_hqt_valid,
    input logic                       enc_hqt_first,
    input fec_mode_e                  enc_hqt_mode,
    input logic      [ IRS_BLK_W-1:0] enc_hqt_block,
    input logic      [LANE_IDX_W-1:0] enc_hqt_lane,
    input logic                       ir_load,
    input logic                       ir_drain_q,
    input logic      [LANE_IDX_W-1:0] ir_lane_q
);

  localparam int unsigned P = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned BLOCK_BEATS = 256 / P;
  localparam logic [1:0] ST_IDLE = 2'd0;

  // HANDSHAKES
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bst_enc_valid && !enc_bst_ready |=> bst_enc_valid &&
      $stable(
      {bst_enc_data, bst_enc_first, bst_enc_last, bst_enc_mode}
  ))
  else $error("bnh_irs_enc: input beat changed before it was taken");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bb_tx_valid && !bb_tx_ready |=> bb_tx_valid && $stable(
      {bb_tx_data, bb_tx_first, bb_tx_last}
  ))
  else $error("bnh_irs_enc: output beat changed before it was taken");

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_IDLE) && bst_enc_valid && enc_bst_ready |-> bst_enc_first)
  else $error("bnh_irs_enc: burst did not start with a header beat");

  a_avail_range :
  assert property (@(posedge clk) disable iff (!rst_n) avail_q <= 7'(BEAT_BYTES))
  else $error("bnh_irs_enc: gearbox holds more than a beat");

  // The lanes' message product is taken with the stage 2 beat, so that beat must wait in place
  a_stage2_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && bb_tx_valid && !bb_tx_ready |=> s2_valid_q && $stable(
      s2_type_q
  ))
  else $error("bnh_irs_enc: stage 2 beat moved while the output was stalled");

  // BLOCK COUNT OF EVERY CODED BURST
  logic             in_burst_q;
  logic             coded_q;
  logic      [31:0] beats_q;

  // Mode of the burst now leaving; the next header cannot overtake it by more than one burst
  fec_mode_e        mode_fifo_q[2];
  logic             mode_wr_q;
  logic             mode_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_wr_q <= 1'b0;
      mode_rd_q <= 1'b0;
      mode_fifo_q[0] <= MODE_OFF;
      mode_fifo_q[1] <= MODE_OFF;
    end else begin
      if (bst_enc_valid && enc_bst_ready && (state_q == ST_IDLE)) begin
        mode_fifo_q[mode_wr_q] <= bst_enc_mode;
        mode_wr_q <= !mode_wr_q;
      end
      if (bb_tx_valid && bb_tx_ready && bb_tx_first) begin
        mode_rd_q <= !mode_rd_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
      coded_q    <= 1'b0;
      beats_q    <= '0;
    end else if (bb_tx_valid && bb_tx_ready) begin
      if (bb_tx_first) begin
        in_burst_q <= !bb_tx_last;
        beats_q    <= '0;
        coded_q    <= mode_fifo_q[mode_rd_q] != MODE_OFF;
      end else begin
        beats_q <= beats_q + 32'd1;
        if (bb_tx_last) begin
          in_burst_q <= 1'b0;
        end
      end
    end
  end

  a_whole_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      bb_tx_valid && bb_tx_ready && bb_tx_last && !bb_tx_first && coded_q |->
      ((beats_q + 32'd1) & 32'(BLOCK_BEATS - 1)) == '0)
  else $error("bnh_irs_enc: coded region is not a whole number of blocks");

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n) bb_tx_valid && bb_tx_first |-> !in_burst_q)
  else $error("bnh_irs_enc: header beat inside a burst");

  // REDUNDANCY VALUES
  localparam logic [LANE_IDX_W-1:0] LANE_LAST = LANE_IDX_W'(IRS_DEPTH - 1);

  a_ir_drain_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ir_load |-> !ir_drain_q || (ir_lane_q == LANE_LAST))
  else $error("bnh_irs_enc: block values taken before the last block drained");

  // The drain flop gives the valid, so a drain stops one cycle after HARQ goes off
  a_ir_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) enc_hqt_valid |-> $past(hqt_enc_en))
  else $error("bnh_irs_enc: redundancy values sent with HARQ off");

  a_ir_drain_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_hqt_valid && !hqt_enc_en |=> !enc_hqt_valid)
  else $error("bnh_irs_enc: drain goes on with HARQ off");

  // Every lane index is legal at the largest depth
  if (IRS_DEPTH < IRS_DEPTH_MAX) begin : g_lane_range
    a_ir_lane_range :
    assert property (@(posedge clk) disable iff (!rst_n) enc_hqt_valid |-> enc_hqt_lane <= LANE_LAST)
    else $error("bnh_irs_enc: lane past the depth");
  end

  // Previous cycle of the port
  logic                       prev_valid_q;
  logic      [LANE_IDX_W-1:0] prev_lane_q;
  logic      [ IRS_BLK_W-1:0] prev_block_q;
  fec_mode_e                  prev_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_lane_q  <= '0;
      prev_block_q <= '0;
      prev_mode_q  <= MODE_OFF;
    end else begin
      prev_valid_q <= enc_hqt_valid;
      prev_lane_q  <= enc_hqt_lane;
      prev_block_q <= enc_hqt_block;
      prev_mode_q  <= enc_hqt_mode;
    end
  end

  a_ir_lane_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_hqt_valid && (enc_hqt_lane != '0) |->
      prev_valid_q && (enc_hqt_lane == prev_lane_q + 1'b1) && (enc_hqt_block == prev_block_q) &&
      (enc_hqt_mode == prev_mode_q))
  else $error("bnh_irs_enc: lanes of a block out of order");

  a_ir_lane_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_hqt_valid && prev_valid_q && (enc_hqt_lane == '0) |-> prev_lane_q == LANE_LAST)
  else $error("bnh_irs_enc: block drain cut short");

  a_ir_first_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_hqt_valid && enc_hqt_first |-> enc_hqt_lane == '0)
  else $error("bnh_irs_enc: first codeword of a burst is not lane 0");

  a_ir_coded :
  assert property (@(posedge clk) disable iff (!rst_n) enc_hqt_valid |-> enc_hqt_mode != MODE_OFF)
  else $error("bnh_irs_enc: redundancy values with FEC off");

  // A block's values follow its last beat when every beat of it was taken with HARQ on, and only then
  logic block_end;
  logic block_whole_q;
  logic drain_due_q;

  assign block_end = bb_tx_valid && bb_tx_ready && !bb_tx_first && coded_q &&
      (((beats_q + 32'd1) & 32'(BLOCK_BEATS - 1)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_whole_q <= 1'b0;
      drain_due_q   <= 1'b0;
    end else begin
      drain_due_q <= block_end && hqt_enc_en && block_whole_q;
      if (bb_tx_valid && bb_tx_ready && !bb_tx_first && coded_q) begin
        block_whole_q <= hqt_enc_en && (((beats_q & 32'(BLOCK_BEATS - 1)) == '0) || block_whole_q);
      end
    end
  end

  a_ir_block_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_due_q |-> enc_hqt_valid && (enc_hqt_lane == '0))
  else $error("bnh_irs_enc: values of a whole block not sent after its last beat");

  a_ir_block_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_hqt_valid && (enc_hqt_lane == '0) |-> drain_due_q)
  else $error("bnh_irs_enc: values sent without a whole block before them");

endmodule

`ifndef SYNTHESIS
bind bnh_irs_enc bnh_irs_enc_chk #(
    .IRS_DEPTH(IRS_DEPTH)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bst_enc_valid(bst_enc_valid),
    .enc_bst_ready(enc_bst_ready),
    .bst_enc_data (bst_enc_data),
    .bst_enc_first(bst_enc_first),
    .bst_enc_last (bst_enc_last),
    .bst_enc_mode (bst_enc_mode),
    .bb_tx_valid  (bb_tx_valid),
    .bb_tx_ready  (bb_tx_ready),
    .bb_tx_data   (bb_tx_data),
    .bb_tx_first  (bb_tx_first),
    .bb_tx_last   (bb_tx_last),
    .state_q      (state_q),
    .avail_q      (avail_q),
    .s2_valid_q   (s2_valid_q),
    .s2_type_q    (s2_type_q),
    .hqt_enc_en   (hqt_enc_en),
    .enc_hqt_valid(enc_hqt_valid),
    .enc_hqt_first(enc_hqt_values.first),
    .enc_hqt_mode (enc_hqt_values.mode),
    .enc_hqt_block(enc_hqt_values.block),
    .enc_hqt_lane (enc_hqt_values.lane),
    .ir_load      (ir_load),
    .ir_drain_q   (ir_drain_q),
    .ir_lane_q    (ir_lane_q)
);
`endif
