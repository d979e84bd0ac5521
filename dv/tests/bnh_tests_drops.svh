  // LINK-DOWN DROP COUNTERS

  // The per-class link-down drop counters at reset, read-only, and the end of the counter block
  task t_ldn_drop_regs();
    reset_all();
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 4; c++) begin
        env.apb[s].write(REG_CNT_LO + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 32'hFFFFFFFF);
        env.apb[s].write(REG_CNT_HI + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 32'hFFFFFFFF);
        env.apb[s].read_expect(REG_CNT_LO + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 0);
        env.apb[s].read_expect(REG_CNT_HI + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 0);
      end
      env.apb[s].read_expect(REG_CNT_LO + 12'(8 * NUM_CNT), 0);
      env.apb[s].read_expect(REG_CNT_HI + 12'(8 * NUM_CNT), 0);
      env.apb[s].read_expect(12'hFFC, 0);
      env.apb[s].read_expect(REG_SCRATCH, 0);
    end
  endtask

  // LINK-DOWN WHILE AN ACK SECTION IS APPLIED

  // Seqs of the closing epoch from the oldest unresolved one at A, in order: class, left out of any
  // count (resolved by an earlier section or SKIP pending), resolved by the released section
  int ad_cls[$];
  bit ad_out[$];
  bit ad_new[$];
  int ad_oldest;
  bit ad_kill;  // block 0 of every burst of B destroyed, so A takes none of its sections
  bit ad_stop;
  longint ad_read[4];  // A's link-down drop counters at the last read

  // Counts per class when the link-down ends the pass after its first split seqs
  function void ad_drops_at(int split, output longint n[4]);
    foreach (n[c]) n[c] = 0;
    foreach (ad_cls[i])
      if (!ad_out[i] && (i >= split || !ad_new[i])) n[ad_cls[i]]++;
  endfunction

  function bit ad_same(longint a[4], longint b[4]);
    foreach (a[c]) if (a[c] != b[c]) return 0;
    return 1;
  endfunction

  // What A holds at its link-down: the sent seqs from the oldest unresolved one to the next seq
  function void ad_record(bnh_parsed prev, bnh_parsed rel);
    bnh_arq_dir m;
    int span;
    m = env.arq[SIDE_A];
    ad_oldest = (prev != null) ? prev.ack_base : 0;
    ad_cls.delete();
    ad_out.delete();
    ad_new.delete();
    span = seq_diff(m.next_seq, ad_oldest);
    for (int i = 0; i < span; i++) begin
      int x;
      x = (ad_oldest + i) & 'hFFFF;
      if (!m.sent.exists(x)) begin
        bnh_log::error("seqs of the epoch", $sformatf("seq %0d sent", x), "not on air");
        continue;
      end
      ad_cls.push_back(int'(m.sent[x].h.cls));
      ad_out.push_back((prev != null && prev.is_resolved(x)) || m.sent[x].skipped);
      ad_new.push_back(rel.is_resolved(x));
    end
  endfunction

  // Reads A's counters once the next epoch has sent a fragment, when the counts of the last
  // link-down are complete. Outcome: 0 the pass had not begun, 1 cut short, 2 complete.
  task ad_judge(int round, output int outcome);
    longint now[4];
    longint seen[4];
    longint lower[4];
    longint upper[4];
    longint n[4];
    longint total;
    int first_split;
    int last_split;
    int aligned_split;
    string tag;
    tag = $sformatf("round %0d", round);
    for (int c = 0; c < 4; c++) begin
      env.apb[SIDE_A].read_counter(CNT_LDN_DROP_C0 + c, now[c]);
      seen[c] = now[c] - ad_read[c];
      ad_read[c] = now[c];
    end
    ad_drops_at(0, upper);
    ad_drops_at(ad_cls.size(), lower);
    first_split = -1;
    last_split = -1;
    aligned_split = -1;
    for (int split = 0; split <= ad_cls.size(); split++) begin
      ad_drops_at(split, n);
      if (!ad_same(n, seen)) continue;
      if (first_split < 0) first_split = split;
      last_split = split;
      if (split % 64 == 0 && aligned_split < 0) aligned_split = split;
    end
    total = 0;
    for (int c = 0; c < 4; c++) begin
      total += seen[c];
      expect_true(seen[c] >= lower[c] && seen[c] <= upper[c], $sformatf("%s class %0d link-down drops", tag, c),
                  $sformatf("%0d to %0d", lower[c], upper[c]), $sformatf("%0d", seen[c]));
    end
    expect_true(!ad_same(upper, lower), {tag, " section"}, "resolves seqs that A holds", "none");
    if (ad_same(seen, upper)) outcome = 0;
    else if (ad_same(seen, lower)) outcome = 2;
    else outcome = 1;
    bnh_log::info($sformatf(
                  "%s: link-down drops %0d/%0d/%0d/%0d, %0d if the pass had not begun, %0d if complete; seqs %0d to %0d, split %0d to %0d of %0d seqs (%s)",
                  tag, seen[0], seen[1], seen[2], seen[3], upper[0] + upper[1] + upper[2] + upper[3],
                  lower[0] + lower[1] + lower[2] + lower[3], ad_oldest, (ad_oldest + ad_cls.size() - 1) & 'hFFFF,
                  first_split, last_split, ad_cls.size(),
                  outcome == 0 ? "pass not begun" : (outcome == 1 ? "pass cut short" : "pass complete")));

    // Each seq counts once, as acknowledged or dropped: the seqs before one point of the pass
    // follow the released section, and those after it the section taken before
    expect_true(first_split >= 0, {tag, " split"}, "the counts of every class fit one point of the pass",
                $sformatf("%0d/%0d/%0d/%0d", seen[0], seen[1], seen[2], seen[3]));
    if (outcome == 1) begin
      expect_true(aligned_split >= 0, {tag, " split"}, "a multiple of 64 seqs from the oldest",
                  $sformatf("seqs %0d to %0d", first_split, last_split));
      for (int c = 0; c < num_classes; c++) begin
        longint sent;
        sent = 0;
        foreach (ad_cls[i]) if (ad_cls[i] == c && !ad_out[i]) sent++;
        bnh_log::info($sformatf("%s class %0d: %0d seqs awaiting the section, %0d acknowledged, %0d dropped, of which %0d resolved by the section",
                                tag, c, sent, sent - seen[c], seen[c], seen[c] - lower[c]));
      end
    end
  endtask

  // A sends hundreds to thousands of 256 B fragments while every section of B is destroyed, so A
  // takes none. Once B has delivered every frame, B's next section resolves them all at once, and
  // A's LINK_EN is cleared at an offset from that burst's start. The offset is searched across
  // rounds until the link-down lands while A applies the section. Every frame must arrive whole.
  task t_ldn_during_ack_apply();
    int per_class;
    int rounds;
    int max_rounds;
    int outcome;
    int d;
    int lo;
    int hi;
    int step;
    int near;
    int offs[7] = '{0, 1, -1, 2, -2, 3, -3};
    bit reached;
    longint t0;
    longint frags_before;
    bit [31:0] st;
    link_stable = 0;
    exp_timeouts = '{0, 0};
    frag = 256;
    lifetime_us = 60000;
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 256 * 1024 : 64 * 1024;
    max_rounds = 24;
    bring_up(2);
    egress_ready(100);
    per_class = (env.buf_bytes / 256 - 32) / num_classes;
    if (per_class > 500) per_class = 500;
    ad_stop = 0;
    fork
      while (!ad_stop) begin
        if (ad_kill && env.ch.kill_block_next[SIDE_B] < 0) env.ch.kill_block_next[SIDE_B] = 0;
        cycles(1);
      end
    join_none

    lo = int'(env.ch.preamble_cycles);
    hi = -1;
    step = 256;
    near = 0;
    d = int'(env.ch.preamble_cycles) + (1 + 4 * env.irs_depth) * 3 / 2 + 128;
    reached = 0;
    rounds = 0;
    for (int round = 0; !env.stop_requested; round++) begin
      bnh_burst_rec rel;
      bnh_parsed prev;
      bnh_parsed p;
      int old_epoch;
      longint t_clear;

      // Frames of about per_class fragments on each class, sent while B's sections are lost
      ad_kill = 1;
      frags_before = env.arq[SIDE_A].new_frags;
      for (int c = 0; c < num_classes; c++) begin
        int bytes;
        bytes = 0;
        forever begin
          bnh_frame f;
          int len;
          len = 100 + $urandom_range(2900);
          if (bytes + len + 4 > (per_class - 1) * 256) break;
          f = new();
          f.fill(len, 0);
          env.src[SIDE_A][c].directed.push_back(f);
          bytes += len + 4;
        end
      end

      // The last link-down's counts, once the new epoch has sent a fragment
      if (round > 0) begin
        t0 = bnh_log::cycle;
        while (env.arq[SIDE_A].new_frags == frags_before && bnh_log::cycle - t0 < 400000 && !env.stop_requested)
          cycles(10);
        ad_judge(round - 1, outcome);
        if (outcome == 1) reached = 1;
        if (reached || round == max_rounds) begin
          ad_kill = 0;
          env.ch.kill_block_next[SIDE_B] = -1;
          break;
        end
        if (outcome == 0 && d > lo) lo = d;
        if (outcome == 2 && (hi < 0 || d < hi)) hi = d;
        if (hi < 0) begin
          d = lo + step;
          step *= 2;
        end else if (hi - lo > 3) d = (lo + hi) / 2;
        else d = (lo + hi) / 2 + offs[near++ % 7];
      end

      // Every frame delivered at B, so B's next section resolves every seq sent
      t0 = bnh_log::cycle;
      while ((sources_busy() || env.sb.pending(SIDE_A) != 0) && bnh_log::cycle - t0 < 2000000 && !env.stop_requested)
        cycles(10);
      expect_true(env.sb.pending(SIDE_A) == 0, $sformatf("round %0d delivery", round),
                  "every frame of A delivered at B", $sformatf("%0d pending", env.sb.pending(SIDE_A)));
      expect_true(env.arq[SIDE_A].resent == 0 && env.arq[SIDE_A].skips == 0, $sformatf("round %0d resends", round),
                  "none, A took no section that showed a seq missing",
                  $sformatf("%0d resent, %0d SKIPs", env.arq[SIDE_A].resent, env.arq[SIDE_A].skips));

      // B's next burst goes through, and A's LINK_EN is cleared d cycles after it starts
      prev = env.arq[SIDE_A].heard_valid ? env.arq[SIDE_A].heard : null;
      ad_kill = 0;
      env.ch.kill_block_next[SIDE_B] = -1;
      do wait_burst_start(SIDE_B);
      while (env.ch.cur[SIDE_B] != null && env.ch.cur[SIDE_B].killed_block >= 0 && !env.stop_requested);
      rel = env.ch.cur[SIDE_B];
      if (rel == null) break;
      env.apb[SIDE_A].read(REG_STATUS, st);
      old_epoch = int'(st[15:8]);
      while (bnh_log::cycle < rel.t_start + d && !env.stop_requested) cycles(1);
      t_clear = bnh_log::cycle;
      env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
      while ((env.last_parsed[SIDE_B] == null || env.last_parsed[SIDE_B].rec != rel) && !env.stop_requested)
        cycles(1);
      p = env.last_parsed[SIDE_B];
      expect_true(env.arq[SIDE_A].heard_valid && env.arq[SIDE_A].heard == p, $sformatf("round %0d section", round),
                  "the released section surely reaches A", "in doubt");
      ad_record(prev, p);
      bnh_log::info($sformatf(
                    "round %0d: B's burst %0d starts at %0d and ends at %0d, section base %0d end %0d; LINK_EN cleared at A from cycle %0d (offset %0d, bounds %0d to %0d); %0d seqs from %0d",
                    round, rel.index, rel.t_start, rel.t_end, p.ack_base, p.ack_end, t_clear, d, lo, hi, ad_cls.size(),
                    ad_oldest));
      rounds++;

      // Relink once the air is quiet: A's SETUP restarts B
      ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
      frags_before = env.arq[SIDE_A].new_frags;
      env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
      ev_wait_up($sformatf("round %0d", round), 400000, old_epoch);
    end

    expect_true(reached, "link-down during the pass", "reached within the rounds",
                $sformatf("not reached in %0d rounds", rounds));
    drain();
    ad_stop = 1;
    check_counters();
    audit_eq("A link-downs", rounds, env.apb[SIDE_A].cnt[CNT_LINK_DOWN]);
    audit_eq("B link-downs", rounds, env.apb[SIDE_B].cnt[CNT_LINK_DOWN]);
    audit_eq("B restarts", rounds, env.apb[SIDE_B].cnt[CNT_RESTART]);
    for (int c = 0; c < 4; c++) begin
      audit_eq($sformatf("A link-down drops of class %0d", c), ad_read[c], env.apb[SIDE_A].cnt[CNT_LDN_DROP_C0+c]);
      audit_eq($sformatf("B drops of class %0d", c), 0, env.apb[SIDE_B].cnt[CNT_DROP_C0+c]);
    end
    audit_eq("A sent fragments expired", 0, env.apb[SIDE_A].cnt[CNT_FRAG_EXPIRED]);
    audit_eq("A unsent fragments expired", 0, env.apb[SIDE_A].cnt[CNT_UNSENT_EXPIRED]);
    expect_true(!env.arq[SIDE_A].link_drop_unsure, "sections", "every section known taken or not",
                "one A may or may not have taken");
  endtask

  // Tests of this group, dispatched by name
  task run_drops(output bit found);
    found = 1;
    case (name)
      "ldn_drop_regs": t_ldn_drop_regs();
      "ldn_during_ack_apply": t_ldn_during_ack_apply();
      default: found = 0;
    endcase
  endtask
