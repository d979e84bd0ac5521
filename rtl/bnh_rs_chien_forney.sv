// P-parallel Chien search and Forney error values of one IRS lane.
module bnh_rs_chien_forney
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter  int unsigned P     = 4,
    parameter  int unsigned EXTRA = 0,                    // syndromes beyond 2t in every mode
    localparam int unsigned LAM   = LAM_N + EXTRA / 2,
    localparam int unsigned OM    = RS_T_MAX + EXTRA / 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           load,    // beat 0, from lam_in and om_in
    input  logic                           run,     // later beats
    input  fec_mode_e                      mode,    // sampled with load
    input  logic      [LAM-1:0][SYM_W-1:0] lam_in,
    input  logic      [ OM-1:0][SYM_W-1:0] om_in,
    output logic      [  P-1:0][SYM_W-1:0] err      // three cycles after its beat
);

  localparam int unsigned NUM_T = 3;

  typedef logic [LAM-1:0][P:0][SYM_W-1:0] coef_t;
  typedef logic [NUM_T-1:0][P:0][SYM_W-1:0] scale_t;

  // alpha^(i*m) for slot m of a beat, alpha^(i*P) to step a beat
  function automatic coef_t chien_coefs();
    coef_t coefs;
    for (int unsigned i = 0; i < LAM; i++) begin
      for (int unsigned m = 0; m <= P; m++) begin
        coefs[i][m] = gf_alpha_pow(i * m);
      end
    end
    return coefs;
  endfunction

  // alpha^(2t*m) per mode: the evaluator is taken at x^2t times its value, where 2t counts the
  // extra syndromes
  function automatic scale_t scale_coefs();
    scale_t coefs;
    for (int unsigned m = 0; m <= P; m++) begin
      coefs[0][m] = gf_alpha_pow((6 + EXTRA) * m);
      coefs[1][m] = gf_alpha_pow((16 + EXTRA) * m);
      coefs[2][m] = gf_alpha_pow((32 + EXTRA) * m);
    end
    return coefs;
  endfunction

  localparam coef_t COEF = chien_coefs();
  localparam scale_t SCALE = scale_coefs();

  logic      [LAM-1:0][SYM_W-1:0] lam_q;
  logic      [ OM-1:0][SYM_W-1:0] om_q;
  gf_t                            scale_q;
  fec_mode_e                      mode_q;
  logic      [LAM-1:0][SYM_W-1:0] lam_cur;
  logic      [ OM-1:0][SYM_W-1:0] om_cur;
  gf_t                            scale_cur;
  logic      [    P:0][SYM_W-1:0] scale_row;

  assign lam_cur = load ? lam_in : lam_q;
  assign om_cur = load ? om_in : om_q;
  assign scale_cur = load ? 8'h01 : scale_q;

  // Row picked by constant index, so no mode code reads past the table
  always_comb begin
    case (load ? mode : mode_q)
      MODE_RS249: scale_row = SCALE[0];
      MODE_RS239: scale_row = SCALE[1];
      default: scale_row = SCALE[2];
    endcase
  end

  // STEP TO THE NEXT BEAT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_RS223;
    end else if (load) begin
      mode_q <= mode;
    end
  end

  always_ff @(posedge clk) begin
    if (load || run) begin
      for (int unsigned i = 0; i < LAM; i++) begin
        lam_q[i] <= gf_mul(lam_cur[i], COEF[i][P]);
      end
      for (int unsigned i = 0; i < OM; i++) begin
        om_q[i] <= gf_mul(om_cur[i], COEF[i][P]);
      end
      scale_q <= gf_mul(scale_cur, scale_row[P]);
    end
  end

  // EVALUATION
  logic [P-1:0]            root_1;
  logic [P-1:0][SYM_W-1:0] odd_1;
  logic [P-1:0][SYM_W-1:0] om_1;
  logic [P-1:0][SYM_W-1:0] scale_1;

  always_ff @(posedge clk) begin
    for (int unsigned m = 0; m < P; m++) begin
      gf_t lam_even;
      gf_t lam_odd;
      gf_t om_value;
      lam_even = '0;
      lam_odd  = '0;
      om_value = '0;
      for (int unsigned i = 0; i < LAM; i += 2) begin
        lam_even ^= gf_mul(lam_cur[i], COEF[i][m]);
      end
      for (int unsigned i = 1; i < LAM; i += 2) begin
        lam_odd ^= gf_mul(lam_cur[i], COEF[i][m]);
      end
      for (int unsigned i = 0; i < OM; i++) begin
        om_value ^= gf_mul(om_cur[i], COEF[i][m]);
      end
      // Slot 0 is the pad and never a root
      root_1[m]  <= ((lam_even ^ lam_odd) == '0) && !(load && (m == 0));
      odd_1[m]   <= lam_odd;
      om_1[m]    <= om_value;
      scale_1[m] <= gf_mul(scale_cur, scale_row[m]);
    end
  end

  // FORNEY
  logic [P-1:0]            root_2;
  logic [P-1:0][SYM_W-1:0] inv_2;
  logic [P-1:0][SYM_W-1:0] num_2;

  always_ff @(posedge clk) begin
    for (int unsigned m = 0; m < P; m++) begin
      root_2[m] <= root_1[m];
      inv_2[m]  <= GF_INV[odd_1[m]];
      num_2[m]  <= gf_mul(scale_1[m], om_1[m]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned m = 0; m < P; m++) begin
      err[m] <= root_2[m] ? gf_mul(num_2[m], inv_2[m]) : '0;
    end
  end

endmodule
