// Systematic RS parity register of one IRS lane, P symbols per beat.
module bnh_rs_enc_lane
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter int unsigned P = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         beat_en,      // beat moves to the output register
    input  logic                         block_start,  // first beat of a block, state taken as zero
    input  logic                         feed_all,     // P message symbols
    input  logic                         feed_two,     // two message symbols, parity follows
    input  fec_mode_e                    mode,
    input  logic      [P-1:0][SYM_W-1:0] msg,          // msg[0] is sent first
    output logic      [P-1:0][SYM_W-1:0] par           // parity for positions past the message
);

  typedef logic [PAR_MAX-1:0][SYM_W-1:0] state_t;

  localparam gen_poly_t GEN_RS249 = gf_generator(2 * 3);
  localparam gen_poly_t GEN_RS239 = gf_generator(2 * 8);
  localparam gen_poly_t GEN_RS223 = gf_generator(2 * 16);

  state_t parity_q;
  state_t state_in;
  state_t state_step [P+1];
  state_t state_next;

  // Feedback taps aligned to the top of the register, unused low part zero
  function automatic gf_t tap(fec_mode_e m, int unsigned pos, gf_t feedback);
    int unsigned base;
    case (m)
      MODE_RS249: begin
        base = PAR_MAX - 6;
        return (pos >= base) ? gf_mul(feedback, GEN_RS249[pos-base]) : '0;
      end
      MODE_RS239: begin
        base = PAR_MAX - 16;
        return (pos >= base) ? gf_mul(feedback, GEN_RS239[pos-base]) : '0;
      end
      MODE_RS223: return gf_mul(feedback, GEN_RS223[pos]);
      default: return '0;
    endcase
  endfunction

  // SYMBOL STEPS
  assign state_in = block_start ? '0 : parity_q;

  always_comb begin
    state_step[0] = state_in;
    for (int unsigned s = 0; s < P; s++) begin
      gf_t feedback;
      feedback = msg[s] ^ state_step[s][PAR_MAX-1];
      state_step[s+1][0] = tap(mode, 0, feedback);
      for (int unsigned pos = 1; pos < PAR_MAX; pos++) begin
        state_step[s+1][pos] = state_step[s][pos-1] ^ tap(mode, pos, feedback);
      end
    end
  end

  // NEXT STATE AND PARITY OUT
  always_comb begin
    par = '0;
    if (feed_all) begin
      state_next = state_step[P];
    end else if (feed_two) begin
      state_next = state_step[2] << ((P - 2) * SYM_W);
      for (int unsigned j = 2; j < P; j++) begin
        par[j] = state_step[2][PAR_MAX+1-j];
      end
    end else begin
      state_next = parity_q << (P * SYM_W);
      for (int unsigned j = 0; j < P; j++) begin
        par[j] = parity_q[PAR_MAX-1-j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= '0;
    end else if (beat_en) begin
      parity_q <= state_next;
    end
  end

endmodule
