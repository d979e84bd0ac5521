// P-parallel syndrome accumulator of one IRS lane, roots alpha^0 to alpha^(NUM_SYN-1).
module bnh_rs_syndrome
  import bnh_rs_pkg::*;
#(
    parameter int unsigned P       = 4,
    parameter int unsigned NUM_SYN = PAR_MAX
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          beat_en,
    input  logic                          block_start,  // first beat, previous sum taken as zero
    input  logic [      P-1:0][SYM_W-1:0] sym,          // sym[0] has the highest degree
    output logic [NUM_SYN-1:0][SYM_W-1:0] syn
);

  typedef logic [NUM_SYN-1:0][P:0][SYM_W-1:0] coef_t;

  // Weight of symbol m, and the step weight at index P
  function automatic coef_t horner_coefs();
    coef_t coefs;
    for (int unsigned i = 0; i < NUM_SYN; i++) begin
      for (int unsigned m = 0; m < P; m++) begin
        coefs[i][m] = gf_alpha_pow(i * (P - 1 - m));
      end
      coefs[i][P] = gf_alpha_pow(i * P);
    end
    return coefs;
  endfunction

  localparam coef_t COEF = horner_coefs();

  logic [NUM_SYN-1:0][SYM_W-1:0] syn_next;

  // HORNER STEP OF P SYMBOLS
  always_comb begin
    for (int unsigned i = 0; i < NUM_SYN; i++) begin
      gf_t acc;
      acc = block_start ? '0 : gf_mul(syn[i], COEF[i][P]);
      for (int unsigned m = 0; m < P; m++) begin
        acc ^= gf_mul(sym[m], COEF[i][m]);
      end
      syn_next[i] = acc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn <= '0;
    end else if (beat_en) begin
      syn <= syn_next;
    end
  end

endmodule
