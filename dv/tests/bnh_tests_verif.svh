  // CUT SECTIONS, REGIONLESS BURSTS, BITMAP READS AND COMPLETION ROOM

  // Counters of one side at once, in the order given
  task vf_counters(int side, int ids[$], output longint v[$]);
    v.delete();
    foreach (ids[i]) begin
      longint x;
      env.apb[side].read_counter(ids[i], x);
      v.push_back(x);
    end
  endtask

  // A data burst of A cut off by a header beat alone that names another burst type or epoch. The
  // cut burst's ACK section arrived whole, so B must judge it by the cut burst's own header (DATA
  // of the current epoch) and accept it: every B seq it shows missing is resent in B's answer, and
  // the model holds B to its freed counts and to no resend of what it shows resolved.
  task vf_own_case(string tag, int cut_type, int epoch_delta, int exp_epoch_drops, ref int done);
    int ids[$] = '{int'(CNT_ACK_FAIL), int'(CNT_EPOCH_DROP), int'(CNT_TRUNC_RX), int'(CNT_RESTART),
                   int'(CNT_LINK_DOWN), int'(CNT_BURST_RX)};
    longint c0[$];
    longint c1[$];
    bit [31:0] status0;
    bit [31:0] status1;
    int bpb;
    bpb = 4 * env.irs_depth;
    for (int attempt = 0; attempt < 6 && !env.stop_requested; attempt++) begin
      bnh_burst_rec rb;
      bnh_burst_rec rec;
      bnh_parsed pa;
      bnh_parsed pb;
      longint parsed_a;
      longint parsed_b;
      int n;
      int b_next;
      int missing[$];
      bit in_pb[int];

      // B's burst loses block 1 onwards, so that the section of A's cut burst shows B seqs missing
      env.ch.kill_block_next[SIDE_B] = 1;
      wait_burst_start(SIDE_B);
      rb = env.ch.cur[SIDE_B];
      env.ch.kill_block_next[SIDE_B] = -1;

      // A's answer reaches B up to a few beats into block 1, then the other header alone
      n = 1 + bpb + $urandom_range(4, 1);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = n;
      env.ch.trunc_with_last[SIDE_A] = 0;
      env.ch.cut_gap[SIDE_A] = $urandom_range(8);
      env.ch.cut_ack_delta[SIDE_A] = 0;
      env.ch.cut_btype[SIDE_A] = cut_type;
      env.ch.cut_epoch_delta[SIDE_A] = epoch_delta;
      vf_counters(SIDE_B, ids, c0);
      env.apb[SIDE_B].read(REG_STATUS, status0);
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      parsed_a = env.bursts_parsed[SIDE_A];
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.cut_gap[SIDE_A] = -1;
      env.ch.cut_btype[SIDE_A] = -1;
      env.ch.cut_epoch_delta[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      wait_parsed(SIDE_A, parsed_a, 100000, pa);
      b_next = env.arq[1].next_seq;
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      vf_counters(SIDE_B, ids, c1);
      env.apb[SIDE_B].read(REG_STATUS, status1);
      if (!rec.cut_by_hdr || rec.beats.size() <= n || pa == null || pa.rec != rec || !pa.ack_ok ||
          rb.killed_block != 1) begin
        bnh_log::info($sformatf("%s: burst %0d of %0d beats not cut as planned (B block kill %0d), tried again",
                                tag, rec.index, rec.beats.size(), rb.killed_block));
        continue;
      end
      if (pb == null || !pb.ok) begin
        bnh_log::error({tag, " answer"}, "B's answer parsed", "missing");
        return;
      end

      // Seqs of B that the cut section shows missing, resent in B's answer when they fit
      for (int x = pa.ack_base; seq_before(x & 'hFFFF, b_next); x++)
        if (!pa.is_resolved(x & 'hFFFF) && env.arq[1].sent.exists(x & 'hFFFF)) missing.push_back(x & 'hFFFF);
      foreach (pb.frags[i]) in_pb[int'(pb.frags[i].h.seq)] = 1;
      expect_true(missing.size() > 0, {tag, " holes"}, "B seqs shown missing by the cut burst's section", "none");
      foreach (missing[i])
        if (!in_pb.exists(missing[i]) && pb.used + 32 + 292 <= burst_max) begin
          bnh_log::error({tag, " section accepted"},
                         $sformatf("seq %0d, missing in the cut burst's section, resent in B's answer", missing[i]),
                         $sformatf("not in it (%0d slots, %0d of %0d bytes)", pb.frags.size(), pb.used + 32,
                                   burst_max));
          break;
        end

      // Counters: the other header alone never brings its section, and the header-alone rule is
      // checked by its own test, so those two allow either count
      bnh_log::info($sformatf("%s: burst %0d cut after %0d beats by a header of type %0d, epoch %0d + %0d; B counters ACK failed %0d, other epoch %0d, cut off %0d, restarts %0d, link-downs %0d, heard %0d; %0d B seqs to resend",
                              tag, rec.index, n, cut_type < 0 ? int'(pa.hdr.btype) : cut_type, pa.hdr.epoch,
                              epoch_delta, c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3],
                              c1[4] - c0[4], c1[5] - c0[5], missing.size()));
      expect_true(c1[0] - c0[0] <= 1, {tag, " B ACK sections failed"},
                  $sformatf("%0d or %0d (the cutting header's)", c0[0], c0[0] + 1), $sformatf("%0d", c1[0]));
      audit_eq({tag, " B bursts of another epoch"}, exp_epoch_drops, c1[1] - c0[1]);
      expect_true(c1[2] - c0[2] >= 1 && c1[2] - c0[2] <= 2, {tag, " B bursts cut off"},
                  $sformatf("%0d, or %0d with the header alone", c0[2] + 1, c0[2] + 2), $sformatf("%0d", c1[2]));
      audit_eq({tag, " B restarts"}, 0, c1[3] - c0[3]);
      audit_eq({tag, " B link-downs"}, 0, c1[4] - c0[4]);
      expect_true(status1[1:0] == 2'd2 && status1[15:8] == status0[15:8], {tag, " B STATUS"},
                  $sformatf("link up at epoch %0d", status0[15:8]),
                  $sformatf("state %0d epoch %0d", status1[1:0], status1[15:8]));
      expect_true(int'(pb.hdr.epoch) == int'(status0[15:8]) && pb.hdr.btype inside {BURST_DATA, BURST_ACK_REQ},
                  {tag, " B answer"}, $sformatf("DATA or ACK_REQ of epoch %0d", status0[15:8]),
                  $sformatf("type %0d epoch %0d", pb.hdr.btype, pb.hdr.epoch));
      done++;
      return;
    end
    bnh_log::error({tag, " cut"}, "a data burst of A cut off as planned", "none in 6 tries");
  endtask

  // A's LINK_EN cleared and set again with lower capacities, once the link is quiet. B hears the
  // start of an earlier data burst of A, cut off inside block 1 by A's SETUP of the next epoch.
  // The cut burst is an ACK of the old epoch, so B restarts once, on the SETUP, and takes the
  // capacities of the SETUP's own section, which then bound B's new fragments.
  task vf_setup_cut(bnh_parsed x, int new_cap, ref int done);
    int ids[$] = '{int'(CNT_RESTART), int'(CNT_LINK_DOWN), int'(CNT_TRUNC_RX), int'(CNT_EPOCH_DROP),
                   int'(CNT_ACK_FAIL)};
    string tag;
    longint c0[$];
    longint c1[$];
    longint nospace0;
    longint nospace1;
    bit [31:0] status0;
    bit [31:0] sa;
    bit [31:0] sb;
    bnh_burst_rec rec;
    bnh_parsed pb;
    longint parsed_b;
    int bpb;
    bit ok_a;
    bit ok_b;
    tag = "SETUP of the next epoch after a cut data burst";
    bpb = 4 * env.irs_depth;
    if (x == null) begin
      bnh_log::error({tag, " replay"}, "a data burst of A with two blocks kept", "none");
      return;
    end
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, tag);
    for (int s = 0; s < 2; s++) env.arq[s].stream_check = 0;
    for (int c = 0; c < num_classes; c++) env.apb[SIDE_A].write(REG_RX_CAP + 12'(4 * c), 32'(new_cap));
    env.apb[SIDE_B].read(REG_STATUS, status0);
    vf_counters(SIDE_B, ids, c0);
    env.apb[SIDE_A].read_counter(int'(CNT_RX_NOSPACE), nospace0);

    env.ch.target_btype[SIDE_A] = int'(BURST_SETUP);
    env.ch.prefix_rec[SIDE_A] = x.rec;
    env.ch.prefix_beats[SIDE_A] = 1 + bpb + $urandom_range(4, 1);
    env.ch.prefix_gap[SIDE_A] = $urandom_range(8);
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
    while (env.ch.prefix_rec[SIDE_A] != null && !env.stop_requested) cycles(1);
    rec = env.ch.cur[SIDE_A];
    env.ch.target_btype[SIDE_A] = -1;
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    parsed_b = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    wait_link(2, SIDE_A, 400000, ok_a);
    wait_link(2, SIDE_B, 400000, ok_b);
    vf_counters(SIDE_B, ids, c1);
    env.apb[SIDE_A].read(REG_STATUS, sa);
    env.apb[SIDE_B].read(REG_STATUS, sb);
    bnh_log::info($sformatf("%s: burst %0d of A (mode %0d, capacities %0d %0d %0d %0d) replayed for %0d beats and cut by SETUP burst %0d; B answers type %0d epoch %0d; B counters restarts %0d, link-downs %0d, cut off %0d, other epoch %0d, ACK failed %0d; epochs A %0d B %0d",
                            tag, x.rec.index, x.mode, x.cap[0], x.cap[1], x.cap[2], x.cap[3], rec.prefix_beats,
                            rec.index, pb == null ? -1 : int'(pb.hdr.btype), pb == null ? -1 : int'(pb.hdr.epoch),
                            c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4], sa[15:8],
                            sb[15:8]));
    expect_true(ok_a && ok_b, {tag, " link"}, "both ends up", $sformatf("A up %0d, B up %0d", ok_a, ok_b));
    expect_true(pb != null && pb.hdr.btype == BURST_SETUP_ACK && int'(pb.hdr.epoch) == int'(sa[15:8]),
                {tag, " B answer"}, $sformatf("SETUP_ACK of epoch %0d", sa[15:8]),
                pb == null ? "none" : $sformatf("type %0d epoch %0d", pb.hdr.btype, pb.hdr.epoch));
    audit_eq({tag, " epochs"}, sa[15:8], sb[15:8]);
    audit_eq({tag, " new epoch"}, (int'(status0[15:8]) + 1) & 'hFF, sb[15:8]);
    audit_eq({tag, " B restarts"}, 1, c1[0] - c0[0]);
    audit_eq({tag, " B link-downs"}, 1, c1[1] - c0[1]);
    audit_eq({tag, " B bursts cut off"}, 1, c1[2] - c0[2]);
    audit_eq({tag, " B bursts of another epoch"}, 0, c1[3] - c0[3]);
    audit_eq({tag, " B ACK sections failed"}, 0, c1[4] - c0[4]);
    for (int c = 0; c < num_classes; c++)
      expect_true(env.arq[1].cap[c] == new_cap, {tag, " capacities"},
                  $sformatf("class %0d capacity %0d in A's SETUP", c, new_cap), $sformatf("%0d", env.arq[1].cap[c]));

    // B's new fragments under the new capacities: the model checks B's credit, and A drops none
    egress_ready(100);
    rxq_traffic();
    wait_data_bursts(SIDE_B, int'(env.bursts_with_frags[SIDE_B]) + 6, 2000000);
    env.apb[SIDE_A].read_counter(int'(CNT_RX_NOSPACE), nospace1);
    audit_eq({tag, " A fragments dropped without room"}, 0, nospace1 - nospace0);
    done++;
  endtask

  task t_hdr_own_section();
    int done;
    bnh_parsed x;
    burst_max = 6 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    link_stable = 0;
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    bring_up(2);
    corner_checks();
    flush_idle_both(16);
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();
    rxq_gap_lo = 16;
    rxq_gap_hi = 40;
    rxq_traffic();
    wait_data_bursts(SIDE_A, 2, 1000000);
    wait_data_bursts(SIDE_B, 2, 1000000);

    // The same epoch first, then ACK_REQ and DATA of other epochs, then a SETUP of the next
    // epoch. That SETUP's own section never arrives, so it neither restarts the link nor brings
    // capacities, and the cut burst's section is still an ACK of the current epoch.
    vf_own_case("ACK_REQ of the same epoch", int'(BURST_ACK_REQ), 0, 0, done);
    vf_own_case("ACK_REQ of another epoch", int'(BURST_ACK_REQ), 7, 1, done);
    vf_own_case("DATA of another epoch", int'(BURST_DATA), 100, 1, done);
    vf_own_case("ACK_REQ of the previous epoch", int'(BURST_ACK_REQ), -1, 1, done);

    // A data burst of A with two blocks or more, kept for the replay
    for (int i = 0; i < 40 && !env.stop_requested; i++) begin
      bnh_parsed q;
      wait_parsed(SIDE_A, env.bursts_parsed[SIDE_A], 400000, q);
      if (q != null && q.ack_ok && q.has_frags() && q.region.size() >= 2 * q.block_bytes) begin
        x = q;
        break;
      end
    end
    vf_setup_cut(x, 12, done);
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 2, 1000000);
    vf_own_case("SETUP header alone of the next epoch", int'(BURST_SETUP), 1, 0, done);

    // A case that failed leaves the two ends in different epochs, so the drain would only time out
    if (bnh_log::errors != 0) begin
      bnh_log::info($sformatf("%0d of 6 cases done, %0d errors: drain skipped", done, bnh_log::errors));
      return;
    end
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "hdr_own_section");
    drain();
    env.apb[SIDE_B].bnh_stats();
    check_counters();
    rxq_summary();
    expect_true(done == 6, "cases", "6 cut cases", $sformatf("%0d", done));
  endtask

  // A DATA burst of A whose header beat carries bb_rx_last, in adaptive RS(255,239) with clean
  // bursts around it. It counts as cut off, with no failed codeword, no correction and no
  // adaptation step: the row stays where clean bursts keep it.
  task t_no_region_burst();
    int ids[$] = '{int'(CNT_TRUNC_RX), int'(CNT_CW_FAILED), int'(CNT_CW_CORRECTED), int'(CNT_SYM_CORRECTED),
                   int'(CNT_BURST_RX), int'(CNT_FHDR_FAIL), int'(CNT_CRC_FAIL)};
    int done;
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    reset_all();
    configure_both(FEC_ADAPTIVE);
    // Adaptive from RS(255,239); no row moves down within the test, and one failed codeword or a
    // failed section in a burst would move B up
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h21);
      env.apb[s].write(REG_LA_SHIFT, 0);
      env.apb[s].write(REG_LA_FAIL_LIMIT, 32'h0800);
      env.apb[s].bnh_la_table(0, 0.0, 0.0, 255);
      env.apb[s].bnh_la_table(1, 0.25, 0.05, 255);
      env.apb[s].bnh_la_table(2, 1.0, 0.5, 255);
      env.apb[s].bnh_la_table(3, 3.0, 2.5, 255);
    end
    link_up_both();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 3, 1000000);

    for (int k = 0; k < 3 && !env.stop_requested; k++) begin
      string tag;
      bnh_burst_rec rec;
      bnh_parsed pb;
      bnh_parsed pn;
      longint c0[$];
      longint c1[$];
      longint parsed_a;
      longint parsed_b;
      bit [31:0] status0;
      bit [31:0] status1;
      tag = $sformatf("header alone %0d", k);

      // B's counters during its own burst, before A's next burst, which is the one armed here
      wait_burst_start(SIDE_B);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = 1;
      env.ch.trunc_with_last[SIDE_A] = 1;
      vf_counters(SIDE_B, ids, c0);
      env.apb[SIDE_B].read(REG_STATUS, status0);
      expect_true(env.ch.trunc_beats[SIDE_A] == 1, {tag, " counters"}, "read before A's next burst", "too late");
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      vf_counters(SIDE_B, ids, c1);
      env.apb[SIDE_B].read(REG_STATUS, status1);
      if (rec.rx_beats != 1 || pb == null) begin
        bnh_log::info($sformatf("%s: burst %0d not cut to its header, tried again", tag, rec.index));
        continue;
      end
      bnh_log::info($sformatf("%s: burst %0d (mode %0d) reached B as its header beat alone; B asks for %0d, STATUS %08h to %08h, counters cut off %0d, codewords failed %0d, corrected %0d, symbols %0d, heard %0d, fragment headers failed %0d, fragments failed %0d",
                              tag, rec.index, rec.mode, pb.hdr.req_mode, status0, status1, c1[0] - c0[0],
                              c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4], c1[5] - c0[5],
                              c1[6] - c0[6]));
      audit_eq({tag, " B bursts cut off"}, 1, c1[0] - c0[0]);
      audit_eq({tag, " B codewords failed"}, 0, c1[1] - c0[1]);
      audit_eq({tag, " B codewords corrected"}, 0, c1[2] - c0[2]);
      audit_eq({tag, " B symbols corrected"}, 0, c1[3] - c0[3]);
      audit_eq({tag, " B bursts heard"}, 1, c1[4] - c0[4]);
      audit_eq({tag, " B fragment headers failed"}, 0, c1[5] - c0[5]);
      audit_eq({tag, " B fragments failed"}, 0, c1[6] - c0[6]);
      expect_true(pb.hdr.req_mode == status0[21:20], {tag, " request"},
                  $sformatf("B requests mode %0d, as before", status0[21:20]), $sformatf("%0d", pb.hdr.req_mode));
      expect_true(status1[21:20] == status0[21:20], {tag, " STATUS"},
                  $sformatf("B's mode requested %0d, as before", status0[21:20]), $sformatf("%0d", status1[21:20]));
      expect_true(int'(status1[19:18]) == rec.mode, {tag, " STATUS"},
                  $sformatf("B's last header mode %0d", rec.mode), $sformatf("%0d", status1[19:18]));

      // A keeps its mode on its next data burst
      parsed_a = env.bursts_parsed[SIDE_A];
      wait_parsed(SIDE_A, parsed_a, 400000, pn);
      expect_true(pn != null && (!pn.has_frags() || pn.mode == int'(status0[21:20])), {tag, " A after"},
                  $sformatf("data burst in mode %0d", status0[21:20]), $sformatf("mode %0d", pn == null ? -1 : pn.mode));
      done++;
    end
    stop_traffic();
    drain();
    check_counters();
    expect_true(done == 3, "cases", "3 header-alone bursts", $sformatf("%0d", done));
  endtask

  // Copies of a burst heard while the receiver builds its next section, timed from the burst's last
  // beat over a sweep of gaps, with FEC off so that the copy's first verdicts come within a few
  // beats. Spoilt fragments leave holes that the copy fills, so its verdicts set bits inside
  // [base, end) while the builder reads them. Every section is compared byte for byte.
  task t_bitmap_read_meet();
    int rounds;
    int gap_next[2];
    int gap_top;
    longint nospace;
    bnh_ack_dir x;
    burst_max = 6 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    bring_up(0);
    rxq_slow_timeouts();
    flush_idle_both(16);
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();
    rxq_gap_lo = 30 * num_classes;
    rxq_gap_hi = 60 * num_classes;
    rxq_traffic();
    wait_data_bursts(SIDE_A, 2, 1000000);
    wait_data_bursts(SIDE_B, 2, 1000000);
    for (int s = 0; s < 2; s++) env.arq[s].stream_check = 0;
    for (int s = 0; s < 2; s++) env.ch.spoil_pct[s] = 20;

    // Gaps 0 to gap_top one by one on each side. Every fourth burst goes without a copy, so that
    // holes stay for the sections that follow it and for resends.
    gap_top = 95;
    rounds = (gap_top + 1) * 4 / 3;
    for (int b = 0; b < rounds && !env.stop_requested; b++) begin
      for (int s = 0; s < 2; s++)
        if (b % 4 == 3) env.ch.replay_gap[s] = -1;
        else begin
          env.ch.replay_gap[s] = gap_next[s];
          gap_next[s] = (gap_next[s] + 1) % (gap_top + 1);
        end
      wait_burst_start(SIDE_A);
      wait_burst_start(SIDE_B);
    end
    for (int s = 0; s < 2; s++) begin
      env.ch.replay_gap[s] = -1;
      env.ch.spoil_pct[s] = 0;
    end
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "bitmap_read_meet");
    drain();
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
      bnh_log::info($sformatf("%s copies sent %0d", dir, env.ch.replays_sent[s]));
      rxq_expect_sections(s, 40, dir);
      expect_true(x.form_exact[1] + x.form_exact[2] > 0, {dir, " holes"}, "a BITMAP or RANGES section compared",
                  "only ALL");
      expect_true(x.replays_applied >= 40, {dir, " replays"}, "at least 40 copies heard during a build",
                  $sformatf("%0d", x.replays_applied));
      rxq_counter(1 - s, RXQ_CNT_NOSPACE, nospace);
      expect_true(nospace == 0, {dir, " room"}, "no fragment dropped without room", $sformatf("%0d", nospace));
    end
  endtask

  // Class 1 of B's egress held back for long stretches while A sends it short flushed fragments
  // back to back and classes 0, 2 and 3 keep flowing. Each release lets the held fragments finish
  // one after another, at full rate or under random ready, while class 1's completions queue up.
  task t_cq_full_other_class();
    int cls;
    exp_timeouts = '{0, 0};
    raw_mbps = 160000;
    burst_max = 64 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    cls = 1;
    if (num_classes < 3) begin
      bnh_log::error("build", "at least three classes, so that class 1 is not the last", $sformatf("%0d", num_classes));
      return;
    end
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    bring_up(0);
    corner_checks();
    flush_idle_both(8);
    egress_ready(100);
    set_gaps(SIDE_A, 12, 16);
    for (int c = 0; c < num_classes; c++)
      if (c != cls) begin
        env.src[SIDE_A][c].gap_min = 300;
        env.src[SIDE_A][c].gap_max = 400;
      end
    for (int i = 0; i < 6000; i++) begin
      env.src[SIDE_A][cls].directed.push_back(frame_for_payload((i % 16 == 15) ? 1500 : 60));
      if (i < 600)
        for (int c = 0; c < num_classes; c++)
          if (c != cls) env.src[SIDE_A][c].directed.push_back(frame_for_payload(200 + 37 * ((i + c) % 40)));
    end
    wait_data_bursts(SIDE_A, 2, 2000000);
    for (int round = 0; round < 6 && !env.stop_requested; round++) begin
      longint held;
      longint others;
      // A beat offered in the cycle tready falls still goes through
      env.snk[SIDE_B][cls].ready_pct = 0;
      cycles(2);
      held = env.snk[SIDE_B][cls].beats;
      others = 0;
      for (int c = 0; c < num_classes; c++) if (c != cls) others -= env.snk[SIDE_B][c].beats;
      cycles(25000);
      for (int c = 0; c < num_classes; c++) if (c != cls) others += env.snk[SIDE_B][c].beats;
      expect_true(env.snk[SIDE_B][cls].beats == held, "hold", $sformatf("no class %0d beat while held", cls),
                  $sformatf("%0d", env.snk[SIDE_B][cls].beats - held));
      expect_true(others > 0, "others", "other classes delivered while class 1 is held", "none");
      bnh_log::info($sformatf("round %0d: class %0d held for 25000 cycles, %0d beats of the other classes meanwhile",
                              round, cls, others));
      // Released at full rate on even rounds and at random on odd ones
      env.snk[SIDE_B][cls].ready_pct = (round % 2 == 0) ? 100 : 50;
      cycles(10000);
    end
    env.snk[SIDE_B][cls].ready_pct = 100;
    drain();

    // At rest every slot was delivered, so B's freed counts equal the blocks sent in each class
    env.ackp.freed_final = 1;
    for (int i = 0; i < 3; i++) begin
      wait_burst_start(SIDE_A);
      wait_burst_start(SIDE_B);
    end
    cycles(5000);
    env.ackp.freed_final = 0;
    check_counters();
    rxq_summary();
    expect_true(env.ackp.d[SIDE_A].freed_exact >= 4 * num_classes, "A->B freed", "freed counts compared at rest",
                $sformatf("%0d", env.ackp.d[SIDE_A].freed_exact));
    rxq_expect_sections(SIDE_A, 50, "A->B");
    for (int c = 0; c < num_classes; c++)
      bnh_log::info($sformatf("B egress class %0d: %0d frames, %0d beats", c, env.snk[SIDE_B][c].frames,
                              env.snk[SIDE_B][c].beats));
  endtask

  // Tests of this group, dispatched by name
  task run_verif(output bit found);
    found = 1;
    case (name)
      "hdr_own_section": t_hdr_own_section();
      "no_region_burst": t_no_region_burst();
      "bitmap_read_meet": t_bitmap_read_meet();
      "cq_full_other_class": t_cq_full_other_class();
      default: found = 0;
    endcase
  endtask
