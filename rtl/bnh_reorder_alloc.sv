// Reorder store block allocator with a linked free list and chain links.
module bnh_reorder_alloc
  import bnh_pkg::*;
#(
    parameter  int unsigned BLOCKS = 8192,
    localparam int unsigned BI_W   = $clog2(BLOCKS),
    localparam int unsigned BC_W   = BI_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Block allocation
    output logic            alc_rx_valid,
    output logic [BI_W-1:0] alc_rx_blk,
    input  logic            rx_alc_pop,

    // Chain links written by the receive side, at most one every four cycles
    input logic            rx_alc_link_valid,
    input logic [BI_W-1:0] rx_alc_link_from,
    input logic [BI_W-1:0] rx_alc_link_to,

    // Chain frees from the receive side, queued
    input logic                   rx_alc_free_valid,
    input logic [    CLASS_W-1:0] rx_alc_free_cls,
    input logic [       BI_W-1:0] rx_alc_free_first,
    input logic [       BI_W-1:0] rx_alc_free_last,
    input logic [FRAG_BLKS_W-1:0] rx_alc_free_nblk,
    input logic [FRAG_BLKS_W-1:0] rx_alc_free_rel,

    // Chain frees from delivery
    input  logic                   dlv_alc_free_valid,
    output logic                   alc_dlv_free_ready,
    input  logic [    CLASS_W-1:0] dlv_alc_free_cls,
    input  logic [       BI_W-1:0] dlv_alc_free_first,
    input  logic [       BI_W-1:0] dlv_alc_free_last,
    input  logic [FRAG_BLKS_W-1:0] dlv_alc_free_nblk,

    // Link reads for delivery
    input  logic            dlv_alc_lrd_en,
    input  logic [BI_W-1:0] dlv_alc_lrd_addr,
    output logic [BI_W-1:0] alc_dlv_lrd_data,

    // Blocks released from a class
    output logic                   alc_all_rel_valid,
    output logic [    CLASS_W-1:0] alc_all_rel_cls,
    output logic [FRAG_BLKS_W-1:0] alc_all_rel_blks,

    // Free block accounting
    output logic [BC_W-1:0] alc_chk_list_cnt,
    output logic [BC_W-1:0] alc_chk_fresh,
    output logic [     1:0] alc_chk_buf_cnt,
    output logic            alc_chk_rxq_ovf,
    output logic [BC_W-1:0] alc_chk_push_blks
);

  localparam int unsigned RXQ_DEPTH = 4;
  localparam int unsigned RXQ_W = $clog2(RXQ_DEPTH);

  typedef struct packed {
    logic [CLASS_W-1:0]     cls;
    logic [BI_W-1:0]        first;
    logic [BI_W-1:0]        last;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic [FRAG_BLKS_W-1:0] rel;
  } rxq_entry_t;

  // RECEIVE FREE QUEUE
  rxq_entry_t                             rxq_push;
  rxq_entry_t                             rxq_head;
  logic                                   rxq_valid;
  logic                                   rxq_room;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [        RXQ_W:0]           rxq_cnt;  // overflow is read from the room flag
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   rxq_pop;

  // FREE LIST AND FRESH BLOCKS
  logic       [       BI_W-1:0]           head;
  logic       [       BI_W-1:0]           tail;
  logic       [       BC_W-1:0]           list_cnt;
  logic       [       BI_W-1:0]           head_next;
  logic                                   head_next_valid;
  logic                                   head_rd_pend;
  logic                                   head_rd_en;
  logic       [       BI_W-1:0]           head_rd_addr;
  logic       [       BI_W-1:0]           head_rd_data;
  logic       [       BC_W-1:0]           fresh;
  logic                                   fresh_left;

  // READY BUFFER
  logic       [            1:0][BI_W-1:0] rdy_blk;
  logic       [            1:0]           rdy_cnt;
  logic       [            1:0]           rdy_cnt_after_pop;
  logic                                   rdy_push;
  logic       [       BI_W-1:0]           rdy_push_blk;
  logic                                   list_pop;

  // PUSH SELECTION
  logic                                   cand_valid;
  logic       [    CLASS_W-1:0]           cand_cls;
  logic       [       BI_W-1:0]           cand_first;
  logic       [       BI_W-1:0]           cand_last;
  logic       [FRAG_BLKS_W-1:0]           cand_nblk;
  logic       [FRAG_BLKS_W-1:0]           cand_rel;
  logic                                   cand_need_write;
  logic                                   take;
  logic                                   take_push;

  // LINK RAM WRITE
  logic                                   link_hold_valid;
  logic       [       BI_W-1:0]           link_hold_from;
  logic       [       BI_W-1:0]           link_hold_to;
  logic                                   link_wr_en;
  logic       [       BI_W-1:0]           link_wr_addr;
  logic       [       BI_W-1:0]           link_wr_data;

  assign fresh_left = (fresh != BC_W'(BLOCKS));

  // RECEIVE FREE QUEUE
  assign rxq_pop = take && rxq_valid;
  assign rxq_push = '{
          cls: rx_alc_free_cls,
          first: rx_alc_free_first,
          last: rx_alc_free_last,
          nblk: rx_alc_free_nblk,
          rel: rx_alc_free_rel
      };

  bnh_fifo #(
      .WIDTH($bits(rxq_entry_t)),
      .DEPTH(RXQ_DEPTH)
  ) u_rxq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush),
      .push      (rx_alc_free_valid),
      .push_data (rxq_push),
      .push_ready(rxq_room),
      .pop       (rxq_pop),
      .pop_data  (rxq_head),
      .pop_valid (rxq_valid),
      .count     (rxq_cnt)
  );

  assign alc_chk_rxq_ovf = rx_alc_free_valid && !rxq_pop && !rxq_room;

  // PUSH SELECTION
  // The receive queue goes first because its source cannot wait. A push onto
  // a non-empty list writes the old tail's link, so it yields the link write
  // port to a held chain link, and it yields to a list pop.
  always_comb begin
    if (rxq_valid) begin
      cand_valid = 1'b1;
      cand_cls   = rxq_head.cls;
      cand_first = rxq_head.first;
      cand_last  = rxq_head.last;
      cand_nblk  = rxq_head.nblk;
      cand_rel   = rxq_head.rel;
    end else begin
      cand_valid = dlv_alc_free_valid;
      cand_cls   = dlv_alc_free_cls;
      cand_first = dlv_alc_free_first;
      cand_last  = dlv_alc_free_last;
      cand_nblk  = dlv_alc_free_nblk;
      cand_rel   = dlv_alc_free_nblk;
    end
  end

  assign cand_need_write = (cand_nblk != '0) && (list_cnt != '0);
  assign take = cand_valid && !flush && !list_pop && !(cand_need_write && link_hold_valid);
  assign take_push = take && (cand_nblk != '0);
  assign alc_dlv_free_ready = !rxq_valid && !flush && !list_pop &&
      !((list_cnt != '0) && link_hold_valid);

  // Released blocks reach the class counts a cycle late, which only hides
  // room for that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_all_rel_valid <= 1'b0;
    end else begin
      alc_all_rel_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      alc_all_rel_cls  <= cand_cls;
      alc_all_rel_blks <= cand_rel;
    end
  end
  assign alc_chk_push_blks = take_push ? BC_W'(cand_nblk) : '0;

  // LINK RAMS
  // A chain link waits one cycle in a register and then has the write port
  // before any push, so push arbitration does not depend on receive inputs.
  // Chain links of one fragment are four beats apart, and nothing reads a
  // link before the fragment's verdict.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_hold_valid <= 1'b0;
    end else begin
      link_hold_valid <= rx_alc_link_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_alc_link_valid) begin
      link_hold_from <= rx_alc_link_from;
      link_hold_to   <= rx_alc_link_to;
    end
  end

  always_comb begin
    link_wr_en   = 1'b0;
    link_wr_addr = link_hold_from;
    link_wr_data = link_hold_to;
    if (link_hold_valid) begin
      link_wr_en = 1'b1;
    end else if (take_push && cand_need_write) begin
      link_wr_en   = 1'b1;
      link_wr_addr = tail;
      link_wr_data = cand_first;
    end
  end

  // Two copies written together give the free-list head and delivery a read
  // port each.
  bnh_ram_1r1w #(
      .DEPTH(BLOCKS),
      .WIDTH(BI_W)
  ) u_link_head (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en  (head_rd_en),
      .rd_addr(head_rd_addr),
      .rd_data(head_rd_data)
  );

  bnh_ram_1r1w #(
      .DEPTH(BLOCKS),
      .WIDTH(BI_W)
  ) u_link_dlv (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en  (dlv_alc_lrd_en),
      .rd_addr(dlv_alc_lrd_addr),
      .rd_data(alc_dlv_lrd_data)
  );

  // READY BUFFER FILL
  // Fresh blocks first, then the list head. A push waits for a cycle without
  // a list pop so that head and tail never move together. The pop decision
  // uses registers only, because it steers the link RAM address.
  assign rdy_cnt_after_pop = rdy_cnt - 2'(rx_alc_pop);
  assign list_pop = !fresh_left && (rdy_cnt != 2'd2) &&
      ((list_cnt == BC_W'(1)) || ((list_cnt > BC_W'(1)) && head_next_valid));
  assign rdy_push = !flush && (rdy_cnt != 2'd2) && (fresh_left || list_pop);
  assign rdy_push_blk = fresh_left ? fresh[BI_W-1:0] : head;

  // The link of the block that becomes head is read in the cycle of the pop,
  // so the list gives a block every second cycle. It is read only with two
  // or more blocks left, so it is never the tail that a push is writing.
  assign head_rd_en = !flush && (list_pop ? (list_cnt > BC_W'(2)) :
      ((list_cnt > BC_W'(1)) && !head_next_valid && !head_rd_pend));
  assign head_rd_addr = list_pop ? head_next : head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_cnt <= '0;
    end else if (flush) begin
      rdy_cnt <= '0;
    end else begin
      rdy_cnt <= rdy_cnt_after_pop + 2'(rdy_push);
    end
  end

  always_ff @(posedge clk) begin
    if (rx_alc_pop) begin
      rdy_blk[0] <= rdy_blk[1];
    end
    if (rdy_push) begin
      rdy_blk[rdy_cnt_after_pop[0]] <= rdy_push_blk;
    end
  end

  assign alc_rx_valid = (rdy_cnt != '0);
  assign alc_rx_blk   = rdy_blk[0];

  // FREE LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh           <= '0;
      list_cnt        <= '0;
      head_next_valid <= 1'b0;
      head_rd_pend    <= 1'b0;
    end else if (flush) begin
      fresh           <= '0;
      list_cnt        <= '0;
      head_next_valid <= 1'b0;
      head_rd_pend    <= 1'b0;
    end else begin
      if (rdy_push && fresh_left) begin
        fresh <= fresh + BC_W'(1);
      end
      head_rd_pend <= head_rd_en;
      if (take_push) begin
        list_cnt <= list_cnt + BC_W'(cand_nblk);
        if (list_cnt == '0) begin
          head_next_valid <= 1'b0;
        end else if (list_cnt == BC_W'(1)) begin
          head_next_valid <= 1'b1;
        end
      end else if (list_pop) begin
        list_cnt        <= list_cnt - BC_W'(1);
        head_next_valid <= 1'b0;
      end
      if (head_rd_pend) begin
        head_next_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_push) begin
      tail <= cand_last;
      if (list_cnt == '0) begin
        head <= cand_first;
      end else if (list_cnt == BC_W'(1)) begin
        head_next <= cand_first;
      end
    end else if (list_pop && (list_cnt > BC_W'(1))) begin
      head <= head_next;
    end
    if (head_rd_pend) begin
      head_next <= head_rd_data;
    end
  end

  assign alc_chk_list_cnt = list_cnt;
  assign alc_chk_fresh    = fresh;
  assign alc_chk_buf_cnt  = rdy_cnt;

endmodule
