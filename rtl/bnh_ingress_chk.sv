// Bound assertions for bnh_ingress: handshakes, block ownership and queue bounds.
module bnh_ingress_chk
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLASSES-1:0]                 s_axis_tvalid,
    input logic [NUM_CLASSES-1:0]                 s_axis_tready,
    input logic [NUM_CLASSES-1:0][    BEAT_W-1:0] s_axis_tdata,
    input logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input logic [NUM_CLASSES-1:0]                 s_axis_tlast,
    input logic [NUM_CLASSES-1:0]                 s_axis_tuser,

    input logic                         buf_ing_free_valid,
    input logic       [      BLK_W-1:0] buf_ing_free_blk,
    input logic                         ing_buf_free_pop,
    input logic                         ing_buf_wr_valid,
    input logic       [BEAT_ADDR_W-1:0] ing_buf_wr_addr,
    input logic       [     BEAT_W-1:0] ing_buf_wr_data,
    input logic                         buf_ing_wr_ready,
    input logic                         ing_buf_link_valid,
    input logic       [      BLK_W-1:0] ing_buf_link_from,
    input logic       [      BLK_W-1:0] ing_buf_link_to,
    input logic                         buf_ing_link_ready,
    input logic                         ing_buf_desc_valid,
    input frag_desc_t                   ing_buf_desc,
    input logic                         buf_ing_desc_ready,
    input logic                         ing_buf_drop_valid,
    input logic       [      BLK_W-1:0] ing_buf_drop_handle,
    input logic                         buf_ing_drop_ready,
    input logic                         buf_ing_freed_valid,
    input logic       [    CLASS_W-1:0] buf_ing_freed_cls,
    input logic       [FRAG_BLKS_W-1:0] buf_ing_freed_nblk,

    input logic       [NUM_CLASSES_MAX-1:0]       ing_bst_head_valid,
    input logic                                   ing_bst_new_valid,
    input new_frag_t                              ing_bst_new,
    input logic       [NUM_CLASSES_MAX-1:0]       sched_head_valid,
    input frag_desc_t [NUM_CLASSES_MAX-1:0]       sched_head,
    input logic       [NUM_CLASSES_MAX-1:0]       sched_head_expired,
    input logic       [NUM_CLASSES_MAX-1:0]       sched_head_busy,
    input logic       [NUM_CLASSES_MAX-1:0]       bst_ing_class_ok,
    input logic                                   bst_ing_new_take,
    input logic                                   bst_ing_linkup,
    // Class 0 has strict priority and no quantum
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [NUM_CLASSES_MAX-1:0][15:0] cfg_drr_quantum,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_CLASSES_MAX-1:0] blk_gnt,
    input logic                       app_valid,
    input logic [        CLASS_W-1:0] app_cls,
    input logic                       take_pop,
    input logic [        CLASS_W-1:0] take_cls,
    input logic                       drop_event,
    input logic [        CLASS_W-1:0] drop_cls
);

  localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned ADDR_W = $clog2(BLOCKS);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions are off in reset; a separate net keeps rst_n a pure asynchronous reset
  logic chk_off;

  assign chk_off = !rst_n;

  default disable iff (chk_off);

  // NEW-FRAGMENT SCHEDULER
  // Class 0 is never passed over, and only an allowed head is offered
  logic [NUM_CLASSES_MAX-1:0] sched_allowed;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      sched_allowed[c] = sched_head_valid[c] && bst_ing_class_ok[c] && !sched_head_expired[c] &&
                         !sched_head_busy[c];
    end
  end

  // Offer inputs one cycle back
  logic       [NUM_CLASSES_MAX-1:0] sched_allowed_q;
  frag_desc_t [NUM_CLASSES_MAX-1:0] sched_head_q;

  always_ff @(posedge clk) begin
    sched_allowed_q <= sched_allowed;
    sched_head_q    <= sched_head;
  end

  ap_class0_first :
  assert property (!ing_bst_new_valid && sched_allowed[0] |=>
      ing_bst_new_valid && (ing_bst_new.cls == '0) &&
      (ing_bst_new.handle == sched_head_q[0].first_blk));

  ap_offer_allowed :
  assert property ($rose(
      ing_bst_new_valid
  ) |-> sched_allowed_q[ing_bst_new.cls] && ((ing_bst_new.cls == '0) || !sched_allowed_q[0]) &&
      (ing_bst_new.len_m1 == sched_head_q[ing_bst_new.cls].len_m1));

  // Pick rate
  // An idle scheduler with an allowed head offers one within four cycles. The
  // bound holds for heads of one block, so a longer head valid in any class
  // ends the count. A request withdrawn by the planner starts it again.
  localparam int unsigned PICK_CYCLES_MAX = 4;

  logic       sched_request;
  logic       sched_short_heads;
  logic [2:0] request_cycles_q;  // idle cycles with an allowed head, saturating

  always_comb begin
    sched_short_heads = 1'b1;
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      if (sched_head_valid[c] && (32'(sched_head[c].len_m1) >= BLOCK_BYTES)) begin
        sched_short_heads = 1'b0;
      end
    end
  end

  assign sched_request = !ing_bst_new_valid && (sched_allowed != '0) && sched_short_heads;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_cycles_q <= '0;
    end else if (!sched_request) begin
      request_cycles_q <= '0;
    end else if (request_cycles_q != '1) begin
      request_cycles_q <= request_cycles_q + 3'd1;
    end
  end

  ap_pick_rate :
  assert property (sched_request |-> (32'(request_cycles_q) < PICK_CYCLES_MAX));

  // A quantum of at least one block lets every visit serve a 256-byte head
  for (genvar c = 1; c < NUM_CLASSES; c++) begin : g_quantum
    ap_quantum_min :
    assert property (cfg_drr_quantum[c] >= 16'(BLOCK_BYTES));
  end

  // RESET
  // Checked from the second clock edge in reset. A two-state simulation whose
  // synchronized reset starts low has no reset edge, so the flops clear only
  // at the first clock edge. The flag needs its start value, because $past at
  // that edge returns the random start state.
  /* verilator lint_off PROCASSINIT */
  bit reset_clocked = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (chk_off) begin
      reset_clocked <= 1'b1;
    end
  end

  ap_tready_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_off && reset_clocked |->
      (s_axis_tready == '0));

  // CLIENT HANDSHAKES
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_axis
    ap_axis_hold :
    assert property (s_axis_tvalid[c] && !s_axis_tready[c] |=> s_axis_tvalid[c] && $stable(
        s_axis_tdata[c]
    ) && $stable(
        s_axis_tkeep[c]
    ) && $stable(
        s_axis_tlast[c]
    ) && $stable(
        s_axis_tuser[c]
    ));
    ap_axis_keep :
    assert property (s_axis_tvalid[c] && !s_axis_tlast[c] |-> (s_axis_tkeep[c] == '1));
  end

  // STORE HANDSHAKES
  ap_wr_hold :
  assert property (ing_buf_wr_valid && !buf_ing_wr_ready |=> ing_buf_wr_valid && $stable(
      ing_buf_wr_addr
  ) && $stable(
      ing_buf_wr_data
  ));
  ap_link_hold :
  assert property (ing_buf_link_valid && !buf_ing_link_ready |=> ing_buf_link_valid && $stable(
      ing_buf_link_from
  ) && $stable(
      ing_buf_link_to
  ));
  ap_desc_hold :
  assert property (ing_buf_desc_valid && !buf_ing_desc_ready |=> ing_buf_desc_valid && $stable(
      ing_buf_desc
  ));
  ap_drop_hold :
  assert property (ing_buf_drop_valid && !buf_ing_drop_ready |=> ing_buf_drop_valid && $stable(
      ing_buf_drop_handle
  ));
  ap_free_pop :
  assert property (ing_buf_free_pop |-> buf_ing_free_valid);

  // PLANNER HANDSHAKE
  // An offer is held until it is taken, except at a link-up, which withdraws it
  // because the peer's capacities are reloaded there
  ap_new_hold :
  assert property (ing_bst_new_valid && !bst_ing_new_take && !bst_ing_linkup |=>
      ing_bst_new_valid && $stable(
      ing_bst_new
  ));
  ap_new_withdrawn :
  assert property (ing_bst_new_valid && bst_ing_linkup |=> !ing_bst_new_valid);
  ap_take_not_linkup :
  assert property (bst_ing_linkup |-> !bst_ing_new_take);
  ap_new_nblk :
  assert property (ing_bst_new_valid |-> (ing_bst_new.nblk == len_blocks(ing_bst_new.len_m1)));
  ap_take_head :
  assert property (take_pop |-> ing_bst_head_valid[take_cls]);
  ap_drop_head :
  assert property (drop_event |-> ing_bst_head_valid[drop_cls]);
  // An expired fragment reaches the store before the next fragment of its class is offered
  logic [CLASS_W-1:0] drop_cls_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_cls_q <= '0;
    else if (drop_event) drop_cls_q <= drop_cls;
  end

  ap_drop_before_next :
  assert property (ing_bst_new_valid && ing_buf_drop_valid |-> (ing_bst_new.cls != drop_cls_q));
  ap_drop_not_picked :
  assert property (drop_event && ing_bst_new_valid |-> (drop_cls != ing_bst_new.cls));

  // BLOCK OWNERSHIP
  // A block is owned from its pop off the free list until its fragment's descriptor is accepted
  logic [         BLOCKS-1:0]                      owned_q;
  logic [         BLOCKS-1:0]                      described_q;
  logic [         BLOCKS-1:0][          BLK_W-1:0] next_q;
  logic [         BLOCKS-1:0][BEATS_PER_BLOCK-1:0] written_q;
  logic [NUM_CLASSES_MAX-1:0][               31:0] queued_q;
  logic [NUM_CLASSES_MAX-1:0][               31:0] held_q;
  logic [         ADDR_W-1:0]                      wr_blk;
  logic [                1:0]                      wr_beat;
  logic                                            wr_hs;
  logic                                            desc_hs;
  logic                                            desc_chain_ok;
  logic                                            desc_owned;

  assign wr_hs   = ing_buf_wr_valid && buf_ing_wr_ready;
  assign desc_hs = ing_buf_desc_valid && buf_ing_desc_ready;
  assign wr_blk  = ing_buf_wr_addr[ADDR_W+1:2];
  assign wr_beat = ing_buf_wr_addr[1:0];

  // Chain of the offered descriptor: owned blocks, linked, ending at last_blk, every beat written
  always_comb begin
    logic [ADDR_W-1:0] b;
    int unsigned beats;
    b             = ing_buf_desc.first_blk[ADDR_W-1:0];
    beats         = (32'(ing_buf_desc.len_m1) >> 6) + 1;
    desc_chain_ok = 1'b1;
    desc_owned    = 1'b1;
    for (int unsigned i = 0; i < FRAG_BLKS_MAX; i++) begin
      if (i < 32'(ing_buf_desc.nblk)) begin
        if (!owned_q[b]) desc_owned = 1'b0;
        for (int unsigned k = 0; k < BEATS_PER_BLOCK; k++) begin
          if ((4 * i + k < beats) && !written_q[b][k]) desc_chain_ok = 1'b0;
        end
        if (i + 1 == 32'(ing_buf_desc.nblk)) begin
          if (b != ing_buf_desc.last_blk[ADDR_W-1:0]) desc_chain_ok = 1'b0;
        end else begin
          b = next_q[b][ADDR_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q     <= '0;
      described_q <= '0;
      queued_q    <= '0;
      held_q      <= '0;
    end else begin
      if (ing_buf_free_pop) owned_q[buf_ing_free_blk[ADDR_W-1:0]] <= 1'b1;
      if (desc_hs) begin : release_chain
        logic [ADDR_W-1:0] b;
        b = ing_buf_desc.first_blk[ADDR_W-1:0];
        for (int unsigned i = 0; i < FRAG_BLKS_MAX; i++) begin
          if (i < 32'(ing_buf_desc.nblk)) begin
            owned_q[b] <= 1'b0;
            b = next_q[b][ADDR_W-1:0];
          end
        end
        described_q[ing_buf_desc.first_blk[ADDR_W-1:0]] <= 1'b1;
      end
      if (ing_bst_new_valid && bst_ing_new_take) begin
        described_q[ing_bst_new.handle[ADDR_W-1:0]] <= 1'b0;
      end
      if (ing_buf_drop_valid && buf_ing_drop_ready) begin
        described_q[ing_buf_drop_handle[ADDR_W-1:0]] <= 1'b0;
      end
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        queued_q[c] <= queued_q[c] + 32'(app_valid && (app_cls == CLASS_W'(c))) -
            32'(take_pop && (take_cls == CLASS_W'(c))) - 32'(drop_event && (drop_cls == CLASS_W'(c)));
        held_q[c] <= held_q[c] + 32'(blk_gnt[c]) -
            ((buf_ing_freed_valid && (buf_ing_freed_cls == CLASS_W'(c))) ? 32'(buf_ing_freed_nblk) : 0);
      end
    end
  end

  // Beat and link records are read only for owned blocks, so they need no reset
  always_ff @(posedge clk) begin
    if (ing_buf_free_pop) written_q[buf_ing_free_blk[ADDR_W-1:0]] <= '0;
    if (wr_hs) written_q[wr_blk][wr_beat] <= 1'b1;
    if (ing_buf_link_valid && buf_ing_link_ready) begin
      next_q[ing_buf_link_from[ADDR_W-1:0]] <= ing_buf_link_to;
    end
  end

  // Block indices stay inside the store
  ap_free_range :
  assert property (ing_buf_free_pop |-> (32'(buf_ing_free_blk) < BLOCKS));
  ap_wr_range :
  assert property (ing_buf_wr_valid |-> (32'(ing_buf_wr_addr) < BLOCKS * BEATS_PER_BLOCK));
  ap_link_range :
  assert property (ing_buf_link_valid |-> (32'(ing_buf_link_from) < BLOCKS) && (32'(ing_buf_link_to) < BLOCKS));
  ap_drop_range :
  assert property (ing_buf_drop_valid |-> (32'(ing_buf_drop_handle) < BLOCKS));

  ap_free_not_owned :
  assert property (ing_buf_free_pop |-> !owned_q[buf_ing_free_blk[ADDR_W-1:0]]);
  ap_wr_owned :
  assert property (wr_hs |-> owned_q[wr_blk]);
  ap_wr_once :
  assert property (wr_hs |-> !written_q[wr_blk][wr_beat]);
  ap_link_owned :
  assert property (ing_buf_link_valid |-> owned_q[ing_buf_link_from[ADDR_W-1:0]] &&
                   owned_q[ing_buf_link_to[ADDR_W-1:0]]);
  ap_desc_owned :
  assert property (ing_buf_desc_valid |-> desc_owned);
  ap_desc_complete :
  assert property (ing_buf_desc_valid |-> desc_chain_ok);
  ap_new_described :
  assert property (ing_bst_new_valid |-> described_q[ing_bst_new.handle[ADDR_W-1:0]]);
  ap_drop_described :
  assert property (ing_buf_drop_valid |-> described_q[ing_buf_drop_handle[ADDR_W-1:0]]);

  // QUEUE BOUNDS
  for (genvar c = 0; c < NUM_CLASSES_MAX; c++) begin : g_queue
    ap_queue_no_underflow :
    assert property (!queued_q[c][31]);
    ap_queue_within_blocks :
    assert property (queued_q[c] <= held_q[c]);
    ap_held_within_store :
    assert property (held_q[c] <= BLOCKS);
  end

endmodule

`ifndef SYNTHESIS
bind bnh_ingress bnh_ingress_chk #(
    .BUF_BYTES  (BUF_BYTES),
    .NUM_CLASSES(NUM_CLASSES)
) u_ingress_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tkeep       (s_axis_tkeep),
    .s_axis_tlast       (s_axis_tlast),
    .s_axis_tuser       (s_axis_tuser),
    .buf_ing_free_valid (buf_ing_free_valid),
    .buf_ing_free_blk   (buf_ing_free_blk),
    .ing_buf_free_pop   (ing_buf_free_pop),
    .ing_buf_wr_valid   (ing_buf_wr_valid),
    .ing_buf_wr_addr    (ing_buf_wr_addr),
    .ing_buf_wr_data    (ing_buf_wr_data),
    .buf_ing_wr_ready   (buf_ing_wr_ready),
    .ing_buf_link_valid (ing_buf_link_valid),
    .ing_buf_link_from  (ing_buf_link_from),
    .ing_buf_link_to    (ing_buf_link_to),
    .buf_ing_link_ready (buf_ing_link_ready),
    .ing_buf_desc_valid (ing_buf_desc_valid),
    .ing_buf_desc       (ing_buf_desc),
    .buf_ing_desc_ready (buf_ing_desc_ready),
    .ing_buf_drop_valid (ing_buf_drop_valid),
    .ing_buf_drop_handle(ing_buf_drop_handle),
    .buf_ing_drop_ready (buf_ing_drop_ready),
    .buf_ing_freed_valid(buf_ing_freed_valid),
    .buf_ing_freed_cls  (buf_ing_freed_cls),
    .buf_ing_freed_nblk (buf_ing_freed_nblk),
    .ing_bst_head_valid (ing_bst_head_valid),
    .ing_bst_new_valid  (ing_bst_new_valid),
    .ing_bst_new        (ing_bst_new),
    .sched_head_valid   (head_valid),
    .sched_head         (head),
    .sched_head_expired (head_expired),
    .sched_head_busy    (head_busy),
    .bst_ing_class_ok   (bst_ing_class_ok),
    .bst_ing_new_take   (bst_ing_new_take),
    .bst_ing_linkup     (bst_ing_linkup),
    .cfg_drr_quantum    (cfg.drr_quantum),
    .blk_gnt            (blk_gnt),
    .app_valid          (app_valid),
    .app_cls            (app_cls),
    .take_pop           (take_pop),
    .take_cls           (take_cls),
    .drop_event         (drop_event),
    .drop_cls           (drop_cls)
);
`endif
