// Extended Golay (24,12) decoder for one word: syndromes, then weight tests.
module bnh_golay_dec (
    input  logic        clk,
    input  logic        syn_en,    // load the syndrome stage
    input  logic        fix_en,    // load the correction stage
    input  logic [23:0] in_word,
    output logic [11:0] out_msg,
    output logic        out_ok,    // at most three errors found
    output logic [ 1:0] out_count  // bits corrected
);

  localparam int unsigned MSG_W = 12;
  localparam int unsigned WEIGHT_W = 4;
  localparam logic [MSG_W-1:0] GEN_POLY = 12'hC75;

  typedef logic [MSG_W-1:0][MSG_W-1:0] matrix_t;

  // CONSTANT TABLES
  function automatic logic [MSG_W-1:0] parity_of(logic [MSG_W-1:0] msg);
    logic [22:0] remainder;
    remainder = {msg, 11'd0};
    for (int degree = 22; degree >= 11; degree--) begin
      if (remainder[degree]) begin
        remainder[degree-:12] = remainder[degree-:12] ^ GEN_POLY;
      end
    end
    return {remainder[10:0], ^{msg, remainder[10:0]}};
  endfunction

  function automatic matrix_t parity_rows();
    matrix_t rows;
    for (int i = 0; i < MSG_W; i++) begin
      rows[i] = parity_of(MSG_W'(1) << i);
    end
    return rows;
  endfunction

  function automatic matrix_t transpose(matrix_t rows);
    matrix_t cols;
    for (int i = 0; i < MSG_W; i++) begin
      for (int k = 0; k < MSG_W; k++) begin
        cols[k][i] = rows[i][k];
      end
    end
    return cols;
  endfunction

  function automatic logic [WEIGHT_W-1:0] weight_of(logic [MSG_W-1:0] value);
    logic [WEIGHT_W-1:0] weight;
    weight = '0;
    for (int i = 0; i < MSG_W; i++) begin
      weight = weight + WEIGHT_W'(value[i]);
    end
    return weight;
  endfunction

  // The code is self-dual, so the parity matrix is orthogonal and its
  // transpose maps the syndrome onto the message half.
  localparam matrix_t PARITY = parity_rows();
  localparam matrix_t PARITY_T = transpose(PARITY);

  // SYNDROME STAGE
  logic [MSG_W-1:0] recv_msg;
  logic [MSG_W-1:0] recv_parity;
  // Upper half of the re-encoded word repeats the message
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     23:0] reencoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MSG_W-1:0] syndrome;
  logic [MSG_W-1:0] syndrome_t;
  logic [MSG_W-1:0] msg_s1;
  logic [MSG_W-1:0] syndrome_s1;
  logic [MSG_W-1:0] syndrome_t_s1;

  assign recv_msg    = in_word[23:12];
  assign recv_parity = in_word[11:0];

  bnh_golay_enc u_golay_enc (
      .msg (recv_msg),
      .word(reencoded)
  );

  assign syndrome = reencoded[11:0] ^ recv_parity;

  always_comb begin
    syndrome_t = recv_msg;
    for (int k = 0; k < MSG_W; k++) begin
      if (recv_parity[k]) begin
        syndrome_t = syndrome_t ^ PARITY_T[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (syn_en) begin
      msg_s1        <= recv_msg;
      syndrome_s1   <= syndrome;
      syndrome_t_s1 <= syndrome_t;
    end
  end

  // WEIGHT TESTS
  // Every pattern that passes a test has weight three or less and the
  // received syndrome. Two such patterns differ by a codeword of weight six or
  // less, so they are equal, and the hits are merged with a plain OR.
  logic [WEIGHT_W-1:0]               parity_weight;
  logic [WEIGHT_W-1:0]               msg_weight;
  logic [   MSG_W-1:0][WEIGHT_W-1:0] row_weight;
  logic [   MSG_W-1:0][WEIGHT_W-1:0] col_weight;
  logic                              parity_hit;
  logic                              msg_hit;
  logic [   MSG_W-1:0]               row_hit;
  logic [   MSG_W-1:0]               col_hit;
  logic [   MSG_W-1:0]               msg_error;
  logic [         1:0]               count;
  logic                              word_ok;

  always_comb begin
    parity_weight = weight_of(syndrome_s1);
    msg_weight    = weight_of(syndrome_t_s1);
    parity_hit    = parity_weight <= WEIGHT_W'(3);
    msg_hit       = msg_weight <= WEIGHT_W'(3);
    for (int i = 0; i < MSG_W; i++) begin
      row_weight[i] = weight_of(syndrome_s1 ^ PARITY[i]);
      col_weight[i] = weight_of(syndrome_t_s1 ^ PARITY_T[i]);
      row_hit[i]    = row_weight[i] <= WEIGHT_W'(2);
      col_hit[i]    = col_weight[i] <= WEIGHT_W'(2);
    end
  end

  // ERROR PATTERN
  always_comb begin
    msg_error = row_hit;
    count     = '0;
    if (parity_hit) begin
      count = count | parity_weight[1:0];
    end
    if (msg_hit) begin
      msg_error = msg_error | syndrome_t_s1;
      count     = count | msg_weight[1:0];
    end
    for (int i = 0; i < MSG_W; i++) begin
      if (row_hit[i]) begin
        count = count | (row_weight[i][1:0] + 2'd1);
      end
      if (col_hit[i]) begin
        msg_error = msg_error | (syndrome_t_s1 ^ PARITY_T[i]);
        count     = count | (col_weight[i][1:0] + 2'd1);
      end
    end
    word_ok = parity_hit | msg_hit | (|row_hit) | (|col_hit);
  end

  // CORRECTION STAGE
  always_ff @(posedge clk) begin
    if (fix_en) begin
      out_msg   <= msg_s1 ^ msg_error;
      out_ok    <= word_ok;
      out_count <= count;
    end
  end

endmodule
