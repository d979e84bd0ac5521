  // ACK SECTIONS UNDER RECEIVE LOAD, CUT-OFF REGIONS AND ADAPTATION

  localparam int RXQ_CNT_CW_CORRECTED = 4;
  localparam int RXQ_CNT_CW_FAILED = 5;
  localparam int RXQ_CNT_SYM_CORRECTED = 6;
  localparam int RXQ_CNT_ACK_FAIL = 13;
  localparam int RXQ_CNT_BURST_RX = 16;
  localparam int RXQ_CNT_NOSPACE = 21;
  localparam int RXQ_CNT_TRUNC = 29;

  // Response timeouts doubled, because a replay holds the answer back by up to a burst
  task rxq_slow_timeouts();
    for (int s = 0; s < 2; s++) begin
      env.apb[s].t_init *= 2;
      env.apb[s].t_resp *= 2;
      env.apb[s].write(REG_TIMEOUT_INIT, 32'(env.apb[s].t_init));
      env.apb[s].write(REG_TIMEOUT_RESP, 32'(env.apb[s].t_resp));
      env.ch.timeout_cycles[s] = s == SIDE_A ? env.apb[s].t_init : env.apb[s].t_resp;
    end
  endtask

  // A new fixed mode once the link is idle, so that no burst on air is planned in the old one
  int rxq_gap_lo = 16;
  int rxq_gap_hi = 40;

  task rxq_traffic();
    for (int s = 0; s < 2; s++) begin
      set_gaps(s, rxq_gap_lo, rxq_gap_hi);
      traffic(s, 1000000, 40, 700, 0, 0);
    end
  endtask

  task rxq_switch_mode(int mode, string what);
    // The long lifetime while the link drains, so that the last frames are not lost to expiry
    if (life_cycles.size() != 0 && life_cycles[$] != longint'(lifetime_us) * 384) set_lifetime_both(lifetime_us);
    stop_all();
    // A short frame per class after the last, so that frames lost before it are passed over
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, what);
    fixed_mode_both(mode);
    for (int i = 0; i < 2; i++) wait_burst_start(SIDE_A);
    rxq_traffic();
  endtask

  task rxq_counter(int side, int i, output longint v);
    env.apb[side].read_counter(i, v);
  endtask

  function void rxq_summary();
    for (int s = 0; s < 2; s++) bnh_log::info(env.ackp.summary(s));
  endfunction

  // Every section compared byte for byte at least this often, with holes in it
  function void rxq_expect_sections(int dir, int min_exact, string what);
    bnh_ack_dir x;
    x = env.ackp.d[dir];
    expect_true(x.sections_exact >= min_exact, {what, " sections"},
                $sformatf("at least %0d sections of %s compared byte for byte", min_exact, x.name),
                $sformatf("%0d", x.sections_exact));
  endfunction

  // Verdicts and SKIPs reach the receiver while its ACK sections are built, and every
  // section sent is compared with the receiver's state at the start of the burst that carries it
  task t_ack_read_collide();
    int bursts;
    int gap_bins[2][3];
    longint nospace;
    bnh_ack_dir x;
    burst_max = 16 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    // With +RXQ_COPY_ACK the copies keep their ACK section, so each is accepted twice
    if ($test$plusargs("RXQ_COPY_ACK")) env.ch.replay_spoil_ack = 0;
    bring_up(fec_given ? fec : 2);
    rxq_slow_timeouts();
    flush_idle_both(16);
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();

    // Short flushed fragments both ways, and longer frames cut at 256 B, at about the rate the link
    // carries with the copies, so that most fragments are sent before their lifetime ends
    rxq_gap_lo = 50 * num_classes;
    rxq_gap_hi = 110 * num_classes;
    rxq_traffic();
    wait_data_bursts(SIDE_A, 2, 1000000);
    wait_data_bursts(SIDE_B, 2, 1000000);

    // A lifetime of about two exchanges, so lost fragments that wait for a resend expire as SKIPs
    for (int s = 0; s < 2; s++) env.arq[s].stream_check = 0;
    set_lifetime_both(24);
    bursts = env.irs_depth == 8 ? 48 : 36;
    for (int b = 0; b < bursts && !env.stop_requested; b++) begin
      // Second half with FEC off and single fragments spoilt, which leaves holes inside [base, end)
      if (b == bursts / 2) begin
        for (int s = 0; s < 2; s++) begin
          env.ch.kill_block_next[s] = -1;
          env.ch.replay_gap[s] = -1;
        end
        rxq_switch_mode(0, "ack_read_collide under FEC");
        set_lifetime_both(24);
        for (int s = 0; s < 2; s++) env.ch.spoil_pct[s] = 6;
      end

      // Each side's next burst: a destroyed block (1 or 2) now and then under FEC, and a copy
      // after it 1 to 360 idle cycles later, inside the turnaround of the peer. Half the copies
      // start 30 to 130 cycles after the burst, while the peer builds its section.
      for (int s = 0; s < 2; s++) begin
        int gap;
        env.ch.kill_block_next[s] = (b < bursts / 2 && $urandom_range(99) < 45) ? $urandom_range(2, 1) : -1;
        gap = $urandom_range(1) ? $urandom_range(130, 30) : $urandom_range(360, 1);
        env.ch.replay_gap[s] = ($urandom_range(99) < 65) ? gap : -1;
        if (env.ch.replay_gap[s] > 0) gap_bins[s][gap <= 128 ? 0 : (gap <= 256 ? 1 : 2)]++;
      end
      wait_burst_start(SIDE_A);
      wait_burst_start(SIDE_B);
    end
    for (int s = 0; s < 2; s++) begin
      env.ch.kill_block_next[s] = -1;
      env.ch.replay_gap[s] = -1;
      env.ch.spoil_pct[s] = 0;
    end
    set_lifetime_both(lifetime_us);
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "ack_read_collide");
    drain();

    // At rest every slot is delivered, so the freed counts are exact
    env.ackp.freed_final = 1;
    for (int i = 0; i < 3; i++) begin
      wait_burst_start(SIDE_A);
      wait_burst_start(SIDE_B);
    end
    cycles(20000);
    env.ackp.freed_final = 0;
    check_counters();
    rxq_summary();
    for (int s = 0; s < 2; s++) begin
      string dir;
      dir = s ? "B->A" : "A->B";
      x = env.ackp.d[s];
      bnh_log::info($sformatf("%s replays armed by gap 1-128 %0d, 129-256 %0d, 257-360 %0d, sent %0d", dir,
                              gap_bins[s][0], gap_bins[s][1], gap_bins[s][2], env.ch.replays_sent[s]));
      rxq_expect_sections(s, 20, dir);
      expect_true(x.form_exact[1] + x.form_exact[2] > 0, {dir, " holes"}, "a BITMAP or RANGES section compared",
                  "only ALL");
      expect_true(x.holes_compared > 0, {dir, " holes"}, "missing seqs inside compared sections", "none");
      expect_true(x.replays_applied >= 8, {dir, " replays"}, "at least 8 copies heard during a turnaround",
                  $sformatf("%0d", x.replays_applied));
      expect_true(x.skips_applied > 0, {dir, " SKIPs"}, "SKIPs received", "none");
      expect_true(x.freed_exact > 0, {dir, " freed"}, "freed counts compared at rest", "none");
      rxq_counter(1 - s, RXQ_CNT_NOSPACE, nospace);
      expect_true(nospace == 0, {dir, " room"}, "no fragment dropped without room", $sformatf("%0d", nospace));
    end
  endtask

  // Under each FEC mode a short region cut off by the next burst's header, still in the
  // decoder when that header arrives
  task t_cut_short_fec();
    int modes[4] = '{1, 2, 3, 0};
    int done[4];
    int bpb;
    longint checked;
    longint resend_checked;
    burst_max = 6 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    bring_up(1);
    flush_idle_both(16);
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();
    bpb = 4 * env.irs_depth;
    rxq_gap_lo = 16;
    rxq_gap_hi = 40;
    rxq_traffic();
    wait_data_bursts(SIDE_A, 2, 1000000);

    foreach (modes[m]) begin
      int mode;
      mode = modes[m];
      if (m > 0) rxq_switch_mode(mode, $sformatf("cut_short_fec before mode %0d", mode));
      for (int i = 0; i < 2; i++) wait_burst_start(SIDE_A);

      for (int attempt = 0; done[m] < 2 && attempt < 8 && !env.stop_requested; attempt++) begin
        bnh_burst_rec rb;
        bnh_burst_rec rec;
        bnh_parsed pa;
        bnh_parsed pb;
        bnh_parsed pn;
        longint parsed_a;
        longint parsed_b;
        longint ack_fail0;
        longint ack_fail1;
        longint trunc0;
        longint trunc1;
        int n;
        int gap;
        int unit;
        int b_next;
        int missing[$];
        bit in_pb[int];
        string tag;

        // B's next burst loses block 1 onwards, so the section of A's cut burst shows new holes
        env.ch.kill_block_next[SIDE_B] = 1;
        wait_burst_start(SIDE_B);
        rb = env.ch.cur[SIDE_B];
        env.ch.kill_block_next[SIDE_B] = -1;

        // A's answer: header, block 0 and 1 to 4 beats of block 1 reach B, then a header beat alone
        n = 1 + bpb + $urandom_range(4, 1);
        gap = $urandom_range(8);
        env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
        env.ch.trunc_beats[SIDE_A] = n;
        env.ch.trunc_with_last[SIDE_A] = 0;
        env.ch.cut_gap[SIDE_A] = gap;
        env.ch.cut_ack_delta[SIDE_A] = 4 * $urandom_range(3, 1);
        rxq_counter(SIDE_B, RXQ_CNT_ACK_FAIL, ack_fail0);
        rxq_counter(SIDE_B, RXQ_CNT_TRUNC, trunc0);
        wait_burst_start(SIDE_A);
        rec = env.ch.cur[SIDE_A];
        parsed_a = env.bursts_parsed[SIDE_A];
        while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
        env.ch.trunc_beats[SIDE_A] = 0;
        env.ch.cut_gap[SIDE_A] = -1;
        env.ch.target_btype[SIDE_A] = -1;
        wait_parsed(SIDE_A, parsed_a, 100000, pa);
        b_next = env.arq[1].next_seq;
        parsed_b = env.bursts_parsed[SIDE_B];
        wait_parsed(SIDE_B, parsed_b, 400000, pb);
        rxq_counter(SIDE_B, RXQ_CNT_ACK_FAIL, ack_fail1);
        rxq_counter(SIDE_B, RXQ_CNT_TRUNC, trunc1);
        tag = $sformatf("mode %0d cut %0d", mode, done[m]);
        if (!rec.cut_by_hdr || rec.beats.size() <= n || pa == null || pa.rec != rec || !pa.ack_ok ||
            pa.mode != mode || rb.killed_block != 1) begin
          bnh_log::info($sformatf("%s: burst %0d of %0d beats in mode %0d not cut as planned (B block kill %0d), tried again",
                                  tag, rec.index, rec.beats.size(), pa == null ? -1 : pa.mode, rb.killed_block));
          continue;
        end
        if (pb == null || !pb.ack_ok) begin
          bnh_log::error({tag, " answer"}, "B's answer parsed", "missing");
          continue;
        end

        // Fragments complete before the cut: in block 0 (in 4 * IRS_DEPTH beats with FEC off)
        unit = mode == 0 ? 64 * bpb : pa.block_bytes;
        foreach (pa.frags[i]) begin
          int crc_end;
          crc_end = pa.frags[i].off + 36 + ((int'(pa.frags[i].h.len_m1) + 4) & ~3);
          if (pa.frags[i].h.ftype == FRAG_SKIP) crc_end = pa.frags[i].off + 32;
          if (crc_end > unit) break;
          checked++;
          if (!pb.is_resolved(int'(pa.frags[i].h.seq)))
            bnh_log::error({tag, " delivered"},
                           $sformatf("seq %0d, complete before the cut, resolved in B's answer", pa.frags[i].h.seq),
                           $sformatf("missing (base %0d end %0d)", pb.ack_base, pb.ack_end));
        end

        // The cut burst's section is accepted: B resends what it shows missing among B's own seqs
        for (int x = pa.ack_base; seq_before(x & 'hFFFF, b_next); x++)
          if (!pa.is_resolved(x & 'hFFFF) && env.arq[1].sent.exists(x & 'hFFFF)) missing.push_back(x & 'hFFFF);
        foreach (pb.frags[i]) in_pb[int'(pb.frags[i].h.seq)] = 1;
        foreach (missing[i]) begin
          resend_checked++;
          if (!in_pb.exists(missing[i]) && pb.used + 32 + 292 <= burst_max) begin
            bnh_log::error({tag, " section accepted"},
                           $sformatf("seq %0d, missing in the cut burst's section, resent in B's answer", missing[i]),
                           $sformatf("not in it (%0d slots, %0d of %0d bytes)", pb.frags.size(), pb.used + 32, burst_max));
            break;
          end
        end
        expect_true(missing.size() > 0, {tag, " holes"}, "B seqs shown missing by the cut burst's section", "none");
        // The cutting header beat carries bb_rx_last: a burst with no region, cut off itself, whose
        // section is never counted
        expect_true(ack_fail1 == ack_fail0, {tag, " B ACK sections failed"}, $sformatf("%0d", ack_fail0),
                    $sformatf("%0d", ack_fail1));
        expect_true(trunc1 == trunc0 + 2, {tag, " B bursts cut off"},
                    $sformatf("%0d (the cut burst and the cutting header)", trunc0 + 2), $sformatf("%0d", trunc1));

        // A does not resend what was complete before the cut
        parsed_a = env.bursts_parsed[SIDE_A];
        wait_parsed(SIDE_A, parsed_a, 400000, pn);
        foreach (pn.frags[i])
          foreach (pa.frags[j])
            if (pn.frags[i].h.seq == pa.frags[j].h.seq && pa.frags[j].off + 36 + int'(pa.frags[j].h.len_m1) < unit)
              bnh_log::error({tag, " not resent"}, $sformatf("seq %0d, complete before the cut, left alone",
                                                          pa.frags[j].h.seq), "resent by A");
        bnh_log::info($sformatf("%s: burst %0d (%0d beats, block %0d bytes) cut after %0d beats, header %0d idle cycles later with ack_len %0d for %0d, %0d slots, %0d B seqs to resend",
                                tag, rec.index, rec.beats.size(), unit, n, gap, rec.cut_ack_len, pa.hdr.ack_len,
                                pa.frags.size(), missing.size()));
        done[m]++;
      end
    end
    // A header beat alone with bb_rx_last has no region and counts as a burst cut off
    begin
      longint trunc0;
      longint trunc1;
      bnh_burst_rec rec;
      rxq_counter(SIDE_B, RXQ_CNT_TRUNC, trunc0);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = 1;
      env.ch.trunc_with_last[SIDE_A] = 1;
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      wait_burst_start(SIDE_B);
      rxq_counter(SIDE_B, RXQ_CNT_TRUNC, trunc1);
      bnh_log::info($sformatf("header beat alone: burst %0d, B bursts cut off %0d before and %0d after", rec.index,
                              trunc0, trunc1));
      if (rec.rx_beats == 1)
        expect_true(trunc1 == trunc0 + 1, "header alone B bursts cut off", $sformatf("%0d", trunc0 + 1),
                    $sformatf("%0d", trunc1));
    end

    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "cut_short_fec");
    drain();
    check_counters();
    rxq_summary();
    foreach (modes[m])
      expect_true(done[m] == 2, $sformatf("mode %0d cuts", modes[m]), "2 cut cases", $sformatf("%0d", done[m]));
    expect_true(checked > 0, "cuts", "fragments complete before a cut checked", "none");
    expect_true(resend_checked > 0, "cuts", "B seqs missing in a cut burst's section checked", "none");
    bnh_log::info($sformatf("%0d fragments complete before a cut checked, %0d missing B seqs checked resent",
                            checked, resend_checked));
  endtask

  // A burst cut off by the next burst's header is evaluated by adaptation in its own mode,
  // and the next burst in its own
  task rxq_la_rows(int side, real enter3, int hold3);
    env.apb[side].write(REG_LA_SHIFT, 0);
    env.apb[side].write(REG_LA_FAIL_LIMIT, 32'hC000);
    env.apb[side].bnh_la_table(0, 0.0, 0.0, 255);
    env.apb[side].bnh_la_table(1, 0.25, 0.05, 255);
    env.apb[side].bnh_la_table(2, 1.0, 0.5, 255);
    env.apb[side].bnh_la_table(3, enter3, 1.0, hold3);
  endtask

  // A data burst of A in the given mode with at least two blocks
  task rxq_find_burst(int mode, output bnh_parsed p);
    p = null;
    for (int i = 0; i < 40 && !env.stop_requested; i++) begin
      bnh_parsed q;
      wait_parsed(SIDE_A, env.bursts_parsed[SIDE_A], 400000, q);
      if (q != null && q.mode == mode && q.has_frags() && q.region.size() >= 2 * q.block_bytes) begin
        p = q;
        return;
      end
    end
    bnh_log::error("la_cut_burst", $sformatf("a burst of A in mode %0d with two blocks", mode), "none");
  endtask

  // One case: x replayed and cut off inside block 1 by A's next burst, which carries cw_errors
  // symbol errors in every codeword. Returns B's answer and the counter changes at B.
  task rxq_la_case(string tag, bnh_parsed x, int cw_errors, int exp_req, output bnh_parsed pb);
    bnh_burst_rec rec;
    bnh_parsed py;
    longint c0[7];
    longint c1[7];
    int ids[7] = '{RXQ_CNT_CW_CORRECTED, RXQ_CNT_CW_FAILED, RXQ_CNT_SYM_CORRECTED, RXQ_CNT_ACK_FAIL,
                   RXQ_CNT_BURST_RX, RXQ_CNT_TRUNC, 8};
    longint parsed_a;
    longint parsed_b;
    longint cws;
    bit [31:0] status;
    int bpb;
    int beats;
    bpb = 4 * env.irs_depth;
    beats = 1 + bpb + $urandom_range(bpb - 1, 1);

    // B's counters are read during its answer, once it has taken in A's last burst, and before A's
    // next burst, which is the one armed here
    wait_burst_start(SIDE_B);
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.prefix_rec[SIDE_A] = x.rec;
    env.ch.prefix_beats[SIDE_A] = beats;
    env.ch.prefix_gap[SIDE_A] = $urandom_range(40, 1);
    for (int i = 0; i < 7; i++) rxq_counter(SIDE_B, ids[i], c0[i]);
    expect_true(env.ch.prefix_rec[SIDE_A] != null, {tag, " counters"}, "read before A's next burst", "too late");
    while (env.ch.prefix_rec[SIDE_A] != null && !env.stop_requested) cycles(1);
    rec = env.ch.cur[SIDE_A];
    env.ch.cw_errors = cw_errors;
    parsed_a = env.bursts_parsed[SIDE_A];
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    env.ch.cw_errors = 0;
    env.ch.target_btype[SIDE_A] = -1;
    wait_parsed(SIDE_A, parsed_a, 100000, py);
    parsed_b = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    for (int i = 0; i < 7; i++) rxq_counter(SIDE_B, ids[i], c1[i]);
    env.apb[SIDE_B].read(REG_STATUS, status);
    if (py == null || py.rec != rec || pb == null) begin
      bnh_log::error({tag, " bursts"}, "the cutting burst and B's answer parsed", "missing");
      return;
    end
    cws = longint'(py.region.size() / py.block_bytes) * env.irs_depth;
    bnh_log::info($sformatf("%s: burst %0d (mode %0d) replayed for %0d beats and cut off by burst %0d (mode %0d, %0d codewords, %0d errors each); B asks for %0d, STATUS %08h, counters corrected %0d failed %0d symbols %0d ACK failed %0d heard %0d cut %0d fragment headers failed %0d",
                            tag, x.rec.index, x.mode, beats, rec.index, py.mode, cws, cw_errors, pb.hdr.req_mode,
                            status, c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4],
                            c1[5] - c0[5], c1[6] - c0[6]));
    expect_true(int'(pb.hdr.req_mode) == exp_req, {tag, " request"}, $sformatf("B requests mode %0d", exp_req),
                $sformatf("%0d", pb.hdr.req_mode));
    expect_true(int'(status[21:20]) == exp_req, {tag, " STATUS"}, $sformatf("B's mode requested %0d", exp_req),
                $sformatf("%0d", status[21:20]));
    expect_true(int'(status[19:18]) == py.mode, {tag, " STATUS"}, $sformatf("B's last header mode %0d", py.mode),
                $sformatf("%0d", status[19:18]));
    audit_eq({tag, " B bursts heard"}, 2, c1[4] - c0[4]);
    audit_eq({tag, " B bursts cut off"}, 1, c1[5] - c0[5]);
    audit_eq({tag, " B codewords failed (the unfinished block)"}, env.irs_depth, c1[1] - c0[1]);
    audit_eq({tag, " B codewords corrected"}, cw_errors > 0 ? cws : 0, c1[0] - c0[0]);
    audit_eq({tag, " B symbols corrected"}, cws * cw_errors, c1[2] - c0[2]);
  endtask

  task t_la_cut_burst();
    bnh_parsed x1;
    bnh_parsed x2;
    bnh_parsed pb;
    bnh_parsed pn;
    bnh_burst_rec rec;
    bit [31:0] status;
    longint parsed_b;
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    reset_all();
    configure_both(FEC_ADAPTIVE);
    // Adaptive, RS(255,249) after link-up; rows below RS(255,223) never move down within the test
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h19);
      rxq_la_rows(s, 5.0, 2);
    end
    link_up_both();
    env.ch.quiet_bursts[SIDE_B] = 1000000;
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);

    // A clean burst of RS(255,249), kept for a replay
    rxq_find_burst(1, x1);
    if (x1 == null) return;

    // Two symbol errors per codeword in one burst: metric 2.0, above RS(255,239)'s 1.0 only
    wait_burst_start(SIDE_A);
    rec = env.ch.cur[SIDE_A];
    env.ch.cw_errors = 2;
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    env.ch.cw_errors = 0;
    parsed_b = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    expect_true(pb != null && int'(pb.hdr.req_mode) == 2, "step to RS(255,239)", "B requests mode 2",
                $sformatf("%0d", pb == null ? -1 : int'(pb.hdr.req_mode)));
    rxq_find_burst(2, x2);
    if (x2 == null) return;

    // Case 1: RS(255,223) entered above 5.0. The cut burst in RS(255,239) reads (0 + 9) / 2 = 4.5
    // errors per codeword and asks for no move; the cutting burst carries 6 errors per codeword
    // and must move B to RS(255,223).
    rxq_la_case("next in own mode", x2, 6, 3, pb);

    // A follows the request
    parsed_b = env.bursts_parsed[SIDE_A];
    wait_parsed(SIDE_A, parsed_b, 400000, pn);
    env.apb[SIDE_A].read(REG_STATUS, status);
    expect_true(pn != null && (!pn.has_frags() || pn.mode == 3), "A after the request", "data burst in mode 3",
                $sformatf("mode %0d", pn == null ? -1 : pn.mode));
    expect_true(int'(status[17:16]) == 3, "A STATUS", "TX mode of the next data burst 3",
                $sformatf("%0d", status[17:16]));

    // Back to RS(255,239) after two clean bursts, with RS(255,223) entered above 3.0 from now on
    rxq_la_rows(SIDE_B, 3.0, 2);
    for (int i = 0; i < 12 && !env.stop_requested; i++) begin
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      if (pb != null && int'(pb.hdr.req_mode) == 2) break;
    end
    expect_true(pb != null && int'(pb.hdr.req_mode) == 2, "move down", "B back at RS(255,239)",
                $sformatf("%0d", pb == null ? -1 : int'(pb.hdr.req_mode)));
    rxq_la_rows(SIDE_B, 3.0, 255);

    // Case 2: the cut burst in RS(255,249) reads (0 + 4) / 2 = 2.0 in its own mode, so B stays at
    // RS(255,239). Read in the cutting burst's RS(255,239) it would read 4.5, above 3.0.
    rxq_la_case("cut in own mode", x1, 0, 2, pb);
    stop_traffic();
    drain();
    check_counters();
    rxq_summary();
  endtask

  // A burst cut off right after its ACK section, then the burst that cut it off, as seen by B's
  // adaptation
  longint lcf_last_end = -1;  // cycle of the last bb_rx_last at B
  int lcf_limit;  // B's LA_FAIL_LIMIT
  string lcf_readings[4] = '{"no failure for the cut itself", "the section failure in Q",
                             "the section failure in both bursts", "the section failure in neither"};
  bit lcf_apart[4];  // a reading gave other rows than the specification in some case

  task lcf_watch();
    forever begin
      @(posedge env.bb[SIDE_B].clk);
      if (env.bb[SIDE_B].rx_valid && env.bb[SIDE_B].rx_last) lcf_last_end = bnh_log::cycle;
    end
  endtask

  // Figures of a burst received with FEC off, from the errors the channel put in
  function bnh_la_figures lcf_figures(bnh_parsed p);
    bnh_la_figures f;
    f = new();
    f.mode = p.mode;
    f.fragments = p.frags.size();
    foreach (p.frags[i]) begin
      bit hit;
      hit = 0;
      foreach (p.rec.err_pos[n])
        if (p.rec.err_pos[n] - 64 >= p.frags[i].off && p.rec.err_pos[n] - 64 < p.frags[i].slot_end) hit = 1;
      if (hit) f.failed_fragments++;
    end
    foreach (p.rec.err_pos[n]) begin
      if (p.rec.err_pos[n] < 64) f.hdr_bits = -1;
      else if (p.rec.err_pos[n] - 64 < int'(p.hdr.ack_len)) f.ack_failed = 1;
    end
    return f;
  endfunction

  // Rows after the cut burst and after the next one, starting from row0
  function void lcf_rows(int row0, bnh_la_figures cut, bnh_la_figures next, output int after_cut,
                         output int after_next, output string fractions);
    bnh_la_ref la;
    string first;
    la = new();
    la.fail_limit = lcf_limit;
    la.hold_bursts = '{255, 255, 255, 255};
    la.reset(row0);
    after_cut = la.evaluate(cut);
    first = la.fraction_text();
    after_next = la.evaluate(next);
    fractions = $sformatf("%s and %s", first, la.fraction_text());
  endfunction

  // Back to FEC off: rows above it leave after one burst below, then hold again
  task lcf_back_to_off(string tag);
    bit [31:0] status;
    env.apb[SIDE_B].read(REG_STATUS, status);
    if (status[21:20] == 0) return;
    for (int m = 1; m < 4; m++) env.apb[SIDE_B].write(REG_LA_ROW_B + 12'(8 * m), 32'h0001);
    for (int i = 0; i < 20 && status[21:20] != 0 && !env.stop_requested; i++) begin
      wait_burst_start(SIDE_B);
      env.apb[SIDE_B].read(REG_STATUS, status);
    end
    for (int m = 1; m < 4; m++) env.apb[SIDE_B].write(REG_LA_ROW_B + 12'(8 * m), 32'h00FF);
    expect_true(status[21:20] == 0, {tag, " back to FEC off"}, "B requests mode 0",
                $sformatf("%0d", status[21:20]));
    for (int i = 0; i < 2; i++) wait_burst_start(SIDE_A);
  endtask

  // One try: A's DATA burst P reaches B as its header alone, then P's header, its section of
  // section_bytes and extra further beats reach B again, the section's CRC spoilt or not, just
  // ahead of A's next DATA burst Q, whose header follows the last replayed beat at once. Returns 0
  // when the shape was not reached.
  task lcf_case(bit spoil, string tag, output bit reached, input int section_bytes = 64, input int extra = 0);
    bnh_burst_rec rp;
    bnh_burst_rec rq;
    bnh_burst_rec w;
    bnh_parsed pp;
    bnh_parsed pq;
    bnh_parsed pb;
    bnh_la_figures fig_cut;
    bnh_la_figures fig_next;
    cas_hdr_t qh;
    bit found;
    bit [31:0] status;
    bit [31:0] mid_status;
    longint mid_issue;
    int mid_reads;
    int sec_beats;
    int last_byte;
    int heard;  // region bytes of P that B hears
    int row0;
    int exp_cut;
    int exp_next;
    string fractions;
    string alt_text;
    longint parsed_a;
    longint parsed_b;
    longint t0;
    longint c0[6];
    longint c1[6];
    int ids[6] = '{RXQ_CNT_BURST_RX, RXQ_CNT_TRUNC, RXQ_CNT_ACK_FAIL, RX_CNT_CRC_FAIL, RXQ_CNT_CW_FAILED,
                   CNT_IDX_FHDR_FAIL};
    reached = 0;
    lcf_back_to_off(tag);

    // P, cut to its header
    wait_burst_start(SIDE_A);
    wait_burst_start(SIDE_B);
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.trunc_beats[SIDE_A] = 1;
    env.ch.trunc_with_last[SIDE_A] = 1;
    wait_burst_start(SIDE_A);
    rp = env.ch.cur[SIDE_A];
    while (env.ch.last_done[SIDE_A] != rp && !env.stop_requested) cycles(1);
    pp = cas_whole(rp);
    sec_beats = (section_bytes + 63) / 64;
    if (rp.rx_beats != 1 || !pp.ok || !pp.ack_ok || pp.mode != 0 || !pp.has_frags() ||
        int'(pp.hdr.ack_len) != section_bytes || rp.beats.size() <= 1 + sec_beats + extra) begin
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      bnh_log::info($sformatf("%s: A's burst %0d not a FEC off DATA burst with a %0d-byte section cut to its header (section %0d bytes)",
                              tag, rp.index, section_bytes, pp.hdr.ack_len));
      return;
    end

    // P's header, section and extra beats as B hears them again
    w = new();
    w.side = SIDE_A;
    w.index = rp.index;
    w.t_start = rp.t_start;
    w.killed_block = -1;
    w.mode = rp.mode;
    for (int i = 0; i <= sec_beats + extra; i++) w.beats.push_back(rp.beats[i]);
    last_byte = int'(pp.hdr.ack_len) - 1;
    if (spoil) w.beats[1+last_byte/64][8*(last_byte%64)+:8] ^= 8'hFF;
    env.ch.prefix_rec[SIDE_A] = w;
    env.ch.prefix_beats[SIDE_A] = 1 + sec_beats + extra;
    env.ch.prefix_gap[SIDE_A] = 0;

    // B's row and counters during its answer to P, before Q
    wait_burst_start(SIDE_B);
    env.apb[SIDE_B].read(REG_STATUS, status);
    row0 = int'(status[21:20]);
    for (int i = 0; i < 6; i++) rxq_counter(SIDE_B, ids[i], c0[i]);
    expect_true(env.ch.prefix_rec[SIDE_A] != null, {tag, " counters"}, "read before Q", "too late");

    // Q
    while (env.ch.prefix_rec[SIDE_A] != null && !env.stop_requested) cycles(1);
    rq = env.ch.cur[SIDE_A];
    env.ch.target_btype[SIDE_A] = -1;
    parsed_a = env.bursts_parsed[SIDE_A];
    parsed_b = env.bursts_parsed[SIDE_B];

    // Q's header at B, after the replayed section
    found = 0;
    t0 = bnh_log::cycle;
    while (!found && bnh_log::cycle - t0 < 20000 && !env.stop_requested) begin
      cycles(1);
      foreach (cas_hdrs[i])
        if (cas_hdrs[i].cycle >= rq.t_start && cas_hdrs[i].prev_data == w.beats[sec_beats+extra]) begin
          qh = cas_hdrs[i];
          found = 1;
        end
    end
    if (!found) begin
      bnh_log::error({tag, " Q's header"}, "at B after the replayed beats", "not seen");
      return;
    end

    // STATUS while Q arrives: the last read that returned before Q's end
    mid_reads = 0;
    mid_issue = -1;
    while (!env.stop_requested && bnh_log::cycle - qh.cycle < 100000) begin
      longint issue;
      issue = bnh_log::cycle;
      env.apb[SIDE_B].read(REG_STATUS, status);
      if (lcf_last_end > qh.cycle) break;
      mid_status = status;
      mid_issue = issue;
      mid_reads++;
    end

    wait_parsed(SIDE_A, parsed_a, 100000, pq);
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    env.apb[SIDE_B].read(REG_STATUS, status);
    for (int i = 0; i < 6; i++) rxq_counter(SIDE_B, ids[i], c1[i]);
    if (pq == null || pq.rec != rq || pb == null || pb.rec.t_start < rq.t_start) begin
      bnh_log::error({tag, " bursts"}, "Q and B's answer parsed", "missing");
      return;
    end

    // Figures of both bursts: the cut burst has no whole fragment and, with FEC off, no codeword.
    // Its failure is a fragment when the cut falls after a whole DATA fragment header.
    fig_cut = new();
    fig_cut.mode = pp.mode;
    fig_cut.ack_failed = spoil;
    fig_cut.cut = 1;
    heard = 64 * (sec_beats + extra);
    foreach (pp.frags[i])
      if (pp.frags[i].h.ftype == FRAG_DATA && pp.frags[i].off + 32 <= heard && heard < pp.frags[i].slot_end)
        fig_cut.cut_in_fragment = 1;
    fig_next = lcf_figures(pq);
    if (qh.prev_cycle != qh.cycle - 1 || fig_next.failed_fragments != 0 || fig_next.ack_failed ||
        fig_next.hdr_bits != 0 || pq.mode != 0) begin
      bnh_log::info($sformatf("%s: not reached (Q's header %0d cycles after the section, Q in mode %0d with %0d of %0d fragments failed, its section %s)",
                              tag, qh.cycle - qh.prev_cycle, pq.mode, fig_next.failed_fragments,
                              fig_next.fragments, fig_next.ack_failed ? "failed" : "good"));
      return;
    end
    reached = 1;

    // The rows the specification gives, then those of the wrong readings that apply to this case
    lcf_rows(row0, fig_cut, fig_next, exp_cut, exp_next, fractions);
    alt_text = "";
    for (int k = spoil ? 1 : 0; k < (spoil ? 4 : 1); k++) begin
      string alt_fractions;
      bnh_la_figures alt_cut;
      bnh_la_figures alt_next;
      int alt_rows[2];
      alt_cut = fig_cut.copy();
      alt_next = fig_next.copy();
      if (k == 0) alt_cut.cut = 0;
      else begin
        alt_cut.ack_failed = (k == 2);
        alt_next.ack_failed = (k != 3);
      end
      lcf_rows(row0, alt_cut, alt_next, alt_rows[0], alt_rows[1], alt_fractions);
      alt_text = {alt_text, $sformatf("; %s: fractions %s, rows %0d then %0d", lcf_readings[k], alt_fractions,
                                      alt_rows[0], alt_rows[1])};
      if (alt_rows[0] != exp_cut || alt_rows[1] != exp_next) lcf_apart[k] = 1;
    end
    bnh_log::info($sformatf("%s: P burst %0d, header, %0d-byte section and %0d beats after it replayed, its CRC %s, the cut counted as a failed %s; Q burst %0d header %0d cycles after the last replayed beat, %0d fragments, none failed; failed fractions %s, limit %0d/65536; rows from %0d: %0d after P, %0d after Q%s",
                            tag, rp.index, pp.hdr.ack_len, extra, spoil ? "spoilt" : "good",
                            fig_cut.cut_in_fragment ? "fragment" : "fragment header", rq.index,
                            qh.cycle - qh.prev_cycle, fig_next.fragments, fractions, lcf_limit, row0, exp_cut,
                            exp_next, alt_text));
    bnh_log::info($sformatf("%s: B's STATUS during Q %08h (%0d reads, the last issued %0d cycles after Q's header); B's answer burst %0d asks for %0d, STATUS %08h; B counters: heard %0d, cut off %0d, ACK sections failed %0d, fragments failed %0d, codewords failed %0d, fragment headers failed %0d",
                            tag, mid_status, mid_reads, mid_issue - qh.cycle, pb.rec.index, pb.hdr.req_mode, status,
                            c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4],
                            c1[5] - c0[5]));

    // Checks
    expect_true(row0 == 0, {tag, " start"}, "B at FEC off before P", $sformatf("%0d", row0));
    expect_true(mid_reads > 0 && mid_issue - qh.cycle >= 64, {tag, " STATUS during Q"},
                "a read issued at least 64 cycles after Q's header, returned before Q's end",
                $sformatf("%0d reads, the last issued %0d cycles after", mid_reads, mid_issue - qh.cycle));
    expect_true(mid_reads > 0 && int'(mid_status[21:20]) == exp_cut, {tag, " row after the cut burst"},
                $sformatf("STATUS bits 21:20 %0d while Q arrives", exp_cut), $sformatf("%0d", mid_status[21:20]));
    expect_true(int'(pb.hdr.req_mode) == exp_next, {tag, " row after Q"}, $sformatf("B requests mode %0d", exp_next),
                $sformatf("%0d", pb.hdr.req_mode));
    expect_true(int'(status[21:20]) == exp_next, {tag, " STATUS after Q"},
                $sformatf("B's mode requested %0d", exp_next), $sformatf("%0d", status[21:20]));
    audit_eq({tag, " B bursts heard"}, 2, c1[0] - c0[0]);
    audit_eq({tag, " B bursts cut off"}, 1, c1[1] - c0[1]);
    audit_eq({tag, " B ACK sections failed"}, spoil, c1[2] - c0[2]);
    audit_eq({tag, " B fragments failed"}, fig_cut.cut_fragment_failures(), c1[3] - c0[3]);
    audit_eq({tag, " B codewords failed"}, 0, c1[4] - c0[4]);
    audit_eq({tag, " B fragment headers failed"}, fig_cut.cut_header_failures(), c1[5] - c0[5]);
  endtask

  // One try: A's DATA burst P reaches B as its header, its section of section_bytes and extra
  // further beats, the last of them carrying bb_rx_last, the section's CRC spoilt or not. A's next
  // DATA burst Q follows B's answer, in the mode B asked for after P. Returns 0 when the shape was
  // not reached.
  //
  // The specification does not say whether a burst ended by bb_rx_last before its END is cut off,
  // so P's rows are taken with and without its failed fragment header. They must agree, and
  // counters 8, 9 and 29 are only printed.
  task llf_last_case(bit spoil, string tag, int section_bytes, int extra, output bit reached);
    bnh_burst_rec rp;
    bnh_burst_rec rq;
    bnh_parsed pp;
    bnh_parsed pq;
    bnh_parsed pb;
    bnh_la_figures fig_cut;
    bnh_la_figures fig_next;
    bit [31:0] status;
    bit [31:0] mid_status;
    longint mid_issue;
    int sec_beats;
    int row0;
    int exp_cut;
    int exp_next;
    int uncut_rows[2];
    int spoils0;
    int region_beats;
    string fractions;
    string alt_text;
    longint parsed_a;
    longint parsed_b;
    longint t0;
    longint c0[6];
    longint c1[6];
    int ids[6] = '{RXQ_CNT_BURST_RX, RXQ_CNT_TRUNC, RXQ_CNT_ACK_FAIL, RX_CNT_CRC_FAIL, RXQ_CNT_CW_FAILED,
                   CNT_IDX_FHDR_FAIL};
    reached = 0;
    lcf_back_to_off(tag);
    sec_beats = (section_bytes + 63) / 64;

    // P armed during B's answer, with B's row and counters read before P starts
    wait_burst_start(SIDE_B);
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.trunc_beats[SIDE_A] = 1 + sec_beats + extra;
    env.ch.trunc_with_last[SIDE_A] = 1;
    hooks[SIDE_A].ack_spoil_left = spoil;
    spoils0 = hooks[SIDE_A].ack_spoils;
    env.apb[SIDE_B].read(REG_STATUS, status);
    row0 = int'(status[21:20]);
    for (int i = 0; i < 6; i++) rxq_counter(SIDE_B, ids[i], c0[i]);
    if (env.ch.trunc_beats[SIDE_A] == 0) begin
      bnh_log::info($sformatf("%s: B's counters read after P started", tag));
      hooks[SIDE_A].ack_spoil_left = 0;
      env.ch.target_btype[SIDE_A] = -1;
      wait_burst_start(SIDE_A);
      return;
    end

    // P
    wait_burst_start(SIDE_A);
    rp = env.ch.cur[SIDE_A];
    while (env.ch.last_done[SIDE_A] != rp && !env.stop_requested) cycles(1);
    env.ch.trunc_beats[SIDE_A] = 0;
    env.ch.target_btype[SIDE_A] = -1;
    hooks[SIDE_A].ack_spoil_left = 0;
    pp = cas_whole(rp);
    if (rp.rx_beats != 1 + sec_beats + extra || !rp.rx_last_early || !pp.ok || !pp.ack_ok || pp.mode != 0 ||
        !pp.has_frags() || int'(pp.hdr.ack_len) != section_bytes || rp.beats.size() <= rp.rx_beats ||
        hooks[SIDE_A].ack_spoils - spoils0 != int'(spoil)) begin
      bnh_log::info($sformatf("%s: A's burst %0d not a FEC off DATA burst with a %0d-byte section cut with bb_rx_last (section %0d bytes, %0d of %0d beats heard)",
                              tag, rp.index, section_bytes, pp.hdr.ack_len, rp.rx_beats, rp.beats.size()));
      return;
    end

    // B's row once P has been evaluated, read before Q starts
    t0 = bnh_log::cycle;
    while (lcf_last_end < rp.t_end && bnh_log::cycle - t0 < 20000 && !env.stop_requested) cycles(1);
    cycles(200);
    mid_issue = bnh_log::cycle - lcf_last_end;
    env.apb[SIDE_B].read(REG_STATUS, mid_status);
    if (lcf_last_end < rp.t_end || env.ch.cur[SIDE_A] != null || env.ch.last_done[SIDE_A] != rp) begin
      bnh_log::info($sformatf("%s: B's STATUS after P not read before Q (P's last beat at B %0d, P ended %0d)", tag,
                              lcf_last_end, rp.t_end));
      return;
    end

    // Q, and B's answer to it
    wait_burst_start(SIDE_A);
    rq = env.ch.cur[SIDE_A];
    parsed_a = env.bursts_parsed[SIDE_A];
    parsed_b = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_A, parsed_a, 100000, pq);
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    env.apb[SIDE_B].read(REG_STATUS, status);
    for (int i = 0; i < 6; i++) rxq_counter(SIDE_B, ids[i], c1[i]);
    if (pq == null || pq.rec != rq || pb == null || pb.rec.t_start < rq.t_start) begin
      bnh_log::error({tag, " bursts"}, "Q and B's answer parsed", "missing");
      return;
    end

    // Figures of both bursts: P holds no whole fragment and, with FEC off, no codeword
    fig_cut = new();
    fig_cut.mode = pp.mode;
    fig_cut.ack_failed = spoil;
    fig_cut.cut = 1;
    // Q clean: with FEC off its figures come from its fragments, coded from its whole IRS blocks
    region_beats = rq.beats.size() - 1;
    if (pq.mode == 0) fig_next = lcf_figures(pq);
    else begin
      fig_next = new();
      fig_next.mode = pq.mode;
      fig_next.codewords = (region_beats / (4 * env.irs_depth)) * env.irs_depth;
      fig_next.ack_failed = !pq.ack_ok;
    end
    if (fig_next.failed_fragments != 0 || fig_next.ack_failed || fig_next.hdr_bits != 0 || rq.rx_beats >= 0 ||
        (pq.mode != 0 && (rq.err_pos.size() != 0 || region_beats % (4 * env.irs_depth) != 0))) begin
      bnh_log::info($sformatf("%s: not reached (Q in mode %0d with %0d of %0d fragments failed, %0d bytes in error, its section %s)",
                              tag, pq.mode, fig_next.failed_fragments, fig_next.fragments, rq.err_pos.size(),
                              fig_next.ack_failed ? "failed" : "good"));
      return;
    end
    reached = 1;

    // The rows the specification gives, then those of the wrong readings that apply to this case
    lcf_rows(row0, fig_cut, fig_next, exp_cut, exp_next, fractions);
    begin
      string uncut_fractions;
      bnh_la_figures uncut;
      uncut = fig_cut.copy();
      uncut.cut = 0;
      lcf_rows(row0, uncut, fig_next, uncut_rows[0], uncut_rows[1], uncut_fractions);
      expect_true(uncut_rows[0] == exp_cut && uncut_rows[1] == exp_next, {tag, " rows of P uncut"},
                  $sformatf("rows %0d then %0d with P not cut off", exp_cut, exp_next),
                  $sformatf("%0d then %0d (fractions %s)", uncut_rows[0], uncut_rows[1], uncut_fractions));
    end
    alt_text = "";
    for (int cut = 1; cut >= 0; cut--)
      for (int k = spoil ? 1 : 0; k < (spoil ? 4 : 1); k++) begin
        string alt_fractions;
        bnh_la_figures alt_cut;
        bnh_la_figures alt_next;
        int alt_rows[2];
        alt_cut = fig_cut.copy();
        alt_next = fig_next.copy();
        alt_cut.cut = cut;
        if (k == 0) alt_cut.cut = 0;
        else begin
          alt_cut.ack_failed = (k == 2);
          alt_next.ack_failed = (k != 3);
        end
        lcf_rows(row0, alt_cut, alt_next, alt_rows[0], alt_rows[1], alt_fractions);
        alt_text = {alt_text, $sformatf("; %s%s: fractions %s, rows %0d then %0d", lcf_readings[k],
                                        cut ? "" : ", P not cut off", alt_fractions, alt_rows[0], alt_rows[1])};
        if (alt_rows[0] != exp_cut || alt_rows[1] != exp_next) lcf_apart[k] = 1;
      end
    bnh_log::info($sformatf("%s: P burst %0d, header, %0d-byte section and %0d beats after it heard, the last with bb_rx_last, its CRC %s; Q burst %0d in mode %0d, %0d fragments, %0d codewords, none failed; failed fractions %s, limit %0d/65536; rows from %0d: %0d after P, %0d after Q%s",
                            tag, rp.index, pp.hdr.ack_len, extra, spoil ? "spoilt" : "good", rq.index, pq.mode,
                            fig_next.fragments, fig_next.codewords, fractions, lcf_limit, row0, exp_cut, exp_next,
                            alt_text));
    bnh_log::info($sformatf("%s: B's STATUS after P %08h (read issued %0d cycles after P's last beat); B's answer burst %0d asks for %0d, STATUS %08h; B counters: heard %0d, cut off %0d, ACK sections failed %0d, fragments failed %0d, codewords failed %0d, fragment headers failed %0d",
                            tag, mid_status, mid_issue, pb.rec.index, pb.hdr.req_mode, status,
                            c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4],
                            c1[5] - c0[5]));

    // Checks
    expect_true(row0 == 0, {tag, " start"}, "B at FEC off before P", $sformatf("%0d", row0));
    expect_true(int'(mid_status[21:20]) == exp_cut, {tag, " row after the cut burst"},
                $sformatf("STATUS bits 21:20 %0d before Q", exp_cut), $sformatf("%0d", mid_status[21:20]));
    expect_true(int'(pb.hdr.req_mode) == exp_next, {tag, " row after Q"}, $sformatf("B requests mode %0d", exp_next),
                $sformatf("%0d", pb.hdr.req_mode));
    expect_true(int'(status[21:20]) == exp_next, {tag, " STATUS after Q"},
                $sformatf("B's mode requested %0d", exp_next), $sformatf("%0d", status[21:20]));
    audit_eq({tag, " B bursts heard"}, 2, c1[0] - c0[0]);
    audit_eq({tag, " B ACK sections failed"}, spoil, c1[2] - c0[2]);
    audit_eq({tag, " B codewords failed"}, 0, c1[4] - c0[4]);
  endtask

  // A burst cut off right after its ACK section, FEC off. The cut burst counts one failed fragment
  // header, so its failed fraction is 1/2 with the section good and 2/2 with its CRC failed, and
  // Q's own stays 0/(F + 1). At LA_FAIL_LIMIT 1/64 both cases move B to RS(255,249) before Q ends,
  // and a failure counted in Q, 1/(F + 1) for Q's 16 KiB of 256 B fragments, moves it on to
  // RS(255,239). At 0.75 only the failed section moves B, so a failure dropped or counted in Q
  // leaves B at FEC off.
  task t_la_cut_after_section();
    string names[2] = '{"good section", "failed section"};
    int limits[2] = '{'h0400, 'hC000};
    int stuck;
    bnh_parsed q;
    burst_max = 16 * 1024;
    frag = 256;
    lifetime_us = 60000;
    reset_all();
    configure_both(FEC_ADAPTIVE);
    // Adaptive from FEC off with 256 B fragments in every row, and no row moving down. A never
    // moves B off FEC off, whatever B's failed fragments.
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h09);
      env.apb[s].write(REG_LA_FAIL_LIMIT, s == SIDE_B ? 32'(limits[0]) : 32'hFFFF);
      for (int m = 0; m < 4; m++) env.apb[s].write(REG_LA_ROW_B + 12'(8 * m), 32'h00FF);
    end
    link_up_both();
    corner_checks();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    traffic(SIDE_B, 1000000, 64, 9000, 0, 0);
    fork
      cas_watch();
      lcf_watch();
    join_none
    wait_data_bursts(SIDE_A, 2, 1000000);
    wait_data_bursts(SIDE_B, 2, 1000000);

    // Five single holes in B's stream that A never fills. Once A's sections span more than 160
    // seqs they are RANGES of five runs, 64 bytes, so that the section ends on a beat boundary and
    // no part of a fragment header reaches B before the cut.
    stuck = (env.arq[SIDE_B].next_seq + 64) & 'hFFFF;
    for (int i = 0; i < 10; i += 2) hooks[SIDE_B].spoil_always[(stuck + i) & 'hFFFF] = 1;
    for (int i = 0; i < 60 && !env.stop_requested; i++) begin
      wait_parsed(SIDE_A, env.bursts_parsed[SIDE_A], 400000, q);
      if (q != null && q.ack_ok && q.has_frags() && int'(q.hdr.ack_len) == 64) break;
    end
    if (q == null || !q.ack_ok || int'(q.hdr.ack_len) != 64) begin
      bnh_log::error("A's sections", "64 bytes", $sformatf("%0d", q == null ? -1 : int'(q.hdr.ack_len)));
      return;
    end
    bnh_log::info($sformatf("seqs %0d to %0d of B held back, A's sections now span %0d seqs in %0d bytes", stuck,
                            (stuck + 8) & 'hFFFF, seq_diff(q.ack_end, q.ack_base), q.hdr.ack_len));
    env.ch.rx_run[SIDE_A] = 32;

    foreach (limits[c]) begin
      lcf_limit = limits[c];
      env.apb[SIDE_B].write(REG_LA_FAIL_LIMIT, 32'(lcf_limit));
      for (int k = 0; k < 2 && !env.stop_requested; k++) begin
        string tag;
        bit reached;
        tag = $sformatf("limit %0d/65536, %s", lcf_limit, names[k]);
        reached = 0;
        for (int attempt = 0; attempt < 4 && !reached && !env.stop_requested; attempt++)
          lcf_case(k == 1, $sformatf("%s, try %0d", tag, attempt), reached);
        expect_true(reached, {tag, " reached"}, "Q's header on the cycle after the section, Q clean",
                    "not in 4 tries");
      end
    end

    // Every wrong reading gives other rows than the specification at one limit at least
    foreach (lcf_readings[r])
      expect_true(lcf_apart[r], "readings told apart",
                  $sformatf("counting %s gives other rows in some case", lcf_readings[r]),
                  "the same rows in every case");

    env.ch.rx_run[SIDE_A] = 0;
    hooks[SIDE_B].spoil_always.delete();
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "la_cut_after_section");
    drain();
    check_counters();
  endtask

  // A failed ACK section in the last beats a burst brings, with the burst's end close behind it.
  // The region of P ends in the section's last beat or one beat after it, either cut off by Q's
  // header in the next cycle or ended by bb_rx_last, with sections of 44 (ALL), 64 (RANGES of five
  // runs) and 128 bytes (RANGES of 21 runs, which needs a window over 672 seqs). The failure must
  // count for P, 2/2, at both LA_FAIL_LIMITs of la_cut_after_section.
  task t_la_late_section_fail();
    int sizes[3] = '{44, 64, 128};
    int holes[3] = '{0, 5, 21};
    string ending_names[2] = '{"cut by Q's header", "ended by bb_rx_last"};
    int limits[2] = '{'h0400, 'hC000};
    int window;
    int placed;
    bnh_parsed q;
    burst_max = 16 * 1024;
    frag = 256;
    lifetime_us = 60000;
    reset_all();
    configure_both(FEC_ADAPTIVE);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h09);
      env.apb[s].write(REG_LA_FAIL_LIMIT, s == SIDE_B ? 32'(limits[0]) : 32'hFFFF);
      for (int m = 0; m < 4; m++) env.apb[s].write(REG_LA_ROW_B + 12'(8 * m), 32'h00FF);
    end
    link_up_both();
    corner_checks();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    traffic(SIDE_B, 1000000, 64, 9000, 0, 0);
    fork
      cas_watch();
      lcf_watch();
    join_none
    wait_data_bursts(SIDE_A, 2, 1000000);
    wait_data_bursts(SIDE_B, 2, 1000000);
    window = env.buf_bytes / 256;
    placed = 0;

    foreach (sizes[z]) begin
      int stuck;
      if (sizes[z] == 128 && window <= 672) begin
        bnh_log::info($sformatf("128-byte sections not run: a window of %0d seqs keeps BITMAP at 32 bytes of body at most",
                                window));
        continue;
      end

      // Single holes in B's stream that A never fills, two seqs apart
      env.ch.rx_run[SIDE_A] = 0;
      stuck = (env.arq[SIDE_B].next_seq + 64) & 'hFFFF;
      for (int i = 0; placed < holes[z]; i += 2, placed++) hooks[SIDE_B].spoil_always[(stuck + i) & 'hFFFF] = 1;
      for (int i = 0; i < 60 && !env.stop_requested; i++) begin
        wait_parsed(SIDE_A, env.bursts_parsed[SIDE_A], 400000, q);
        if (q != null && q.ack_ok && q.has_frags() && int'(q.hdr.ack_len) == sizes[z]) break;
      end
      if (q == null || !q.ack_ok || int'(q.hdr.ack_len) != sizes[z]) begin
        bnh_log::error("A's sections", $sformatf("%0d bytes", sizes[z]),
                       $sformatf("%0d", q == null ? -1 : int'(q.hdr.ack_len)));
        continue;
      end
      bnh_log::info($sformatf("%0d seqs of B held back, A's sections now span %0d seqs in %0d bytes", placed,
                              seq_diff(q.ack_end, q.ack_base), q.hdr.ack_len));
      env.ch.rx_run[SIDE_A] = 32;

      for (int ending = 0; ending < 2; ending++)
        for (int extra = 0; extra < 2; extra++)
          foreach (limits[c]) begin
            string tag;
            bit reached;
            lcf_limit = limits[c];
            env.apb[SIDE_B].write(REG_LA_FAIL_LIMIT, 32'(lcf_limit));
            tag = $sformatf("%0d-byte section, %s %0d beats after it, limit %0d/65536", sizes[z], ending_names[ending],
                            extra, lcf_limit);
            reached = 0;
            for (int attempt = 0; attempt < 4 && !reached && !env.stop_requested; attempt++)
              if (ending == 0) lcf_case(1, $sformatf("%s, try %0d", tag, attempt), reached, sizes[z], extra);
              else llf_last_case(1, $sformatf("%s, try %0d", tag, attempt), sizes[z], extra, reached);
            expect_true(reached, {tag, " reached"}, "the shape with Q clean", "not in 4 tries");
          end
    end

    // Every wrong reading of a failed section gives other rows than the specification somewhere
    for (int r = 1; r < 4; r++)
      expect_true(lcf_apart[r], "readings told apart",
                  $sformatf("counting %s gives other rows in some case", lcf_readings[r]),
                  "the same rows in every case");

    env.ch.rx_run[SIDE_A] = 0;
    hooks[SIDE_B].spoil_always.delete();
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "la_late_section_fail");
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_rxq(output bit found);
    found = 1;
    case (name)
      "ack_read_collide": t_ack_read_collide();
      "cut_short_fec": t_cut_short_fec();
      "la_cut_burst": t_la_cut_burst();
      "la_cut_after_section": t_la_cut_after_section();
      "la_late_section_fail": t_la_late_section_fail();
      default: found = 0;
    endcase
  endtask
