  // INCREMENTAL-REDUNDANCY HARQ

  bnh_harq_hook harq_hooks[2];

  // Both ends reset, configured with their HARQ offers and linked; STATUS.HARQ is checked at both
  task harq_bring_up(int fec_mode, bit offer_a = 1, bit offer_b = 1);
    env.harq = new(env.bb[0], env.bb[1], env.buf_bytes, env.irs_depth, env.num_classes);
    env.harq.set_burst_max(burst_max);
    env.harq.dir[0].arq = env.arq[0];
    env.harq.dir[1].arq = env.arq[1];
    for (int s = 0; s < 2; s++) begin
      harq_hooks[s] = new(env.irs_depth);
      env.ch.hook[s] = harq_hooks[s];
    end
    reset_all();
    env.apb[SIDE_A].harq_offer = offer_a;
    env.apb[SIDE_B].harq_offer = offer_b;
    configure_both(fec_mode);
    link_up_both();
    harq_status(offer_a && offer_b);
    harq_hold_ready();
  endtask

  // No fragment is held until the reorder store has prepared its held-slot table after a clk reset
  task harq_hold_ready();
    for (int d = 0; d < 2; d++)
      while (bnh_log::cycle < env.harq.dir[d].rst_rise + env.harq.dir[d].hold_off + 64 && !env.stop_requested)
        cycles(64);
  endtask

  task harq_status(bit want);
    for (int s = 0; s < 2; s++) begin
      bit [31:0] st;
      env.apb[s].read(REG_STATUS, st);
      if (st[STATUS_HARQ_BIT] != want)
        bnh_log::error($sformatf("side %0d STATUS.HARQ", s), $sformatf("%0d", want),
                       $sformatf("%0d (HARQ %s on the link)", st[STATUS_HARQ_BIT], st[STATUS_HARQ_BIT] ? "active" : "inactive"));
    end
    if (env.harq.active != want)
      bnh_log::error("SETUP_ACK harq field", $sformatf("%0d", want), $sformatf("%0d", env.harq.active));
  endtask

  // Waits until the armed hook of a side has hit a burst and that burst has ended
  task harq_hit(int side, longint limit, output bnh_burst_rec rec);
    int n0;
    longint t0;
    n0 = harq_hooks[side].applied;
    t0 = bnh_log::cycle;
    rec = null;
    while (harq_hooks[side].applied == n0 && bnh_log::cycle - t0 < limit && !env.stop_requested) cycles(50);
    if (harq_hooks[side].applied == n0) begin
      bnh_log::error($sformatf("side %0d HARQ errors", side), "a burst that takes the armed errors", "none");
      harq_hooks[side].armed = 0;
      return;
    end
    rec = harq_hooks[side].last_rec;
    while (env.ch.cur[side] == rec && !env.stop_requested) cycles(10);
  endtask

  // Waits for n more bursts of a side
  task harq_bursts(int side, int n, longint limit = 2000000);
    int b0;
    longint t0;
    b0 = env.ch.bursts[side];
    t0 = bnh_log::cycle;
    while (env.ch.bursts[side] < b0 + n && bnh_log::cycle - t0 < limit && !env.stop_requested) cycles(50);
    while (env.ch.cur[side] != null && !env.stop_requested) cycles(10);
  endtask

  // A held fragment's codewords: nerr symbol errors under the first slot's payload and, when apart
  // is non-zero, as many again that many region bytes further on
  function void harq_arm_slots(int side, int nerr, int apart = 0, int mode = -1, int count = 1);
    harq_hooks[side].clear();
    harq_hooks[side].want_mode = mode;
    for (int i = 0; i < count; i++) begin
      harq_hooks[side].add(3, 40 + i * apart, nerr);
    end
    harq_hooks[side].armed = 1;
  endfunction

  function int t_of(int mode);
    return bnh_codec::mode_t_int(mode);
  endfunction

  function int block_bytes(int mode);
    return env.irs_depth * bnh_codec::mode_k_int(mode);
  endfunction

  // End of every HARQ test: drain, counters against the model, resends against the air
  task harq_finish(string tag, bit want_exact = 1);
    stop_traffic();
    drain();
    check_counters();
    env.harq.check_counters(env.apb);
    for (int s = 0; s < 2; s++) begin
      bnh_log::info(env.apb[s].harq_line());
      bnh_log::info(env.harq.dir[s].cover_line());
      if (env.harq.dir[s].exact && counters_valid[s] &&
          env.apb[s].cnt[CNT_FRAG_RESENT] != env.arq[s].resent)
        bnh_log::error($sformatf("side %0d counter fragments resent", s), $sformatf("%0d on air", env.arq[s].resent),
                       $sformatf("%0d", env.apb[s].cnt[CNT_FRAG_RESENT]));
    end
    if (want_exact)
      for (int d = 0; d < 2; d++)
        if (!env.harq.dir[d].exact)
          bnh_log::error({tag, " model"}, $sformatf("%s followed exactly", env.harq.dir[d].name),
                         env.harq.dir[d].why_inexact);
  endtask

  function void harq_expect(string what, longint seen, longint at_least);
    if (seen < at_least)
      bnh_log::error({"HARQ scenario ", what}, $sformatf("at least %0d", at_least), $sformatf("%0d", seen));
  endfunction

  // Fragments over codewords with t+1 to t+8 errors are held, recovered by the IR and delivered once
  task t_harq_recover();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 4; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 1 + 2 * round, 2 * block_bytes(2) + 100, 2, 2);
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("recover");
    harq_expect("held fragments", env.harq.dir[0].cov_held, 4);
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 4);
    if (env.harq.dir[0].cov_released != 0)
      bnh_log::error("HARQ recover released", "no held fragment released", $sformatf("%0d", env.harq.dir[0].cov_released));
  endtask

  // RS(255,249): codewords with four to eight errors, some corrected wrongly with three symbols
  task t_harq_suspect();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(1);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 12 && env.harq.dir[0].cov_suspect_kept < 3 && !env.stop_requested; round++) begin
      harq_hooks[SIDE_A].clear();
      harq_hooks[SIDE_A].want_mode = 1;
      for (int lane = 0; lane < env.irs_depth; lane++) harq_hooks[SIDE_A].add(4, 16 + lane, 4 + lane % 5);
      harq_hooks[SIDE_A].armed = 1;
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("suspect");
    harq_expect("suspect codewords kept", env.harq.dir[0].cov_suspect_kept, 1);
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 1);
  endtask

  // The burst that carries the IR is lost: the held fragments are released and sent again
  task t_harq_ir_lost();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    exp_timeouts = '{-1, -1};
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 2; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 3, 0, 2);
      harq_hit(SIDE_A, 400000, rec);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.drop_next[SIDE_A] = 1;
      harq_bursts(SIDE_A, 3);
      env.ch.target_btype[SIDE_A] = -1;
    end
    harq_finish("IR lost");
    harq_expect("released fragments", env.harq.dir[0].cov_released, 1);
    harq_expect("waits ended without an accepted entry", env.harq.dir[0].cov_no_entry, 1);
    harq_expect("fragments resent", env.arq[0].resent, 1);
  endtask

  // The request section fails at the sender: no IR, the held fragments are released
  task t_harq_req_fail();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 3; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
      harq_hit(SIDE_A, 400000, rec);
      // B's answer: the codeword under its request section's first byte fails
      harq_hooks[SIDE_B].clear();
      harq_hooks[SIDE_B].need_req = 1;
      harq_hooks[SIDE_B].add(1, 0, 40, 8'hFF);
      harq_hooks[SIDE_B].armed = 1;
      harq_hit(SIDE_B, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("request failed");
    harq_expect("released fragments", env.harq.dir[0].cov_released, 1);
    harq_expect("waits ended without an accepted entry", env.harq.dir[0].cov_no_entry, 1);
  endtask

  // IR entries with four flips in one Golay word are rejected; three flips are corrected
  task t_harq_ir_corrupt();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 3; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
      // Two codewords of the first block, so that at least two entries are asked for
      harq_hooks[SIDE_A].add(4, 1, t_of(2) + 2);
      harq_hooks[SIDE_A].add(4, 2, t_of(2) + 2);
      harq_hit(SIDE_A, 400000, rec);
      harq_hooks[SIDE_A].clear();
      harq_hooks[SIDE_A].need_ir = 1;
      // Entry 0: bits 0, 10, 20 and 30 of its first block, all in Golay word 0
      harq_hooks[SIDE_A].add(2, 0, t_of(2) + 1, 8'h01);
      harq_hooks[SIDE_A].add(2, 1, t_of(2) + 1, 8'h04);
      harq_hooks[SIDE_A].add(2, 2, t_of(2) + 1, 8'h10);
      harq_hooks[SIDE_A].add(2, 3, t_of(2) + 1, 8'h40);
      // Entry 1: three of them
      harq_hooks[SIDE_A].add(2, 64, t_of(2) + 1, 8'h01);
      harq_hooks[SIDE_A].add(2, 65, t_of(2) + 1, 8'h04);
      harq_hooks[SIDE_A].add(2, 66, t_of(2) + 1, 8'h10);
      harq_hooks[SIDE_A].armed = 1;
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("IR corrupted");
    harq_expect("IR entries rejected", env.harq.dir[0].cov_entries_rejected, 1);
    harq_expect("IR entries accepted", env.harq.dir[0].lo[CNT_IR_ACCEPTED], 1);
  endtask

  // More failed codewords in one burst than HARQ_KEEP: later blocks are not kept
  task t_harq_keep_full();
    bnh_burst_rec rec;
    int keep;
    int blocks;
    keep = env.buf_bytes / 4096;
    blocks = keep / env.irs_depth + 3;
    burst_max = (blocks + 2) * block_bytes(2) + 8192;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    harq_hooks[SIDE_A].clear();
    harq_hooks[SIDE_A].want_mode = 2;
    // Every lane of each block, three blocks more than the store takes
    for (int b = 0; b < blocks; b++)
      for (int lane = 0; lane < env.irs_depth; lane++) harq_hooks[SIDE_A].add(4, b * 16 + lane, t_of(2) + 2);
    harq_hooks[SIDE_A].armed = 1;
    harq_hit(SIDE_A, 1000000, rec);
    harq_bursts(SIDE_A, 3);
    harq_finish("kept store full", 0);
    harq_expect("failed codewords not kept", env.harq.dir[0].cov_not_kept, 1);
    harq_expect("held fragments", env.harq.dir[0].cov_held, 1);
  endtask

  // Two bursts in a row with more fragments over kept codewords than HARQ_KEEP: each burst holds
  // HARQ_KEEP, its half of the held queue, which is then full, and the rest are dropped
  task t_harq_held_full();
    bnh_burst_rec rec;
    int keep;
    keep = env.buf_bytes / 4096;
    frag = 256;
    burst_max = (env.buf_bytes >= 1048576) ? 1048576 : 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 2000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    harq_hooks[SIDE_A].clear();
    harq_hooks[SIDE_A].want_mode = 2;
    // One lane of each of the first HARQ_KEEP blocks
    // Blocks that end within the first 1 MiB, whose values the sender surely keeps
    for (int b = 0; b < keep && (b + 1) * block_bytes(2) <= 1048576; b++)
      harq_hooks[SIDE_A].add(4, b * 16 + b % env.irs_depth, t_of(2) + 1);
    harq_hooks[SIDE_A].repeat_bursts = 1;
    harq_hooks[SIDE_A].armed = 1;
    harq_hit(SIDE_A, 2000000, rec);
    harq_bursts(SIDE_A, 4);
    harq_finish("held queue full", 0);
    harq_expect("held fragments", env.harq.dir[0].cov_held, 2 * keep);
    // Blocks past the last one held are not asked for
    harq_expect("kept codewords not asked for", env.harq.dir[0].cov_not_asked, 1);
  endtask

  // The next DATA burst of a side reaches the peer as its first beats alone, the last with
  // bb_rx_last, and then whole, copy_gap idle cycles later and inside the peer's turnaround. Cut
  // before its IR section, it ends the peer's wait for IR at its end without an entry, and the
  // verdicts of that wait are held back until the peer's answer has taken its sections, so
  // everything in the copy meets them still pending.
  task harq_cut_then_copy(int side, int beats, int copy_gap, output bnh_burst_rec rec);
    longint n0;
    longint t0;
    n0 = env.ch.trunc_copies[side];
    t0 = bnh_log::cycle;
    rec = null;
    env.ch.target_btype[side] = int'(BURST_DATA);
    env.ch.trunc_with_last[side] = 1;
    env.ch.trunc_copy_gap[side] = copy_gap;
    env.ch.trunc_beats[side] = beats;
    while (env.ch.trunc_copies[side] == n0 && bnh_log::cycle - t0 < 400000 && !env.stop_requested) cycles(10);
    env.ch.target_btype[side] = -1;
    env.ch.trunc_with_last[side] = 0;
    env.ch.trunc_beats[side] = 0;
    env.ch.trunc_copy_gap[side] = -1;
    if (env.ch.trunc_copies[side] == n0) begin
      bnh_log::error($sformatf("side %0d cut then copy", side), "a DATA burst cut short, then whole",
                     "none");
      return;
    end
    rec = env.ch.last_done[side];
  endtask

  // Held records of A to B that ended neither recovered nor released, as B's counters show them
  function longint harq_ended_otherwise();
    return env.apb[SIDE_B].cnt[CNT_FRAG_HELD] - env.apb[SIDE_B].cnt[CNT_HELD_RECOVERED] -
        env.apb[SIDE_B].cnt[CNT_HELD_RELEASED];
  endfunction

  // Held seqs expire at A before its next burst, which carries their SKIPs beside the IR. That
  // burst reaches B cut short before its IR and then whole, so each SKIP meets a held record whose
  // release is held back: the record ends skipped, counted neither recovered nor released.
  task t_harq_skip_held();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    // Frames old enough to have expired may be lost, and no others. Unsent fragments that expire
    // leave gaps in the class stream, which is therefore not compared.
    env.arq[SIDE_A].stream_check = 0;
    life_note(lifetime_us);
    fork
      expiry_guard();
    join_none
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    for (int round = 0; round < 3 && !env.stop_requested; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, block_bytes(2), 2, 3);
      harq_hit(SIDE_A, 400000, rec);
      // A 2 us lifetime at A from before B's answer until A's next burst has gone, so that every
      // seq held in the burst just sent has expired when A plans the next one
      life_note(2);
      env.apb[SIDE_A].write(REG_LIFETIME_US, 32'd2);
      harq_cut_then_copy(SIDE_A, 2, 40, rec);
      env.apb[SIDE_A].write(REG_LIFETIME_US, 32'(lifetime_us));
      life_note(lifetime_us);
      if (rec != null)
        bnh_log::info($sformatf("round %0d: burst %0d of A heard cut short, then whole from cycle %0d to %0d",
                                round, rec.index, rec.replay_first, rec.replay_last));
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("SKIP of a held seq");
    harq_expect("SKIPs of a held seq met before its verdict", env.harq.dir[0].cov_skips_held_back, 1);
    harq_expect("held records ended skipped at B (held less recovered and released)",
                harq_ended_otherwise(), 1);
    if (counters_valid[SIDE_B] && harq_ended_otherwise() != env.harq.dir[0].cov_skipped)
      bnh_log::error("HARQ held records ended skipped at B", $sformatf("%0d", env.harq.dir[0].cov_skipped),
                     $sformatf("%0d", harq_ended_otherwise()));
  endtask

  // Link-down with fragments held, then a new link: every held record is flushed
  task t_harq_link_down();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
    harq_hit(SIDE_A, 400000, rec);
    barrier(SIDE_A);
    env.apb[SIDE_A].bnh_link_down();
    relink(SIDE_A);
    harq_status(1);
    for (int round = 0; round < 2; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("link-down");
    harq_expect("held fragments", env.harq.dir[0].cov_held, 2);
    harq_expect("recovered fragments after the new link-up", env.harq.dir[0].cov_recovered, 1);
  endtask

  // A pclk reset during a replay changes nothing; a clk reset of the receiver during one takes the
  // link down, clears its counters and flushes what it held
  task t_harq_reset_replay();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);

    // pclk of B alone, right after the IR burst
    harq_arm_slots(SIDE_A, t_of(2) + 2, block_bytes(2), 2, 4);
    harq_hit(SIDE_A, 400000, rec);
    harq_bursts(SIDE_A, 1);
    env.apb[SIDE_B].vif.presetn <= 1'b0;
    cycles(40);
    env.apb[SIDE_B].vif.presetn <= 1'b1;
    cycles(20);
    harq_bursts(SIDE_A, 2);
    harq_expect("recovered fragments across a pclk reset", env.harq.dir[0].cov_recovered, 1);

    // clk of B alone, right after the IR burst
    harq_arm_slots(SIDE_A, t_of(2) + 2, block_bytes(2), 2, 4);
    harq_hit(SIDE_A, 400000, rec);
    harq_bursts(SIDE_A, 1);
    barrier(SIDE_A);
    barrier(SIDE_B);
    env.harq.side_reset(SIDE_B);
    counters_valid[SIDE_B] = 0;
    clk_reset(SIDE_B, 64);
    relink(SIDE_B);
    harq_status(1);
    harq_hold_ready();

    // clk of A alone, right after it sent the IR burst
    harq_arm_slots(SIDE_A, t_of(2) + 2, block_bytes(2), 2, 4);
    harq_hit(SIDE_A, 400000, rec);
    harq_bursts(SIDE_A, 1);
    barrier(SIDE_A);
    barrier(SIDE_B);
    env.harq.side_reset(SIDE_A);
    counters_valid[SIDE_A] = 0;
    clk_reset(SIDE_A, 64);
    relink(SIDE_A);
    harq_status(1);
    harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
    harq_hit(SIDE_A, 400000, rec);
    harq_bursts(SIDE_A, 2);
    harq_finish("resets", 0);
  endtask

  // The mode changes between the burst whose codewords were kept and the burst with their IR
  task t_harq_mode_change();
    bnh_burst_rec rec;
    int modes[3] = '{3, 2, 3};
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 3; round++) begin
      int m;
      m = round == 0 ? 2 : modes[round-1];
      harq_arm_slots(SIDE_A, t_of(m) + 3, 0, m);
      harq_hit(SIDE_A, 400000, rec);
      // Both ends switch before A plans its next burst
      for (int s = 0; s < 2; s++) env.apb[s].write(REG_FEC, 32'((modes[round] << 2) | (modes[round] << 4) | (1 << FEC_HARQ_BIT)));
      env.set_fixed_mode(modes[round]);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("mode change");
    harq_expect("IR bursts in another mode than the burst served", env.harq.dir[0].cov_mode_changes, 2);
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 2);
  endtask

  // A codeword with more than t+8 errors fails again, and the fragments over it are sent again
  task t_harq_fail_again();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    for (int round = 0; round < 3; round++) begin
      harq_hooks[SIDE_A].clear();
      harq_hooks[SIDE_A].want_mode = 2;
      harq_hooks[SIDE_A].add(3, 40, t_of(2) + 12);
      harq_hooks[SIDE_A].add(3, 40 + 3 * block_bytes(2), t_of(2) + 4);
      harq_hooks[SIDE_A].armed = 1;
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("failed again");
    harq_expect("kept codewords failed again", env.harq.dir[0].cov_failed_again, 1);
    harq_expect("released fragments", env.harq.dir[0].cov_released, 1);
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 1);
  endtask

  // A's burst with the IR reaches B as its header beat alone, with bb_rx_last, and then whole. The
  // header alone ends the wait without IR, so the held fragments are released and the copy's
  // entries are rejected.
  task t_harq_no_region_wait();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    for (int round = 0; round < 2 && !env.stop_requested; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, block_bytes(2), 2, 2);
      harq_hit(SIDE_A, 400000, rec);
      harq_cut_then_copy(SIDE_A, 1, 40, rec);
      if (rec != null)
        bnh_log::info($sformatf("round %0d: burst %0d of A heard as its header, then whole from cycle %0d to %0d",
                                round, rec.index, rec.replay_first, rec.replay_last));
      harq_bursts(SIDE_A, 3);
    end
    harq_finish("wait ended by a burst without a region");
    harq_expect("IR entries rejected", env.harq.dir[0].cov_entries_rejected, 1);
    harq_expect("released fragments", env.harq.dir[0].cov_released, 1);
  endtask

  // A copy of a held seq, sent because the request section that listed it failed its CRC while the
  // ACK section beside it passed. The burst that carries it reaches B cut short, which releases the
  // held records without IR, and then whole: the release is held back until B's answer, so the
  // copy is dropped as a duplicate and the seq is sent again one exchange later.
  task t_harq_dup_copy();
    bnh_burst_rec rec;
    longint dup0;
    longint t0;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    env.apb[SIDE_B].read_counter(CNT_DUP_DROP, dup0);
    for (int round = 0; round < 3 && !env.stop_requested; round++) begin
      bnh_burst_act a;
      harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
      harq_hit(SIDE_A, 400000, rec);
      // B's answer: its request section's CRC spoilt as sent, its ACK section intact
      a = new();
      a.need_data = 1;
      a.need_req = 1;
      a.req_crc = 1;
      env.ch.arm(SIDE_B, a);
      t0 = bnh_log::cycle;
      while (env.ch.armed[SIDE_B].size() != 0 && bnh_log::cycle - t0 < 400000 && !env.stop_requested) cycles(10);
      if (env.ch.armed[SIDE_B].size() != 0) begin
        bnh_log::error("HARQ request CRC spoilt", "a burst of B with a request section", "none");
        env.ch.armed[SIDE_B].delete();
        break;
      end
      harq_cut_then_copy(SIDE_A, 2, 40, rec);
      if (rec != null)
        bnh_log::info($sformatf("round %0d: burst %0d of A heard cut short, then whole from cycle %0d to %0d",
                                round, rec.index, rec.replay_first, rec.replay_last));
      harq_bursts(SIDE_A, 3);
    end
    harq_finish("copy of a held seq");
    harq_expect("copies of a held seq met while its release was held back",
                env.harq.dir[0].cov_copies_held_back, 1);
    harq_expect("duplicates counted at B", env.apb[SIDE_B].cnt[CNT_DUP_DROP] - dup0, 1);
    if (counters_valid[SIDE_B] && env.apb[SIDE_B].cnt[CNT_DUP_DROP] - dup0 != env.harq.dir[0].cov_copies)
      bnh_log::error("HARQ duplicates counted at B",
                     $sformatf("%0d copies of held seqs", env.harq.dir[0].cov_copies),
                     $sformatf("%0d", env.apb[SIDE_B].cnt[CNT_DUP_DROP] - dup0));
  endtask

  // The CRC field of a full 1 KiB fragment lies in a failed codeword, and the class waits behind
  // the held slot until the replay corrects it
  task t_harq_trailer_hole();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    frag = 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 4000, 9000, 0, 0, 1);
    wait_data_bursts(SIDE_A, 2, 1000000);
    for (int round = 0; round < 3; round++) begin
      harq_hooks[SIDE_A].clear();
      harq_hooks[SIDE_A].want_mode = 2;
      // Byte 1 of the first slot's CRC field, and the same in the third slot
      harq_hooks[SIDE_A].add(3, 32 + 1024 + 1, t_of(2) + 3, 8'h5A);
      harq_hooks[SIDE_A].add(3, 2 * 1060 + 32 + 1024 + 1, t_of(2) + 1, 8'hA5);
      harq_hooks[SIDE_A].armed = 1;
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("trailer in a failed codeword");
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 3);
  endtask

  // Many kept codewords, the last failing again: its fragment is released late in a long replay,
  // while the sender already scans the ACK section built after the IR burst
  task t_harq_release_scan();
    bnh_burst_rec rec;
    int n;
    burst_max = 128 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    // Held fragments of one burst cover about HARQ_KEEP slots of 1,060 bytes from the region's
    // start, so the blocks asked for, the last one included, must lie within them
    n = (env.buf_bytes / 4096) * 1060 / block_bytes(2) - 3;
    if (n > 16) n = 16;
    if (n < 1) n = 1;
    for (int round = 0; round < 3; round++) begin
      harq_hooks[SIDE_A].clear();
      harq_hooks[SIDE_A].want_mode = 2;
      for (int b = 0; b < n; b++) harq_hooks[SIDE_A].add(4, b * 16 + (b + round) % env.irs_depth, t_of(2) + 2);
      harq_hooks[SIDE_A].add(4, n * 16 + round % env.irs_depth, t_of(2) + 20);
      harq_hooks[SIDE_A].armed = 1;
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 3);
    end
    harq_finish("release during the scan");
    harq_expect("released fragments", env.harq.dir[0].cov_released, 1);
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 3);
    harq_expect("fragments resent", env.arq[0].resent, 1);
  endtask

  // One end without HARQ: inactive at both, nothing kept or held, sections empty on air. A offers
  // it first and B does not, then the other way round after a new link.
  task t_harq_one_off();
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    harq_bring_up(2, 1, 0);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        stop_traffic();
        drain();
        quiet_both();
        env.apb[SIDE_A].bnh_harq(0);
        env.apb[SIDE_B].bnh_harq(1);
        link_up_both();
        harq_status(0);
      end
      traffic(SIDE_A, 60, 64, 9000, 0, 0);
      traffic(SIDE_B, 20, 64, 9000, 0, 0);
      for (int round = 0; round < 2; round++) begin
        harq_arm_slots(SIDE_A, t_of(2) + 3, 0, 2);
        harq_hit(SIDE_A, 400000, rec);
        harq_bursts(SIDE_A, 2);
      end
    end
    harq_finish("one end without HARQ");
    for (int s = 0; s < 2; s++)
      for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++)
        if (env.apb[s].cnt[i] != 0)
          bnh_log::error($sformatf("side %0d HARQ counter %0d with HARQ inactive", s, i), "0",
                         $sformatf("%0d", env.apb[s].cnt[i]));
    harq_expect("fragments resent without HARQ", env.arq[0].resent, 2);
  endtask

  // The model's decoder and IR values against the vectors of galois and reedsolo, without traffic
  task t_harq_reference();
    int fd;
    int n;
    int checked;
    string word;
    string path;
    path = "dv/tests/cases/harq/replay_s1.vec";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      bnh_log::error("harq reference vectors", path, "not found");
      return;
    end
    void'($fgets(word, fd));
    if ($fscanf(fd, "%s %d", word, n) != 2 || word != "codewords") bnh_log::error("harq reference vectors", "codewords line", word);
    for (int i = 0; i < n; i++) begin
      string kind;
      int mode;
      int blk;
      int lane;
      int suspect;
      int failed;
      int nnet;
      bit [383:0] syn;
      int fix_slot[3];
      int fix_val[3];
      byte unsigned want[int];
      byte unsigned s[];
      byte unsigned ehat[int];
      int nsyn;
      bit ok;
      if ($fscanf(fd, "%s %s %d %d %d %d %d %d", word, kind, mode, blk, lane, suspect, failed, nnet) != 8) begin
        bnh_log::error("harq reference vectors", $sformatf("codeword %0d", i), "short file");
        break;
      end
      void'($fscanf(fd, "%s %h", word, syn));
      void'($fscanf(fd, "%s %h %h %h %h %h %h", word, fix_slot[0], fix_val[0], fix_slot[1], fix_val[1], fix_slot[2],
                    fix_val[2]));
      for (int j = 0; j < nnet; j++) begin
        int sl;
        int v;
        void'($fscanf(fd, "%h %h", sl, v));
        want[sl] = 8'(v);
      end
      // The expected pattern is the net one: undo the suspect's first correction
      for (int j = 0; j < 3; j++)
        if (fix_slot[j] != 0) begin
          if (want.exists(fix_slot[j])) want[fix_slot[j]] ^= 8'(fix_val[j]);
          else want[fix_slot[j]] = 8'(fix_val[j]);
          if (want[fix_slot[j]] == 0) want.delete(fix_slot[j]);
        end
      nsyn = 2 * t_of(mode) + 16;
      s = new[nsyn];
      for (int j = 0; j < nsyn; j++) s[j] = syn[8*j+:8];
      ok = bnh_rs_ref::decode_syn(s, nsyn, ehat);
      checked++;
      if (ok == failed) begin
        bnh_log::error($sformatf("harq reference decode %0d (%s)", i, kind), failed ? "failure" : "a pattern",
                       ok ? "a pattern" : "failure");
        continue;
      end
      if (!ok) continue;
      if (ehat.size() != want.size())
        bnh_log::error($sformatf("harq reference decode %0d (%s)", i, kind), $sformatf("%0d symbols", want.size()),
                       $sformatf("%0d", ehat.size()));
      else
        foreach (ehat[pos])
          if (!want.exists(255 - pos) || want[255-pos] != ehat[pos]) begin
            bnh_log::error($sformatf("harq reference decode %0d (%s)", i, kind), "galois's pattern",
                           $sformatf("slot %0d value %02h", 255 - pos, ehat[pos]));
            break;
          end
    end
    $fclose(fd);
    bnh_log::info($sformatf("%0d decodes against galois and reedsolo", checked));
    expect_true(checked == n && n > 100, "harq reference decodes", $sformatf("%0d", n), $sformatf("%0d", checked));

    // IR values of every codeword of the encoder's vectors
    path = $sformatf("dv/tests/cases/irs/ir_d%0d.vec", env.irs_depth);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      bnh_log::error("harq IR vectors", path, "not found");
      return;
    end
    void'($fgets(word, fd));
    void'($fscanf(fd, "%s %d", word, n));
    checked = 0;
    for (int b = 0; b < n; b++) begin
      int mode;
      int nin;
      int last;
      int ncod;
      int nblk;
      bit [511:0] beat;
      bit [511:0] coded[$];
      if ($fscanf(fd, "%s %d %d %d %d %d", word, mode, nin, last, ncod, nblk) != 6) begin
        bnh_log::error("harq IR vectors", $sformatf("burst %0d", b), "short file");
        break;
      end
      for (int i = 0; i < nin; i++) void'($fscanf(fd, "%h", beat));
      for (int i = 0; i < ncod; i++) begin
        void'($fscanf(fd, "%h", beat));
        coded.push_back(beat);
      end
      for (int blk = 0; blk < nblk; blk++)
        for (int lane = 0; lane < env.irs_depth; lane++) begin
          bit [127:0] vals;
          byte unsigned cw[256];
          byte unsigned v[16];
          int p_sym;
          void'($fscanf(fd, "%h", vals));
          p_sym = 64 / env.irs_depth;
          for (int bb = 0; bb < 4 * env.irs_depth; bb++)
            for (int i = 0; i < p_sym; i++) cw[bb*p_sym+i] = coded[blk*4*env.irs_depth+bb][8*(lane*p_sym+i)+:8];
          bnh_rs_ref::ir_values(cw, t_of(mode), v);
          checked++;
          for (int j = 0; j < 16; j++)
            if (v[j] != vals[8*j+:8]) begin
              bnh_log::error($sformatf("harq reference IR burst %0d block %0d lane %0d", b, blk, lane),
                             $sformatf("value %0d = %02h", j, vals[8*j+:8]), $sformatf("%02h", v[j]));
              break;
            end
        end
    end
    $fclose(fd);
    bnh_log::info($sformatf("%0d codewords' IR values against galois", checked));
    expect_true(checked > 100, "harq reference IR values", "over 100 codewords", $sformatf("%0d", checked));
  endtask

  // Tests of this group, dispatched by name
  task run_harq(output bit found);
    found = 1;
    case (name)
      "harq_recover": t_harq_recover();
      "harq_suspect": t_harq_suspect();
      "harq_ir_lost": t_harq_ir_lost();
      "harq_req_fail": t_harq_req_fail();
      "harq_ir_corrupt": t_harq_ir_corrupt();
      "harq_keep_full": t_harq_keep_full();
      "harq_held_full": t_harq_held_full();
      "harq_skip_held": t_harq_skip_held();
      "harq_link_down": t_harq_link_down();
      "harq_reset_replay": t_harq_reset_replay();
      "harq_mode_change": t_harq_mode_change();
      "harq_fail_again": t_harq_fail_again();
      "harq_dup_copy": t_harq_dup_copy();
      "harq_no_region_wait": t_harq_no_region_wait();
      "harq_trailer_hole": t_harq_trailer_hole();
      "harq_release_scan": t_harq_release_scan();
      "harq_one_off": t_harq_one_off();
      "harq_reference": t_harq_reference();
      default: found = 0;
    endcase
  endtask
