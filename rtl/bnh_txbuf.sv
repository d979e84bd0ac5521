// Transmit store: payload blocks, descriptors, seq map, ACK scan and retransmission queue.
module bnh_txbuf
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 2 * 1024 * 1024,
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_CLASSES = 4  // classes ride in the fields at full width
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                 clk,
    input logic                 rst_n,
    input cfg_t                 cfg,
    input logic [TIME_US_W-1:0] now_us,

    // Ingress
    output logic                         buf_ing_free_valid,
    output logic       [      BLK_W-1:0] buf_ing_free_blk,
    input  logic                         ing_buf_free_pop,
    input  logic                         ing_buf_wr_valid,
    input  logic       [BEAT_ADDR_W-1:0] ing_buf_wr_addr,
    input  logic       [     BEAT_W-1:0] ing_buf_wr_data,
    output logic                         buf_ing_wr_ready,
    input  logic                         ing_buf_link_valid,
    input  logic       [      BLK_W-1:0] ing_buf_link_from,
    input  logic       [      BLK_W-1:0] ing_buf_link_to,
    output logic                         buf_ing_link_ready,
    input  logic                         ing_buf_desc_valid,
    input  frag_desc_t                   ing_buf_desc,
    output logic                         buf_ing_desc_ready,
    input  logic                         ing_buf_drop_valid,
    input  logic       [      BLK_W-1:0] ing_buf_drop_handle,
    output logic                         buf_ing_drop_ready,
    output logic                         buf_ing_freed_valid,
    output logic       [    CLASS_W-1:0] buf_ing_freed_cls,
    output logic       [FRAG_BLKS_W-1:0] buf_ing_freed_nblk,

    // Planner
    input  logic                   bst_buf_bind_valid,
    input  bind_t                  bst_buf_bind,
    output logic                   buf_bst_rtx_valid,
    output logic                   buf_bst_rtx_idle,
    output logic                   buf_bst_scan_start,
    output rtx_frag_t              buf_bst_rtx,
    input  logic                   bst_buf_rtx_take,
    input  logic                   bst_buf_burst_start,
    input  logic                   bst_buf_fetch_valid,
    input  fetch_t                 bst_buf_fetch,
    output logic                   buf_bst_fetch_ready,
    output logic                   buf_bst_data_valid,
    output logic      [BEAT_W-1:0] buf_bst_data,
    output logic                   buf_bst_data_last,
    input  logic                   bst_buf_data_ready,
    output logic      [ SEQ_W-1:0] buf_bst_oldest_seq,
    output logic                   buf_bst_drain,        // window shut, link-down chains returning
    input  logic      [ SEQ_W-1:0] bst_buf_next_seq,
    input  logic                   bst_buf_linkdown,

    // Peer ACK
    input  logic             ack_buf_peer_valid,
    input  peer_ack_t        ack_buf_peer,
    output logic             buf_ack_pbm_rd_en,
    output logic      [ 6:0] buf_ack_pbm_rd_addr,
    input  logic      [63:0] ack_buf_pbm_rd_data,
    output logic             buf_ack_scan_busy,

    // Peer-held list
    input  logic        hqt_buf_list_ready,
    output logic        buf_hqt_held_rd_en,
    output logic [ 6:0] buf_hqt_held_rd_addr,
    input  logic [63:0] hqt_buf_held_rd_data,

    output cnt_inc_t buf_csr_cnt
);

  localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned WINDOW = BLOCKS;
  localparam int unsigned BLK_AW = $clog2(BLOCKS);
  localparam int unsigned BEAT_AW = BLK_AW + 2;
  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);

  typedef struct packed {
    frag_desc_t       desc;
    logic [SEQ_W-1:0] class_seq;
    logic             brk;
  } table_entry_t;

  // Descriptor as stored: its first block is the address
  typedef struct packed {
    logic [CLASS_W-1:0]     cls;
    logic [LEN_W-1:0]       len_m1;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic [BLK_W-1:0]       last_blk;
    logic                   ffo_valid;
    logic [LEN_W-1:0]       ffo;
    logic [TIME_US_W-1:0]   created_us;
  } desc_entry_t;

  // DATA STORE
  logic               store_rd_valid;
  logic               store_rd_ready;
  logic [BEAT_AW-1:0] store_rd_addr;
  logic               store_rd_data_valid;
  logic [ BEAT_W-1:0] store_rd_data;
  logic [ BEAT_W-1:0] store_rd_beat;
  logic               stage_valid;
  logic [BEAT_AW-1:0] stage_addr;
  logic [ BEAT_W-1:0] stage_data;
  logic               stage_fwd;

  // Write stage
  // An ingress beat is taken into a register and written from there, so the
  // ready comes from the stage and the fetch's read, which are flops. A bank
  // conflict with the read holds the stage and keeps the ready low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_fwd   <= 1'b0;
    end else begin
      if (buf_ing_wr_ready) begin
        stage_valid <= ing_buf_wr_valid;
      end
      stage_fwd <= store_rd_valid && stage_valid && (store_rd_addr == stage_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (ing_buf_wr_valid && buf_ing_wr_ready) begin
      stage_addr <= ing_buf_wr_addr[BEAT_AW-1:0];
      stage_data <= ing_buf_wr_data;
    end
  end

  bnh_ram_banked #(
      .DEPTH        (BLOCKS * BEATS_PER_BLOCK),
      .WIDTH        (BEAT_W),
      .BANKS        (4),
      .READ_PRIORITY(1'b1)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (stage_valid),
      .wr_ready     (buf_ing_wr_ready),
      .wr_addr      (stage_addr),
      .wr_data      (stage_data),
      .rd_valid     (store_rd_valid),
      .rd_ready     (store_rd_ready),
      .rd_addr      (store_rd_addr),
      .rd_data_valid(store_rd_data_valid),
      .rd_data      (store_rd_beat)
  );

  // A read of the staged beat conflicts with its write, so the stage still
  // holds the beat when the read returns. It is served from there.
  assign store_rd_data = stage_fwd ? stage_data : store_rd_beat;

  // FREE LIST AND LINKS
  logic                   splice_valid;
  logic [     BLK_AW-1:0] splice_first;
  logic [     BLK_AW-1:0] splice_last;
  logic [FRAG_BLKS_W-1:0] splice_nblk;
  logic [    CLASS_W-1:0] splice_cls;
  logic                   splice_ready;
  logic                   splice_go;
  logic                   fetch_link_rd_en;
  logic [     BLK_AW-1:0] fetch_link_rd_addr;
  logic [     BLK_AW-1:0] fetch_link_rd_data;
  logic [     BLK_AW-1:0] free_blk;
  logic [       BLK_AW:0] free_blocks;

  bnh_txbuf_free #(
      .BLOCKS(BLOCKS)
  ) u_free (
      .clk               (clk),
      .rst_n             (rst_n),
      .free_valid        (buf_ing_free_valid),
      .free_blk          (free_blk),
      .free_pop          (ing_buf_free_pop),
      .link_valid        (ing_buf_link_valid),
      .link_from         (ing_buf_link_from[BLK_AW-1:0]),
      .link_to           (ing_buf_link_to[BLK_AW-1:0]),
      .link_ready        (buf_ing_link_ready),
      .splice_valid      (splice_valid),
      .splice_first      (splice_first),
      .splice_last       (splice_last),
      .splice_nblk       (splice_nblk),
      .splice_ready      (splice_ready),
      .fetch_link_rd_en  (fetch_link_rd_en),
      .fetch_link_rd_addr(fetch_link_rd_addr),
      .fetch_link_rd_data(fetch_link_rd_data),
      .free_blocks       (free_blocks)
  );

  assign buf_ing_free_blk = BLK_W'(free_blk);

  // PAYLOAD FETCH
  bnh_txbuf_fetch #(
      .BLOCKS(BLOCKS)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_valid        (bst_buf_fetch_valid),
      .fetch              (bst_buf_fetch),
      .fetch_ready        (buf_bst_fetch_ready),
      .data_valid         (buf_bst_data_valid),
      .data               (buf_bst_data),
      .data_last          (buf_bst_data_last),
      .data_ready         (bst_buf_data_ready),
      .store_rd_valid     (store_rd_valid),
      .store_rd_addr      (store_rd_addr),
      .store_rd_data_valid(store_rd_data_valid),
      .store_rd_data      (store_rd_data),
      .link_rd_en         (fetch_link_rd_en),
      .link_rd_addr       (fetch_link_rd_addr),
      .link_rd_data       (fetch_link_rd_data)
  );

  // DESCRIPTORS
  // Written by ingress at the handle; read once at bind (copied into the seq
  // table) or at an unsent drop.
  logic                     desc_rd_en;
  logic        [BLK_AW-1:0] desc_rd_addr;
  logic        [BLK_AW-1:0] desc_rd_addr_q;
  desc_entry_t              desc_wr_entry;
  desc_entry_t              desc_rd_entry;
  frag_desc_t               desc_rd_data;
  logic                     drop_go;
  logic                     drop_rd;
  logic                     drop_wait;
  logic        [BLK_AW-1:0] drop_handle_q;
  logic                     drop_pend;
  logic                     drop_hold;
  frag_desc_t               drop_desc;
  logic                     drop_ready;

  assign buf_ing_desc_ready = 1'b1;
  assign desc_rd_en = bst_buf_bind_valid || drop_rd;
  assign desc_rd_addr = bst_buf_bind_valid ? BLK_AW'(bst_buf_bind.handle) :
                        drop_wait          ? drop_handle_q :
                                             BLK_AW'(ing_buf_drop_handle);

  assign desc_wr_entry = '{
          cls: ing_buf_desc.cls,
          len_m1: ing_buf_desc.len_m1,
          nblk: ing_buf_desc.nblk,
          last_blk: ing_buf_desc.last_blk,
          ffo_valid: ing_buf_desc.ffo_valid,
          ffo: ing_buf_desc.ffo,
          created_us: ing_buf_desc.created_us
      };

  bnh_ram_1r1w #(
      .DEPTH(BLOCKS),
      .WIDTH($bits(desc_entry_t))
  ) u_desc (
      .clk    (clk),
      .wr_en  (ing_buf_desc_valid),
      .wr_addr(BLK_AW'(ing_buf_desc.first_blk)),
      .wr_data(desc_wr_entry),
      .rd_en  (desc_rd_en),
      .rd_addr(desc_rd_addr),
      .rd_data(desc_rd_entry)
  );

  always_ff @(posedge clk) begin
    if (desc_rd_en) begin
      desc_rd_addr_q <= desc_rd_addr;
    end
  end

  assign desc_rd_data = '{
          cls: desc_rd_entry.cls,
          len_m1: desc_rd_entry.len_m1,
          nblk: desc_rd_entry.nblk,
          first_blk: BLK_W'(desc_rd_addr_q),
          last_blk: desc_rd_entry.last_blk,
          ffo_valid: desc_rd_entry.ffo_valid,
          ffo: desc_rd_entry.ffo,
          created_us: desc_rd_entry.created_us
      };

  // UNSENT DROP
  // A drop is accepted in the cycle of a bind too. The bind wins the
  // descriptor read, and the drop reads in a later cycle from its registered
  // handle.
  assign buf_ing_drop_ready = !drop_wait && !drop_pend && !drop_hold;
  assign drop_go = ing_buf_drop_valid && buf_ing_drop_ready;
  assign drop_rd = (drop_go || drop_wait) && !bst_buf_bind_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_wait <= 1'b0;
      drop_pend <= 1'b0;
      drop_hold <= 1'b0;
    end else begin
      drop_wait <= (drop_go || drop_wait) && bst_buf_bind_valid;
      drop_pend <= drop_rd;
      if (drop_pend) begin
        drop_hold <= 1'b1;
      end else if (drop_ready) begin
        drop_hold <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_go) begin
      drop_handle_q <= BLK_AW'(ing_buf_drop_handle);
    end
    if (drop_pend) begin
      drop_desc <= desc_rd_data;
    end
  end

  // BIND
  logic                      bind_q;
  logic         [SLOT_W-1:0] bind_slot_q;
  logic         [ SEQ_W-1:0] bind_class_seq_q;
  logic                      bind_brk_q;
  table_entry_t              table_wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_q <= 1'b0;
    end else begin
      bind_q <= bst_buf_bind_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bst_buf_bind_valid) begin
      bind_slot_q      <= SLOT_W'(bst_buf_bind.seq);
      bind_class_seq_q <= bst_buf_bind.class_seq;
      bind_brk_q       <= bst_buf_bind.brk;
    end
  end

  assign table_wr_data = '{desc: desc_rd_data, class_seq: bind_class_seq_q, brk: bind_brk_q};

  // SEQ TABLE
  // Indexed by seq mod WINDOW. An expired fragment's blocks, handle
  // included, go back at once, so its SKIP fields must live here.
  logic                      present_rd_valid;
  logic         [SLOT_W-1:0] present_rd_slot;
  logic                      walk_rd_valid;
  logic         [SLOT_W-1:0] walk_rd_slot;
  logic                      table_rd_en;
  logic         [SLOT_W-1:0] table_rd_slot;
  table_entry_t              table_rd_data;

  assign table_rd_en   = present_rd_valid || walk_rd_valid;
  assign table_rd_slot = present_rd_valid ? present_rd_slot : walk_rd_slot;

  bnh_ram_1r1w #(
      .DEPTH(WINDOW),
      .WIDTH($bits(table_entry_t))
  ) u_table (
      .clk    (clk),
      .wr_en  (bind_q),
      .wr_addr(bind_slot_q),
      .wr_data(table_wr_data),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_slot),
      .rd_data(table_rd_data)
  );

  // SEQ STATE
  logic               take_valid;
  logic [ SLOT_W-1:0] take_slot;
  logic               bind_empty;
  logic [  SEQ_W-1:0] bind_head_seq;
  logic               scan_valid;
  logic               scan_linkdown;
  logic [WORD_AW-1:0] scan_word;
  logic [       63:0] scan_range;
  logic [       63:0] scan_below_base;
  logic [       63:0] scan_below_end;
  logic               scan_grant;
  logic               claim_valid;
  logic [ SLOT_W-1:0] claim_slot;
  logic               claim_expired;
  logic               claim_grant;
  logic               claim_ret;
  logic               claim_ok;
  logic               claim_skip;
  logic               claim_new_expired;
  logic               peek_valid;
  logic [WORD_AW-1:0] peek_word;
  logic               peek_grant;
  logic               peek_ret;
  logic [       63:0] peek_bits;
  logic               release_valid;
  logic [WORD_AW-1:0] release_word;
  logic               release_grant;
  logic               release_ret;
  logic [       63:0] release_bits;
  logic [       63:0] release_dropped;

  bnh_txbuf_state #(
      .WINDOW(WINDOW)
  ) u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .take_valid       (take_valid),
      .take_slot        (take_slot),
      .bind_push        (bst_buf_bind_valid),
      .bind_seq         (bst_buf_bind.seq),
      .bind_empty       (bind_empty),
      .bind_head_seq    (bind_head_seq),
      .scan_valid       (scan_valid),
      .scan_linkdown    (scan_linkdown),
      .scan_word        (scan_word),
      .scan_range       (scan_range),
      .scan_below_base  (scan_below_base),
      .scan_below_end   (scan_below_end),
      .scan_peer_word   (ack_buf_pbm_rd_data),
      .scan_held_word   (hqt_buf_held_rd_data),
      .scan_grant       (scan_grant),
      .claim_valid      (claim_valid),
      .claim_slot       (claim_slot),
      .claim_expired    (claim_expired),
      .claim_grant      (claim_grant),
      .claim_ret        (claim_ret),
      .claim_ok         (claim_ok),
      .claim_skip       (claim_skip),
      .claim_new_expired(claim_new_expired),
      .peek_valid       (peek_valid),
      .peek_word        (peek_word),
      .peek_grant       (peek_grant),
      .peek_ret         (peek_ret),
      .peek_bits        (peek_bits),
      .release_valid    (release_valid),
      .release_word     (release_word),
      .release_grant    (release_grant),
      .release_ret      (release_ret),
      .release_bits     (release_bits),
      .release_dropped  (release_dropped)
  );

  // ACK SCAN
  // The start of a scan is shown to the planner a cycle late, from a flop, and
  // the candidates are withdrawn in that cycle, while the scan already holds
  // the candidate walk.
  logic             scan_start_q;
  logic             scan_start;
  logic             scan_wait;
  logic             scan_busy;
  logic [SEQ_W-1:0] scan_issue_seq;
  logic             scan_done;
  logic [SEQ_W-1:0] floor_seq;
  logic [SEQ_W-1:0] limit_seq;
  logic             linkdown_busy;
  logic [WORD_AW:0] linkdown_words;
  logic             rtx_walk_idle;
  logic             drain;
  logic [SEQ_W-1:0] walk_pos;
  logic             walk_drain_done;

  bnh_txbuf_scan #(
      .WINDOW(WINDOW)
  ) u_scan (
      .clk            (clk),
      .rst_n          (rst_n),
      .ack_valid      (ack_buf_peer_valid),
      .ack            (ack_buf_peer),
      .list_ready     (hqt_buf_list_ready),
      .next_seq       (bst_buf_next_seq),
      .linkdown       (bst_buf_linkdown),
      .bind_empty     (bind_empty),
      .bind_head_seq  (bind_head_seq),
      .scan_valid     (scan_valid),
      .scan_linkdown  (scan_linkdown),
      .scan_word      (scan_word),
      .scan_range     (scan_range),
      .scan_below_base(scan_below_base),
      .scan_below_end (scan_below_end),
      .scan_grant     (scan_grant),
      .pbm_rd_en      (buf_ack_pbm_rd_en),
      .pbm_rd_addr    (buf_ack_pbm_rd_addr),
      .walk_pos       (walk_pos),
      .walk_drain_done(walk_drain_done),
      .scan_start     (scan_start),
      .scan_wait      (scan_wait),
      .scan_busy      (scan_busy),
      .scan_issue_seq (scan_issue_seq),
      .scan_done      (scan_done),
      .floor_seq      (floor_seq),
      .limit_seq      (limit_seq),
      .linkdown_busy  (linkdown_busy),
      .linkdown_words (linkdown_words),
      .drain          (drain),
      .oldest_seq     (buf_bst_oldest_seq)
  );

  // RELEASE WALK
  logic                   walk_free_valid;
  logic [      BLK_W-1:0] walk_free_first;
  logic [      BLK_W-1:0] walk_free_last;
  logic [FRAG_BLKS_W-1:0] walk_free_nblk;
  logic [    CLASS_W-1:0] walk_free_cls;
  logic                   walk_free_dropped;
  logic                   walk_free_ready;

  bnh_txbuf_walk #(
      .WINDOW(WINDOW)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .scan_start     (scan_start),
      .floor_seq      (floor_seq),
      .scan_busy      (scan_busy),
      .scan_issue_seq (scan_issue_seq),
      .limit_seq      (limit_seq),
      .linkdown       (bst_buf_linkdown),
      .linkdown_busy  (linkdown_busy),
      .linkdown_words (linkdown_words),
      .release_valid  (release_valid),
      .release_word   (release_word),
      .release_grant  (release_grant),
      .release_ret    (release_ret),
      .release_bits   (release_bits),
      .release_dropped(release_dropped),
      .table_rd_valid (walk_rd_valid),
      .table_rd_slot  (walk_rd_slot),
      .table_rd_grant (!present_rd_valid),
      .table_rd_desc  (table_rd_data.desc),
      .free_valid     (walk_free_valid),
      .free_first     (walk_free_first),
      .free_last      (walk_free_last),
      .free_nblk      (walk_free_nblk),
      .free_cls       (walk_free_cls),
      .free_dropped   (walk_free_dropped),
      .free_ready     (walk_free_ready),
      .walk_pos       (walk_pos),
      .drain_done     (walk_drain_done)
  );

  // RETRANSMISSION CANDIDATES
  logic                   expire_valid;
  logic [      BLK_W-1:0] expire_first;
  logic [      BLK_W-1:0] expire_last;
  logic [FRAG_BLKS_W-1:0] expire_nblk;
  logic [    CLASS_W-1:0] expire_cls;
  logic                   expire_ready;

  bnh_txbuf_rtx #(
      .WINDOW(WINDOW)
  ) u_rtx (
      .clk               (clk),
      .rst_n             (rst_n),
      .burst_start       (bst_buf_burst_start),
      .scan_start        (scan_start_q),
      .linkdown          (bst_buf_linkdown),
      .pause             (scan_busy || drain || linkdown_busy),
      .floor_seq         (floor_seq),
      .limit_seq         (limit_seq),
      .next_seq          (bst_buf_next_seq),
      .now_us            (now_us),
      .lifetime_us       (cfg.lifetime_us),
      .take_valid        (take_valid),
      .take_slot         (take_slot),
      .claim_valid       (claim_valid),
      .claim_slot        (claim_slot),
      .claim_expired     (claim_expired),
      .claim_grant       (claim_grant),
      .claim_ret         (claim_ret),
      .claim_ok          (claim_ok),
      .claim_skip        (claim_skip),
      .claim_new_expired (claim_new_expired),
      .peek_valid        (peek_valid),
      .peek_word         (peek_word),
      .peek_grant        (peek_grant),
      .peek_ret          (peek_ret),
      .peek_bits         (peek_bits),
      .table_rd_valid    (present_rd_valid),
      .table_rd_slot     (present_rd_slot),
      .table_rd_desc     (table_rd_data.desc),
      .table_rd_class_seq(table_rd_data.class_seq),
      .table_rd_brk      (table_rd_data.brk),
      .expire_valid      (expire_valid),
      .expire_first      (expire_first),
      .expire_last       (expire_last),
      .expire_nblk       (expire_nblk),
      .expire_cls        (expire_cls),
      .expire_ready      (expire_ready),
      .rtx_valid         (buf_bst_rtx_valid),
      .rtx_idle          (rtx_walk_idle),
      .rtx               (buf_bst_rtx),
      .rtx_take          (bst_buf_rtx_take)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_start_q <= 1'b0;
    end else begin
      scan_start_q <= scan_start;
    end
  end

  // No candidate can come before the next burst: a scan may still add some,
  // while a link-down drop leaves none. The flag comes from flops, so in the
  // cycle of a burst start or a link-down it still shows the walk before the
  // restart, and the planner masks it there.
  assign buf_bst_rtx_idle = (rtx_walk_idle && !scan_busy && !scan_wait) || drain || linkdown_busy;
  assign buf_ack_scan_busy = scan_busy || scan_wait;
  assign buf_bst_scan_start = scan_start_q;
  assign buf_bst_drain = drain;

  // The held word of each peer bitmap word, in the same cycle
  assign buf_hqt_held_rd_en = buf_ack_pbm_rd_en;
  assign buf_hqt_held_rd_addr = buf_ack_pbm_rd_addr;

  // CHAIN RETURN
  // Expiry first (the candidate path waits on it), then unsent drops, then
  // the walker.
  assign expire_ready = splice_ready;
  assign drop_ready = splice_ready && !expire_valid;
  assign walk_free_ready = splice_ready && !expire_valid && !drop_hold;
  assign splice_valid = expire_valid || drop_hold || walk_free_valid;

  always_comb begin
    if (expire_valid) begin
      splice_first = BLK_AW'(expire_first);
      splice_last  = BLK_AW'(expire_last);
      splice_nblk  = expire_nblk;
      splice_cls   = expire_cls;
    end else if (drop_hold) begin
      splice_first = BLK_AW'(drop_desc.first_blk);
      splice_last  = BLK_AW'(drop_desc.last_blk);
      splice_nblk  = drop_desc.nblk;
      splice_cls   = drop_desc.cls;
    end else begin
      splice_first = BLK_AW'(walk_free_first);
      splice_last  = BLK_AW'(walk_free_last);
      splice_nblk  = walk_free_nblk;
      splice_cls   = walk_free_cls;
    end
  end

  assign splice_go = splice_valid && splice_ready;

  // FREED EVENTS AND COUNTERS
  logic               expired_q;
  logic               ldn_drop_q;
  logic [CLASS_W-1:0] ldn_drop_cls_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ing_freed_valid <= 1'b0;
      buf_ing_freed_cls   <= '0;
      buf_ing_freed_nblk  <= '0;
      expired_q           <= 1'b0;
      ldn_drop_q          <= 1'b0;
      ldn_drop_cls_q      <= '0;
    end else begin
      buf_ing_freed_valid <= splice_go;
      expired_q           <= expire_valid && expire_ready;
      ldn_drop_q          <= walk_free_valid && walk_free_ready && walk_free_dropped;
      if (walk_free_valid) begin
        ldn_drop_cls_q <= walk_free_cls;
      end
      if (splice_go) begin
        buf_ing_freed_cls  <= splice_cls;
        buf_ing_freed_nblk <= splice_nblk;
      end
    end
  end

  always_comb begin
    buf_csr_cnt                   = '0;
    buf_csr_cnt[CNT_FRAG_EXPIRED] = CNT_INC_W'(expired_q);
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      buf_csr_cnt[int'(CNT_LDN_DROP_C0)+c] = CNT_INC_W'(ldn_drop_q && (ldn_drop_cls_q == CLASS_W'(c)));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_top;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_top = ^{
    cfg,
    ing_buf_wr_addr,
    ing_buf_link_from,
    ing_buf_link_to,
    ing_buf_drop_handle,
    bst_buf_bind.handle,
    bst_buf_bind.seq,
    store_rd_ready,
    scan_done,
    free_blocks,
    drop_desc,
    walk_free_first,
    walk_free_last,
    expire_first,
    expire_last
  };

endmodule
