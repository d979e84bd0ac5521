// Request section framing: the section's words from word 0 with their classes, and its CRC-32.
module bnh_harq_tx_frame
  import bnh_pkg::*;
#(
    parameter int unsigned BLK_IDX_W = 9,
    localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4,
    localparam int unsigned REQ_WORD_W = 14  // region word offsets, bytes / 4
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

    // One beat of section words from word 0, as tokens of the request
    output logic                  v_s3,
    output logic                  start_s3,
    output logic                  end_s3,
    output logic                  bad_s3,
    output logic                  empty_s3,
    output logic [    BEAT_W-1:0] data_s3,
    output logic [BEAT_WORDS-1:0] blk_mask_s3,
    output logic [BEAT_WORDS-1:0] rng_mask_s3,
    output logic [BEAT_WORDS-1:0] rng_first_s3,   // the first range entry of the request
    output logic                  head0_here_s3,
    output logic                  head1_here_s3,
    output logic [          31:0] head1_s3,
    output logic                  trl_here_s3,
    output logic [          31:0] trailer_s3,
    output logic [REQ_WORD_W-1:0] words_s3,       // section words
    output logic                  named_s3,       // the request names srv_num
    output logic [   BLK_IDX_W:0] limit_s3,       // blocks with stored values

    // CRC of the bytes before the trailer, while their last beat is in stage 3
    output logic        crc_valid_s3,
    output logic [31:0] crc_s3
);

  localparam int unsigned BEAT_IDX_W = REQ_WORD_W - 3;  // region beats up to the request's end
  localparam int unsigned POS_W = 16;

  typedef logic [BEAT_WORDS-1:0][31:0] beat_words_t;

  // Bits below x, x from 0 to 16
  function automatic logic [BEAT_WORDS-1:0] below(logic [4:0] x);
    logic [BEAT_WORDS-1:0] mask;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      mask[k] = 5'(k) < x;
    end
    return mask;
  endfunction

  function automatic logic [4:0] clamp_words(logic signed [17:0] x);
    if (x < 0) begin
      return 5'd0;
    end
    if (x > 18'sd16) begin
      return 5'd16;
    end
    return x[4:0];
  endfunction

  // REGION CONTEXT
  logic                  ctx_open;  // words or the end of the request still to come
  logic [REQ_WORD_W-1:0] ctx_first_word;  // region word of the section's first word
  logic [  REQ_WORD_W:0] ctx_end_word;
  logic [REQ_WORD_W-1:0] ctx_words;  // section words
  logic [BEAT_IDX_W-1:0] ctx_beat;

  logic                  hdr_ours;
  logic                  hdr_empty;
  logic                  hdr_bad_len;
  logic [REQ_WORD_W-1:0] hdr_first_word;
  logic [REQ_WORD_W-1:0] hdr_words;
  logic                  open_now;
  logic [REQ_WORD_W-1:0] first_word_now;
  logic [  REQ_WORD_W:0] end_word_now;
  logic [REQ_WORD_W-1:0] words_now;
  logic [BEAT_IDX_W-1:0] beat_now;
  logic [     POS_W-1:0] beat_pos;
  logic [     POS_W-1:0] start_pos;
  logic [     POS_W-1:0] end_pos;
  logic                  start_tok;
  logic                  quick_end;
  logic                  hit_now;
  logic                  ends_now;
  logic                  cut_now;
  logic [           3:0] lo_now;
  logic [           4:0] hi_now;
  logic [REQ_WORD_W-1:0] base_now;

  assign hdr_ours = !clr && ((region_hdr.btype == BURST_DATA) ||
                             (region_hdr.btype == BURST_ACK_REQ)) && (region_hdr.epoch == epoch);
  assign hdr_first_word = region_hdr.ack_len[15:2];
  assign hdr_words = region_hdr.req_len[15:2];
  assign hdr_empty = region_hdr.req_len == '0;
  assign hdr_bad_len = (region_hdr.ack_len[1:0] != '0) || (region_hdr.req_len[1:0] != '0) ||
                       (!hdr_empty && (region_hdr.req_len < 16'(REQ_HEAD_BYTES + CRC32_BYTES)));

  assign open_now = in_first ? (hdr_ours && !hdr_empty && !hdr_bad_len) : ctx_open;
  assign first_word_now = in_first ? hdr_first_word : ctx_first_word;
  assign end_word_now = in_first ? ({1'b0, hdr_first_word} + {1'b0, hdr_words}) : ctx_end_word;
  assign words_now = in_first ? hdr_words : ctx_words;
  assign beat_now = in_first ? '0 : ctx_beat;

  assign beat_pos = POS_W'({beat_now, 4'b0000});
  assign start_pos = POS_W'(first_word_now);
  assign end_pos = POS_W'(end_word_now);

  assign start_tok = in_valid && in_first && hdr_ours;
  assign quick_end = start_tok && (hdr_empty || hdr_bad_len);
  assign hit_now = in_valid && open_now && (start_pos < beat_pos + POS_W'(BEAT_WORDS)) &&
                   (end_pos > beat_pos);
  assign ends_now = hit_now && (end_pos <= beat_pos + POS_W'(BEAT_WORDS));
  assign cut_now = in_valid && open_now && in_last && !ends_now;
  assign lo_now = (start_pos > beat_pos) ? first_word_now[3:0] : 4'd0;
  assign hi_now = (end_pos < beat_pos + POS_W'(BEAT_WORDS)) ? {1'b0, end_word_now[3:0]} : 5'd16;
  assign base_now = (start_pos >= beat_pos) ? '0 : REQ_WORD_W'(beat_pos - start_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open       <= 1'b0;
      ctx_first_word <= '0;
      ctx_end_word   <= '0;
      ctx_words      <= '0;
      ctx_beat       <= '0;
    end else if (clr) begin
      ctx_open <= 1'b0;
    end else if (in_valid) begin
      if (in_first) begin
        ctx_first_word <= hdr_first_word;
        ctx_end_word   <= end_word_now;
        ctx_words      <= hdr_words;
      end
      ctx_open <= open_now && !ends_now && !in_last;
      if (open_now) begin
        ctx_beat <= beat_now + BEAT_IDX_W'(1);
      end
    end
  end

  // STAGE 1: WORDS OF THE SECTION IN THIS BEAT
  logic                  v_s1;
  logic                  start_s1;
  logic                  hit_s1;
  logic                  end_s1;
  logic                  bad_s1;
  logic                  empty_s1;
  logic [           3:0] lo_s1;
  logic [           4:0] n_s1;
  logic [REQ_WORD_W-1:0] base_s1;
  logic [REQ_WORD_W-1:0] words_s1;
  logic [    BEAT_W-1:0] data_s1;
  logic [BEAT_BYTES-1:0] fail_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s1     <= 1'b0;
      start_s1 <= 1'b0;
      hit_s1   <= 1'b0;
      end_s1   <= 1'b0;
      bad_s1   <= 1'b0;
      empty_s1 <= 1'b0;
    end else begin
      v_s1     <= !clr && (start_tok || hit_now || cut_now);
      start_s1 <= !clr && start_tok;
      hit_s1   <= !clr && hit_now;
      end_s1   <= !clr && (ends_now || cut_now || quick_end);
      bad_s1   <= cut_now || (quick_end && hdr_bad_len);
      empty_s1 <= quick_end && hdr_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (start_tok || hit_now || cut_now) begin
      lo_s1    <= lo_now;
      n_s1     <= hi_now - {1'b0, lo_now};
      base_s1  <= base_now;
      words_s1 <= words_now;
      data_s1  <= in_data;
      fail_s1  <= in_fail;
    end
  end

  assign opened = start_s1;

  // STAGE 2: SECTION WORDS FROM WORD 0, CRC AND CLASSES
  logic                         v_s2;
  logic                         start_s2;
  logic                         hit_s2;
  logic                         end_s2;
  logic                         bad_s2;
  logic                         empty_s2;
  logic        [           4:0] n_s2;
  logic        [REQ_WORD_W-1:0] base_s2;
  logic        [REQ_WORD_W-1:0] words_s2;
  beat_words_t                  data_s2;
  logic        [BEAT_BYTES-1:0] fail_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s2     <= 1'b0;
      start_s2 <= 1'b0;
      hit_s2   <= 1'b0;
      end_s2   <= 1'b0;
      bad_s2   <= 1'b0;
      empty_s2 <= 1'b0;
    end else begin
      v_s2     <= v_s1 && !clr;
      start_s2 <= start_s1 && !clr;
      hit_s2   <= hit_s1 && !clr;
      end_s2   <= end_s1 && !clr;
      bad_s2   <= bad_s1;
      empty_s2 <= empty_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (v_s1) begin
      n_s2     <= n_s1;
      base_s2  <= base_s1;
      words_s2 <= words_s1;
      data_s2  <= data_s1 >> {lo_s1, 5'b00000};
      fail_s2  <= fail_s1 >> {lo_s1, 2'b00};
    end
  end

  logic                         head0_here_s2;
  logic                         head1_here_s2;
  logic        [          31:0] head1_s2;
  logic        [          15:0] blocks_now_s2;
  logic        [          15:0] blocks_q_s2;  // B of the request in this stage
  logic        [           1:0] blk_start_s2;
  logic signed [          17:0] blk_end_s2;
  logic signed [          17:0] trl_s2;
  logic        [           4:0] blk_end_clamp_s2;
  logic        [           4:0] trl_clamp_s2;
  logic        [           4:0] rng_start_s2;
  logic        [BEAT_WORDS-1:0] nmask_s2;
  logic        [BEAT_WORDS-1:0] blk_mask_s2;
  logic        [BEAT_WORDS-1:0] rng_mask_s2;
  logic        [BEAT_WORDS-1:0] rng_first_s2;
  logic                         trl_here_s2;
  logic        [          31:0] trailer_s2;
  logic        [BEAT_BYTES-1:0] byte_mask_s2;
  logic                         fail_here_s2;
  logic                         named_s2;
  logic                         crc_valid_s2;
  logic                         crc_last_s2;

  assign head0_here_s2 = hit_s2 && (base_s2 == '0);
  assign head1_here_s2 = hit_s2 && (((base_s2 == '0) && (n_s2 >= 5'd2)) ||
                                    (base_s2 == REQ_WORD_W'(1)));
  assign head1_s2 = (base_s2 == '0) ? data_s2[1] : data_s2[0];
  assign blocks_now_s2 = head0_here_s2 ? data_s2[0][31:16] : blocks_q_s2;

  // Word classes relative to this beat: head, block entries, range entries, trailer
  assign blk_start_s2 = (base_s2 >= REQ_WORD_W'(2)) ? 2'd0 : 2'(2'd2 - 2'(base_s2));
  assign blk_end_s2 = 18'sd2 + $signed({2'b00, blocks_now_s2}) - $signed({4'b0000, base_s2});
  assign trl_s2 = $signed({4'b0000, words_s2}) - 18'sd1 - $signed({4'b0000, base_s2});
  assign blk_end_clamp_s2 = clamp_words(blk_end_s2);
  assign trl_clamp_s2 = clamp_words(trl_s2);
  assign rng_start_s2 = (blk_end_clamp_s2 > {3'b000, blk_start_s2}) ? blk_end_clamp_s2 :
                                                                     {3'b000, blk_start_s2};
  assign nmask_s2 = hit_s2 ? below(n_s2) : '0;
  assign blk_mask_s2 = below(
      blk_end_clamp_s2
  ) & ~below(
      {3'b000, blk_start_s2}
  ) & below(
      trl_clamp_s2
  ) & nmask_s2;
  assign rng_mask_s2 = below(trl_clamp_s2) & ~below(rng_start_s2) & nmask_s2;
  assign rng_first_s2 = ((blk_end_s2 >= 0) && (blk_end_s2 < 18'sd16)) ?
                        (rng_mask_s2 & (BEAT_WORDS'(1) << blk_end_s2[3:0])) : '0;

  assign trl_here_s2 = hit_s2 && (trl_s2 >= 0) && (trl_s2 < $signed({13'b0, n_s2}));
  assign trailer_s2 = data_s2[trl_s2[3:0]];

  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      byte_mask_s2[b] = nmask_s2[b/4];
    end
  end

  assign fail_here_s2 = |(fail_s2 & byte_mask_s2);
  assign named_s2 = srv_ok && (data_s2[0][15:0] == srv_num);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_q_s2 <= '0;
    end else if (head0_here_s2) begin
      blocks_q_s2 <= blocks_now_s2;
    end
  end

  // Every byte before the trailer
  assign crc_valid_s2 = hit_s2 && (trl_s2 > 0);
  assign crc_last_s2  = crc_valid_s2 && (trl_s2 <= $signed({13'b0, n_s2}));

  logic        crc_out_valid;
  logic [31:0] crc_out;

  assign crc_valid_s3 = crc_out_valid;
  assign crc_s3       = crc_out;

  bnh_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_valid_s2),
      .in_first (base_s2 == '0),
      .in_last  (crc_last_s2),
      .in_data  (data_s2),
      .in_bytes ({(trl_clamp_s2 > n_s2) ? n_s2 : trl_clamp_s2, 2'b00}),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // STAGE 3 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s3     <= 1'b0;
      start_s3 <= 1'b0;
      end_s3   <= 1'b0;
      bad_s3   <= 1'b0;
      empty_s3 <= 1'b0;
      named_s3 <= 1'b0;
      limit_s3 <= '0;
    end else begin
      v_s3     <= v_s2 && !clr;
      start_s3 <= start_s2 && !clr;
      end_s3   <= end_s2 && !clr;
      bad_s3   <= bad_s2 || fail_here_s2;
      empty_s3 <= empty_s2;
      if (head0_here_s2) begin
        named_s3 <= named_s2;
        limit_s3 <= named_s2 ? srv_blocks : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (v_s2) begin
      data_s3       <= data_s2;
      blk_mask_s3   <= blk_mask_s2;
      rng_mask_s3   <= rng_mask_s2;
      rng_first_s3  <= rng_first_s2;
      head0_here_s3 <= head0_here_s2;
      head1_here_s3 <= head1_here_s2;
      head1_s3      <= head1_s2;
      trl_here_s3   <= trl_here_s2;
      trailer_s3    <= trailer_s2;
      words_s3      <= words_s2;
    end
  end

endmodule
