// Payload fetch: follows a fragment's block chain and streams its beats in order.
module bnh_txbuf_fetch
  import bnh_pkg::*;
#(
    parameter  int unsigned BLOCKS  = 8192,
    localparam int unsigned BLK_AW  = $clog2(BLOCKS),
    localparam int unsigned BEAT_AW = BLK_AW + 2
) (
    input logic clk,
    input logic rst_n,

    // Requests from the planner
    input  logic   fetch_valid,
    input  fetch_t fetch,
    output logic   fetch_ready,

    // Beats to the planner
    output logic              data_valid,
    output logic [BEAT_W-1:0] data,
    output logic              data_last,
    input  logic              data_ready,

    // Store read port
    output logic               store_rd_valid,
    output logic [BEAT_AW-1:0] store_rd_addr,
    input  logic               store_rd_data_valid,
    input  logic [ BEAT_W-1:0] store_rd_data,

    // Link RAM read port
    output logic              link_rd_en,
    output logic [BLK_AW-1:0] link_rd_addr,
    input  logic [BLK_AW-1:0] link_rd_data
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned LEFT_W = LEN_W - 5;  // 1 to 64 beats

  // ADDRESS WALK
  logic                 walk_active;
  logic [   BLK_AW-1:0] walk_blk;
  logic [          1:0] walk_beat;
  logic [   LEFT_W-1:0] walk_left;  // beats still to read, this one included
  logic [   BLK_AW-1:0] walk_next_blk;
  logic                 link_ret;
  logic                 issue;
  logic                 issue_last;
  logic                 issue_last_q;
  logic [OUT_CNT_W-1:0] out_count;
  logic                 out_credit;
  logic                 accept;

  // Three entries cover the read latency with a credit check on flops only
  assign out_credit     = ((out_count + OUT_CNT_W'(store_rd_data_valid)) < OUT_CNT_W'(OUT_DEPTH));
  assign issue          = walk_active && out_credit;
  assign issue_last     = (walk_left == LEFT_W'(1));
  assign fetch_ready    = !walk_active || (issue && issue_last);
  assign accept         = fetch_valid && fetch_ready;

  assign store_rd_valid = issue;
  assign store_rd_addr  = {walk_blk, walk_beat};

  // Next link read when a block is entered and the fragment goes on past it
  assign link_rd_en     = issue && (walk_beat == 2'd0) && (walk_left > LEFT_W'(4));
  assign link_rd_addr   = walk_blk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active  <= 1'b0;
      link_ret     <= 1'b0;
      issue_last_q <= 1'b0;
    end else begin
      link_ret     <= link_rd_en;
      issue_last_q <= issue && issue_last;
      if (accept) begin
        walk_active <= 1'b1;
      end else if (issue && issue_last) begin
        walk_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      walk_blk  <= BLK_AW'(fetch.handle);
      walk_beat <= 2'd0;
      walk_left <= LEFT_W'(fetch.len_m1[LEN_W-1:6]) + LEFT_W'(1);
    end else if (issue) begin
      walk_beat <= walk_beat + 2'd1;
      walk_left <= walk_left - LEFT_W'(1);
      if (walk_beat == 2'd3) begin
        walk_blk <= walk_next_blk;
      end
    end
    if (link_ret) begin
      walk_next_blk <= link_rd_data;
    end
  end

  // OUTPUT QUEUE
  logic [BEAT_W:0] out_head;

  logic            out_ready;

  bnh_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (store_rd_data_valid),
      .push_data ({issue_last_q, store_rd_data}),
      .push_ready(out_ready),
      .pop       (data_valid && data_ready),
      .pop_data  (out_head),
      .pop_valid (data_valid),
      .count     (out_count)
  );

  assign data      = out_head[BEAT_W-1:0];
  assign data_last = out_head[BEAT_W];

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fetch;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fetch = ^{fetch.len_m1[5:0], fetch.handle, out_ready};

endmodule
