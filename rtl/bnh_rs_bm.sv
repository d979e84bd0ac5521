// Reformulated inversionless Berlekamp-Massey solver of one IRS lane, one iteration per cycle.
module bnh_rs_bm
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,   // first iteration, taken from syn
    input  logic                                step,    // later iterations
    input  fec_mode_e                           mode,    // sampled with start
    input  logic      [ PAR_MAX-1:0][SYM_W-1:0] syn,
    output logic      [   LAM_N-1:0][SYM_W-1:0] lambda,
    output logic      [RS_T_MAX-1:0][SYM_W-1:0] omega,   // high-order evaluator
    output logic      [         5:0]            len      // register length L
);

  localparam int unsigned PE_N = 3 * RS_T_MAX + 1;
  localparam int unsigned K_W = 7;

  typedef logic [PE_N-1:0][SYM_W-1:0] pe_t;

  pe_t                   delta_q;
  pe_t                   theta_q;
  gf_t                   gamma_q;
  logic signed [K_W-1:0] k_q;
  fec_mode_e             mode_q;

  pe_t                   delta_cur;
  pe_t                   theta_cur;
  gf_t                   gamma_cur;
  logic signed [K_W-1:0] k_cur;
  pe_t                   delta_next;
  pe_t                   theta_next;
  gf_t                   gamma_next;
  logic signed [K_W-1:0] k_next;
  logic                  swap;

  // Syndromes at the bottom, x^3t marker above them
  function automatic pe_t init_array(fec_mode_e m, logic [PAR_MAX-1:0][SYM_W-1:0] s);
    pe_t arr;
    arr = '0;
    case (m)
      MODE_RS249: begin
        arr[5:0] = s[5:0];
        arr[9]   = 8'h01;
      end
      MODE_RS239: begin
        arr[15:0] = s[15:0];
        arr[24]   = 8'h01;
      end
      default: begin
        arr[31:0] = s[31:0];
        arr[48]   = 8'h01;
      end
    endcase
    return arr;
  endfunction

  // ITERATION
  assign delta_cur = start ? init_array(mode, syn) : delta_q;
  assign theta_cur = start ? init_array(mode, syn) : theta_q;
  assign gamma_cur = start ? 8'h01 : gamma_q;
  assign k_cur = start ? '0 : k_q;

  assign swap = (delta_cur[0] != '0) && !k_cur[K_W-1];

  always_comb begin
    for (int unsigned i = 0; i < PE_N - 1; i++) begin
      delta_next[i] = gf_mul(gamma_cur, delta_cur[i+1]) ^ gf_mul(delta_cur[0], theta_cur[i]);
      theta_next[i] = swap ? delta_cur[i+1] : theta_cur[i];
    end
    delta_next[PE_N-1] = gf_mul(delta_cur[0], theta_cur[PE_N-1]);
    theta_next[PE_N-1] = swap ? '0 : theta_cur[PE_N-1];
  end

  assign gamma_next = swap ? delta_cur[0] : gamma_cur;
  assign k_next = swap ? (-k_cur - K_W'(1)) : (k_cur + K_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gamma_q <= 8'h01;
      k_q     <= '0;
      mode_q  <= MODE_RS223;
    end else if (start || step) begin
      gamma_q <= gamma_next;
      k_q     <= k_next;
      if (start) begin
        mode_q <= mode;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start || step) begin
      delta_q <= delta_next;
      theta_q <= theta_next;
    end
  end

  // RESULT TAPS
  always_comb begin
    lambda = '0;
    omega  = '0;
    case (mode_q)
      MODE_RS249: begin
        lambda[3:0] = delta_q[6:3];
        omega[2:0]  = delta_q[2:0];
      end
      MODE_RS239: begin
        lambda[8:0] = delta_q[16:8];
        omega[7:0]  = delta_q[7:0];
      end
      default: begin
        lambda = delta_q[32:16];
        omega  = delta_q[15:0];
      end
    endcase
  end

  // L = t - k / 2, k even after 2t iterations
  assign len = 6'(mode_t(mode_q)) - 6'(k_q >>> 1);

endmodule
