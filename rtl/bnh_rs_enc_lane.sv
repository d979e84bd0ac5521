// Systematic RS parity register of one IRS lane, P symbols per beat in look-ahead form.
module bnh_rs_enc_lane
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter int unsigned P = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         load_en,      // beat moves to the message register
    input  logic                         block_start,  // first beat of a block, state taken as zero
    input  logic                         feed_all,     // P message symbols
    input  logic                         feed_two,     // two message symbols, parity follows
    input  fec_mode_e                    mode,
    input  logic      [P-1:0][SYM_W-1:0] msg,          // msg[0] is sent first
    input  logic                         beat_en,      // loaded beat moves to the output register
    output logic      [P-1:0][SYM_W-1:0] par           // parity of the loaded beat past its message
);

  typedef logic [PAR_MAX-1:0][SYM_W-1:0] state_t;
  typedef logic [LOOK_MAX-1:0][SYM_W-1:0] symbols_t;

  typedef struct packed {
    logic      start;
    logic      all;
    logic      two;
    fec_mode_e mode;
  } feed_t;

  localparam look_t LOOK_ALL_RS249 = gf_lookahead(MODE_RS249, P);
  localparam look_t LOOK_ALL_RS239 = gf_lookahead(MODE_RS239, P);
  localparam look_t LOOK_ALL_RS223 = gf_lookahead(MODE_RS223, P);
  localparam look_t LOOK_TWO_RS249 = gf_lookahead(MODE_RS249, 2);
  localparam look_t LOOK_TWO_RS239 = gf_lookahead(MODE_RS239, 2);
  localparam look_t LOOK_TWO_RS223 = gf_lookahead(MODE_RS223, 2);

  // Parity of `steps` symbols from a register at zero, constant taps only. The pragma keeps it a
  // function in the lint and simulation model, which otherwise inlines it into every lane without
  // unrolling the step loop and more than doubles the size of the testbench model.
  function automatic state_t look_apply(look_t table_in, symbols_t symbols, int unsigned steps);
    /*verilator no_inline_task*/
    state_t result;
    result = '0;
    for (int unsigned pos = 0; pos < PAR_MAX; pos++) begin
      for (int unsigned k = 0; k < steps; k++) begin
        result[pos] ^= gf_mul(symbols[k], table_in[pos][k]);
      end
    end
    return result;
  endfunction

  function automatic state_t look_mode(fec_mode_e m, logic two, symbols_t symbols);
    case ({
      two, m
    })
      {1'b0, MODE_RS249} : return look_apply(LOOK_ALL_RS249, symbols, P);
      {1'b0, MODE_RS239} : return look_apply(LOOK_ALL_RS239, symbols, P);
      {1'b0, MODE_RS223} : return look_apply(LOOK_ALL_RS223, symbols, P);
      {1'b1, MODE_RS249} : return look_apply(LOOK_TWO_RS249, symbols, 2);
      {1'b1, MODE_RS239} : return look_apply(LOOK_TWO_RS239, symbols, 2);
      {1'b1, MODE_RS223} : return look_apply(LOOK_TWO_RS223, symbols, 2);
      default: return '0;
    endcase
  endfunction

  // MESSAGE PRODUCT
  // The message part of the next state depends on the beat alone, so it is registered a beat
  // ahead and the loop through parity_q keeps only the state's own taps.
  symbols_t msg_wide;
  state_t   msg_part;
  state_t   msg_part_q;
  feed_t    feed_q;

  always_comb begin
    msg_wide = '0;
    for (int unsigned k = 0; k < P; k++) begin
      msg_wide[k] = msg[k];
    end
    msg_part = '0;
    if (feed_all || feed_two) begin
      msg_part = look_mode(mode, !feed_all, msg_wide);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q <= '{start: 1'b0, all: 1'b0, two: 1'b0, mode: MODE_OFF};
    end else if (load_en) begin
      feed_q <= '{start: block_start, all: feed_all, two: feed_two, mode: mode};
    end
  end

  always_ff @(posedge clk) begin
    if (load_en) begin
      msg_part_q <= msg_part;
    end
  end

  // STATE TAPS
  state_t   parity_q;
  symbols_t state_top;
  state_t   step_all;
  state_t   step_two;

  always_comb begin
    state_top = '0;
    for (int unsigned k = 0; k < P; k++) begin
      state_top[k] = parity_q[PAR_MAX-1-k];
    end
    step_all = (parity_q << (P * SYM_W)) ^ look_mode(feed_q.mode, 1'b0, state_top) ^ msg_part_q;
    step_two = (parity_q << (2 * SYM_W)) ^ look_mode(feed_q.mode, 1'b1, state_top) ^ msg_part_q;
  end

  // NEXT STATE AND PARITY OUT
  state_t state_next;

  always_comb begin
    par = '0;
    if (feed_q.all) begin
      state_next = feed_q.start ? msg_part_q : step_all;
    end else if (feed_q.two) begin
      state_next = step_two << ((P - 2) * SYM_W);
      for (int unsigned j = 2; j < P; j++) begin
        par[j] = step_two[PAR_MAX+1-j];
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
