// One Golay word through its decoder, with any error pattern, for the proof.
module bnh_golay_word_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] msg,
    input logic [23:0] error
);

  localparam int unsigned WORD_W = 24;
  localparam int unsigned MSG_W = 12;
  localparam int unsigned WEIGHT_W = 5;
  localparam int unsigned DEC_LAT = 2;

  function automatic logic [WEIGHT_W-1:0] weight_of(logic [WORD_W-1:0] value);
    logic [WEIGHT_W-1:0] weight;
    weight = '0;
    for (int j = 0; j < WORD_W; j++) begin
      weight = weight + WEIGHT_W'(value[j]);
    end
    return weight;
  endfunction

  // WORD UNDER TEST
  logic [WORD_W-1:0] sent;
  logic [WORD_W-1:0] recv;
  logic [ MSG_W-1:0] dec_msg;
  logic              dec_ok;
  logic [       1:0] dec_count;
  logic [WORD_W-1:0] reenc;

  bnh_golay_enc u_enc (
      .msg (msg),
      .word(sent)
  );

  assign recv = sent ^ error;

  bnh_golay_dec u_dec (
      .clk      (clk),
      .syn_en   (1'b1),
      .fix_en   (1'b1),
      .in_word  (recv),
      .out_msg  (dec_msg),
      .out_ok   (dec_ok),
      .out_count(dec_count)
  );

  bnh_golay_enc u_reenc (
      .msg (dec_msg),
      .word(reenc)
  );

  // EXPECTED VALUES
  logic [ DEC_LAT-1:0][ MSG_W-1:0] msg_pipe;
  logic [ DEC_LAT-1:0][WORD_W-1:0] recv_pipe;
  logic [WEIGHT_W-1:0]             error_weight;
  logic [WEIGHT_W-1:0]             reenc_dist;

  always_ff @(posedge clk) begin
    msg_pipe  <= {msg_pipe[0], msg};
    recv_pipe <= {recv_pipe[0], recv};
  end

  assign error_weight = weight_of(recv_pipe[DEC_LAT-1] ^ sent_of(msg_pipe[DEC_LAT-1]));
  assign reenc_dist   = weight_of(reenc ^ recv_pipe[DEC_LAT-1]);

  function automatic logic [WORD_W-1:0] sent_of(logic [MSG_W-1:0] value);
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

  // PROOF
  logic [1:0] age;  // pipeline filled once age reaches DEC_LAT
  logic       filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!filled) begin
      age <= age + 2'd1;
    end
  end

`ifdef FORMAL
  logic started;

  // Formal start state only; the harness is never synthesized
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end
`endif

  assign filled = (age == 2'(DEC_LAT));

  // At most three errors: corrected, with the count of bits flipped
  correct_a :
  assert property (@(posedge clk) !filled || !(error_weight <= WEIGHT_W'(3))
                   || (dec_ok && dec_msg == msg_pipe[DEC_LAT-1]
                       && WEIGHT_W'(dec_count) == error_weight));
  // Exactly four errors: rejected
  detect_a :
  assert property (@(posedge clk) !filled || !(error_weight == WEIGHT_W'(4)) || !dec_ok);
  // Any word accepted lies within three bits of a codeword, and the count is
  // that distance
  sound_a :
  assert property (@(posedge clk) !filled || !dec_ok
                   || (reenc_dist <= WEIGHT_W'(3) && WEIGHT_W'(dec_count) == reenc_dist));

endmodule
