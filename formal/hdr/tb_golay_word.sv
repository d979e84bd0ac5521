// Every received word through the Golay word checker, with a random message.
module tb_golay_word;

  localparam int unsigned WORD_W = 24;
  localparam int unsigned WORDS = 1 << WORD_W;
  // Words within three bits of a codeword: 4096 spheres of 1 + 24 + 276 + 2024
  localparam int unsigned SPHERE_WORDS = 4096 * 2325;
  localparam int unsigned DEC_LAT = 2;

  logic                     clk;
  logic                     rst_n;
  logic        [      11:0] msg;
  logic        [WORD_W-1:0] error;
  logic        [WORD_W-1:0] recv;
  logic        [WORD_W-1:0] sent;
  int unsigned              accepted;
  int unsigned              checked;
  int unsigned              corrected;  // error of three bits or less
  int unsigned              rejected;  // error of exactly four bits

  bnh_golay_word_fv u_fv (
      .clk  (clk),
      .rst_n(rst_n),
      .msg  (msg),
      .error(error)
  );

  bnh_golay_enc u_enc (
      .msg (msg),
      .word(sent)
  );

  assign error = sent ^ recv;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // SWEEP
  // The error is chosen so that the decoder sees every received word once.
  // The checker's properties hold for each, and only sphere words are
  // accepted, so the accepted count shows that every word within three bits
  // of a codeword is accepted.
  initial begin
    rst_n     = 1'b0;
    recv      = '0;
    msg       = '0;
    accepted  = 0;
    checked   = 0;
    corrected = 0;
    rejected  = 0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned word = 0; word < WORDS; word++) begin
      @(negedge clk);
      recv = WORD_W'(word);
      // Half the words take their own message half, so the error sits in the
      // parity half and is often small enough to be corrected
      msg  = word[0] ? 12'($urandom) : recv[23:12];
    end
    repeat (DEC_LAT + 1) @(negedge clk);
    $display(
        "tb_golay_word: %0d of %0d received words accepted, %0d corrections and %0d rejections checked",
        accepted, checked, corrected, rejected);
    if (checked != WORDS || accepted != SPHERE_WORDS || corrected == 0 || rejected == 0) begin
      $error("tb_golay_word: expected %0d accepted words", SPHERE_WORDS);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (u_fv.filled && checked < WORDS) begin
      checked <= checked + 1;
      if (u_fv.dec_ok) begin
        accepted <= accepted + 1;
      end
      if (u_fv.error_weight <= 5'd3) begin
        corrected <= corrected + 1;
      end
      if (u_fv.error_weight == 5'd4) begin
        rejected <= rejected + 1;
      end
    end
  end

endmodule
