// Root counter of one error locator, C slots per cycle over slots 1 to 255.
module bnh_rs_root_count
  import bnh_rs_pkg::*;
#(
    parameter  int unsigned C     = 16,
    parameter  int unsigned EXTRA = 0,                 // syndromes beyond 2t in every mode
    localparam int unsigned LAM   = LAM_N + EXTRA / 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      load,    // slots 0 to C-1, from lam_in
    input  logic                      run,     // later groups of C slots
    input  logic [LAM-1:0][SYM_W-1:0] lam_in,
    output logic [    8:0]            roots    // two cycles after the last group
);

  typedef logic [LAM-1:0][C:0][SYM_W-1:0] coef_t;

  // alpha^(i*m) for slot m of a group, alpha^(i*C) to step a group
  function automatic coef_t chien_coefs();
    coef_t coefs;
    for (int unsigned i = 0; i < LAM; i++) begin
      for (int unsigned m = 0; m <= C; m++) begin
        coefs[i][m] = gf_alpha_pow(i * m);
      end
    end
    return coefs;
  endfunction

  localparam coef_t COEF = chien_coefs();

  logic [LAM-1:0][SYM_W-1:0] term_q;
  logic [LAM-1:0][SYM_W-1:0] term_cur;
  logic [  C-1:0]            zero;
  logic [  C-1:0]            zero_q;
  logic                      zero_valid_q;
  logic                      zero_first_q;
  logic [    8:0]            group_roots;

  assign term_cur = load ? lam_in : term_q;

  // EVALUATION
  always_comb begin
    for (int unsigned m = 0; m < C; m++) begin
      gf_t value;
      value = '0;
      for (int unsigned i = 0; i < LAM; i++) begin
        value ^= gf_mul(term_cur[i], COEF[i][m]);
      end
      zero[m] = (value == '0) && !(load && (m == 0));
    end
  end

  always_ff @(posedge clk) begin
    if (load || run) begin
      for (int unsigned i = 0; i < LAM; i++) begin
        term_q[i] <= gf_mul(term_cur[i], COEF[i][C]);
      end
    end
  end

  // COUNT
  always_comb begin
    group_roots = '0;
    for (int unsigned m = 0; m < C; m++) begin
      group_roots += 9'(zero_q[m]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q       <= '0;
      zero_valid_q <= 1'b0;
      zero_first_q <= 1'b0;
      roots        <= '0;
    end else begin
      zero_valid_q <= load || run;
      if (load || run) begin
        zero_q       <= zero;
        zero_first_q <= load;
      end
      if (zero_valid_q) begin
        roots <= (zero_first_q ? 9'd0 : roots) + group_roots;
      end
    end
  end

endmodule
