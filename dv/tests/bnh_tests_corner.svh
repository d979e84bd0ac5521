  // CORNER CASES
  localparam int CNT_IDX_FHDR_FAIL = 8;
  localparam int CNT_IDX_CRC_FAIL = 9;
  localparam int CNT_IDX_BURST_RX = 16;
  localparam int CNT_IDX_DROP0 = 24;

  bnh_beat_hook hooks[2];

  // Stricter model checks and a spoiling hook on each transmit path
  function void corner_checks();
    for (int d = 0; d < 2; d++) begin
      env.arq[d].sb = env.sb;
      env.arq[d].strict_resend = 1;
      env.arq[d].room_check = 1;
      env.arq[d].burst_max = burst_max;
      hooks[d] = new(env.irs_depth);
      env.ch.hook[d] = hooks[d];
    end
  endfunction

  function void set_burst_max_model(int bytes);
    burst_max = bytes;
    env.parser.burst_max = bytes;
    env.arq[0].burst_max = bytes;
    env.arq[1].burst_max = bytes;
  endfunction

  function void require_cover(longint count, string what);
    bnh_log::info($sformatf("cover %s: %0d", what, count));
    if (count <= 0) bnh_log::error({"cover ", what}, "hit at least once", "not hit");
  endfunction

  function longint cycles_per_us();
    return 384;
  endfunction

  // Waits for the burst of a side on air to end, or for the next one to start and end
  task wait_burst_end(int side, longint limit = 2000000);
    longint t0;
    t0 = bnh_log::cycle;
    if (env.ch.state[side] == 0) begin
      int n;
      n = env.ch.bursts[side];
      while (env.ch.bursts[side] == n && !env.stop_requested && bnh_log::cycle - t0 < limit) cycles(1);
    end
    while (env.ch.state[side] != 0 && !env.stop_requested && bnh_log::cycle - t0 < limit) cycles(1);
    cycles(2);
  endtask

  // Frames of exactly 8,188 bytes: with their delimiters, 8 KiB of class stream each
  function void stream_frames(int side, int cls, int n);
    for (int i = 0; i < n; i++) begin
      bnh_frame f;
      f = new();
      f.fill(8188, 0);
      env.src[side][cls].directed.push_back(f);
    end
    env.src[side][cls].idle_pct = 0;
    env.src[side][cls].frames_to_send += n;
  endfunction

  task read_counter_now(int side, int i, output longint value);
    env.apb[side].read_counter(i, value);
  endtask

  // A WHOLE ACK BURST LOST
  // B's bursts carrying its ACK section and its own fragments are lost whole twice, then one of A's.
  // Each loss costs A one timeout, and the receiver never counts the lost burst as heard.
  task t_ack_burst_lost();
    int lost[2];
    int lost_with_frags;
    bring_up(fec_given ? fec : 2);
    corner_checks();
    // Both sides stream until the third loss, so that every lost burst can carry fragments
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    traffic(SIDE_B, 1000000, 64, 9000, 0, 0);
    for (int i = 0; i < 3 && !env.stop_requested; i++) begin
      int s;
      longint n;
      longint t0;
      s = (i < 2) ? SIDE_B : SIDE_A;
      n = env.bursts_with_frags[s];
      t0 = bnh_log::cycle;
      while (env.bursts_with_frags[s] == n && !env.stop_requested && bnh_log::cycle - t0 < 1000000) cycles(50);
      env.ch.target_btype[s] = int'(BURST_DATA);
      env.ch.drop_next[s] = 1;
      while (env.ch.drop_next[s] != 0 && !env.stop_requested) cycles(20);
      wait_burst_end(s);
      cycles(10);
      lost[s]++;
      if (env.last_parsed[s] != null && env.last_parsed[s].rec.dropped && env.last_parsed[s].has_frags())
        lost_with_frags++;
      env.ch.target_btype[s] = -1;
    end
    stop_traffic();
    exp_timeouts = '{lost[SIDE_A] + lost[SIDE_B], 0};
    drain();
    check_counters();

    // Bursts heard by each side: every burst of the peer except the lost ones
    for (int s = 0; s < 2; s++) begin
      longint seen_before;
      longint heard;
      seen_before = env.ch.bursts[1-s];
      env.apb[s].read_counter(CNT_IDX_BURST_RX, heard);
      if (heard < seen_before - 1 - lost[1-s] || heard > env.ch.bursts[1-s] - lost[1-s])
        bnh_log::error($sformatf("side %0d counter bursts heard", s),
                       $sformatf("%0d to %0d (%0d lost whole)", seen_before - 1 - lost[1-s],
                                 env.ch.bursts[1-s] - lost[1-s], lost[1-s]), $sformatf("%0d", heard));
    end
    require_cover(env.arq[SIDE_A].cov_ack_burst_lost, "A->B ACK bursts lost whole");
    require_cover(env.arq[SIDE_B].cov_ack_burst_lost, "B->A ACK bursts lost whole");
    require_cover(lost_with_frags, "lost bursts that also carried fragments");
  endtask

  // A HOLE ACROSS THE SEQUENCE WRAP
  // Sequence numbers restart at zero only at link-up, so the link runs about 65,536 short fragments
  // to reach the wrap. Fragments on both sides of 65535 to 0 are lost once, and 65535 is lost on
  // every send until it expires, so its SKIP goes out after next_seq has wrapped.
  task t_seq_wrap();
    int target;
    int doomed;
    longint t0;
    bit armed;
    exp_timeouts = '{0, 0};
    lifetime_us = 500;
    frag = 256;
    preamble_ns = 200;
    raw_mbps = 160000;
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 1024 * 1024 : 96 * 1024;
    bring_up(0);
    corner_checks();
    env.parser.check_parity = 0;
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    doomed = 'hFFFF;
    target = 'h10000 + 30;
    armed = 0;
    t0 = bnh_log::cycle;

    // Stop the sources once the class streams hold fragments just past the wrap
    while (!env.stop_requested && bnh_log::cycle - t0 < 8000000) begin
      longint frags;
      frags = 0;
      for (int c = 0; c < num_classes; c++)
        frags += (env.arq[SIDE_A].stream_pos[c] + env.arq[SIDE_A].exp_stream[c].size() + 255) / 256;
      if (!armed && frags > 'hF000) begin
        int once[4] = '{'hFFFD, 'hFFFE, 0, 1};
        foreach (once[i]) hooks[SIDE_A].spoil_once[once[i]] = 1;
        hooks[SIDE_A].spoil_always[doomed] = 1;
        env.arq[SIDE_A].doomed[doomed] = 1;
        armed = 1;
        bnh_log::info($sformatf("wrap losses armed at next seq %0d", env.arq[SIDE_A].next_seq));
      end
      if (frags >= target) break;
      cycles(50);
    end
    stop_traffic();
    bnh_log::info($sformatf("sources stopped at next seq %0d", env.arq[SIDE_A].next_seq));

    // The doomed fragment expires and its SKIP closes the hole
    t0 = bnh_log::cycle;
    while (!env.arq[SIDE_A].skip_count.exists(doomed) && !env.stop_requested &&
           bnh_log::cycle - t0 < 4 * lifetime_us * cycles_per_us())
      cycles(500);
    expect_true(env.arq[SIDE_A].skip_count.exists(doomed), "wrap SKIP", "SKIP of seq 65535 on air", "none");
    hooks[SIDE_A].spoil_always.delete();
    drain();
    check_counters();
    for (int i = 0; i < 2; i++) begin
      longint n;
      env.apb[SIDE_A].read_counter(i == 0 ? CNT_FRAG_EXPIRED : CNT_UNSENT_EXPIRED, n);
      expect_true(n == (i == 0 ? 1 : 0), i == 0 ? "A sent fragments expired" : "A unsent fragments expired",
                  i == 0 ? "1" : "0", $sformatf("%0d", n));
    end
    expect_true(hooks[SIDE_A].payload_spoils >= 5, "wrap losses", "at least 5 payloads spoilt",
                $sformatf("%0d", hooks[SIDE_A].payload_spoils));
    require_cover(env.arq[SIDE_A].cov_wrap_hole, "missing seqs on both sides of the wrap");
    require_cover(env.arq[SIDE_A].cov_wrap_skip, "SKIP of seq 65535 after the wrap");
    require_cover(env.arq[SIDE_A].cov_wrap_base, "ACK base across the wrap");
  endtask

  // A MODE CHANGE ANNOUNCED BY A SPOILT HEADER
  // Exact symbol errors per codeword move B's request between RS(255,249) and RS(255,223). The
  // header of B that carries a new request, and the header of A that first uses a new mode, are
  // spoilt in one copy and in both copies by turns.
  task t_mode_hdr();
    int phases[$] = '{0, 2, 0, 5, 0, 2, 0, 5, 0, 2, 0, 5};
    exp_timeouts = '{0, 0};
    burst_max = 64 * 1024;
    reset_all();
    configure_both(FEC_ADAPTIVE);
    for (int s = 0; s < 2; s++) begin
      for (int m = 1; m < 4; m++) env.apb[s].bnh_la_table(m, m == 1 ? 0.25 : (m == 2 ? 1.0 : 3.0),
                                                          m == 1 ? 0.0 : (m == 2 ? 0.5 : 1.0), 1);
    end
    link_up_both();
    corner_checks();
    hooks[SIDE_A].spoil_mode_change = 1;
    hooks[SIDE_A].hdr_spoil_left = 12;
    hooks[SIDE_B].spoil_req_change = 1;
    hooks[SIDE_B].hdr_spoil_left = 12;
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    foreach (phases[i]) begin
      if (env.stop_requested) break;
      env.ch.cw_errors = phases[i];
      wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 4, 2000000);
      if (env.arq[SIDE_A].cov_mode_hdr[0] > 0 && env.arq[SIDE_A].cov_mode_hdr[1] > 0 &&
          env.arq[SIDE_A].cov_req_hdr[0] > 0 && env.arq[SIDE_A].cov_req_hdr[1] > 0 && i >= 5)
        break;
    end
    stop_traffic();
    env.ch.cw_errors = 0;
    hooks[SIDE_A].spoil_mode_change = 0;
    hooks[SIDE_B].spoil_req_change = 0;
    hdr_fail_exact = 1;
    hdr_corrupted_heard[SIDE_B] = hooks[SIDE_A].hdr_spoils[1];
    hdr_corrupted_heard[SIDE_A] = hooks[SIDE_B].hdr_spoils[1];
    drain();
    check_counters();
    bnh_log::info($sformatf("headers spoilt: A one %0d both %0d, B one %0d both %0d; modes checked %0d",
                            hooks[SIDE_A].hdr_spoils[0], hooks[SIDE_A].hdr_spoils[1], hooks[SIDE_B].hdr_spoils[0],
                            hooks[SIDE_B].hdr_spoils[1], env.arq[SIDE_A].modes_checked));
    expect_true(env.arq[SIDE_A].modes_checked > 0, "adaptive modes", "bursts checked against requests", "none");
    require_cover(env.arq[SIDE_A].cov_mode_hdr[0], "new mode announced by a header with one copy spoilt");
    require_cover(env.arq[SIDE_A].cov_mode_hdr[1], "new mode announced by a header with both copies spoilt");
    require_cover(env.arq[SIDE_A].cov_req_hdr[0], "new request in a header with one copy spoilt");
    require_cover(env.arq[SIDE_A].cov_req_hdr[1], "new request in a header with both copies spoilt");
  endtask

  // ALL CODEWORDS OF A BLOCK UNDER A SPANNING FRAGMENT DESTROYED
  // First with 4 KiB fragments, where the block lies inside one payload, then with 1 KiB fragments,
  // where a fragment crosses into a block that also holds later fragment headers.
  function int resends_of(int seq);
    if (seq < 0 || !env.arq[SIDE_A].resend_count.exists(seq)) return 0;
    return env.arq[SIDE_A].resend_count[seq];
  endfunction

  task t_span_kill();
    int kills;
    int noted;
    int snap[$];
    longint n;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 256 * 1024 : 64 * 1024;
    frag = 4096;
    bring_up(3);
    corner_checks();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int v = 0; v < 2 && !env.stop_requested; v++) begin
      longint t0;
      if (v == 1) begin
        env.apb[SIDE_A].write(REG_FRAG, 3);
        wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 3, 2000000);
      end
      hooks[SIDE_A].span_inside = (v == 0);
      hooks[SIDE_A].span_kill_left = 3;
      t0 = bnh_log::cycle;
      while (hooks[SIDE_A].span_kill_left > 0 && !env.stop_requested && bnh_log::cycle - t0 < 3000000) begin
        int left;
        wait_burst_end(SIDE_A);
        // Neighbours' resend counts after the burst of the kill, which must not grow
        for (; noted < hooks[SIDE_A].span_seq.size(); noted++) begin
          snap.push_back(resends_of(hooks[SIDE_A].span_prev[noted]));
          snap.push_back(resends_of(hooks[SIDE_A].span_next[noted]));
        end
        // One kill every other burst, so that the resends go out on a clean burst
        left = hooks[SIDE_A].span_kill_left;
        hooks[SIDE_A].span_kill_left = 0;
        wait_burst_end(SIDE_A);
        hooks[SIDE_A].span_kill_left = left;
      end
      expect_true(hooks[SIDE_A].span_kill_left == 0, "span kill", "3 blocks destroyed under spanning fragments",
                  $sformatf("%0d left", hooks[SIDE_A].span_kill_left));
    end
    stop_traffic();
    drain();
    check_counters();

    kills = hooks[SIDE_A].span_seq.size();
    foreach (hooks[SIDE_A].span_seq[i]) begin
      int seq;
      seq = hooks[SIDE_A].span_seq[i];
      bnh_log::info($sformatf("block destroyed under seq %0d, before it %0d, after it %0d", seq,
                              hooks[SIDE_A].span_prev[i], hooks[SIDE_A].span_next[i]));
      expect_true(env.arq[SIDE_A].resend_count.exists(seq), "spanning fragment",
                  $sformatf("seq %0d resent", seq), "never resent");
      for (int j = 0; j < 2; j++) begin
        int nb;
        nb = (j == 0) ? hooks[SIDE_A].span_prev[i] : hooks[SIDE_A].span_next[i];
        if (nb >= 0 && 2 * i + j < snap.size())
          expect_true(resends_of(nb) == snap[2*i+j], "neighbour of a spanning fragment",
                      $sformatf("seq %0d delivered from its first copy", nb), "resent after the kill");
      end
    end
    env.apb[SIDE_B].read_counter(CNT_CW_FAILED, n);
    expect_true(n == longint'(kills) * env.irs_depth, "B codewords failed",
                $sformatf("%0d (%0d blocks of %0d)", kills * env.irs_depth, kills, env.irs_depth), $sformatf("%0d", n));
    require_cover(env.arq[SIDE_A].cov_span_kill, "fragment spanning into a destroyed block");
  endtask

  // THE REORDER STORE FULL BEHIND A HOLE THAT EXPIRES
  // The first fragment of exactly one receive capacity of class stream is lost on every send. The
  // rest fills the peer's store behind it and uses up the class's credit until the lost fragment
  // expires and its SKIP closes the hole. Variant 1 loses the whole burst with the first SKIP;
  // variant 2 (no store fill) spoils the SKIP's header twice.
  task t_hole_expiry(int variant);
    int cls;
    int x;
    int cap_blocks;
    int drops;
    longint t0;
    longint t_sent;
    longint n;
    lifetime_us = 200;
    frag = 1024;
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 256 * 1024 : 64 * 1024;
    bring_up(0);
    corner_checks();
    egress_ready(100);
    cls = num_classes - 1;
    cap_blocks = env.buf_bytes / 256 / num_classes;

    // Warm-up, drained and flushed so that the next fragment starts a fresh piece of stream
    traffic(SIDE_A, 3, 64, 1500, 0, 0, 1 << cls);
    t0 = bnh_log::cycle;
    while ((sources_busy() || env.sb.pending(SIDE_A) != 0) && bnh_log::cycle - t0 < 500000) cycles(200);
    cycles(8000);
    x = env.arq[SIDE_A].next_seq;
    hooks[SIDE_A].spoil_always[x] = 1;
    env.arq[SIDE_A].doomed[x] = 1;
    if (variant == 2) hooks[SIDE_A].skip_spoil[x] = 2;
    stream_frames(SIDE_A, cls, variant == 2 ? 4 : cap_blocks * 256 / 8192);
    while (!env.arq[SIDE_A].sent.exists(x) && !env.stop_requested) cycles(20);
    t_sent = bnh_log::cycle;
    bnh_log::info($sformatf("seq %0d of class %0d doomed; %0d blocks of stream behind it", x, cls,
                            variant == 2 ? 128 : cap_blocks));

    // Variant 1: from shortly before the expiry, A's DATA bursts are lost whole until one carried the SKIP
    if (variant == 1) begin
      while (bnh_log::cycle < t_sent + lifetime_us * cycles_per_us() - 20000 && !env.stop_requested) cycles(100);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      while (!env.arq[SIDE_A].skip_count.exists(x) && !env.stop_requested &&
             bnh_log::cycle - t_sent < 4 * lifetime_us * cycles_per_us()) begin
        env.ch.drop_next[SIDE_A] = 1;
        while (env.ch.drop_next[SIDE_A] != 0 && !env.stop_requested) cycles(20);
        wait_burst_end(SIDE_A);
        cycles(10);
        drops++;
      end
      env.ch.drop_next[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      bnh_log::info($sformatf("%0d DATA bursts of A lost whole, the last with the first SKIP", drops));
    end
    exp_timeouts = '{drops, 0};

    // The SKIP reaches B, the hole closes and delivery and credit resume
    t0 = bnh_log::cycle;
    while (!(env.arq[SIDE_A].skip_count.exists(x) && env.arq[SIDE_A].skip_count[x] >= (variant == 0 ? 1 : variant == 1 ? 2 : 3))
           && !env.stop_requested && bnh_log::cycle - t0 < 4 * lifetime_us * cycles_per_us())
      cycles(500);
    hooks[SIDE_A].spoil_always.delete();
    t0 = bnh_log::cycle;
    while (pending_strict(SIDE_A) != 0 && !env.stop_requested && bnh_log::cycle - t0 < 1000000) cycles(500);
    expect_true(pending_strict(SIDE_A) == 0, "delivery after the SKIP", "every frame behind the hole delivered",
                $sformatf("%0d pending", pending_strict(SIDE_A)));
    traffic(SIDE_A, 10, 64, 9000, 0, 0, 1 << cls);
    drain();
    check_counters();

    bnh_log::info($sformatf("SKIPs of seq %0d on air: %0d", x,
                            env.arq[SIDE_A].skip_count.exists(x) ? env.arq[SIDE_A].skip_count[x] : 0));
    env.apb[SIDE_A].read_counter(CNT_FRAG_EXPIRED, n);
    expect_true(n == 1, "A sent fragments expired", "1", $sformatf("%0d", n));
    env.apb[SIDE_A].read_counter(CNT_UNSENT_EXPIRED, n);
    expect_true(n == 0, "A unsent fragments expired", "0", $sformatf("%0d", n));
    env.apb[SIDE_A].read_counter(CNT_SKIP_SENT, n);
    expect_true(n == env.arq[SIDE_A].skips, "A SKIPs sent", $sformatf("%0d seen on air", env.arq[SIDE_A].skips),
                $sformatf("%0d", n));
    env.apb[SIDE_B].read_counter(CNT_SKIP_RCVD, n);
    expect_true(n == 1, "B SKIPs received", "1", $sformatf("%0d", n));
    env.apb[SIDE_B].read_counter(CNT_IDX_CRC_FAIL, n);
    if (variant == 2)
      expect_true(n >= hooks[SIDE_A].payload_spoils, "B fragments failed",
                  $sformatf("at least %0d", hooks[SIDE_A].payload_spoils), $sformatf("%0d", n));
    else
      expect_true(n == hooks[SIDE_A].payload_spoils, "B fragments failed",
                  $sformatf("%0d", hooks[SIDE_A].payload_spoils), $sformatf("%0d", n));
    if (variant == 2) begin
      env.apb[SIDE_B].read_counter(CNT_IDX_FHDR_FAIL, n);
      expect_true(n == 2, "B fragment headers failed", "2 (the spoilt SKIPs)", $sformatf("%0d", n));
      expect_true(hooks[SIDE_A].skip_spoils == 2, "SKIP spoils", "2", $sformatf("%0d", hooks[SIDE_A].skip_spoils));
    end else begin
      env.apb[SIDE_B].read_counter(CNT_IDX_DROP0 + cls, n);
      expect_true(n >= 7, "B class drops", "at least the 7 fragments passed over to the next frame start",
                  $sformatf("%0d", n));
      require_cover(env.arq[SIDE_A].cov_store_full, "receive capacity used up behind a hole");
      require_cover(env.arq[SIDE_A].cov_skip_full, "SKIP of a hole with the store full behind it");
      require_cover(env.arq[SIDE_A].cov_credit_resumed, "new fragments of the class after that SKIP");
    end
    if (variant != 0) require_cover(env.arq[SIDE_A].cov_skip_resent, "SKIP sent again after it was lost");
  endtask

  // SCANS AT THE SHORTEST TURNAROUND
  // FEC off, so that single fragments can be lost. A burst loses every tenth fragment; BURST_MAX
  // then drops to the smallest legal value, so the resends of one ACK are still queued when the next
  // ACK's scan runs (carry), or stays large, so that new fragments go out right after each scan.
  task t_scan(bit carry);
    int rounds;
    exp_timeouts = '{0, 0};
    burst_max = 64 * 1024;
    frag = 1024;
    bring_up(0);
    corner_checks();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 2, 2000000);
    for (rounds = 0; rounds < 4 && !env.stop_requested; rounds++) begin
      int next;
      int spoils;
      next = env.arq[SIDE_A].next_seq;
      spoils = hooks[SIDE_A].payload_spoils;
      if (carry) for (int i = 0; i < 60; i += 4) hooks[SIDE_A].spoil_once[(next+i)&'hFFFF] = 1;
      else hooks[SIDE_A].spoil_once[(next+5)&'hFFFF] = 1;
      while (hooks[SIDE_A].payload_spoils == spoils && !env.stop_requested) cycles(10);
      wait_burst_end(SIDE_A);
      if (carry) begin
        // Smallest legal BURST_MAX before the resends are planned
        env.apb[SIDE_A].write(REG_BURST_MAX, 5232);
        set_burst_max_model(5232);
        wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 4, 2000000);
        wait_burst_end(SIDE_A);
        env.apb[SIDE_A].write(REG_BURST_MAX, 64 * 1024);
        set_burst_max_model(64 * 1024);
      end
      wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 3, 2000000);
    end
    stop_traffic();
    drain();
    check_counters();
    bnh_log::info($sformatf("room checks %0d, resends justified %0d, payloads spoilt %0d",
                            env.arq[SIDE_A].room_checked, env.arq[SIDE_A].resends_justified,
                            hooks[SIDE_A].payload_spoils));
    expect_true(env.arq[SIDE_A].resends_justified >= hooks[SIDE_A].payload_spoils, "resends",
                $sformatf("at least %0d justified resends", hooks[SIDE_A].payload_spoils),
                $sformatf("%0d", env.arq[SIDE_A].resends_justified));
    if (carry) require_cover(env.arq[SIDE_A].cov_carried, "resends carried into a newer ACK's scan");
    else require_cover(env.arq[SIDE_A].cov_form[2], "RANGES sections");
  endtask

  // ACK LATENCY AT FULL SCALE
  longint lat_worst_seen;
  longint lat_samples;

  task sample_latency(output longint v);
    bit [31:0] r;
    env.apb[SIDE_B].read(REG_ACK_LAT_LAST, r);
    v = longint'(r[15:0]);
    lat_samples++;
    if (v > lat_worst_seen) lat_worst_seen = v;
    if (v > 384) bnh_log::error("ACK latency", "ACK_LAT_LAST at most 384 cycles", $sformatf("%0d", v));
  endtask

  function void set_fixed_mode_a(int mode);
    env.arq[SIDE_A].fixed_mode = mode;
  endfunction

  // Waits until the next burst of A that carries fragments has ended and been parsed
  task wait_data_burst_end();
    longint n;
    longint t0;
    n = env.bursts_with_frags[SIDE_A];
    t0 = bnh_log::cycle;
    while (env.bursts_with_frags[SIDE_A] == n && !env.stop_requested && bnh_log::cycle - t0 < 2000000) cycles(1);
  endtask

  // Waits until burst idx of a side, counted from link-up of the channel, has ended
  task wait_burst_index_end(int side, int idx);
    longint t0;
    t0 = bnh_log::cycle;
    while ((env.ch.bursts[side] <= idx || (env.ch.bursts[side] == idx + 1 && env.ch.state[side] != 0)) &&
           !env.stop_requested && bnh_log::cycle - t0 < 2000000)
      cycles(1);
    cycles(2);
  endtask

  // 1 MiB bursts in RS(255,223) with exactly 16 symbol errors in every codeword. A whole burst is
  // lost by spoiling both copies of its header, and B's answer is hidden the same way, so that A
  // sends new fragments past the hole and B's next section is RANGES. Then single fragments are lost
  // with FEC off. At 1 KiB one fragment in four of one burst is lost (BITMAP). At 256 B one class
  // holds the whole store, 255 fragments one every 27 seqs are lost on every send, B's answer to the
  // last lossy burst is hidden, and an RS(255,223) burst fills the 8,192-seq window: its section is
  // RANGES with 255 ranges, which A accepts at the shortest turnaround and must answer with every
  // missing seq in its next burst.
  task t_ack_scale(int frag_bytes);
    int mask;
    int blocks;
    int first;
    int lossy;
    int runs;
    int form;
    int span;
    int missing_before;
    int resent_next;
    int answer;
    int next_a;
    bit last;
    bit missing_snap[int];
    longint lat;
    longint lat_fill;
    longint t0;
    bit [31:0] worst_b;
    bit [31:0] worst_a;
    exp_timeouts = '{0, 0};
    if (env.buf_bytes < 2 * 1024 * 1024 || num_classes < 4) begin
      bnh_log::error("ack scale build", "the default build (1 MiB bursts, 8,192-seq window, 4 classes)",
                     $sformatf("%0d bytes, %0d classes", env.buf_bytes, num_classes));
      return;
    end
    burst_max = 1024 * 1024;
    frag = frag_bytes;
    lifetime_us = 65000;
    preamble_ns = 500;
    blocks = env.buf_bytes / 256;
    mask = 'hF;
    lat_fill = -1;
    reset_all();
    configure_both(3);
    if (frag_bytes == 256) begin
      // One class with the whole store at both ends, so that credit never stops A short of the window
      mask = 'h1;
      for (int s = 0; s < 2; s++) begin
        env.apb[s].write(REG_CLASSES, 32'h1);
        for (int c = 0; c < 4; c++) begin
          env.apb[s].write(REG_TX_LIMIT + 12'(4 * c), c == 0 ? 32'(blocks) : 32'h0);
          env.apb[s].write(REG_RX_CAP + 12'(4 * c), c == 0 ? 32'(blocks) : 32'h0);
        end
      end
    end
    link_up_both();
    corner_checks();
    env.trace = 1;
    env.arq[SIDE_A].trace = 1;
    env.ch.cw_errors = 16;
    egress_ready(100);

    // Full bursts: ALL, then one whole burst lost behind a hidden answer, then RANGES
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0, mask);
    wait_data_burst_end();
    cycles(450);
    sample_latency(lat);
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.hdr_corrupt_next[SIDE_A] = 1;
    while (env.ch.hdr_corrupt_next[SIDE_A] != 0 && !env.stop_requested) cycles(10);
    env.ch.hdr_corrupt_next[SIDE_B] = 1;
    hdr_corrupted_heard[SIDE_B]++;
    hdr_corrupted_heard[SIDE_A]++;
    for (int i = 0; i < 3; i++) begin
      wait_burst_end(SIDE_A);
      cycles(450);
      sample_latency(lat);
    end
    env.ch.target_btype[SIDE_A] = -1;
    stop_traffic();
    t_wait_quiet();
    bnh_log::info($sformatf("full bursts done: forms ALL %0d BITMAP %0d RANGES %0d, worst ACK_LAT_LAST %0d",
                            env.arq[SIDE_A].cov_form[0], env.arq[SIDE_A].cov_form[1], env.arq[SIDE_A].cov_form[2],
                            lat_worst_seen));

    // Single fragments lost with FEC off
    env.apb[SIDE_A].write(REG_FEC, 32'h00);
    set_fixed_mode_a(0);
    first = env.arq[SIDE_A].next_seq;
    if (frag_bytes == 256) begin
      // The first hole on a 64-seq boundary, because the receive check refuses seqs just below
      // base + WINDOW otherwise. Frames of at most 2 KiB, so that a held delimiter never keeps A's
      // last free blocks.
      first = (first + 63) & 'hFFC0;
      for (int i = 0; i < 255; i++) hooks[SIDE_A].spoil_always[(first+27*i)&'hFFFF] = 1;
      traffic(SIDE_A, 1000000, 64, 2048, 0, 0, mask);
      t0 = bnh_log::cycle;
      last = 0;
      while (!last && !env.stop_requested && bnh_log::cycle - t0 < 2000000) begin
        wait_data_burst_end();
        lossy++;
        last = seq_diff(env.arq[SIDE_A].next_seq, first) > 27 * 254;
        if (last) begin
          // B's answer to the last lossy burst is hidden, so A's next burst holds only new fragments
          env.ch.hdr_corrupt_next[SIDE_B] = 1;
          hdr_corrupted_heard[SIDE_A]++;
          env.apb[SIDE_A].write(REG_FEC, 32'h3C);
          set_fixed_mode_a(3);
        end
        cycles(450);
        sample_latency(lat);
      end

      // The RS(255,223) burst that fills the window, and B's answer to it
      wait_data_burst_end();
      expect_true(env.ch.hdr_corrupt_next[SIDE_B] == 0, "hidden answer", "B's answer to the last lossy burst hidden",
                  "not consumed");
      env.ch.hdr_corrupt_next[SIDE_B] = 0;
      hooks[SIDE_A].spoil_always.delete();
      expect_true(env.last_parsed[SIDE_A] != null && env.last_parsed[SIDE_A].mode == 3 &&
                  seq_diff(env.arq[SIDE_A].next_seq, first) == 8191, "window-filling burst",
                  "RS(255,223) burst ending at the window, 8,191 seqs from the first hole",
                  $sformatf("%0d seqs", seq_diff(env.arq[SIDE_A].next_seq, first)));
      bnh_log::info($sformatf("window filled at next seq %0d from %0d (%0d seqs) after %0d lossy bursts, %0d payloads spoilt",
                              env.arq[SIDE_A].next_seq, first, seq_diff(env.arq[SIDE_A].next_seq, first), lossy,
                              hooks[SIDE_A].payload_spoils));
    end else begin
      // One fragment in four of a single burst
      for (int i = 0; i < 256; i++) hooks[SIDE_A].spoil_once[(first+4*i)&'hFFFF] = 1;
      traffic(SIDE_A, 1000000, 64, 9000, 0, 0, mask);
      wait_data_burst_end();
      hooks[SIDE_A].spoil_once.delete();
      env.apb[SIDE_A].write(REG_FEC, 32'h3C);
      set_fixed_mode_a(3);
      bnh_log::info($sformatf("lossy burst ended at next seq %0d from %0d, %0d payloads spoilt",
                              env.arq[SIDE_A].next_seq, first, hooks[SIDE_A].payload_spoils));
    end

    // The shaped section in B's answer to the last burst; A resends every missing seq in its next burst
    answer = env.ch.bursts[SIDE_B];
    next_a = env.ch.bursts[SIDE_A];
    wait_burst_index_end(SIDE_B, answer);
    runs = env.arq[SIDE_A].last_ranges;
    form = env.arq[SIDE_A].last_form;
    span = -1;
    if (env.last_parsed[SIDE_B] != null && env.last_parsed[SIDE_B].rec.index == answer)
      span = seq_diff(env.last_parsed[SIDE_B].ack_end, env.last_parsed[SIDE_B].ack_base);
    missing_snap = env.arq[SIDE_A].missing;
    missing_before = missing_snap.size();
    bnh_log::info($sformatf("shaped section in burst %0d of B: form %0d, %0d runs, span %0d, %0d missing seqs",
                            answer, form, runs, span, missing_before));
    sample_latency(lat_fill);
    wait_burst_index_end(SIDE_A, next_a);
    resent_next = 0;
    if (env.last_parsed[SIDE_A] != null && env.last_parsed[SIDE_A].rec.index == next_a)
      foreach (env.last_parsed[SIDE_A].frags[i])
        if (missing_snap.exists(int'(env.last_parsed[SIDE_A].frags[i].h.seq))) resent_next++;
    bnh_log::info($sformatf("next burst of A resent %0d of %0d missing seqs", resent_next, missing_before));
    if (resent_next < missing_before) begin
      int later;
      later = 0;
      wait_burst_index_end(SIDE_A, next_a + 1);
      if (env.last_parsed[SIDE_A] != null && env.last_parsed[SIDE_A].rec.index == next_a + 1)
        foreach (env.last_parsed[SIDE_A].frags[i])
          if (missing_snap.exists(int'(env.last_parsed[SIDE_A].frags[i].h.seq))) later++;
      bnh_log::info($sformatf("the burst after it resent %0d of them", later));
    end
    expect_true(missing_before > 0 && resent_next >= missing_before, "resends after the shaped section",
                $sformatf("all %0d missing seqs in the next burst", missing_before), $sformatf("%0d", resent_next));
    if (frag_bytes == 256)
      expect_true(form == 2 && runs == 255 && span >= 8161, "shaped section",
                  "RANGES with 255 ranges over at least 8,161 seqs",
                  $sformatf("form %0d with %0d runs over %0d seqs", form, runs, span));
    else
      expect_true(form == 1, "shaped section", "BITMAP", $sformatf("form %0d with %0d runs", form, runs));
    stop_traffic();
    t_wait_quiet();
    drain();
    env.apb[SIDE_B].read(REG_ACK_LAT_WORST, worst_b);
    env.apb[SIDE_A].read(REG_ACK_LAT_WORST, worst_a);
    $display("ACK latency at full scale, %0d B fragments: worst %0d cycles (ACK_LAT_WORST of B), %0d of A, worst of %0d samples %0d, after the last shaped burst %0d, limit 384",
             frag_bytes, worst_b[15:0], worst_a[15:0], lat_samples, lat_worst_seen, lat_fill);
    expect_true(worst_b[15:0] <= 384 && worst_b[15:0] >= lat_worst_seen && worst_b[15:0] >= 32, "ACK_LAT_WORST of B",
                $sformatf("%0d to 384 cycles", lat_worst_seen > 32 ? lat_worst_seen : 32), $sformatf("%0d", worst_b[15:0]));
    expect_true(worst_a[15:0] <= 384 && worst_a[15:0] >= 1, "ACK_LAT_WORST of A", "1 to 384 cycles",
                $sformatf("%0d", worst_a[15:0]));
    check_counters();
    require_cover(env.arq[SIDE_A].cov_form[0], "ALL sections");
    require_cover(env.arq[SIDE_A].cov_form[1], "BITMAP sections");
    require_cover(env.arq[SIDE_A].cov_form[2], "RANGES sections");
    if (frag_bytes == 256) require_cover(env.arq[SIDE_A].cov_ranges_max >= 255, "RANGES section with 255 ranges");
  endtask

  // Waits until A has nothing left to deliver, sampling B's ACK latency on the way
  task t_wait_quiet();
    longint t0;
    t0 = bnh_log::cycle;
    while ((sources_busy() || pending_strict(SIDE_A) != 0) && !env.stop_requested && bnh_log::cycle - t0 < 3000000) begin
      longint lat;
      wait_burst_end(SIDE_A);
      cycles(450);
      sample_latency(lat);
    end
  endtask

  // Tests of this group, dispatched by name
  task run_corner(output bit found);
    found = 1;
    case (name)
      "ack_burst_lost": t_ack_burst_lost();
      "seq_wrap": t_seq_wrap();
      "mode_hdr": t_mode_hdr();
      "span_kill": t_span_kill();
      "full_hole": t_hole_expiry(0);
      "full_hole_skip_lost": t_hole_expiry(1);
      "skip_lost": t_hole_expiry(2);
      "newer_scan": t_scan(1);
      "scan_after_ack": t_scan(0);
      "ack_scale_1k": t_ack_scale(1024);
      "ack_scale_256": t_ack_scale(256);
      default: found = 0;
    endcase
  endtask
