// Extended Golay (24,12) encoder for one header code word.
module bnh_golay_enc (
    input  logic [11:0] msg,
    output logic [23:0] word
);

  localparam logic [11:0] GEN_POLY = 12'hC75;  // x^11 + x^10 + x^6 + x^5 + x^4 + x^2 + 1

  logic [22:0] remainder;
  logic [23:0] systematic;

  // POLYNOMIAL DIVISION
  always_comb begin
    remainder = {msg, 11'd0};
    for (int degree = 22; degree >= 11; degree--) begin
      if (remainder[degree]) begin
        remainder[degree-:12] = remainder[degree-:12] ^ GEN_POLY;
      end
    end
  end

  // EVEN WEIGHT
  assign systematic = {msg, remainder[10:0], 1'b0};
  assign word       = {systematic[23:1], ^systematic};

endmodule
