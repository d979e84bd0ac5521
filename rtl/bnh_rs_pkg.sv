// GF(2^8) arithmetic and Reed-Solomon constants shared by the IRS encoder and decoder.
package bnh_rs_pkg;
  import bnh_pkg::*;

  localparam int unsigned SYM_W = 8;
  localparam int unsigned PAR_MAX = 2 * RS_T_MAX;  // parity symbols at t = 16
  localparam int unsigned LAM_N = RS_T_MAX + 1;  // locator coefficients
  localparam int unsigned SLOTS = 256;  // pad slot and 255 code symbols
  localparam logic [SYM_W-1:0] GF_REDUCE = 8'h1D;  // x^8 + x^4 + x^3 + x^2 + 1

  typedef logic [SYM_W-1:0] gf_t;
  typedef logic [PAR_MAX:0][SYM_W-1:0] gen_poly_t;
  typedef logic [SLOTS-1:0][SYM_W-1:0] gf_table_t;

  // ARITHMETIC
  function automatic gf_t gf_times_alpha(gf_t a);
    return {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? GF_REDUCE : '0);
  endfunction

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t product;
    gf_t term;
    product = '0;
    term = a;
    for (int unsigned i = 0; i < SYM_W; i++) begin
      if (b[i]) begin
        product ^= term;
      end
      term = gf_times_alpha(term);
    end
    return product;
  endfunction

  // Elaboration only, for constant tables
  function automatic gf_t gf_alpha_pow(int unsigned exponent);
    gf_t power;
    power = 8'h01;
    for (int unsigned i = 0; i < exponent; i++) begin
      power = gf_times_alpha(power);
    end
    return power;
  endfunction

  // TABLES
  function automatic gf_table_t gf_inverse_table();
    gf_table_t table_out;
    gf_table_t power;
    table_out = '0;
    power[0]  = 8'h01;
    for (int unsigned e = 1; e < RS_N; e++) begin
      power[e] = gf_times_alpha(power[e-1]);
    end
    for (int unsigned e = 0; e < RS_N; e++) begin
      table_out[power[e]] = power[(e==0)?0 : (RS_N-e)];
    end
    return table_out;
  endfunction

  // Generator with roots alpha^0 to alpha^(roots-1), coefficient i of x^i
  function automatic gen_poly_t gf_generator(int unsigned roots);
    gen_poly_t poly;
    gf_t root;
    poly = '0;
    poly[0] = 8'h01;
    root = 8'h01;
    for (int unsigned r = 0; r < roots; r++) begin
      for (int unsigned i = PAR_MAX; i > 0; i--) begin
        poly[i] = poly[i-1] ^ gf_mul(poly[i], root);
      end
      poly[0] = gf_mul(poly[0], root);
      root = gf_times_alpha(root);
    end
    return poly;
  endfunction

  localparam gf_table_t GF_INV = gf_inverse_table();

  // Slot beats leaving the decoder
  typedef enum logic [1:0] {
    SB_FIRST = 2'd0,  // pad slot, then data
    SB_FULL  = 2'd1,
    SB_PART  = 2'd2,  // two data slots per lane, then parity
    SB_PLAIN = 2'd3   // FEC off
  } slot_beat_e;

  // MODES
  function automatic logic [5:0] mode_roots(fec_mode_e mode);
    return {mode_t(mode), 1'b0};
  endfunction

  // LOOK-AHEAD TABLES
  localparam int unsigned LOOK_MAX = 16;  // symbols per lane and beat

  typedef logic [PAR_MAX-1:0][LOOK_MAX-1:0][SYM_W-1:0] look_t;

  // Entry [pos][k] is parity symbol pos after a register at zero takes `steps` symbols, all zero
  // but symbol k at one. Taps are aligned to the top of the register as in the lane.
  function automatic look_t gf_lookahead(fec_mode_e mode, int unsigned steps);
    look_t table_out;
    gen_poly_t poly;
    logic [PAR_MAX-1:0][SYM_W-1:0] state;
    int unsigned roots;
    gf_t feedback;
    table_out = '0;
    roots = int'(mode_roots(mode));
    poly = gf_generator(roots);
    for (int unsigned k = 0; k < steps; k++) begin
      state = '0;
      for (int unsigned s = 0; s < steps; s++) begin
        feedback = state[PAR_MAX-1] ^ ((s == k) ? 8'h01 : 8'h00);
        for (int unsigned pos = PAR_MAX - 1; pos > 0; pos--) begin
          state[pos] = state[pos-1] ^
              ((pos + roots >= PAR_MAX) ? gf_mul(feedback, poly[pos+roots-PAR_MAX]) : '0);
        end
        state[0] = (roots == PAR_MAX) ? gf_mul(feedback, poly[0]) : '0;
      end
      for (int unsigned pos = 0; pos < PAR_MAX; pos++) begin
        table_out[pos][k] = state[pos];
      end
    end
    return table_out;
  endfunction

endpackage
