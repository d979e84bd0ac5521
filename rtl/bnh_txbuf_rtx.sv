// Retransmission candidates in seq order from the queued bits, re-checked before they are shown.
module bnh_txbuf_rtx
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW  = 8192,
    localparam int unsigned SLOT_W  = $clog2(WINDOW),
    localparam int unsigned WORDS   = WINDOW / 64,
    localparam int unsigned WORD_AW = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic                 burst_start,
    input logic                 scan_start,
    input logic                 linkdown,
    input logic                 pause,
    input logic [    SEQ_W-1:0] floor_seq,
    input logic [    SEQ_W-1:0] limit_seq,
    input logic [    SEQ_W-1:0] next_seq,
    input logic [TIME_US_W-1:0] now_us,
    input logic [TIME_US_W-1:0] lifetime_us,

    // State word operations
    output logic               take_valid,
    output logic [ SLOT_W-1:0] take_slot,
    output logic               claim_valid,
    output logic [ SLOT_W-1:0] claim_slot,
    output logic               claim_expired,
    input  logic               claim_grant,
    input  logic               claim_ret,
    input  logic               claim_ok,
    input  logic               claim_skip,
    input  logic               claim_new_expired,
    output logic               peek_valid,
    output logic [WORD_AW-1:0] peek_word,
    input  logic               peek_grant,
    input  logic               peek_ret,
    input  logic [       63:0] peek_bits,

    // Seq table read, served at once
    output logic                    table_rd_valid,
    output logic       [SLOT_W-1:0] table_rd_slot,
    input  frag_desc_t              table_rd_desc,
    input  logic       [ SEQ_W-1:0] table_rd_class_seq,
    input  logic                    table_rd_brk,

    // Chain of a fragment that has just expired
    output logic                   expire_valid,
    output logic [      BLK_W-1:0] expire_first,
    output logic [      BLK_W-1:0] expire_last,
    output logic [FRAG_BLKS_W-1:0] expire_nblk,
    output logic [    CLASS_W-1:0] expire_cls,
    input  logic                   expire_ready,

    // Candidates to the planner
    output logic      rtx_valid,
    output rtx_frag_t rtx,
    input  logic      rtx_take,
    output logic      rtx_idle
);

  localparam logic [SEQ_W-1:0] BLOCK_STEP = SEQ_W'(64);
  localparam int unsigned CAND_DEPTH = 4;
  localparam int unsigned CAND_CNT_W = $clog2(CAND_DEPTH + 1);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    frag_desc_t       desc;
    logic [SEQ_W-1:0] class_seq;
    logic             brk;
    logic             expired;
  } pick_t;

  logic                       flush;
  logic                       take_go;
  logic      [           1:0] gen;  // flush generation; older results are dropped
  logic      [     SEQ_W-1:0] pres_seq;  // next seq to consider
  logic      [     SEQ_W-1:0] resume_seq;  // first seq not taken in this burst
  logic      [     SEQ_W-1:0] burst_seq;  // first seq bound in this burst
  logic      [     SEQ_W-1:0] walk_limit;
  logic      [     SEQ_W-1:0] limit_distance;
  logic                       word_valid;
  logic      [          63:0] word_bits;
  logic      [     SEQ_W-1:0] word_seq;
  logic                       peek_pend;
  logic      [           1:0] peek_gen;
  logic      [     SEQ_W-1:0] pres_block;
  logic      [          63:0] peek_keep;
  logic      [          63:0] peek_new;
  logic      [           5:0] pick_bit;
  logic      [          63:0] word_rest;
  logic                       pick;
  logic                       s1_valid;
  logic      [     SEQ_W-1:0] s1_seq;
  logic                       s2_valid;
  pick_t                      s2;
  logic                       c1_valid;
  logic      [           1:0] c1_gen;
  pick_t                      c1;
  logic                       c2_valid;
  logic      [           1:0] c2_gen;
  pick_t                      c2;
  logic                       claim_fire;
  logic                       expire_block;
  logic      [CAND_CNT_W-1:0] cand_count;
  logic                       cand_push;
  rtx_frag_t                  cand_new;
  logic                       s1_expired;
  logic                       expire_set;
  logic      [ TIME_US_W-1:0] s1_age;

  assign flush = burst_start || scan_start || linkdown;
  assign take_go = rtx_valid && rtx_take;

  // WALK LIMIT
  // A newer ACK accepted while a burst is planned finds that burst's new
  // fragments missing and queues them. They are left for the next burst, so
  // that no fragment goes twice in one burst.
  assign walk_limit = seq_lt(burst_seq, limit_seq) ? burst_seq : limit_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_seq <= '0;
    end else if (linkdown) begin
      burst_seq <= '0;
    end else if (burst_start) begin
      burst_seq <= next_seq;
    end
  end

  // QUEUED WORD READ
  assign pres_block = pres_seq & ~(BLOCK_STEP - SEQ_W'(1));
  assign peek_valid = !pause && !flush && !word_valid && !peek_pend && seq_lt(pres_seq, walk_limit);
  assign peek_word = pres_seq[SLOT_W-1:6];
  assign limit_distance = walk_limit - pres_block;

  always_comb begin
    for (int b = 0; b < 64; b++) begin
      peek_keep[b] = (6'(b) >= pres_seq[5:0]) &&
          ((limit_distance[SEQ_W-1:6] != '0) || (6'(b) < limit_distance[5:0]));
    end
  end

  assign peek_new = peek_bits & peek_keep;

  // PICK
  always_comb begin
    pick_bit = '0;
    for (int b = 63; b >= 0; b--) begin
      if (word_bits[b]) begin
        pick_bit = 6'(b);
      end
    end
  end

  assign word_rest = word_bits & (word_bits - 64'(1));
  assign pick = word_valid && !pause && !flush && !s1_valid && (!s2_valid || claim_fire) &&
                ((cand_count + CAND_CNT_W'(s2_valid) + CAND_CNT_W'(c1_valid) +
                  CAND_CNT_W'(c2_valid)) < CAND_CNT_W'(CAND_DEPTH));
  assign table_rd_valid = pick;
  assign table_rd_slot = {word_seq[SLOT_W-1:6], pick_bit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen        <= '0;
      pres_seq   <= '0;
      resume_seq <= '0;
      word_valid <= 1'b0;
      word_seq   <= '0;
      peek_pend  <= 1'b0;
      peek_gen   <= '0;
      s1_valid   <= 1'b0;
    end else begin
      if (peek_valid && peek_grant) begin
        peek_pend <= 1'b1;
        peek_gen  <= gen;
      end else if (peek_ret) begin
        peek_pend <= 1'b0;
      end

      if (take_go) begin
        resume_seq <= rtx.seq + SEQ_W'(1);
      end

      s1_valid <= pick;

      if (flush) begin
        gen        <= gen + 2'd1;
        word_valid <= 1'b0;
        s1_valid   <= 1'b0;
        if (linkdown) begin
          pres_seq   <= '0;
          resume_seq <= '0;
        end else if (burst_start) begin
          pres_seq   <= floor_seq;
          resume_seq <= floor_seq;
        end else begin
          pres_seq <= take_go ? (rtx.seq + SEQ_W'(1)) : resume_seq;
        end
      end else if (peek_ret && (peek_gen == gen)) begin
        if (peek_new == '0) begin
          pres_seq <= pres_block + BLOCK_STEP;
        end else begin
          word_valid <= 1'b1;
          word_seq   <= pres_block;
        end
      end else if (pick) begin
        if (word_rest == '0) begin
          word_valid <= 1'b0;
          pres_seq   <= word_seq + BLOCK_STEP;
        end else begin
          pres_seq <= word_seq + SEQ_W'(pick_bit) + SEQ_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (peek_ret && (peek_gen == gen) && !flush) begin
      word_bits <= peek_new;
    end else if (pick) begin
      word_bits <= word_rest;
    end
    if (pick) begin
      s1_seq <= word_seq + SEQ_W'(pick_bit);
    end
  end

  // RE-CHECK
  assign s1_age = now_us - table_rd_desc.created_us;
  assign s1_expired = (s1_age > lifetime_us);

  // One expiry in flight at a time, so its chain always has a place to wait
  assign expire_block = s2.expired && (expire_valid || (c1_valid && c1.expired) ||
                                       (c2_valid && c2.expired));
  assign claim_valid = s2_valid && !pause && !flush && !expire_block;
  assign claim_slot = SLOT_W'(s2.seq);
  assign claim_expired = s2.expired;
  assign claim_fire = claim_valid && claim_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c1_gen   <= '0;
      c2_gen   <= '0;
    end else begin
      if (flush) begin
        s2_valid <= 1'b0;
      end else if (s1_valid) begin
        s2_valid <= 1'b1;
      end else if (claim_fire) begin
        s2_valid <= 1'b0;
      end
      c1_valid <= claim_fire;
      c1_gen   <= gen;
      c2_valid <= c1_valid;
      c2_gen   <= c1_gen;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2.seq       <= s1_seq;
      s2.desc      <= table_rd_desc;
      s2.class_seq <= table_rd_class_seq;
      s2.brk       <= table_rd_brk;
      s2.expired   <= s1_expired;
    end
    if (claim_fire) begin
      c1 <= s2;
    end
    if (c1_valid) begin
      c2 <= c1;
    end
  end

  // EXPIRY
  // The chain goes back even when the candidate itself was flushed
  assign expire_set = c2_valid && claim_ret && claim_new_expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expire_valid <= 1'b0;
    end else if (expire_set) begin
      expire_valid <= 1'b1;
    end else if (expire_ready) begin
      expire_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (expire_set) begin
      expire_first <= c2.desc.first_blk;
      expire_last  <= c2.desc.last_blk;
      expire_nblk  <= c2.desc.nblk;
      expire_cls   <= c2.desc.cls;
    end
  end

  // CANDIDATES
  always_comb begin
    cand_new           = '0;
    cand_new.handle    = c2.desc.first_blk;
    cand_new.seq       = c2.seq;
    cand_new.class_seq = c2.class_seq;
    cand_new.cls       = c2.desc.cls;
    cand_new.len_m1    = c2.desc.len_m1;
    cand_new.nblk      = c2.desc.nblk;
    cand_new.ffo_valid = c2.desc.ffo_valid;
    cand_new.ffo       = c2.desc.ffo;
    cand_new.brk       = c2.brk;
    cand_new.expired   = claim_skip || claim_new_expired;
  end

  assign cand_push = c2_valid && claim_ret && claim_ok && (c2_gen == gen);

  logic cand_room;

  bnh_fifo #(
      .WIDTH($bits(rtx_frag_t)),
      .DEPTH(CAND_DEPTH)
  ) u_cand (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush),
      .push      (cand_push),
      .push_data (cand_new),
      .push_ready(cand_room),
      .pop       (rtx_take),
      .pop_data  (rtx),
      .pop_valid (rtx_valid),
      .count     (cand_count)
  );

  // WALK FINISHED
  // The walk has passed the limit and nothing is in the pipeline or the
  // candidate queue. Taken from flops only, so a flush shows from the next cycle.
  assign rtx_idle = !seq_lt(
      pres_seq, walk_limit
  ) && !word_valid && !peek_pend && !s1_valid && !s2_valid && !c1_valid && !c2_valid && !rtx_valid;

  // TAKE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= take_go;
    end
  end

  always_ff @(posedge clk) begin
    if (take_go) begin
      take_slot <= SLOT_W'(rtx.seq);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rtx;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rtx = ^{cand_room, c2.desc.created_us, c2.expired, s2.desc.first_blk, pres_seq[SEQ_W-1:SLOT_W]};

endmodule
