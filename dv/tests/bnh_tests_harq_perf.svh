  // HARQ MEASUREMENTS

  localparam bit [31:0] FEC_HARQ_BIT = 32'h40;
  localparam int STATUS_HARQ_BIT = 28;
  localparam int HARQ_FIRST_BURST = 3;  // window over A's bursts with fragments 3 to 10
  localparam int HARQ_LAST_BURST = 10;

  // Figures of one part of a HARQ measurement
  longint harq_bytes;
  longint harq_span;
  longint harq_cnt_from[2][NUM_CNT];
  longint harq_cnt_to[2][NUM_CNT];

  function longint harq_delta(int side, int i);
    return harq_cnt_to[side][i] - harq_cnt_from[side][i];
  endfunction

  // EXCHANGE TIMELINE
  // Bursts of one part as the channel delivered them: A's with their burst_num and fragments, B's
  // with the credit A's model holds once it has taken B's ACK section
  typedef struct {
    int     index;
    int     num;
    int     mode;
    longint t_start;
    longint t_end;
    int     frags;
    int     skips;
    longint bytes;
    longint credit;
  } xchg_burst_t;

  xchg_burst_t xchg_bursts[2][$];
  bit xchg_watching;

  task xchg_watch();
    bnh_parsed seen[2];
    seen = env.last_parsed;
    while (xchg_watching && !env.stop_requested) begin
      for (int s = 0; s < 2; s++)
        if (env.last_parsed[s] != seen[s] && env.last_parsed[s] != null) begin
          bnh_parsed p;
          xchg_burst_t b;
          p = env.last_parsed[s];
          seen[s] = p;
          b.index = p.rec.index;
          b.num = p.ok ? int'(p.hdr.burst_num) : -1;
          b.mode = p.mode;
          b.t_start = p.rec.t_start;
          b.t_end = p.rec.t_end;
          b.frags = 0;
          b.skips = 0;
          b.bytes = 0;
          foreach (p.frags[i])
            if (p.frags[i].h.ftype == FRAG_DATA) begin
              b.frags++;
              b.bytes += longint'(p.frags[i].h.len_m1) + 1;
            end else b.skips++;
          b.credit = 0;
          for (int c = 0; c < env.num_classes; c++)
            b.credit += longint'(env.arq[SIDE_A].cap[c]) -
                (env.arq[SIDE_A].reserved[c] - env.arq[SIDE_A].freed_abs[c]);
          xchg_bursts[s].push_back(b);
        end
      cycles(16);
    end
  endtask

  // Cycle of B's first event of a kind for a burst, at or after a cycle; -1 when none
  function longint xchg_at(string kind, int num, longint after);
    foreach (bnh_harq_probe::ev[i])
      if (bnh_harq_probe::ev[i].side == SIDE_B && bnh_harq_probe::ev[i].kind == kind &&
          bnh_harq_probe::ev[i].burst == num && bnh_harq_probe::ev[i].cycle >= after)
        return bnh_harq_probe::ev[i].cycle;
    return -1;
  endfunction

  function string xchg_rel(longint t, longint t0);
    return (t < 0 || t0 < 0) ? "-1" : $sformatf("%0d", t - t0);
  endfunction

  // One line per exchange of A's bursts first to last (indices of A's bursts): B's view of burst N
  // from its last beat (the probes read these inside the design), then the ACK section B built
  // after N + 1 and the size of N + 2
  function void xchg_print(bit harq, int first, int last, longint from);
    for (int k = 0; k < xchg_bursts[SIDE_A].size(); k++) begin
      xchg_burst_t n;
      xchg_burst_t n2;
      int num;
      int held;
      int replay;
      int recovered;
      int released;
      int delivered;
      longint replay_from;
      longint replay_to;
      longint replay_cw;
      longint replay_failed;
      longint last_late;
      longint last_dlv;
      longint t0;
      longint t_answer;
      longint t_ir;
      longint t_next_last;
      longint ack_at;
      longint free_blks;
      longint credit;
      n = xchg_bursts[SIDE_A][k];
      if (n.index < first || n.index >= last || n.num < 0) continue;
      num = n.num;
      t0 = xchg_at("rx_last", num, from);
      t_answer = -1;
      foreach (bnh_harq_probe::ev[i])
        if (t_answer < 0 && t0 >= 0 && bnh_harq_probe::ev[i].side == SIDE_B &&
            bnh_harq_probe::ev[i].kind == "tx_first" && bnh_harq_probe::ev[i].cycle > t0)
          t_answer = bnh_harq_probe::ev[i].cycle;
      t_ir = xchg_at("ir_end", (num + 1) & 'hFFFF, from);
      t_next_last = xchg_at("rx_last", (num + 1) & 'hFFFF, from);
      held = 0;
      replay = -1;
      replay_from = -1;
      replay_to = -1;
      replay_cw = 0;
      replay_failed = 0;
      ack_at = -1;
      free_blks = -1;
      foreach (bnh_harq_probe::ev[i]) begin
        harq_probe_ev_t e;
        e = bnh_harq_probe::ev[i];
        if (e.side != SIDE_B || e.cycle < from) continue;
        if (e.kind == "hold" && e.burst == num) held++;
        if (e.kind == "replay" && e.burst == num && replay < 0) begin
          replay = int'(e.a);
          replay_from = e.b;
          replay_to = e.cycle;
          replay_cw = e.c >> 32;
          replay_failed = e.c & 'hFFFFFFFF;
        end
        if (e.kind == "ack_done" && e.burst == ((num + 1) & 'hFFFF) && ack_at < 0) begin
          ack_at = e.cycle;
          free_blks = e.a;
        end
      end
      recovered = 0;
      released = 0;
      delivered = 0;
      last_late = -1;
      last_dlv = -1;
      if (replay >= 0)
        foreach (bnh_harq_probe::ev[i]) begin
          harq_probe_ev_t e;
          e = bnh_harq_probe::ev[i];
          if (e.side != SIDE_B || e.burst != replay || e.cycle < from) continue;
          if (e.kind == "late") begin
            if (e.a != 0) recovered++;
            else released++;
            last_late = e.cycle;
          end
          if (e.kind == "delivered") begin
            delivered++;
            last_dlv = e.cycle;
          end
        end
      credit = -1;
      for (int i = 0; i < xchg_bursts[SIDE_B].size(); i++)
        if (credit < 0 && ack_at >= 0 && xchg_bursts[SIDE_B][i].t_start > ack_at)
          credit = xchg_bursts[SIDE_B][i].credit;
      n2.mode = -1;
      n2.frags = -1;
      n2.bytes = -1;
      for (int i = 0; i < xchg_bursts[SIDE_A].size(); i++)
        if (xchg_bursts[SIDE_A][i].num == ((num + 2) & 'hFFFF) && xchg_bursts[SIDE_A][i].t_start > n.t_start)
          n2 = xchg_bursts[SIDE_A][i];
      $display("%s", {$sformatf("HARQ TIMELINE harq %0d burst %0d mode %0d frags %0d skips %0d bytes %0d ", harq, num,
                                n.mode, n.frags, n.skips, n.bytes),
                      $sformatf("last_beat %0d answer %s ir_in %s replay_start %s replay_end %s ", t0,
                                xchg_rel(t_answer, t0), xchg_rel(t_ir, t0), xchg_rel(replay_from, t0),
                                xchg_rel(replay_to, t0)),
                      $sformatf("replay_cw %0d failed_again %0d held %0d recovered %0d released %0d ", replay_cw,
                                replay_failed, held, recovered, released),
                      $sformatf("last_verdict %s delivered %0d last_delivered %s next_last_beat %s next_ack %s ",
                                xchg_rel(last_late, t0), delivered, xchg_rel(last_dlv, t0),
                                xchg_rel(t_next_last, t0), xchg_rel(ack_at, t0)),
                      $sformatf("store_free_bytes %0d credit_blocks %0d next2_mode %0d next2_frags %0d next2_bytes %0d",
                                free_blks * 256, credit, n2.mode, n2.frags, n2.bytes)});
    end
  endfunction

  // One part of a measurement in the goodput configuration of the release targets, with HARQ
  // offered at both ends or at neither. The first part resets both ends. A later part takes the
  // link down once the traffic of the part before has drained, and brings it up again, because
  // FEC.HARQ takes effect at link-up. Both parts restart the channel's own error sequences from the
  // test's seed, so they see the same error gaps.
  task harq_part(int fec_mode, bit harq, real ber_value, bit first_part);
    int from;
    int data_idx[$];
    bit [31:0] status;
    longint t0;
    t0 = bnh_log::cycle;
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 1024 * 1024 : env.buf_bytes / 4;
    frag = 1024;
    lifetime_us = 500;
    if (first_part) begin
      reset_all();
      configure_both(fec_mode);
    end else begin
      link_stable = 0;
      quiet_both();
    end
    for (int s = 0; s < 2; s++) begin
      bit [31:0] fec_reg;
      env.apb[s].read(REG_FEC, fec_reg);
      env.apb[s].write(REG_FEC, harq ? fec_reg | FEC_HARQ_BIT : fec_reg & ~FEC_HARQ_BIT);
    end
    link_up_both();
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read(REG_STATUS, status);
      expect_true(status[STATUS_HARQ_BIT] == harq, $sformatf("side %0d STATUS.HARQ", s),
                  $sformatf("%0d after link-up", harq), $sformatf("%0d", status[STATUS_HARQ_BIT]));
    end
    stats_both();
    for (int s = 0; s < 2; s++) harq_cnt_from[s] = env.apb[s].cnt;

    from = env.ch.bursts[SIDE_A];
    bnh_harq_probe::ev.delete();
    bnh_harq_probe::pending.delete();
    bnh_harq_probe::record = 1;
    xchg_bursts[SIDE_A].delete();
    xchg_bursts[SIDE_B].delete();
    xchg_watching = 1;
    fork
      xchg_watch();
    join_none
    env.ch.reseed_errors(bnh_log::seed);
    env.ch.set_ber(ber_value);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    env.arq[SIDE_A].stream_check = 0;
    fork
      mark_lossy();
    join_none

    // A's bursts with fragments of this part
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + HARQ_LAST_BURST + 1, 4000000);
    for (int i = from; i < env.start_data[SIDE_A].size(); i++)
      if (env.start_data[SIDE_A][i]) data_idx.push_back(i);
    harq_bytes = 0;
    harq_span = 0;
    if (data_idx.size() > HARQ_LAST_BURST)
      burst_window(data_idx[HARQ_FIRST_BURST-1], data_idx[HARQ_LAST_BURST], harq_bytes, harq_span);
    $display("HARQ GOODPUT harq %0d fec %0d ber %0.1e bytes %0d cycles %0d gbps %0.2f bursts %0d to %0d",
             harq, fec_mode, ber_value, harq_bytes, harq_span, gbps(harq_bytes, harq_span), HARQ_FIRST_BURST,
             HARQ_LAST_BURST);
    expect_true(harq_span > 0, "HARQ goodput window",
                $sformatf("%0d bursts of A with fragments", HARQ_LAST_BURST + 1), "too few");

    // Noisy traffic stops here, and what is still held or unsent finishes on a clean channel
    goodput_finish();
    for (int s = 0; s < 2; s++) harq_cnt_to[s] = env.apb[s].cnt;

    // The exchanges of bursts 3 to 10, whose last ones end during the clean drain
    if (data_idx.size() > HARQ_LAST_BURST)
      xchg_print(harq, data_idx[HARQ_FIRST_BURST-1], data_idx[HARQ_LAST_BURST], t0);
    xchg_watching = 0;
    bnh_harq_probe::record = 0;
    bnh_harq_probe::ev.delete();
    bnh_harq_probe::pending.delete();
    $display("HARQ COUNTERS harq %0d cw_failed %0d cw_kept %0d cw_not_kept %0d held %0d recovered %0d released %0d ir_sent %0d ir_accepted %0d ir_rejected %0d failed_again %0d resent %0d sent %0d",
             harq, harq_delta(SIDE_B, CNT_CW_FAILED), harq_delta(SIDE_B, CNT_CW_KEPT),
             harq_delta(SIDE_B, CNT_CW_NOT_KEPT), harq_delta(SIDE_B, CNT_FRAG_HELD),
             harq_delta(SIDE_B, CNT_HELD_RECOVERED), harq_delta(SIDE_B, CNT_HELD_RELEASED),
             harq_delta(SIDE_A, CNT_IR_SENT), harq_delta(SIDE_B, CNT_IR_ACCEPTED),
             harq_delta(SIDE_B, CNT_IR_REJECTED), harq_delta(SIDE_B, CNT_CW_FAILED_AGAIN),
             harq_delta(SIDE_A, CNT_FRAG_RESENT), harq_delta(SIDE_A, CNT_FRAG_SENT));
    $display("HARQ CYCLES harq %0d from %0d to %0d cycles %0d", harq, t0, bnh_log::cycle, bnh_log::cycle - t0);
  endtask

  function void harq_default_build_only();
    if (env.buf_bytes < 2 * 1024 * 1024)
      bnh_log::error("HARQ measurement build", "the default build (2 MiB)",
                     $sformatf("%0d bytes of buffer", env.buf_bytes));
  endfunction

  // RS(255,249) at BER 5e-4: HARQ at both ends must reach 105 Gbps over bursts 3 to 10. The same
  // seed with HARQ off is printed beside it and not judged.
  task t_harq_goodput_5e4();
    real off_gbps;
    real on_gbps;
    real ber_value;
    harq_default_build_only();
    ber_value = ber_given ? ber : 5e-4;
    harq_part(1, 0, ber_value, 1);
    off_gbps = gbps(harq_bytes, harq_span);
    harq_part(1, 1, ber_value, 0);
    on_gbps = gbps(harq_bytes, harq_span);
    $display("HARQ GOODPUT SUMMARY fec 1 ber %0.1e off_gbps %0.2f on_gbps %0.2f target_gbps 105.00", ber_value,
             off_gbps, on_gbps);
    expect_true(on_gbps >= 105.0, "HARQ goodput", "at least 105 Gbps with HARQ", $sformatf("%0.2f Gbps", on_gbps));
  endtask

  // RS(255,239) at BER 1e-3: the replay must recover at least 99 % of the failed codewords, HARQ
  // must cut the fragments sent again to at most a tenth, and its goodput must not fall below
  // HARQ off at the same seed
  task t_harq_recovery_1e3();
    real off_gbps;
    real on_gbps;
    real ber_value;
    longint resent_off;
    longint resent_on;
    longint failed;
    longint recovered;
    real recovered_pct;
    real resent_pct;
    harq_default_build_only();
    ber_value = ber_given ? ber : 1e-3;
    harq_part(2, 0, ber_value, 1);
    off_gbps = gbps(harq_bytes, harq_span);
    resent_off = harq_delta(SIDE_A, CNT_FRAG_RESENT);
    harq_part(2, 1, ber_value, 0);
    on_gbps = gbps(harq_bytes, harq_span);
    resent_on = harq_delta(SIDE_A, CNT_FRAG_RESENT);
    failed = harq_delta(SIDE_B, CNT_CW_FAILED);
    recovered = harq_delta(SIDE_B, CNT_CW_KEPT) - harq_delta(SIDE_B, CNT_CW_FAILED_AGAIN);
    recovered_pct = failed > 0 ? 100.0 * real'(recovered) / real'(failed) : 0.0;
    resent_pct = resent_off > 0 ? 100.0 * real'(resent_on) / real'(resent_off) : 0.0;
    $display("HARQ RECOVERY fec 2 ber %0.1e cw_failed %0d cw_recovered %0d recovered_pct %0.2f resent_off %0d resent_on %0d resent_pct %0.2f off_gbps %0.2f on_gbps %0.2f",
             ber_value, failed, recovered, recovered_pct, resent_off, resent_on, resent_pct, off_gbps, on_gbps);

    // A run without a failed codeword measures nothing, so it fails
    expect_true(failed > 0, "HARQ recovery", "failed codewords to recover", "none");
    expect_true(recovered_pct >= 99.0, "HARQ recovery", "at least 99 % of failed codewords recovered",
                $sformatf("%0d of %0d", recovered, failed));
    expect_true(resent_off > 0, "HARQ resends", "fragments sent again with HARQ off", "none");
    expect_true(10 * resent_on <= resent_off, "HARQ resends", $sformatf("at most 10 %% of %0d", resent_off),
                $sformatf("%0d", resent_on));
    expect_true(on_gbps > 0.0 && on_gbps >= off_gbps, "HARQ goodput",
                $sformatf("at least %0.2f Gbps as with HARQ off", off_gbps), $sformatf("%0.2f Gbps", on_gbps));
  endtask

  // CHANNEL ACTIONS FOR HARQ

  // Counters of B over one armed action on A's next DATA burst, read once A has started the burst
  // after B's answer. Every other burst is clean, so the deltas are the action's alone.
  task harq_channel_step(bnh_burst_act a, string what, int cw_failed, int cw_corrected, int symbols,
                         int ack_failed);
    longint cnt_before[NUM_CNT];
    longint cnt_after[NUM_CNT];
    int ids[4];
    int want[4];
    ids = '{CNT_CW_FAILED, CNT_CW_CORRECTED, CNT_SYM_CORRECTED, CNT_ACK_FAIL};
    want = '{cw_failed, cw_corrected, symbols, ack_failed};
    a.need_data = 1;
    env.apb[SIDE_B].bnh_stats();
    cnt_before = env.apb[SIDE_B].cnt;
    env.ch.arm(SIDE_A, a);
    while (env.ch.armed[SIDE_A].size() != 0 && !env.stop_requested) cycles(10);
    wait_burst_start(SIDE_B);
    wait_burst_start(SIDE_A);
    env.apb[SIDE_B].bnh_stats();
    cnt_after = env.apb[SIDE_B].cnt;
    foreach (ids[i])
      expect_true(cnt_after[ids[i]] - cnt_before[ids[i]] == want[i], $sformatf("channel %s counter %0d", what, ids[i]),
                  $sformatf("%0d more", want[i]), $sformatf("%0d more", cnt_after[ids[i]] - cnt_before[ids[i]]));
  endtask

  // The channel's actions that need no HARQ, on a clean RS(255,239) link: a block's codewords all
  // killed at t+1 symbol errors and all corrected at t, and an ACK CRC spoilt as sent, which the
  // decoder must pass on untouched. The killed block is the first, so the ACK section in it fails
  // too. The flips put in an IR entry are checked against the code.
  task t_harq_channel();
    bnh_burst_act a;
    int t;
    t = bnh_codec::mode_t_int(2);
    burst_max = 16 * 1024;
    bring_up(2);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 400000);

    a = new();
    a.kill_offset = 600;
    harq_channel_step(a, "kill", env.irs_depth, 0, 0, 1);
    a = new();
    a.kill_offset = 600;
    a.kill_syms = t;
    harq_channel_step(a, "kill at t", 0, env.irs_depth, env.irs_depth * t, 0);
    a = new();
    a.ack_crc = 1;
    harq_channel_step(a, "ACK CRC", 0, 0, 0, 1);

    for (int n = 0; n < 50; n++) begin
      bit [255:0] flips;
      int word;
      word = $urandom_range(9);
      flips = env.ch.golay_flips(word);
      expect_true($countones(flips) == 4 && bnh_codec::hdr_worst_word_errors('0, flips) == 4,
                  "channel IR flips", $sformatf("four flips in word %0d", word),
                  $sformatf("%0d flips, worst word %0d", $countones(flips), bnh_codec::hdr_worst_word_errors('0, flips)));
    end
    stop_traffic();
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_harq_perf(output bit found);
    found = 1;
    case (name)
      "harq_goodput_5e4": t_harq_goodput_5e4();
      "harq_recovery_1e3": t_harq_recovery_1e3();
      "harq_channel": t_harq_channel();
      default: found = 0;
    endcase
  endtask
