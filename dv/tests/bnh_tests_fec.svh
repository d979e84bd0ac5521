  // CODEWORD FAILURE RATES

  localparam int RS_N = 255;
  localparam real GF_Q = 256.0;

  // Expected decoder outcomes of one codeword at one BER, from the binomial law of symbol errors
  typedef struct {
    real p_fail;  // reported failed
    real p_corr;  // reported corrected, at least one symbol
    real sym_mean;  // symbols reported corrected, zero when failed
    real sym_var;
    real p_tail;  // more than t symbol errors
  } cw_law_t;

  // Symbol errors X ~ Bin(255, p) with p = 1 - (1 - ber)^8, since the channel flips every bit on its
  // own. A codeword with X <= t is corrected with X symbols. One with X > t fails, unless it falls
  // within t of another codeword, which a bounded-distance decoder then reports corrected with j
  // symbols. That chance is taken as the share of words in the spheres, C(255, j) 255^j / 256^(2t)
  // for each j, as for a random word.
  function cw_law_t cw_law(int t, real ber);
    cw_law_t law;
    real p;
    real pmf;
    real mis_any;
    real mis_sym;
    real mis_sym2;
    real mis_corr;
    real shell;
    p = 1.0 - (1.0 - ber) ** 8;
    law.sym_mean = 0.0;
    law.sym_var = 0.0;
    law.p_corr = 0.0;
    law.p_tail = 0.0;

    // Terms k = 0 to t, then the tail summed on its own so that a small tail keeps its precision
    pmf = (1.0 - p) ** RS_N;
    for (int k = 0; k <= RS_N; k++) begin
      if (k <= t) begin
        law.sym_mean += k * pmf;
        law.sym_var += real'(k) * k * pmf;
        if (k > 0) law.p_corr += pmf;
      end else law.p_tail += pmf;
      if (k < RS_N) pmf = pmf * real'(RS_N - k) / real'(k + 1) * p / (1.0 - p);
    end

    // Miscorrection of a word with more than t errors
    mis_any = 0.0;
    mis_sym = 0.0;
    mis_sym2 = 0.0;
    mis_corr = 0.0;
    shell = 1.0;  // C(255, j) 255^j
    for (int j = 0; j <= t; j++) begin
      real share;
      if (j > 0) shell = shell * real'(RS_N - j + 1) / real'(j) * real'(RS_N);
      share = shell / (GF_Q ** (2 * t));
      mis_any += share;
      mis_sym += j * share;
      mis_sym2 += real'(j) * j * share;
      if (j > 0) mis_corr += share;
    end
    law.p_fail = law.p_tail * (1.0 - mis_any);
    law.p_corr += law.p_tail * mis_corr;
    law.sym_mean += law.p_tail * mis_sym;
    law.sym_var += law.p_tail * mis_sym2;
    law.sym_var -= law.sym_mean * law.sym_mean;
    return law;
  endfunction

  function bit in_band(real value, real mean, real dev);
    return value >= mean - dev && value <= mean + dev;
  endfunction

  // B's decoder counters at a start of A's burst, while its preamble is on air
  task cw_snapshot(output longint v[4], output int index, output bit done);
    int n;
    n = env.ch.bursts[SIDE_A];
    index = n - 1;
    env.apb[SIDE_B].read_counter(CNT_CW_CORRECTED, v[0]);
    env.apb[SIDE_B].read_counter(CNT_CW_FAILED, v[1]);
    env.apb[SIDE_B].read_counter(CNT_SYM_CORRECTED, v[2]);
    env.apb[SIDE_B].read_counter(CNT_BURST_RX, v[3]);
    done = env.ch.bursts[SIDE_A] == n && env.ch.cur[SIDE_A] != null && env.ch.cur[SIDE_A].beats.size() == 0;
  endtask

  // Codewords of A's bursts first to last - 1 that reached B with a good header, and their laws
  function void cw_window(int first, int last, real ber, output longint bursts, output longint cw,
                          output real fail_mean, output real fail_var, output real corr_mean,
                          output real corr_var, output real sym_mean, output real sym_var);
    bursts = 0;
    cw = 0;
    fail_mean = 0.0;
    fail_var = 0.0;
    corr_mean = 0.0;
    corr_var = 0.0;
    sym_mean = 0.0;
    sym_var = 0.0;
    foreach (env.parsed_q[SIDE_A][i]) begin
      bnh_parsed p;
      longint n;
      cw_law_t law;
      p = env.parsed_q[SIDE_A][i];
      if (p.rec.index < first || p.rec.index >= last || p.rec.dropped || !p.hdr_sure) continue;
      bursts++;
      if (p.mode == 0) continue;
      n = longint'((p.rec.beats.size() - 1) / (4 * env.irs_depth)) * env.irs_depth;
      law = cw_law(bnh_codec::mode_t_int(p.mode), ber);
      cw += n;
      fail_mean += n * law.p_fail;
      fail_var += n * law.p_fail * (1.0 - law.p_fail);
      corr_mean += n * law.p_corr;
      corr_var += n * law.p_corr * (1.0 - law.p_corr);
      sym_mean += n * law.sym_mean;
      sym_var += n * law.sym_var;
    end
  endfunction

  // One point: A's bursts at one BER until at least want codewords reached B
  task cw_point(int mode, real ber, longint want);
    longint v0[4];
    longint v1[4];
    int first;
    int last;
    bit done;
    longint bursts;
    longint cw;
    real fail_mean;
    real fail_var;
    real corr_mean;
    real corr_var;
    real sym_mean;
    real sym_var;
    real fail_limit;
    real corr_dev;
    real sym_dev;
    string tag;
    tag = $sformatf("mode %0d BER %0.0e", mode, ber);

    // Window start: the BER changes before the first beat of A's burst
    done = 0;
    while (!done && !env.stop_requested) begin
      wait_burst_start(SIDE_A);
      env.ch.set_ber(ber);
      cw_snapshot(v0, first, done);
    end

    // Window end at a later start of A, once enough codewords have been decoded
    done = 0;
    while (!done && !env.stop_requested) begin
      wait_burst_start(SIDE_A);
      cw_window(first, env.ch.bursts[SIDE_A] - 1, ber, bursts, cw, fail_mean, fail_var, corr_mean, corr_var,
                sym_mean, sym_var);
      if (cw < want) continue;
      cw_snapshot(v1, last, done);
      if (!done) bnh_log::info("codeword snapshot raced A's header beat, retried");
    end
    if (env.stop_requested) return;
    cw_window(first, last, ber, bursts, cw, fail_mean, fail_var, corr_mean, corr_var, sym_mean, sym_var);

    fail_limit = fail_mean + 5.0 * $sqrt(fail_var) + 1.0;
    corr_dev = 5.0 * $sqrt(corr_var) + 1.0;
    sym_dev = 5.0 * $sqrt(sym_var);
    $display("CW FAIL RATE %s: bursts %0d codewords %0d failed %0d expected %0.2f limit %0.2f, corrected %0d expected %0.1f +- %0.1f, symbols %0d expected %0.1f +- %0.1f",
             tag, bursts, cw, v1[1] - v0[1], fail_mean, fail_limit, v1[0] - v0[0], corr_mean, corr_dev,
             v1[2] - v0[2], sym_mean, sym_dev);
    audit_eq({tag, " bursts heard in the window"}, bursts, v1[3] - v0[3]);
    expect_true(cw >= want, {tag, " codewords"}, $sformatf("at least %0d", want), $sformatf("%0d", cw));
    expect_true(real'(v1[1] - v0[1]) <= fail_limit, {tag, " codewords failed"},
                $sformatf("at most %0.2f (%0.2f expected)", fail_limit, fail_mean), $sformatf("%0d", v1[1] - v0[1]));
    expect_true(in_band(real'(v1[0] - v0[0]), corr_mean, corr_dev), {tag, " codewords corrected"},
                $sformatf("%0.1f +- %0.1f", corr_mean, corr_dev), $sformatf("%0d", v1[0] - v0[0]));
    expect_true(in_band(real'(v1[2] - v0[2]), sym_mean, sym_dev), {tag, " symbols corrected"},
                $sformatf("%0.1f +- %0.1f", sym_mean, sym_dev), $sformatf("%0d", v1[2] - v0[2]));
  endtask

  // Failed, corrected and symbol counts of B's decoder against the binomial law, in each coded mode,
  // one way from A. With +BER the three modes run at that BER. Without it they run at 2e-3, 3e-3
  // and 4e-3, where more than half, a sixth and 0.3 % of their codewords fail. The BER also hits
  // B's one-block ACK bursts in RS(255,223), which at 5e-3 fail in a third of the exchanges and
  // starve A of acknowledgments. +CODEWORDS sets the codewords per point.
  task t_cw_fail_rate();
    real high_ber[4] = '{0.0, 2e-3, 3e-3, 4e-3};
    longint want;
    want = 8000;
    void'($value$plusargs("CODEWORDS=%d", want));
    exp_timeouts = '{-1, -1};
    burst_max = env.buf_bytes >= 256 * 1024 ? 256 * 1024 : env.buf_bytes;
    frag = 1024;
    env.keep_parsed = 1;
    bring_up(1);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 1, 1000000);
    for (int mode = 1; mode <= 3 && !env.stop_requested; mode++) begin
      if (mode != 1) begin
        // The burst in its preamble keeps the old mode, the next one takes the new
        wait_burst_start(SIDE_A);
        for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'((mode << 2) | (mode << 4)));
        wait_burst_start(SIDE_B);
        env.set_fixed_mode(mode);
      end
      cw_point(mode, ber_given ? ber : high_ber[mode], want);
    end
    stop_traffic();
    env.ch.set_ber(0.0);
    drain();
    check_counters();
  endtask

  // ADAPTATION STEP

  // A's bursts with fragments from a step to 1e-3 at the start of A's next burst, their modes,
  // and the goodput of bursts 5 to 12 after the step
  task step_measure(output real step_gbps, output int modes[$]);
    int first;
    longint bytes;
    longint span;
    longint seen;
    wait_burst_start(SIDE_A);
    env.ch.set_ber(1e-3);
    first = env.ch.bursts[SIDE_A] - 1;
    seen = env.bursts_parsed[SIDE_A];
    while (env.start_cycle[SIDE_A].size() <= first + 12 && !env.stop_requested) begin
      if (env.bursts_parsed[SIDE_A] != seen) begin
        seen = env.bursts_parsed[SIDE_A];
        if (env.last_parsed[SIDE_A].has_frags()) modes.push_back(env.last_parsed[SIDE_A].mode);
      end
      cycles(50);
    end
    burst_window(first + 4, first + 12, bytes, span);
    step_gbps = gbps(bytes, span);
    $display("STEP GOODPUT fec %0d: bursts 5 to 12 after the step, %0d bytes in %0d cycles, %0.2f Gbps",
             env.arq[SIDE_A].fixed_mode < 0 ? FEC_ADAPTIVE : env.arq[SIDE_A].fixed_mode, bytes, span, step_gbps);
  endtask

  // Adaptive FEC with the reset table, a step from 1e-6 to 1e-3 in the goodput configuration. The
  // same step is first taken in the fixed mode of the best fixed goodput at 1e-3, RS(255,239), and
  // adaptation must settle on that mode within four bursts and reach 95 % of its goodput over
  // bursts 5 to 12 after the step. The link changes to adaptive FEC while up, and adaptation then
  // has 14 bursts at 1e-6 before its step.
  localparam int STEP_BEST_MODE = 2;

  task t_adapt_step();
    int fixed_modes[$];
    int modes[$];
    int settled;
    real fixed_gbps;
    real adapt_gbps;
    goodput_setup(STEP_BEST_MODE, 0);
    env.ch.set_ber(1e-6);
    wait_data_bursts(SIDE_A, 2, 1000000);
    step_measure(fixed_gbps, fixed_modes);

    // Adaptive from A's next burst on
    env.ch.set_ber(1e-6);
    wait_burst_start(SIDE_A);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'h1 | 32'(STEP_BEST_MODE << 2) | 32'(3 << 4));
    wait_burst_start(SIDE_B);
    env.set_fixed_mode(-1);
    env.set_frag_max(4096);
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 14, 4000000);
    bnh_log::info($sformatf("mode at 1e-6: %0d", env.last_parsed[SIDE_A].mode));
    step_measure(adapt_gbps, modes);

    settled = 0;
    for (int i = modes.size() - 1; i > 0; i--)
      if (modes[i-1] != modes[modes.size()-1]) begin
        settled = i;
        break;
      end
    $display("ADAPT modes after the step: %p, settled from burst %0d", modes, settled + 1);
    $display("ADAPT STEP GOODPUT adaptive %0.2f Gbps, fixed RS(255,239) %0.2f Gbps, ratio %0.1f %%", adapt_gbps,
             fixed_gbps, fixed_gbps > 0.0 ? 100.0 * adapt_gbps / fixed_gbps : 0.0);
    expect_true(settled <= 4, "adaptation step", "mode settled within four bursts",
                $sformatf("settled at burst %0d", settled + 1));
    expect_true(modes.size() != 0 && modes[modes.size()-1] == STEP_BEST_MODE, "adaptation step",
                "RS(255,239) at 1e-3", $sformatf("mode %0d", modes.size() != 0 ? modes[modes.size()-1] : -1));
    expect_true(fixed_gbps > 0.0 && adapt_gbps >= 0.95 * fixed_gbps, "adaptation step goodput",
                $sformatf("at least 95 %% of %0.2f Gbps", fixed_gbps), $sformatf("%0.2f Gbps", adapt_gbps));
    expect_true(env.arq[0].modes_checked > 0, "adaptation", "modes checked against requests", "none");
    goodput_finish();
  endtask

  // Tests of this group, dispatched by name
  task run_fec(output bit found);
    found = 1;
    case (name)
      "cw_fail_rate": t_cw_fail_rate();
      "adapt_step": t_adapt_step();
      default: found = 0;
    endcase
  endtask
