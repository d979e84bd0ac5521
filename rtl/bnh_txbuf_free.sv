// Transmit store free list: fresh-block counter, recycled chain list and link RAM.
module bnh_txbuf_free
  import bnh_pkg::*;
#(
    parameter  int unsigned BLOCKS   = 8192,
    localparam int unsigned BLK_AW   = $clog2(BLOCKS),
    localparam int unsigned PF_DEPTH = 4,
    localparam int unsigned PF_CNT_W = $clog2(PF_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Free head to ingress
    output logic              free_valid,
    output logic [BLK_AW-1:0] free_blk,
    input  logic              free_pop,

    // Chain links from ingress
    input  logic              link_valid,
    input  logic [BLK_AW-1:0] link_from,
    input  logic [BLK_AW-1:0] link_to,
    output logic              link_ready,

    // Chain return, one fragment a cycle
    input  logic                   splice_valid,
    input  logic [     BLK_AW-1:0] splice_first,
    input  logic [     BLK_AW-1:0] splice_last,
    input  logic [FRAG_BLKS_W-1:0] splice_nblk,
    output logic                   splice_ready,

    // Link read for the payload fetch, always served
    input  logic              fetch_link_rd_en,
    input  logic [BLK_AW-1:0] fetch_link_rd_addr,
    output logic [BLK_AW-1:0] fetch_link_rd_data,

    output logic [BLK_AW:0] free_blocks
);

  // STATE
  logic [    BLK_AW:0] fresh_next;  // blocks at and above this were never handed out
  logic [  BLK_AW-1:0] list_head;
  logic [  BLK_AW-1:0] list_tail;
  logic [    BLK_AW:0] list_count;
  logic                walk_pend;  // link of list_head being read

  logic                fresh_left;
  logic                pf_push;
  logic [  BLK_AW-1:0] pf_push_blk;
  logic [PF_CNT_W-1:0] pf_count;
  logic                pf_room;
  logic                walk_rd;
  logic                walk_ret;
  logic                last_pop;
  logic                splice_go;
  logic                splice_wr;

  logic                link_wr_en;
  logic [  BLK_AW-1:0] link_wr_addr;
  logic [  BLK_AW-1:0] link_wr_data;
  logic                link_rd_en;
  logic [  BLK_AW-1:0] link_rd_addr;
  logic [  BLK_AW-1:0] link_rd_data;

  assign fresh_left = (fresh_next != (BLK_AW + 1)'(BLOCKS));

  // REFILL
  // Recycled blocks come off the list at one every two cycles, so the
  // link read never depends on the link just returned.
  assign walk_ret = walk_pend;
  assign walk_rd    = !fresh_left && !walk_pend && (list_count >= (BLK_AW + 1)'(2)) && pf_room &&
                      !fetch_link_rd_en;
  assign last_pop   = !fresh_left && !walk_pend && (list_count == (BLK_AW + 1)'(1)) && pf_room &&
                      !splice_go;

  always_comb begin
    pf_push     = 1'b0;
    pf_push_blk = list_head;
    if (fresh_left && pf_room) begin
      pf_push     = 1'b1;
      pf_push_blk = fresh_next[BLK_AW-1:0];
    end else if (walk_ret || last_pop) begin
      pf_push = 1'b1;
    end
  end

  bnh_fifo #(
      .WIDTH(BLK_AW),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (pf_push),
      .push_data (pf_push_blk),
      .push_ready(pf_room),
      .pop       (free_pop),
      .pop_data  (free_blk),
      .pop_valid (free_valid),
      .count     (pf_count)
  );

  // SPLICE
  // Ingress link writes win the link RAM write port; a splice onto an empty
  // list needs no write and always goes.
  assign splice_wr    = (list_count != '0);
  assign splice_ready = !(link_valid && splice_wr);
  assign splice_go    = splice_valid && splice_ready;
  assign link_ready   = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next <= '0;
      list_head  <= '0;
      list_tail  <= '0;
      list_count <= '0;
      walk_pend  <= 1'b0;
    end else begin
      if (fresh_left && pf_room) begin
        fresh_next <= fresh_next + (BLK_AW + 1)'(1);
      end

      walk_pend <= walk_rd;

      if (walk_ret) begin
        list_head <= link_rd_data;
      end else if (splice_go && !splice_wr) begin
        list_head <= splice_first;
      end

      if (splice_go) begin
        list_tail <= splice_last;
      end

      list_count <= list_count - (BLK_AW + 1)'(walk_ret || last_pop) +
                    (splice_go ? (BLK_AW + 1)'(splice_nblk) : '0);
    end
  end

  // LINK RAM
  assign link_wr_en   = (link_valid && link_ready) || (splice_go && splice_wr);
  assign link_wr_addr = link_valid ? link_from : list_tail;
  assign link_wr_data = link_valid ? link_to : splice_first;
  assign link_rd_en   = fetch_link_rd_en || walk_rd;
  assign link_rd_addr = fetch_link_rd_en ? fetch_link_rd_addr : list_head;

  bnh_ram_1r1w #(
      .DEPTH(BLOCKS),
      .WIDTH(BLK_AW)
  ) u_link (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data)
  );

  assign fetch_link_rd_data = link_rd_data;

  assign free_blocks = ((BLK_AW + 1)'(BLOCKS) - fresh_next) + list_count + (BLK_AW + 1)'(pf_count);

endmodule
