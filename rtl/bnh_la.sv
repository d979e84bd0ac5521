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
    input  logic      [  HDR_BITS_W-1:0] rxc_la_hdr_bits,
    input  logic      [  FRAG_CNT_W-1:0] rxc_la_frags,
    input  logic      [  FRAG_CNT_W-1:0] rxc_la_frags_failed,
    input  logic                         ack_la_fail,
    // Request for the peer
    output fec_mode_e                    la_bst_req_mode,
    output logic      [FRAG_UNITS_W-1:0] la_bst_req_frag
);

  localparam int unsigned CORR_W = 20;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FRACT_W = COUNT_W + 1;  // failed units and unit count, up to 2^16 + 3
  localparam int unsigned ACK_FAILS_W = 2;  // section failures held for one burst
  localparam int unsigned ERR_W = 22;  // corrected + (t+1) * failed for one burst
  localparam int unsigned SMOOTH_ERR_W = 40;
  localparam int unsigned SMOOTH_CW_W = 32;
  localparam int unsigned HALF_W = SMOOTH_CW_W / 2;  // multiplier operand a, each half
  localparam int unsigned PART_W = HALF_W + LA_THRESHOLD_W;
  localparam int unsigned PROD_W = SMOOTH_CW_W + LA_THRESHOLD_W;
  localparam int unsigned METRIC_FRAC_W = 8;  // enter_above and leave_below are unsigned 8.8
  localparam int unsigned FAIL_FRAC_W = LA_THRESHOLD_W;  // la_fail_limit is unsigned 0.16
  localparam int unsigned HOLD_W = 8;
  localparam int unsigned NUM_OPS = 5;
  localparam int unsigned OP_W = $clog2(NUM_OPS);
  localparam int unsigned DRAIN_CYCLES = 3;  // product, sum and compare registers
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);

  // With FEC off, a header copy of 240 coded bits stands in for the region.
  // Symbol errors per 255-byte codeword are 2040 times the bit error rate,
  // so bits corrected / 240 * 2040 = 8.5 per corrected bit, kept as 17 per
  // bit over 2 units.
  localparam logic [ERR_W-1:0] OFF_ERR_PER_BIT = ERR_W'(17);
  localparam logic [COUNT_W-1:0] OFF_UNITS = COUNT_W'(2);

  // Comparison slots of the multiplier
  localparam logic [OP_W-1:0] OP_UP_249 = OP_W'(0);
  localparam logic [OP_W-1:0] OP_UP_239 = OP_W'(1);
  localparam logic [OP_W-1:0] OP_UP_223 = OP_W'(2);
  localparam logic [OP_W-1:0] OP_FAIL = OP_W'(3);
  localparam logic [OP_W-1:0] OP_DOWN = OP_W'(4);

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
  function automatic logic [CORR_W-1:0] add_corr(logic [CORR_W-1:0] sum,
                                                 logic [BLK_CORR_W-1:0] value);
    logic [CORR_W:0] wide;
    wide = {1'b0, sum} + (CORR_W + 1)'(value);
    return wide[CORR_W] ? '1 : wide[CORR_W-1:0];
  endfunction

  function automatic logic [COUNT_W-1:0] add_count(logic [COUNT_W-1:0] sum,
                                                   logic [BLK_CW_W-1:0] value);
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
  // The ACK-section verdict is the exception. The parser judges a section
  // three cycles after its last beat, and the receive check closes a burst
  // two cycles after its region's last beat at the earliest, so the closing
  // burst's verdict can arrive in the close cycle or one cycle later. Both
  // count for the closing burst, the later one added to its closed figures.
  logic                        close;
  logic                        close_hdr_good;
  fec_mode_e                   close_mode;
  logic      [ HDR_BITS_W-1:0] close_hdr_bits;
  logic                        close_q;
  logic                        ack_fail_late;
  logic      [     CORR_W-1:0] acc_corr_q;
  logic      [    COUNT_W-1:0] acc_failed_q;
  logic      [    COUNT_W-1:0] acc_cw_q;
  logic      [ACK_FAILS_W-1:0] acc_ack_fails_q;

  assign close = rxc_la_valid && !bst_la_linkup;
  assign close_hdr_good = rxc_la_hdr_ok;
  assign close_mode = rxc_la_mode;
  assign close_hdr_bits = rxc_la_hdr_bits;
  assign ack_fail_late = ack_la_fail && close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= 1'b0;
    end else begin
      close_q <= close;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_corr_q      <= '0;
      acc_failed_q    <= '0;
      acc_cw_q        <= '0;
      acc_ack_fails_q <= '0;
    end else if (bst_la_linkup) begin
      acc_corr_q      <= '0;
      acc_failed_q    <= '0;
      acc_cw_q        <= '0;
      acc_ack_fails_q <= '0;
    end else begin
      if (dec_la_stat_valid) begin
        acc_corr_q   <= add_corr(close ? '0 : acc_corr_q, dec_la_stat.corrected);
        acc_failed_q <= add_count(close ? '0 : acc_failed_q, dec_la_stat.failed);
        acc_cw_q     <= add_count(close ? '0 : acc_cw_q, dec_la_stat.codewords);
      end else if (close) begin
        acc_corr_q   <= '0;
        acc_failed_q <= '0;
        acc_cw_q     <= '0;
      end
      if (close) begin
        acc_ack_fails_q <= '0;
      end else if (ack_la_fail && !ack_fail_late && (acc_ack_fails_q != '1)) begin
        acc_ack_fails_q <= acc_ack_fails_q + ACK_FAILS_W'(1);
      end
    end
  end

  // BURST FIGURES
  // Failed codewords count t+1 symbol errors in the mode received.
  figures_t close_figures;

  always_comb begin
    logic [ERR_W-1:0] failed_weight;
    case (close_mode)
      MODE_RS249: failed_weight = ERR_W'(acc_failed_q) << 2;
      MODE_RS239: failed_weight = (ERR_W'(acc_failed_q) << 3) + ERR_W'(acc_failed_q);
      default: failed_weight = (ERR_W'(acc_failed_q) << 4) + ERR_W'(acc_failed_q);
    endcase
    if (close_mode == MODE_OFF) begin
      close_figures.off = 1'b1;
      close_figures.err = OFF_ERR_PER_BIT * ERR_W'(close_hdr_bits);
      close_figures.cw = OFF_UNITS;
      close_figures.fail  = FRACT_W'(rxc_la_frags_failed) + FRACT_W'(acc_ack_fails_q) +
                            FRACT_W'(ack_la_fail);
      close_figures.total = FRACT_W'(rxc_la_frags) + FRACT_W'(1);
    end else begin
      close_figures.off = 1'b0;
      close_figures.err = ERR_W'(acc_corr_q) + failed_weight;
      close_figures.cw = acc_cw_q;
      close_figures.fail  = FRACT_W'(acc_failed_q) + FRACT_W'(acc_ack_fails_q) +
                            FRACT_W'(ack_la_fail);
      close_figures.total = FRACT_W'(acc_cw_q) + FRACT_W'(1);
    end
  end

  logic     closed_valid_q;
  figures_t closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= 1'b0;
    end else begin
      closed_valid_q <= close && close_hdr_good;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      closed_q <= close_figures;
    end
  end

  // Late section failure
  figures_t closed_figures;

  always_comb begin
    closed_figures      = closed_q;
    closed_figures.fail = closed_q.fail + FRACT_W'(ack_fail_late);
  end

  // WAITING BURST
  // Bursts can end a few cycles apart (a failed or cut-off burst right after
  // a good one), well inside one evaluation. One closed burst waits, and
  // later ones are merged into it rather than lost.
  state_e   state_q;
  logic     start;
  logic     merge;
  logic     wait_valid_q;
  figures_t wait_figures_q;
  figures_t burst_q;

  assign start = (state_q == ST_IDLE) && (wait_valid_q || closed_valid_q);
  assign merge = closed_valid_q && wait_valid_q && !start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
    end else if (bst_la_linkup) begin
      wait_valid_q <= 1'b0;
    end else if (start) begin
      wait_valid_q <= wait_valid_q && closed_valid_q;
    end else if (closed_valid_q) begin
      wait_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (closed_valid_q && (wait_valid_q || !start)) begin
      wait_figures_q <= merge ? merge_figures(wait_figures_q, closed_figures) : closed_figures;
    end
    if (start) begin
      burst_q <= wait_valid_q ? wait_figures_q : closed_figures;
    end
  end

  // SMOOTHED SUMS
  logic [SMOOTH_ERR_W-1:0] smooth_err_q;
  logic [ SMOOTH_CW_W-1:0] smooth_cw_q;
  logic [SMOOTH_ERR_W-1:0] decay_err_q;
  logic [ SMOOTH_CW_W-1:0] decay_cw_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_DECAY) begin
      decay_err_q <= smooth_err_q - (smooth_err_q >> cfg.la_shift);
      decay_cw_q  <= smooth_cw_q - (smooth_cw_q >> cfg.la_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_err_q <= '0;
      smooth_cw_q  <= '0;
    end else if (bst_la_linkup) begin
      smooth_err_q <= '0;
      smooth_cw_q  <= '0;
    end else if (state_q == ST_SMOOTH) begin
      smooth_err_q <= decay_err_q + SMOOTH_ERR_W'(burst_q.err);
      smooth_cw_q  <= decay_cw_q + SMOOTH_CW_W'(burst_q.cw);
    end
  end

  // COMPARE BY MULTIPLICATION
  // Each slot compares lhs against a * b, with a up to 32 bits and b 16 bits,
  // as two 16x16 products, their sum, then the compare.
  fec_mode_e                      row_q;
  logic      [          OP_W-1:0] issue_op_q;
  logic                           issue_valid;
  logic      [        PROD_W-1:0] issue_lhs;
  logic      [   SMOOTH_CW_W-1:0] issue_a;
  logic      [LA_THRESHOLD_W-1:0] issue_b;

  assign issue_valid = (state_q == ST_ISSUE);

  always_comb begin
    case (issue_op_q)
      OP_FAIL: begin
        issue_lhs = PROD_W'({burst_q.fail, FAIL_FRAC_W'(0)});
        issue_a   = SMOOTH_CW_W'(burst_q.total);
        issue_b   = cfg.la_fail_limit;
      end
      OP_DOWN: begin
        issue_lhs = PROD_W'({smooth_err_q, METRIC_FRAC_W'(0)});
        issue_a   = smooth_cw_q;
        issue_b   = rows[row_q].leave_below;
      end
      default: begin
        issue_lhs = PROD_W'({burst_q.err, METRIC_FRAC_W'(0)});
        issue_a   = SMOOTH_CW_W'(burst_q.cw);
        issue_b   = rows[issue_op_q[FEC_MODE_W-1:0]+FEC_MODE_W'(1)].enter_above;
      end
    endcase
  end

  logic               s1_valid_q;
  logic [   OP_W-1:0] s1_op_q;
  logic [ PROD_W-1:0] s1_lhs_q;
  logic [ PART_W-1:0] s1_prod_lo_q;
  logic [ PART_W-1:0] s1_prod_hi_q;
  logic               s2_valid_q;
  logic [   OP_W-1:0] s2_op_q;
  logic [ PROD_W-1:0] s2_lhs_q;
  logic [ PROD_W-1:0] s2_prod_q;
  logic [NUM_OPS-1:0] above_q;  // lhs > a * b
  logic [NUM_OPS-1:0] below_q;  // lhs < a * b

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s1_op_q      <= issue_op_q;
      s1_lhs_q     <= issue_lhs;
      s1_prod_lo_q <= issue_a[HALF_W-1:0] * issue_b;
      s1_prod_hi_q <= issue_a[SMOOTH_CW_W-1:HALF_W] * issue_b;
    end
    if (s1_valid_q) begin
      s2_op_q   <= s1_op_q;
      s2_lhs_q  <= s1_lhs_q;
      s2_prod_q <= {s1_prod_hi_q, HALF_W'(0)} + PROD_W'(s1_prod_lo_q);
    end
    if (s2_valid_q) begin
      above_q[s2_op_q] <= s2_lhs_q > s2_prod_q;
      below_q[s2_op_q] <= s2_lhs_q < s2_prod_q;
    end
  end

  // SEQUENCER
  logic [DRAIN_W-1:0] drain_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      issue_op_q    <= '0;
      drain_count_q <= '0;
    end else if (bst_la_linkup) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_DECAY;
          end
        end
        ST_DECAY: state_q <= ST_SMOOTH;
        ST_SMOOTH: begin
          state_q    <= ST_ISSUE;
          issue_op_q <= OP_UP_249;
        end
        ST_ISSUE: begin
          if (issue_op_q == OP_DOWN) begin
            state_q       <= ST_DRAIN;
            drain_count_q <= '0;
          end else begin
            issue_op_q <= issue_op_q + OP_W'(1);
          end
        end
        ST_DRAIN: begin
          drain_count_q <= drain_count_q + DRAIN_W'(1);
          if (drain_count_q == DRAIN_W'(DRAIN_CYCLES - 1)) begin
            state_q <= ST_DECIDE;
          end
        end
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // ROW DECISION
  // The burst's own row is the strongest whose enter_above its metric
  // exceeds, or one row up when its failed fraction is over the limit. A
  // burst received with FEC off has only the header sample, so its metric
  // asks for one row up at most. The row never ends below the burst's own
  // row, and a burst that asks for the current row restarts the hold.
  logic [FEC_MODE_W-1:0] row_up_one;
  logic [FEC_MODE_W-1:0] target_metric;
  logic [FEC_MODE_W-1:0] target_fail;
  logic [FEC_MODE_W-1:0] target;
  logic [    HOLD_W-1:0] hold_q;
  logic [      HOLD_W:0] hold_next;

  assign row_up_one = (row_q == MODE_RS223) ? FEC_MODE_W'(MODE_RS223) :
      FEC_MODE_W'(row_q) + FEC_MODE_W'(1);

  always_comb begin
    if (above_q[OP_UP_223]) begin
      target_metric = FEC_MODE_W'(MODE_RS223);
    end else if (above_q[OP_UP_239]) begin
      target_metric = FEC_MODE_W'(MODE_RS239);
    end else if (above_q[OP_UP_249]) begin
      target_metric = FEC_MODE_W'(MODE_RS249);
    end else begin
      target_metric = FEC_MODE_W'(MODE_OFF);
    end
    if (burst_q.off && target_metric > row_up_one) begin
      target_metric = row_up_one;
    end
    target_fail = above_q[OP_FAIL] ? row_up_one : FEC_MODE_W'(MODE_OFF);
    target      = (target_metric > target_fail) ? target_metric : target_fail;
  end

  assign hold_next = {1'b0, hold_q} + (HOLD_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q  <= MODE_RS223;
      hold_q <= '0;
    end else if (bst_la_linkup) begin
      row_q  <= cfg.fec_initial;
      hold_q <= '0;
    end else if (state_q == ST_DECIDE) begin
      if (target > FEC_MODE_W'(row_q)) begin
        row_q  <= fec_mode_e'(target);
        hold_q <= '0;
      end else if (target < FEC_MODE_W'(row_q) && below_q[OP_DOWN]) begin
        if (hold_next >= (HOLD_W + 1)'(rows[row_q].hold_bursts)) begin
          row_q  <= fec_mode_e'(FEC_MODE_W'(row_q) - FEC_MODE_W'(1));
          hold_q <= '0;
        end else begin
          hold_q <= hold_next[HOLD_W-1:0];
        end
      end else begin
        hold_q <= '0;
      end
    end
  end

  // REQUEST
  fec_mode_e                    req_mode_q;
  logic      [FRAG_UNITS_W-1:0] req_frag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_mode_q <= MODE_RS223;
      req_frag_q <= FRAG_UNITS_W'(3);
    end else if (cfg.fec_adaptive) begin
      req_mode_q <= row_q;
      req_frag_q <= rows[row_q].frag_units_m1;
    end else begin
      req_mode_q <= cfg.fec_fixed;
      req_frag_q <= cfg.frag_units_m1;
    end
  end

  assign la_bst_req_mode = req_mode_q;
  assign la_bst_req_frag = req_frag_q;

endmodule
