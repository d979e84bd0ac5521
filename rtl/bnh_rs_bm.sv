// Reformulated inversionless Berlekamp-Massey solver of one IRS lane, one iteration per cycle.
module bnh_rs_bm
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter  int unsigned EXTRA = 0,                    // syndromes beyond 2t in every mode
    localparam int unsigned T_MAX = RS_T_MAX + EXTRA / 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,   // first iteration, taken from syn
    input  logic                               step,    // later iterations
    input  fec_mode_e                          mode,    // sampled with start
    input  logic      [2*T_MAX-1:0][SYM_W-1:0] syn,
    output logic      [    T_MAX:0][SYM_W-1:0] lambda,
    output logic      [  T_MAX-1:0][SYM_W-1:0] omega,   // high-order evaluator
    output logic      [        5:0]            len      // register length L
);

  localparam int unsigned PE_N = 3 * T_MAX + 1;
  localparam int unsigned K_W = 7;
  localparam int unsigned T_RS249 = 3 + EXTRA / 2;
  localparam int unsigned T_RS239 = 8 + EXTRA / 2;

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
  function automatic pe_t init_array(fec_mode_e m, logic [2*T_MAX-1:0][SYM_W-1:0] s);
    pe_t arr;
    arr = '0;
    case (m)
      MODE_RS249: begin
        arr[2*T_RS249-1:0] = s[2*T_RS249-1:0];
        arr[3*T_RS249]     = 8'h01;
      end
      MODE_RS239: begin
        arr[2*T_RS239-1:0] = s[2*T_RS239-1:0];
        arr[3*T_RS239]     = 8'h01;
      end
      default: begin
        arr[2*T_MAX-1:0] = s;
        arr[3*T_MAX]     = 8'h01;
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
        lambda[T_RS249:0]  = delta_q[2*T_RS249:T_RS249];
        omega[T_RS249-1:0] = delta_q[T_RS249-1:0];
      end
      MODE_RS239: begin
        lambda[T_RS239:0]  = delta_q[2*T_RS239:T_RS239];
        omega[T_RS239-1:0] = delta_q[T_RS239-1:0];
      end
      default: begin
        lambda = delta_q[2*T_MAX:T_MAX];
        omega  = delta_q[T_MAX-1:0];
      end
    endcase
  end

  // L = t - k / 2, k even after 2t iterations
  assign len = 6'(mode_t(mode_q)) + 6'(EXTRA / 2) - 6'(k_q >>> 1);

endmodule
