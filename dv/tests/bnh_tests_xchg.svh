  // SECTION RESULTS OF CUT-OFF BURSTS

  localparam int XH_COUNTED[6] = '{CNT_TIMEOUT, CNT_SETUP_TX, CNT_LINK_DOWN, CNT_RESTART, CNT_EPOCH_DROP,
                                   CNT_TRUNC_RX};

  longint xh_base[2][32];

  task xh_mark();
    for (int s = 0; s < 2; s++) foreach (XH_COUNTED[i]) env.apb[s].read_counter(XH_COUNTED[i], xh_base[s][XH_COUNTED[i]]);
  endtask

  task xh_expect(int side, string tag, int counter, string what, longint delta);
    longint v;
    env.apb[side].read_counter(counter, v);
    audit_eq($sformatf("%s %s %s", tag, side ? "B" : "A", what), delta, v - xh_base[side][counter]);
  endtask

  // Parsed burst of a side with fragments and a region longer than the cut point
  task xh_pick_data(int side, int beats, output bnh_parsed p);
    longint t0;
    p = null;
    t0 = bnh_log::cycle;
    while (p == null && bnh_log::cycle - t0 < 2000000 && !env.stop_requested) begin
      bnh_parsed q;
      wait_parsed(side, env.bursts_parsed[side], 1000000, q);
      if (q != null && q.ok && q.ack_ok && q.hdr.btype == BURST_DATA && q.has_frags() &&
          q.rec.beats.size() > beats)
        p = q;
    end
    if (p == null) bnh_log::error($sformatf("%s DATA burst", side ? "B" : "A"),
                                  $sformatf("one of more than %0d beats", beats), "none");
  endtask

  // First burst of a side of the given type from index first on, -1 none
  function int xh_find(int side, int first, burst_type_e btype);
    for (int i = first; i < env.parsed_q[side].size(); i++)
      if (env.parsed_q[side][i].ok && env.parsed_q[side][i].hdr.btype == btype) return i;
    return -1;
  endfunction

  // A's LINK_EN cleared during its burst, given back as last_a, and left clear until B's answer is
  // over. Setting it then sends A's SETUP of the next epoch while B is still up.
  task xh_down_a(output bnh_burst_rec last_a);
    int n;
    wait_burst_start(SIDE_A);
    last_a = env.ch.cur[SIDE_A];
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    while (env.ch.state[SIDE_A] != 0 && !env.stop_requested) cycles(1);
    n = env.ch.bursts[SIDE_B];
    while (env.ch.bursts[SIDE_B] == n && !env.stop_requested) cycles(1);
    while (env.ch.airborne[SIDE_B] && !env.stop_requested) cycles(1);
    cycles(2 * env.ch.turnaround_cycles + 16);
  endtask

  task xh_up_a();
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
  endtask

  task xh_wait_up(string tag, int epoch);
    bit [31:0] sa;
    bit [31:0] sb;
    longint t0;
    t0 = bnh_log::cycle;
    forever begin
      env.apb[SIDE_A].read(REG_STATUS, sa);
      env.apb[SIDE_B].read(REG_STATUS, sb);
      if (sa[1:0] == 2 && sb[1:0] == 2) break;
      if (bnh_log::cycle - t0 > 8 * env.apb[SIDE_A].t_init || env.stop_requested) break;
      cycles(500);
    end
    audit_eq({tag, " A link state"}, 2, sa[1:0]);
    audit_eq({tag, " B link state"}, 2, sb[1:0]);
    audit_eq({tag, " A epoch"}, epoch, sa[15:8]);
    audit_eq({tag, " B epoch"}, epoch, sb[15:8]);
  endtask

  // Case 1: A's last DATA burst, with its whole ACK section, reaches B again just before A's SETUP
  // of the next epoch, which cuts it off and whose own ACK section is destroyed. The SETUP is not
  // answered, whatever the DATA section says, so A times out, sends the SETUP again and B restarts
  // on it. The burst is A's last, so that its freed counts are those B already holds.
  task xh_cut_by_setup(int beats);
    bnh_burst_rec last_a;
    bit [31:0] st;
    int epoch;
    int first_a;
    int first_b;
    int k_setup;
    int k_next;
    int k_ack;
    longint t_cut;
    string tag;
    tag = "DATA cut by SETUP";
    env.apb[SIDE_A].read(REG_STATUS, st);
    epoch = int'(st[15:8]);
    xh_mark();
    xh_down_a(last_a);
    audit_eq({tag, " type of A's last burst"}, int'(BURST_DATA), int'(env.last_parsed[SIDE_A].hdr.btype));
    expect_true(env.last_parsed[SIDE_A].rec == last_a && env.last_parsed[SIDE_A].ack_ok, {tag, " A's last burst"},
                "parsed with a good ACK section", "not");
    env.ch.target_btype[SIDE_A] = int'(BURST_SETUP);
    env.ch.prefix_rec[SIDE_A] = last_a;
    env.ch.prefix_beats[SIDE_A] = (last_a.beats.size() < beats) ? last_a.beats.size() : beats;
    env.ch.prefix_gap[SIDE_A] = 2;
    env.ch.kill_block_next[SIDE_A] = 0;
    xh_up_a();
    first_a = env.parsed_q[SIDE_A].size();
    first_b = env.parsed_q[SIDE_B].size();
    while (env.ch.prefix_rec[SIDE_A] != null && !env.stop_requested) cycles(1);
    while (env.ch.state[SIDE_A] != 0 && !env.stop_requested) cycles(1);
    t_cut = bnh_log::cycle;
    bnh_log::info($sformatf("%s: %0d beats of A's burst %0d, then A's SETUP of epoch %0d", tag,
                            env.ch.prefix_beats[SIDE_A], last_a.index, (epoch + 1) & 'hFF));
    env.ch.target_btype[SIDE_A] = -1;
    expect_true(env.ch.kill_block_next[SIDE_A] < 0, {tag, " SETUP section"}, "destroyed", "not hit");
    env.ch.kill_block_next[SIDE_A] = -1;

    // B stays up in the old epoch and silent until A's next SETUP
    cycles(4 * env.ch.turnaround_cycles);
    env.apb[SIDE_B].read(REG_STATUS, st);
    audit_eq({tag, " B link state after the cut"}, 2, st[1:0]);
    audit_eq({tag, " B epoch after the cut"}, epoch, st[15:8]);
    xh_wait_up(tag, (epoch + 1) & 'hFF);

    k_setup = xh_find(SIDE_A, first_a, BURST_SETUP);
    k_next = (k_setup >= 0) ? xh_find(SIDE_A, k_setup + 1, BURST_SETUP) : -1;
    k_ack = xh_find(SIDE_B, first_b, BURST_SETUP_ACK);
    if (k_setup < 0 || k_next < 0 || k_ack < 0)
      bnh_log::error({tag, " bursts"}, "two SETUPs of A and a SETUP_ACK of B",
                     $sformatf("SETUP %0d, repeated SETUP %0d, SETUP_ACK %0d", k_setup, k_next, k_ack));
    else begin
      bnh_parsed pa;
      pa = env.parsed_q[SIDE_A][k_next];
      expect_true(env.parsed_q[SIDE_B][k_ack].rec.t_start > pa.rec.t_end, {tag, " B answer"},
                  "first SETUP_ACK after A's repeated SETUP",
                  $sformatf("SETUP_ACK at cycle %0d, repeated SETUP ended at %0d", env.parsed_q[SIDE_B][k_ack].rec.t_start,
                            pa.rec.t_end));
      audit_eq({tag, " B bursts between the cut and its SETUP_ACK"}, 0, k_ack - first_b);
      audit_eq({tag, " repeated SETUP epoch"}, (epoch + 1) & 'hFF, pa.hdr.epoch);
      expect_true(pa.rec.t_start - t_cut >= env.apb[SIDE_A].t_init - 64, {tag, " repeated SETUP"},
                  $sformatf("after A's response timeout of %0d cycles", env.apb[SIDE_A].t_init),
                  $sformatf("%0d cycles after the cut SETUP", pa.rec.t_start - t_cut));
    end
    xh_expect(SIDE_A, tag, CNT_TIMEOUT, "timeouts", 1);
    xh_expect(SIDE_A, tag, CNT_SETUP_TX, "SETUPs sent", 2);
    xh_expect(SIDE_A, tag, CNT_LINK_DOWN, "link-downs", 1);
    xh_expect(SIDE_A, tag, CNT_RESTART, "restarts", 0);
    xh_expect(SIDE_B, tag, CNT_TIMEOUT, "timeouts", 0);
    xh_expect(SIDE_B, tag, CNT_LINK_DOWN, "link-downs", 1);
    xh_expect(SIDE_B, tag, CNT_RESTART, "restarts", 1);
    xh_expect(SIDE_B, tag, CNT_EPOCH_DROP, "bursts of another epoch", 0);
    xh_expect(SIDE_B, tag, CNT_TRUNC_RX, "bursts cut off", 1);
  endtask

  // Case 2: B restarts on A's SETUP, and the start of an earlier DATA burst of B reaches A just
  // before B's SETUP_ACK, whose ACK section is destroyed. A does not come up on it: it answers with
  // its SETUP again, B answers that repeat with a SETUP_ACK without a second restart, and A comes up.
  task xh_cut_setup_ack(bnh_parsed prev, int beats);
    bnh_burst_rec last_a;
    bit [31:0] st;
    int epoch;
    int first_a;
    int first_b;
    int k_ack;
    int k_after;
    int k_ack2;
    string tag;
    tag = "DATA cut by SETUP_ACK";
    env.apb[SIDE_A].read(REG_STATUS, st);
    epoch = int'(st[15:8]);
    xh_mark();
    env.ch.target_btype[SIDE_B] = int'(BURST_SETUP_ACK);
    env.ch.prefix_rec[SIDE_B] = prev.rec;
    env.ch.prefix_beats[SIDE_B] = beats;
    env.ch.prefix_gap[SIDE_B] = 2;
    env.ch.kill_block_next[SIDE_B] = 0;
    xh_down_a(last_a);
    xh_up_a();
    first_a = env.parsed_q[SIDE_A].size();
    first_b = env.parsed_q[SIDE_B].size();
    while (env.ch.prefix_rec[SIDE_B] != null && !env.stop_requested) cycles(1);
    while (env.ch.state[SIDE_B] != 0 && !env.stop_requested) cycles(1);
    bnh_log::info($sformatf("%s: %0d beats of B's burst %0d, then B's SETUP_ACK of epoch %0d", tag, beats,
                            prev.rec.index, (epoch + 1) & 'hFF));
    env.ch.target_btype[SIDE_B] = -1;
    expect_true(env.ch.kill_block_next[SIDE_B] < 0, {tag, " SETUP_ACK section"}, "destroyed", "not hit");
    env.ch.kill_block_next[SIDE_B] = -1;
    xh_wait_up(tag, (epoch + 1) & 'hFF);

    k_ack = xh_find(SIDE_B, first_b, BURST_SETUP_ACK);
    k_ack2 = (k_ack >= 0) ? xh_find(SIDE_B, k_ack + 1, BURST_SETUP_ACK) : -1;
    k_after = -1;
    if (k_ack >= 0)
      for (int i = first_a; i < env.parsed_q[SIDE_A].size() && k_after < 0; i++)
        if (env.parsed_q[SIDE_A][i].rec.t_start > env.parsed_q[SIDE_B][k_ack].rec.t_end) k_after = i;
    if (k_ack < 0 || k_after < 0 || k_ack2 < 0)
      bnh_log::error({tag, " bursts"}, "a SETUP_ACK of B, A's answer and a second SETUP_ACK",
                     $sformatf("SETUP_ACK %0d, answer %0d, second SETUP_ACK %0d", k_ack, k_after, k_ack2));
    else begin
      bnh_parsed pa;
      pa = env.parsed_q[SIDE_A][k_after];
      audit_eq({tag, " type of A's answer to the cut SETUP_ACK"}, int'(BURST_SETUP), int'(pa.hdr.btype));
      audit_eq({tag, " epoch of A's answer"}, (epoch + 1) & 'hFF, pa.hdr.epoch);
      expect_true(env.parsed_q[SIDE_B][k_ack2].rec.t_start > pa.rec.t_end, {tag, " second SETUP_ACK"},
                  "after A's repeated SETUP", "before");
    end
    xh_expect(SIDE_A, tag, CNT_TIMEOUT, "timeouts", 0);
    xh_expect(SIDE_A, tag, CNT_SETUP_TX, "SETUPs sent", 2);
    xh_expect(SIDE_A, tag, CNT_LINK_DOWN, "link-downs", 1);
    xh_expect(SIDE_A, tag, CNT_EPOCH_DROP, "bursts of another epoch", 1);
    xh_expect(SIDE_A, tag, CNT_TRUNC_RX, "bursts cut off", 1);
    xh_expect(SIDE_B, tag, CNT_TIMEOUT, "timeouts", 0);
    xh_expect(SIDE_B, tag, CNT_LINK_DOWN, "link-downs", 1);
    xh_expect(SIDE_B, tag, CNT_RESTART, "restarts", 1);
  endtask

  // A cut-off DATA burst whose ACK section is complete, followed at once by a SETUP or SETUP_ACK of
  // the next epoch whose own section fails. Each section must be judged by its own burst header.
  task t_section_own_hdr();
    bnh_parsed prev;
    int beats;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 64 * 1024 : 16 * 1024;
    env.keep_parsed = 1;
    bring_up(2);
    egress_ready(80);

    // A cut two beats into block 1 falls after the whole section in block 0
    beats = 1 + 4 * env.irs_depth + 2;
    traffic(SIDE_A, 30, 1000, 9000, 0, 0);
    traffic(SIDE_B, 30, 1000, 9000, 0, 0);
    xh_pick_data(SIDE_B, beats, prev);
    drain();
    if (prev == null) return;

    xh_cut_by_setup(beats);
    xh_cut_setup_ack(prev, beats);

    // Traffic both ways in the new epoch
    traffic(SIDE_A, 20);
    traffic(SIDE_B, 20);
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_xchg(output bit found);
    found = 1;
    case (name)
      "section_own_hdr": t_section_own_hdr();
      default: found = 0;
    endcase
  endtask
