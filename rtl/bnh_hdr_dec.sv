// Header code decoder: ten Golay words, then the CRC-16 check.
module bnh_hdr_dec
  import bnh_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [CODE_BLOCK_W-1:0] in_block,
    output logic                    out_valid,
    output logic [ HDR_FIELD_W-1:0] out_fields,
    output logic                    out_ok,
    output logic [             5:0] out_bits_corrected
);

  localparam int unsigned WORD_W = 24;
  localparam int unsigned MSG_W = 12;
  localparam int unsigned COUNT_W = 6;

  // VALID PIPELINE
  logic syn_valid;
  logic fix_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
      fix_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      syn_valid <= in_valid;
      fix_valid <= syn_valid;
      out_valid <= fix_valid;
    end
  end

  // DEINTERLEAVE AND WORD DECODERS
  logic [GOLAY_WORDS-1:0][WORD_W-1:0] words;
  logic [ HDR_INFO_W-1:0]             info_fix;
  logic [GOLAY_WORDS-1:0]             word_ok_fix;
  logic [GOLAY_WORDS-1:0][       1:0] word_count_fix;

  always_comb begin
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      for (int j = 0; j < WORD_W; j++) begin
        words[w][j] = in_block[GOLAY_WORDS*j+w];
      end
    end
  end

  for (genvar w = 0; w < GOLAY_WORDS; w++) begin : g_word
    bnh_golay_dec u_golay_dec (
        .clk      (clk),
        .syn_en   (in_valid),
        .fix_en   (syn_valid),
        .in_word  (words[w]),
        .out_msg  (info_fix[MSG_W*w+:MSG_W]),
        .out_ok   (word_ok_fix[w]),
        .out_count(word_count_fix[w])
    );
  end

  // CRC CHECK
  logic [HDR_CRC_W-1:0] crc_fix;
  logic [  COUNT_W-1:0] count_fix;

  bnh_hdr_crc u_crc (
      .fields(info_fix[HDR_FIELD_W-1:0]),
      .crc   (crc_fix)
  );

  always_comb begin
    count_fix = '0;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      count_fix = count_fix + COUNT_W'(word_count_fix[w]);
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (fix_valid) begin
      out_fields         <= info_fix[HDR_FIELD_W-1:0];
      out_ok             <= (&word_ok_fix) && (crc_fix == info_fix[HDR_INFO_W-1:HDR_FIELD_W]);
      out_bits_corrected <= count_fix;
    end
  end

endmodule
