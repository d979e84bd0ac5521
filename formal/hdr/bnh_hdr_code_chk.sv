// Header code round-trip properties as concurrent assertions for simulation.
module bnh_hdr_code_chk
  import bnh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [HDR_FIELD_W-1:0] in_fields,
    input logic                   enc_valid,
    input logic                   error_le3,
    input logic                   error_four,
    input logic [            7:0] error_total,
    input logic                   dec_valid,
    input logic [HDR_FIELD_W-1:0] dec_fields,
    input logic                   dec_ok,
    input logic [            5:0] dec_bits
);

  // The checks key off a flop rather than rst_n, so that rst_n stays a pure
  // asynchronous reset for lint. They start once every $past reaches past
  // the reset.
  logic [2:0] age;
  logic       armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!armed) begin
      age <= age + 3'd1;
    end
  end

  assign armed = (age == '1);

  // At most three errors in every word: the fields come back with ok
  correct_a :
  assert property (@(posedge clk) disable iff (!armed)
    enc_valid && error_le3 |-> ##HDR_DEC_LAT dec_valid && dec_ok
      && dec_fields == $past(
      in_fields, HDR_DEC_LAT + HDR_ENC_LAT
  ) && 8'(dec_bits) == $past(
      error_total, HDR_DEC_LAT
  ));

  // Four errors in a word and no more elsewhere: rejected
  detect_a :
  assert property (@(posedge clk) disable iff (!armed)
    enc_valid && error_four |-> ##HDR_DEC_LAT dec_valid && !dec_ok);

  correct_c :
  cover property (@(posedge clk) enc_valid && error_le3 && error_total == 8'd30);

  detect_c :
  cover property (@(posedge clk) enc_valid && error_four);

endmodule

bind bnh_hdr_code_fv bnh_hdr_code_chk u_hdr_code_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_fields  (in_fields),
    .enc_valid  (enc_valid),
    .error_le3  (error_le3),
    .error_four (error_four),
    .error_total(error_total),
    .dec_valid  (dec_valid),
    .dec_fields (dec_fields),
    .dec_ok     (dec_ok),
    .dec_bits   (dec_bits)
);
