// Link adaptation: per-burst error figures, smoothing and the mode table.
module bnh_la
  import bnh_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the adaptation fields of the register set are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         bst_la_linkup,
    // Decoder, per block
    input  logic                         dec_la_stat_valid,
    input  dec_stat_t                    dec_la_stat,
    // Burst complete
    input  logic                         rxc_la_valid,
    input  logic                         rxc_la_hdr_ok,
    input  fec_mode_e                    rxc_la_mode,
    input  logic      [             5:0] rxc_la_hdr_bits,
    input  logic      [            15:0] rxc_la_frags,
    input  logic      [            15:0] rxc_la_frags_failed,
    input  logic                         ack_la_fail,
    // Request for the peer
    output fec_mode_e                    la_bst_req_mode,
    output logic      [FRAG_UNITS_W-1:0] la_bst_req_frag
);

  localparam int unsigned CORR_W = 20;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FRACT_W = 17;  // failed units and unit count, up to 2^16 + 1
  localparam int unsigned ERR_W = 22;  // corrected + (t+1) * failed for one burst
  localparam int unsigned SMOOTH_ERR_W = 40;
  localparam int unsigned SMOOTH_CW_W = 32;
  localparam int unsigned PROD_W = 48;
  localparam int unsigned HOLD_W = 8;
  localparam int unsigned NUM_OPS = 5;
  localparam int unsigned OP_W = 3;

  // With FEC off, a header copy of 240 coded bits stands in for the region.
  // Symbol errors per 255-byte codeword are 2040 times the bit error rate,
  // so bits corrected / 240 * 2040 = 8.5 per corrected bit, kept as 17 per
  // bit over 2 units.
  localparam logic [ERR_W-1:0] OFF_ERR_PER_BIT = 22'd17;
  localparam logic [COUNT_W-1:0] OFF_UNITS = 16'd2;

  // Comparison slots of the multiplier
  localparam logic [OP_W-1:0] OP_UP_249 = 3'd0;
  localparam logic [OP_W-1:0] OP_UP_239 = 3'd1;
  localparam logic [OP_W-1:0] OP_UP_223 = 3'd2;
  localparam logic [OP_W-1:0] OP_FAIL = 3'd3;
  localparam logic [OP_W-1:0] OP_DOWN = 3'd4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECAY,
    ST_SMOOTH,
    ST_ISSUE,
    ST_DRAIN,
    ST_DECIDE
  } state_e;

  // Figures of one closed burst, or of several merged
  typedef struct packed {
    logic               off;    // estimated from the burst header alone
    logic [ERR_W-1:0]   err;    // symbol errors
    logic [COUNT_W-1:0] cw;     // codewords
    logic [FRACT_W-1:0] fail;   // failed units
    logic [FRACT_W-1:0] total;  // units the failed fraction is taken over
  } figures_t;

  la_row_t rows[NUM_MODES];

  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      rows[m] = la_row_t'(cfg.la_row[m]);
    end
  end

  // SATURATING SUMS
  function automatic logic [CORR_W-1:0] add_corr(logic [CORR_W-1:0] sum, logic [8:0] value);
    logic [CORR_W:0] wide;
    wide = {1'b0, sum} + (CORR_W + 1)'(value);
    return wide[CORR_W] ? '1 : wide[CORR_W-1:0];
  endfunction

  function automatic logic [COUNT_W-1:0] add_count(logic [COUNT_W-1:0] sum, logic [4:0] value);
    logic [COUNT_W:0] wide;
    wide = {1'b0, sum} + (COUNT_W + 1)'(value);
    return wide[COUNT_W] ? '1 : wide[COUNT_W-1:0];
  endfunction

  function automatic figures_t merge_figures(figures_t older, figures_t newer);
    figures_t             sum;
    logic     [  ERR_W:0] err;
    logic     [COUNT_W:0] cw;
    logic     [FRACT_W:0] fail;
    logic     [FRACT_W:0] total;
    err       = {1'b0, older.err} + {1'b0, newer.err};
    cw        = {1'b0, older.cw} + {1'b0, newer.cw};
    fail      = {1'b0, older.fail} + {1'b0, newer.fail};
    total     = {1'b0, older.total} + {1'b0, newer.total};
    sum.off   = older.off || newer.off;
    sum.err   = err[ERR_W] ? '1 : err[ERR_W-1:0];
    sum.cw    = cw[COUNT_W] ? '1 : cw[COUNT_W-1:0];
    sum.fail  = fail[FRACT_W] ? '1 : fail[FRACT_W-1:0];
    sum.total = total[FRACT_W] ? '1 : total[FRACT_W-1:0];
    return sum;
  endfunction

  // BURST ACCUMULATORS
  // A burst is closed in the cycle of its rxc_la_valid, and inputs of that
  // same cycle count toward the next burst. A burst closed without a region,
  // or heard before the last link-up, has no figures and is dropped here.
  logic                    close;
  logic                    close_hdr_good;
  fec_mode_e               close_mode;
  logic      [        5:0] close_hdr_bits;
  logic      [ CORR_W-1:0] acc_corr;
  logic      [COUNT_W-1:0] acc_failed;
  logic      [COUNT_W-1:0] acc_cw;
  logic                    acc_ack_fail;

  assign close = rxc_la_valid && !bst_la_linkup;
  assign close_hdr_good = rxc_la_hdr_ok;
  assign close_mode = rxc_la_mode;
  assign close_hdr_bits = rxc_la_hdr_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_corr     <= '0;
      acc_failed   <= '0;
      acc_cw       <= '0;
      acc_ack_fail <= 1'b0;
    end else if (bst_la_linkup) begin
      acc_corr     <= '0;
      acc_failed   <= '0;
      acc_cw       <= '0;
      acc_ack_fail <= 1'b0;
    end else begin
      if (dec_la_stat_valid) begin
        acc_corr   <= add_corr(close ? '0 : acc_corr, dec_la_stat.corrected);
        acc_failed <= add_count(close ? '0 : acc_failed, dec_la_stat.failed);
        acc_cw     <= add_count(close ? '0 : acc_cw, dec_la_stat.codewords);
      end else if (close) begin
        acc_corr   <= '0;
        acc_failed <= '0;
        acc_cw     <= '0;
      end
      if (ack_la_fail) begin
        acc_ack_fail <= 1'b1;
      end else if (close) begin
        acc_ack_fail <= 1'b0;
      end
    end
  end

  // BURST FIGURES
  // Failed codewords count t+1 symbol errors in the mode received.
  figures_t close_figures;

  always_comb begin
    logic [ERR_W-1:0] failed_weight;
    case (close_mode)
      MODE_RS249: failed_weight = ERR_W'({acc_failed, 2'b00});
      MODE_RS239: failed_weight = ERR_W'({acc_failed, 3'b000}) + ERR_W'(acc_failed);
      default: failed_weight = ERR_W'({acc_failed, 4'b0000}) + ERR_W'(acc_failed);
    endcase
    if (close_mode == MODE_OFF) begin
      close_figures.off   = 1'b1;
      close_figures.err   = OFF_ERR_PER_BIT * ERR_W'(close_hdr_bits);
      close_figures.cw    = OFF_UNITS;
      close_figures.fail  = FRACT_W'(rxc_la_frags_failed) + FRACT_W'(acc_ack_fail);
      close_figures.total = FRACT_W'(rxc_la_frags) + FRACT_W'(1);
    end else begin
      close_figures.off   = 1'b0;
      close_figures.err   = ERR_W'(acc_corr) + failed_weight;
      close_figures.cw    = acc_cw;
      close_figures.fail  = FRACT_W'(acc_failed) + FRACT_W'(acc_ack_fail);
      close_figures.total = FRACT_W'(acc_cw) + FRACT_W'(1);
    end
  end

  logic     closed_valid;
  figures_t closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid <= 1'b0;
    end else begin
      closed_valid <= close && close_hdr_good;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      closed <= close_figures;
    end
  end

  // WAITING BURST
  // Bursts can end a few cycles apart (a failed or cut-off burst right after
  // a good one), well inside one evaluation. One closed burst waits, and
  // later ones are merged into it rather than lost.
  state_e   state;
  logic     start;
  logic     merge;
  logic     wait_valid;
  figures_t wait_figures;
  figures_t burst;

  assign start = (state == ST_IDLE) && (wait_valid || closed_valid);
  assign merge = closed_valid && wait_valid && !start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= 1'b0;
    end else if (bst_la_linkup) begin
      wait_valid <= 1'b0;
    end else if (start) begin
      wait_valid <= wait_valid && closed_valid;
    end else if (closed_valid) begin
      wait_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (closed_valid && (wait_valid || !start)) begin
      wait_figures <= merge ? merge_figures(wait_figures, closed) : closed;
    end
    if (start) begin
      burst <= wait_valid ? wait_figures : closed;
    end
  end

  // SMOOTHED SUMS
  logic [SMOOTH_ERR_W-1:0] smooth_err;
  logic [ SMOOTH_CW_W-1:0] smooth_cw;
  logic [SMOOTH_ERR_W-1:0] decay_err;
  logic [ SMOOTH_CW_W-1:0] decay_cw;

  always_ff @(posedge clk) begin
    if (state == ST_DECAY) begin
      decay_err <= smooth_err - (smooth_err >> cfg.la_shift);
      decay_cw  <= smooth_cw - (smooth_cw >> cfg.la_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_err <= '0;
      smooth_cw  <= '0;
    end else if (bst_la_linkup) begin
      smooth_err <= '0;
      smooth_cw  <= '0;
    end else if (state == ST_SMOOTH) begin
      smooth_err <= decay_err + SMOOTH_ERR_W'(burst.err);
      smooth_cw  <= decay_cw + SMOOTH_CW_W'(burst.cw);
    end
  end

  // COMPARE BY MULTIPLICATION
  // Each slot compares lhs against a * b, with a up to 32 bits and b 16 bits,
  // as two 16x16 products, their sum, then the compare.
  fec_mode_e                   row;
  logic      [       OP_W-1:0] issue_op;
  logic                        issue_valid;
  logic      [     PROD_W-1:0] issue_lhs;
  logic      [SMOOTH_CW_W-1:0] issue_a;
  logic      [           15:0] issue_b;

  assign issue_valid = (state == ST_ISSUE);

  always_comb begin
    case (issue_op)
      OP_FAIL: begin
        issue_lhs = PROD_W'({burst.fail, 16'd0});
        issue_a   = SMOOTH_CW_W'(burst.total);
        issue_b   = cfg.la_fail_limit;
      end
      OP_DOWN: begin
        issue_lhs = PROD_W'({smooth_err, 8'd0});
        issue_a   = smooth_cw;
        issue_b   = rows[row].leave_below;
      end
      default: begin
        issue_lhs = PROD_W'({burst.err, 8'd0});
        issue_a   = SMOOTH_CW_W'(burst.cw);
        issue_b   = rows[issue_op[1:0]+2'd1].enter_above;
      end
    endcase
  end

  logic               mul_valid;
  logic [   OP_W-1:0] mul_op;
  logic [ PROD_W-1:0] mul_lhs;
  logic [       31:0] mul_lo;
  logic [       31:0] mul_hi;
  logic               sum_valid;
  logic [   OP_W-1:0] sum_op;
  logic [ PROD_W-1:0] sum_lhs;
  logic [ PROD_W-1:0] sum_prod;
  logic [NUM_OPS-1:0] above;  // lhs > a * b
  logic [NUM_OPS-1:0] below;  // lhs < a * b

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      mul_valid <= issue_valid;
      sum_valid <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      mul_op  <= issue_op;
      mul_lhs <= issue_lhs;
      mul_lo  <= issue_a[15:0] * issue_b;
      mul_hi  <= issue_a[31:16] * issue_b;
    end
    if (mul_valid) begin
      sum_op   <= mul_op;
      sum_lhs  <= mul_lhs;
      sum_prod <= {mul_hi, 16'd0} + PROD_W'(mul_lo);
    end
    if (sum_valid) begin
      above[sum_op] <= sum_lhs > sum_prod;
      below[sum_op] <= sum_lhs < sum_prod;
    end
  end

  // SEQUENCER
  logic [1:0] drain_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      issue_op    <= '0;
      drain_count <= '0;
    end else if (bst_la_linkup) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_DECAY;
          end
        end
        ST_DECAY: state <= ST_SMOOTH;
        ST_SMOOTH: begin
          state    <= ST_ISSUE;
          issue_op <= OP_UP_249;
        end
        ST_ISSUE: begin
          if (issue_op == OP_DOWN) begin
            state       <= ST_DRAIN;
            drain_count <= '0;
          end else begin
            issue_op <= issue_op + OP_W'(1);
          end
        end
        ST_DRAIN: begin
          drain_count <= drain_count + 2'd1;
          if (drain_count == 2'd2) begin
            state <= ST_DECIDE;
          end
        end
        default:  state <= ST_IDLE;
      endcase
    end
  end

  // ROW DECISION
  // The burst's own row is the strongest whose enter_above its metric
  // exceeds, or one row up when its failed fraction is over the limit. A
  // burst received with FEC off has only the header sample, so its metric
  // asks for one row up at most. The row never ends below the burst's own
  // row, and a burst that asks for the current row restarts the hold.
  logic [       1:0] row_up_one;
  logic [       1:0] target_metric;
  logic [       1:0] target_fail;
  logic [       1:0] target;
  logic [HOLD_W-1:0] hold;
  logic [  HOLD_W:0] hold_next;

  assign row_up_one = (row == MODE_RS223) ? 2'(MODE_RS223) : 2'(row) + 2'd1;

  always_comb begin
    if (above[OP_UP_223]) begin
      target_metric = 2'(MODE_RS223);
    end else if (above[OP_UP_239]) begin
      target_metric = 2'(MODE_RS239);
    end else if (above[OP_UP_249]) begin
      target_metric = 2'(MODE_RS249);
    end else begin
      target_metric = 2'(MODE_OFF);
    end
    if (burst.off && target_metric > row_up_one) begin
      target_metric = row_up_one;
    end
    target_fail = above[OP_FAIL] ? row_up_one : 2'(MODE_OFF);
    target      = (target_metric > target_fail) ? target_metric : target_fail;
  end

  assign hold_next = {1'b0, hold} + (HOLD_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row  <= MODE_RS223;
      hold <= '0;
    end else if (bst_la_linkup) begin
      row  <= cfg.fec_initial;
      hold <= '0;
    end else if (state == ST_DECIDE) begin
      if (target > 2'(row)) begin
        row  <= fec_mode_e'(target);
        hold <= '0;
      end else if (target < 2'(row) && below[OP_DOWN]) begin
        if (hold_next >= (HOLD_W + 1)'(rows[row].hold_bursts)) begin
          row  <= fec_mode_e'(2'(row) - 2'd1);
          hold <= '0;
        end else begin
          hold <= hold_next[HOLD_W-1:0];
        end
      end else begin
        hold <= '0;
      end
    end
  end

  // REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_bst_req_mode <= MODE_RS223;
      la_bst_req_frag <= FRAG_UNITS_W'(3);
    end else if (cfg.fec_adaptive) begin
      la_bst_req_mode <= row;
      la_bst_req_frag <= rows[row].frag_units_m1;
    end else begin
      la_bst_req_mode <= cfg.fec_fixed;
      la_bst_req_frag <= cfg.frag_units_m1;
    end
  end

endmodule
