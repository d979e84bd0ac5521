// Header code encoder: fields, CRC-16 and ten interleaved Golay words.
module bnh_hdr_enc
  import bnh_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [ HDR_FIELD_W-1:0] in_fields,
    output logic                    out_valid,
    output logic [CODE_BLOCK_W-1:0] out_block
);

  localparam int unsigned WORD_W = 24;
  localparam int unsigned MSG_W = 12;

  logic [   HDR_CRC_W-1:0]             crc;
  logic [  HDR_INFO_W-1:0]             info;
  logic [ GOLAY_WORDS-1:0][WORD_W-1:0] words;
  logic [CODE_BLOCK_W-1:0]             block;

  // CRC AND WORDS
  bnh_hdr_crc u_crc (
      .fields(in_fields),
      .crc   (crc)
  );

  assign info = {crc, in_fields};

  for (genvar w = 0; w < GOLAY_WORDS; w++) begin : g_word
    bnh_golay_enc u_golay_enc (
        .msg (info[MSG_W*w+:MSG_W]),
        .word(words[w])
    );
  end

  // INTERLEAVE
  always_comb begin
    block = '0;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      for (int j = 0; j < WORD_W; j++) begin
        block[GOLAY_WORDS*j+w] = words[w][j];
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_block <= block;
    end
  end

endmodule
