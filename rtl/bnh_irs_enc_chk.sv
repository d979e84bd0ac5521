// Bound assertions for the IRS encoder handshakes and block framing.
module bnh_irs_enc_chk
  import bnh_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   bst_enc_valid,
    input logic                   enc_bst_ready,
    input logic      [BEAT_W-1:0] bst_enc_data,
    input logic                   bst_enc_first,
    input logic                   bst_enc_last,
    input fec_mode_e              bst_enc_mode,
    input logic                   bb_tx_valid,
    input logic                   bb_tx_ready,
    input logic      [BEAT_W-1:0] bb_tx_data,
    input logic                   bb_tx_first,
    input logic                   bb_tx_last,
    input logic      [       1:0] state_q,
    input logic      [       6:0] avail_q,
    input logic                   s2_valid_q,
    input logic      [       2:0] s2_type_q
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
    .s2_type_q    (s2_type_q)
);
`endif
