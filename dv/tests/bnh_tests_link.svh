  // LINK EVENTS AND THEIR COUNTERS

  // Expected link events per side, counted by the test as it causes them
  longint ev_downs[2];
  longint ev_restarts[2];
  longint ev_ups[2];

  // Timeouts that sent nothing (a responder's TRIES-th)
  longint ev_to_extra[2];
  bit ev_setup_on_write[2][int];  // own bursts sent on a CTRL write, not on a timeout

  // Interrupt intervals: peer bursts and expected counts at the last status read
  int ev_peer_from[2];
  longint ev_downs_seen[2];
  longint ev_ups_seen[2];
  longint ev_to_seen[2];
  int ev_mode[2] = '{-1, -1};  // TX mode of the next data burst, -1 unknown
  int ev_mode_up = 2;  // FEC bits 5:4
  bit ev_adaptive;
  int ev_epoch[2] = '{-1, -1};  // epoch in which each side is up
  longint ev_mode_changes[2];
  longint ev_snaps[2];
  longint ev_bit5_low_checked;
  longint ev_bit5_high_checked;

  function void ev_write_setup(int side);
    ev_setup_on_write[side][env.ch.bursts[side]] = 1;
  endfunction

  // Own bursts that followed an expiry of the response timer: every one after which no burst of
  // the peer was heard before the next, except a SETUP sent on a CTRL write. While LINK_EN is clear
  // the timer is stopped, and a side then sends nothing, so the count covers those intervals too.
  function longint ev_timeouts(int side);
    longint n;
    int j;
    int peer;
    peer = 1 - side;
    n = ev_to_extra[side];
    j = 0;
    for (int k = 1; k < env.parsed_q[side].size(); k++) begin
      bnh_parsed prev;
      bnh_parsed p;
      bit heard;
      prev = env.parsed_q[side][k-1];
      p = env.parsed_q[side][k];
      if (ev_setup_on_write[side].exists(k)) continue;
      heard = 0;
      while (j < env.parsed_q[peer].size() && env.parsed_q[peer][j].rec.t_end <= prev.rec.t_end) j++;
      for (int i = j; i < env.parsed_q[peer].size() && env.parsed_q[peer][i].rec.t_start < p.rec.t_start; i++)
        if (!env.parsed_q[peer][i].rec.dropped) heard = 1;
      if (!heard) n++;
    end
    return n;
  endfunction

  // Follows a side's TX mode through its peer's requests heard since the last call. Only good DATA
  // and ACK_REQ headers of the side's own epoch count, and only under FEC.ADAPTIVE.
  function int ev_follow_modes(int side, int upto);
    int peer;
    int changes;
    peer = 1 - side;
    changes = 0;
    for (int i = ev_peer_from[side]; i < upto; i++) begin
      bnh_parsed p;
      p = env.parsed_q[peer][i];
      if (!p.ok || p.rec.dropped || p.rec.rx_reset) continue;
      if (p.hdr.btype != BURST_DATA && p.hdr.btype != BURST_ACK_REQ) continue;
      if (int'(p.hdr.epoch) != ev_epoch[side]) continue;
      if (!p.hdr_sure) begin
        bnh_log::error($sformatf("%s mode model", side ? "B" : "A"), "peer headers surely heard",
                       $sformatf("burst %0d of the peer in doubt", p.rec.index));
        continue;
      end
      if (ev_adaptive && int'(p.hdr.req_mode) != ev_mode[side]) begin
        ev_mode[side] = int'(p.hdr.req_mode);
        changes++;
      end
    end
    ev_peer_from[side] = upto;
    ev_mode_changes[side] += changes;
    return changes;
  endfunction

  // A link-up of both ends in a known epoch resets the modes to the value after link-up
  function void ev_linked(int epoch);
    for (int s = 0; s < 2; s++) begin
      ev_ups[s]++;
      ev_epoch[s] = epoch;
      ev_mode[s] = ev_mode_up;
    end
  endfunction

  function int ev_frag_less(int side);
    int n;
    n = 0;
    for (int i = 0; i < env.parsed_q[side].size(); i++)
      if (env.parsed_q[side][i].ok && !env.parsed_q[side][i].has_frags()) n++;
    return n;
  endfunction

  // Transmit counters, link counters, STATUS and IRQ_STATUS of a side, read while its peer's burst
  // is in its preamble, so the side hears no header during the status reads and sends nothing
  // until the peer's burst has ended. The status read is cleared at once, so each read covers the
  // interval since the last one. A counter read that races the side's own next burst is retried
  // without the status.
  task ev_snap(int side, string tag, bit counters_only, output bit done);
    int peer;
    int n_own;
    int n_peer;
    int changes;
    bit [31:0] st;
    bit [31:0] status;
    bit [31:0] expected;
    bit [31:0] mask;
    longint v[32];
    longint to_now;
    string who;
    peer = 1 - side;
    who = $sformatf("%s %s", side ? "B" : "A", tag);
    done = 0;
    wait_burst_start(peer);
    n_own = env.ch.bursts[side];
    n_peer = env.ch.bursts[peer] - 1;
    to_now = ev_timeouts(side);

    // Interrupts of the interval and STATUS
    if (!counters_only) begin
      env.apb[side].read(REG_IRQ_STATUS, st);
      env.apb[side].read(REG_STATUS, status);
      env.apb[side].write(REG_IRQ_STATUS, st);
      changes = ev_follow_modes(side, n_peer);
      expected = 0;
      expected[IRQ_LINK_UP] = ev_ups[side] != ev_ups_seen[side];
      expected[IRQ_LINK_DOWN] = ev_downs[side] != ev_downs_seen[side];
      expected[IRQ_TIMEOUT] = to_now != ev_to_seen[side];
      expected[IRQ_MODE_CHANGE] = changes != 0;
      mask = 32'h1FF;
      mask[IRQ_CRC_FAIL] = 1'b0;  // errored bursts may fail fragments
      if ((st & mask) != (expected & mask))
        bnh_log::error({who, " IRQ_STATUS"}, $sformatf("%03h under mask %03h", expected & mask, mask),
                       $sformatf("%03h", st & mask));
      if (changes != 0) ev_bit5_high_checked++;
      else ev_bit5_low_checked++;
      ev_ups_seen[side] = ev_ups[side];
      ev_downs_seen[side] = ev_downs[side];
      ev_to_seen[side] = to_now;
      audit_eq({who, " STATUS link"}, 2, status[1:0]);
      if (ev_epoch[side] >= 0) audit_eq({who, " STATUS epoch"}, ev_epoch[side], status[15:8]);
      if (ev_mode[side] >= 0) audit_eq({who, " STATUS TX mode"}, ev_mode[side], status[17:16]);
    end

    // Counters against the model and the air
    foreach (v[i]) v[i] = -1;
    foreach (ev_counted[i]) env.apb[side].read_counter(ev_counted[i], v[ev_counted[i]]);
    if (env.ch.bursts[side] != n_own) begin
      bnh_log::info($sformatf("%s counters raced the side's own burst, retried", who));
      return;
    end
    done = 1;
    ev_snaps[side]++;
    audit_eq({who, " fragments sent"}, env.arq[side].new_frags, v[CNT_FRAG_SENT]);
    audit_eq({who, " fragments resent"}, env.arq[side].resent, v[CNT_FRAG_RESENT]);
    audit_eq({who, " SKIPs sent"}, env.arq[side].skips, v[CNT_SKIP_SENT]);
    audit_eq({who, " bursts sent"}, env.ch.bursts[side], v[CNT_BURST_TX]);
    audit_eq({who, " bursts without fragments"}, ev_frag_less(side), v[CNT_ACK_ONLY_TX]);
    audit_eq({who, " SETUPs sent"}, env.setups_sent[side], v[CNT_SETUP_TX]);
    audit_eq({who, " link-downs"}, ev_downs[side], v[CNT_LINK_DOWN]);
    audit_eq({who, " restarts"}, ev_restarts[side], v[CNT_RESTART]);
    audit_eq({who, " timeouts"}, to_now, v[CNT_TIMEOUT]);
    bnh_log::info($sformatf("%s: sent %0d resent %0d timeouts %0d link-downs %0d restarts %0d IRQ %03h mode %0d",
                            who, v[CNT_FRAG_SENT], v[CNT_FRAG_RESENT], v[CNT_TIMEOUT], v[CNT_LINK_DOWN],
                            v[CNT_RESTART], st, status[17:16]));
  endtask

  int ev_counted[$] = '{CNT_FRAG_SENT, CNT_FRAG_RESENT, CNT_SKIP_SENT, CNT_BURST_TX, CNT_ACK_ONLY_TX,
                        CNT_SETUP_TX, CNT_LINK_DOWN, CNT_RESTART, CNT_TIMEOUT};

  task ev_snap_both(string tag);
    for (int s = 0; s < 2 && !env.stop_requested; s++) begin
      bit done;
      done = 0;
      for (int k = 0; k < 3 && !done && !env.stop_requested; k++) ev_snap(s, tag, k != 0, done);
      expect_true(done, $sformatf("%s %s snapshot", s ? "B" : "A", tag), "counters read while the side was silent",
                  "raced three times");
    end
  endtask

  function int ev_epoch_of(int side);
    for (int i = env.parsed_q[side].size() - 1; i >= 0; i--)
      if (env.parsed_q[side][i].ok) return int'(env.parsed_q[side][i].hdr.epoch);
    return -1;
  endfunction

  // Waits until both ends are up in one epoch other than old_epoch (-1 any)
  task ev_wait_up(string tag, longint limit, int old_epoch = -1);
    bit [31:0] sa;
    bit [31:0] sb;
    longint t0;
    t0 = bnh_log::cycle;
    forever begin
      env.apb[SIDE_A].read(REG_STATUS, sa);
      env.apb[SIDE_B].read(REG_STATUS, sb);
      if (sa[1:0] == 2 && sb[1:0] == 2 && sa[15:8] == sb[15:8] && int'(sa[15:8]) != old_epoch) break;
      if (bnh_log::cycle - t0 > limit || env.stop_requested) begin
        bnh_log::error({tag, " link-up"}, "both ends up in a new epoch",
                       $sformatf("A state %0d epoch %0d, B state %0d epoch %0d", sa[1:0], sa[15:8], sb[1:0],
                                 sb[15:8]));
        break;
      end
      cycles(500);
    end
  endtask

  // Waits until neither side is on air and no burst has ended for gap cycles
  task ev_wait_quiet(longint gap);
    while (!env.stop_requested) begin
      longint last;
      last = (env.ch.last_tx_end[0] > env.ch.last_tx_end[1]) ? env.ch.last_tx_end[0] : env.ch.last_tx_end[1];
      if (!env.ch.airborne[0] && !env.ch.airborne[1] && bnh_log::cycle - last >= gap) break;
      cycles(4);
    end
  endtask

  // Own ACK_REQ bursts of a side from burst index first up to the first burst of another type
  function int ev_ack_reqs(int side, int first);
    int n;
    n = 0;
    for (int i = first; i < env.parsed_q[side].size(); i++) begin
      if (env.parsed_q[side][i].hdr.btype != BURST_ACK_REQ) break;
      n++;
    end
    return n;
  endfunction

  // STATS_EVENTS

  // Every counted event of the counter and interrupt rules, in order: resends with a fragment sent
  // three times, a FEC write while linked, a run of timeouts up to link-down and two SETUP epochs, a clear of LINK_EN at the
  // initiator held until the responder times out, a responder restart, and adaptation changing the
  // mode. The first four run at a fixed mode with symbol errors, so bit 5 must stay low.
  task t_stats_events();
    int tries;
    int first[2];
    int epoch0;
    int e;
    longint t0;
    longint t_tx;
    int max_resends;
    int a_bursts;
    longint to_read;
    bit [31:0] st;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 1;
    tries = 4;
    reset_all();
    ev_mode_up = 2;
    configure_both(2);
    ev_write_setup(SIDE_A);
    link_up_both();
    ev_linked(ev_epoch_of(SIDE_A));
    egress_ready(80);
    env.ch.cw_errors = 3;

    // Resends: two DATA bursts of A lost in a row, so fragments go out three times
    traffic(SIDE_A, 100000, 1000, 9000, 0, 0);
    traffic(SIDE_B, 100000, 64, 9000, 0, 10);
    wait_data_bursts(SIDE_A, 3, 1000000);
    ev_snap_both("traffic");
    env.ch.target_btype[SIDE_A] = BURST_DATA;
    env.ch.drop_next[SIDE_A] = 2;
    while (env.ch.drop_next[SIDE_A] != 0 && !env.stop_requested) cycles(50);
    env.ch.target_btype[SIDE_A] = -1;
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 1000000);
    env.ch.drop_next[SIDE_B] = 1;
    while (env.ch.drop_next[SIDE_B] != 0 && !env.stop_requested) cycles(50);
    wait_data_bursts(SIDE_B, env.bursts_with_frags[SIDE_B] + 2, 1000000);
    ev_snap_both("resends");
    max_resends = 0;
    foreach (env.arq[SIDE_A].resend_count[q])
      if (env.arq[SIDE_A].resend_count[q] > max_resends) max_resends = env.arq[SIDE_A].resend_count[q];
    expect_true(max_resends >= 2, "resends", "a fragment of A sent three times", $sformatf("at most %0d resends",
                max_resends));
    stop_traffic();
    drain();
    ev_snap_both("drained");

    // A write of FEC while linked changes the TX mode without the mode-change bit
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'h14);
    env.set_fixed_mode(1);
    ev_mode_up = 1;
    ev_mode = '{1, 1};
    ev_snap_both("FEC write");

    // Dead link: every burst lost after one of A's, until A gives up its first SETUP epoch
    env.apb[SIDE_A].read(REG_STATUS, st);
    epoch0 = int'(st[15:8]);
    wait_burst_start(SIDE_A);
    env.ch.drop_pct = 100;
    first[SIDE_A] = env.ch.bursts[SIDE_A];
    first[SIDE_B] = env.ch.bursts[SIDE_B] + 1;  // after B's answer to the burst on air
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 30 * env.apb[SIDE_A].t_init + 4 * env.apb[SIDE_B].t_resp && !env.stop_requested) begin
      bit two;
      two = 0;
      for (int k = first[SIDE_A]; k < env.parsed_q[SIDE_A].size(); k++)
        if (env.parsed_q[SIDE_A][k].hdr.btype == BURST_SETUP &&
            int'(env.parsed_q[SIDE_A][k].hdr.epoch) == ((epoch0 + 2) & 'hFF))
          two = 1;
      if (two) break;
      cycles(2000);
    end
    cycles(2 * env.apb[SIDE_B].t_resp);
    env.apb[SIDE_B].read(REG_STATUS, st);
    audit_eq("B link state after its timeouts", 0, st[1:0]);
    env.apb[SIDE_A].read(REG_STATUS, st);
    audit_eq("A link state after its timeouts", 1, st[1:0]);
    // The TRIES-th timeout sends no ACK_REQ at either end
    audit_eq("A ACK_REQ bursts before its link-down", tries - 1, ev_ack_reqs(SIDE_A, first[SIDE_A]));
    audit_eq("B ACK_REQ bursts before its link-down", tries - 1, ev_ack_reqs(SIDE_B, first[SIDE_B]));
    expect_true(env.parsed_q[SIDE_B].size() == first[SIDE_B] + tries - 1, "B while down", "silent",
                $sformatf("%0d bursts after its ACK_REQs", env.parsed_q[SIDE_B].size() - first[SIDE_B] - tries + 1));
    ev_downs[SIDE_A]++;
    ev_downs[SIDE_B]++;
    ev_to_extra[SIDE_B]++;
    env.ch.drop_pct = 0;
    ev_wait_up("dead link", 8 * env.apb[SIDE_A].t_init + 400000, epoch0);
    ev_linked(ev_epoch_of(SIDE_A));
    ev_snap_both("dead link");

    // LINK_EN cleared at A until B has timed out TRIES times, then set again. A's response timer is
    // stopped while LINK_EN is clear, so A counts no timeout although it hears nothing from B's last
    // ACK_REQ until its own SETUP, and its timeout bit stays low through the step.
    wait_burst_start(SIDE_A);
    first[SIDE_B] = env.ch.bursts[SIDE_B] + 1;
    a_bursts = env.ch.bursts[SIDE_A];
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    ev_downs[SIDE_A]++;
    t0 = bnh_log::cycle;
    begin
      int state;
      state = 2;
      while (state != 0 && bnh_log::cycle - t0 < 8 * env.apb[SIDE_B].t_resp && !env.stop_requested) begin
        cycles(1000);
        env.apb[SIDE_B].link_state(state);
      end
      audit_eq("B link state after A cleared LINK_EN", 0, state);
    end
    ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
    audit_eq("B ACK_REQ bursts after A left", tries - 1, ev_ack_reqs(SIDE_B, first[SIDE_B]));
    audit_eq("A bursts while its LINK_EN is clear", a_bursts, env.ch.bursts[SIDE_A]);
    env.apb[SIDE_A].read_counter(CNT_TIMEOUT, to_read);
    audit_eq("A timeouts while its LINK_EN is clear", ev_timeouts(SIDE_A), to_read);
    ev_downs[SIDE_B]++;
    ev_to_extra[SIDE_B]++;
    ev_write_setup(SIDE_A);
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
    ev_wait_up("LINK_EN", 400000, ev_epoch[SIDE_A]);
    ev_linked(ev_epoch_of(SIDE_A));
    ev_snap_both("LINK_EN");

    // Responder restart: A's LINK_EN cleared during its burst and set again after B's answer,
    // well inside both response timers, so neither side times out
    wait_burst_start(SIDE_A);
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    while (env.ch.state[SIDE_A] != 0 && !env.stop_requested) cycles(1);
    t_tx = bnh_log::cycle;
    e = env.ch.bursts[SIDE_B];
    while (env.ch.bursts[SIDE_B] == e && !env.stop_requested) cycles(1);
    while (env.ch.airborne[SIDE_B] && !env.stop_requested) cycles(1);
    cycles(2 * env.ch.turnaround_cycles + 16);
    ev_write_setup(SIDE_A);
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
    expect_true(bnh_log::cycle - t_tx < env.apb[SIDE_A].t_init, "restart timing",
                $sformatf("A's SETUP within %0d cycles of its last burst", env.apb[SIDE_A].t_init),
                $sformatf("%0d cycles", bnh_log::cycle - t_tx));
    ev_downs[SIDE_A]++;
    ev_downs[SIDE_B]++;
    ev_restarts[SIDE_B]++;
    ev_wait_up("restart", 400000, ev_epoch[SIDE_A]);
    ev_linked(ev_epoch_of(SIDE_A));
    ev_snap_both("restart");

    // Adaptation: both ends taken down and brought up with FEC.ADAPTIVE
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_CTRL, 32'(s == SIDE_B ? ROLE_RESPONDER << 1 : 0));
    for (int s = 0; s < 2; s++) ev_downs[s]++;
    ev_wait_quiet(env.apb[SIDE_A].t_init);
    ev_mode_up = 3;
    ev_adaptive = 1;
    configure_both(FEC_ADAPTIVE);
    env.set_fixed_mode(-1);
    for (int s = 0; s < 2; s++) void'(ev_follow_modes(s, env.parsed_q[1-s].size()));
    ev_write_setup(SIDE_A);
    link_up_both();
    ev_linked(ev_epoch_of(SIDE_A));
    ev_snap_both("adaptive up");
    traffic(SIDE_A, 100000, 64, 9000, 0, 10);
    traffic(SIDE_B, 100000, 64, 9000, 0, 10);
    for (int round = 0; round < 8 && !env.stop_requested; round++) begin
      // Symbol errors first push both ends up from the mode after link-up, then a clean channel
      // lets them step down
      env.ch.cw_errors = (round < 3) ? 3 : 0;
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 3, 2000000);
      ev_snap_both($sformatf("adaptive %0d", round));
    end
    stop_traffic();
    drain();
    ev_snap_both("end");
    for (int s = 0; s < 2; s++)
      expect_true(ev_mode_changes[s] >= 2, $sformatf("%s mode changes", s ? "B" : "A"), "at least 2 under adaptation",
                  $sformatf("%0d", ev_mode_changes[s]));
    expect_true(ev_bit5_low_checked > 0 && ev_bit5_high_checked > 0, "bit 5 intervals", "both values checked",
                $sformatf("low %0d high %0d", ev_bit5_low_checked, ev_bit5_high_checked));
    expect_true(ev_snaps[0] >= 10 && ev_snaps[1] >= 10, "snapshots", "at least 10 per side",
                $sformatf("%0d and %0d", ev_snaps[0], ev_snaps[1]));
    check_counters();
    for (int s = 0; s < 2; s++) begin
      audit_eq($sformatf("%s SETUPs sent", s ? "B" : "A"), env.setups_sent[s], env.apb[s].cnt[CNT_SETUP_TX]);
      audit_eq($sformatf("%s fragments expired", s ? "B" : "A"), 0, env.apb[s].cnt[CNT_FRAG_EXPIRED]);
    end
  endtask

  // RELINK_TRAFFIC

  // One link-down and relink in mid-traffic. Kinds: 0 A's LINK_EN cleared and set again at once
  // (B restarts), 1 A's cleared until B times out, 2 B's cleared until A times out, 3 both cleared.
  task rl_relink(int kind);
    bit [31:0] st;
    int state;
    longint t0;
    string tag;
    int old_epoch;
    int first;
    int peer_bursts;
    tag = $sformatf("relink %0d", kind);
    env.apb[SIDE_A].read(REG_STATUS, st);
    old_epoch = int'(st[15:8]);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_IRQ_STATUS, 32'h3);
    cycles($urandom_range(3000));
    // The side cleared first goes down while its peer's burst is in its preamble, so the last ACK
    // section it took is the last one on air
    first = (kind == 2) ? SIDE_B : SIDE_A;
    wait_burst_start(1 - first);
    peer_bursts = env.ch.bursts[1-first];
    bnh_log::info($sformatf("%s: LINK_EN cleared at %s", tag, kind == 2 ? "B" : (kind == 3 ? "both" : "A")));
    case (kind)
      0, 1: env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
      2: env.apb[SIDE_B].write(REG_CTRL, 32'(ROLE_RESPONDER << 1));
      default: begin
        env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
        env.apb[SIDE_B].write(REG_CTRL, 32'(ROLE_RESPONDER << 1));
      end
    endcase
    if (env.ch.bursts[1-first] != peer_bursts || env.ch.cur[1-first] == null ||
        env.ch.cur[1-first].beats.size() != 0) begin
      bnh_log::info($sformatf("%s: the clear raced the peer's header", tag));
      env.arq[first].link_drop_unsure = 1;
    end
    env.arq[first].link_drop_count();
    ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);

    // A restart needs B still up: A's SETUP goes out well before B's first timeout
    if (kind == 0 && bnh_log::cycle - env.ch.last_tx_end[SIDE_B] > env.apb[SIDE_B].t_resp / 2) kind = 1;
    case (kind)
      0: begin
        env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
        ev_restarts[SIDE_B]++;
      end
      1: begin
        t0 = bnh_log::cycle;
        state = 2;
        while (state != 0 && bnh_log::cycle - t0 < 8 * env.apb[SIDE_B].t_resp && !env.stop_requested) begin
          cycles(1000);
          env.apb[SIDE_B].link_state(state);
        end
        audit_eq({tag, " B link state after its timeouts"}, 0, state);
        ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
        env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
      end
      2: begin
        cycles($urandom_range(6 * env.apb[SIDE_A].t_init));
        env.apb[SIDE_B].write(REG_CTRL, 32'(1 | (ROLE_RESPONDER << 1)));
      end
      default: begin
        cycles($urandom_range(env.apb[SIDE_A].t_init));
        env.apb[SIDE_B].write(REG_CTRL, 32'(1 | (ROLE_RESPONDER << 1)));
        ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
        env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
      end
    endcase
    ev_downs[SIDE_A]++;
    ev_downs[SIDE_B]++;
    ev_wait_up(tag, 8 * env.apb[SIDE_A].t_init + 400000, old_epoch);

    // Link-down and link-up bits rose at both ends, and the counters counted exactly once
    for (int s = 0; s < 2; s++) begin
      longint n;
      env.apb[s].read(REG_IRQ_STATUS, st);
      expect_true(st[1:0] == 2'b11, $sformatf("%s %s IRQ", tag, s ? "B" : "A"), "link-down and link-up bits set",
                  $sformatf("%03h", st));
      env.apb[s].read_counter(CNT_LINK_DOWN, n);
      audit_eq($sformatf("%s %s link-downs", tag, s ? "B" : "A"), ev_downs[s], n);
      env.apb[s].read_counter(CNT_RESTART, n);
      audit_eq($sformatf("%s %s restarts", tag, s ? "B" : "A"), ev_restarts[s], n);
    end
    begin
      bit [31:0] sa;
      bit [31:0] sb;
      env.apb[SIDE_A].read(REG_STATUS, sa);
      env.apb[SIDE_B].read(REG_STATUS, sb);
      audit_eq({tag, " epoch"}, sa[15:8], sb[15:8]);
    end
  endtask

  // Link-down and relink of either side in mid-traffic on every class, both ways, with random
  // egress backpressure. Frames with a byte in a fragment sent in the closing epoch may be lost or
  // cut short with tuser; every other frame must arrive once and in class order.
  task t_relink_traffic();
    int kinds[$];
    longint ldn_total[2] = '{0, 0};
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 0;
    for (int d = 0; d < 2; d++) begin
      env.arq[d].link_track = 1;
      env.arq[d].sb = env.sb;
      env.sb.lossy[d] = 1;
    end
    env.sb.defer = 1;
    bring_up(2);
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) env.snk[s][c].ready_pct = $urandom_range(100, 30);
    // Class 0 has strict priority and would fill every burst of a saturated link, so with more
    // classes it runs light and the others are in flight at the link-downs too
    if (num_classes > 1) begin
      for (int s = 0; s < 2; s++) begin
        traffic(s, 1000000, 64, 9000, 0, 20, 'hE);
        traffic(s, 1000000, 64, 9000, 0, 90, 'h1);
      end
    end else begin
      traffic(SIDE_A, 1000000, 64, 9000, 0, 20);
      traffic(SIDE_B, 1000000, 64, 9000, 0, 20);
    end
    kinds = '{0, 1, 2, 3, 0, 2};
    kinds.shuffle();
    foreach (kinds[i]) begin
      int stall[2];
      if (env.stop_requested) break;
      // New egress backpressure for each round, and at times one port of a side held still, so
      // that its reorder store is full of in-order data at the link-down
      for (int s = 0; s < 2; s++) begin
        for (int c = 0; c < 4; c++) env.snk[s][c].ready_pct = $urandom_range(100, 20);
        stall[s] = ($urandom_range(1) != 0) ? $urandom_range(num_classes - 1) : -1;
        if (stall[s] >= 0) env.snk[s][stall[s]].stalled = 1;
      end
      // A held port stops its class once the peer's credit is used up, so the wait is bounded
      begin
        longint t0;
        longint want[2];
        t0 = bnh_log::cycle;
        want[0] = env.bursts_with_frags[SIDE_A] + 2 + $urandom_range(3);
        want[1] = env.bursts_with_frags[SIDE_B] + 1;
        while ((env.bursts_with_frags[SIDE_A] < want[0] || env.bursts_with_frags[SIDE_B] < want[1]) &&
               bnh_log::cycle - t0 < 200000 && !env.stop_requested)
          cycles(200);
      end
      rl_relink(kinds[i]);
      for (int s = 0; s < 2; s++) if (stall[s] >= 0) env.snk[s][stall[s]].stalled = 0;
    end
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 3, 2000000);
    stop_traffic();
    egress_ready(100);
    drain(4000000);
    env.sb.judge_deferred();
    check_counters();

    // Losses against the receivers' counters
    for (int d = 0; d < 2; d++) begin
      int r;
      r = 1 - d;
      expect_true(!env.arq[d].link_untracked, $sformatf("%s tracking", env.arq[d].name),
                  "every fragment's stream offset known", "lost");
      for (int c = 0; c < num_classes; c++) begin
        longint drops;
        longint hit;
        drops = env.apb[r].cnt[CNT_DROP_C0+c];
        hit = env.sb.lost[d][c] + env.sb.partial[d][c];
        bnh_log::info($sformatf("%s class %0d: frames lost %0d, cut %0d, drops at the receiver %0d, surely held %0d, fragments sent %0d, dropped at the sender's link-downs %0d",
                                env.arq[d].name, c, env.sb.lost[d][c], env.sb.partial[d][c], drops,
                                env.arq[d].link_held[c], env.arq[d].link_sent_frags[c], env.arq[d].link_dropped[c]));
        if (hit == 0) audit_eq($sformatf("%s class %0d drops without a lost frame", env.arq[d].name, c), 0, drops);
        expect_true(drops >= env.arq[d].link_held[c], $sformatf("%s class %0d drops", env.arq[d].name, c),
                    $sformatf("at least the %0d fragments held at link-downs", env.arq[d].link_held[c]),
                    $sformatf("%0d", drops));
        expect_true(drops <= env.arq[d].link_sent_frags[c], $sformatf("%s class %0d drops", env.arq[d].name, c),
                    $sformatf("at most the %0d fragments sent", env.arq[d].link_sent_frags[c]),
                    $sformatf("%0d", drops));
      end
      expect_true(env.arq[d].link_epochs_closed >= kinds.size(), $sformatf("%s epochs", env.arq[d].name),
                  $sformatf("%0d closed", kinds.size()), $sformatf("%0d", env.arq[d].link_epochs_closed));

      // Sent fragments dropped at the sender's link-downs, against the model's sent and acknowledged seqs
      expect_true(!env.arq[d].link_drop_unsure, $sformatf("%s link-down drops", env.arq[d].name),
                  "every ACK section known taken or not", "one the sender may or may not have taken");
      for (int c = 0; c < 4; c++) begin
        audit_eq($sformatf("%s class %0d fragments dropped at link-downs", env.arq[d].name, c),
                 env.arq[d].link_dropped[c], env.apb[d].cnt[CNT_LDN_DROP_C0+c]);
        if (c < num_classes) ldn_total[d] += env.arq[d].link_dropped[c];
      end
    end
    expect_true(ldn_total[0] > 0 && ldn_total[1] > 0, "link-down drops", "sent fragments dropped by both senders",
                $sformatf("%0d and %0d", ldn_total[0], ldn_total[1]));
    for (int s = 0; s < 2; s++) begin
      string who;
      who = s ? "B" : "A";
      audit_eq({who, " link-downs"}, ev_downs[s], env.apb[s].cnt[CNT_LINK_DOWN]);
      audit_eq({who, " restarts"}, ev_restarts[s], env.apb[s].cnt[CNT_RESTART]);
      audit_eq({who, " SETUPs sent"}, env.setups_sent[s], env.apb[s].cnt[CNT_SETUP_TX]);
      audit_eq({who, " sent fragments expired"}, 0, env.apb[s].cnt[CNT_FRAG_EXPIRED]);
      audit_eq({who, " unsent fragments expired"}, 0, env.apb[s].cnt[CNT_UNSENT_EXPIRED]);
      audit_eq({who, " SKIPs sent"}, 0, env.apb[s].cnt[CNT_SKIP_SENT]);
    end
    model_summary();
  endtask

  // Tests of this group, dispatched by name
  task run_link(output bit found);
    found = 1;
    case (name)
      "relink_traffic": t_relink_traffic();
      "stats_events": t_stats_events();
      default: found = 0;
    endcase
  endtask
