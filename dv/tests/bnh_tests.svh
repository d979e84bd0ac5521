// TOP-LEVEL TESTS
class bnh_tests;
  bnh_env env;
  string name;
  real ber;
  bit ber_given;
  int fec;
  bit fec_given;
  int frames;
  bit frames_given;
  int num_classes;
  bit counters_valid[2];
  longint hdr_corrupted_heard[2];  // corrupted headers delivered to a side
  bit hdr_fail_exact;  // no other header can fail in this test
  bit link_stable = 1;  // no link-down, restart or extra SETUP expected
  int exp_timeouts[2] = '{0, 0};  // -1 unchecked

  // Standard timing of the dissertation's link
  longint preamble_ns = 1891;
  longint turnaround_ns = 1000;
  int raw_mbps = 128000;
  int burst_max = 256 * 1024;
  int frag = 1024;
  int lifetime_us = 60000;

  function new(bnh_env env, string name);
    string s;
    this.env = env;
    this.name = name;
    num_classes = env.num_classes;
    ber = 0.0;
    if ($value$plusargs("BER=%s", s)) begin
      ber = s.atoreal();
      ber_given = 1;
    end
    fec = 2;
    if ($value$plusargs("FEC=%d", fec)) fec_given = 1;
    frames = 40;
    if ($value$plusargs("FRAMES=%d", frames)) frames_given = 1;
    counters_valid[0] = 1;
    counters_valid[1] = 1;
  endfunction

  // BASIC STEPS
  task cycles(longint n);
    repeat (n) @(posedge env.bb[0].clk);
  endtask

  task reset_all();
    for (int s = 0; s < 2; s++) begin
      env.bb[s].rst_n <= 1'b0;
      env.apb[s].vif.presetn <= 1'b0;
    end
    env.drive_idle();
    cycles(32);
    for (int s = 0; s < 2; s++) begin
      env.bb[s].rst_n <= 1'b1;
      env.apb[s].vif.presetn <= 1'b1;
    end
    cycles(16);
  endtask

  task configure(int side, int fec_mode);
    env.apb[side].bnh_cfg(burst_max, frag, fec_mode, num_classes, lifetime_us);
  endtask

  task configure_both(int fec_mode);
    configure(SIDE_A, fec_mode);
    configure(SIDE_B, fec_mode);
    if (fec_mode != FEC_ADAPTIVE) env.set_fixed_mode(fec_mode);
    // Adaptive fragments follow the peer's request, up to the table's 4 KiB
    env.set_frag_max(fec_mode == FEC_ADAPTIVE ? 4096 : frag);
    env.parser.burst_max = burst_max;
  endtask

  task start_link(int side);
    env.ch.preamble_cycles = ns_to_cycles(preamble_ns);
    env.ch.turnaround_cycles = ns_to_cycles(turnaround_ns);
    env.ch.raw_mbps = raw_mbps;
    env.apb[side].bnh_link_up(side == SIDE_A ? ROLE_INITIATOR : ROLE_RESPONDER, preamble_ns,
                              turnaround_ns, raw_mbps);
    env.ch.timeout_cycles[side] = side == SIDE_A ? env.apb[side].t_init : env.apb[side].t_resp;
  endtask

  task wait_link(int state, int side, longint limit, output bit ok);
    longint t0;
    int st;
    t0 = bnh_log::cycle;
    ok = 0;
    while (bnh_log::cycle - t0 < limit) begin
      env.apb[side].link_state(st);
      if (st == state || (state < 0 && st != 2)) begin
        ok = 1;
        return;
      end
      cycles(1000);
    end
  endtask

  task link_up_both(longint limit = 400000);
    bit ok_a;
    bit ok_b;
    start_link(SIDE_B);
    start_link(SIDE_A);
    wait_link(2, SIDE_A, limit, ok_a);
    wait_link(2, SIDE_B, limit, ok_b);
    if (!ok_a || !ok_b)
      bnh_log::error("link-up", "both ends up", $sformatf("A up %0d, B up %0d", ok_a, ok_b));
    else begin
      bnh_log::info("link up");
      for (int s = 0; s < 2; s++) env.apb[s].read_expect(REG_IRQ_STATUS, 32'h1, 32'h1);
    end
  endtask

  task bring_up(int fec_mode);
    reset_all();
    configure_both(fec_mode);
    link_up_both();
  endtask

  function void traffic(int side, int n, int min_len = 64, int max_len = 9000, int bad_pct = 0,
                        int idle_pct = 10, int class_mask = 'hF);
    for (int c = 0; c < num_classes; c++)
      if (class_mask[c]) begin
        env.src[side][c].min_len = min_len;
        env.src[side][c].max_len = max_len;
        env.src[side][c].bad_pct = bad_pct;
        env.src[side][c].idle_pct = idle_pct;
        env.src[side][c].frames_to_send += n;
      end
  endfunction

  function void stop_traffic();
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++)
        env.src[s][c].frames_to_send = env.src[s][c].frames_sent + (env.src[s][c].cur != null);
  endfunction

  function void egress_ready(int pct);
    for (int s = 0; s < 2; s++) for (int c = 0; c < 4; c++) env.snk[s][c].ready_pct = pct;
  endfunction

  function bit sources_busy();
    for (int s = 0; s < 2; s++) for (int c = 0; c < 4; c++) if (env.src[s][c].busy()) return 1;
    return 0;
  endfunction

  function int pending_strict(int side);
    int n;
    n = 0;
    for (int c = 0; c < 4; c++)
      for (int i = 0; i < env.sb.exp_q[side][c].size(); i++) if (!env.sb.exp_q[side][c][i].may_lose) n++;
    return n;
  endfunction

  // Waits until every frame sent was delivered, or only frames that may be lost remain
  task drain(longint limit = 2000000);
    longint t0;
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < limit && !env.stop_requested) begin
      if (!sources_busy() && pending_strict(0) == 0 && pending_strict(1) == 0) break;
      cycles(500);
    end
    // Frames that may be lost get a few more exchanges
    cycles(20000);
    env.sb.settle(0);
    env.sb.settle(1);
  endtask

  // Frames under way at the ingress ports
  function void barrier(int side);
    bnh_frame in_flight[$];
    for (int c = 0; c < 4; c++) if (env.src[side][c].cur != null) in_flight.push_back(env.src[side][c].cur);
    env.sb.barrier(side, in_flight);
    env.arq[side].stream_check = 0;
  endfunction

  task stats_both();
    for (int s = 0; s < 2; s++) begin
      env.apb[s].bnh_stats();
      bnh_log::info(env.apb[s].stats_line());
    end
  endtask

  // Counters against the testbench's own counts, once traffic has stopped
  task check_counters();
    stats_both();
    for (int s = 0; s < 2; s++) begin
      longint frames_in;
      longint bytes_out;
      longint frames_bad;
      if (!counters_valid[s]) continue;
      frames_in = 0;
      bytes_out = 0;
      frames_bad = 0;
      for (int c = 0; c < 4; c++) begin
        frames_in += env.src[s][c].frames_sent;
        bytes_out += env.snk[s][c].bytes_rcvd;
        frames_bad += env.snk[s][c].frames_bad;
      end
      if (env.apb[s].cnt[CNT_FRAME_IN] != frames_in)
        bnh_log::error($sformatf("side %0d counter frames accepted", s), $sformatf("%0d", frames_in),
                       $sformatf("%0d", env.apb[s].cnt[CNT_FRAME_IN]));
      if (env.apb[s].cnt[CNT_GOODPUT_BYTES] != bytes_out)
        bnh_log::error($sformatf("side %0d counter goodput bytes", s), $sformatf("%0d", bytes_out),
                       $sformatf("%0d", env.apb[s].cnt[CNT_GOODPUT_BYTES]));
      if (env.apb[s].cnt[CNT_FRAME_BAD] != frames_bad)
        bnh_log::error($sformatf("side %0d counter frames delivered bad", s), $sformatf("%0d", frames_bad),
                       $sformatf("%0d", env.apb[s].cnt[CNT_FRAME_BAD]));
      if (env.apb[s].cnt[CNT_HDR_FAIL] < hdr_corrupted_heard[s] ||
          (hdr_fail_exact && env.apb[s].cnt[CNT_HDR_FAIL] != hdr_corrupted_heard[s]))
        bnh_log::error($sformatf("side %0d counter burst headers failed", s),
                       $sformatf("%s%0d", hdr_fail_exact ? "" : "at least ", hdr_corrupted_heard[s]),
                       $sformatf("%0d", env.apb[s].cnt[CNT_HDR_FAIL]));
      if (exp_timeouts[s] >= 0 && env.apb[s].cnt[CNT_TIMEOUT] != exp_timeouts[s])
        bnh_log::error($sformatf("side %0d counter timeouts", s), $sformatf("%0d", exp_timeouts[s]),
                       $sformatf("%0d", env.apb[s].cnt[CNT_TIMEOUT]));
      if (link_stable) begin
        if (env.apb[s].cnt[CNT_LINK_DOWN] != 0 || env.apb[s].cnt[CNT_RESTART] != 0 ||
            env.apb[s].cnt[CNT_EPOCH_DROP] != 0)
          bnh_log::error($sformatf("side %0d counters link-down, restart, other epoch", s), "0 0 0",
                         $sformatf("%0d %0d %0d", env.apb[s].cnt[CNT_LINK_DOWN], env.apb[s].cnt[CNT_RESTART],
                                   env.apb[s].cnt[CNT_EPOCH_DROP]));
        if (env.apb[s].cnt[CNT_SETUP_TX] != env.setups_sent[s])
          bnh_log::error($sformatf("side %0d counter SETUPs sent", s), $sformatf("%0d", env.setups_sent[s]),
                         $sformatf("%0d", env.apb[s].cnt[CNT_SETUP_TX]));
        env.apb[s].read_expect(REG_IRQ_STATUS, 32'h1, 32'h3);
        env.apb[s].read_expect(REG_STATUS, 32'h2, 32'h3);
      end
    end

    // Bursts sent, against the channel's count, read alone so that at most one burst passes
    for (int s = 0; s < 2; s++) begin
      longint n;
      longint seen;
      if (!counters_valid[s]) continue;
      seen = env.ch.bursts[s];
      env.apb[s].read_counter(CNT_BURST_TX, n);
      if (n < seen - 1 || n > env.ch.bursts[s])
        bnh_log::error($sformatf("side %0d counter bursts sent", s),
                       $sformatf("%0d to %0d", seen - 1, env.ch.bursts[s]), $sformatf("%0d", n));
    end
  endtask

  function void model_summary();
    for (int d = 0; d < 2; d++)
      bnh_log::info($sformatf(
                    "model %s: new %0d, resent %0d, skips %0d, acks checked %0d, sure frags checked %0d, resend duties %0d",
                    env.arq[d].name, env.arq[d].new_frags, env.arq[d].resent, env.arq[d].skips,
                    env.arq[d].acks_checked, env.arq[d].sure_checked, env.arq[d].obligations_checked));
    for (int d = 0; d < 2; d++) bnh_log::info(env.arq[d].cover_line());
    bnh_log::info(env.sb.summary(0));
    bnh_log::info(env.sb.summary(1));
  endfunction

  function void expect_true(bit cond, string tag, string expected, string seen);
    bnh_log::check(cond, tag, expected, seen);
  endfunction

  task wait_data_bursts(int side, int n, longint limit);
    longint t0;
    t0 = bnh_log::cycle;
    while (env.bursts_with_frags[side] < n && bnh_log::cycle - t0 < limit && !env.stop_requested) cycles(200);
    if (env.bursts_with_frags[side] < n)
      bnh_log::error($sformatf("side %0d bursts", side), $sformatf("%0d bursts with fragments", n),
                     $sformatf("%0d", env.bursts_with_frags[side]));
  endtask

  // Waits for the next burst of a side to start
  task wait_burst_start(int side);
    int n;
    n = env.ch.bursts[side];
    while (env.ch.bursts[side] == n && !env.stop_requested) cycles(1);
  endtask

  // Reset of one side's clk domain, with an APB write refused during it
  task clk_reset(int side, int hold_cycles);
    bit [31:0] rd;
    bit err;
    env.bb[side].rst_n <= 1'b0;
    fork
      cycles(hold_cycles);
      begin
        cycles(8);
        env.apb[side].access(1'b1, REG_SCRATCH, 32'hBAD0BAD0, rd, err);
        expect_true(err, "apb in clk reset", "PSLVERR", "OKAY");
      end
    join
    env.bb[side].rst_n <= 1'b1;
    bnh_log::info($sformatf("side %0d clk reset released", side));

    // First access right after the reset ends
    env.apb[side].access(1'b1, REG_SCRATCH, 32'h5EED0001, rd, err);
    env.apb[side].read(REG_SCRATCH, rd);
    if (err) expect_true(rd == 0, "apb after clk reset", "refused write leaves SCRATCH 0", $sformatf("%08h", rd));
    else expect_true(rd == 32'h5EED0001, "apb after clk reset", "SCRATCH 5eed0001", $sformatf("%08h", rd));
    env.apb[side].write(REG_SCRATCH, 32'h5EED0002);
    env.apb[side].read_expect(REG_CTRL, 0);
    env.apb[side].read_expect(REG_BURST_MAX, 32'h100000);
    env.apb[side].read_expect(REG_FRAG, 3);
    env.apb[side].read_expect(REG_FEC, 32'h38);
  endtask

  // Relink both ends after a failure on one of them. Both are disabled first and left quiet for
  // longer than any exchange, so that a SETUP of the new epoch cannot meet a late answer.
  task relink(int down_side, longint limit = 2000000);
    bit ok;
    int other;
    other = 1 - down_side;
    wait_link(-1, other, limit, ok);
    expect_true(ok, $sformatf("side %0d link-down", other), "link reported down", "still up");
    quiet_both();
    configure(down_side, env.arq[0].fixed_mode >= 0 ? env.arq[0].fixed_mode : FEC_ADAPTIVE);
    link_up_both();
  endtask

  task quiet_both();
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_CTRL, 0);
    cycles(env.apb[SIDE_A].t_init + 2 * env.apb[SIDE_A].turnaround_cycles);
  endtask

  // TESTS
  task t_regs();
    bit [31:0] v;
    int log_buf;
    reset_all();
    log_buf = $clog2(env.buf_bytes);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read_expect(REG_ID, ID_VALUE);
      env.apb[s].read_expect(REG_PARAMS, 32'(log_buf | (env.irs_depth << 8) | (num_classes << 16)));
      env.apb[s].read_expect(REG_CTRL, 0);
      // Live fields at reset: RS(255,239) fixed, RS(255,223) before any header, 1 KiB fragments
      env.apb[s].read_expect(REG_STATUS, 32'h032E_0000);
      env.apb[s].read_expect(REG_BURST_MAX, 32'h100000);
      env.apb[s].read_expect(REG_FRAG, 3);
      env.apb[s].read_expect(REG_FEC, 32'h38);
      env.apb[s].read_expect(REG_CLASSES, 32'((1 << num_classes) - 1));
      for (int c = 0; c < 4; c++) begin
        env.apb[s].read_expect(REG_DRR_QUANTUM + 12'(4 * c), (c < num_classes) ? 4096 : 0);
        env.apb[s].read_expect(REG_TX_LIMIT + 12'(4 * c),
                               (c < num_classes) ? 32'(env.buf_bytes / 256 / num_classes) : 0);
        env.apb[s].read_expect(REG_RX_CAP + 12'(4 * c),
                               (c < num_classes) ? 32'(env.buf_bytes / 256 / num_classes) : 0);
      end
      env.apb[s].read_expect(REG_LIFETIME_US, 500);
      env.apb[s].read_expect(REG_US_PRESCALE, 384);
      env.apb[s].read_expect(REG_PREAMBLE, 726);
      env.apb[s].read_expect(REG_TURNAROUND, 384);
      env.apb[s].read_expect(REG_TIMEOUT_INIT, 32768);
      env.apb[s].read_expect(REG_TIMEOUT_RESP, 69632);
      env.apb[s].read_expect(REG_TRIES, 4);
      env.apb[s].read_expect(REG_RX_HOLD_MAX, 32768);
      env.apb[s].read_expect(REG_FLUSH_IDLE, 3840);
      env.apb[s].read_expect(REG_MAX_FRAME, 9216);
      env.apb[s].read_expect(REG_LA_FAIL_LIMIT, 32'h800);
      env.apb[s].read_expect(REG_LA_SHIFT, 2);
      env.apb[s].read_expect(REG_LA_ROW_A + 0, 32'h0);
      env.apb[s].read_expect(REG_LA_ROW_A + 8, {16'(int'(0.05 * 256.0)), 16'(int'(0.25 * 256.0))});
      env.apb[s].read_expect(REG_LA_ROW_A + 16, {16'h0080, 16'h0100});
      env.apb[s].read_expect(REG_LA_ROW_A + 24, {16'h0280, 16'h0300});
      env.apb[s].read_expect(REG_LA_ROW_B + 0, 32'h0F04);
      env.apb[s].read_expect(REG_LA_ROW_B + 8, 32'h0F04);
      env.apb[s].read_expect(REG_LA_ROW_B + 16, 32'h0304);
      env.apb[s].read_expect(REG_LA_ROW_B + 24, 32'h0304);
      env.apb[s].read_expect(REG_IRQ_STATUS, 0);
      env.apb[s].read_expect(REG_IRQ_ENABLE, 0);
      env.apb[s].read_expect(REG_ACK_LAT_LAST, 0);
      env.apb[s].read_expect(REG_ACK_LAT_WORST, 0);
      env.apb[s].read_expect(REG_SCRATCH, 0);
      for (int i = 0; i < 32; i++) begin
        env.apb[s].read_expect(REG_CNT_LO + 12'(8 * i), 0);
        env.apb[s].read_expect(REG_CNT_HI + 12'(8 * i), 0);
      end
      env.apb[s].read_expect(12'h0FC, 0);

      // Read-write registers, unlisted addresses and interrupts
      env.apb[s].write(REG_SCRATCH, 32'hA5A55A5A);
      env.apb[s].read_expect(REG_SCRATCH, 32'hA5A55A5A);
      env.apb[s].write(REG_LIFETIME_US, 32'hFFFF1234);
      env.apb[s].read_expect(REG_LIFETIME_US, 32'h1234);
      env.apb[s].write(12'h0F8, 32'hFFFFFFFF);
      env.apb[s].read_expect(12'h0F8, 0);
      env.apb[s].write(REG_ID, 0);
      env.apb[s].read_expect(REG_ID, ID_VALUE);
      env.apb[s].write(REG_IRQ_TEST, 32'h10);
      env.apb[s].read_expect(REG_IRQ_STATUS, 32'h10, 32'h1FF);
      expect_true(!env.apb[s].vif.irq, "irq", "low while disabled", "high");
      env.apb[s].write(REG_IRQ_ENABLE, 32'h10);
      cycles(8);
      expect_true(env.apb[s].vif.irq, "irq", "high when enabled", "low");
      env.apb[s].write(REG_IRQ_STATUS, 32'h10);
      env.apb[s].read_expect(REG_IRQ_STATUS, 0, 32'h1FF);
      cycles(8);
      expect_true(!env.apb[s].vif.irq, "irq", "low after clear", "high");
      env.apb[s].read(REG_STATUS, v);
    end
  endtask

  task t_smoke();
    bring_up(fec_given ? fec : 2);
    egress_ready(70);
    traffic(SIDE_A, frames_given ? frames : 25);
    traffic(SIDE_B, frames_given ? frames : 25);
    drain();
    check_counters();
  endtask

  task t_goodput();
    int data_idx[$];
    longint c1;
    longint c5;
    longint b1;
    longint b5;
    real gbps;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 1024 * 1024 : env.buf_bytes / 4;
    frag = 1024;
    lifetime_us = 60000;
    bring_up(2);
    env.ch.set_ber(ber_given ? ber : 1e-4);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 7, 3000000);
    stop_traffic();

    for (int i = 0; i < env.start_data[SIDE_A].size(); i++)
      if (env.start_data[SIDE_A][i]) data_idx.push_back(i);
    if (data_idx.size() >= 6) begin
      c1 = env.start_cycle[SIDE_A][data_idx[1]];
      c5 = env.start_cycle[SIDE_A][data_idx[5]];
      b1 = env.start_bytes[SIDE_A][data_idx[1]];
      b5 = env.start_bytes[SIDE_A][data_idx[5]];
      gbps = real'(b5 - b1) * 8.0 / (real'(c5 - c1) * CLK_NS);
      $display("GOODPUT %0.2f Gbps over bursts 2 to 5 (%0d bytes in %0d cycles), target 100 Gbps",
               gbps, b5 - b1, c5 - c1);
      if (env.buf_bytes >= 2 * 1024 * 1024)
        expect_true(gbps >= 100.0, "goodput", "at least 100 Gbps", $sformatf("%0.2f Gbps", gbps));
      else $display("GOODPUT target applies to the default build only");
    end
    drain();
    check_counters();
  endtask

  task t_ber();
    exp_timeouts = '{-1, -1};
    lifetime_us = 60000;
    bring_up(fec_given ? fec : 0);
    env.ch.set_ber(ber_given ? ber : 1e-4);
    egress_ready(80);
    traffic(SIDE_A, frames_given ? frames : 30);
    traffic(SIDE_B, frames_given ? frames : 30);
    drain();
    check_counters();
  endtask

  task t_reset_clk(bit mid_burst);
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    bring_up(fec_given ? fec : 2);
    egress_ready(90);
    traffic(SIDE_A, frames_given ? frames : 20);
    traffic(SIDE_B, mid_burst ? 100000 : (frames_given ? frames : 40), 64, 9000, 0, 0);
    wait_data_bursts(SIDE_B, 2, 1000000);
    if (mid_burst) begin
      longint t0;
      // Cut the responder off in the middle of a burst with fragments
      t0 = bnh_log::cycle;
      while (!(env.ch.state[SIDE_B] == 2 && env.ch.cur[SIDE_B].beats.size() > 200) &&
             !env.stop_requested && bnh_log::cycle - t0 < 1000000)
        cycles(1);
      expect_true(env.ch.state[SIDE_B] == 2, "cut burst", "B in mid-burst", "no long burst from B");
      stop_traffic();
    end else cycles($urandom_range(20000, 1000));
    barrier(SIDE_A);
    barrier(SIDE_B);
    counters_valid[SIDE_B] = 0;
    counters_valid[SIDE_A] = 0;
    clk_reset(SIDE_B, mid_burst ? 40 : 300);
    relink(SIDE_B);
    barrier(SIDE_A);
    barrier(SIDE_B);
    traffic(SIDE_A, 10);
    traffic(SIDE_B, 10);
    drain();
    check_counters();
    env.apb[SIDE_B].read_expect(REG_SCRATCH, 32'h5EED0002);
    env.apb[SIDE_A].bnh_stats();
    expect_true(env.apb[SIDE_A].cnt[CNT_LINK_DOWN] >= 1, "A link-downs", "at least 1", "0");
    expect_true(env.apb[SIDE_A].cnt[CNT_TIMEOUT] >= 1, "A timeouts", "at least 1", "0");
    if (mid_burst)
      expect_true(env.apb[SIDE_A].cnt[CNT_TRUNC_RX] >= 1, "A bursts cut off", "at least 1", "0");
  endtask

  task t_reset_pclk();
    bit [31:0] rd;
    bit err;
    bring_up(fec_given ? fec : 2);
    egress_ready(90);
    traffic(SIDE_A, frames_given ? frames : 20);
    traffic(SIDE_B, frames_given ? frames : 20);
    cycles(20000);
    env.apb[SIDE_B].write(REG_SCRATCH, 32'h11111111);

    // A write cut off by presetn, then an access on the first edge after
    fork
      env.apb[SIDE_B].access(1'b1, REG_SCRATCH, 32'h22222222, rd, err);
      begin
        repeat (2) @(posedge env.apb[SIDE_B].vif.pclk);
        env.apb[SIDE_B].vif.presetn <= 1'b0;
        env.apb[SIDE_B].idle();
        repeat (6) @(posedge env.apb[SIDE_B].vif.pclk);
        env.apb[SIDE_B].vif.presetn <= 1'b1;
      end
    join
    env.apb[SIDE_B].read(REG_SCRATCH, rd);
    expect_true(rd == 32'h11111111 || rd == 32'h22222222, "apb after pclk reset",
                "cut write whole or not at all", $sformatf("%08h", rd));
    env.apb[SIDE_B].write(REG_SCRATCH, 32'h33333333);
    env.apb[SIDE_B].read_expect(REG_SCRATCH, 32'h33333333);
    env.apb[SIDE_B].read_expect(REG_CTRL, 32'h3);
    env.apb[SIDE_B].read_expect(REG_BURST_MAX, 32'(burst_max));
    cycles(5000);
    env.apb[SIDE_B].read_expect(REG_SCRATCH, 32'h33333333);
    drain();
    check_counters();
    expect_true(env.apb[SIDE_A].cnt[CNT_LINK_DOWN] == 0 && env.apb[SIDE_B].cnt[CNT_LINK_DOWN] == 0,
                "link-downs", "none after a pclk reset", "some");
  endtask

  task t_ack_loss();
    int drops;
    bring_up(fec_given ? fec : 2);
    traffic(SIDE_A, frames_given ? frames : 40, 64, 9000, 0, 0);
    for (int i = 0; i < 3; i++) begin
      longint n;
      n = env.bursts_with_frags[SIDE_A];
      while (env.bursts_with_frags[SIDE_A] == n && !env.stop_requested) cycles(100);
      env.ch.drop_next[SIDE_B] = 1;
      while (env.ch.drop_next[SIDE_B] != 0 && !env.stop_requested) cycles(100);
      drops++;
      if (!sources_busy()) break;
    end
    exp_timeouts = '{drops, 0};
    drain();
    check_counters();
    expect_true(env.apb[SIDE_A].cnt[CNT_TIMEOUT] >= drops, "A timeouts", $sformatf("at least %0d after as many lost ACK bursts", drops),
                $sformatf("%0d", env.apb[SIDE_A].cnt[CNT_TIMEOUT]));
  endtask

  task t_hdr_corrupt();
    hdr_fail_exact = 1;
    bring_up(fec_given ? fec : 2);
    traffic(SIDE_A, frames_given ? frames : 30);
    traffic(SIDE_B, frames_given ? frames : 30);
    for (int i = 0; i < 6; i++) begin
      int s;
      s = i % 2;
      cycles($urandom_range(20000, 2000));
      env.ch.hdr_corrupt_next[s] = 1;
      while (env.ch.hdr_corrupt_next[s] != 0 && !env.stop_requested) cycles(100);
      hdr_corrupted_heard[1-s]++;
    end
    drain();
    check_counters();
  endtask

  task t_sched();
    longint b0[4];
    longint b1[4];
    longint share_sum;
    burst_max = 64 * 1024;
    reset_all();
    configure_both(2);
    for (int c = 1; c < 4; c++) env.apb[SIDE_A].write(REG_DRR_QUANTUM + 12'(4 * c), 32'(2048 << (c - 1)));
    link_up_both();
    traffic(SIDE_A, 100000, 64, 9000, 0, 0, 'hE);
    traffic(SIDE_A, 200, 64, 1500, 0, 95, 'h1);
    wait_data_bursts(SIDE_A, 4, 2000000);
    b0 = env.arq[0].new_bytes;
    wait_data_bursts(SIDE_A, 16, 4000000);
    b1 = env.arq[0].new_bytes;
    stop_traffic();
    if (num_classes == 4) begin
      share_sum = (b1[1] - b0[1]) + (b1[2] - b0[2]) + (b1[3] - b0[3]);
      for (int c = 1; c < 4; c++) begin
        real share;
        real want;
        share = real'(b1[c] - b0[c]) / real'(share_sum);
        want = real'(1 << (c - 1)) / 7.0;
        $display("DRR class %0d share %0.3f, quantum share %0.3f", c, share, want);
        expect_true(share > want * 0.8 && share < want * 1.2, $sformatf("DRR share class %0d", c),
                    $sformatf("%0.3f within 20%%", want), $sformatf("%0.3f", share));
      end
    end

    // Class 0 saturated beside class 1: strict priority
    drain();
    if (num_classes >= 2) begin
      traffic(SIDE_A, 100000, 64, 9000, 0, 0, 'h3);
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 3, 2000000);
      b0 = env.arq[0].new_bytes;
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 6, 2000000);
      b1 = env.arq[0].new_bytes;
      stop_traffic();
      $display("strict priority: class 0 %0d bytes, class 1 %0d bytes", b1[0] - b0[0], b1[1] - b0[1]);
      expect_true((b1[1] - b0[1]) * 20 < (b1[0] - b0[0]), "class 0 strict priority",
                  "class 1 below 5% of class 0 while class 0 is backlogged",
                  $sformatf("%0d vs %0d", b1[1] - b0[1], b1[0] - b0[0]));
      drain();
    end
    check_counters();
  endtask

  task t_flush();
    longint t0;
    bnh_frame f;
    bring_up(2);
    for (int c = 0; c < num_classes; c++) begin
      f = new();
      f.fill(64 + 37 * c, 0);
      env.src[SIDE_A][c].directed.push_back(f);
      t0 = bnh_log::cycle;
      while (env.sb.pending(SIDE_A) == 0 && env.src[SIDE_A][c].busy()) cycles(10);
      while (env.sb.pending(SIDE_A) != 0 && bnh_log::cycle - t0 < 100000) cycles(100);
      expect_true(env.sb.pending(SIDE_A) == 0, $sformatf("flush class %0d", c),
                  "lone frame delivered within 100000 cycles", "still pending");
      bnh_log::info($sformatf("lone frame on class %0d delivered after %0d cycles", c, bnh_log::cycle - t0));
    end
    drain();
    check_counters();
  endtask

  task t_maxframe();
    bring_up(2);
    env.apb[SIDE_A].write(REG_MAX_FRAME, 2000);
    env.apb[SIDE_B].write(REG_MAX_FRAME, 2000);
    env.sb.max_frame = 2000;
    env.arq[0].max_frame = 2000;
    env.arq[1].max_frame = 2000;
    traffic(SIDE_A, frames_given ? frames : 20, 64, 4000);
    traffic(SIDE_B, frames_given ? frames : 20, 1900, 2100);
    drain();
    check_counters();
  endtask

  task t_badframe();
    bring_up(2);
    egress_ready(60);
    traffic(SIDE_A, frames_given ? frames : 30, 64, 9000, 25);
    traffic(SIDE_B, frames_given ? frames : 30, 64, 9000, 25);
    drain();
    check_counters();
  endtask

  task t_egress_stall();
    int stalled;
    longint t0;
    bring_up(2);
    stalled = num_classes - 1;
    env.snk[SIDE_B][stalled].stalled = 1;
    traffic(SIDE_A, frames_given ? frames : 30);
    traffic(SIDE_A, 300, 64, 9000, 0, 0, 1 << stalled);
    t0 = bnh_log::cycle;
    if (num_classes > 1) begin
      bit others_done;
      others_done = 0;
      while (!others_done && bnh_log::cycle - t0 < 3000000 && !env.stop_requested) begin
        cycles(1000);
        others_done = 1;
        for (int c = 0; c < stalled; c++)
          if (env.src[SIDE_A][c].busy() || env.sb.exp_q[SIDE_A][c].size() != 0) others_done = 0;
      end
      expect_true(others_done, "egress stall", "classes beside the stalled one delivered", "blocked");
      bnh_log::info($sformatf("other classes done in %0d cycles with class %0d stalled", bnh_log::cycle - t0,
                              stalled));
    end else cycles(50000);
    env.snk[SIDE_B][stalled].stalled = 0;
    drain();
    check_counters();
  endtask

  task t_ack_latency();
    longint cw_expected[2];
    bring_up(3);
    env.ch.cw_errors = 16;
    traffic(SIDE_A, frames_given ? frames : 20);
    traffic(SIDE_B, frames_given ? frames : 20);
    drain();
    for (int s = 0; s < 2; s++) begin
      bit [31:0] last;
      bit [31:0] worst;
      env.apb[s].read(REG_ACK_LAT_LAST, last);
      env.apb[s].read(REG_ACK_LAT_WORST, worst);
      $display("ACK latency side %0d: last %0d worst %0d cycles (limit 384)", s, last[15:0], worst[15:0]);
      // The last block's decode alone needs 2t = 32 Berlekamp-Massey steps after its last beat
      expect_true(worst[15:0] >= 32 && worst[15:0] <= 384, $sformatf("side %0d ACK_LAT_WORST", s),
                  "32 to 384 cycles", $sformatf("%0d", worst[15:0]));
      expect_true(last[15:0] >= 32, $sformatf("side %0d ACK_LAT_LAST", s), "at least 32 cycles",
                  $sformatf("%0d", last[15:0]));
      expect_true(last[15:0] <= worst[15:0], $sformatf("side %0d ACK_LAT_LAST", s), "at most worst",
                  $sformatf("%0d", last[15:0]));
    end
    check_counters();
    for (int s = 0; s < 2; s++)
      expect_true(env.apb[s].cnt[CNT_CW_FAILED] == 0, $sformatf("side %0d codewords failed", s),
                  "0 at t errors", $sformatf("%0d", env.apb[s].cnt[CNT_CW_FAILED]));
  endtask

  task t_expiry();
    bit ok;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    lifetime_us = 100;
    burst_max = 64 * 1024;
    bring_up(2);
    traffic(SIDE_A, 200, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);

    // Dead link: everything lost in both directions
    barrier(SIDE_A);
    env.ch.drop_pct = 100;
    wait_link(-1, SIDE_A, 3000000, ok);
    expect_true(ok, "dead link", "A reports link-down", "still up");
    stop_traffic();
    barrier(SIDE_A);
    cycles(3 * 38400);
    env.ch.drop_pct = 0;
    counters_valid[SIDE_A] = 0;
    counters_valid[SIDE_B] = 0;
    quiet_both();
    link_up_both();
    cycles(50000);
    env.apb[SIDE_A].bnh_stats();
    expect_true(env.apb[SIDE_A].cnt[CNT_FRAG_EXPIRED] + env.apb[SIDE_A].cnt[CNT_UNSENT_EXPIRED] > 0,
                "expiry counters", "fragments expired after three lifetimes", "none");
    barrier(SIDE_A);
    traffic(SIDE_A, 10);
    drain();
    check_counters();
  endtask

  task t_frag_lost();
    exp_timeouts = '{-1, -1};
    bring_up(fec_given ? fec : 2);
    traffic(SIDE_A, frames_given ? frames : 60, 64, 9000, 0, 0);
    for (int i = 0; i < 5; i++) begin
      env.ch.kill_block_next[SIDE_A] = 2;
      while (env.ch.kill_block_next[SIDE_A] >= 0 && !env.stop_requested && sources_busy()) cycles(100);
    end
    env.ch.kill_block_next[SIDE_A] = -1;
    drain();
    check_counters();
    expect_true(env.arq[0].obligations_checked > 0, "resend duties", "some seqs owed after lost blocks",
                "none checked");
    expect_true(env.apb[SIDE_A].cnt[CNT_FRAG_RESENT] > 0, "A fragments resent", "some", "0");
  endtask

  task t_expiry_held();
    int held;
    lifetime_us = 200;
    burst_max = 64 * 1024;
    bring_up(2);
    held = (num_classes > 1) ? 1 : 0;
    traffic(SIDE_A, frames_given ? frames : 30, 64, 9000, 0, 20);
    env.src[SIDE_A][held].pause_at_beat = 3;
    env.src[SIDE_A][held].pause_cycles = 3 * 200 * 384;
    env.src[SIDE_A][held].pause_may_lose = 1;
    env.arq[SIDE_A].stream_check = 0;
    env.src[SIDE_A][held].min_len = 1000;
    // Frames of the held class may all be lost; the other classes may not
    for (int t = 0; t < 4 * 200 * 384 && !env.stop_requested; t += 1000) begin
      bnh_frame in_flight[$];
      for (int i = 0; i < env.sb.exp_q[SIDE_A][held].size(); i++) env.sb.exp_q[SIDE_A][held][i].may_lose = 1;
      if (env.src[SIDE_A][held].cur != null) env.src[SIDE_A][held].cur.may_lose = 1;
      env.sb.lossy[SIDE_A] = 1;
      cycles(1000);
    end
    drain();
    check_counters();
  endtask

  task t_setup_lost();
    exp_timeouts = '{-1, -1};
    reset_all();
    configure_both(2);
    env.ch.target_btype[SIDE_A] = int'(BURST_SETUP);
    env.ch.kill_block_next[SIDE_A] = 0;
    env.ch.target_btype[SIDE_B] = int'(BURST_SETUP_ACK);
    env.ch.kill_block_next[SIDE_B] = 0;
    link_up_both(4000000);
    expect_true(env.ch.kill_block_next[SIDE_A] < 0, "SETUP ACK section", "destroyed once", "not hit");
    env.ch.target_btype[SIDE_A] = -1;
    env.ch.target_btype[SIDE_B] = -1;
    traffic(SIDE_A, frames_given ? frames : 20);
    traffic(SIDE_B, frames_given ? frames : 20);
    drain();
    check_counters();
  endtask

  task t_byte_bursts();
    exp_timeouts = '{-1, -1};
    bring_up(fec_given ? fec : 2);
    env.ch.byte_burst_pct = 50;
    env.ch.byte_burst_max = 200;
    traffic(SIDE_A, frames_given ? frames : 30);
    traffic(SIDE_B, frames_given ? frames : 30);
    drain();
    check_counters();
  endtask

  task t_lost_preamble();
    exp_timeouts = '{-1, -1};
    lifetime_us = 60000;
    bring_up(fec_given ? fec : 2);
    env.ch.drop_pct = 5;
    traffic(SIDE_A, frames_given ? frames : 30);
    traffic(SIDE_B, frames_given ? frames : 30);
    drain();
    check_counters();
  endtask

  // CRC-32 model against zlib vectors; header code round trip
  task t_crc();
    int fd;
    int n;
    string path;
    path = "dv/tests/cases/crc32_vectors.txt";
    void'($value$plusargs("CRC_VECTORS=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      bnh_log::error("crc vectors", {"readable ", path}, "cannot open");
      return;
    end
    n = 0;
    while (!$feof(fd)) begin
      string line;
      string hex;
      bit [31:0] want;
      byte unsigned data[$];
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 3 || line[0] == "#") continue;
      if ($sscanf(line, "%s %h", hex, want) != 2) begin
        bnh_log::error("crc vectors", "data and CRC", line);
        break;
      end
      if (hex != "-")
        for (int i = 0; i + 1 < hex.len(); i += 2) data.push_back(byte'(hex.substr(i, i + 1).atohex()));
      if (bnh_codec::crc32_bytes(data) != want)
        bnh_log::error("crc32", $sformatf("%08h for %0d bytes", want, data.size()),
                       $sformatf("%08h", bnh_codec::crc32_bytes(data)));
      n++;
    end
    $fclose(fd);
    expect_true(n >= 10, "crc vectors", "at least 10 vectors", $sformatf("%0d", n));
    bnh_log::info($sformatf("%0d CRC-32 vectors checked", n));

    // Golay words: every single, double and triple error stays within three of the codeword
    for (int i = 0; i < 200; i++) begin
      bit [103:0] f;
      bit [103:0] g;
      bit [255:0] blk;
      f = {$urandom(), $urandom(), $urandom(), $urandom()};
      blk = bnh_codec::hdr_encode(f);
      expect_true(bnh_codec::hdr_decode_clean(blk, g) && g == f, "header code", "round trip", "mismatch");
      expect_true(blk[255:240] == 0, "header code", "bytes 30 and 31 zero", "set");
      blk[$urandom_range(239)] ^= 1'b1;
      expect_true(!bnh_codec::hdr_decode_clean(blk, g), "header code", "one flip detected", "accepted");
    end
    for (int m = 0; m < 4096; m++) begin
      bit [23:0] c;
      c = bnh_codec::golay_enc(12'(m));
      if (m != 0) expect_true($countones(c) >= 8, "golay", "weight at least 8", $sformatf("%0d", $countones(c)));
    end
  endtask

  // RS parity of the model against reedsolo vectors
  task t_rs_vectors();
    int fd;
    int n;
    string path;
    path = "dv/tests/cases/rs_parity_vectors.txt";
    void'($value$plusargs("RS_VECTORS=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      bnh_log::error("rs vectors", {"readable ", path}, "cannot open");
      return;
    end
    n = 0;
    while (!$feof(fd)) begin
      string line;
      string dhex;
      string phex;
      int mode;
      byte unsigned data[];
      byte unsigned par[];
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 3 || line[0] == "#") continue;
      if ($sscanf(line, "%d %s %s", mode, dhex, phex) != 3) break;
      data = new[dhex.len() / 2];
      foreach (data[i]) data[i] = byte'(dhex.substr(2 * i, 2 * i + 1).atohex());
      bnh_codec::rs_parity(mode, data, par);
      foreach (par[i])
        if (par[i] != byte'(phex.substr(2 * i, 2 * i + 1).atohex())) begin
          bnh_log::error($sformatf("rs parity mode %0d", mode), phex.substr(2 * i, 2 * i + 1),
                         $sformatf("%02h at parity %0d", par[i], i));
          break;
        end
      n++;
    end
    $fclose(fd);
    expect_true(n == 12, "rs vectors", "12 vectors", $sformatf("%0d", n));
  endtask

  // Builds a burst the way the format says, for the parser's own check
  function bnh_burst_rec build_burst(int mode, int ack_base, bit ack_bits[$], int nfrag, output int nbytes);
    bnh_burst_rec r;
    byte unsigned region[$];
    burst_hdr_t h;
    bit [31:0] crc;
    int span;
    int body;
    int k;
    int sym;
    int per_block;
    span = ack_bits.size();

    // ACK section as BITMAP
    body = 4 * ((span + 31) / 32);
    region.push_back(8'(ack_base));
    region.push_back(8'(ack_base >> 8));
    region.push_back(8'(ack_base + span));
    region.push_back(8'((ack_base + span) >> 8));
    region.push_back(span == 0 ? 0 : 1);
    region.push_back(0);
    region.push_back(8'(span == 0 ? 0 : body));
    region.push_back(0);
    for (int i = 0; i < 32; i++) region.push_back(i == 16 ? 8'h40 : 8'h00);
    if (span != 0)
      for (int i = 0; i < body; i++) begin
        byte unsigned b;
        b = 0;
        for (int j = 0; j < 8; j++) if (8 * i + j < span) b[j] = ack_bits[8*i+j];
        region.push_back(b);
      end
    crc = bnh_codec::crc32_bytes(region);
    for (int i = 0; i < 4; i++) region.push_back(crc[8*i+:8]);
    h = '0;
    h.btype = BURST_DATA;
    h.epoch = 1;
    h.mode = fec_mode_e'(mode);
    h.ack_len = 16'(region.size());

    // Fragments and END
    for (int f = 0; f < nfrag + 1; f++) begin
      frag_hdr_t fh;
      bit [255:0] blk;
      byte unsigned payload[$];
      int len;
      fh = '0;
      len = (f == nfrag) ? 0 : 1 + $urandom_range(1100);
      fh.ftype = (f == nfrag) ? FRAG_END : FRAG_DATA;
      if (f < nfrag) begin
        fh.seq = 16'(f);
        fh.class_seq = 16'(f);
        fh.len_m1 = 12'(len - 1);
        fh.brk = (f == 0);
      end
      blk = bnh_codec::hdr_encode(fh);
      for (int i = 0; i < 32; i++) region.push_back(blk[8*i+:8]);
      if (f == nfrag) break;
      for (int i = 0; i < len; i++) payload.push_back(8'($urandom()));
      foreach (payload[i]) region.push_back(payload[i]);
      for (int i = len; i % 4 != 0; i++) region.push_back(0);
      crc = bnh_codec::crc32_bytes(payload);
      for (int i = 0; i < 4; i++) region.push_back(crc[8*i+:8]);
      for (int i = 32 + ((len + 3) & ~3) + 4; i < 288; i++) region.push_back(0);
    end
    nbytes = region.size();

    r = new();
    r.killed_block = -1;
    r.beats.push_back({bnh_codec::hdr_encode(h), bnh_codec::hdr_encode(h)});
    k = bnh_codec::mode_k_int(mode);
    sym = 64 / env.irs_depth;
    per_block = env.irs_depth * k;
    while (region.size() % per_block != 0) region.push_back(0);
    for (int blk = 0; blk < region.size() / per_block; blk++) begin
      byte unsigned cw[16][256];
      for (int lane = 0; lane < 16; lane++) for (int s = 0; s < 256; s++) cw[lane][s] = 0;
      // Region bytes in beat order
      begin
        int pos;
        pos = blk * per_block;
        for (int b = 0; b < 4 * env.irs_depth; b++)
          for (int i = 0; i < 64; i++) begin
            int slot;
            slot = b * sym + i % sym;
            if (slot >= 1 && slot <= k) cw[i/sym][slot] = region[pos++];
          end
      end
      for (int lane = 0; lane < env.irs_depth; lane++) begin
        byte unsigned data[];
        byte unsigned par[];
        data = new[k];
        for (int s = 0; s < k; s++) data[s] = cw[lane][1+s];
        bnh_codec::rs_parity(mode, data, par);
        for (int s = 0; s < 255 - k; s++) cw[lane][k+1+s] = par[s];
      end
      for (int b = 0; b < 4 * env.irs_depth; b++) begin
        bit [511:0] d;
        for (int i = 0; i < 64; i++) d[8*i+:8] = cw[i/sym][b*sym+i%sym];
        r.beats.push_back(d);
      end
    end
    r.hdr_seen = r.beats[0];
    return r;
  endfunction

  // Parser and ACK checks against bursts built here, good and spoilt
  task t_parser();
    bit bits[$];
    bnh_burst_rec r;
    bnh_parsed p;
    int nbytes;
    int errs_before;
    int saved;
    int sym;
    bit flagged[3];
    t_rs_vectors();
    for (int i = 0; i < 40; i++) bits.push_back(i == 39 || (i > 0 && i % 3 != 0));
    r = build_burst(2, 100, bits, 5, nbytes);
    p = env.parser.parse(r);
    expect_true(p.ok && p.ack_ok, "parser", "good burst parsed", "refused");
    expect_true(p.frags.size() == 5, "parser", "5 fragments", $sformatf("%0d", p.frags.size()));
    expect_true(p.ack_base == 100 && p.ack_end == 140, "parser ack", "base 100 end 140",
                $sformatf("%0d %0d", p.ack_base, p.ack_end));
    for (int i = 0; i < 40; i++)
      expect_true(p.is_resolved(100 + i) == bits[i], "parser ack bits", $sformatf("bit %0d", i), "differs");
    expect_true(p.cap[0] == 'h40, "parser ack capacity", "64 blocks", $sformatf("%0d", p.cap[0]));
    expect_true(p.hdr_sure && p.clean_blocks > 100, "outlook", "clean burst sure", "not sure");

    // Every spoilt copy must be flagged; the expected reports are not counted
    saved = bnh_log::errors;
    bnh_log::quiet = 1;
    errs_before = bnh_log::errors;
    r = build_burst(2, 100, bits, 5, nbytes);
    r.beats[3][100] ^= 1'b1;
    p = env.parser.parse(r);
    flagged[0] = bnh_log::errors > errs_before;
    errs_before = bnh_log::errors;
    r = build_burst(3, 7, bits, 2, nbytes);
    r.beats[0][300] ^= 1'b1;
    p = env.parser.parse(r);
    flagged[1] = bnh_log::errors > errs_before;
    errs_before = bnh_log::errors;
    r = build_burst(2, 7, bits, 3, nbytes);
    r.beats[1][8*45+:8] ^= 8'h01;
    p = env.parser.parse(r);
    flagged[2] = bnh_log::errors > errs_before;
    bnh_log::quiet = 0;
    bnh_log::errors = saved;
    expect_true(flagged[0], "parser", "flipped parity bit flagged", "accepted");
    expect_true(flagged[1], "parser", "spoilt header copy flagged", "accepted");
    expect_true(flagged[2], "parser", "spoilt ACK section flagged", "accepted");

    // Outlook: t symbol errors per codeword are sure, t+1 are not
    r = build_burst(2, 0, bits, 5, nbytes);
    sym = 64 / env.irs_depth;
    for (int slot = 1; slot <= 8; slot++) r.err_pos.push_back(64 * (1 + slot / sym) + slot % sym);
    p = env.parser.parse(r);
    expect_true(p.clean_blocks > 0, "outlook", "8 errors in a lane at t=8 clean", "not clean");
    r.err_pos.push_back(64 * (1 + 9 / sym) + 9 % sym);
    p = env.parser.parse(r);
    expect_true(p.clean_blocks == 0, "outlook", "9 errors in lane 0 at t=8 lost",
                $sformatf("%0d", p.clean_blocks));
  endtask

  // Sent fragments expire while their blocks keep being destroyed: SKIPs on a live link
  task t_skip();
    longint t0;
    link_stable = 1;
    exp_timeouts = '{-1, -1};
    lifetime_us = 100;
    burst_max = 64 * 1024;
    bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    barrier(SIDE_A);
    t0 = bnh_log::cycle;
    // Every block after the first of A's bursts is destroyed for three lifetimes
    while (bnh_log::cycle - t0 < 3 * 100 * 384 && !env.stop_requested) begin
      bnh_frame in_flight[$];
      env.ch.kill_block_next[SIDE_A] = 1;
      cycles(200);
      for (int c = 0; c < 4; c++) if (env.src[SIDE_A][c].cur != null) in_flight.push_back(env.src[SIDE_A][c].cur);
      env.sb.barrier(SIDE_A, in_flight);
    end
    env.ch.kill_block_next[SIDE_A] = -1;
    stop_traffic();
    barrier(SIDE_A);
    cycles(20000);
    traffic(SIDE_A, 10);
    drain();
    check_counters();
    expect_true(env.arq[0].skips > 0, "SKIPs", "expired sent fragments skipped", "none on air");
    expect_true(env.apb[SIDE_A].cnt[CNT_SKIP_SENT] > 0 && env.apb[SIDE_B].cnt[CNT_SKIP_RCVD] > 0,
                "SKIP counters", "sent at A and received at B",
                $sformatf("%0d and %0d", env.apb[SIDE_A].cnt[CNT_SKIP_SENT], env.apb[SIDE_B].cnt[CNT_SKIP_RCVD]));
  endtask

  // DIRECTED CASES AND MEASUREMENTS
`include "bnh_tests_corner.svh"
`include "bnh_tests_perf.svh"
`include "bnh_tests_rx.svh"
`include "bnh_tests_closure.svh"
`include "bnh_tests_audit.svh"
`include "bnh_tests_fec.svh"
`include "bnh_tests_link.svh"
`include "bnh_tests_rxq.svh"
`include "bnh_tests_mutants.svh"
`include "bnh_tests_fecoff.svh"
`include "bnh_tests_verif.svh"
`include "bnh_tests_xchg.svh"
`include "bnh_tests_drops.svh"
`include "bnh_tests_sched.svh"
`include "bnh_tests_rxend.svh"
`include "bnh_tests_cut_count.svh"
`include "bnh_tests_cut_noroom.svh"
`include "bnh_tests_harq_perf.svh"
`include "bnh_tests_harq.svh"
`include "bnh_tests_harq_cover.svh"
`include "bnh_tests_link_race.svh"
`include "bnh_tests_harq_edge.svh"
`include "bnh_tests_burst_race.svh"
`include "bnh_tests_apb_reset.svh"
`include "bnh_tests_ldn_decision.svh"
`include "bnh_tests_tight_pace.svh"
`include "bnh_tests_live_regs.svh"
`include "bnh_tests_harq_ldn_replay.svh"

  task run();
    bit found;
    string rand_state;
    bnh_log::info({"test ", name});
    // The watcher's fork must leave this process's random sequence as it was
    rand_state = process::self().get_randstate();
    fork
      harq_cover_watch();
    join_none
    process::self().set_randstate(rand_state);
    run_corner(found);
    if (!found) run_perf(found);
    if (!found) run_rx(found);
    if (!found) run_closure(found);
    if (!found) run_audit(found);
    if (!found) run_fec(found);
    if (!found) run_link(found);
    if (!found) run_rxq(found);
    if (!found) run_mutants(found);
    if (!found) run_fecoff(found);
    if (!found) run_verif(found);
    if (!found) run_xchg(found);
    if (!found) run_drops(found);
    if (!found) run_sched(found);
    if (!found) run_rxend(found);
    if (!found) run_cut_count(found);
    if (!found) run_cut_noroom(found);
    if (!found) run_harq_perf(found);
    if (!found) run_harq(found);
    if (!found) run_harq_cover(found);
    if (!found) run_link_race(found);
    if (!found) run_harq_edge(found);
    if (!found) run_burst_race(found);
    if (!found) run_apb_reset(found);
    if (!found) run_ldn_decision(found);
    if (!found) run_tight_pace(found);
    if (!found) run_live_regs(found);
    if (!found) run_harq_ldn_replay(found);
    if (!found)
    case (name)
      "regs": t_regs();
      "crc": t_crc();
      "parser": t_parser();
      "smoke": t_smoke();
      "goodput": t_goodput();
      "ber": t_ber();
      "reset_clk": t_reset_clk(0);
      "cut_burst": t_reset_clk(1);
      "reset_pclk": t_reset_pclk();
      "ack_loss": t_ack_loss();
      "hdr_corrupt": t_hdr_corrupt();
      "sched": t_sched();
      "flush": t_flush();
      "maxframe": t_maxframe();
      "badframe": t_badframe();
      "egress_stall": t_egress_stall();
      "ack_latency": t_ack_latency();
      "expiry": t_expiry();
      "frag_lost": t_frag_lost();
      "expiry_held": t_expiry_held();
      "setup_lost": t_setup_lost();
      "byte_bursts": t_byte_bursts();
      "lost_preamble": t_lost_preamble();
      "skip": t_skip();
      default: bnh_log::error("test", "a known test name", name);
    endcase
    harq_cover_close();
    model_summary();
  endtask
endclass
