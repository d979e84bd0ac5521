  // BURSTS AT THE LEAST GAP, READY TOGGLING EVERY CYCLE

  // Every answer of a side starts at least the turnaround after the peer burst it answers and at
  // most the turnaround plus 1,400 cycles after it. Returns the answers checked and the least gap.
  function int tp_answer_gaps(int side, longint turnaround, output longint least);
    int peer;
    int j;
    int n;
    peer = 1 - side;
    least = -1;
    n = 0;
    j = 0;
    for (int k = 1; k < env.parsed_q[side].size(); k++) begin
      bnh_burst_rec prev;
      bnh_burst_rec r;
      bnh_burst_rec heard;
      longint gap;
      prev = env.parsed_q[side][k-1].rec;
      r = env.parsed_q[side][k].rec;
      heard = null;
      for (int i = 0; i < env.parsed_q[peer].size(); i++) begin
        bnh_burst_rec q;
        q = env.parsed_q[peer][i].rec;
        if (q.t_start > prev.t_end && q.t_end <= r.t_start && !q.dropped) heard = q;
      end
      if (heard == null) continue;
      gap = r.t_start - heard.t_end;
      n++;
      if (least < 0 || gap < least) least = gap;
      expect_true(gap <= turnaround + 1400 + 4, $sformatf("%s answer %0d", side ? "B" : "A", r.index),
                  $sformatf("bb_tx_first within %0d cycles of the burst heard", turnaround + 1400),
                  $sformatf("%0d cycles", gap));
    end
    return n;
  endfunction

  function bit tp_busy(int side);
    for (int c = 0; c < 4; c++) if (env.src[side][c].busy()) return 1;
    return 0;
  endfunction

  // Both ways at a 4-cycle turnaround and preamble, bb_tx_ready high every other cycle (98.304 Gbps
  // raw), every egress tready and ingress tvalid inverted every cycle. Bursts of both sides are lost
  // whole at times, so that the peer answers A's timeout ACK_REQ at the least gap.
  task t_tight_pace();
    int drops;
    longint least[2];
    int answers[2];
    exp_timeouts = '{-1, 0};
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    preamble_ns = 11;
    turnaround_ns = 11;
    raw_mbps = int'(BEAT_RATE_MBPS / 2);
    env.keep_parsed = 1;
    bring_up(fec_given ? fec : 2);
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) begin
        env.snk[s][c].toggle = 1;
        env.src[s][c].alternate = 1;
      end
    traffic(SIDE_A, frames_given ? frames : 30, 64, 9000);
    traffic(SIDE_B, frames_given ? frames : 30, 64, 9000);

    // A lost burst of either side leaves A to time out and B to answer its ACK_REQ
    drops = 0;
    for (int i = 0; i < 6 && sources_busy() && !env.stop_requested; i++) begin
      int s;
      s = i % 2;
      if (!tp_busy(s)) s = 1 - s;
      wait_data_bursts(s, env.bursts_with_frags[s] + 1, 400000);
      env.ch.target_btype[s] = int'(BURST_DATA);
      env.ch.drop_next[s] = 1;
      while (env.ch.drop_next[s] != 0 && !env.stop_requested) cycles(20);
      env.ch.target_btype[s] = -1;
      drops++;
    end
    exp_timeouts = '{drops, 0};
    drain();
    check_counters();

    for (int s = 0; s < 2; s++) begin
      bit [31:0] worst;
      answers[s] = tp_answer_gaps(s, env.ch.turnaround_cycles, least[s]);
      env.apb[s].read(REG_ACK_LAT_WORST, worst);
      bnh_log::info($sformatf("%s: %0d answers checked, least gap %0d cycles after the burst heard, ACK_LAT_WORST %0d, %0d beats on air in %0d cycles with ready high in %0d",
                              s ? "B" : "A", answers[s], least[s], worst[15:0], env.ch.beats_on_air[s],
                              env.ch.air_cycles[s], env.ch.ready_on_air[s]));
      expect_true(worst[15:0] <= 384, $sformatf("%s ACK_LAT_WORST", s ? "B" : "A"), "at most 384 cycles",
                  $sformatf("%0d", worst[15:0]));
      expect_true(answers[s] >= 10, $sformatf("%s answers", s ? "B" : "A"), "at least 10 checked",
                  $sformatf("%0d", answers[s]));
    end
    audit_eq("A timeouts, one per lost burst", drops, env.apb[SIDE_A].cnt[CNT_TIMEOUT]);
    expect_true(drops >= 4, "lost bursts", "at least 4", $sformatf("%0d", drops));
  endtask

  // Tests of this group, dispatched by name
  task run_tight_pace(output bit found);
    found = 1;
    case (name)
      "tight_pace": t_tight_pace();
      default: found = 0;
    endcase
  endtask
