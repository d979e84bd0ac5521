  // FEC-OFF CUTS AND THEIR ONE FAILURE

  localparam int CCT_SWEEP = 41;  // cut after 0 to 40 region beats
  // With a 44-byte section and 1,060-byte slots, slot 13 ends on beat 216: cuts one beat before,
  // at and one beat after that fragment boundary
  int cct_edges[3] = '{215, 216, 217};

  // Failure a cut after heard region bytes adds to burst p: 0 when its END header arrived whole,
  // 9 when the cut falls inside a DATA fragment whose header arrived whole, else 8. whole counts
  // the DATA fragments that arrived whole before the cut.
  function int cct_expected(bnh_parsed p, int heard, output int whole);
    int cause;
    whole = 0;
    cause = 8;
    foreach (p.frags[i]) begin
      if (p.frags[i].off + 32 > heard) break;
      if (p.frags[i].h.ftype == FRAG_END) return 0;
      if (p.frags[i].h.ftype == FRAG_DATA && p.frags[i].slot_end <= heard) whole++;
      if (p.frags[i].h.ftype == FRAG_DATA && heard < p.frags[i].slot_end) cause = 9;
    end
    return cause;
  endfunction

  // LA_FAIL_LIMIT exactly at a FEC-off burst's failed fraction, or one step below it
  function int cct_limit(bnh_la_figures fig, bit below);
    longint num;
    longint den;
    int limit;
    num = fig.failed_fragments + fig.cut + fig.ack_failed;
    den = fig.fragments + fig.cut + 1;
    limit = int'((num * 65536 + den - 1) / den) - int'(below);
    if (limit > 'hFFFF) limit = 'hFFFF;
    if (limit < 0) limit = 0;
    return limit;
  endfunction

  // The reference model's row for the burst at this limit, against B's answer and STATUS
  function int cct_row(string tag, bnh_la_figures fig, int limit, int req_mode, bit [1:0] status_mode,
                       output string fraction);
    bnh_la_ref la;
    int exp_row;
    la = new();
    la.fail_limit = limit;
    la.hold_bursts = '{255, 255, 255, 255};
    la.reset(0);
    exp_row = la.evaluate(fig);
    fraction = la.fraction_text();
    audit_eq({tag, " B's row asked for"}, exp_row, req_mode);
    audit_eq({tag, " B STATUS mode requested"}, exp_row, int'(status_mode));
    return exp_row;
  endfunction

  // A's FEC-off DATA bursts of 1 KiB fragments, each cut after n region beats (n = 0 to 40, and
  // 215 to 217 around a fragment boundary) with
  // no bb_rx_last, so that RX_HOLD_MAX ends it at B. B must count one failure for each: counter
  // 8 or 9 by where the cut falls, counter 13 when the section did not arrive whole, and no other
  // fragment or fragment header failed. B's LA_FAIL_LIMIT is set in turn just below and exactly at
  // the failed fraction the cut burst gives with one failure and one fragment checked for the
  // cut, so that its answer must ask for RS(255,249) in the first case and FEC off in the second.
  task t_cut_count();
    int ids[5] = '{CNT_IDX_FHDR_FAIL, RX_CNT_CRC_FAIL, RXQ_CNT_ACK_FAIL, RXQ_CNT_TRUNC, RXQ_CNT_BURST_RX};
    string names[5] = '{"fragment headers failed", "fragments failed", "ACK sections failed", "bursts cut off",
                        "bursts heard"};
    int done;
    int by_cause[10];
    int boundaries;
    int points[$];
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    reset_all();
    configure_both(FEC_ADAPTIVE);
    // Adaptive from FEC off, 1 KiB fragments in every row and no row moving down; A keeps B at
    // FEC off whatever B's failures
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h09);
      env.apb[s].write(REG_LA_FAIL_LIMIT, 32'hFFFF);
      for (int m = 0; m < 4; m++) env.apb[s].write(REG_LA_ROW_B + 12'(8 * m), 32'h03FF);
    end
    link_up_both();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);

    done = 0;
    boundaries = 0;
    for (int n = 0; n < CCT_SWEEP; n++) points.push_back(n);
    foreach (cct_edges[i]) points.push_back(cct_edges[i]);
    foreach (points[p]) begin
      bit reached;
      int n;
      n = points[p];
      if (env.stop_requested) break;
      for (int attempt = 0; attempt < 4 && !env.stop_requested; attempt++) begin
        cct_case(n, ids, names, by_cause, boundaries, reached);
        if (reached) break;
      end
      expect_true(reached, $sformatf("cut after %0d region beats", n), "reached", "not in 4 tries");
      if (reached) done++;
    end
    bnh_log::info($sformatf("%0d cut points run: %0d counted as a failed fragment header, %0d as a failed fragment, %0d after END, %0d exactly at the end of a fragment",
                            done, by_cause[8], by_cause[9], by_cause[0], boundaries));
    expect_true(by_cause[8] > 0 && by_cause[9] > 0, "cuts", "cuts counted by both counters",
                $sformatf("%0d and %0d", by_cause[8], by_cause[9]));
    expect_true(boundaries > 0, "cuts", "a cut exactly at the end of a fragment", "none");

    stop_all();
    tail_frames(SIDE_A, 40);
    wait_quiet(3000000, "cut_count");
    drain();
    check_counters();
  endtask

  // Back to FEC off: rows above it leave after one burst below, then hold again
  task cct_back_to_off(string tag);
    bit [31:0] status;
    env.apb[SIDE_B].read(REG_STATUS, status);
    if (status[21:20] == 0) return;
    for (int m = 1; m < 4; m++) env.apb[SIDE_B].write(REG_LA_ROW_B + 12'(8 * m), 32'h0301);
    for (int i = 0; i < 20 && status[21:20] != 0 && !env.stop_requested; i++) begin
      wait_burst_start(SIDE_B);
      env.apb[SIDE_B].read(REG_STATUS, status);
    end
    for (int m = 1; m < 4; m++) env.apb[SIDE_B].write(REG_LA_ROW_B + 12'(8 * m), 32'h03FF);
    expect_true(status[21:20] == 0, {tag, " back to FEC off"}, "B requests mode 0",
                $sformatf("%0d", status[21:20]));
    for (int i = 0; i < 2; i++) wait_burst_start(SIDE_A);
  endtask

  // One cut point; reached is 0 when the burst was not a FEC-off DATA burst cut as armed
  task cct_case(int n, int ids[5], string names[5], ref int by_cause[10], ref int boundaries, output bit reached);
    bnh_burst_rec rec;
    bnh_parsed pp;
    bnh_parsed pb;
    bnh_la_figures fig;
    string fraction;
    longint c0[5];
    longint c1[5];
    longint exp_delta[5];
    longint parsed_b;
    bit [31:0] status;
    int heard;
    int whole;
    int cause;
    int limit;
    int exp_row;
    bit below;
    string tag;
    reached = 0;
    cct_back_to_off($sformatf("cut %0d", n));
    heard = 64 * n;
    below = (n % 2 == 0);

    // Armed during B's answer, with B's counters read before A's next burst starts
    wait_burst_start(SIDE_B);
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.trunc_beats[SIDE_A] = 1 + n;
    env.ch.trunc_with_last[SIDE_A] = 0;
    for (int i = 0; i < 5; i++) rxq_counter(SIDE_B, ids[i], c0[i]);
    if (env.ch.trunc_beats[SIDE_A] == 0) begin
      bnh_log::info($sformatf("cut %0d: B's counters read after A's burst started, tried again", n));
      env.ch.target_btype[SIDE_A] = -1;
      wait_burst_start(SIDE_A);
      return;
    end
    wait_burst_start(SIDE_A);
    rec = env.ch.cur[SIDE_A];
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    env.ch.trunc_beats[SIDE_A] = 0;
    env.ch.target_btype[SIDE_A] = -1;
    pp = cas_whole(rec);

    // The fraction with one failure and one fragment checked for the cut, and the limit just
    // below it or exactly at it, written while B still holds the burst
    fig = new();
    fig.mode = 0;
    cause = cct_expected(pp, heard, whole);
    fig.cut = (cause != 0);
    fig.cut_in_fragment = (cause == 9);
    fig.fragments = whole;
    fig.ack_failed = (heard < int'(pp.hdr.ack_len));
    limit = cct_limit(fig, below);
    env.apb[SIDE_B].write(REG_LA_FAIL_LIMIT, 32'(limit));
    parsed_b = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    for (int i = 0; i < 5; i++) rxq_counter(SIDE_B, ids[i], c1[i]);
    env.apb[SIDE_B].read(REG_STATUS, status);
    tag = $sformatf("cut after %0d region beats", n);
    if (rec.rx_beats != 1 + n || rec.rx_last_early || rec.cut_by_hdr || rec.hdr_corrupted ||
        rec.beats.size() <= 1 + n || !pp.ok || pp.mode != 0 || !pp.has_frags() || pb == null ||
        pb.rec.t_start < rec.t_start) begin
      bnh_log::info($sformatf("%s: A's burst %0d (mode %0d, %0d of %0d beats heard, parsed %0d, B's answer %0s) not a FEC-off DATA burst cut as armed, tried again",
                              tag, rec.index, pp.mode, rec.rx_beats, rec.beats.size(), pp.ok,
                              pb == null ? "missing" : "seen"));
      return;
    end
    reached = 1;
    by_cause[cause]++;
    foreach (pp.frags[i]) if (pp.frags[i].h.ftype == FRAG_DATA && pp.frags[i].slot_end == heard) boundaries++;

    // Counters: one failure by where the cut falls, and the section's own when it was cut
    exp_delta = '{cause == 8, cause == 9, fig.ack_failed, 1, 1};
    bnh_log::info($sformatf("%s: burst %0d, section %0d bytes, %0d fragments whole before the cut, cut %s; B counters %0d %0d %0d %0d %0d (8, 9, 13, 29, 16); limit %0d/65536, B asks for %0d",
                            tag, rec.index, pp.hdr.ack_len, whole,
                            cause == 0 ? "after END" : cause == 8 ? "outside a fragment" : "inside a fragment",
                            c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4], limit,
                            pb.hdr.req_mode));
    for (int i = 0; i < 5; i++) audit_eq({tag, " B ", names[i]}, exp_delta[i], c1[i] - c0[i]);

    // Adaptation: the reference model's row at this limit
    exp_row = cct_row(tag, fig, limit, int'(pb.hdr.req_mode), status[21:20], fraction);
    if (cause != 0) audit_eq({tag, " row with the limit below the fraction"}, below ? 1 : 0, exp_row);
  endtask

  // DUPLICATE AT THE HEAD OF A CUT FEC-OFF BURST

  localparam int DUP_ROUNDS = 4;
  localparam int DUP_HOLD = 3000;

  bnh_slot_copy_hook dup_hook;

  // A FEC-off DATA burst N of A starts with a 1 KiB fragment X, and B's answer resolves X. A's
  // next DATA burst reaches B with a copy of X's slot in place of its first slot, cut in the middle
  // of X's payload without bb_rx_last, so that B's RX_HOLD_MAX of 3,000 cycles ends it. The copy is
  // a duplicate, and the cut falls inside a fragment whose header decoded: B must count one
  // duplicate dropped, one failed fragment and no failed fragment header, and take the burst as one
  // failed fragment of one checked. B's LA_FAIL_LIMIT is set one step below that fraction in even
  // rounds and exactly at it in odd ones, so its answer must ask for RS(255,249) and FEC off in turn.
  task t_fecoff_cut_dup();
    int ids[6] = '{CNT_IDX_FHDR_FAIL, RX_CNT_CRC_FAIL, RX_CNT_DUP_DROP, RXQ_CNT_ACK_FAIL, RXQ_CNT_TRUNC,
                   RXQ_CNT_BURST_RX};
    string names[6] = '{"fragment headers failed (counter 8)", "fragments failed (counter 9)",
                        "duplicates dropped (counter 10)", "ACK sections failed (counter 13)",
                        "bursts cut off (counter 29)", "bursts heard (counter 16)"};
    int done;
    burst_max = 8 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    reset_all();
    configure_both(FEC_ADAPTIVE);
    // Adaptive from FEC off without HARQ, 1 KiB fragments in every row and no row moving down; A
    // keeps B at FEC off
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h09);
      env.apb[s].write(REG_LA_FAIL_LIMIT, 32'hFFFF);
      for (int m = 0; m < 4; m++) env.apb[s].write(REG_LA_ROW_B + 12'(8 * m), 32'h03FF);
    end
    link_up_both();
    for (int s = 0; s < 2; s++) begin
      bit [31:0] status;
      env.apb[s].read(REG_STATUS, status);
      expect_true(!status[STATUS_HARQ_BIT], $sformatf("side %0d STATUS.HARQ", s), "0", "1");
    end

    // B holds a burst for 3,000 cycles. A's response timer must outlast that hold, so both
    // timeouts grow by it and A never cuts the held burst with an ACK_REQ.
    env.apb[SIDE_B].write(REG_RX_HOLD_MAX, 32'(DUP_HOLD));
    for (int s = 0; s < 2; s++) begin
      env.apb[s].t_init += DUP_HOLD;
      env.apb[s].t_resp += 2 * DUP_HOLD;
      env.apb[s].write(REG_TIMEOUT_INIT, 32'(env.apb[s].t_init));
      env.apb[s].write(REG_TIMEOUT_RESP, 32'(env.apb[s].t_resp));
      env.ch.timeout_cycles[s] = s == SIDE_A ? env.apb[s].t_init : env.apb[s].t_resp;
    end
    dup_hook = new(env.irs_depth);
    env.ch.hook[SIDE_A] = dup_hook;

    // Class 0 alone, with A's share of the transmit store cut to 16 KiB, so that little is left
    // to drain after the rounds
    env.apb[SIDE_A].write(REG_TX_LIMIT, 32'd64);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0, 'h1);
    wait_data_bursts(SIDE_A, 2, 1000000);

    done = 0;
    for (int round = 0; round < DUP_ROUNDS && !env.stop_requested; round++) begin
      bit reached;
      for (int attempt = 0; attempt < 6 && !env.stop_requested; attempt++) begin
        dup_case(round, ids, names, reached);
        if (reached) break;
      end
      expect_true(reached, $sformatf("duplicate round %0d", round), "reached", "not in 6 tries");
      if (reached) done++;
    end
    bnh_log::info($sformatf("%0d of %0d rounds of a duplicate cut in its payload run", done, DUP_ROUNDS));

    env.ch.hook[SIDE_A] = null;
    stop_traffic();
    drain();
    check_counters();
  endtask

  // One round; reached is 0 when the bursts were not as the round needs
  task dup_case(int round, int ids[6], string names[6], output bit reached);
    bnh_burst_rec rec_n;
    bnh_burst_rec rec_cut;
    bnh_parsed pn;
    bnh_parsed pm;
    bnh_parsed pc;
    bnh_parsed pa;
    bnh_la_figures fig;
    string fraction;
    byte unsigned slot[$];
    longint c0[6];
    longint c1[6];
    longint exp_delta[6];
    longint parsed_b;
    longint bursts_a;
    bit [31:0] status;
    int x;
    int limit;
    int exp_row;
    int applied;
    bit below;
    string tag;
    reached = 0;
    tag = $sformatf("duplicate round %0d", round);
    below = (round % 2 == 0);
    cct_back_to_off(tag);

    // Burst N: FEC off, heard whole, a 1 KiB DATA fragment in its first slot
    wait_burst_start(SIDE_A);
    rec_n = env.ch.cur[SIDE_A];
    parsed_b = env.bursts_parsed[SIDE_B];
    while (env.ch.last_done[SIDE_A] != rec_n && !env.stop_requested) cycles(1);
    pn = env.last_parsed[SIDE_A];
    if (pn == null || pn.rec != rec_n || !pn.ok || pn.mode != 0 || pn.hdr.btype != BURST_DATA ||
        !pn.has_frags() || rec_n.rx_beats >= 0 || rec_n.err_pos.size() != 0 || rec_n.dropped ||
        pn.frags[0].h.ftype != FRAG_DATA || int'(pn.frags[0].h.len_m1) != 1023 ||
        pn.frags[0].off != int'(pn.hdr.ack_len)) begin
      bnh_log::info($sformatf("%s: A's burst %0d not a clean FEC-off DATA burst led by a 1 KiB fragment, tried again",
                              tag, rec_n.index));
      return;
    end
    x = int'(pn.frags[0].h.seq);
    for (int i = pn.frags[0].off; i < pn.frags[0].slot_end; i++) slot.push_back(pn.region[i]);

    // B's answer M, with B's counters read and its limit written before A's next burst
    wait_burst_start(SIDE_B);
    for (int i = 0; i < 6; i++) rxq_counter(SIDE_B, ids[i], c0[i]);
    fig = new();
    fig.mode = 0;
    fig.cut = 1;
    fig.cut_in_fragment = 1;
    fig.fragments = 0;
    fig.ack_failed = 0;
    limit = cct_limit(fig, below);
    env.apb[SIDE_B].write(REG_LA_FAIL_LIMIT, 32'(limit));
    wait_parsed(SIDE_B, parsed_b, 400000, pm);
    bursts_a = env.ch.bursts[SIDE_A];
    if (pm == null || pm.rec.t_start < rec_n.t_end || !pm.ack_ok || !pm.is_resolved(x) ||
        env.ch.cur[SIDE_A] != null) begin
      bnh_log::info($sformatf("%s: B's answer to burst %0d does not show seq %0d resolved, tried again", tag,
                              rec_n.index, x));
      return;
    end

    // A's next burst: the copy of X's slot first, cut after region beat (ack_len + 544) / 64
    applied = dup_hook.applied;
    dup_hook.arm(slot, 32 + 512);
    while (env.ch.bursts[SIDE_A] == bursts_a && !env.stop_requested) cycles(1);
    rec_cut = env.ch.cur[SIDE_A];
    parsed_b = env.bursts_parsed[SIDE_B];
    while (env.ch.last_done[SIDE_A] != rec_cut && !env.stop_requested) cycles(1);
    dup_hook.armed = 0;
    pa = env.last_parsed[SIDE_A];
    wait_parsed(SIDE_B, parsed_b, 400000, pc);
    for (int i = 0; i < 6; i++) rxq_counter(SIDE_B, ids[i], c1[i]);
    env.apb[SIDE_B].read(REG_STATUS, status);
    if (dup_hook.applied == applied || dup_hook.last_rec != rec_cut || pa == null || pa.rec != rec_cut || !pa.ok ||
        !pa.has_frags() || rec_cut.rx_beats != 1 + dup_hook.cut_beats ||
        rec_cut.beats.size() <= 2 + dup_hook.cut_beats || rec_cut.cut || rec_cut.dropped || pc == null ||
        pc.rec.t_start < rec_cut.t_start) begin
      bnh_log::info($sformatf("%s: A's burst %0d after burst %0d not a FEC-off DATA burst cut as armed, tried again",
                              tag, rec_cut == null ? -1 : rec_cut.index, rec_n.index));
      return;
    end
    reached = 1;

    // Counters: the cut inside the duplicate's payload is one failed fragment, the copy one
    // duplicate
    exp_delta = '{fig.cut_header_failures(), fig.cut_fragment_failures(), 1, 0, 1, 1};
    bnh_log::info($sformatf("%s: burst %0d led by seq %0d (class %0d), B's answer %0d resolves it; burst %0d (section %0d bytes, first slot seq %0d as sent) cut after %0d region beats with seq %0d copied over its first slot; B counters 8 +%0d, 9 +%0d, 10 +%0d, 13 +%0d, 29 +%0d, 16 +%0d; limit %0d/65536, B asks for %0d",
                            tag, rec_n.index, x, pn.frags[0].h.cls, pm.rec.index, rec_cut.index, pa.hdr.ack_len,
                            pa.frags[0].h.seq, dup_hook.cut_beats, x, c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2],
                            c1[3] - c0[3], c1[4] - c0[4], c1[5] - c0[5], limit, pc.hdr.req_mode));
    for (int i = 0; i < 6; i++) audit_eq({tag, " B ", names[i]}, exp_delta[i], c1[i] - c0[i]);
    expect_true(pc.ack_ok && pc.is_resolved(x), {tag, " B's answer to the cut burst"},
                $sformatf("seq %0d still resolved", x), pc.ack_ok ? "missing" : "no section");

    // Adaptation: the reference model's row at this limit
    exp_row = cct_row(tag, fig, limit, int'(pc.hdr.req_mode), status[21:20], fraction);
    audit_eq({tag, " row with the limit below the fraction"}, below ? 1 : 0, exp_row);
  endtask

  // Tests of this group, dispatched by name
  task run_cut_count(output bit found);
    found = 1;
    case (name)
      "cut_count": t_cut_count();
      "fecoff_cut_dup": t_fecoff_cut_dup();
      default: found = 0;
    endcase
  endtask
