// Bound assertions for the held slots of the reorder store: patch writes and chain frees.
module bnh_reorder_harq_book_chk
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter  int unsigned NUM_CLASSES = 4,
    parameter  int unsigned HOLD_W      = 64,
    localparam int unsigned BLOCKS      = BUF_BYTES / BLOCK_BYTES,
    localparam int unsigned BI_W        = $clog2(BLOCKS),
    localparam int unsigned SADDR_W     = BI_W + 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic                            hold_wr,
    input logic          [     HOLD_W-1:0] rx_hq_hold,
    input logic                            skip_direct,
    input logic                            rx_hq_skip_valid,
    input logic          [    CLASS_W-1:0] rx_hq_skip_cls,
    input logic          [      SEQ_W-1:0] rx_hq_skip_seq,
    input logic                            rxc_ror_late_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The seq field is the receive check's
    input harq_verdict_t                   rxc_ror_late,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            ror_rxc_late_ready,
    input logic                            hq_sl_wr_valid,
    input logic          [    CLASS_W-1:0] hq_sl_wr_cls,
    input logic          [      SEQ_W-1:0] hq_sl_wr_seq,
    input logic                            hq_alc_free_valid,
    input logic                            alc_hq_free_ready,
    input logic          [    CLASS_W-1:0] hq_alc_free_cls,
    input logic          [       BI_W-1:0] hq_alc_free_first,
    input logic          [       BI_W-1:0] hq_alc_free_last,
    input logic          [FRAG_BLKS_W-1:0] hq_alc_free_nblk,
    input logic                            hq_st_rd_valid,
    input logic                            st_hq_rd_ready,
    input logic          [    SADDR_W-1:0] hq_st_rd_addr,
    input logic                            hq_st_wr_valid,
    input logic                            st_hq_wr_ready,
    input logic          [    SADDR_W-1:0] hq_st_wr_addr
);

  localparam int unsigned WIN_W = $clog2(BLOCKS);
  localparam int unsigned ENTRIES = NUM_CLASSES * BLOCKS;
  localparam int unsigned EADDR_W = $clog2(ENTRIES);
  localparam int unsigned GEN_W = 8;  // holds of one slot told apart

  typedef struct packed {
    logic [CLASS_W-1:0]                 cls;
    logic [SEQ_W-1:0]                   class_seq;
    logic [BI_W-1:0]                    first;
    logic [BI_W-1:0]                    last;
    logic [FRAG_BLKS_W-1:0]             nblk;
    logic [FRAG_BLKS_W-1:0]             rsv;
    logic [LEN_W-1:0]                   len_m1;
    logic                               ffo_valid;
    logic [LEN_W-1:0]                   ffo;
    logic                               brk;
    logic [FRAG_BLKS_MAX-1:0][BI_W-1:0] blks;
  } hold_t;

  // A slot is named by the low bits of its class_seq
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EADDR_W-1:0] slot_of(logic [CLASS_W-1:0] cls, logic [SEQ_W-1:0] seq);
    return EADDR_W'({cls, seq[WIN_W-1:0]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic in_reset;

  assign in_reset = !rst_n;

  // SLOT AND BLOCK SHADOW
  // A slot is held from its hold until its late verdict is taken. Each block names the slot and
  // hold that own it, so a block of an ended hold no longer counts.
  /* verilator lint_off UNUSEDSIGNAL */
  // Length and frame fields of the hold are not checked here
  hold_t                   hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    held_q      [ENTRIES];
  logic                    skipped_q   [ENTRIES];
  logic  [      SEQ_W-1:0] seq_q       [ENTRIES];
  logic  [      GEN_W-1:0] gen_q       [ENTRIES];
  logic  [       BI_W-1:0] first_q     [ENTRIES];
  logic  [       BI_W-1:0] last_q      [ENTRIES];
  logic  [FRAG_BLKS_W-1:0] nblk_q      [ENTRIES];
  logic                    blk_valid_q [ BLOCKS];
  logic  [    EADDR_W-1:0] blk_slot_q  [ BLOCKS];
  logic  [      GEN_W-1:0] blk_gen_q   [ BLOCKS];
  logic                    late_take;
  logic                    late_frees;
  logic                    free_take;
  logic  [    EADDR_W-1:0] hold_slot;
  logic  [    EADDR_W-1:0] late_slot;
  logic  [    EADDR_W-1:0] skip_slot;
  logic                    skip_marks;
  logic                    owe_q;
  logic  [    CLASS_W-1:0] owe_cls_q;
  logic  [       BI_W-1:0] owe_first_q;
  logic  [       BI_W-1:0] owe_last_q;
  logic  [FRAG_BLKS_W-1:0] owe_nblk_q;

  assign hold = hold_t'(rx_hq_hold);
  assign hold_slot = slot_of(hold.cls, hold.class_seq);
  assign late_take = rxc_ror_late_valid && ror_rxc_late_ready;
  assign late_slot = slot_of(rxc_ror_late.cls, rxc_ror_late.class_seq);
  assign late_frees = late_take && (skipped_q[late_slot] || !rxc_ror_late.deliver);
  assign free_take = hq_alc_free_valid && alc_hq_free_ready;
  assign skip_slot = slot_of(rx_hq_skip_cls, rx_hq_skip_seq);
  // A SKIP in the cycle of the hold it names finds the record only through the lookup
  assign skip_marks = rx_hq_skip_valid && !skip_direct && !flush &&
      ((held_q[skip_slot] && (seq_q[skip_slot] == rx_hq_skip_seq)) ||
       (hold_wr && (hold_slot == skip_slot) && (hold.class_seq == rx_hq_skip_seq)));

  // The beat within the block does not matter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic block_held(logic [SADDR_W-1:0] addr);
    logic [BI_W-1:0] block;
    block = addr[SADDR_W-1:2];
    return blk_valid_q[block] && held_q[blk_slot_q[block]] &&
        (gen_q[blk_slot_q[block]] == blk_gen_q[block]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '{default: 1'b0};
      skipped_q   <= '{default: 1'b0};
      gen_q       <= '{default: '0};
      blk_valid_q <= '{default: 1'b0};
      owe_q       <= 1'b0;
    end else if (flush) begin
      held_q      <= '{default: 1'b0};
      skipped_q   <= '{default: 1'b0};
      blk_valid_q <= '{default: 1'b0};
      owe_q       <= 1'b0;
    end else begin
      if (skip_marks) begin
        skipped_q[skip_slot] <= 1'b1;
      end
      if (late_take) begin
        held_q[late_slot] <= 1'b0;
      end
      if (hold_wr) begin
        held_q[hold_slot]    <= 1'b1;
        skipped_q[hold_slot] <= skip_marks && (skip_slot == hold_slot);
        gen_q[hold_slot]     <= gen_q[hold_slot] + GEN_W'(1);
        for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
          if (FRAG_BLKS_W'(i) < hold.nblk) begin
            blk_valid_q[hold.blks[i]] <= 1'b1;
            blk_slot_q[hold.blks[i]]  <= hold_slot;
            blk_gen_q[hold.blks[i]]   <= gen_q[hold_slot] + GEN_W'(1);
          end
        end
      end
      if (late_frees) begin
        owe_q <= 1'b1;
      end else if (free_take) begin
        owe_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_wr) begin
      seq_q[hold_slot]   <= hold.class_seq;
      first_q[hold_slot] <= hold.first;
      last_q[hold_slot]  <= hold.last;
      nblk_q[hold_slot]  <= hold.nblk;
    end
    if (late_frees) begin
      owe_cls_q   <= rxc_ror_late.cls;
      owe_first_q <= first_q[late_slot];
      owe_last_q  <= last_q[late_slot];
      owe_nblk_q  <= nblk_q[late_slot];
    end
  end

  // ASSERTIONS
  // Patch reads and writes land only in blocks of a held slot
  a_patch_read_held :
  assert property (@(posedge clk) disable iff (in_reset)
      hq_st_rd_valid && st_hq_rd_ready |-> block_held(
      hq_st_rd_addr
  ));

  a_patch_write_held :
  assert property (@(posedge clk) disable iff (in_reset)
      hq_st_wr_valid && st_hq_wr_ready |-> block_held(
      hq_st_wr_addr
  ));

  // A held slot is written only after its late verdict
  a_held_slot_unwritten :
  assert property (@(posedge clk) disable iff (in_reset) hq_sl_wr_valid |-> !(held_q[slot_of(
      hq_sl_wr_cls, hq_sl_wr_seq
  )] && (seq_q[slot_of(
      hq_sl_wr_cls, hq_sl_wr_seq
  )] == hq_sl_wr_seq)));

  // A chain is freed only as a late verdict owes it, whole, and one at a time
  a_free_owed :
  assert property (@(posedge clk) disable iff (in_reset) free_take |-> owe_q);

  a_free_chain :
  assert property (@(posedge clk) disable iff (in_reset)
      free_take && owe_q |-> (hq_alc_free_cls == owe_cls_q) && (hq_alc_free_first == owe_first_q) &&
          (hq_alc_free_last == owe_last_q) && (hq_alc_free_nblk == owe_nblk_q));

  a_free_single :
  assert property (@(posedge clk) disable iff (in_reset) late_frees |-> !owe_q || free_take);

  a_no_free_at_flush :
  assert property (@(posedge clk) disable iff (in_reset) flush |-> !hq_alc_free_valid);

  // COVER
  c_patch_write :
  cover property (@(posedge clk) disable iff (in_reset) hq_st_wr_valid && st_hq_wr_ready);

  c_skipped_free :
  cover property (@(posedge clk) disable iff (in_reset) late_frees && skipped_q[late_slot]);

endmodule

`ifndef SYNTHESIS
bind bnh_reorder_harq bnh_reorder_harq_book_chk #(
    .BUF_BYTES  (BUF_BYTES),
    .NUM_CLASSES(NUM_CLASSES),
    .HOLD_W     (HOLD_W)
) u_book_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .hold_wr           (hold_wr),
    .rx_hq_hold        (rx_hq_hold),
    .skip_direct       (skip_direct),
    .rx_hq_skip_valid  (rx_hq_skip_valid),
    .rx_hq_skip_cls    (rx_hq_skip_cls),
    .rx_hq_skip_seq    (rx_hq_skip_seq),
    .rxc_ror_late_valid(rxc_ror_late_valid),
    .rxc_ror_late      (rxc_ror_late),
    .ror_rxc_late_ready(ror_rxc_late_ready),
    .hq_sl_wr_valid    (hq_sl_wr_valid),
    .hq_sl_wr_cls      (hq_sl_wr_cls),
    .hq_sl_wr_seq      (hq_sl_wr_seq),
    .hq_alc_free_valid (hq_alc_free_valid),
    .alc_hq_free_ready (alc_hq_free_ready),
    .hq_alc_free_cls   (hq_alc_free_cls),
    .hq_alc_free_first (hq_alc_free_first),
    .hq_alc_free_last  (hq_alc_free_last),
    .hq_alc_free_nblk  (hq_alc_free_nblk),
    .hq_st_rd_valid    (hq_st_rd_valid),
    .st_hq_rd_ready    (st_hq_rd_ready),
    .hq_st_rd_addr     (hq_st_rd_addr),
    .hq_st_wr_valid    (hq_st_wr_valid),
    .st_hq_wr_ready    (st_hq_wr_ready),
    .hq_st_wr_addr     (hq_st_wr_addr)
);
`endif
