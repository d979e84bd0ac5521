// Held slots of the reorder store under a receive side, held queue, allocator and store at random.
module bnh_reorder_harq_fv
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 2048,
    parameter int unsigned NUM_CLASSES = 1,
    localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES,
    localparam int unsigned BI_W = $clog2(BLOCKS),
    localparam int unsigned SADDR_W = BI_W + 2,
    localparam int unsigned WIN_W = $clog2(BLOCKS),
    localparam int unsigned TAG_W = WIN_W + 1,  // class_seq values: two per slot
    localparam int unsigned PBEAT_W = LEN_W - BEAT_W_LOG
) (
    input logic clk,
    input logic rst_n,

    // Environment choices
    input logic                               any_flush,
    input logic                               any_hold_valid,
    input logic [        TAG_W-1:0]           any_hold_seq,
    input logic [        LEN_W-1:0]           any_hold_len_m1,
    input logic [FRAG_BLKS_MAX-1:0][BI_W-1:0] any_hold_blks,
    input logic                               any_skip_valid,
    input logic [        TAG_W-1:0]           any_skip_seq,
    input logic                               any_late_valid,
    input logic [        TAG_W-1:0]           any_late_seq,
    input logic                               any_late_deliver,
    input logic                               any_patch_valid,
    input logic [        TAG_W-1:0]           any_patch_seq,
    input logic [      PBEAT_W-1:0]           any_patch_beat,
    input logic                               any_free_ready,
    input logic                               any_rd_ready,
    input logic                               any_wr_ready
);

  localparam int unsigned SLOTS = 1 << WIN_W;
  localparam int unsigned HELD = 2 * BUF_BYTES / HARQ_KEEP_BYTES;

  typedef struct packed {
    logic             skip;
    logic [BI_W-1:0]  first;
    logic [BI_W-1:0]  last;
    logic [LEN_W-1:0] len_m1;
    logic             ffo_valid;
    logic [LEN_W-1:0] ffo;
    logic             brk;
  } slot_t;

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

  localparam int unsigned SLOT_W = $bits(slot_t);
  localparam int unsigned HOLD_W = $bits(hold_t);

  // HOLD BUILT FROM THE CHOICES
  // A fragment of class 0 over nblk blocks, first and last at the ends of its list
  hold_t                   hold;
  logic  [FRAG_BLKS_W-1:0] hold_nblk;
  logic  [     BLOCKS-1:0] hold_mask;  // blocks of the hold

  assign hold_nblk = FRAG_BLKS_W'(any_hold_len_m1[LEN_W-1:$clog2(BLOCK_BYTES)]) + FRAG_BLKS_W'(1);

  always_comb begin
    hold           = '0;
    hold.class_seq = SEQ_W'(any_hold_seq);
    hold.first     = any_hold_blks[0];
    hold.last      = any_hold_blks[hold_nblk-FRAG_BLKS_W'(1)];
    hold.nblk      = hold_nblk;
    hold.rsv       = hold_nblk;
    hold.len_m1    = any_hold_len_m1;
    hold.blks      = any_hold_blks;
    hold_mask      = '0;
    for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
      if (FRAG_BLKS_W'(i) < hold_nblk) begin
        hold_mask[any_hold_blks[i]] = 1'b1;
      end
    end
  end

  // DESIGN UNDER PROOF
  logic                                        hold_ok;
  logic                                        late_ready;
  logic                                        patch_ready;
  logic                                        sl_wr_valid;
  logic          [      CLASS_W-1:0]           sl_wr_cls;
  logic          [        SEQ_W-1:0]           sl_wr_seq;
  logic          [       SLOT_W-1:0]           sl_wr_slot;
  logic                                        free_valid;
  logic          [      CLASS_W-1:0]           free_cls;
  logic          [         BI_W-1:0]           free_first;
  logic          [         BI_W-1:0]           free_last;
  logic          [  FRAG_BLKS_W-1:0]           free_nblk;
  logic          [  FRAG_BLKS_W-1:0]           free_rel;
  logic                                        all_held_valid;
  logic          [      CLASS_W-1:0]           all_cls;
  logic                                        rd_valid;
  logic          [      SADDR_W-1:0]           rd_addr;
  logic                                        wr_valid;
  logic          [      SADDR_W-1:0]           wr_addr;
  logic          [       BEAT_W-1:0]           wr_data;
  logic                                        chk_init;
  logic                                        chk_pool_empty;
  logic                                        chk_end_valid;
  logic                                        chk_end_free;
  logic          [      CLASS_W-1:0]           chk_end_cls;
  logic          [        SEQ_W-1:0]           chk_end_seq;
  logic          [  FRAG_BLKS_W-1:0]           chk_end_nblk;
  logic          [FRAG_BLKS_MAX-1:0][BI_W-1:0] chk_end_blks;
  logic                                        chk_late_miss;
  logic                                        chk_patch_drop;
  logic          [              4:0]           chk_patch_cnt;
  harq_verdict_t                               late;
  patch_addr_t                                 patch_addr;

  always_comb begin
    late                 = '0;
    late.class_seq       = SEQ_W'(any_late_seq);
    late.deliver         = any_late_deliver;
    patch_addr           = '0;
    patch_addr.class_seq = SEQ_W'(any_patch_seq);
    patch_addr.beat      = any_patch_beat;
  end

  bnh_reorder_harq #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES),
      .SLOT_W     (SLOT_W),
      .HOLD_W     (HOLD_W)
  ) u_harq (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (any_flush),
      .rx_hq_hold_valid   (any_hold_valid),
      .rx_hq_hold         (HOLD_W'(hold)),
      .hq_rx_hold_ok      (hold_ok),
      .rx_hq_skip_valid   (any_skip_valid),
      .rx_hq_skip_cls     ('0),
      .rx_hq_skip_seq     (SEQ_W'(any_skip_seq)),
      .rx_hq_skip_slot    (SLOT_W'(slot_t'{skip: 1'b1, default: '0})),
      .rxc_ror_late_valid (any_late_valid),
      .rxc_ror_late       (late),
      .ror_rxc_late_ready (late_ready),
      .hqr_ror_patch_valid(any_patch_valid),
      .hqr_ror_patch_addr (patch_addr),
      .hqr_ror_patch_mask ('1),
      .hqr_ror_patch_xor  ('0),
      .ror_hqr_patch_ready(patch_ready),
      .hq_sl_wr_valid     (sl_wr_valid),
      .hq_sl_wr_cls       (sl_wr_cls),
      .hq_sl_wr_seq       (sl_wr_seq),
      .hq_sl_wr_slot      (sl_wr_slot),
      .hq_alc_free_valid  (free_valid),
      .alc_hq_free_ready  (any_free_ready),
      .hq_alc_free_cls    (free_cls),
      .hq_alc_free_first  (free_first),
      .hq_alc_free_last   (free_last),
      .hq_alc_free_nblk   (free_nblk),
      .hq_alc_free_rel    (free_rel),
      .hq_all_held_valid  (all_held_valid),
      .hq_all_cls         (all_cls),
      .hq_st_rd_valid     (rd_valid),
      .st_hq_rd_ready     (any_rd_ready),
      .hq_st_rd_addr      (rd_addr),
      .st_hq_rd_data      ('0),
      .hq_st_wr_valid     (wr_valid),
      .st_hq_wr_ready     (any_wr_ready),
      .hq_st_wr_addr      (wr_addr),
      .hq_st_wr_data      (wr_data),
      .hq_chk_init        (chk_init),
      .hq_chk_pool_empty  (chk_pool_empty),
      .hq_chk_end_valid   (chk_end_valid),
      .hq_chk_end_free    (chk_end_free),
      .hq_chk_end_cls     (chk_end_cls),
      .hq_chk_end_seq     (chk_end_seq),
      .hq_chk_end_nblk    (chk_end_nblk),
      .hq_chk_end_blks    (chk_end_blks),
      .hq_chk_late_miss   (chk_late_miss),
      .hq_chk_patch_drop  (chk_patch_drop),
      .hq_chk_patch_cnt   (chk_patch_cnt)
  );

  // SHADOW SLOTS
  // A slot is held from its hold until its late verdict is taken. A verdict that releases the
  // fragment, or finds it skipped, owes one free of the slot's chain.
  logic [SLOTS-1:0] held_q;
  logic [SLOTS-1:0][TAG_W-1:0] seq_q;
  logic [SLOTS-1:0] skipped_q;
  logic [SLOTS-1:0][BLOCKS-1:0] mask_q;
  logic [SLOTS-1:0][BI_W-1:0] first_q;
  logic [SLOTS-1:0][BI_W-1:0] last_q;
  logic [SLOTS-1:0][FRAG_BLKS_W-1:0] nblk_q;
  logic [BLOCKS-1:0] held_blocks;  // blocks of held slots
  logic [BLOCKS-1:0] owned_q;  // blocks of held slots and of frees not yet taken
  logic owe_q;
  logic [BLOCKS-1:0] owe_mask_q;
  logic [BI_W-1:0] owe_first_q;
  logic [BI_W-1:0] owe_last_q;
  logic [FRAG_BLKS_W-1:0] owe_nblk_q;
  logic owe_skipped_q;
  logic hold_go;
  logic late_go;
  logic free_go;
  logic late_frees;
  logic [WIN_W-1:0] hold_slot;
  logic [WIN_W-1:0] late_slot;
  logic [WIN_W-1:0] skip_slot;
  logic [WIN_W-1:0] wr_slot;

  assign hold_go = any_hold_valid && !any_flush;
  assign late_go = any_late_valid && late_ready;
  assign free_go = free_valid && any_free_ready;
  assign hold_slot = any_hold_seq[WIN_W-1:0];
  assign late_slot = any_late_seq[WIN_W-1:0];
  assign skip_slot = any_skip_seq[WIN_W-1:0];
  assign wr_slot = sl_wr_seq[WIN_W-1:0];
  assign late_frees = late_go && (skipped_q[late_slot] || !any_late_deliver);

  always_comb begin
    held_blocks = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (held_q[s]) begin
        held_blocks = held_blocks | mask_q[s];
      end
    end
  end

  // Blocks leave the owned set at a verdict that keeps them for delivery, or at the free
  logic [BLOCKS-1:0] owned_next;

  always_comb begin
    owned_next = owned_q;
    if (free_go) begin
      owned_next = owned_next & ~owe_mask_q;
    end
    if (late_go && !late_frees) begin
      owned_next = owned_next & ~mask_q[late_slot];
    end
    if (hold_go) begin
      owned_next = owned_next | hold_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      skipped_q <= '0;
      owned_q   <= '0;
      owe_q     <= 1'b0;
    end else if (any_flush) begin
      held_q    <= '0;
      skipped_q <= '0;
      owned_q   <= '0;
      owe_q     <= 1'b0;
    end else begin
      owned_q <= owned_next;
      if (any_skip_valid && held_q[skip_slot] && (seq_q[skip_slot] == any_skip_seq)) begin
        skipped_q[skip_slot] <= 1'b1;
      end
      if (late_go) begin
        held_q[late_slot] <= 1'b0;
      end
      if (hold_go) begin
        held_q[hold_slot]    <= 1'b1;
        skipped_q[hold_slot] <= 1'b0;
      end
      if (late_frees) begin
        owe_q <= 1'b1;
      end else if (free_go) begin
        owe_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_frees) begin
      owe_mask_q <= mask_q[late_slot];
      owe_first_q <= first_q[late_slot];
      owe_last_q <= last_q[late_slot];
      owe_nblk_q <= nblk_q[late_slot];
      owe_skipped_q <= skipped_q[late_slot] ||
          (any_skip_valid && (skip_slot == late_slot) && (seq_q[late_slot] == any_skip_seq));
    end
  end

  always_ff @(posedge clk) begin
    if (hold_go) begin
      seq_q[hold_slot]   <= any_hold_seq;
      mask_q[hold_slot]  <= hold_mask;
      first_q[hold_slot] <= hold.first;
      last_q[hold_slot]  <= hold.last;
      nblk_q[hold_slot]  <= hold_nblk;
    end
  end

  // ASSUMPTIONS
  // Only the proof's first cycle has a known value
  logic                  init_q = 1'b0;
  logic                  flush_q;
  logic [1:0]            skip_past_q;  // SKIPs and late verdicts of the last two cycles
  logic [1:0][WIN_W-1:0] skip_past_slot_q;
  logic [1:0]            late_past_q;
  logic [1:0][WIN_W-1:0] late_past_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q     <= 1'b0;
      skip_past_q <= '0;
      late_past_q <= '0;
    end else begin
      flush_q     <= any_flush;
      skip_past_q <= {skip_past_q[0], any_skip_valid};
      late_past_q <= {late_past_q[0], late_go};
    end
  end

  always_ff @(posedge clk) begin
    skip_past_slot_q <= {skip_past_slot_q[0], skip_slot};
    late_past_slot_q <= {late_past_slot_q[0], late_slot};
  end

  always_ff @(posedge clk) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  always_comb begin
    if (init_q && rst_n) begin
      // The receive check holds only with hold_ok, never next to a flush (the link comes up again
      // through a SETUP exchange), while the held queue has a free record (at most one late verdict is
      // in flight beside its records), a fragment of a slot that
      // is not held, over blocks of its own that no held slot or free in flight owns. A slot that a
      // SKIP or a late verdict resolved is held again only after delivery has passed it or a copy was
      // sent again, so not within two cycles, and a hold and a SKIP of one slot never meet.
      if (any_hold_valid) begin
        assume (hold_ok);
        assume (hold_nblk <= FRAG_BLKS_W'(BLOCKS));
        assume (!any_flush && !flush_q);
        assume ($countones(held_q) < HELD + 1);
        assume (!(any_skip_valid && (skip_slot == hold_slot)));
        for (int i = 0; i < 2; i++) begin
          assume (!(skip_past_q[i] && (skip_past_slot_q[i] == hold_slot)));
          assume (!(late_past_q[i] && (late_past_slot_q[i] == hold_slot)));
        end
        assume (!held_q[hold_slot]);
        assume ((hold_mask & owned_q) == '0);
        for (int i = 0; i < FRAG_BLKS_MAX; i++) begin
          for (int j = 0; j < i; j++) begin
            if (FRAG_BLKS_W'(i) < hold_nblk) begin
              assume (any_hold_blks[i] != any_hold_blks[j]);
            end
          end
        end
      end
      // The receive check sends one late verdict for each held slot
      if (any_late_valid) begin
        assume (held_q[late_slot] && (seq_q[late_slot] == any_late_seq));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (init_q && rst_n) begin
      // Patch reads and writes land only in blocks of held slots
      if (rd_valid && any_rd_ready) begin
        assert (held_blocks[rd_addr[SADDR_W-1:2]]);
      end
      if (wr_valid && any_wr_ready) begin
        assert (held_blocks[wr_addr[SADDR_W-1:2]]);
      end
      // A held slot is not written before its late verdict
      if (sl_wr_valid) begin
        assert (sl_wr_cls == '0);
        assert (!(held_q[wr_slot] && (TAG_W'(sl_wr_seq) == seq_q[wr_slot]) &&
                  (sl_wr_seq[SEQ_W-1:TAG_W] == '0)));
      end
      // A chain is freed only as owed by a late verdict, and whole
      if (free_go) begin
        assert (owe_q);
        assert (free_cls == '0);
        assert (free_first == owe_first_q);
        assert (free_last == owe_last_q);
        assert (free_nblk == owe_nblk_q);
        assert (free_rel == owe_nblk_q);
      end
      // One free owed at a time
      if (late_frees) begin
        assert (!owe_q || free_go);
      end
      // No free is offered in a flush cycle
      assert (!(free_valid && any_flush));
    end
  end

`ifdef COVER
  always_comb begin
    if (init_q && rst_n) begin
      cover (wr_valid && any_wr_ready);
      cover (free_go && (free_nblk > FRAG_BLKS_W'(1)));
      cover (free_go && owe_skipped_q);
      cover (all_held_valid && sl_wr_valid);
      cover (late_go && (held_q != (SLOTS'(1) << late_slot)));
      cover (any_flush && (held_q != '0) && (chk_patch_cnt != '0));
    end
  end
`endif

endmodule
