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

  // Tests of this group, dispatched by name
  task run_sched(output bit found);
    found = 1;
    case (name)
      "sched_busy_visit": t_sched_busy_visit();
      default: found = 0;
    endcase
  endtask
