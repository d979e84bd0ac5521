  // REGISTER WRITES DURING TRAFFIC

  // Waits for the end of a burst of B at A and then until offset cycles after it
  task lv_after_b(int offset);
    bnh_burst_rec rec;
    longint t_rx;
    wait_burst_start(SIDE_B);
    rec = env.ch.cur[SIDE_B];
    while (env.ch.last_rx_end[SIDE_A] < rec.t_start && !env.stop_requested) cycles(1);
    t_rx = env.ch.last_rx_end[SIDE_A];
    while (bnh_log::cycle < t_rx + offset && !env.stop_requested) cycles(1);
  endtask

  // Data bursts of a side that started after cycle t, in order
  function void lv_data_after(int side, longint t, output bnh_parsed q[$]);
    q.delete();
    for (int i = 0; i < env.parsed_q[side].size(); i++)
      if (env.parsed_q[side][i].ok && env.parsed_q[side][i].has_frags() && env.parsed_q[side][i].rec.t_start > t)
        q.push_back(env.parsed_q[side][i]);
  endfunction

  // After a FEC write issued at cycle t, the first data burst of the side that starts may still be
  // in the old mode, which it was planned in, and every later one is in the new mode. Waits for
  // three.
  task lv_mode_after(int side, longint t, int old_mode, int new_mode, string tag);
    bnh_parsed q[$];
    longint t0;
    t0 = bnh_log::cycle;
    do begin
      cycles(200);
      lv_data_after(side, t, q);
    end while (q.size() < 3 && bnh_log::cycle - t0 < 400000 && !env.stop_requested);
    if (q.size() < 3) begin
      bnh_log::error({tag, " data bursts"}, "3 after the write", $sformatf("%0d", q.size()));
      return;
    end
    bnh_log::info($sformatf("%s: %s's data bursts after the write in modes %0d %0d %0d, the first from %0d cycles after its issue",
                            tag, side ? "B" : "A", q[0].mode, q[1].mode, q[2].mode, q[0].rec.t_start - t));
    expect_true(q[0].mode == new_mode || q[0].mode == old_mode, {tag, " first burst after the write"},
                $sformatf("mode %0d or %0d", old_mode, new_mode), $sformatf("%0d", q[0].mode));
    for (int i = 1; i < 3; i++)
      audit_eq($sformatf("%s %s data burst %0d after the write, mode", tag, side ? "B" : "A", i), new_mode, q[i].mode);
  endtask

  // FEC written at A offset cycles after the end of a burst of B at A, across A's decision of its
  // answer, and at B right after
  task lv_fec_write(int offset, bit [31:0] value, int old_mode, int new_mode, string tag,
                    ref int first_old);
    longint t_issue;
    longint t_done[2];
    bnh_parsed q[$];
    env.set_fixed_mode(new_mode);
    for (int d = 0; d < 2; d++) env.arq[d].mode_alt = old_mode;
    lv_after_b(offset);
    t_issue = bnh_log::cycle;
    env.apb[SIDE_A].write(REG_FEC, value);
    t_done[SIDE_A] = bnh_log::cycle;
    env.apb[SIDE_B].write(REG_FEC, value);
    t_done[SIDE_B] = bnh_log::cycle;
    lv_mode_after(SIDE_A, t_issue, old_mode, new_mode, $sformatf("%s at +%0d", tag, offset));
    lv_mode_after(SIDE_B, t_done[SIDE_A], old_mode, new_mode, $sformatf("%s at +%0d", tag, offset));
    lv_data_after(SIDE_A, t_issue, q);
    if (q.size() != 0 && q[0].mode == old_mode && old_mode != new_mode) first_old++;
    for (int d = 0; d < 2; d++) env.arq[d].mode_alt = -1;
    for (int s = 0; s < 2; s++) env.apb[s].read_expect(REG_STATUS, 32'(new_mode << 16), 32'h3_0000);
  endtask

  // Fixed mode changes, adaptation turned off and the HARQ offer, each written at both ends while
  // data flows both ways, the first at A from its decision of the next burst to that burst's
  // bb_tx_first (about 70 and 200 cycles after B's last beat at the minimum build)
  task t_live_fec();
    int modes[13] = '{0, 1, 3, 0, 2, 1, 3, 2, 0, 3, 1, 0, 2};
    int offsets[13] = '{40, 68, 100, 150, 160, 165, 170, 175, 180, 185, 190, 195, 200};
    int first_old;
    int cur;
    bit [31:0] st;
    exp_timeouts = '{0, 0};
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    preamble_ns = 200;
    turnaround_ns = 200;
    env.keep_parsed = 1;
    bring_up(2);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 2000, 0, 10);
    traffic(SIDE_B, 1000000, 64, 2000, 0, 10);
    wait_data_bursts(SIDE_A, 3, 400000);

    // Fixed modes, both ways
    cur = 2;
    first_old = 0;
    foreach (modes[i]) begin
      if (env.stop_requested) break;
      lv_fec_write(offsets[i], 32'((modes[i] << 2) | (modes[i] << 4)), cur, modes[i],
                   $sformatf("fixed mode %0d to %0d", cur, modes[i]), first_old);
      cur = modes[i];
    end
    bnh_log::info($sformatf("fixed mode writes: A's first data burst after the write still in the old mode %0d times of %0d",
                            first_old, $size(modes)));
    expect_true(first_old > 0, "fixed mode sweep", "a data burst after the write still in the old mode",
                "none, the sweep missed the moment the mode is taken");

    // Adaptation on, as the driver turns it on, then off across A's decision
    wait_burst_start(SIDE_A);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'h1 | 32'(cur << 2) | 32'(cur << 4));
    wait_burst_start(SIDE_B);
    env.set_fixed_mode(-1);
    env.set_frag_max(4096);
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 8, 400000);
    begin
      int used;
      used = env.last_parsed[SIDE_A].mode;
      // Fragments packed at the requested length may still go out after the write
      lv_fec_write(182, 32'(1 << 2 | 1 << 4), used, 1, $sformatf("adaptive off from mode %0d", used), first_old);
    end

    // The HARQ offer takes effect only at the next link-up
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'(1 << 2 | 1 << 4 | 1 << FEC_HARQ_BIT));
    begin
      int first;
      first = env.parsed_q[SIDE_A].size();
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 3, 400000);
      for (int s = 0; s < 2; s++) begin
        env.apb[s].read(REG_STATUS, st);
        audit_eq($sformatf("%s STATUS.HARQ after the offer written while linked", s ? "B" : "A"), 0, st[STATUS_HARQ_BIT]);
      end
      for (int s = 0; s < 2; s++)
        for (int i = (s == SIDE_A) ? first : 0; i < env.parsed_q[s].size(); i++)
          if (env.parsed_q[s][i].ok)
            expect_true(env.parsed_q[s][i].hdr.req_len == 0 && env.parsed_q[s][i].hdr.ir_count == 0,
                        $sformatf("%s burst %0d HARQ fields", s ? "B" : "A", i), "req_len and ir_count 0",
                        $sformatf("%0d and %0d", env.parsed_q[s][i].hdr.req_len, env.parsed_q[s][i].hdr.ir_count));
    end

    stop_traffic();
    drain();
    check_counters();
  endtask

  // Fragment length, class enables, TRIES and the response timeout, each written while data flows
  // on the other classes. Run on four classes (small_deep).
  task t_live_link();
    int last;
    int mask;
    bit [31:0] st;
    longint t_issue;
    longint t_new;
    longint timeouts0;
    longint downs0;
    longint t0;
    int first;
    int ack_reqs;
    int state;
    bnh_burst_rec rec;
    bnh_frame f;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = 16 * 1024;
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
    bring_up(2);
    egress_ready(100);
    last = num_classes - 1;
    mask = (1 << num_classes) - 1;
    traffic(SIDE_A, 1000000, 64, 2000, 0, 10, mask & ~(1 << last));
    traffic(SIDE_B, 1000000, 64, 2000, 0, 10, mask & ~(1 << last));
    wait_data_bursts(SIDE_A, 3, 400000);

    // FRAG to 256 B and 4 KiB, then back to 256 B, across A's decision; fragments already packed
    // keep their length, so the model takes the longest until the queues have drained
    env.set_frag_max(4096);
    for (int i = 0; i < 3; i++) begin
      int units;
      units = (i == 1) ? 15 : 0;
      lv_after_b(60 + 20 * i);
      for (int s = 0; s < 2; s++) env.apb[s].write(REG_FRAG, 32'(units));
      for (int s = 0; s < 2; s++) env.apb[s].read_expect(REG_STATUS, 32'(units << 24), 32'h0F00_0000);
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 3, 400000);
    end

    // Class enables: the last class switched off at both ends while the others run, then a frame
    // offered on it at A, which must wait untaken until the class is on again
    if (num_classes > 1) begin
      lv_after_b(70);
      for (int s = 0; s < 2; s++) env.apb[s].write(REG_CLASSES, 32'(mask & ~(1 << last)));
      first = env.parsed_q[SIDE_A].size();
      f = new();
      f.fill(1500, 0);
      env.src[SIDE_A][last].directed.push_back(f);
      t0 = bnh_log::cycle;
      while (bnh_log::cycle - t0 < 30000 && !env.stop_requested) begin
        if (env.src[SIDE_A][last].vif.tready)
          bnh_log::error($sformatf("A ingress %0d while the class is off", last), "tready low", "high");
        cycles(1);
      end
      for (int i = first; i < env.parsed_q[SIDE_A].size(); i++)
        for (int k = 0; k < env.parsed_q[SIDE_A][i].frags.size(); k++)
          if (env.parsed_q[SIDE_A][i].frags[k].h.ftype == FRAG_DATA)
            expect_true(int'(env.parsed_q[SIDE_A][i].frags[k].h.cls) != last, $sformatf("A burst %0d", i),
                        $sformatf("no fragment of class %0d while it is off", last), "one sent");
      audit_eq("frames taken on the class while off", 0, env.src[SIDE_A][last].frames_sent);
      for (int s = 0; s < 2; s++) env.apb[s].write(REG_CLASSES, 32'(mask));
      t0 = bnh_log::cycle;
      while (env.src[SIDE_A][last].busy() && bnh_log::cycle - t0 < 50000 && !env.stop_requested) cycles(100);
      audit_eq("frames taken on the class once on again", 1, env.src[SIDE_A][last].frames_sent);
    end

    // Fragments of the length last written once the old ones have gone
    stop_traffic();
    drain();
    env.set_frag_max(256);
    traffic(SIDE_A, 1000000, 64, 2000, 0, 10);
    traffic(SIDE_B, 1000000, 64, 2000, 0, 10);
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 3, 400000);

    // TRIES 2 and a longer TIMEOUT_INIT written at A while its DATA burst is on air; every burst of
    // B lost from then on. A's timer starts at that burst's end with the new value, and A sends one
    // ACK_REQ before its link-down.
    t_new = env.apb[SIDE_A].t_init + 1500;
    env.apb[SIDE_A].read_counter(CNT_TIMEOUT, timeouts0);
    env.apb[SIDE_A].read_counter(CNT_LINK_DOWN, downs0);
    lr_data_on_air(SIDE_A, 8, rec);
    t_issue = bnh_log::cycle;
    env.ch.drop_next[SIDE_B] = 1000;
    env.apb[SIDE_A].write(REG_TRIES, 2);
    env.apb[SIDE_A].write(REG_TIMEOUT_INIT, 32'(t_new));
    env.ch.timeout_cycles[SIDE_A] = t_new;
    expect_true(env.ch.cur[SIDE_A] == rec && env.ch.last_done[SIDE_A] != rec, "TRIES and TIMEOUT_INIT writes",
                "done while A's burst is on air", "burst over first");
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    first = rec.index + 1;
    t0 = bnh_log::cycle;
    state = 2;
    while (state == 2 && bnh_log::cycle - t0 < 4 * t_new + 20000 && !env.stop_requested) begin
      cycles(500);
      env.apb[SIDE_A].link_state(state);
    end
    audit_eq("A link state after TRIES timeouts", 1, state != 2);
    ack_reqs = 0;
    for (int i = first; i < env.parsed_q[SIDE_A].size() && env.parsed_q[SIDE_A][i].hdr.btype == BURST_ACK_REQ; i++)
      ack_reqs++;
    audit_eq("A's ACK_REQs at TRIES 2", 1, ack_reqs);
    if (env.parsed_q[SIDE_A].size() > first) begin
      longint gap;
      gap = env.parsed_q[SIDE_A][first].rec.t_start - rec.t_end;
      bnh_log::info($sformatf("A's ACK_REQ starts %0d cycles after its burst's last beat, TIMEOUT_INIT %0d", gap, t_new));
      expect_true(gap >= t_new - 4 && gap <= t_new + 1400, "A's ACK_REQ", $sformatf("%0d to %0d cycles after the burst",
                  t_new - 4, t_new + 1400), $sformatf("%0d", gap));
    end
    env.apb[SIDE_A].read_counter(CNT_TIMEOUT, t0);
    audit_eq("A timeouts up to its link-down", 2, t0 - timeouts0);
    env.apb[SIDE_A].read_counter(CNT_LINK_DOWN, t0);
    audit_eq("A link-downs", 1, t0 - downs0);

    env.apb[SIDE_A].read_expect(REG_TRIES, 2);
    env.apb[SIDE_A].read_expect(REG_TIMEOUT_INIT, 32'(t_new));

    // The channel clears, and the link comes back
    env.ch.drop_next[SIDE_B] = 0;
    stop_traffic();
    quiet_both();
    link_up_both();
    traffic(SIDE_A, 10, 64, 2000);
    traffic(SIDE_B, 10, 64, 2000);
    drain();
    env.sb.judge_deferred();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_live_regs(output bit found);
    found = 1;
    case (name)
      "live_fec": t_live_fec();
      "live_link": t_live_link();
      default: found = 0;
    endcase
  endtask
