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
    bnh_la_ref la;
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
    begin
      longint num;
      longint den;
      num = fig.cut + fig.ack_failed;
      den = whole + fig.cut + 1;
      limit = int'((num * 65536 + den - 1) / den) - int'(below);
      if (limit > 'hFFFF) limit = 'hFFFF;
      if (limit < 0) limit = 0;
    end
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
    la = new();
    la.fail_limit = limit;
    la.hold_bursts = '{255, 255, 255, 255};
    la.reset(0);
    exp_row = la.evaluate(fig);
    audit_eq({tag, " B's row asked for"}, exp_row, int'(pb.hdr.req_mode));
    audit_eq({tag, " B STATUS mode requested"}, exp_row, int'(status[21:20]));
    if (cause != 0) audit_eq({tag, " row with the limit below the fraction"}, below ? 1 : 0, exp_row);
  endtask

  // Tests of this group, dispatched by name
  task run_cut_count(output bit found);
    found = 1;
    case (name)
      "cut_count": t_cut_count();
      default: found = 0;
    endcase
  endtask
