// Release walker: returns the chains of resolved or dropped seqs, one a cycle.
module bnh_txbuf_walk
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW  = 8192,
    localparam int unsigned SLOT_W  = $clog2(WINDOW),
    localparam int unsigned WORDS   = WINDOW / 64,
    localparam int unsigned WORD_AW = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Scan progress
    input logic             scan_start,
    input logic [SEQ_W-1:0] floor_seq,
    input logic             scan_busy,
    input logic [SEQ_W-1:0] scan_issue_seq,
    input logic [SEQ_W-1:0] limit_seq,
    input logic             linkdown,
    input logic             linkdown_busy,
    input logic [WORD_AW:0] linkdown_words,

    // Release words
    output logic               release_valid,
    output logic [WORD_AW-1:0] release_word,
    input  logic               release_grant,
    input  logic               release_ret,
    input  logic [       63:0] release_bits,
    input  logic [       63:0] release_dropped,

    // Seq table read
    output logic                    table_rd_valid,
    output logic       [SLOT_W-1:0] table_rd_slot,
    input  logic                    table_rd_grant,
    input  frag_desc_t              table_rd_desc,

    // Chains to the free list
    output logic                   free_valid,
    output logic [      BLK_W-1:0] free_first,
    output logic [      BLK_W-1:0] free_last,
    output logic [FRAG_BLKS_W-1:0] free_nblk,
    output logic [    CLASS_W-1:0] free_cls,
    output logic                   free_dropped,  // dropped at a link-down
    input  logic                   free_ready,

    output logic [SEQ_W-1:0] walk_pos,
    output logic             drain_done
);

  localparam logic [SEQ_W-1:0] BLOCK_STEP = SEQ_W'(64);
  localparam logic [SEQ_W-1:0] WINDOW_SEQ = SEQ_W'(WINDOW);
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam int unsigned FREE_W = 2 * BLK_W + FRAG_BLKS_W + CLASS_W + 1;

  logic                  drain_mode;
  logic [     SEQ_W-1:0] walk_seq;  // next block to read
  logic                  peek_pend;
  logic [     SEQ_W-1:0] peek_seq;
  logic                  holding;
  logic [          63:0] held_bits;
  logic [          63:0] held_dropped;
  logic                  pick_dropped;
  logic                  rd_dropped;
  logic [     SEQ_W-1:0] held_seq;
  logic                  rd_inflight;
  logic [FREE_CNT_W-1:0] free_count;
  logic                  block_ok;
  logic [     SEQ_W-1:0] walk_limit;
  logic                  pick;
  logic [           5:0] pick_bit;
  logic [          63:0] held_rest;
  logic                  drain_end;

  // BLOCK ADMISSION
  // Only blocks the scan has already issued; the state port orders the rest
  assign walk_limit = scan_busy ? scan_issue_seq : limit_seq;

  always_comb begin
    if (drain_mode) begin
      block_ok = (walk_seq != WINDOW_SEQ) &&
                 (!linkdown_busy || ((WORD_AW + 1)'(walk_seq[SEQ_W-1:6]) < linkdown_words));
    end else begin
      block_ok = seq_lt(walk_seq, walk_limit);
    end
  end

  assign release_valid = !holding && !peek_pend && block_ok && !linkdown;
  assign release_word  = walk_seq[SLOT_W-1:6];

  // PICK
  always_comb begin
    pick_bit = '0;
    for (int b = 63; b >= 0; b--) begin
      if (held_bits[b]) begin
        pick_bit = 6'(b);
      end
    end
  end

  assign held_rest = held_bits & (held_bits - 64'(1));
  assign pick_dropped = |(held_dropped & held_bits & ~held_rest);
  assign table_rd_valid = holding && ((free_count + FREE_CNT_W'(rd_inflight)) < FREE_CNT_W'(FREE_DEPTH));
  assign table_rd_slot = {held_seq[SLOT_W-1:6], pick_bit};
  assign pick = table_rd_valid && table_rd_grant;
  assign drain_end      = drain_mode && (walk_seq == WINDOW_SEQ) && !holding && !peek_pend &&
                          !rd_inflight && !linkdown_busy && !linkdown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_mode  <= 1'b0;
      walk_seq    <= '0;
      peek_pend   <= 1'b0;
      peek_seq    <= '0;
      holding     <= 1'b0;
      held_seq    <= '0;
      rd_inflight <= 1'b0;
      drain_done  <= 1'b0;
    end else begin
      rd_inflight <= pick;
      drain_done  <= drain_end;

      if (release_valid && release_grant) begin
        peek_pend <= 1'b1;
        peek_seq  <= walk_seq;
      end else if (release_ret) begin
        peek_pend <= 1'b0;
      end

      if (release_ret && (release_bits != '0)) begin
        holding  <= 1'b1;
        held_seq <= peek_seq;
      end else if (pick && (held_rest == '0)) begin
        holding <= 1'b0;
      end

      if (linkdown) begin
        drain_mode <= 1'b1;
        walk_seq   <= '0;
      end else if (drain_end) begin
        drain_mode <= 1'b0;
        walk_seq   <= '0;
      end else if (scan_start && !drain_mode) begin
        // Restart no later than the new scan's first block
        walk_seq <= seq_lt(
            walk_seq, floor_seq & ~(BLOCK_STEP - SEQ_W'(1))
        ) ? walk_seq : (floor_seq & ~(BLOCK_STEP - SEQ_W'(1)));
      end else if (release_valid && release_grant) begin
        walk_seq <= walk_seq + BLOCK_STEP;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_ret && (release_bits != '0)) begin
      held_bits    <= release_bits;
      held_dropped <= release_dropped;
    end else if (pick) begin
      held_bits <= held_rest;
    end
    if (pick) begin
      rd_dropped <= pick_dropped;
    end
  end

  // Lowest seq whose chain may still be unread
  always_comb begin
    walk_pos = walk_seq;
    if (peek_pend && seq_lt(peek_seq, walk_pos)) begin
      walk_pos = peek_seq;
    end
    if (holding && seq_lt(held_seq, walk_pos)) begin
      walk_pos = held_seq;
    end
  end

  // FREE REQUESTS
  logic [FREE_W-1:0] free_head;
  logic              free_any;

  logic              free_room;

  bnh_fifo #(
      .WIDTH(FREE_W),
      .DEPTH(FREE_DEPTH)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .clr(1'b0),
      .push(rd_inflight),
      .push_data({
        table_rd_desc.first_blk,
        table_rd_desc.last_blk,
        table_rd_desc.nblk,
        table_rd_desc.cls,
        rd_dropped
      }),
      .push_ready(free_room),
      .pop(free_any && free_ready),
      .pop_data(free_head),
      .pop_valid(free_any),
      .count(free_count)
  );

  assign free_valid = free_any;
  assign {free_first, free_last, free_nblk, free_cls, free_dropped} = free_head;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_walk;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_walk = ^{
    free_room,
    table_rd_desc.len_m1, table_rd_desc.ffo_valid, table_rd_desc.ffo, table_rd_desc.created_us
  };

endmodule
