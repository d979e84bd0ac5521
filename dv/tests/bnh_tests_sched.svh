  // NEW-FRAGMENT PICKS BESIDE A CLASS IN EXPIRY

  localparam int SCHED_SLOT_BYTES = 32 + 256 + 4;  // header, 256 B payload, CRC
  localparam int SCHED_END_BYTES = 32;

  // A's data bursts: each paced from the header beat to the last, and filled to BURST_MAX when
  // fill is set
  task sched_watch_bursts(int bursts, bit fill, ref int checked, ref int short_bursts, ref longint slots);
    longint seen;
    int data_seen;
    seen = env.bursts_parsed[SIDE_A];
    data_seen = 0;
    while (data_seen < bursts && !env.stop_requested) begin
      bnh_parsed p;
      longint burst_air;
      longint paced;
      cycles(20);
      if (env.bursts_parsed[SIDE_A] == seen) continue;
      seen = env.bursts_parsed[SIDE_A];
      p = env.last_parsed[SIDE_A];
      if (!p.has_frags()) continue;
      data_seen++;
      checked++;
      slots += p.frags.size();
      burst_air = p.rec.t_end - env.ch.latency - p.rec.t_start - env.ch.preamble_cycles;
      paced = (longint'(p.rec.beats.size()) * BEAT_RATE_MBPS + raw_mbps - 1) / raw_mbps;
      if (p.used + SCHED_END_BYTES + SCHED_SLOT_BYTES <= burst_max) short_bursts++;
      if (fill)
        expect_true(p.used + SCHED_END_BYTES + SCHED_SLOT_BYTES > burst_max,
                    $sformatf("A burst %0d fill", p.rec.index),
                    $sformatf("no room for another %0d-byte slot within %0d", SCHED_SLOT_BYTES, burst_max),
                    $sformatf("%0d bytes of slots and ACK, %0d fragments", p.used, p.frags.size()));
      expect_true(burst_air <= paced + 4, $sformatf("A burst %0d pace", p.rec.index),
                  $sformatf("%0d beats in at most %0d cycles", p.rec.beats.size(), paced + 4),
                  $sformatf("%0d cycles", burst_air));
    end
  endtask

  // Class 2 sends long frames at about 4.5 bytes a cycle and may hold far more blocks than it can
  // send within the lifetime, so the fragments of a frame expire together and their drops keep
  // class 2 busy for tens of cycles. Classes 1 and 3 are saturated and may hold fewer blocks, so
  // their heads are one block long and near the lifetime, and their expiries come in shorter runs.
  // The DRR pointer then rests on a class in expiry while another class has an allowed head. An
  // allowed head must still be offered within four cycles (the ingress checker's pick bound), so
  // no burst waits for a pick. Bursts are first checked full at a long lifetime. Under expiry every
  // class can be without an allowed head at once, which ends a burst early by the planner's idle
  // rule, so there only the pace is checked.
  task t_sched_busy_visit();
    int checked;
    int short_bursts;
    longint slots;
    int life_us;
    int bursts;
    longint unsent_expired;
    int limit[4];
    burst_max = 8 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    bring_up(0);
    flush_idle_both(16);
    limit = '{8, 40, 160, 40};
    for (int c = 0; c < num_classes; c++) env.apb[SIDE_A].write(REG_TX_LIMIT + 12'(4 * c), 32'(limit[c]));
    for (int c = 1; c < num_classes; c++) env.apb[SIDE_A].write(REG_DRR_QUANTUM + 12'(4 * c), 32'(1024));
    egress_ready(100);
    rx_start_watchers();

    for (int c = 0; c < 4; c++) begin
      env.src[SIDE_A][c].frag_max = frag;
      env.src[SIDE_A][c].idle_pct = 0;
    end
    env.src[SIDE_A][2].gap_min = 1500;
    env.src[SIDE_A][2].gap_max = 2000;
    traffic(SIDE_A, 1000000, 8000, 9000, 0, 0, 'h4);
    traffic(SIDE_A, 1000000, 64, 1500, 0, 0, 'hA);
    wait_data_bursts(SIDE_A, 2, 1000000);

    // Full bursts while nothing expires
    checked = 0;
    short_bursts = 0;
    slots = 0;
    sched_watch_bursts(8, 1, checked, short_bursts, slots);

    // A lifetime near the age of the heads of classes 1 and 3, below that of class 2's backlog
    life_us = 16;
    void'($value$plusargs("SCHED_LIFE_US=%d", life_us));
    for (int s = 0; s < 2; s++) env.arq[s].stream_check = 0;
    set_lifetime_both(life_us);
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 4, 1000000);
    bursts = 60;
    void'($value$plusargs("SCHED_BURSTS=%d", bursts));
    sched_watch_bursts(bursts, 0, checked, short_bursts, slots);
    env.apb[SIDE_A].read_counter(CNT_UNSENT_EXPIRED, unsent_expired);
    bnh_log::info($sformatf("sched_busy_visit: %0d bursts, %0d short under expiry, %0d fragments, %0d unsent expired at A",
                            checked, short_bursts, slots, unsent_expired));
    expect_true(checked == bursts + 8, "sched_busy_visit bursts", $sformatf("%0d bursts with fragments", bursts + 8),
                $sformatf("%0d", checked));
    expect_true(unsent_expired > 0, "sched_busy_visit expiry", "unsent fragments of A expired",
                $sformatf("%0d", unsent_expired));
    expect_true(env.ch.underflow_side[SIDE_A] == 0, "sched_busy_visit underflow", "no beat missing on air",
                $sformatf("%0d", env.ch.underflow_side[SIDE_A]));

    // Back to the long lifetime, and every frame settled
    set_lifetime_both(lifetime_us);
    stop_all();
    tail_frames(SIDE_A, 40);
    wait_quiet(3000000, "sched_busy_visit");
    drain();
    check_counters();
  endtask

  // OFFER HELD ACROSS A LINK-UP

  // Both ends taken down while B's burst is in its preamble, so that A takes no further section
  task hp_down_both(string tag);
    int peer_bursts;
    wait_burst_start(SIDE_B);
    peer_bursts = env.ch.bursts[SIDE_B];
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    env.apb[SIDE_B].write(REG_CTRL, 32'(ROLE_RESPONDER << 1));
    if (env.ch.bursts[SIDE_B] != peer_bursts || env.ch.cur[SIDE_B] == null ||
        env.ch.cur[SIDE_B].beats.size() != 0) begin
      bnh_log::info($sformatf("%s: the clear raced B's header", tag));
      env.arq[SIDE_A].link_drop_unsure = 1;
    end
    env.arq[SIDE_A].link_drop_count();
    ev_downs[SIDE_A]++;
    ev_downs[SIDE_B]++;
    ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
  endtask

  task hp_up_both(string tag, int old_epoch);
    env.apb[SIDE_B].write(REG_CTRL, 32'(1 | (ROLE_RESPONDER << 1)));
    ev_wait_quiet(3 * env.ch.turnaround_cycles + 64);
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
    ev_wait_up(tag, 8 * env.apb[SIDE_A].t_init + 400000, old_epoch);
  endtask

  // A's scheduler offers a class 1 head that its planner leaves at a burst end. Both ends are
  // taken down with the offer still standing, B gives class 1 no capacity and both come up again.
  // Class 1 can then never be taken, and the offer must not keep classes 0, 2 and 3 from being
  // offered: their frames must all arrive. The link is then brought up once more with class 1's
  // capacity back, and every frame is judged, those cut at a link-down by the rules of the closing
  // epoch. The offer standing at the link-up is read from the scheduler's ports by the testbench.
  task t_held_pick_linkup();
    localparam int HELD_CLS = 1;
    localparam int TRIES = 8;
    bit [31:0] st;
    bit [31:0] cap;
    bit held;
    int tries;
    int linkup_offers;
    int other_frames;
    longint t0;
    longint rcvd0[4];
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    env.keep_parsed = 0;
    for (int d = 0; d < 2; d++) begin
      env.arq[d].link_track = 1;
      env.arq[d].sb = env.sb;
      env.sb.lossy[d] = 1;
    end
    env.sb.defer = 1;
    // Bursts short enough to end on room rather than credit or the window in every build
    burst_max = 8 * 1024;
    bring_up(2);
    egress_ready(100);
    env.apb[SIDE_B].read(REG_RX_CAP + 12'(4 * HELD_CLS), cap);

    // Class 1 alone from A. A data burst of A is lost whole, so that the next one is filled with
    // its resends. The scheduler picks a class 1 head while they are taken, and the pick no longer
    // fits when they are done. Both ends are taken down once that offer has waited across the end
    // of A's burst, while B's answer is in its preamble.
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0, 1 << HELD_CLS);
    wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 1000000);
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    held = 0;
    for (tries = 0; tries < TRIES && !held && !env.stop_requested; tries++) begin
      env.ch.drop_next[SIDE_A] = 1;
      while (env.ch.drop_next[SIDE_A] != 0 && !env.stop_requested) cycles(4);
      t0 = bnh_log::cycle;
      while (!(bnh_offers::cls[SIDE_A] == HELD_CLS && !env.ch.airborne[SIDE_A] &&
               bnh_log::cycle - bnh_offers::waited[SIDE_A] < env.ch.last_tx_end[SIDE_A]) &&
             bnh_log::cycle - t0 < 200000 && !env.stop_requested)
        cycles(4);
      env.apb[SIDE_A].read(REG_STATUS, st);
      hp_down_both($sformatf("held_pick_linkup down %0d", tries));
      held = (bnh_offers::cls[SIDE_A] == HELD_CLS);
      bnh_log::info($sformatf("held_pick_linkup: try %0d, A's offer at the link-down: class %0d, waited %0d cycles",
                              tries, bnh_offers::cls[SIDE_A], bnh_offers::waited[SIDE_A]));
      if (!held) hp_up_both($sformatf("held_pick_linkup up %0d", tries), int'(st[15:8]));
    end
    expect_true(held, "held_pick_linkup offer", $sformatf("a class %0d offer standing at a link-down", HELD_CLS),
                $sformatf("none in %0d tries", tries));

    // Class 1 without capacity at the next link-up, and the other classes from A
    env.ch.target_btype[SIDE_A] = -1;
    stop_traffic();
    env.apb[SIDE_B].write(REG_RX_CAP + 12'(4 * HELD_CLS), 0);
    linkup_offers = bnh_offers::at_linkup[SIDE_A][HELD_CLS];
    hp_up_both("held_pick_linkup up without class 1", int'(st[15:8]));
    linkup_offers = bnh_offers::at_linkup[SIDE_A][HELD_CLS] - linkup_offers;
    bnh_log::info($sformatf("held_pick_linkup: class %0d offers standing at A's link-up: %0d", HELD_CLS,
                            linkup_offers));
    expect_true(linkup_offers == 1, "held_pick_linkup reached",
                $sformatf("one class %0d offer standing at A's link-up", HELD_CLS), $sformatf("%0d", linkup_offers));
    for (int c = 0; c < 4; c++) rcvd0[c] = env.snk[SIDE_B][c].frames;
    other_frames = 20;
    traffic(SIDE_A, other_frames, 64, 3000, 0, 0, 'hF & ~(1 << HELD_CLS));
    t0 = bnh_log::cycle;
    forever begin
      bit done;
      done = 1;
      for (int c = 0; c < num_classes; c++)
        if (c != HELD_CLS && env.snk[SIDE_B][c].frames - rcvd0[c] < other_frames) done = 0;
      if (done || bnh_log::cycle - t0 > 1000000 || env.stop_requested) break;
      cycles(500);
    end
    for (int c = 0; c < num_classes; c++) begin
      if (c == HELD_CLS) continue;
      bnh_log::info($sformatf("held_pick_linkup: class %0d frames at B after the link-up: %0d of %0d", c,
                              env.snk[SIDE_B][c].frames - rcvd0[c], other_frames));
      audit_eq($sformatf("held_pick_linkup class %0d frames", c), other_frames,
               env.snk[SIDE_B][c].frames - rcvd0[c]);
    end

    // Class 1's capacity back, then every frame judged
    env.apb[SIDE_A].read(REG_STATUS, st);
    hp_down_both("held_pick_linkup down with class 1 queued");
    env.apb[SIDE_B].write(REG_RX_CAP + 12'(4 * HELD_CLS), cap);
    hp_up_both("held_pick_linkup up with class 1", int'(st[15:8]));
    drain(4000000);
    env.sb.judge_deferred();
    check_counters();
    for (int s = 0; s < 2; s++) begin
      string who;
      who = s ? "B" : "A";
      audit_eq({who, " link-downs"}, ev_downs[s], env.apb[s].cnt[CNT_LINK_DOWN]);
      audit_eq({who, " unsent fragments expired"}, 0, env.apb[s].cnt[CNT_UNSENT_EXPIRED]);
    end
    for (int c = 0; c < 4; c++)
      audit_eq($sformatf("A class %0d fragments dropped at link-downs", c), env.arq[SIDE_A].link_dropped[c],
               env.apb[SIDE_A].cnt[CNT_LDN_DROP_C0+c]);
  endtask

  // Tests of this group, dispatched by name
  task run_sched(output bit found);
    found = 1;
    case (name)
      "sched_busy_visit": t_sched_busy_visit();
      "held_pick_linkup": t_held_pick_linkup();
      default: found = 0;
    endcase
  endtask
