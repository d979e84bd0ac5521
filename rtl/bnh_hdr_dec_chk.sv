// Assertions on the header code decoder: latency and a re-encode of every good result.
module bnh_hdr_dec_chk
  import bnh_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic [CODE_BLOCK_W-1:0] in_block,
    input logic                    out_valid,
    input logic [ HDR_FIELD_W-1:0] out_fields,
    input logic                    out_ok,
    input logic [             5:0] out_bits_corrected
);

  localparam int unsigned WORD_W = 24;
  localparam int unsigned WEIGHT_W = 5;
  localparam int unsigned CHECK_LAT = HDR_DEC_LAT + HDR_ENC_LAT;

  // The checks start once every $past reaches past the reset. They are also
  // off while rst_n is low: a reset that is low from power-up has no edge, so
  // the age keeps its power-up value until the first clock edge.
  logic [2:0] age;
  logic       aged;
  logic       armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!aged) begin
      age <= age + 3'd1;
    end
  end

  assign aged  = (age == '1);
  assign armed = rst_n && aged;

  // RE-ENCODE
  logic                                      reenc_valid;
  logic [CODE_BLOCK_W-1:0]                   reenc_block;
  logic [   CHECK_LAT-1:0][CODE_BLOCK_W-1:0] block_pipe;
  logic [CODE_BLOCK_W-1:0]                   diff;
  logic [ GOLAY_WORDS-1:0][    WEIGHT_W-1:0] word_dist;
  logic [             6:0]                   total_dist;
  logic                                      within_three;
  logic                                      ok_q;
  logic [             5:0]                   bits_q;

  bnh_hdr_enc u_reenc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_fields(out_fields),
      .out_valid(reenc_valid),
      .out_block(reenc_block)
  );

  always_ff @(posedge clk) begin
    block_pipe <= {block_pipe[CHECK_LAT-2:0], in_block};
    if (out_valid) begin
      ok_q   <= out_ok;
      bits_q <= out_bits_corrected;
    end
  end

  always_comb begin
    diff         = reenc_block ^ block_pipe[CHECK_LAT-1];
    total_dist   = '0;
    within_three = 1'b1;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      word_dist[w] = '0;
      for (int j = 0; j < WORD_W; j++) begin
        word_dist[w] = word_dist[w] + WEIGHT_W'(diff[GOLAY_WORDS*j+w]);
      end
      total_dist   = total_dist + 7'(word_dist[w]);
      within_three = within_three && (word_dist[w] <= WEIGHT_W'(3));
    end
  end

  // PROPERTIES
  latency_a :
  assert property (@(posedge clk) disable iff (!armed) out_valid == $past(in_valid, HDR_DEC_LAT));

  // A good result lies within three bits of the received word in every Golay
  // word, and the count of corrected bits is that distance.
  good_is_near_a :
  assert property (@(posedge clk) disable iff (!armed)
    reenc_valid && ok_q |-> within_three && total_dist == 7'(bits_q));

endmodule

`ifndef SYNTHESIS
bind bnh_hdr_dec bnh_hdr_dec_chk u_hdr_dec_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in_valid),
    .in_block          (in_block),
    .out_valid         (out_valid),
    .out_fields        (out_fields),
    .out_ok            (out_ok),
    .out_bits_corrected(out_bits_corrected)
);
`endif
