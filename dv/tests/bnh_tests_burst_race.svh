  // LINK_EN CLEARED AND SET AGAIN DURING A BURST

  // A's LINK_EN is cleared while its DATA burst is on air and set again before the burst's last
  // beat. The clear still holds: A completes the burst, takes the link down (counter 12, interrupt
  // bit 1) and comes up again through a SETUP of the next epoch.
  task t_burst_link_en_undone();
    int cases;
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    env.keep_parsed = 1;
    // Each link-down drops what is in flight, so delivery is checked as after a link loss
    for (int d = 0; d < 2; d++) begin
      env.arq[d].link_track = 1;
      env.arq[d].sb = env.sb;
      env.sb.lossy[d] = 1;
    end
    env.sb.defer = 1;
    bring_up(2);
    traffic(SIDE_A, 1000000, 4000, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);

    for (int attempt = 0; cases < 3 && attempt < 8 && !env.stop_requested; attempt++) begin
      bnh_burst_rec rec;
      bit [31:0] st;
      bit [31:0] irq;
      longint downs0;
      longint downs1;
      int epoch0;
      int first_a;
      int setups;
      int setup_epoch;
      string tag;

      tag = $sformatf("undone clear %0d", cases);
      env.apb[SIDE_A].read(REG_STATUS, st);
      epoch0 = int'(st[15:8]);
      env.apb[SIDE_A].read_counter(CNT_LINK_DOWN, downs0);
      env.apb[SIDE_A].write(REG_IRQ_STATUS, 32'h3);

      // Both writes land while the burst is on air
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      first_a = env.parsed_q[SIDE_A].size() + 1;
      cycles(8);
      env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
      env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
      if (env.ch.last_done[SIDE_A] == rec || env.ch.cur[SIDE_A] != rec) begin
        bnh_log::info($sformatf("%s: burst %0d ended before LINK_EN was set again, tried again", tag,
                                rec.index));
        ev_wait_relink(epoch0);
        continue;
      end

      ev_wait_relink(epoch0);
      env.apb[SIDE_A].read(REG_STATUS, st);
      env.apb[SIDE_A].read_counter(CNT_LINK_DOWN, downs1);
      env.apb[SIDE_A].read(REG_IRQ_STATUS, irq);
      setups = 0;
      setup_epoch = -1;
      for (int i = first_a; i < env.parsed_q[SIDE_A].size(); i++) begin
        bnh_parsed p;
        p = env.parsed_q[SIDE_A][i];
        if (p.ok && p.hdr.btype == BURST_SETUP) begin
          if (setups == 0) setup_epoch = int'(p.hdr.epoch);
          setups++;
        end
      end
      bnh_log::info($sformatf("%s: burst %0d of %0d beats, epoch %0d to %0d, %0d SETUPs", tag, rec.index,
                              rec.beats.size(), epoch0, st[15:8], setups));
      audit_eq({tag, " A link-downs"}, 1, downs1 - downs0);
      audit_eq({tag, " A interrupt bit 1"}, 1, irq[1]);
      audit_eq({tag, " A state"}, 2, st[1:0]);
      audit_eq({tag, " A epoch"}, (epoch0 + 1) & 'hFF, st[15:8]);
      audit_eq({tag, " epoch of A's first SETUP"}, (epoch0 + 1) & 'hFF, setup_epoch);
      cases++;
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 2, 1000000);
    end
    audit_eq("clears undone during a burst", 3, cases);
    stop_traffic();
    drain();
    stats_both();
  endtask

  // Waits until A is up in an epoch other than old_epoch, or gives up after a bound
  task ev_wait_relink(int old_epoch);
    bit [31:0] st;
    longint t0;
    t0 = bnh_log::cycle;
    forever begin
      env.apb[SIDE_A].read(REG_STATUS, st);
      if (st[1:0] == 2 && int'(st[15:8]) != old_epoch) break;
      if (bnh_log::cycle - t0 > 8 * env.apb[SIDE_A].t_init + 200000 || env.stop_requested) break;
      cycles(200);
    end
  endtask

  // CUT BURST FOLLOWED BY THE PEER'S ACK_REQ

  // B (responder) hears a DATA burst of A cut after some region beats, without bb_rx_last, and
  // holds it under RX_HOLD_MAX. Before the hold runs out, A's timeout ACK_REQ cuts it off. B ends the
  // cut burst, processes the ACK_REQ and answers with the ACK section built after it. The bound
  // section handshake assertions check that no section is read or taken while it is not on offer.
  task t_burst_cut_ack_req();
    int cases;
    int cuts[8] = '{37, 38, 37, 38, 20, 45, 30, 52};
    int gaps[8] = '{900, 900, 700, 1100, 900, 1000, 600, 1300};
    int turns[8] = '{80, 84, 88, 76, 72, 86, 68, 82};
    burst_max = 5232;
    frag = 1024;
    lifetime_us = 60000;
    preamble_ns = 260;
    turnaround_ns = 40;
    raw_mbps = int'(BEAT_RATE_MBPS);
    exp_timeouts = '{-1, -1};
    env.keep_parsed = 1;
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    bring_up(2);
    env.apb[SIDE_B].write(REG_RX_HOLD_MAX, 32'd3000);
    // B answers with fragments too, so its answer reads the sections only once its first slot is
    // ready
    traffic(SIDE_A, 1000000, 1024, 9000, 0, 0);
    traffic(SIDE_B, 1000000, 1024, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);

    for (int attempt = 0; cases < 8 && attempt < 16 && !env.stop_requested; attempt++) begin
      bnh_burst_rec rec;
      bnh_burst_rec req;
      bnh_parsed pb;
      longint trunc0;
      longint trunc1;
      longint t_cut;
      longint t_init;
      int first_b;
      longint parsed_b;
      int answers;
      string tag;

      tag = $sformatf("cut %0d", cases);

      // A's timeout brings its ACK_REQ to B about gaps[cases] cycles after the cut. B's
      // turnaround moves its answer across the rebuilds that follow the ACK_REQ.
      t_init = gaps[cases] - 12;
      wait_burst_start(SIDE_B);
      env.apb[SIDE_A].write(REG_TIMEOUT_INIT, 32'(t_init));
      env.apb[SIDE_B].write(REG_TURNAROUND, 32'(turns[cases]));
      env.ch.timeout_cycles[SIDE_A] = t_init;
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = 1 + cuts[cases];
      env.ch.trunc_with_last[SIDE_A] = 0;
      env.apb[SIDE_B].read_counter(CNT_TRUNC_RX, trunc0);
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      t_cut = rec.t_end;
      first_b = env.parsed_q[SIDE_B].size();
      parsed_b = env.bursts_parsed[SIDE_B];

      // The next burst of A is its ACK_REQ, unless B answered the cut burst first
      wait_burst_start(SIDE_A);
      req = env.ch.cur[SIDE_A];
      while (env.ch.last_done[SIDE_A] != req && !env.stop_requested) cycles(1);
      env.apb[SIDE_A].write(REG_TIMEOUT_INIT, 32'(env.apb[SIDE_A].t_init));
      env.ch.timeout_cycles[SIDE_A] = env.apb[SIDE_A].t_init;
      if (env.parsed_q[SIDE_B].size() != first_b || rec.rx_beats != 1 + cuts[cases] ||
          env.last_parsed[SIDE_A] == null || env.last_parsed[SIDE_A].hdr.btype != BURST_ACK_REQ) begin
        bnh_log::info($sformatf("%s: burst %0d not followed by A's ACK_REQ alone, tried again", tag, rec.index));
        env.apb[SIDE_B].write(REG_TURNAROUND, 32'(env.ch.turnaround_cycles));
        wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 1, 1000000);
        continue;
      end

      // B's answer to the ACK_REQ
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      env.apb[SIDE_B].write(REG_TURNAROUND, 32'(env.ch.turnaround_cycles));
      env.apb[SIDE_B].read_counter(CNT_TRUNC_RX, trunc1);
      answers = env.parsed_q[SIDE_B].size() - first_b;
      bnh_log::info($sformatf(
                    "%s: burst %0d cut after %0d region beats, ACK_REQ %0d cycles after the cut, B answers at %0d",
                    tag, rec.index, cuts[cases], req.t_start - t_cut, pb == null ? -1 : pb.rec.t_start));
      audit_eq({tag, " B bursts cut off"}, 1, trunc1 - trunc0);
      audit_eq({tag, " B answers"}, 1, answers);
      audit_eq({tag, " B answer parsed"}, 1, pb != null && pb.ok);
      audit_eq({tag, " B answer's ACK section"}, 1, pb != null && pb.ack_ok);
      expect_true(req.t_start < rec.t_start + 3000, {tag, " ACK_REQ inside the hold"},
                  "before RX_HOLD_MAX", $sformatf("%0d cycles after the first beat", req.t_start - rec.t_start));
      cases++;
      wait_data_bursts(SIDE_A, env.bursts_with_frags[SIDE_A] + 1, 1000000);
    end
    audit_eq("cut bursts ended by an ACK_REQ", 8, cases);
    stop_traffic();
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_burst_race(output bit found);
    found = 1;
    case (name)
      "burst_link_en_undone": t_burst_link_en_undone();
      "burst_cut_ack_req": t_burst_cut_ack_req();
      default: found = 0;
    endcase
  endtask
