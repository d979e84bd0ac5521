// Header code round trip with injected bit errors, checked by the proof.
module bnh_hdr_code_fv
  import bnh_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic [ HDR_FIELD_W-1:0] in_fields,
    input logic [CODE_BLOCK_W-1:0] error
);

  localparam int unsigned WORD_W = 24;
  localparam int unsigned WEIGHT_W = 5;
  localparam int unsigned TOTAL_W = 8;

  // CODE UNDER TEST
  logic                    enc_valid;
  logic [CODE_BLOCK_W-1:0] enc_block;
  logic [CODE_BLOCK_W-1:0] recv_block;
  logic                    dec_valid;
  logic [ HDR_FIELD_W-1:0] dec_fields;
  logic                    dec_ok;
  logic [             5:0] dec_bits;

  bnh_hdr_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_fields(in_fields),
      .out_valid(enc_valid),
      .out_block(enc_block)
  );

  assign recv_block = enc_block ^ error;

  bnh_hdr_dec u_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (enc_valid),
      .in_block          (recv_block),
      .out_valid         (dec_valid),
      .out_fields        (dec_fields),
      .out_ok            (dec_ok),
      .out_bits_corrected(dec_bits)
  );

  // ERROR WEIGHTS PER WORD
  logic [GOLAY_WORDS-1:0][WEIGHT_W-1:0] word_weight;
  logic [    TOTAL_W-1:0]               error_total;
  logic                                 error_le3;  // at most three errors in every word
  logic                                 error_four;  // at most four everywhere, four in one word

  always_comb begin
    error_total = '0;
    error_le3   = 1'b1;
    error_four  = 1'b0;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      word_weight[w] = '0;
      for (int j = 0; j < WORD_W; j++) begin
        word_weight[w] = word_weight[w] + WEIGHT_W'(error[GOLAY_WORDS*j+w]);
      end
      error_total = error_total + TOTAL_W'(word_weight[w]);
      error_le3   = error_le3 && (word_weight[w] <= WEIGHT_W'(3));
      error_four  = error_four || (word_weight[w] == WEIGHT_W'(4));
    end
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      error_four = error_four && (word_weight[w] <= WEIGHT_W'(4));
    end
  end

`ifdef FORMAL
  localparam int unsigned DEC_LAT = HDR_DEC_LAT;

  // EXPECTED VALUES
  logic [  DEC_LAT:0][HDR_FIELD_W-1:0] fields_pipe;
  logic [DEC_LAT-1:0]                  le3_pipe;
  logic [DEC_LAT-1:0]                  four_pipe;
  logic [DEC_LAT-1:0][    TOTAL_W-1:0] total_pipe;

  always_ff @(posedge clk) begin
    fields_pipe <= {fields_pipe[DEC_LAT-1:0], in_fields};
    le3_pipe    <= {le3_pipe[DEC_LAT-2:0], error_le3};
    four_pipe   <= {four_pipe[DEC_LAT-2:0], error_four};
    total_pipe  <= {total_pipe[DEC_LAT-2:0], error_total};
  end

  // PROOF
  logic expect_good;
  logic expect_reject;
  logic good_ok;
  logic reject_ok;

  assign expect_good = dec_valid && le3_pipe[DEC_LAT-1];
  assign expect_reject = dec_valid && four_pipe[DEC_LAT-1];
  assign good_ok = dec_ok && (dec_fields == fields_pipe[DEC_LAT])
                   && (TOTAL_W'(dec_bits) == total_pipe[DEC_LAT-1]);
  assign reject_ok = !dec_ok;

  logic started;

  // Formal start state only; the harness is never synthesized
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

`ifdef HDR_SPLIT
  // ENCODED WORDS
  // Task encoder proves that every Golay word of the encoder's block is a
  // codeword, and task header assumes it.
  function automatic logic [WORD_W-1:0] codeword_of(logic [11:0] value);
    logic [22:0] remainder;
    logic [WORD_W-1:0] word;
    remainder = {value, 11'd0};
    for (int degree = 22; degree >= 11; degree--) begin
      if (remainder[degree]) begin
        remainder[degree-:12] = remainder[degree-:12] ^ 12'hC75;
      end
    end
    word = {value, remainder[10:0], 1'b0};
    return {word[23:1], ^word};
  endfunction

  function automatic logic [WEIGHT_W-1:0] weight_of(logic [WORD_W-1:0] value);
    logic [WEIGHT_W-1:0] weight;
    weight = '0;
    for (int j = 0; j < WORD_W; j++) begin
      weight = weight + WEIGHT_W'(value[j]);
    end
    return weight;
  endfunction

  logic [GOLAY_WORDS-1:0][WORD_W-1:0] sent_word;
  logic [GOLAY_WORDS-1:0]             sent_is_codeword;

  always_comb begin
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      for (int j = 0; j < WORD_W; j++) begin
        sent_word[w][j] = enc_block[GOLAY_WORDS*j+w];
      end
      sent_is_codeword[w] = (sent_word[w] == codeword_of(sent_word[w][23:12]));
    end
  end

`ifdef WORD_CONTRACT
  always_comb begin
    if (started && enc_valid) begin
      assume (&sent_is_codeword);
    end
  end

  // WORD DECODER CONTRACT
  // The proof cuts the outputs of the ten word decoders and assumes what the
  // exhaustive simulation of the word decoder shows for every received word
  // and every codeword c: within three bits of c it returns c's message and
  // the distance, at exactly four bits it refuses the word. Here c is the
  // codeword the encoder sent in word w, and the distance is taken from the
  // word that the decoder instance really received.
  localparam int unsigned FIX_LAT = 2;  // block in to word decoder outputs

  for (genvar w = 0; w < GOLAY_WORDS; w++) begin : g_contract
    logic [ FIX_LAT-1:0][WORD_W-1:0] sent_pipe;
    logic [ FIX_LAT-1:0][WORD_W-1:0] recv_pipe;
    logic [WEIGHT_W-1:0]             distance;

    always_ff @(posedge clk) begin
      sent_pipe <= {sent_pipe[0], sent_word[w]};
      recv_pipe <= {recv_pipe[0], u_dec.g_word[w].u_golay_dec.in_word};
    end

    assign distance = weight_of(recv_pipe[FIX_LAT-1] ^ sent_pipe[FIX_LAT-1]);

    always_comb begin
      if (u_dec.fix_valid && distance <= WEIGHT_W'(3)) begin
        assume (u_dec.g_word[w].u_golay_dec.out_ok
                && u_dec.g_word[w].u_golay_dec.out_msg == sent_pipe[FIX_LAT-1][23:12]
                && WEIGHT_W'(u_dec.g_word[w].u_golay_dec.out_count) == distance);
      end
      if (u_dec.fix_valid && distance == WEIGHT_W'(4)) begin
        assume (!u_dec.g_word[w].u_golay_dec.out_ok);
      end
    end
  end
`else
  codeword_a :
  assert property (@(posedge clk) !enc_valid || (&sent_is_codeword));
`endif
`endif

  // PROPERTIES
  correct_a :
  assert property (@(posedge clk) !expect_good || good_ok);
  detect_a :
  assert property (@(posedge clk) !expect_reject || reject_ok);

  always_comb begin
    cover (expect_good && error_total == TOTAL_W'(30));
    cover (expect_reject && dec_valid);
  end
`endif

endmodule
