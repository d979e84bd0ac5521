  // LINK-DOWN AT THE ANSWER'S DECISION

  // Sent fragments of the closing epoch of class c that a sender drops at its link-down when sec
  // is the last section it took: new fragments not resolved by sec and not skipped
  function longint ld_drops(int dir, int c, bnh_parsed sec);
    longint n;
    n = 0;
    foreach (env.arq[dir].link_seq[i]) begin
      int seq;
      seq = env.arq[dir].link_seq[i];
      if (env.arq[dir].link_cls[i] != c) continue;
      if (sec != null && sec.is_resolved(seq)) continue;
      if (env.arq[dir].sent.exists(seq) && env.arq[dir].sent[seq].skipped) continue;
      n++;
    end
    return n;
  endfunction

  // The last two DATA or ACK_REQ bursts of B in the epoch, as parsed
  function void ld_last_sections(int epoch, output bnh_parsed last, output bnh_parsed prev);
    last = null;
    prev = null;
    for (int i = env.parsed_q[SIDE_B].size() - 1; i >= 0 && prev == null; i--) begin
      bnh_parsed p;
      p = env.parsed_q[SIDE_B][i];
      if (!p.ok || int'(p.hdr.epoch) != epoch) continue;
      if (p.hdr.btype != BURST_DATA && p.hdr.btype != BURST_ACK_REQ) continue;
      if (last == null) last = p;
      else prev = p;
    end
  endfunction

  // ACK_REQ bursts of B from burst index first on
  function int ld_ack_reqs(int first);
    int n;
    n = 0;
    for (int i = first; i < env.parsed_q[SIDE_B].size(); i++)
      if (env.parsed_q[SIDE_B][i].ok && env.parsed_q[SIDE_B][i].hdr.btype == BURST_ACK_REQ) n++;
    return n;
  endfunction

  // One round: A's LINK_EN is cleared offset cycles after the last beat of a burst of B reaches A,
  // around the cycle at which A decides its answer. A either sends that answer whole and then goes
  // down, or goes down at once and sends nothing. With silent set, A stays down until B goes down
  // by its own timeouts, else LINK_EN is set again at once and B restarts on A's SETUP.
  task ld_round(int offset, bit silent, string tag, ref int sent_whole, ref int down_at_once, ref int pending);
    bnh_burst_rec rec;
    bnh_burst_rec answer;
    bnh_parsed last;
    bnh_parsed prev;
    bnh_parsed p;
    bit [31:0] st;
    int epoch;
    int first_a;
    int first_b;
    int state;
    longint t_rx;
    longint t_issue;
    longint t_done;
    longint drops0[4];
    longint drops1[4];
    longint lower[4];
    longint upper[4];
    longint downs0[2];
    longint downs1[2];
    longint restarts0;
    longint restarts1;
    longint t0;

    env.apb[SIDE_A].read(REG_STATUS, st);
    epoch = int'(st[15:8]);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read_counter(CNT_LINK_DOWN, downs0[s]);
      env.apb[s].write(REG_IRQ_STATUS, 32'h3);
    end
    env.apb[SIDE_B].read_counter(CNT_RESTART, restarts0);
    for (int c = 0; c < num_classes; c++) env.apb[SIDE_A].read_counter(CNT_LDN_DROP_C0 + c, drops0[c]);

    // The end of a burst of B at A, and the clear issued offset cycles later
    wait_burst_start(SIDE_B);
    rec = env.ch.cur[SIDE_B];
    while (env.ch.last_rx_end[SIDE_A] < rec.t_start && !env.stop_requested) cycles(1);
    t_rx = env.ch.last_rx_end[SIDE_A];
    while (bnh_log::cycle < t_rx + offset && !env.stop_requested) cycles(1);
    first_a = env.ch.bursts[SIDE_A];
    if (env.arq[SIDE_A].missing.size() != 0) pending++;
    bnh_log::info($sformatf("%s: burst %0d of B (%0d beats) ended at A at cycle %0d; A owes %0d resends", tag, rec.index,
                            rec.beats.size(), t_rx, env.arq[SIDE_A].missing.size()));
    t_issue = bnh_log::cycle;
    answer = (env.ch.state[SIDE_A] != 0) ? env.ch.cur[SIDE_A] : null;
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    t_done = bnh_log::cycle;

    // An answer already decided goes out whole; none other follows
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 1600 && !env.stop_requested) begin
      if (env.ch.bursts[SIDE_A] != first_a && answer == null) answer = env.ch.cur[SIDE_A];
      if (answer != null && env.ch.last_done[SIDE_A] == answer) break;
      cycles(1);
    end
    if (answer != null) begin
      while (env.ch.last_done[SIDE_A] != answer && !env.stop_requested) cycles(1);
      sent_whole++;
    end else down_at_once++;

    // Fragments dropped at the link-down, counted before B's next section can end
    ld_last_sections(epoch, last, prev);
    for (int c = 0; c < num_classes; c++) begin
      lower[c] = ld_drops(SIDE_A, c, last);
      upper[c] = ld_drops(SIDE_A, c, prev);
    end
    env.arq[SIDE_A].link_drop_count();
    bnh_log::info($sformatf("%s: clear issued %0d cycles after B's last beat, done after %0d more; %s", tag, t_issue - t_rx,
                            t_done - t_issue, answer == null ? "A went down at once" :
                            $sformatf("A's burst %0d of %0d beats from cycle %0d", answer.index, answer.beats.size(),
                                      answer.t_start)));
    // A clear done before the turnaround has passed landed before the decision, so nothing goes out
    if (t_done + 2 < t_rx + env.ch.turnaround_cycles)
      expect_true(answer == null, {tag, " A after a clear done before its turnaround ended"}, "no burst",
                  $sformatf("burst %0d from cycle %0d", answer == null ? -1 : answer.index,
                            answer == null ? -1 : answer.t_start));
    if (answer != null) begin
      expect_true(!answer.cut, {tag, " A's decided burst"}, "sent up to bb_tx_last", "cut");
      p = env.last_parsed[SIDE_A];
      if (p == null || p.rec != answer) bnh_log::error({tag, " A's decided burst"}, "parsed", "not parsed");
      else begin
        expect_true(p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ, {tag, " A's decided burst"},
                    "DATA or ACK_REQ", $sformatf("type %0d", p.hdr.btype));
        audit_eq({tag, " A's decided burst epoch"}, epoch, int'(p.hdr.epoch));
      end
    end
    first_a = env.ch.bursts[SIDE_A];
    cycles(64);
    env.apb[SIDE_A].link_state(state);
    audit_eq({tag, " A link state after the clear"}, 0, state);

    if (silent) begin
      first_b = env.parsed_q[SIDE_B].size();
      t0 = bnh_log::cycle;
      state = 2;
      while (state != 0 && bnh_log::cycle - t0 < 8 * env.apb[SIDE_B].t_resp && !env.stop_requested) begin
        cycles(500);
        env.apb[SIDE_B].link_state(state);
      end
      audit_eq({tag, " B link state after its timeouts"}, 0, state);
      audit_eq({tag, " A bursts while down"}, 0, env.ch.bursts[SIDE_A] - first_a);
      audit_eq({tag, " B's ACK_REQs before its link-down"}, 3, ld_ack_reqs(first_b));
    end

    // LINK_EN is set again once B has answered, so that the SETUP cannot meet B's answer
    ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
    first_a = env.ch.bursts[SIDE_A];
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));

    // A's next burst is the SETUP of the next epoch, and both ends come up in it
    lr_burst_at(SIDE_A, first_a, 4 * env.apb[SIDE_A].t_init + 20000, p);
    if (p == null) bnh_log::error({tag, " A's next burst"}, "a SETUP", "none");
    else begin
      audit_eq({tag, " A's next burst type"}, int'(BURST_SETUP), int'(p.hdr.btype));
      audit_eq({tag, " A's next burst epoch"}, (epoch + 1) & 'hFF, int'(p.hdr.epoch));
    end
    ev_wait_up(tag, 8 * env.apb[SIDE_A].t_init + 200000, epoch);

    // Counts complete once the next epoch has sent a fragment
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 400000);
    for (int c = 0; c < num_classes; c++) begin
      env.apb[SIDE_A].read_counter(CNT_LDN_DROP_C0 + c, drops1[c]);
      bnh_log::info($sformatf("%s: A class %0d dropped %0d sent fragments at its link-down, %0d to %0d by the sections taken",
                              tag, c, drops1[c] - drops0[c], lower[c], upper[c]));
      expect_true(drops1[c] - drops0[c] >= lower[c] && drops1[c] - drops0[c] <= upper[c],
                  $sformatf("%s A class %0d link-down drops", tag, c),
                  $sformatf("%0d to %0d", lower[c], upper[c]), $sformatf("%0d", drops1[c] - drops0[c]));
    end
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read_counter(CNT_LINK_DOWN, downs1[s]);
      audit_eq($sformatf("%s %s link-downs", tag, s ? "B" : "A"), 1, downs1[s] - downs0[s]);
      env.apb[s].read(REG_IRQ_STATUS, st);
      expect_true(st[1:0] == 2'b11, $sformatf("%s %s IRQ_STATUS", tag, s ? "B" : "A"), "link-down and link-up bits set",
                  $sformatf("%03h", st));
    end
    env.apb[SIDE_B].read_counter(CNT_RESTART, restarts1);
    audit_eq({tag, " B restarts"}, silent ? 0 : 1, restarts1 - restarts0);
  endtask

  // FEC off with spoilt payload CRCs both ways, so that both senders owe resends at every
  // exchange. A's LINK_EN is cleared at a sweep of offsets from the end of B's burst, across B's
  // section build and A's decision of its answer. Every fourth round leaves A down until B has
  // gone down by TRIES timeouts.
  task t_ldn_decision();
    int offsets[$];
    int rounds;
    int sent_whole;
    int down_at_once;
    int pending;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = 8 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    preamble_ns = 200;
    turnaround_ns = 200;
    env.keep_parsed = 1;
    for (int d = 0; d < 2; d++) begin
      env.arq[d].link_track = 1;
      env.arq[d].sb = env.sb;
      env.sb.lossy[d] = 1;
    end
    env.sb.defer = 1;
    bring_up(0);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_TRIES, 4);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 2000, 0, 10);
    traffic(SIDE_B, 1000000, 64, 2000, 0, 10);
    env.ch.spoil_pct[SIDE_A] = 30;
    env.ch.spoil_pct[SIDE_B] = 30;
    wait_data_bursts(SIDE_A, 3, 400000);

    // Coarse steps over B's section build, then single cycles across the decision, which the
    // minimum build took between 66 and 69 cycles after B's last beat (200 ns turnaround)
    for (int off = 0; off < 48; off += 10) offsets.push_back(off);
    for (int off = 48; off < 62; off += 5) offsets.push_back(off);
    for (int off = 62; off <= 74; off++) offsets.push_back(off);
    for (int off = 80; off <= 104; off += 8) offsets.push_back(off);
    rounds = offsets.size();
    foreach (offsets[k]) begin
      if (env.stop_requested) break;
      ld_round(offsets[k], k % 4 == 3, $sformatf("round %0d at +%0d", k, offsets[k]), sent_whole, down_at_once,
               pending);
    end
    bnh_log::info($sformatf("LINK_EN cleared in %0d rounds: A's answer sent whole %0d times, down at once %0d times, resends owed at %0d clears",
                            rounds, sent_whole, down_at_once, pending));
    expect_true(sent_whole > 0 && down_at_once > 0, "decision sweep", "both outcomes reached",
                $sformatf("%0d sent whole, %0d down at once", sent_whole, down_at_once));
    expect_true(2 * pending >= rounds, "decision sweep", "resends owed at half the clears or more",
                $sformatf("%0d of %0d", pending, rounds));

    // Traffic resumes and drains clean
    env.ch.spoil_pct[SIDE_A] = 0;
    env.ch.spoil_pct[SIDE_B] = 0;
    stop_traffic();
    traffic(SIDE_A, 10, 64, 2000);
    traffic(SIDE_B, 10, 64, 2000);
    drain();
    env.sb.judge_deferred();
    check_counters();
    for (int c = 0; c < 4; c++)
      audit_eq($sformatf("B class %0d fragments dropped at link-downs", c), env.arq[SIDE_B].link_dropped[c],
               env.apb[SIDE_B].cnt[CNT_LDN_DROP_C0+c]);
    for (int s = 0; s < 2; s++)
      audit_eq($sformatf("%s SETUPs sent", s ? "B" : "A"), env.setups_sent[s], env.apb[s].cnt[CNT_SETUP_TX]);
  endtask

  // Tests of this group, dispatched by name
  task run_ldn_decision(output bit found);
    found = 1;
    case (name)
      "ldn_decision": t_ldn_decision();
      default: found = 0;
    endcase
  endtask
