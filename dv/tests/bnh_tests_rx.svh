  // RECEIVE PATH AND BURST FILL

  // Counters read by number, as listed in the register map
  localparam int RX_CNT_CRC_FAIL = 9;
  localparam int RX_CNT_DUP_DROP = 10;
  localparam int RX_CNT_FRAG_RCVD = 17;
  localparam int RX_CNT_TRUNC = 29;

  // Lifetimes in force and from when, so that only frames old enough may be lost to expiry
  longint life_from[$];
  longint life_cycles[$];
  longint expiry_marked[2];

  // Bursts as parsed, by sending side
  bit rx_seq_seen[int];  // side << 16 | seq of every DATA seq sent
  longint rx_len_new[int];  // side << 16 | length: new DATA fragments by payload length
  longint rx_new[2];
  longint rx_resends[2];
  longint rx_skips[2];
  longint rx_bursts[2];
  int rx_skip_run[2];  // longest run of SKIP slots in one burst
  int rx_short_run[2];  // longest run of slots of 288 bytes (payload up to 252 bytes, or SKIP)
  int rx_odd_run[2];  // longest run of DATA slots of 64m+1 to 64m+4 payload bytes
  int rx_ack_body[2];  // largest ACK section body

  // WATCHERS
  function void rx_note_burst(int s, bnh_parsed p);
    int skip_run;
    int short_run;
    int odd_run;
    if (!p.ok) return;
    if (p.hdr.btype == BURST_SETUP || p.hdr.btype == BURST_SETUP_ACK) return;
    rx_bursts[s]++;
    if (p.ack_ok && int'(p.hdr.ack_len) - 44 > rx_ack_body[s]) rx_ack_body[s] = int'(p.hdr.ack_len) - 44;
    skip_run = 0;
    short_run = 0;
    odd_run = 0;
    foreach (p.frags[i]) begin
      bnh_frag fr;
      int len;
      int key;
      fr = p.frags[i];
      len = int'(fr.h.len_m1) + 1;
      key = (s << 16) | int'(fr.h.seq);
      if (fr.h.ftype == FRAG_SKIP) begin
        rx_skips[s]++;
        skip_run++;
        short_run++;
        odd_run = 0;
      end else begin
        if (rx_seq_seen.exists(key)) rx_resends[s]++;
        else begin
          rx_seq_seen[key] = 1;
          rx_new[s]++;
          if (!rx_len_new.exists((s << 16) | len)) rx_len_new[(s<<16)|len] = 0;
          rx_len_new[(s<<16)|len]++;
        end
        skip_run = 0;
        short_run = (len <= 252) ? short_run + 1 : 0;
        odd_run = (len % 64 >= 1 && len % 64 <= 4) ? odd_run + 1 : 0;
      end
      if (skip_run > rx_skip_run[s]) rx_skip_run[s] = skip_run;
      if (short_run > rx_short_run[s]) rx_short_run[s] = short_run;
      if (odd_run > rx_odd_run[s]) rx_odd_run[s] = odd_run;
    end
  endfunction

  // Every burst parsed, read as it appears
  task rx_watch();
    bnh_parsed last[2];
    forever begin
      cycles(1);
      for (int s = 0; s < 2; s++)
        if (env.last_parsed[s] != null && env.last_parsed[s] != last[s]) begin
          last[s] = env.last_parsed[s];
          rx_note_burst(s, last[s]);
        end
    end
  endtask

  // Shortest lifetime in force at any time from t on, in cycles
  function longint life_limit(longint t);
    longint m;
    m = -1;
    for (int i = 0; i < life_from.size(); i++) begin
      if (i + 1 < life_from.size() && life_from[i+1] <= t) continue;
      if (m < 0 || life_cycles[i] < m) m = life_cycles[i];
    end
    return m;
  endfunction

  function void life_note(int us);
    life_from.push_back(bnh_log::cycle);
    life_cycles.push_back(longint'(us) * 384);
  endfunction

  // The shorter of the two lifetimes holds while the registers change
  task set_lifetime_both(int us);
    life_note((life_cycles[$] < longint'(us) * 384) ? int'(life_cycles[$] / 384) : us);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_LIFETIME_US, 32'(us));
    life_note(us);
  endtask

  // A frame may be lost once a fragment holding its bytes can have expired. The slack covers the
  // microsecond tick and the ingress latency.
  function bit may_expire(bnh_frame f);
    longint lim;
    if (f.t_ref < 0) return 0;
    lim = life_limit(f.t_ref) - 3 * 384;
    return bnh_log::cycle - f.t_ref >= lim;
  endfunction

  task expiry_guard();
    forever begin
      longint shortest;
      cycles(128);
      shortest = -1;
      foreach (life_cycles[i]) if (shortest < 0 || life_cycles[i] < shortest) shortest = life_cycles[i];
      for (int s = 0; s < 2; s++)
        for (int c = 0; c < 4; c++) begin
          for (int i = 0; i < env.sb.exp_q[s][c].size(); i++) begin
            bnh_frame f;
            f = env.sb.exp_q[s][c][i];
            if (f.t_ref >= 0 && bnh_log::cycle - f.t_ref < shortest - 3 * 384) break;
            if (!f.may_lose && may_expire(f)) begin
              f.may_lose = 1;
              env.sb.lossy[s] = 1;
              expiry_marked[s]++;
            end
          end
          if (env.src[s][c].cur != null && !env.src[s][c].cur.may_lose && may_expire(env.src[s][c].cur)) begin
            env.src[s][c].cur.may_lose = 1;
            env.sb.lossy[s] = 1;
            expiry_marked[s]++;
          end
        end
    end
  endtask

  task rx_start_watchers();
    life_note(lifetime_us);
    fork
      rx_watch();
      expiry_guard();
    join_none
  endtask

  // STEPS
  task flush_idle_both(int n);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_FLUSH_IDLE, 32'(n));
  endtask

  task tx_limit_both(int blocks);
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < num_classes; c++) env.apb[s].write(REG_TX_LIMIT + 12'(4 * c), 32'(blocks));
  endtask

  // Per-class transmit share that holds about one full burst of minimum slots in all
  function int backlog_blocks();
    int n;
    n = env.buf_bytes / 256 / num_classes;
    return (n > 256) ? 256 : n;
  endfunction

  function void stop_all();
    stop_traffic();
    for (int s = 0; s < 2; s++) for (int c = 0; c < 4; c++) env.src[s][c].directed.delete();
  endfunction

  task fixed_mode_both(int mode);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'((mode << 2) | (mode << 4)));
    env.set_fixed_mode(mode);
  endtask

  function int queued(int side);
    int n;
    n = 0;
    for (int c = 0; c < 4; c++) n += env.sb.exp_q[side][c].size() + env.src[side][c].busy();
    return n;
  endfunction

  // Until every frame of both sides was delivered or passed over
  task wait_quiet(longint limit, string what);
    longint t0;
    t0 = bnh_log::cycle;
    while ((queued(SIDE_A) != 0 || queued(SIDE_B) != 0) && bnh_log::cycle - t0 < limit && !env.stop_requested)
      cycles(200);
    if (queued(SIDE_A) != 0 || queued(SIDE_B) != 0)
      bnh_log::error({what, " drain"}, $sformatf("every frame delivered within %0d cycles", limit),
                     $sformatf("%0d from A and %0d from B outstanding", queued(SIDE_A), queued(SIDE_B)));
    else bnh_log::info($sformatf("%s: all frames settled after %0d cycles", what, bnh_log::cycle - t0));
  endtask

  // One short frame per class, so that frames lost before it are passed over at delivery
  function void tail_frames(int side, int gap);
    for (int c = 0; c < num_classes; c++) begin
      bnh_frame f;
      f = new();
      f.fill(100 + 13 * c, 0);
      env.src[side][c].directed.push_back(f);
      env.src[side][c].gap_min = gap;
      env.src[side][c].gap_max = gap;
    end
  endfunction

  // At a quiet point the sender has taken every byte of its class streams, sent or expired, so the
  // model's stream starts afresh from the next frame
  function void stream_resync(int side);
    for (int c = 0; c < 4; c++) begin
      env.arq[side].exp_stream[c].delete();
      env.arq[side].delim_at[c].delete();
    end
    env.arq[side].stream_check = 1;
  endfunction

  // Frame of payload length len as one flushed fragment; lengths 1 to 4 come as the remainder of a
  // frame cut at 256 bytes
  function bnh_frame frame_for_payload(int len);
    bnh_frame f;
    f = new();
    if (len <= 4) f.fill(252 + len, 0);
    else f.fill(len - 4, 0);
    return f;
  endfunction

  // Payload lengths for one class: a run of 64m+1 to 64m+4, count lengths of the sweep from 1 to
  // 256 in steps of stride, and the run again
  function void queue_mix(int side, int cls, int rotate, bit odd_runs, int count, int stride);
    int lens[$];
    if (odd_runs) for (int i = 0; i < 36; i++) lens.push_back(64 * (1 + i % 3) + 1 + (i / 3) % 4);
    for (int i = 0; i < count; i++) lens.push_back(1 + (i * stride + rotate) % 256);
    if (odd_runs) for (int i = 0; i < 36; i++) lens.push_back(64 * (1 + (i + 1) % 3) + 1 + (i / 3) % 4);
    foreach (lens[i]) env.src[side][cls].directed.push_back(frame_for_payload(lens[i]));
  endfunction

  function void set_gaps(int side, int lo, int hi);
    for (int c = 0; c < 4; c++) begin
      env.src[side][c].gap_min = lo;
      env.src[side][c].gap_max = hi;
      env.src[side][c].idle_pct = 0;
      env.src[side][c].frag_max = frag;
    end
  endfunction

  function void rx_print_stats(string what);
    for (int s = 0; s < 2; s++)
      bnh_log::info($sformatf(
                    "%s %s: %0d bursts, new %0d, resent %0d, SKIPs %0d, longest runs: SKIP %0d, short slots %0d, 64m+1..4 %0d, largest ACK body %0d B",
                    what, s ? "B->A" : "A->B", rx_bursts[s], rx_new[s], rx_resends[s], rx_skips[s],
                    rx_skip_run[s], rx_short_run[s], rx_odd_run[s], rx_ack_body[s]));
  endfunction

  function longint len_seen(int side, int len);
    return rx_len_new.exists((side << 16) | len) ? rx_len_new[(side<<16)|len] : 0;
  endfunction

  // Every payload length from lo to hi was sent new at least once
  function void expect_lengths(int side, int lo, int hi, string what);
    int missing;
    string first;
    missing = 0;
    first = "";
    for (int len = lo; len <= hi; len++)
      if (len_seen(side, len) == 0) begin
        if (missing == 0) first = $sformatf("%0d", len);
        missing++;
      end
    expect_true(missing == 0, {what, " lengths"}, $sformatf("every payload length %0d to %0d on air", lo, hi),
                $sformatf("%0d lengths missing, first %s", missing, first));
  endfunction

  function void expect_duty(int side, string what);
    real duty;
    duty = env.ch.air_cycles[side] == 0 ? 0.0 : real'(env.ch.ready_on_air[side]) / real'(env.ch.air_cycles[side]);
    bnh_log::info($sformatf("%s side %0d: %0d beats on air over %0d cycles, ready duty %0.3f, %0d underflows",
                            what, side, env.ch.beats_on_air[side], env.ch.air_cycles[side], duty,
                            env.ch.underflow_side[side]));
    expect_true(duty > 0.80 && duty < 0.83, $sformatf("%s duty side %0d", what, side), "ready on 80 to 83 % of cycles",
                $sformatf("%0.3f", duty));
  endfunction

  // Burst of a side whose parse is complete, newer than the given count of parses
  task wait_parsed(int side, longint after, longint limit, output bnh_parsed p);
    longint t0;
    t0 = bnh_log::cycle;
    while (env.bursts_parsed[side] <= after && bnh_log::cycle - t0 < limit && !env.stop_requested) cycles(1);
    p = env.last_parsed[side];
  endtask

  // TESTS

  // Worst legal mix of short flushed fragments at 160 Gbps raw, FEC off and RS(255,249), with and
  // without bit errors, SKIPs and retransmissions
  task t_rx_worst_mix();
    int modes[2] = '{0, 1};
    longint skips0;
    longint resends0;
    longint crc_fail[2];
    raw_mbps = 160000;
    burst_max = 32 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    bring_up(0);
    flush_idle_both(16);
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();

    foreach (modes[m]) begin
      string tag;
      tag = $sformatf("mode %0d", modes[m]);
      if (modes[m] != 0) fixed_mode_both(modes[m]);

      // Back to back, error-free: frames outpace the link, so every burst is full, and the peer
      // gets the beats in runs of 32 consecutive cycles
      bnh_log::info({tag, ": error-free mix"});
      env.ch.set_ber(0.0);
      for (int s = 0; s < 2; s++) begin
        set_gaps(s, 24, 48);
        for (int c = 0; c < num_classes; c++) queue_mix(s, c, 64 * c + 17 * m, 1, 256, 1);
        env.ch.rx_run[s] = 32;
      end
      wait_quiet(3000000, {tag, " error-free"});
      env.ch.rx_run[SIDE_A] = 0;
      env.ch.rx_run[SIDE_B] = 0;

      // Bit errors, a lifetime of about two exchanges and blocks destroyed in two bursts of every
      // three: retransmissions and SKIPs among the short fragments. The offered load stays below
      // the link's so that unsent fragments rarely expire, and the model's stream check is off
      // while they may.
      bnh_log::info({tag, ": BER 1e-4, lifetime 16 us"});
      skips0 = rx_skips[SIDE_A] + rx_skips[SIDE_B];
      resends0 = rx_resends[SIDE_A] + rx_resends[SIDE_B];
      for (int s = 0; s < 2; s++) begin
        env.arq[s].stream_check = 0;
        set_gaps(s, 40 * num_classes, 60 * num_classes);
        for (int c = 0; c < num_classes; c++) queue_mix(s, c, 64 * c + 5 + 17 * m, 0, 384 / num_classes, 7);
      end
      set_lifetime_both(16);
      env.ch.set_ber(1e-4);
      for (int b = 0; sources_busy() && !env.stop_requested; b++) begin
        env.ch.kill_block_next[SIDE_A] = (b % 3 != 2) ? 1 : -1;
        env.ch.kill_block_next[SIDE_B] = (b % 3 != 0) ? 1 : -1;
        wait_burst_start(SIDE_A);
      end
      env.ch.kill_block_next[SIDE_A] = -1;
      env.ch.kill_block_next[SIDE_B] = -1;
      env.ch.set_ber(0.0);
      set_lifetime_both(lifetime_us);
      for (int s = 0; s < 2; s++) tail_frames(s, 40);
      wait_quiet(3000000, {tag, " with errors"});
      for (int s = 0; s < 2; s++) stream_resync(s);
      expect_true(rx_skips[SIDE_A] + rx_skips[SIDE_B] > skips0, {tag, " SKIPs"}, "SKIPs among the short fragments",
                  "none");
      expect_true(rx_resends[SIDE_A] + rx_resends[SIDE_B] > resends0, {tag, " resends"},
                  "retransmissions among the short fragments", "none");
      rx_print_stats({tag, ", so far"});
    end

    drain();
    check_counters();
    rx_print_stats("worst mix");
    for (int s = 0; s < 2; s++) begin
      string dir;
      dir = s ? "B->A" : "A->B";
      expect_lengths(s, 1, 256, dir);
      expect_true(rx_odd_run[s] >= 20, {dir, " back to back"}, "a run of 20 slots of 64m+1 to 64m+4 bytes",
                  $sformatf("longest %0d", rx_odd_run[s]));
      expect_true(rx_short_run[s] >= 40, {dir, " back to back"}, "a run of 40 minimum slots",
                  $sformatf("longest %0d", rx_short_run[s]));
      expect_duty(s, "worst mix");
      crc_fail[s] = env.apb[1-s].cnt[RX_CNT_CRC_FAIL];
    end
    for (int m = 0; m < 4; m++)
      for (int k = 1; k <= 4; k++)
        bnh_log::info($sformatf("payload %0d bytes: %0d new from A, %0d new from B", 64 * m + k,
                                len_seen(SIDE_A, 64 * m + k), len_seen(SIDE_B, 64 * m + k)));
    bnh_log::info($sformatf("fragments failed at B %0d, at A %0d; frames allowed to expire from A %0d, from B %0d",
                            crc_fail[0], crc_fail[1], expiry_marked[0], expiry_marked[1]));
    expect_true(crc_fail[0] + crc_fail[1] > 0, "bit errors", "fragments failed at BER 1e-4", "none");
  endtask

  // A region that starts within 96 cycles after a region cut off in the middle of a fragment
  task t_rx_region_after_cut();
    int gaps[6] = '{1, 5, 24, 56, 80, 95};
    int bpb;
    int done;
    int replays;
    longint resent0;
    longint checked;
    burst_max = 32 * 1024;
    frag = 1024;
    bring_up(fec_given ? fec : 2);
    tx_limit_both(backlog_blocks());
    rx_start_watchers();
    bpb = 4 * env.irs_depth;
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    resent0 = env.arq[0].resent;

    for (int attempt = 0; done < 6 && attempt < 20 && !env.stop_requested; attempt++) begin
      int k;
      bnh_burst_rec prev;
      bnh_burst_rec rec;
      bnh_parsed pp;
      bnh_parsed pn;
      bnh_parsed pb;
      int cuts[$];
      int nb;
      int beats;
      longint parsed_a;
      longint parsed_b;
      longint rcvd0;
      longint rcvd1;
      int data_frags;

      k = done;

      // Earlier data burst whose start is replayed, cut inside a fragment's payload
      for (int tries = 0; tries < 8 && cuts.size() == 0 && !env.stop_requested; tries++) begin
        wait_parsed(SIDE_A, env.bursts_parsed[SIDE_A], 1000000, pp);
        for (int b = 1; b * pp.block_bytes < pp.region.size() && b <= 4; b++)
          foreach (pp.frags[i])
            if (pp.frags[i].h.ftype == FRAG_DATA && pp.frags[i].off + 32 < b * pp.block_bytes &&
                pp.frags[i].off + 32 + int'(pp.frags[i].h.len_m1) >= b * pp.block_bytes)
              cuts.push_back(b);
      end
      prev = pp.rec;
      if (cuts.size() == 0) begin
        bnh_log::error("cut point", "a block boundary inside a fragment payload", "none in the burst");
        break;
      end
      nb = cuts[$urandom_range(cuts.size() - 1)];
      beats = 1 + nb * bpb + $urandom_range(bpb - 1, 1);

      env.apb[SIDE_B].read_counter(RX_CNT_FRAG_RCVD, rcvd0);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.prefix_rec[SIDE_A] = prev;
      env.ch.prefix_beats[SIDE_A] = beats;
      env.ch.prefix_gap[SIDE_A] = gaps[k];
      while (env.ch.prefix_rec[SIDE_A] != null && !env.stop_requested) cycles(1);
      rec = env.ch.cur[SIDE_A];
      replays++;
      parsed_a = env.bursts_parsed[SIDE_A];
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      // Fragments counted received before A can send again, that is before any resend
      while (env.ch.airborne[SIDE_A] && !env.stop_requested) cycles(1);
      cycles(200);
      env.apb[SIDE_B].read_counter(RX_CNT_FRAG_RCVD, rcvd1);
      wait_parsed(SIDE_A, parsed_a, 100000, pn);
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 200000, pb);
      if (pn.rec != rec || !pb.ack_ok) begin
        bnh_log::error($sformatf("cut case %0d", k), "the burst after the cut and its ACK parsed", "missing");
        continue;
      end
      if (pn.frags.size() == 0) begin
        bnh_log::info($sformatf("cut case %0d: burst %0d carries no fragment, tried again", k, rec.index));
        continue;
      end

      data_frags = 0;
      foreach (pn.frags[i]) if (pn.frags[i].h.ftype == FRAG_DATA) data_frags++;
      expect_true(rcvd1 - rcvd0 >= data_frags, $sformatf("cut case %0d gap %0d received", k, gaps[k]),
                  $sformatf("at least the %0d fragments after the cut counted at B", data_frags),
                  $sformatf("%0d", rcvd1 - rcvd0));

      // Every fragment of the region after the cut is acknowledged in the answer
      foreach (pn.frags[i]) begin
        checked++;
        if (!pb.is_resolved(int'(pn.frags[i].h.seq)))
          bnh_log::error($sformatf("cut case %0d gap %0d", k, gaps[k]),
                         $sformatf("seq %0d of the region after the cut resolved", pn.frags[i].h.seq), "missing");
      end
      bnh_log::info($sformatf("cut case %0d: %0d beats of burst %0d replayed, cut %0d beats into block %0d, next header after %0d idle cycles, %0d fragments after it, %0d counted received at B",
                              k, beats, prev.index, beats - 1 - nb * bpb, nb, gaps[k], pn.frags.size(),
                              rcvd1 - rcvd0));
      done++;
    end
    env.ch.target_btype[SIDE_A] = -1;
    stop_traffic();
    drain();
    check_counters();
    expect_true(done == 6, "cut cases", "6 cut cases with fragments after the cut", $sformatf("%0d", done));
    expect_true(checked > 0, "cut cases", "fragments after the cut checked", "none");
    expect_true(env.arq[0].resent == resent0, "resends after cuts", "no fragment of the later region resent",
                $sformatf("%0d resent", env.arq[0].resent - resent0));
    expect_true(env.apb[SIDE_B].cnt[RX_CNT_TRUNC] == replays, "B bursts cut off",
                $sformatf("%0d, one per replay", replays), $sformatf("%0d", env.apb[SIDE_B].cnt[RX_CNT_TRUNC]));
    bnh_log::info($sformatf("%0d fragments after a cut checked acknowledged, %0d duplicates dropped at B",
                            checked, env.apb[SIDE_B].cnt[RX_CNT_DUP_DROP]));
  endtask

  // Each header at B's receive port with the beats on either side, for the cut cases
  typedef struct {
    longint cycle;
    bit [511:0] data;
    longint prev_cycle;  // last beat before the header
    bit [511:0] prev_data;
    longint next_cycle;  // first beat after the header, -1 not yet
  } cas_hdr_t;

  cas_hdr_t cas_hdrs[$];

  task cas_watch();
    longint last_cycle;
    bit [511:0] last_data;
    last_cycle = -1;
    forever begin
      @(posedge env.bb[SIDE_B].clk);
      if (!env.bb[SIDE_B].rx_valid) continue;
      if (cas_hdrs.size() != 0 && cas_hdrs[$].next_cycle < 0 && !env.bb[SIDE_B].rx_first)
        cas_hdrs[$].next_cycle = bnh_log::cycle;
      if (env.bb[SIDE_B].rx_first) begin
        cas_hdr_t h;
        h.cycle = bnh_log::cycle;
        h.data = env.bb[SIDE_B].rx_data;
        h.prev_cycle = last_cycle;
        h.prev_data = last_data;
        h.next_cycle = -1;
        cas_hdrs.push_back(h);
        if (cas_hdrs.size() > 64) void'(cas_hdrs.pop_front());
      end
      last_cycle = bnh_log::cycle;
      last_data = env.bb[SIDE_B].rx_data;
    end
  endtask

  // Burst as B would have heard it whole
  function bnh_parsed cas_whole(bnh_burst_rec r);
    bnh_burst_rec w;
    w = new();
    w.side = r.side;
    w.index = r.index;
    w.t_start = r.t_start;
    w.t_end = r.t_end;
    w.beats = r.beats;
    w.killed_block = -1;
    w.mode = r.mode;
    return env.parser.parse(w);
  endfunction

  // A DATA burst of A, P, reaches B as its header alone, so its ACK section is new to B. P's header
  // and section beats then reach B again just ahead of A's next DATA burst Q, whose header follows
  // the last section beat at once. Q's own section fails its CRC, so P's section is the only one B
  // can use: B's next burst must resend every seq that P shows missing. Sections of each form are
  // reached in turn, FEC off. At the ports Q's first region beat comes one or two cycles after its
  // header. It still reaches the parser after the check of P's section and after a short
  // expansion, since the parser without the fix applies these sections too.
  task t_cut_after_section();
    string form_name[3] = '{"ALL", "BITMAP", "RANGES"};
    int reached[3];
    int tried[3];
    int resends_checked;
    int stuck = -1;
    int span_goal;
    burst_max = 16 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    bring_up(0);
    corner_checks();
    span_goal = env.buf_bytes / 256 - 64;
    if (span_goal > 448) span_goal = 448;
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();
    rxq_gap_lo = 16;
    rxq_gap_hi = 40;
    rxq_traffic();
    wait_data_bursts(SIDE_A, 2, 1000000);
    wait_data_bursts(SIDE_B, 2, 1000000);
    fork
      cas_watch();
    join_none
    // A's beats reach B in runs of 32 consecutive cycles, so the replayed section, Q's header and
    // Q's first region beat arrive back to back
    env.ch.rx_run[SIDE_A] = 32;

    for (int attempt = 0; attempt < 36 && !env.stop_requested; attempt++) begin
      int want;
      int sec_beats;
      int missing[$];
      int resent;
      int form;
      bit [103:0] f;
      burst_hdr_t h;
      bnh_burst_rec rp;
      bnh_burst_rec rq;
      bnh_parsed pp;
      bnh_parsed pb;
      cas_hdr_t qh;
      bit sure_later[int];
      bit found;
      bit hit;
      longint parsed_b;
      string tag;

      want = (reached[0] == 0 && attempt < 6) ? 0 : (reached[1] == 0 && attempt < 18) ? 1 : 2;
      tag = $sformatf("case %0d, %s wanted", attempt, form_name[want]);

      // Holes A never fills keep its base back, so that each later section spans many words and
      // its expansion outlasts the few cycles before Q's region starts. Thirty-two holes make a BITMAP
      // section, and the first alone a RANGES section.
      if (want == 2 && hooks[SIDE_B].spoil_always.size() > 1) begin
        hooks[SIDE_B].spoil_always.delete();
        hooks[SIDE_B].spoil_always[stuck] = 1;
        wait_data_bursts(SIDE_B, int'(env.bursts_with_frags[SIDE_B]) + 2, 1000000);
      end
      if (want != 0 && stuck < 0) begin
        stuck = env.arq[SIDE_B].next_seq;
        for (int i = 0; i < 64; i += 2) hooks[SIDE_B].spoil_always[(stuck + i) & 'hFFFF] = 1;
        for (int i = 0; i < 60 && !env.stop_requested; i++) begin
          bnh_parsed q;
          wait_parsed(SIDE_A, env.bursts_parsed[SIDE_A], 400000, q);
          if (q != null && q.ack_ok && seq_diff(q.ack_end, q.ack_base) >= span_goal) break;
        end
        bnh_log::info($sformatf("seq %0d of B held back, A's sections now span %0d seqs", stuck,
                                seq_diff(env.last_parsed[SIDE_A].ack_end, env.last_parsed[SIDE_A].ack_base)));
      end

      wait_burst_start(SIDE_A);
      wait_burst_start(SIDE_B);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = 1;
      env.ch.trunc_with_last[SIDE_A] = 1;

      // P, cut to its header
      wait_burst_start(SIDE_A);
      rp = env.ch.cur[SIDE_A];
      while (rp.beats.size() == 0 && !env.stop_requested) cycles(1);
      if (rp.rx_beats != 1 || !bnh_codec::hdr_decode_clean(rp.beats[0][255:0], f)) begin
        env.ch.trunc_beats[SIDE_A] = 0;
        env.ch.target_btype[SIDE_A] = -1;
        bnh_log::info($sformatf("%s: A's burst %0d not cut to its header, tried again", tag, rp.index));
        continue;
      end
      h = burst_hdr_t'(f);
      sec_beats = (int'(h.ack_len) + 63) / 64;
      env.ch.prefix_rec[SIDE_A] = rp;
      env.ch.prefix_beats[SIDE_A] = 1 + sec_beats;
      env.ch.prefix_gap[SIDE_A] = 0;
      hooks[SIDE_A].ack_spoil_left = 1;

      // Q, with P's header and section just ahead of it
      while (env.ch.prefix_rec[SIDE_A] != null && !env.stop_requested) cycles(1);
      rq = env.ch.cur[SIDE_A];
      env.ch.target_btype[SIDE_A] = -1;
      pp = cas_whole(rp);
      if (!pp.ack_ok) begin
        bnh_log::error(tag, "P's ACK section well formed", "not parsed");
        continue;
      end
      form = pp.ack_form;
      tried[form]++;
      // The section arrived whole, so B's sender owes what it shows missing. The fragments A got
      // after building it stay to be checked against a later section.
      sure_later = env.arq[SIDE_B].sure;
      env.arq[SIDE_B].sure.delete();
      env.arq[SIDE_B].on_ack(pp, 1'b1);
      env.arq[SIDE_B].sure = sure_later;
      for (int x = pp.ack_base; seq_before(x & 'hFFFF, env.arq[SIDE_B].next_seq); x++)
        if (!pp.is_resolved(x & 'hFFFF) && env.arq[SIDE_B].sent.exists(x & 'hFFFF)) missing.push_back(x & 'hFFFF);

      while (env.ch.last_done[SIDE_A] != rq && !env.stop_requested) cycles(1);
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 200000, pb);

      // Reach: Q's header right after P's last section beat, and Q's first region beat within two
      // cycles of it, the closest A's transmitter allows
      found = 0;
      foreach (cas_hdrs[i])
        if (cas_hdrs[i].prev_data == rp.beats[sec_beats] && cas_hdrs[i].cycle >= rq.t_start) begin
          qh = cas_hdrs[i];
          found = 1;
        end
      hit = found && qh.prev_cycle == qh.cycle - 1 && qh.next_cycle >= 0 && qh.next_cycle <= qh.cycle + 2;
      if (hit) reached[form]++;

      resent = 0;
      if (pb != null)
        foreach (pb.frags[i])
          foreach (missing[j]) if (int'(pb.frags[i].h.seq) == missing[j]) resent++;
      bnh_log::info($sformatf("%s: P burst %0d %s section of %0d beats, base %0d end %0d; Q burst %0d header %s%0d cycles after its last beat, first region beat %0d after; B's burst %0d resends %0d of the %0d seqs P shows missing",
                              tag, rp.index, form_name[form], sec_beats, pp.ack_base, pp.ack_end, rq.index,
                              found ? "" : "not seen, ", found ? qh.cycle - qh.prev_cycle : -1,
                              found ? qh.next_cycle - qh.cycle : -1, pb == null ? -1 : pb.rec.index, resent,
                              missing.size()));
      if (pb == null || pb.rec.t_start < rq.t_start) begin
        bnh_log::error(tag, "B's burst after Q parsed", "none");
        continue;
      end
      if (missing.size() != 0) begin
        resends_checked += missing.size();
        // A burst too full for the rest carries them over, which the model's room check covers
        expect_true(resent == missing.size() || (resent != 0 && pb.used + 32 + 288 > burst_max), {tag, " resends"},
                    $sformatf("all %0d seqs P shows missing resent in B's next burst, or as many as fit",
                              missing.size()), $sformatf("%0d, %0d bytes used", resent, pb.used));
      end
      if (reached[0] != 0 && reached[1] != 0 && reached[2] != 0) break;
    end

    for (int k = 0; k < 3; k++)
      expect_true(reached[k] != 0, $sformatf("%s case reached", form_name[k]),
                  "Q's header right after P's last section beat, its first region beat within 2 cycles",
                  $sformatf("%0d of %0d tries", reached[k], tried[k]));
    expect_true(hooks[SIDE_A].ack_spoils != 0, "Q sections spoilt", "at least one", "none");
    expect_true(resends_checked != 0, "resends checked", "seqs shown missing by P", "none");
    env.ch.rx_run[SIDE_A] = 0;
    hooks[SIDE_B].spoil_always.delete();
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "cut_after_section");
    drain();
    check_counters();
    bnh_log::info($sformatf("cut after section: reached ALL %0d, BITMAP %0d, RANGES %0d; %0d missing seqs checked resent",
                            reached[0], reached[1], reached[2], resends_checked));
  endtask

  // ACK ready within 384 cycles after bursts without a usable region
  task t_rx_burst_shapes();
    string names[6] = '{"header without region", "region lost to a cut-off", "cut-off mid-region",
                        "fragment header failed after good ones", "failed burst header after a good burst",
                        "header alone ended by the hold limit"};
    int order[$];
    int done[6];
    int bpb;
    longint sure_checked;
    burst_max = 16 * 1024;
    frag = 1024;
    raw_mbps = 160000;
    exp_timeouts = '{-1, -1};
    hdr_fail_exact = 1;
    bring_up(fec_given ? fec : 2);
    tx_limit_both(backlog_blocks());
    rx_start_watchers();
    bpb = 4 * env.irs_depth;
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    for (int r = 0; r < 2; r++) for (int k = 0; k < 6; k++) order.push_back(k);
    order.shuffle();

    foreach (order[i]) begin
      int shape;
      bnh_burst_rec rec;
      bnh_parsed pa;
      bnh_parsed pb;
      bit [31:0] last;
      bit [31:0] worst;
      longint parsed_a;
      longint parsed_b;
      bit happened;
      shape = order[i];
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      case (shape)
        0: begin
          env.ch.trunc_beats[SIDE_A] = 1;
          env.ch.trunc_with_last[SIDE_A] = 1;
        end
        1: begin
          env.ch.trunc_beats[SIDE_A] = 1 + $urandom_range(bpb - 1, 1);
          env.ch.trunc_with_last[SIDE_A] = 0;
        end
        2: begin
          env.ch.trunc_beats[SIDE_A] = 1 + bpb + $urandom_range(bpb - 1, 1);
          env.ch.trunc_with_last[SIDE_A] = 0;
        end
        3: env.ch.kill_block_next[SIDE_A] = 1;
        4: env.ch.bad_after_gap[SIDE_A] = $urandom_range(40);
        default: begin
          env.ch.trunc_beats[SIDE_A] = 1;
          env.ch.trunc_with_last[SIDE_A] = 0;
        end
      endcase

      // The targeted burst takes its action when it starts; the latency is cleared during it
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      env.apb[SIDE_B].write(REG_ACK_LAT_WORST, 0);
      parsed_a = env.bursts_parsed[SIDE_A];
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      wait_parsed(SIDE_A, parsed_a, 100000, pa);
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      env.apb[SIDE_B].read(REG_ACK_LAT_LAST, last);
      env.apb[SIDE_B].read(REG_ACK_LAT_WORST, worst);
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.kill_block_next[SIDE_A] = -1;
      env.ch.bad_after_gap[SIDE_A] = -1;

      case (shape)
        0, 1, 2, 5: happened = rec.rx_beats > 0 && rec.beats.size() > rec.rx_beats;
        3: happened = rec.killed_block == 1;
        default: happened = rec.bad_after_gap >= 0;
      endcase
      if (shape == 4 && happened) hdr_corrupted_heard[SIDE_B]++;
      bnh_log::info($sformatf("shape %0d (%s) on burst %0d of %0d beats%s: ACK_LAT_LAST %0d, ACK_LAT_WORST %0d",
                              shape, names[shape], rec.index, rec.beats.size(),
                              happened ? "" : ", not applied", last[15:0], worst[15:0]));
      if (!happened) continue;
      done[shape]++;
      expect_true(last[15:0] >= 1 && last[15:0] <= 384, $sformatf("shape %0d ACK_LAT_LAST", shape),
                  "1 to 384 cycles", $sformatf("%0d", last[15:0]));
      expect_true(worst[15:0] >= 1 && worst[15:0] <= 384, $sformatf("shape %0d ACK_LAT_WORST", shape),
                  "1 to 384 cycles", $sformatf("%0d", worst[15:0]));

      // The answer acknowledges every fragment that surely arrived before the loss
      if (pa.rec == rec && pb.ack_ok)
        foreach (pa.frags[j])
          if (pa.sure_upto(pa.frags[j].slot_end)) begin
            sure_checked++;
            if (!pb.is_resolved(int'(pa.frags[j].h.seq)))
              bnh_log::error($sformatf("shape %0d answer", shape),
                             $sformatf("seq %0d received before the loss resolved", pa.frags[j].h.seq), "missing");
          end
    end
    env.ch.target_btype[SIDE_A] = -1;
    stop_traffic();
    drain();
    check_counters();
    for (int k = 0; k < 6; k++)
      expect_true(done[k] == 2, $sformatf("shape %0d", k), $sformatf("%s twice", names[k]), $sformatf("%0d times", done[k]));
    bnh_log::info($sformatf("%0d fragments received before a loss checked acknowledged", sure_checked));
    expect_true(sure_checked > 0, "shapes", "fragments before a loss checked", "none");
  endtask

  // A hole at an unaligned base held while the sender fills the whole window
  task t_rx_window_unaligned();
    int window;
    int hole;
    int reached;
    longint resent0;
    longint base_seen;
    longint unresolved;
    longint t0;
    bnh_parsed pb;
    window = env.buf_bytes / 256;
    burst_max = (window > 1024) ? 256 * 1024 : 32 * 1024;
    frag = 256;
    bring_up(0);
    flush_idle_both(16);
    rx_start_watchers();

    // One whole frame per fragment, so that the fragment before the hole is delivered and freed
    traffic(SIDE_A, 1000000, 61, 252, 0, 0);
    set_gaps(SIDE_A, 24, 32);
    wait_data_bursts(SIDE_A, 2, 1000000);
    resent0 = env.arq[0].resent;

    // The hole sits at a seq not yet sent, high in its 64-seq word, so that the seqs just below
    // hole + WINDOW share its bitmap word
    hole = ((env.arq[0].next_seq + 2 * burst_max / 288 + 64) & ~63) + 63 - $urandom_range(15);
    env.ch.spoil_seq[SIDE_A] = hole;
    bnh_log::info($sformatf("hole at seq %0d (%0d mod 64), window %0d", hole, hole % 64, window));

    // Fill: the sender keeps next_seq - oldest below WINDOW, so it may send up to hole + WINDOW - 2
    t0 = bnh_log::cycle;
    reached = 0;
    while (reached < window - 1 && bnh_log::cycle - t0 < 1500000 && !env.stop_requested) begin
      cycles(500);
      if (seq_before(hole, env.arq[0].next_seq)) reached = seq_diff(env.arq[0].next_seq, hole);
    end
    for (int c = 0; c < num_classes; c++)
      bnh_log::info($sformatf("class %0d credit as B last reported it: reserved %0d, freed %0d, capacity %0d",
                              c, env.arq[0].reserved[c], env.arq[0].freed_abs[c], env.arq[0].cap[c]));
    expect_true(reached == window - 1, "window fill", $sformatf("seqs up to hole + %0d sent", window - 2),
                $sformatf("next seq at hole + %0d", reached));

    // Two more exchanges with the window full, then the answer must show it all received
    for (int i = 0; i < 2; i++) wait_parsed(SIDE_B, env.bursts_parsed[SIDE_B], 1000000, pb);
    expect_true(seq_diff(env.arq[0].next_seq, hole) == window - 1, "window fill", "sender held at the window",
                $sformatf("next seq at hole + %0d", seq_diff(env.arq[0].next_seq, hole)));
    base_seen = pb.ack_base;
    expect_true(pb.ack_ok && pb.ack_base == hole, "ACK base", $sformatf("%0d, the hole", hole),
                $sformatf("%0d", pb.ack_base));
    unresolved = 0;
    for (int i = 1; i < window - 1; i++)
      if (!pb.is_resolved((hole + i) & 'hFFFF)) begin
        if (unresolved == 0)
          bnh_log::error("window", $sformatf("every seq of (%0d, %0d] resolved", hole, hole + window - 2),
                         $sformatf("seq %0d missing", (hole + i) & 'hFFFF));
        unresolved++;
      end
    bnh_log::info($sformatf("window full: ACK base %0d, %0d of %0d seqs above it missing, hole spoilt %0d times",
                            base_seen, unresolved, window - 2, env.ch.spoil_count[SIDE_A]));

    env.ch.spoil_seq[SIDE_A] = -1;
    stop_traffic();
    drain();
    check_counters();
    expect_true(env.ch.spoil_count[SIDE_A] > 0, "hole", "spoilt at least once", "never sent");
    expect_true(env.arq[0].resent - resent0 == env.ch.spoil_count[SIDE_A], "resends",
                $sformatf("%0d, one per spoilt copy of the hole", env.ch.spoil_count[SIDE_A]),
                $sformatf("%0d", env.arq[0].resent - resent0));
    expect_true(env.apb[SIDE_A].cnt[CNT_FRAG_RESENT] == env.arq[0].resent, "A fragments resent",
                $sformatf("%0d as on air", env.arq[0].resent), $sformatf("%0d", env.apb[SIDE_A].cnt[CNT_FRAG_RESENT]));
  endtask

  // No bb_tx underflow at 160 Gbps raw under the planner's worst mix
  task t_tx_rate_160();
    longint beats0[2];
    longint t0;
    raw_mbps = 160000;
    burst_max = 64 * 1024;
    frag = 256;
    lifetime_us = 60000;
    exp_timeouts = '{-1, -1};
    bring_up(fec_given ? fec : 0);
    flush_idle_both(8);
    tx_limit_both(backlog_blocks());
    egress_ready(100);
    rx_start_watchers();
    for (int s = 0; s < 2; s++) beats0[s] = env.ch.beats_on_air[s];

    // Short flushed fragments, 65 bytes above all, from both sides, faster than the link takes them
    for (int s = 0; s < 2; s++) begin
      set_gaps(s, 12, 16 * num_classes);
      for (int c = 0; c < num_classes; c++)
        for (int i = 0; i < 3000; i++)
          env.src[s][c].directed.push_back(frame_for_payload(i % 5 == 4 ? 1 + $urandom_range(299) : 65));
    end

    // Retransmissions and a large ACK section: bit errors both ways, and blocks destroyed now and then
    env.ch.set_ber(1e-4);
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 90000 && !env.stop_requested) begin
      env.ch.kill_block_next[SIDE_A] = ($urandom_range(2) == 0) ? 1 : -1;
      env.ch.kill_block_next[SIDE_B] = ($urandom_range(2) == 0) ? 1 : -1;
      wait_burst_start(SIDE_A);
    end

    // SKIP runs: every block after the first of A's bursts destroyed for two lifetimes
    for (int s = 0; s < 2; s++) env.arq[s].stream_check = 0;
    set_lifetime_both(20);
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 2 * 20 * 384 && !env.stop_requested) begin
      env.ch.kill_block_next[SIDE_A] = 1;
      env.ch.kill_block_next[SIDE_B] = ($urandom_range(2) == 0) ? 1 : -1;
      wait_burst_start(SIDE_A);
    end
    env.ch.kill_block_next[SIDE_A] = -1;
    env.ch.kill_block_next[SIDE_B] = -1;
    cycles(30000);
    env.ch.set_ber(0.0);
    set_lifetime_both(lifetime_us);
    stop_all();
    for (int s = 0; s < 2; s++) tail_frames(s, 40);
    wait_quiet(3000000, "tx rate");
    drain();
    check_counters();
    rx_print_stats("tx rate");
    for (int s = 0; s < 2; s++) begin
      string dir;
      longint checked;
      dir = s ? "B" : "A";
      checked = env.ch.beats_on_air[s] - beats0[s];
      expect_duty(s, "tx rate");
      expect_true(env.ch.ready_on_air[s] == env.ch.beats_on_air[s], {dir, " underflow check"},
                  "a beat taken on every ready cycle between first and last",
                  $sformatf("%0d ready cycles, %0d beats", env.ch.ready_on_air[s], env.ch.beats_on_air[s]));
      expect_true(checked >= 15000, {dir, " underflow check"}, "at least 15000 beats checked",
                  $sformatf("%0d", checked));
      expect_true(len_seen(s, 65) >= 200, {dir, " 65-byte fragments"}, "at least 200 sent",
                  $sformatf("%0d", len_seen(s, 65)));
    end
    expect_true(rx_skip_run[SIDE_A] >= 8, "A SKIP runs", "a run of 8 SKIPs in one burst",
                $sformatf("longest %0d", rx_skip_run[SIDE_A]));
    expect_true(rx_resends[SIDE_A] > 0, "A resends", "retransmissions in A's bursts", "none");
    expect_true(rx_ack_body[SIDE_A] >= 32, "A ACK section", "an ACK body of at least 32 bytes",
                $sformatf("largest %0d", rx_ack_body[SIDE_A]));
  endtask

  // Tests of this group, dispatched by name
  task run_rx(output bit found);
    found = 1;
    case (name)
      "rx_worst_mix": t_rx_worst_mix();
      "rx_region_after_cut": t_rx_region_after_cut();
      "cut_after_section": t_cut_after_section();
      "rx_burst_shapes": t_rx_burst_shapes();
      "rx_window_unaligned": t_rx_window_unaligned();
      "tx_rate_160": t_tx_rate_160();
      default: found = 0;
    endcase
  endtask
