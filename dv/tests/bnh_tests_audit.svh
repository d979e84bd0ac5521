  // REQUIREMENT CHECKS

  longint audit_reset_checked;

  function void audit_eq(string tag, longint expected, longint seen);
    if (expected != seen) bnh_log::error(tag, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  // Bursts, codewords and DATA slots of the peer that reached a side
  function void audit_rx_expect(int side, output longint bursts, output longint codewords,
                                output longint data_slots);
    int peer;
    peer = 1 - side;
    bursts = 0;
    codewords = 0;
    data_slots = 0;
    for (int i = 0; i < env.parsed_q[peer].size(); i++) begin
      bnh_parsed p;
      p = env.parsed_q[peer][i];
      if (!p.ok || p.rec.dropped) continue;
      bursts++;
      if (p.mode != 0)
        codewords += longint'((p.rec.beats.size() - 1) / (4 * env.irs_depth)) * env.irs_depth;
      foreach (p.frags[j]) if (p.frags[j].h.ftype == FRAG_DATA) data_slots++;
    end
  endfunction

  // Last burst of a side that reached its peer
  function bnh_parsed audit_last_heard(int side);
    for (int i = env.parsed_q[side].size() - 1; i >= 0; i--)
      if (env.parsed_q[side][i].ok && !env.parsed_q[side][i].rec.dropped) return env.parsed_q[side][i];
    return null;
  endfunction

  // Counters of a side read while its peer's burst is still in its preamble. Receive counters come
  // first, because the peer's header beat arrives after the preamble, and transmit counters next,
  // because the side is silent until the peer's burst ends. A snapshot that races a beat is retried.
  task audit_snapshot(int side, int fixed_mode, output bit done);
    int peer;
    int n_peer;
    int n_own;
    longint exp_bursts;
    longint exp_cw;
    longint exp_slots;
    longint frag_less;
    longint v[32];
    bit [31:0] status;
    bnh_parsed own_last;
    bnh_parsed peer_last;
    string who;
    peer = 1 - side;
    who = side ? "B" : "A";
    done = 0;
    wait_burst_start(peer);
    n_peer = env.ch.bursts[peer];
    n_own = env.ch.bursts[side];
    audit_rx_expect(side, exp_bursts, exp_cw, exp_slots);
    peer_last = audit_last_heard(peer);

    // Receive side
    foreach (v[i]) v[i] = -1;
    env.apb[side].read_counter(CNT_BURST_RX, v[CNT_BURST_RX]);
    env.apb[side].read_counter(CNT_CW_CORRECTED, v[CNT_CW_CORRECTED]);
    env.apb[side].read_counter(CNT_SYM_CORRECTED, v[CNT_SYM_CORRECTED]);
    env.apb[side].read_counter(CNT_CW_FAILED, v[CNT_CW_FAILED]);
    env.apb[side].read_counter(CNT_FRAG_RCVD, v[CNT_FRAG_RCVD]);
    env.apb[side].read_counter(CNT_DUP_DROP, v[CNT_DUP_DROP]);
    if (env.ch.bursts[peer] != n_peer || env.ch.cur[peer] == null || env.ch.cur[peer].beats.size() != 0) begin
      bnh_log::info($sformatf("snapshot of %s raced the peer's header, retried", who));
      return;
    end

    // Transmit side
    env.apb[side].read_counter(CNT_BURST_TX, v[CNT_BURST_TX]);
    env.apb[side].read_counter(CNT_FRAG_SENT, v[CNT_FRAG_SENT]);
    env.apb[side].read_counter(CNT_FRAG_RESENT, v[CNT_FRAG_RESENT]);
    env.apb[side].read_counter(CNT_SKIP_SENT, v[CNT_SKIP_SENT]);
    env.apb[side].read_counter(CNT_ACK_ONLY_TX, v[CNT_ACK_ONLY_TX]);
    env.apb[side].read_counter(CNT_SETUP_TX, v[CNT_SETUP_TX]);
    env.apb[side].read(REG_STATUS, status);
    if (env.ch.bursts[side] != n_own) begin
      bnh_log::info($sformatf("snapshot of %s raced its own burst, retried", who));
      return;
    end
    done = 1;
    own_last = audit_last_heard(side);
    frag_less = ev_frag_less(side);

    bnh_log::info($sformatf(
                  "snapshot %s: heard %0d, codewords corrected %0d symbols %0d failed %0d, frags received %0d, sent %0d/%0d resent %0d",
                  who, v[CNT_BURST_RX], v[CNT_CW_CORRECTED], v[CNT_SYM_CORRECTED], v[CNT_CW_FAILED],
                  v[CNT_FRAG_RCVD], v[CNT_FRAG_SENT], env.arq[side].new_frags, v[CNT_FRAG_RESENT]));
    audit_eq({who, " bursts heard"}, exp_bursts, v[CNT_BURST_RX]);
    audit_eq({who, " codewords corrected"}, exp_cw, v[CNT_CW_CORRECTED]);
    audit_eq({who, " symbols corrected"}, exp_cw * env.ch.cw_errors, v[CNT_SYM_CORRECTED]);
    audit_eq({who, " codewords failed"}, 0, v[CNT_CW_FAILED]);
    audit_eq({who, " fragments received"}, exp_slots, v[CNT_FRAG_RCVD]);
    audit_eq({who, " duplicates dropped"}, 0, v[CNT_DUP_DROP]);
    audit_eq({who, " bursts sent"}, env.ch.bursts[side], v[CNT_BURST_TX]);
    // First transmissions only, and every later one as a resend
    audit_eq({who, " fragments sent"}, env.arq[side].new_frags, v[CNT_FRAG_SENT]);
    audit_eq({who, " fragments resent"}, env.arq[side].resent, v[CNT_FRAG_RESENT]);
    audit_eq({who, " SKIPs sent"}, env.arq[side].skips, v[CNT_SKIP_SENT]);
    audit_eq({who, " SETUPs sent"}, env.setups_sent[side], v[CNT_SETUP_TX]);
    // Every burst sent without a fragment, SETUP and SETUP_ACK included
    audit_eq({who, " bursts without fragments"}, frag_less, v[CNT_ACK_ONLY_TX]);

    // STATUS fields against the bursts on air
    audit_eq({who, " STATUS link"}, 2, status[1:0]);
    audit_eq({who, " STATUS TX mode"}, fixed_mode, status[17:16]);
    audit_eq({who, " STATUS TX fragment units"}, frag / 256 - 1, status[27:24]);
    if (own_last != null) begin
      audit_eq({who, " STATUS epoch"}, own_last.hdr.epoch, status[15:8]);
      audit_eq({who, " STATUS requested mode"}, own_last.hdr.req_mode, status[21:20]);
    end
    if (peer_last != null) audit_eq({who, " STATUS mode heard"}, peer_last.mode, status[19:18]);
  endtask

  // Every bnh_stats field against the channel and the model, with symbol errors in every codeword
  task t_stats_exact();
    int drops;
    int snaps[2];
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 1;
    reset_all();
    env.ch.cw_errors = 3;
    configure_both(2);
    link_up_both();
    egress_ready(70);
    traffic(SIDE_A, 100000);
    traffic(SIDE_B, 100000);
    drops = 0;
    snaps = '{0, 0};
    for (int round = 0; round < 3 && !env.stop_requested; round++) begin
      // One burst of A lost whole: A times out and resends what B shows missing
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 1000000);
      env.ch.drop_next[SIDE_A] = 1;
      while (env.ch.drop_next[SIDE_A] != 0 && !env.stop_requested) cycles(50);
      drops++;
      for (int s = 0; s < 2; s++) begin
        bit done;
        done = 0;
        for (int k = 0; k < 4 && !done && !env.stop_requested; k++) audit_snapshot(s, 2, done);
        if (done) snaps[s]++;
      end
    end
    exp_timeouts = '{drops, 0};
    stop_traffic();
    drain();
    for (int s = 0; s < 2; s++) begin
      bit done;
      done = 0;
      for (int k = 0; k < 4 && !done && !env.stop_requested; k++) audit_snapshot(s, 2, done);
      if (done) snaps[s]++;
    end
    check_counters();

    // Events that this test never causes
    for (int s = 0; s < 2; s++) begin
      int zero[$] = '{CNT_FRAG_EXPIRED, CNT_CW_FAILED, CNT_HDR_FAIL, CNT_FHDR_FAIL, CNT_CRC_FAIL, CNT_DUP_DROP,
                      CNT_ACK_FAIL, CNT_SKIP_RCVD, CNT_RX_NOSPACE, CNT_UNSENT_EXPIRED, CNT_DROP_C0,
                      CNT_DROP_C1, CNT_DROP_C2, CNT_DROP_C3, CNT_TRUNC_RX, CNT_SKIP_SENT, CNT_LDN_DROP_C0,
                      CNT_LDN_DROP_C1, CNT_LDN_DROP_C2, CNT_LDN_DROP_C3};
      foreach (zero[i])
        audit_eq($sformatf("%s counter %0d", s ? "B" : "A", zero[i]), 0, env.apb[s].cnt[zero[i]]);
      // Link-up, timeouts at A only, and no mode change with FEC fixed
      env.apb[s].read_expect(REG_IRQ_STATUS, (s == SIDE_A && drops > 0) ? 32'h5 : 32'h1, 32'h1FF);
    end
    expect_true(drops >= 2, "lost bursts", "at least 2 bursts of A lost", $sformatf("%0d", drops));
    expect_true(env.arq[0].resent > 0, "resends", "A resent fragments of a lost burst", "none");
    expect_true(snaps[0] >= 2 && snaps[1] >= 2, "snapshots", "at least 2 exact counter snapshots per side",
                $sformatf("%0d and %0d", snaps[0], snaps[1]));
  endtask

  // INTERRUPTS

  task audit_irq_pin(int side, bit [31:0] status, bit [31:0] enable, string tag);
    cycles(8);
    if ((status & enable & 32'h1FF) != 0)
      expect_true(env.apb[side].vif.irq === 1'b1, {tag, " irq"}, "high with an enabled bit set",
                  $sformatf("low, status %03h enable %03h", status, enable));
  endtask

  // IRQ_TEST, IRQ_ENABLE, W1C and the pin, bit by bit
  task audit_irq_regs(int side);
    string who;
    who = side ? "B" : "A";
    for (int b = 0; b < 9; b++) begin
      bit [31:0] one;
      one = 32'h1 << b;
      env.apb[side].write(REG_IRQ_TEST, one);
      env.apb[side].read_expect(REG_IRQ_STATUS, one);
      cycles(8);
      expect_true(env.apb[side].vif.irq === 1'b0, $sformatf("%s irq bit %0d", who, b), "low while disabled", "high");
      env.apb[side].write(REG_IRQ_ENABLE, ~one & 32'h1FF);
      cycles(8);
      expect_true(env.apb[side].vif.irq === 1'b0, $sformatf("%s irq bit %0d", who, b), "low with other bits enabled",
                  "high");
      env.apb[side].write(REG_IRQ_ENABLE, one);
      env.apb[side].read_expect(REG_IRQ_ENABLE, one);
      cycles(8);
      expect_true(env.apb[side].vif.irq === 1'b1, $sformatf("%s irq bit %0d", who, b), "high when enabled", "low");
      env.apb[side].write(REG_IRQ_STATUS, ~one);
      env.apb[side].read_expect(REG_IRQ_STATUS, one);
      env.apb[side].write(REG_IRQ_STATUS, 0);
      env.apb[side].read_expect(REG_IRQ_STATUS, one);
      env.apb[side].write(REG_IRQ_STATUS, one);
      env.apb[side].read_expect(REG_IRQ_STATUS, 0);
      cycles(8);
      expect_true(env.apb[side].vif.irq === 1'b0, $sformatf("%s irq bit %0d", who, b), "low after W1C", "high");
    end
    env.apb[side].write(REG_IRQ_TEST, 32'hFFFFFFFF);
    env.apb[side].read_expect(REG_IRQ_STATUS, 32'h1FF);
    env.apb[side].write(REG_IRQ_ENABLE, 32'hFFFFFFFF);
    env.apb[side].read_expect(REG_IRQ_ENABLE, 32'h1FF);
    env.apb[side].write(REG_IRQ_STATUS, 32'hFFFFFFFF);
    env.apb[side].read_expect(REG_IRQ_STATUS, 0);
  endtask

  // Waits for a directed channel action to be used up, then for the receiver's answer to start
  task audit_wait_answer(int side);
    wait_burst_start(side);
    cycles(200);
  endtask

  // Each interrupt source raised by its event at the top level, with its counter
  task t_irq_sources();
    bit [31:0] st;
    longint c0;
    longint c1;
    longint c8a;
    longint c8b;
    longint d0[4];
    longint d1[4];
    int stalled;
    bit hit;
    longint t0;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 1;
    reset_all();
    for (int s = 0; s < 2; s++) audit_irq_regs(s);

    // Link-up, and mode changes as adaptation leaves the initial RS(255,223). Bit 5 follows the
    // TX mode changed by the peer's requests, read while the peer's next header is still to come.
    ev_mode_up = 3;
    ev_adaptive = 1;
    configure_both(FEC_ADAPTIVE);
    link_up_both();
    ev_linked(ev_epoch_of(SIDE_A));
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_IRQ_STATUS, st);
      audit_irq_pin(s, st, 32'h1FF, "link-up");
    end
    egress_ready(80);
    traffic(SIDE_A, 100000, 64, 9000, 0, 10);
    traffic(SIDE_B, 100000, 64, 9000, 0, 10);
    wait_data_bursts(SIDE_A, 8, 2000000);
    wait_data_bursts(SIDE_B, 8, 2000000);
    for (int s = 0; s < 2; s++) begin
      int changes;
      wait_burst_start(1 - s);
      env.apb[s].read(REG_IRQ_STATUS, st);
      changes = ev_follow_modes(s, env.ch.bursts[1-s] - 1);
      expect_true(st[IRQ_MODE_CHANGE] == (changes != 0), $sformatf("%s IRQ mode change", s ? "B" : "A"),
                  $sformatf("bit 5 %s after %0d TX mode changes by peer requests", changes ? "set" : "clear", changes),
                  $sformatf("%03h", st));
      audit_irq_pin(s, st, 32'h1FF, "mode change");
    end
    expect_true(ev_mode_changes[0] + ev_mode_changes[1] > 0, "mode change", "a TX mode changed by a peer request",
                "none");

    // Burst header failed at B
    env.apb[SIDE_B].write(REG_IRQ_STATUS, 32'h1FF);
    env.apb[SIDE_B].read_counter(CNT_HDR_FAIL, c0);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
    expect_true(!st[IRQ_HDR_FAIL], "B IRQ header failed", "clear before the event", "set");
    env.ch.hdr_corrupt_next[SIDE_A] = 1;
    while (env.ch.hdr_corrupt_next[SIDE_A] != 0 && !env.stop_requested) cycles(50);
    audit_wait_answer(SIDE_B);
    env.apb[SIDE_B].read_counter(CNT_HDR_FAIL, c1);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
    audit_eq("B burst headers failed", c0 + 1, c1);
    expect_true(st[IRQ_HDR_FAIL], "B IRQ header failed", "bit 3 set", $sformatf("%03h", st));
    audit_irq_pin(SIDE_B, st, 32'h1FF, "header failed");

    // Timeout at A
    env.apb[SIDE_A].write(REG_IRQ_STATUS, 32'h1FF);
    env.apb[SIDE_A].read_counter(CNT_TIMEOUT, c0);
    env.apb[SIDE_A].read(REG_IRQ_STATUS, st);
    expect_true(!st[IRQ_TIMEOUT], "A IRQ timeout", "clear before the event", "set");
    env.ch.drop_next[SIDE_B] = 1;
    while (env.ch.drop_next[SIDE_B] != 0 && !env.stop_requested) cycles(50);
    audit_wait_answer(SIDE_A);
    env.apb[SIDE_A].read_counter(CNT_TIMEOUT, c1);
    env.apb[SIDE_A].read(REG_IRQ_STATUS, st);
    audit_eq("A timeouts", c0 + 1, c1);
    expect_true(st[IRQ_TIMEOUT], "A IRQ timeout", "bit 2 set", $sformatf("%03h", st));
    audit_irq_pin(SIDE_A, st, 32'h1FF, "timeout");

    // ACK section failed at B: block 0 of A's burst destroyed
    env.apb[SIDE_B].write(REG_IRQ_STATUS, 32'h1FF);
    env.apb[SIDE_B].read_counter(CNT_ACK_FAIL, c0);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
    expect_true(!st[IRQ_ACK_FAIL], "B IRQ ACK failed", "clear before the event", "set");
    env.ch.kill_block_next[SIDE_A] = 0;
    while (env.ch.kill_block_next[SIDE_A] >= 0 && !env.stop_requested) cycles(50);
    audit_wait_answer(SIDE_B);
    env.apb[SIDE_B].read_counter(CNT_ACK_FAIL, c1);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
    audit_eq("B ACK sections failed", c0 + 1, c1);
    expect_true(st[IRQ_ACK_FAIL], "B IRQ ACK failed", "bit 7 set", $sformatf("%03h", st));
    audit_irq_pin(SIDE_B, st, 32'h1FF, "ACK failed");

    // Fragment failed at B: block 1 of A's burst destroyed until a fragment fails
    hit = 0;
    for (int k = 0; k < 4 && !hit && !env.stop_requested; k++) begin
      env.apb[SIDE_B].write(REG_IRQ_STATUS, 32'h1FF);
      env.apb[SIDE_B].read_counter(CNT_CRC_FAIL, c0);
      env.apb[SIDE_B].read_counter(CNT_FHDR_FAIL, c8a);
      env.ch.kill_block_next[SIDE_A] = 1;
      while (env.ch.kill_block_next[SIDE_A] >= 0 && !env.stop_requested) cycles(50);
      audit_wait_answer(SIDE_B);
      env.apb[SIDE_B].read_counter(CNT_CRC_FAIL, c1);
      env.apb[SIDE_B].read_counter(CNT_FHDR_FAIL, c8b);
      env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
      hit = c1 > c0;
      if (hit) expect_true(st[IRQ_CRC_FAIL], "B IRQ fragment failed", "bit 4 set with fragments failed",
                           $sformatf("%03h", st));
      if (st[IRQ_CRC_FAIL])
        expect_true(c1 > c0 || c8b > c8a, "B IRQ fragment failed", "a fragment or fragment header counted failed",
                    "none");
      audit_irq_pin(SIDE_B, st, 32'h1FF, "fragment failed");
    end
    expect_true(hit, "fragment failed", "a failed fragment after a destroyed block", "none in four tries");

    // Sent fragments expire at A while its blocks are destroyed for three lifetimes
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_IRQ_STATUS, 32'h1FF);
    env.apb[SIDE_A].read_counter(CNT_FRAG_EXPIRED, c0);
    env.apb[SIDE_A].read_counter(CNT_UNSENT_EXPIRED, c1);
    c0 += c1;
    for (int c = 0; c < 4; c++) env.apb[SIDE_B].read_counter(CNT_DROP_C0 + c, d0[c]);
    env.apb[SIDE_B].read_counter(CNT_RX_NOSPACE, c8a);
    env.apb[SIDE_A].write(REG_LIFETIME_US, 40);
    barrier(SIDE_A);
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 3 * 40 * 384 && !env.stop_requested) begin
      env.ch.kill_block_next[SIDE_A] = 1;
      cycles(200);
      barrier(SIDE_A);
    end
    env.ch.kill_block_next[SIDE_A] = -1;
    // Frames taken while the short lifetime holds can still expire in the backlogged queues, and
    // fragments made before the write may keep that lifetime, so marking goes on for two lifetimes
    env.apb[SIDE_A].write(REG_LIFETIME_US, 32'(lifetime_us));
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 20000 + 2 * 40 * 384 && !env.stop_requested) begin
      cycles(200);
      barrier(SIDE_A);
    end
    env.apb[SIDE_A].read_counter(CNT_FRAG_EXPIRED, c1);
    env.apb[SIDE_A].read_counter(CNT_UNSENT_EXPIRED, c8b);
    c1 += c8b;
    env.apb[SIDE_A].read(REG_IRQ_STATUS, st);
    expect_true(c1 > c0, "A expired", "fragments expired after three lifetimes", "none");
    expect_true(st[IRQ_EXPIRED] == (c1 > c0), "A IRQ expired", "bit 6 set exactly when fragments expired",
                $sformatf("%03h, %0d expired", st, c1 - c0));
    audit_irq_pin(SIDE_A, st, 32'h1FF, "expired");
    for (int c = 0; c < 4; c++) env.apb[SIDE_B].read_counter(CNT_DROP_C0 + c, d1[c]);
    env.apb[SIDE_B].read_counter(CNT_RX_NOSPACE, c8b);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
    if (c8b > c8a || d1[0] > d0[0] || d1[1] > d0[1] || d1[2] > d0[2] || d1[3] > d0[3])
      expect_true(st[IRQ_RX_DROP], "B IRQ receive drop", "bit 8 set after receive drops", $sformatf("%03h", st));

    // Link-down at B with one class held at egress: its drops are counted, no other class's
    stop_traffic();
    drain();
    stalled = num_classes - 1;
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_IRQ_STATUS, 32'h1FF);
    for (int c = 0; c < 4; c++) env.apb[SIDE_B].read_counter(CNT_DROP_C0 + c, d0[c]);
    env.apb[SIDE_B].read_counter(CNT_LINK_DOWN, c0);
    env.snk[SIDE_B][stalled].stalled = 1;
    traffic(SIDE_A, 30, 64, 9000, 0, 0, 1 << stalled);
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 2000000);
    barrier(SIDE_A);
    env.apb[SIDE_B].write(REG_CTRL, 32'(ROLE_RESPONDER << 1));
    cycles(2000);
    for (int c = 0; c < 4; c++) env.apb[SIDE_B].read_counter(CNT_DROP_C0 + c, d1[c]);
    env.apb[SIDE_B].read_counter(CNT_LINK_DOWN, c1);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, st);
    bnh_log::info($sformatf("B class drops at link-down: %0d %0d %0d %0d", d1[0] - d0[0], d1[1] - d0[1],
                            d1[2] - d0[2], d1[3] - d0[3]));
    audit_eq("B link-downs", c0 + 1, c1);
    for (int c = 0; c < 4; c++)
      if (c == stalled)
        expect_true(d1[c] > d0[c], $sformatf("B class %0d drops", c), "held data dropped and counted", "none");
      else audit_eq($sformatf("B class %0d drops", c), d0[c], d1[c]);
    expect_true(st[IRQ_LINK_DOWN], "B IRQ link-down", "bit 1 set", $sformatf("%03h", st));
    expect_true(st[IRQ_RX_DROP], "B IRQ receive drop", "bit 8 set", $sformatf("%03h", st));
    audit_irq_pin(SIDE_B, st, 32'h1FF, "link-down");
    env.snk[SIDE_B][stalled].stalled = 0;
    stop_traffic();
    barrier(SIDE_A);
    barrier(SIDE_B);
    quiet_both();
    env.apb[SIDE_A].read(REG_IRQ_STATUS, st);
    expect_true(st[IRQ_LINK_DOWN], "A IRQ link-down", "bit 1 set", $sformatf("%03h", st));
    link_up_both();

    // Quiet link: the pin falls with the status and follows the enable
    traffic(SIDE_A, 8);
    traffic(SIDE_B, 8);
    drain();
    for (int s = 0; s < 2; s++) begin
      bit pin;
      // Sticky bits: a status read as zero after the pin sample was zero at the sample too
      env.apb[s].write(REG_IRQ_STATUS, 32'h1FF);
      cycles(8);
      pin = env.apb[s].vif.irq;
      env.apb[s].read(REG_IRQ_STATUS, st);
      if (st[8:0] == 0) expect_true(pin === 1'b0, "irq quiet", "low with no status bit", "high");
      env.apb[s].write(REG_IRQ_ENABLE, 0);
      env.apb[s].write(REG_IRQ_TEST, 32'h1FF);
      cycles(8);
      expect_true(env.apb[s].vif.irq === 1'b0, "irq disabled", "low with every bit disabled", "high");
      env.apb[s].write(REG_IRQ_ENABLE, 32'h100);
      cycles(8);
      expect_true(env.apb[s].vif.irq === 1'b1, "irq enabled", "high with bit 8 enabled", "low");
    end
    check_counters();
  endtask

  // FRAGMENT LENGTHS AND BURST FILL

  // New fragments of a phase are exactly the fragment length except the last of each class, and
  // every burst planned while the classes were backlogged is filled until the next slot would
  // pass BURST_MAX
  task t_frag_fill();
    int lengths[2] = '{256, 4096};
    int mask;
    exp_timeouts = '{0, 0};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 1;
    reset_all();
    configure_both(2);
    link_up_both();
    egress_ready(100);
    // Class 0 would starve the others under strict priority, so only classes 1 and up are saturated
    mask = (num_classes > 1) ? ('hF & ~1) : 1;
    for (int ph = 0; ph < 2; ph++) begin
      int len;
      int first;
      int filled;
      longint t_stop;
      int lens[4][$];
      bit seen[int];
      len = lengths[ph];
      frag = len;
      for (int c = 0; c < 4; c++) lens[c].delete();
      seen.delete();
      for (int s = 0; s < 2; s++) begin
        env.apb[s].write(REG_FRAG, 32'(len / 256 - 1));
        env.apb[s].write(REG_FLUSH_IDLE, 60000);
        env.apb[s].read_expect(REG_STATUS, 32'((len / 256 - 1) << 24), 32'h0F00_0000);
      end
      env.set_frag_max(len);
      first = env.parsed_q[SIDE_A].size();
      traffic(SIDE_A, 1000000, 64, 9000, 0, 0, mask);
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 10, 4000000);
      t_stop = bnh_log::cycle;
      stop_traffic();
      for (int s = 0; s < 2; s++) env.apb[s].write(REG_FLUSH_IDLE, 3840);
      drain();

      filled = 0;
      for (int i = first; i < env.parsed_q[SIDE_A].size(); i++) begin
        bnh_parsed p;
        p = env.parsed_q[SIDE_A][i];
        if (!p.ok) continue;
        foreach (p.frags[j])
          if (p.frags[j].h.ftype == FRAG_DATA && !seen.exists(int'(p.frags[j].h.seq))) begin
            seen[int'(p.frags[j].h.seq)] = 1;
            lens[p.frags[j].h.cls].push_back(int'(p.frags[j].h.len_m1) + 1);
          end
        // Fill, from the third burst with fragments of the phase while the sources were busy
        if (p.has_frags() && i >= first + 4 && p.rec.t_end < t_stop) begin
          int next_slot;
          next_slot = int'(slot_bytes(12'(len - 1)));
          filled++;
          if (p.used + next_slot + 32 <= burst_max)
            bnh_log::error($sformatf("burst %0d fill", p.rec.index),
                           $sformatf("no room for another %0d-byte slot within BURST_MAX %0d", next_slot, burst_max),
                           $sformatf("%0d bytes used with %0d fragments", p.used + 32, p.frags.size()));
        end
      end
      for (int c = 0; c < 4; c++) begin
        int exact;
        exact = 0;
        for (int k = 0; k < lens[c].size(); k++) begin
          if (lens[c][k] == len) exact++;
          else if (k != lens[c].size() - 1 || lens[c][k] > len)
            bnh_log::error($sformatf("class %0d fragment length", c),
                           $sformatf("%0d bytes while the class is backlogged", len),
                           $sformatf("%0d at fragment %0d of %0d", lens[c][k], k, lens[c].size()));
        end
        if (mask[c])
          expect_true(exact >= 4, $sformatf("class %0d fragments of %0d B", c, len), "at least 4",
                      $sformatf("%0d", exact));
      end
      bnh_log::info($sformatf("%0d B fragments: %0d bursts checked for fill", len, filled));
      expect_true(filled >= 4, $sformatf("fill at %0d B", len), "at least 4 full bursts checked",
                  $sformatf("%0d", filled));
    end
    check_counters();
  endtask

  // TIMEOUTS, ACK REQUESTS AND LINK-DOWN AFTER TRIES

  // Timeouts on air: bursts of a side that started at least the response timeout after its last one
  function bit audit_after_timeout(bnh_parsed prev, bnh_parsed p, longint timeout);
    return p.rec.t_start - (prev.rec.t_end - env.ch.latency) >= timeout - 8;
  endfunction

  task t_link_tries();
    int tries[2] = '{3, 2};
    bit [31:0] st;
    int epoch0;
    int first[2];
    int t_areq;
    int t_setup;
    int n_areq[2];
    int setups[int];
    int i;
    int e1;
    bit ok_a;
    bit ok_b;
    longint limit;
    longint t0;
    int epochs_given_up;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 1;
    reset_all();
    configure_both(2);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_TRIES, tries[s]);
    link_up_both();
    traffic(SIDE_A, frames_given ? frames : 8);
    traffic(SIDE_B, frames_given ? frames : 8);
    drain();
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_IRQ_STATUS, 32'h1FF);
    env.apb[SIDE_A].read(REG_STATUS, st);
    epoch0 = int'(st[15:8]);

    // A's next burst arrives; every later burst in both directions is lost
    wait_burst_start(SIDE_A);
    env.ch.drop_pct = 100;
    first[SIDE_A] = env.ch.bursts[SIDE_A];
    first[SIDE_B] = env.ch.bursts[SIDE_B];
    limit = 30 * env.apb[SIDE_A].t_init + 4 * env.apb[SIDE_B].t_resp;
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < limit && !env.stop_requested) begin
      bit two;
      two = 0;
      for (int k = 0; k < env.parsed_q[SIDE_A].size(); k++)
        if (env.parsed_q[SIDE_A][k].ok && env.parsed_q[SIDE_A][k].hdr.btype == BURST_SETUP &&
            int'(env.parsed_q[SIDE_A][k].hdr.epoch) == ((epoch0 + 2) & 'hFF))
          two = 1;
      if (two) break;
      cycles(2000);
    end
    cycles(2 * env.apb[SIDE_B].t_resp);
    env.apb[SIDE_A].read(REG_STATUS, st);
    audit_eq("A link state while dead", 1, st[1:0]);
    env.apb[SIDE_B].read(REG_STATUS, st);
    audit_eq("B link state while dead", 0, st[1:0]);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_IRQ_STATUS, st);
      expect_true(st[IRQ_LINK_DOWN] && st[IRQ_TIMEOUT], $sformatf("%s IRQ", s ? "B" : "A"),
                  "link-down and timeout bits set", $sformatf("%03h", st));
    end

    // A: ACK requests on timeouts, link-down at the TRIES-th, then SETUPs of one epoch for TRIES
    // timeouts and a new epoch
    i = first[SIDE_A];
    t_areq = 0;
    n_areq[SIDE_A] = 0;
    while (i < env.parsed_q[SIDE_A].size() && env.parsed_q[SIDE_A][i].hdr.btype == BURST_ACK_REQ) begin
      if (audit_after_timeout(env.parsed_q[SIDE_A][i-1], env.parsed_q[SIDE_A][i], env.apb[SIDE_A].t_init)) t_areq++;
      else bnh_log::error($sformatf("A ACK_REQ %0d", i), "sent on a timeout", "early");
      expect_true(!env.parsed_q[SIDE_A][i].has_frags(), "A ACK_REQ", "no fragments", "fragments");
      n_areq[SIDE_A]++;
      i++;
    end
    if (i >= env.parsed_q[SIDE_A].size() || env.parsed_q[SIDE_A][i].hdr.btype != BURST_SETUP) begin
      bnh_log::error("A after ACK requests", "SETUP", i < env.parsed_q[SIDE_A].size() ?
                     $sformatf("burst type %0d", env.parsed_q[SIDE_A][i].hdr.btype) : "nothing");
    end else begin
      e1 = int'(env.parsed_q[SIDE_A][i].hdr.epoch);
      audit_eq("A first SETUP epoch", (epoch0 + 1) & 'hFF, e1);
      if (audit_after_timeout(env.parsed_q[SIDE_A][i-1], env.parsed_q[SIDE_A][i], env.apb[SIDE_A].t_init)) t_areq++;
      audit_eq("A timeouts before link-down", tries[SIDE_A], t_areq);
      i++;
      t_setup = 0;
      while (i < env.parsed_q[SIDE_A].size()) begin
        bnh_parsed p;
        p = env.parsed_q[SIDE_A][i];
        if (p.hdr.btype != BURST_SETUP) begin
          bnh_log::error("A while down", "SETUP only", $sformatf("burst type %0d", p.hdr.btype));
          break;
        end
        if (int'(p.hdr.epoch) == e1) begin
          if (audit_after_timeout(env.parsed_q[SIDE_A][i-1], p, env.apb[SIDE_A].t_init)) t_setup++;
          else bnh_log::error("A SETUP repeat", "on a timeout", "early");
        end else begin
          audit_eq("A next SETUP epoch", (e1 + 1) & 'hFF, p.hdr.epoch);
          if (audit_after_timeout(env.parsed_q[SIDE_A][i-1], p, env.apb[SIDE_A].t_init)) t_setup++;
          audit_eq("A timeouts per SETUP epoch", tries[SIDE_A], t_setup);
          break;
        end
        i++;
      end
      expect_true(i < env.parsed_q[SIDE_A].size(), "A SETUP epochs", "a second new epoch", "not reached");
    end

    // B: its own answer, then ACK requests on timeouts, then silence
    n_areq[SIDE_B] = 0;
    for (int k = first[SIDE_B] + 1; k < env.parsed_q[SIDE_B].size(); k++) begin
      bnh_parsed p;
      p = env.parsed_q[SIDE_B][k];
      expect_true(p.hdr.btype == BURST_ACK_REQ, "B while dead", "ACK_REQ only", $sformatf("type %0d", p.hdr.btype));
      expect_true(audit_after_timeout(env.parsed_q[SIDE_B][k-1], p, env.apb[SIDE_B].t_resp), "B ACK_REQ",
                  "sent on a timeout", "early");
      n_areq[SIDE_B]++;
    end
    bnh_log::info($sformatf("ACK requests before link-down: A %0d with TRIES %0d, B %0d with TRIES %0d",
                            n_areq[SIDE_A], tries[SIDE_A], n_areq[SIDE_B], tries[SIDE_B]));
    // The TRIES-th timeout sends no ACK_REQ
    audit_eq("A ACK requests", tries[SIDE_A] - 1, n_areq[SIDE_A]);
    audit_eq("B ACK requests", tries[SIDE_B] - 1, n_areq[SIDE_B]);

    // The channel clears and the link comes back by itself
    env.ch.drop_pct = 0;
    wait_link(2, SIDE_A, 8 * env.apb[SIDE_A].t_init + 400000, ok_a);
    wait_link(2, SIDE_B, 400000, ok_b);
    expect_true(ok_a && ok_b, "relink", "both ends up without software", $sformatf("A %0d B %0d", ok_a, ok_b));
    begin
      bit [31:0] sa;
      bit [31:0] sb;
      env.apb[SIDE_A].read(REG_STATUS, sa);
      env.apb[SIDE_B].read(REG_STATUS, sb);
      audit_eq("epoch after relink", sa[15:8], sb[15:8]);
    end
    traffic(SIDE_A, 8);
    traffic(SIDE_B, 8);
    drain();
    check_counters();
    epochs_given_up = 0;
    for (int k = first[SIDE_A] + 1; k < env.parsed_q[SIDE_A].size(); k++)
      if (env.parsed_q[SIDE_A][k].hdr.btype == BURST_SETUP && env.parsed_q[SIDE_A][k-1].hdr.btype == BURST_SETUP &&
          env.parsed_q[SIDE_A][k].hdr.epoch != env.parsed_q[SIDE_A][k-1].hdr.epoch)
        epochs_given_up++;
    // A SETUP epoch given up while setting up is not a link-down
    bnh_log::info($sformatf("A gave up %0d SETUP epochs", epochs_given_up));
    audit_eq("A link-downs", 1, env.apb[SIDE_A].cnt[CNT_LINK_DOWN]);
    audit_eq("B link-downs", 1, env.apb[SIDE_B].cnt[CNT_LINK_DOWN]);
    for (int s = 0; s < 2; s++) begin
      audit_eq($sformatf("%s restarts", s ? "B" : "A"), 0, env.apb[s].cnt[CNT_RESTART]);
      audit_eq($sformatf("%s SETUPs sent", s ? "B" : "A"), env.setups_sent[s], env.apb[s].cnt[CNT_SETUP_TX]);
    end
  endtask

  // RESETS WITH THE PORTS OFFERED

  // Checks every clk edge of a reset that no port of the side is open
  task audit_reset_monitor(int side);
    @(posedge env.bb[side].clk);
    while (env.bb[side].rst_n !== 1'b1) begin
      for (int c = 0; c < num_classes; c++) begin
        if (env.src[side][c].vif.tready !== 1'b0)
          bnh_log::error($sformatf("%s ingress %0d in reset", side ? "B" : "A", c), "tready low", "high");
        if (env.snk[side][c].vif.tvalid !== 1'b0)
          bnh_log::error($sformatf("%s egress %0d in reset", side ? "B" : "A", c), "tvalid low", "high");
      end
      if (env.bb[side].tx_valid !== 1'b0)
        bnh_log::error($sformatf("%s baseband in reset", side ? "B" : "A"), "bb_tx_valid low", "high");
      audit_reset_checked++;
      @(posedge env.bb[side].clk);
    end
  endtask

  function void audit_offer(int side, bit on);
    for (int c = 0; c < 4; c++) begin
      env.src[side][c].offer_in_reset = on;
      env.snk[side][c].ready_in_reset = on;
    end
    env.ch.ready_in_reset[side] = on;
  endfunction

  // clk reset of one side alone in mid-traffic, with every port offered a transfer, APB writes
  // refused during it and an access on the first pclk edge after it, refused or held by the rule
  task audit_clk_reset(int side, int hold_cycles);
    bit [31:0] rd;
    bit err;
    int refused;
    int ok_writes;
    bit [31:0] last_ok;
    time t_release;
    string who;
    who = side ? "B" : "A";
    audit_offer(side, 1);
    env.bb[side].rst_n <= 1'b0;
    fork
      audit_reset_monitor(side);
    join_none
    fork
      begin
        cycles(hold_cycles);
        audit_offer(side, 0);
        cycles(4);
      end
      begin
        cycles(4);
        for (int k = 0; k < 3; k++) begin
          env.apb[side].access(1'b1, REG_SCRATCH, 32'hBAD00000 | k, rd, err);
          expect_true(err, $sformatf("%s APB in clk reset", who), "PSLVERR", "OKAY");
        end
      end
    join

    // Release on a clk edge, then an access from the first pclk edge after it
    env.bb[side].rst_n <= 1'b1;
    t_release = $time;
    bnh_log::info($sformatf("side %0d clk reset released", side));
    refused = 0;
    ok_writes = 0;
    last_ok = 0;
    for (int k = 0; k < 12 && ok_writes < 3; k++) begin
      env.apb[side].access(1'b1, REG_SCRATCH, 32'h5EED0000 | k, rd, err);
      if (k == 0) begin
        bnh_log::info($sformatf("%s first access after clk reset: %s, completed %0d ps after the release", who,
                                err ? "PSLVERR" : "OKAY", $time - t_release));
        // Refused only if the bridge samples its access phase before the release reaches it,
        // on the second pclk edge after rst_n rises; otherwise held and performed
        if (err)
          expect_true($time - t_release <= 4 * 10000, $sformatf("%s APB on the first pclk edge after clk reset", who),
                      "PSLVERR only within the first two pclk edges after the release",
                      $sformatf("PSLVERR %0d ps after the release", $time - t_release));
      end
      if (err) begin
        refused++;
        expect_true(ok_writes == 0, $sformatf("%s APB after clk reset", who), "no refusal after a completed access",
                    $sformatf("refused at access %0d", k));
      end else begin
        ok_writes++;
        last_ok = 32'h5EED0000 | k;
      end
    end
    expect_true(refused <= 2, $sformatf("%s APB after clk reset", who), "at most 2 accesses refused",
                $sformatf("%0d", refused));
    env.apb[side].read_expect(REG_SCRATCH, last_ok);
    env.apb[side].read_expect(REG_CTRL, 0);
    // The mode heard may already follow a header that arrived after the release
    env.apb[side].read_expect(REG_STATUS, 32'h032E0000, ~32'h000C0000);
  endtask

  // pclk reset of one side alone: a transfer held through it is never taken, and a write on the
  // first pclk edge after it is held and then done
  task audit_pclk_reset(int side);
    virtual bnh_apb_if vif;
    bit [31:0] prior;
    int ready_seen;
    int waited;
    bit err;
    bit [31:0] rd;
    string who;
    who = side ? "B" : "A";
    vif = env.apb[side].vif;
    env.apb[side].write(REG_SCRATCH, 32'hC0DE0000 | side);
    prior = 32'hC0DE0000 | side;
    @(posedge vif.pclk);
    vif.presetn <= 1'b0;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b1;
    vif.paddr   <= REG_SCRATCH;
    vif.pwdata  <= 32'hDEADBEEF;
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    ready_seen = 0;
    repeat (12) begin
      @(posedge vif.pclk);
      if (vif.pready === 1'b1) ready_seen++;
    end
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    @(posedge vif.pclk);
    if (vif.pready === 1'b1) ready_seen++;
    expect_true(ready_seen == 0, $sformatf("%s APB in pclk reset", who), "PREADY low", $sformatf("high on %0d edges",
                ready_seen));

    // A read in the first pclk cycle after the release: held, then done, and the held write never landed
    vif.presetn <= 1'b1;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= REG_SCRATCH;
    vif.pwdata  <= '0;
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.pclk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < 2000);
    err = vif.pslverr;
    rd = vif.prdata;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    expect_true(waited < 2000 && !err, $sformatf("%s APB on the first pclk edge after pclk reset", who),
                "held, then done without error", $sformatf("waited %0d pclk, PSLVERR %0d", waited, err));
    expect_true(rd == prior, $sformatf("%s write held in pclk reset", who), $sformatf("SCRATCH %08h", prior),
                $sformatf("%08h", rd));
    env.apb[side].write(REG_SCRATCH, 32'h600D0000 | side);
    env.apb[side].read_expect(REG_SCRATCH, 32'h600D0000 | side);
  endtask

  task t_reset_ports();
    longint down0[2];
    longint n;
    bit [31:0] st;
    bit ok_a;
    bit ok_b;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    counters_valid = '{0, 0};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    bring_up(2);
    egress_ready(80);
    traffic(SIDE_A, 100000, 64, 9000, 0, 10);
    traffic(SIDE_B, 100000, 64, 9000, 0, 10);
    wait_data_bursts(SIDE_B, 2, 1000000);

    // pclk resets alone: traffic and link stay up
    for (int s = 0; s < 2; s++) env.apb[s].read_counter(CNT_LINK_DOWN, down0[s]);
    audit_pclk_reset(SIDE_B);
    audit_pclk_reset(SIDE_A);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read_counter(CNT_LINK_DOWN, n);
      audit_eq($sformatf("%s link-downs across pclk resets", s ? "B" : "A"), down0[s], n);
      env.apb[s].read_expect(REG_CTRL, (s == SIDE_B) ? 32'h3 : 32'h1);
    end

    // Responder's clk reset alone: A finds the link down by its timeouts and comes back by SETUP
    wait_data_bursts(SIDE_B, env.bursts_with_frags[SIDE_B] + 1, 1000000);
    barrier(SIDE_A);
    barrier(SIDE_B);
    env.apb[SIDE_A].read_counter(CNT_LINK_DOWN, down0[SIDE_A]);
    audit_clk_reset(SIDE_B, 300);
    configure(SIDE_B, 2);
    start_link(SIDE_B);
    wait_link(2, SIDE_B, 8 * env.apb[SIDE_A].t_init + 400000, ok_b);
    wait_link(2, SIDE_A, 400000, ok_a);
    expect_true(ok_a && ok_b, "relink after B's clk reset", "both up", $sformatf("A %0d B %0d", ok_a, ok_b));
    env.apb[SIDE_A].read_counter(CNT_LINK_DOWN, n);
    audit_eq("A link-downs after B's clk reset", down0[SIDE_A] + 1, n);
    env.apb[SIDE_B].read_counter(CNT_RESTART, n);
    audit_eq("B restarts after its own reset", 0, n);
    barrier(SIDE_A);
    barrier(SIDE_B);
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 1000000);

    // Initiator's clk reset alone: its new SETUP restarts B at once
    barrier(SIDE_A);
    barrier(SIDE_B);
    env.apb[SIDE_B].read_counter(CNT_LINK_DOWN, down0[SIDE_B]);
    env.apb[SIDE_B].read_counter(CNT_RESTART, n);
    audit_clk_reset(SIDE_A, 300);
    configure(SIDE_A, 2);
    // SETUP only once B's last burst is off the air and B is not about to answer
    // B answers A's cut burst only after its hold limit, so wait past that too
    while ((env.ch.airborne[SIDE_B] || env.ch.state[SIDE_B] != 0 ||
            bnh_log::cycle - env.ch.last_tx_end[SIDE_A] <
            env.apb[SIDE_B].longest_burst_cycles() + 256 + 3 * env.ch.turnaround_cycles) && !env.stop_requested)
      cycles(10);
    start_link(SIDE_A);
    wait_link(2, SIDE_A, 4 * env.apb[SIDE_A].t_init, ok_a);
    wait_link(2, SIDE_B, 100000, ok_b);
    expect_true(ok_a && ok_b, "relink after A's clk reset", "both up through B's restart",
                $sformatf("A %0d B %0d", ok_a, ok_b));
    begin
      longint r;
      longint d;
      env.apb[SIDE_B].read_counter(CNT_RESTART, r);
      env.apb[SIDE_B].read_counter(CNT_LINK_DOWN, d);
      audit_eq("B restarts after A's clk reset", n + 1, r);
      // A restart counts as a link-down
      audit_eq("B link-downs after A's clk reset", down0[SIDE_B] + 1, d);
    end
    env.apb[SIDE_A].read(REG_STATUS, st);
    begin
      bit [31:0] sb;
      env.apb[SIDE_B].read(REG_STATUS, sb);
      audit_eq("epoch after restart", st[15:8], sb[15:8]);
    end
    barrier(SIDE_A);
    barrier(SIDE_B);
    expect_true(audit_reset_checked > 500, "reset edges checked", "both clk resets watched",
                $sformatf("%0d edges", audit_reset_checked));

    // Later frames all arrive
    stop_traffic();
    barrier(SIDE_A);
    barrier(SIDE_B);
    traffic(SIDE_A, 10);
    traffic(SIDE_B, 10);
    drain();
    check_counters();
  endtask

  // REGISTER RULES

  // A quantum below one block is stored as 256 and read back so
  task t_reg_rules();
    int written[6] = '{0, 1, 255, 256, 257, 65535};
    int stored[6] = '{256, 256, 256, 256, 257, 65535};
    reset_all();
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < num_classes; c++)
        for (int k = 0; k < 6; k++) begin
          env.apb[s].write(REG_DRR_QUANTUM + 12'(4 * c), 32'(written[k]));
          env.apb[s].read_expect(REG_DRR_QUANTUM + 12'(4 * c), 32'(stored[k]), 32'hFFFF);
        end
  endtask

  // Tests of this group, dispatched by name
  task run_audit(output bit found);
    found = 1;
    case (name)
      "stats_exact": t_stats_exact();
      "irq_sources": t_irq_sources();
      "frag_fill": t_frag_fill();
      "link_tries": t_link_tries();
      "reset_ports": t_reset_ports();
      "reg_rules": t_reg_rules();
      default: found = 0;
    endcase
  endtask
