// Request section of the peer's burst: entry checks, codeword count, block list, held ranges, verdict.
module bnh_harq_tx_req
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW       = 8192,
    parameter  int unsigned IRS_DEPTH    = 16,
    parameter  int unsigned BLK_IDX_W    = 9,
    parameter  int unsigned LIST_WORDS   = 20,
    localparam int unsigned BEAT_WORDS   = BEAT_BYTES / 4,
    localparam int unsigned LIST_AW      = $clog2(LIST_WORDS),
    localparam int unsigned ENTRY_W      = BLK_IDX_W + IRS_DEPTH,
    localparam int unsigned CW_CNT_W     = $clog2(BEAT_WORDS * IRS_DEPTH + 1),
    localparam int unsigned LIST_W       = CW_CNT_W + BEAT_WORDS * ENTRY_W,
    localparam int unsigned SLOT_W       = $clog2(WINDOW),
    localparam int unsigned REL_W        = SLOT_W + 1,
    localparam int unsigned WORD_AW      = SLOT_W - 6,
    localparam int unsigned RANGE_BEAT_W = BEAT_WORDS * (1 + 2 * REL_W)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clr,
    input logic [EPOCH_W-1:0] epoch,

    // Decoded region and its burst header
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_hdr_t                  region_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        in_valid,
    input logic       [    BEAT_W-1:0] in_data,
    input logic       [BEAT_BYTES-1:0] in_fail,
    input logic                        in_first,
    input logic                        in_last,

    // The one burst a request can be served for, and the blocks stored of it
    input logic                   srv_ok,
    input logic [BURST_NUM_W-1:0] srv_num,
    input logic [    BLK_IDX_W:0] srv_blocks,

    output logic opened,  // a region of ours began, its request not yet judged
    output logic start,   // that request reaches the last stage

    // Block list, one word per beat of block entries
    output logic               list_wr_en,
    output logic [LIST_AW-1:0] list_wr_word,
    output logic [ LIST_W-1:0] list_wr_data,

    // Held ranges, relative to the origin word
    output logic                    range_push,
    output logic [RANGE_BEAT_W-1:0] range_beat,
    output logic [     WORD_AW-1:0] range_origin,

    // Verdict
    output logic                   done,
    output logic                   done_pass,
    output logic                   done_named,  // names srv_num, so the count is of its codewords
    output logic [BURST_NUM_W-1:0] done_num,
    output logic [   IR_CNT_W-1:0] done_count,
    output logic [      LIST_AW:0] done_words
);

  localparam int unsigned REQ_WORD_W = 14;  // region word offsets, bytes / 4
  localparam int unsigned SUM_W = CW_CNT_W;
  localparam logic [IR_CNT_W-1:0] COUNT_MAX = '1;

  typedef logic [BEAT_WORDS-1:0][31:0] beat_words_t;

  typedef struct packed {
    logic [IRS_DEPTH-1:0] lanes;
    logic [BLK_IDX_W-1:0] block;
  } list_entry_t;

  typedef struct packed {
    logic [CW_CNT_W-1:0]          codewords;
    list_entry_t [BEAT_WORDS-1:0] entries;
  } list_word_t;

  typedef struct packed {
    logic [REL_W-1:0] hi;  // one past the last held seq
    logic [REL_W-1:0] lo;
  } rel_range_t;

  typedef struct packed {
    logic [BEAT_WORDS-1:0]       valid;
    rel_range_t [BEAT_WORDS-1:0] ranges;
  } range_beat_t;

  // FRAMING
  logic                         v_s3;
  logic                         start_s3;
  logic                         end_s3;
  logic                         bad_s3;
  logic                         empty_s3;
  beat_words_t                  data_s3;
  logic        [BEAT_WORDS-1:0] blk_mask_s3;
  logic        [BEAT_WORDS-1:0] rng_mask_s3;
  logic        [BEAT_WORDS-1:0] rng_first_s3;
  logic                         head0_here_s3;
  logic                         head1_here_s3;
  logic        [          31:0] head1_s3;
  logic                         trl_here_s3;
  logic        [          31:0] trailer_s3;
  logic        [REQ_WORD_W-1:0] words_s3;
  logic                         named_q_s3;
  logic        [   BLK_IDX_W:0] limit_q_s3;
  logic                         crc_out_valid;
  logic        [          31:0] crc_out;

  bnh_harq_tx_frame #(
      .BLK_IDX_W(BLK_IDX_W)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .clr          (clr),
      .epoch        (epoch),
      .region_hdr   (region_hdr),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_fail      (in_fail),
      .in_first     (in_first),
      .in_last      (in_last),
      .srv_ok       (srv_ok),
      .srv_num      (srv_num),
      .srv_blocks   (srv_blocks),
      .opened       (opened),
      .v_s3         (v_s3),
      .start_s3     (start_s3),
      .end_s3       (end_s3),
      .bad_s3       (bad_s3),
      .empty_s3     (empty_s3),
      .data_s3      (data_s3),
      .blk_mask_s3  (blk_mask_s3),
      .rng_mask_s3  (rng_mask_s3),
      .rng_first_s3 (rng_first_s3),
      .head0_here_s3(head0_here_s3),
      .head1_here_s3(head1_here_s3),
      .head1_s3     (head1_s3),
      .trl_here_s3  (trl_here_s3),
      .trailer_s3   (trailer_s3),
      .words_s3     (words_s3),
      .named_s3     (named_q_s3),
      .limit_s3     (limit_q_s3),
      .crc_valid_s3 (crc_out_valid),
      .crc_s3       (crc_out)
  );

  // STAGE 3: BLOCK ENTRIES AGAINST THE STORE, RANGES FROM THE ORIGIN
  logic [BEAT_WORDS-1:0][IRS_BLK_W-1:0] blk_s3;
  logic [BEAT_WORDS-1:0][IRS_BLK_W-1:0] blk_prev_s3;
  logic [BEAT_WORDS-1:0]                has_prev_s3;
  logic [BEAT_WORDS-1:0]                blk_bad_s3;
  logic [BEAT_WORDS-1:0][IRS_DEPTH-1:0] useful_s3;
  logic [BEAT_WORDS-1:0]                blk_last_s3;
  logic [ IRS_BLK_W-1:0]                last_blk_q_s3;
  logic                                 has_blk_q_s3;
  logic [ IRS_BLK_W-1:0]                last_blk_now_s3;
  logic [     SEQ_W-1:0]                origin_q_s3;
  logic [     SEQ_W-1:0]                origin_now_s3;
  logic [     SEQ_W-1:0]                origin_base_s3;
  logic [BEAT_WORDS-1:0][    SEQ_W-1:0] rel_lo_s3;
  logic [BEAT_WORDS-1:0][      SEQ_W:0] rel_hi_s3;
  logic [BEAT_WORDS-1:0]                cnt_zero_s3;

  // Entries must rise strictly in block order, across beats too
  always_comb begin
    for (int k = 0; k < BEAT_WORDS; k++) begin
      blk_s3[k] = data_s3[k][IRS_BLK_W-1:0];
      if ((k > 0) && blk_mask_s3[(k+BEAT_WORDS-1)%BEAT_WORDS]) begin
        blk_prev_s3[k] = data_s3[(k+BEAT_WORDS-1)%BEAT_WORDS][IRS_BLK_W-1:0];
        has_prev_s3[k] = 1'b1;
      end else begin
        blk_prev_s3[k] = last_blk_q_s3;
        has_prev_s3[k] = has_blk_q_s3 && !start_s3;
      end
      blk_bad_s3[k] = blk_mask_s3[k] && ((data_s3[k][15:12] != '0) ||
                                         (has_prev_s3[k] && (blk_s3[k] <= blk_prev_s3[k])));
      useful_s3[k] = (blk_mask_s3[k] && named_q_s3 &&
                      ((IRS_BLK_W + 1)'(limit_q_s3) > (IRS_BLK_W + 1)'(blk_s3[k]))) ?
                     data_s3[k][16+:IRS_DEPTH] : '0;
    end
  end

  assign blk_last_s3 = blk_mask_s3 & ~(blk_mask_s3 >> 1);

  always_comb begin
    last_blk_now_s3 = '0;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      last_blk_now_s3 |= blk_s3[k] & {IRS_BLK_W{blk_last_s3[k]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_blk_q_s3 <= '0;
      has_blk_q_s3  <= 1'b0;
      origin_q_s3   <= '0;
    end else if (v_s3) begin
      if (blk_mask_s3 != '0) begin
        last_blk_q_s3 <= last_blk_now_s3;
        has_blk_q_s3  <= 1'b1;
      end else if (start_s3) begin
        has_blk_q_s3 <= 1'b0;
      end
      origin_q_s3 <= origin_now_s3;
    end
  end

  // The first range's first seq is the origin, and its word is relative word 0
  always_comb begin
    origin_now_s3 = (rng_first_s3 == '0) ? origin_q_s3 : '0;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      origin_now_s3 |= data_s3[k][15:0] & {SEQ_W{rng_first_s3[k]}};
    end
  end

  assign origin_base_s3 = {origin_now_s3[SEQ_W-1:6], 6'b000000};

  always_comb begin
    for (int k = 0; k < BEAT_WORDS; k++) begin
      rel_lo_s3[k]   = data_s3[k][15:0] - origin_base_s3;
      rel_hi_s3[k]   = {1'b0, rel_lo_s3[k]} + {1'b0, data_s3[k][31:16]};
      cnt_zero_s3[k] = data_s3[k][31:16] == '0;
    end
  end

  // STAGE 4: CODEWORD COUNT, LIST WORD AND RANGE CHECKS
  logic                                 v_s4;
  logic                                 start_s4;
  logic                                 end_s4;
  logic                                 bad_s4;
  logic                                 empty_s4;
  logic [BEAT_WORDS-1:0][IRS_DEPTH-1:0] useful_s4;
  logic [BEAT_WORDS-1:0][BLK_IDX_W-1:0] blk_s4;
  logic [BEAT_WORDS-1:0]                rng_mask_s4;
  logic [BEAT_WORDS-1:0][    SEQ_W-1:0] rel_lo_s4;
  logic [BEAT_WORDS-1:0][      SEQ_W:0] rel_hi_s4;
  logic [BEAT_WORDS-1:0]                cnt_zero_s4;
  logic [    SLOT_W-1:0]                origin_s4;
  logic                                 head0_here_s4;
  logic                                 head1_here_s4;
  logic [          31:0]                head0_s4;
  logic [          31:0]                head1_s4;
  logic                                 named_s4;
  logic                                 trl_here_s4;
  logic [          31:0]                trailer_s4;
  logic                                 crc_here_s4;
  logic [          31:0]                crc_s4;
  logic [REQ_WORD_W-1:0]                words_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s4     <= 1'b0;
      start_s4 <= 1'b0;
      end_s4   <= 1'b0;
      bad_s4   <= 1'b0;
      empty_s4 <= 1'b0;
    end else begin
      v_s4     <= v_s3 && !clr;
      start_s4 <= start_s3 && !clr;
      end_s4   <= end_s3 && !clr;
      bad_s4   <= bad_s3 || (blk_bad_s3 != '0);
      empty_s4 <= empty_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (v_s3) begin
      useful_s4 <= useful_s3;
      for (int k = 0; k < BEAT_WORDS; k++) begin
        blk_s4[k] <= blk_s3[k][BLK_IDX_W-1:0];
      end
      rng_mask_s4   <= rng_mask_s3;
      rel_lo_s4     <= rel_lo_s3;
      rel_hi_s4     <= rel_hi_s3;
      cnt_zero_s4   <= cnt_zero_s3;
      origin_s4     <= origin_now_s3[SLOT_W-1:0];
      head0_here_s4 <= head0_here_s3;
      head1_here_s4 <= head1_here_s3;
      head0_s4      <= data_s3[0];
      head1_s4      <= head1_s3;
      named_s4      <= named_q_s3;
      trl_here_s4   <= trl_here_s3;
      trailer_s4    <= trailer_s3;
      words_s4      <= words_s3;
    end
  end

  // The CRC of the bytes before the trailer is out while their last beat is in stage 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_here_s4 <= 1'b0;
    end else begin
      crc_here_s4 <= crc_out_valid && !clr;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_out_valid) begin
      crc_s4 <= crc_out;
    end
  end

  logic        [BEAT_WORDS-1:0][CW_CNT_W-1:0] lane_count_s4;
  logic        [     SUM_W-1:0]               sum_s4;
  list_word_t                                 list_word_s4;
  logic        [     REL_W-1:0]               hi_limit_s4;
  logic        [BEAT_WORDS-1:0][     SEQ_W:0] hi_prev_s4;
  logic        [BEAT_WORDS-1:0]               rng_bad_s4;
  logic        [BEAT_WORDS-1:0]               rng_last_s4;
  logic        [       SEQ_W:0]               last_hi_q_s4;
  logic        [       SEQ_W:0]               last_hi_now_s4;
  range_beat_t                                range_s4;

  always_comb begin
    sum_s4 = '0;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      lane_count_s4[k] = '0;
      for (int l = 0; l < IRS_DEPTH; l++) begin
        lane_count_s4[k] += CW_CNT_W'(useful_s4[k][l]);
      end
      sum_s4 += lane_count_s4[k];
      list_word_s4.entries[k].lanes = useful_s4[k];
      list_word_s4.entries[k].block = blk_s4[k];
    end
    list_word_s4.codewords = sum_s4;
  end

  // Ranges rise from the origin, each at least one seq, all within one window of it
  assign hi_limit_s4 = REL_W'(origin_s4[5:0]) + REL_W'(WINDOW);

  always_comb begin
    for (int k = 0; k < BEAT_WORDS; k++) begin
      if ((k > 0) && rng_mask_s4[(k+BEAT_WORDS-1)%BEAT_WORDS]) begin
        hi_prev_s4[k] = rel_hi_s4[(k+BEAT_WORDS-1)%BEAT_WORDS];
      end else begin
        hi_prev_s4[k] = start_s4 ? '0 : last_hi_q_s4;
      end
      rng_bad_s4[k] = rng_mask_s4[k] && (cnt_zero_s4[k] ||
                                         (rel_hi_s4[k] > (SEQ_W + 1)'(hi_limit_s4)) ||
                                         ({1'b0, rel_lo_s4[k]} < hi_prev_s4[k]));
      range_s4.ranges[k].lo = REL_W'(rel_lo_s4[k]);
      range_s4.ranges[k].hi = REL_W'(rel_hi_s4[k]);
    end
    range_s4.valid = rng_mask_s4 & ~rng_bad_s4;
  end

  assign rng_last_s4 = rng_mask_s4 & ~(rng_mask_s4 >> 1);

  always_comb begin
    last_hi_now_s4 = '0;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      last_hi_now_s4 |= rel_hi_s4[k] & {(SEQ_W + 1) {rng_last_s4[k]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_hi_q_s4 <= '0;
    end else if (v_s4 && (rng_mask_s4 != '0)) begin
      last_hi_q_s4 <= last_hi_now_s4;
    end else if (v_s4 && start_s4) begin
      last_hi_q_s4 <= '0;
    end
  end

  // STAGE 5: LIST WRITE, RANGE PUSH, COUNT AND VERDICT
  logic                    v_s5;
  logic                    start_s5;
  logic                    end_s5;
  logic                    bad_s5;
  logic                    empty_s5;
  logic                    list_valid_s5;
  logic [      LIST_W-1:0] list_word_s5;
  logic [       SUM_W-1:0] sum_s5;
  logic                    push_s5;
  logic [RANGE_BEAT_W-1:0] range_s5;
  logic [     WORD_AW-1:0] origin_word_s5;
  logic                    head0_here_s5;
  logic                    head1_here_s5;
  logic [            31:0] head0_s5;
  logic [            31:0] head1_s5;
  logic                    named_s5;
  logic                    trl_here_s5;
  logic [            31:0] trailer_s5;
  logic                    crc_here_s5;
  logic [            31:0] crc_s5;
  logic [  REQ_WORD_W-1:0] words_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s5          <= 1'b0;
      start_s5      <= 1'b0;
      end_s5        <= 1'b0;
      bad_s5        <= 1'b0;
      empty_s5      <= 1'b0;
      list_valid_s5 <= 1'b0;
      push_s5       <= 1'b0;
      crc_here_s5   <= 1'b0;
    end else begin
      v_s5          <= v_s4 && !clr;
      start_s5      <= start_s4 && !clr;
      end_s5        <= end_s4 && !clr;
      bad_s5        <= bad_s4 || (rng_bad_s4 != '0);
      empty_s5      <= empty_s4;
      list_valid_s5 <= v_s4 && !clr && (sum_s4 != '0);
      push_s5       <= v_s4 && !clr && (range_s4.valid != '0);
      crc_here_s5   <= crc_here_s4 && !clr;
    end
  end

  always_ff @(posedge clk) begin
    if (v_s4) begin
      list_word_s5   <= list_word_s4;
      sum_s5         <= sum_s4;
      range_s5       <= range_s4;
      origin_word_s5 <= origin_s4[SLOT_W-1:6];
      head0_here_s5  <= head0_here_s4;
      head1_here_s5  <= head1_here_s4;
      head0_s5       <= head0_s4;
      head1_s5       <= head1_s4;
      named_s5       <= named_s4;
      trl_here_s5    <= trl_here_s4;
      trailer_s5     <= trailer_s4;
      words_s5       <= words_s4;
    end
    if (crc_here_s4) begin
      crc_s5 <= crc_s4;
    end
  end

  // Request totals; a start token clears them before its own beat counts
  logic [IR_CNT_W-1:0] count_q;
  logic [   LIST_AW:0] words_q;
  logic                bad_q;
  logic [        31:0] head0_q;
  logic [        31:0] head1_q;
  logic                named_q;
  logic [        31:0] trailer_q;
  logic [        31:0] crc_q;
  logic [  IR_CNT_W:0] count_sum;
  logic [IR_CNT_W-1:0] count_now;
  logic [   LIST_AW:0] words_base;
  logic                bad_now;
  logic [        31:0] head0_now;
  logic [        31:0] head1_now;
  logic                named_now;
  logic [        31:0] trailer_now;
  logic [        31:0] crc_now;
  logic [        17:0] entry_total;
  logic                pass_now;

  assign count_sum = {1'b0, start_s5 ? '0 : count_q} + (IR_CNT_W + 1)'(v_s5 ? sum_s5 : '0);
  assign count_now = count_sum[IR_CNT_W] ? COUNT_MAX : count_sum[IR_CNT_W-1:0];
  assign words_base = start_s5 ? '0 : words_q;
  assign bad_now = (!start_s5 && bad_q) || (v_s5 && bad_s5);
  assign head0_now = (v_s5 && head0_here_s5) ? head0_s5 : head0_q;
  assign head1_now = (v_s5 && head1_here_s5) ? head1_s5 : head1_q;
  assign named_now = (v_s5 && head0_here_s5) ? named_s5 : named_q;
  assign trailer_now = (v_s5 && trl_here_s5) ? trailer_s5 : trailer_q;
  assign crc_now = crc_here_s5 ? crc_s5 : crc_q;

  // The section length must be exactly the head, both lists and the trailer
  assign entry_total = 18'(head0_now[31:16]) + 18'(head1_now[15:0]) + 18'd3;
  assign pass_now = !bad_now && !empty_s5 && (crc_now == trailer_now) &&
                    (head1_now[31:16] == '0) && (entry_total == 18'(words_s5));

  assign list_wr_en = list_valid_s5 && (words_base < (LIST_AW + 1)'(LIST_WORDS));
  assign list_wr_word = LIST_AW'(words_base);
  assign list_wr_data = list_word_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      words_q   <= '0;
      bad_q     <= 1'b0;
      head0_q   <= '0;
      head1_q   <= '0;
      named_q   <= 1'b0;
      trailer_q <= '0;
      crc_q     <= '0;
    end else begin
      if (v_s5) begin
        count_q   <= count_now;
        words_q   <= words_base + (LIST_AW + 1)'(list_wr_en);
        bad_q     <= bad_now;
        head0_q   <= head0_now;
        head1_q   <= head1_now;
        named_q   <= named_now;
        trailer_q <= trailer_now;
      end
      if (crc_here_s5) begin
        crc_q <= crc_s5;
      end
    end
  end

  assign start        = v_s5 && start_s5;
  assign range_push   = push_s5;
  assign range_beat   = range_s5;
  assign range_origin = origin_word_s5;

  assign done         = v_s5 && end_s5;
  assign done_pass    = pass_now;
  assign done_named   = named_now;
  assign done_num     = head0_now[15:0];
  assign done_count   = count_now;
  assign done_words   = words_base + (LIST_AW + 1)'(list_wr_en);

endmodule
