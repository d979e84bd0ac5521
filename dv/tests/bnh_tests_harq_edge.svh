  // HARQ AT LINK-DOWN, CUTS AND SHARED BEATS

  longint edge_down_cycle;  // first cycle with irq high after the link-down at A, -1 none yet

  // Interrupt bit 1 alone enabled at A, and the cycle its irq rises
  task edge_watch_down();
    edge_down_cycle = -1;
    env.apb[SIDE_A].write(REG_IRQ_STATUS, 32'h2);
    env.apb[SIDE_A].write(REG_IRQ_ENABLE, 32'h2);
    fork
      begin
        while (!env.apb[SIDE_A].vif.irq && !env.stop_requested) cycles(1);
        edge_down_cycle = bnh_log::cycle;
      end
    join_none
  endtask

  task edge_unwatch_down();
    env.apb[SIDE_A].write(REG_IRQ_ENABLE, 0);
    env.apb[SIDE_A].write(REG_IRQ_STATUS, 32'h1FF);
  endtask

  // A new link after A's link-down. Frames of both sides may be lost up to B's own link-down,
  // which its timeouts bring, because each side drops its sent fragments at its link-down.
  task edge_relink();
    bit ok;
    wait_link(-1, SIDE_B, 2000000, ok);
    expect_true(ok, "side 1 link-down", "link reported down", "still up");
    barrier(SIDE_A);
    barrier(SIDE_B);
    quiet_both();
    configure(SIDE_A, env.arq[0].fixed_mode >= 0 ? env.arq[0].fixed_mode : FEC_ADAPTIVE);
    link_up_both();
  endtask

  // Frames queued at a side across a link-down go out after the new link, later than the drain
  // waits for frames that may be lost, so traffic stops and the wait lasts until every frame is
  // delivered or deliveries have stopped for 100,000 cycles
  task edge_settle(longint limit = 3000000);
    longint t0;
    stop_traffic();
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < limit && !env.stop_requested) begin
      longint quiet_from;
      quiet_from = (env.sb.last_delivery_cycle > t0) ? env.sb.last_delivery_cycle : t0;
      if (!sources_busy() && env.sb.pending(SIDE_A) == 0 && env.sb.pending(SIDE_B) == 0) break;
      if (bnh_log::cycle - quiet_from > 100000) break;
      cycles(500);
    end
  endtask

  // Codewords of every lane of blocks first to last of the next DATA burst of a side, each with
  // nerr symbol errors
  function void edge_arm_blocks(int side, int first, int last, int nerr, int mode = 2);
    harq_hooks[side].clear();
    harq_hooks[side].want_mode = mode;
    for (int b = first; b <= last; b++)
      for (int lane = 0; lane < env.irs_depth; lane++) harq_hooks[side].add(4, b * 16 + lane, nerr);
    harq_hooks[side].armed = 1;
  endfunction

  // After a new link, the first burst of B to A fills the kept store with HARQ_KEEP codewords (as
  // many as its blocks give at the default build), and a second held burst follows. The model,
  // flushed at the SETUP_ACK, follows both exactly, so room lost to codewords of the old link
  // shows as counters 36 to 38 apart from it.
  task edge_after_relink(int side);
    bnh_burst_rec rec;
    int blocks;
    blocks = (env.buf_bytes / 4096) / env.irs_depth;
    if (blocks > 8) blocks = 8;
    edge_arm_blocks(side, 1, blocks, t_of(2) + 2);
    harq_hit(side, 400000, rec);
    harq_bursts(side, 2);
    harq_arm_slots(side, t_of(2) + 2, block_bytes(2), 2, 2);
    harq_hit(side, 400000, rec);
    harq_bursts(side, 2);
  endtask

  // B's DATA burst carries failed codewords in blocks 0 to 11, t+1 to t+8 errors in one lane of
  // each and in a second lane of blocks 8 to 11. LINK_EN of A is cleared 20 to 100 cycles after
  // the burst's first beat reached A, so that A's link goes down inside block 1 to 4. Counter 36
  // of A may count only the codewords of blocks that had reached A whole before its link-down,
  // and nothing of blocks 8 to 11. The model follows nothing from the link-down to the next
  // SETUP_ACK, and counters 37 to 44 of A are left unchecked for the cut burst.
  task t_harq_linkdown_rx();
    bnh_burst_rec rec;
    longint kept0;
    longint kept1;
    longint t_hdr;
    longint blk_done[12];
    int lanes[12];
    int n0;
    int bpb;
    int wait_cycles;
    int injected;
    int allowed;
    burst_max = 64 * 1024;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    bpb = 4 * env.irs_depth;
    harq_bring_up(2);
    traffic(SIDE_B, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_B, 3, 1000000);
    env.apb[SIDE_A].read_counter(CNT_CW_KEPT, kept0);
    edge_watch_down();

    harq_hooks[SIDE_B].clear();
    harq_hooks[SIDE_B].want_mode = 2;
    injected = 0;
    foreach (lanes[b]) begin
      lanes[b] = b < 8 ? 1 : 2;
      blk_done[b] = -1;
      for (int i = 0; i < lanes[b]; i++)
        harq_hooks[SIDE_B].add(4, b * 16 + (b + 3 * i) % env.irs_depth, t_of(2) + $urandom_range(8, 1));
      injected += lanes[b];
    end
    n0 = harq_hooks[SIDE_B].applied;
    harq_hooks[SIDE_B].armed = 1;
    while (harq_hooks[SIDE_B].applied == n0 && !env.stop_requested) cycles(1);
    rec = harq_hooks[SIDE_B].last_rec;
    t_hdr = bnh_log::cycle + env.ch.latency;

    // Cycle at which each block's last beat reached A
    fork
      while (env.ch.cur[SIDE_B] == rec && !env.stop_requested) begin
        foreach (blk_done[b])
          if (blk_done[b] < 0 && rec.beats.size() >= 1 + (b + 1) * bpb) blk_done[b] = bnh_log::cycle + env.ch.latency;
        cycles(1);
      end
    join_none

    // LINK_EN cleared at A; the model is held until the next SETUP_ACK
    wait_cycles = $urandom_range(100, 20);
    cycles(env.ch.latency + wait_cycles);
    barrier(SIDE_A);
    barrier(SIDE_B);
    env.harq.suspended = 1;
    env.harq.dir[1].hi[CNT_CW_NOT_KEPT] += injected;
    for (int i = CNT_FRAG_HELD; i <= CNT_CW_FAILED_AGAIN; i++)
      if (i != CNT_IR_SENT) env.harq.dir[1].hi[i] += 64;
    env.apb[SIDE_A].write(REG_CTRL, 0);
    while (env.ch.cur[SIDE_B] == rec && !env.stop_requested) cycles(10);
    cycles(2000);
    allowed = 0;
    foreach (blk_done[b])
      if (blk_done[b] >= 0 && edge_down_cycle >= 0 && blk_done[b] < edge_down_cycle) allowed += lanes[b];
    bnh_log::info($sformatf("burst %0d of B: first beat at A in cycle %0d, LINK_EN of A cleared from cycle %0d, irq of the link-down at %0d, blocks 0 and 1 whole at A in cycles %0d and %0d, block 8 in %0d, %0d beats, %0d failed codewords, %0d of them in blocks whole before the link-down",
                            rec.index, t_hdr, t_hdr + wait_cycles, edge_down_cycle, blk_done[0], blk_done[1],
                            blk_done[8], rec.beats.size(), injected, allowed));
    expect_true(rec.beats.size() > 1 + 12 * bpb, "cut burst", "12 blocks or more",
                $sformatf("%0d beats", rec.beats.size()));
    expect_true(edge_down_cycle >= 0 && edge_down_cycle < blk_done[7], "A's link-down",
                "before block 7 of B's burst reached A whole", $sformatf("irq at %0d, block 7 at %0d", edge_down_cycle,
                                                                         blk_done[7]));
    env.apb[SIDE_A].read_counter(CNT_CW_KEPT, kept1);
    expect_true(kept1 >= kept0 && kept1 <= kept0 + allowed, "A counter 36 after its link-down",
                $sformatf("%0d to %0d, nothing kept from blocks that arrived after the link-down", kept0, kept0 + allowed),
                $sformatf("%0d", kept1));
    edge_unwatch_down();

    edge_relink();
    harq_status(1);
    env.apb[SIDE_A].read_counter(CNT_CW_KEPT, kept0);
    expect_true(kept0 == kept1, "A counter 36 after the new link-up", $sformatf("%0d", kept1), $sformatf("%0d", kept0));
    env.harq.dir[1].lo[CNT_CW_KEPT] += kept1;
    env.harq.dir[1].hi[CNT_CW_KEPT] += kept1;
    edge_after_relink(SIDE_B);
    edge_settle();
    harq_finish("link-down while receiving");
    harq_expect("held fragments after the new link-up", env.harq.dir[1].cov_held, 2);
    harq_expect("recovered fragments after the new link-up", env.harq.dir[1].cov_recovered, 2);
  endtask

  // A's burst that carries IR entries: LINK_EN of A cleared by a write issued at its third beat,
  // which lands a few beats later. The burst is completed, then A's link goes down while the
  // encoder may still drain the redundancy values of its last block; B takes the IR, and the link
  // comes back.
  task t_harq_linkdown_tx();
    bnh_burst_rec rec;
    bnh_burst_rec ir_rec;
    bnh_parsed pb;
    longint parsed_b;
    longint t0;
    int beat0;
    burst_max = 64 * 1024;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    harq_arm_slots(SIDE_A, t_of(2) + 2, block_bytes(2), 2, 4);
    harq_hit(SIDE_A, 400000, rec);

    // A's next burst with IR entries, five beats into it
    ir_rec = null;
    t0 = bnh_log::cycle;
    while (ir_rec == null && bnh_log::cycle - t0 < 400000 && !env.stop_requested) begin
      bnh_burst_rec c;
      cycles(1);
      c = env.ch.cur[SIDE_A];
      if (c != null && c != rec && c.beats.size() >= 3) begin
        bit [103:0] f;
        burst_hdr_t h;
        if (bnh_codec::hdr_decode_clean(c.beats[0][255:0], f)) begin
          h = burst_hdr_t'(f);
          if (h.ir_count != 0) ir_rec = c;
        end
        rec = c;
      end
    end
    if (ir_rec == null) begin
      bnh_log::error("A's IR burst", "a burst of A with IR entries", "none");
      return;
    end
    barrier(SIDE_A);
    beat0 = ir_rec.beats.size();
    t0 = bnh_log::cycle;
    env.apb[SIDE_A].write(REG_CTRL, 0);
    bnh_log::info($sformatf("LINK_EN of A cleared by a write from cycle %0d to %0d, beats %0d to %0d of its burst %0d with IR entries",
                            t0, bnh_log::cycle, beat0, ir_rec.beats.size(), ir_rec.index));
    parsed_b = env.bursts_parsed[SIDE_B];
    while (env.ch.cur[SIDE_A] == ir_rec && !env.stop_requested) cycles(10);
    expect_true(!ir_rec.cut, "A's IR burst", "completed on air", "cut off");
    barrier(SIDE_A);

    // B's answer to the IR burst is followed. B's ACK_REQs after it, with A's link down, are not:
    // the model takes their request sections as built after a burst heard.
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    env.harq.suspended = 1;
    edge_relink();
    harq_status(1);
    for (int round = 0; round < 2; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    edge_settle();
    harq_finish("link-down during an IR burst");
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 2);
  endtask

  // Redraws the armed errors of one codeword of the burst on air until the decoder with 2t
  // syndromes surely finds them more than it can correct, so that the codeword fails and is not a
  // wrong correction
  function void edge_force_fail(int side, int key, int nerr, int t);
    for (int tries = 0; tries < 100; tries++) begin
      byte unsigned e[int];
      byte unsigned ehat[int];
      for (int slot = 1; slot < 256; slot++)
        if (harq_hooks[side].map.exists(key * 256 + slot)) e[255-slot] = harq_hooks[side].map[key*256+slot];
      if (e.size() == nerr && !bnh_rs_ref::decode(e, 2 * t, ehat)) return;
      for (int slot = 1; slot < 256; slot++) harq_hooks[side].map.delete(key * 256 + slot);
      for (int placed = 0; placed < nerr;) begin
        int slot;
        slot = $urandom_range(255, 1);
        if (!harq_hooks[side].map.exists(key * 256 + slot)) begin
          harq_hooks[side].place(key, slot, 0);
          placed++;
        end
      end
    end
    bnh_log::error("failed codeword", $sformatf("an error pattern of key %0d that fails", key), "none in 100 draws");
  endfunction

  // Both ends reset, configured and linked as in harq_bring_up, with frames queued at A before
  // the link comes up, so that A's first DATA burst carries fragments from its region's start
  task edge_bring_up_queued(int fec_mode, int n, int min_len, int max_len);
    env.harq = new(env.bb[0], env.bb[1], env.buf_bytes, env.irs_depth, env.num_classes);
    env.harq.set_burst_max(burst_max);
    env.harq.dir[0].arq = env.arq[0];
    env.harq.dir[1].arq = env.arq[1];
    for (int s = 0; s < 2; s++) begin
      harq_hooks[s] = new(env.irs_depth);
      env.ch.hook[s] = harq_hooks[s];
    end
    reset_all();
    env.apb[SIDE_A].harq_offer = 1;
    env.apb[SIDE_B].harq_offer = 1;
    configure_both(fec_mode);
    traffic(SIDE_A, n, min_len, max_len, 0, 0);
    cycles(2000);
  endtask

  // RS(255,249) at min: A's first DATA burst carries a 4 KiB fragment over blocks 0 to 2. Every
  // codeword of those blocks has three symbol errors (suspects, corrected right) but two lanes of
  // block 1 with five (failed). The kept store takes blocks 0 and 1, HARQ_KEEP codewords, and has
  // no room for block 2. Every failed codeword under the fragment was kept, so it is held; B asks
  // for blocks 0 and 1, the replay mends it and its CRC passes, and A never sends it again.
  task t_harq_kept_shared_beat();
    bnh_burst_rec rec;
    bnh_parsed pa;
    bnh_parsed pb;
    longint parsed_b;
    longint c[45];
    int failed_lanes[2];
    int n0;
    int seq;
    bit listed;
    burst_max = 64 * 1024;
    frag = 4096;
    if (env.buf_bytes / 4096 != 2 * env.irs_depth) begin
      bnh_log::error("harq_kept_shared_beat build", "HARQ_KEEP of two blocks (min)",
                     $sformatf("HARQ_KEEP %0d at depth %0d", env.buf_bytes / 4096, env.irs_depth));
      return;
    end
    failed_lanes[0] = $urandom_range(3);
    failed_lanes[1] = 4 + $urandom_range(3);
    edge_bring_up_queued(1, 8, 8192, 9000);
    harq_hooks[SIDE_A].clear();
    harq_hooks[SIDE_A].want_mode = 1;
    for (int b = 0; b < 3; b++)
      for (int lane = 0; lane < env.irs_depth; lane++)
        harq_hooks[SIDE_A].add(4, b * 16 + lane, (b == 1 && (lane == failed_lanes[0] || lane == failed_lanes[1])) ? 5 : 3);
    n0 = harq_hooks[SIDE_A].applied;
    harq_hooks[SIDE_A].armed = 1;
    start_link(SIDE_B);
    start_link(SIDE_A);

    // The two failed codewords are drawn again, before block 1 goes out, if their errors would be
    // corrected wrongly
    while (harq_hooks[SIDE_A].applied == n0 && bnh_log::cycle < 400000 && !env.stop_requested) cycles(1);
    if (harq_hooks[SIDE_A].applied == n0) begin
      bnh_log::error("A's first DATA burst", "sent within 400,000 cycles", "none");
      return;
    end
    rec = harq_hooks[SIDE_A].last_rec;
    foreach (failed_lanes[i]) edge_force_fail(SIDE_A, 16 + failed_lanes[i], 5, 3);
    expect_true(rec.beats.size() < 1 + 4 * env.irs_depth, "failed codewords", "drawn before block 1 went out",
                $sformatf("at beat %0d", rec.beats.size()));
    parsed_b = env.bursts_parsed[SIDE_B];
    while (env.ch.cur[SIDE_A] == rec && !env.stop_requested) cycles(10);
    pa = null;
    for (int i = 0; i < 1000 && pa == null && !env.stop_requested; i++) begin
      if (env.last_parsed[SIDE_A] != null && env.last_parsed[SIDE_A].rec == rec) pa = env.last_parsed[SIDE_A];
      cycles(1);
    end
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    harq_status(1);

    // The burst as A sent it: its first fragment, a whole 4 KiB one over blocks 0 to 2
    if (pa == null || !pa.ok || pa.frags.size() < 2 || pa.frags[0].h.ftype != FRAG_DATA ||
        int'(pa.frags[0].h.len_m1) != 4095 || pa.frags[0].off + 32 >= 2 * pa.block_bytes ||
        pa.frags[0].slot_end > 3 * pa.block_bytes || pa.mode != 1) begin
      bnh_log::error("A's first DATA burst", "RS(255,249), a 4 KiB fragment first, over blocks 0 to 2",
                     pa == null ? "not parsed" : $sformatf("mode %0d, %0d fragments, first at %0d, %0d bytes", pa.mode,
                     pa.frags.size(), pa.frags.size() ? pa.frags[0].off : -1,
                     pa.frags.size() ? int'(pa.frags[0].h.len_m1) + 1 : 0));
      return;
    end
    seq = int'(pa.frags[0].h.seq);
    bnh_log::info($sformatf("burst %0d of A: first fragment seq %0d at region offset %0d to %0d, blocks of %0d bytes, failed lanes %0d and %0d of block 1",
                            rec.index, seq, pa.frags[0].off, pa.frags[0].slot_end, pa.block_bytes,
                            failed_lanes[0], failed_lanes[1]));

    // B's answer: the held fragment listed, blocks 0 and 1 asked for
    for (int i = 36; i <= 38; i++) env.apb[SIDE_B].read_counter(i, c[i]);
    env.apb[SIDE_B].read_counter(CNT_CRC_FAIL, c[CNT_CRC_FAIL]);
    audit_eq("B counter 36 (codewords kept)", 2 * env.irs_depth, c[CNT_CW_KEPT]);
    audit_eq("B counter 37 (failed codewords not kept)", 0, c[CNT_CW_NOT_KEPT]);
    audit_eq("B counter 38 (fragments held)", 1, c[CNT_FRAG_HELD]);
    // A held fragment counts as failed as well (interface specification, Hold)
    audit_eq("B counter 9 (fragments failed)", 1, c[CNT_CRC_FAIL]);
    if (pb == null || pb.req == null || !pb.req.ok) begin
      bnh_log::error("B's answer", "a request section that passed", pb == null ? "no burst" : "none");
    end else begin
      bnh_log::info($sformatf("B's answer burst %0d: request %s", pb.rec.index, pb.req.describe()));
      expect_true(pb.req.blk.size() == 2 && pb.req.blk[0] == 0 && pb.req.blk[1] == 1 &&
                  pb.req.mask[0] == (1 << env.irs_depth) - 1 && pb.req.mask[1] == (1 << env.irs_depth) - 1,
                  "B's request", "every lane of blocks 0 and 1", pb.req.describe());
      listed = pb.req.lists(seq);
      expect_true(listed, "B's request", $sformatf("seq %0d listed as held", seq), pb.req.describe());
    end

    // The IR burst and B's answer to it: recovered, never sent again
    harq_bursts(SIDE_A, 2);
    for (int i = 38; i <= 40; i++) env.apb[SIDE_B].read_counter(i, c[i]);
    audit_eq("B counter 39 (held fragments recovered)", 1, c[CNT_HELD_RECOVERED]);
    audit_eq("B counter 40 (held fragments released)", 0, c[CNT_HELD_RELEASED]);
    harq_finish("fragment over a kept block and a block not kept");
    audit_eq("A's fragments resent on air", 0, env.arq[0].resent);
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 1);
  endtask

  // Fragments and blocks for a cut at a block boundary: the first fragment size (1 KiB first) at
  // which slot n of a region whose slots start at f0 ends 8 bytes before the end of block k, for
  // some n of 2 or more, in a burst well inside burst_max
  function void edge_boundary_plan(int f0, int slot_bytes, int blk, output int n, output int k);
    n = -1;
    k = -1;
    for (int i = 2; i < 200; i++)
      if ((f0 + slot_bytes * i + 8) % blk == 0 && f0 + slot_bytes * i + 8 + 2 * slot_bytes <= burst_max) begin
        n = i;
        k = (f0 + slot_bytes * i + 8) / blk;
        return;
      end
  endfunction

  // A's DATA burst in RS(255,223) reaches B cut without bb_rx_last exactly at the end of its k-th
  // block, and RX_HOLD_MAX ends it. Its slots start at region offset 44 (the ACK section alone)
  // and are all full, so the fragment of slot n - 1 ends 8 bytes before that boundary and the next
  // fragment header is cut in two. Two lanes of block k - 1 carry t+1 to t+8 errors, so their
  // codewords fail and are kept, one of them the codeword under the last CRC byte of the fragment
  // before the cut. Every fragment with a payload or CRC byte in them, the last one
  // before the cut included, is held, listed in B's request with block k - 1 asked for, recovered
  // by the IR and never sent again. The model cannot follow a burst heard cut, so the counts and
  // lists are checked here from the burst as sent.
  task t_harq_cut_boundary_hold();
    int fragments[5] = '{1024, 768, 2560, 512, 256};
    int mode;
    int blk;
    int bpb;
    int n;
    int k;
    int reached;
    mode = 3;
    bpb = 4 * env.irs_depth;
    blk = block_bytes(mode);
    burst_max = 64 * 1024;
    frag = 0;
    foreach (fragments[i])
      if (frag == 0) begin
        edge_boundary_plan(44, fragments[i] + 36, blk, n, k);
        if (n > 0) frag = fragments[i];
      end
    if (frag == 0) begin
      bnh_log::error("cut at a block boundary", "a fragment size whose slots reach one", "none");
      return;
    end
    bnh_log::info($sformatf("blocks of %0d bytes, %0d-byte fragments: slot %0d ends 8 bytes before the end of block %0d",
                            blk, frag, n - 1, k - 1));
    exp_timeouts = '{-1, -1};
    harq_bring_up(mode);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 3, 1000000);
    reached = 0;
    for (int attempt = 0; attempt < 12 && reached < 2 && !env.stop_requested; attempt++) begin
      bnh_burst_rec rec;
      bnh_parsed pa;
      bnh_parsed pb;
      bnh_parsed pn;
      bit [103:0] f;
      burst_hdr_t h;
      int f0;
      int lanes[2];
      int mask;
      int last;
      int held[$];
      bit failed[int];
      longint c0[45];
      longint c1[45];
      longint parsed_a;
      longint parsed_b;
      string tag;
      bit ok;
      tag = $sformatf("cut at a block boundary, try %0d", attempt);
      for (int i = CNT_FRAG_HELD; i <= CNT_HELD_RELEASED; i++) env.apb[SIDE_B].read_counter(i, c0[i]);

      // A's next DATA burst, read from its header beat during the preamble
      rec = env.ch.cur[SIDE_A];
      while ((env.ch.cur[SIDE_A] == null || env.ch.cur[SIDE_A] == rec || env.ch.state[SIDE_A] != 1) &&
             !env.stop_requested)
        cycles(1);
      rec = env.ch.cur[SIDE_A];
      if (!bnh_codec::hdr_decode_clean(env.bb[SIDE_A].tx_data[255:0], f)) continue;
      h = burst_hdr_t'(f);
      f0 = int'(h.ack_len) + int'(h.req_len) + 64 * int'(h.ir_count);
      if (h.btype != BURST_DATA || int'(h.mode) != mode) continue;
      edge_boundary_plan(f0, frag + 36, blk, n, k);
      if (n < 0) begin
        bnh_log::info($sformatf("%s: burst %0d of A, slots from %0d reach no block boundary", tag, rec.index, f0));
        harq_bursts(SIDE_A, 1);
        continue;
      end
      rec.rx_beats = 1 + k * bpb;
      rec.rx_last_early = 0;
      // The lane under the last CRC byte of the fragment before the cut, and one other
      begin
        int key;
        int beat;
        int pos;
        int slot;
        bnh_harq_geom::locate(mode, k * blk - 9, key, beat, pos, slot);
        lanes[0] = key % 16;
        lanes[1] = (lanes[0] + $urandom_range(env.irs_depth - 1, 1)) % env.irs_depth;
      end
      harq_hooks[SIDE_A].clear();
      harq_hooks[SIDE_A].want_mode = mode;
      mask = 0;
      foreach (lanes[i]) begin
        harq_hooks[SIDE_A].add(4, (k - 1) * 16 + lanes[i], t_of(mode) + $urandom_range(8, 1));
        failed[(k-1)*16+lanes[i]] = 1;
        mask |= 1 << lanes[i];
      end
      harq_hooks[SIDE_A].armed = 1;
      while (env.ch.cur[SIDE_A] == rec && !env.stop_requested) cycles(10);
      harq_hooks[SIDE_A].armed = 0;
      parsed_b = env.bursts_parsed[SIDE_B];
      pa = null;
      for (int i = 0; i < 1000 && pa == null && !env.stop_requested; i++) begin
        if (env.last_parsed[SIDE_A] != null && env.last_parsed[SIDE_A].rec == rec) pa = env.last_parsed[SIDE_A];
        cycles(1);
      end

      // The plan as sent: full slots up to the one that ends 8 bytes before the boundary
      last = -1;
      ok = pa != null && pa.ok && rec.beats.size() > 1 + (k + 1) * bpb && harq_hooks[SIDE_A].last_rec == rec;
      if (ok)
        foreach (pa.frags[i])
          if (pa.frags[i].slot_end == k * blk - 8) last = i;
      if (ok && last >= 1)
        for (int i = 0; i <= last + 1 && i < pa.frags.size(); i++)
          if (pa.frags[i].h.ftype != FRAG_DATA || pa.frags[i].off != f0 + i * (frag + 36)) ok = 0;
      if (!ok || last < 1) begin
        bnh_log::info($sformatf("%s: burst %0d of A not as planned (%0d beats, slot %0d ending at %0d)", tag, rec.index,
                                rec.beats.size(), last, k * blk - 8));
        harq_bursts(SIDE_A, 2);
        continue;
      end

      // Fragments over the failed codewords
      for (int i = 0; i <= last; i++) begin
        bit keys[int];
        bit over;
        int len;
        len = int'(pa.frags[i].h.len_m1) + 1;
        for (int j = pa.frags[i].off + 32; j < pa.frags[i].off + 32 + ((len + 3) & ~3) + 4; j++) begin
          int key;
          int beat;
          int pos;
          int slot;
          bnh_harq_geom::locate(mode, j, key, beat, pos, slot);
          keys[key] = 1;
        end
        over = 0;
        foreach (keys[key]) if (failed.exists(key)) over = 1;
        if (over) held.push_back(int'(pa.frags[i].h.seq));
      end
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      for (int i = CNT_FRAG_HELD; i <= CNT_HELD_RELEASED; i++) env.apb[SIDE_B].read_counter(i, c1[i]);
      bnh_log::info($sformatf("%s: burst %0d of A heard through block %0d of %0d (%0d beats), slots from %0d, slot %0d (seq %0d) ends at %0d, lanes %0d and %0d of block %0d failed, seqs over them: %p; B's answer burst %0d, request %s",
                              tag, rec.index, k - 1, (rec.beats.size() - 1) / bpb, rec.rx_beats, f0, last,
                              pa.frags[last].h.seq, pa.frags[last].slot_end, lanes[0], lanes[1], k - 1, held,
                              pb == null ? -1 : pb.rec.index, (pb == null || pb.req == null) ? "none" : pb.req.describe()));
      expect_true(held.size() != 0 && held[held.size()-1] == int'(pa.frags[last].h.seq), {tag, " plan"},
                  "the last fragment before the cut over a failed codeword", $sformatf("%p", held));
      audit_eq({tag, " B fragments held (counter 38)"}, held.size(), c1[CNT_FRAG_HELD] - c0[CNT_FRAG_HELD]);
      if (pb == null || pb.req == null || !pb.req.ok)
        bnh_log::error({tag, " B's answer"}, "a request section that passed", pb == null ? "no burst" : "none");
      else begin
        foreach (held[i])
          expect_true(pb.req.lists(held[i]), {tag, " B's request"}, $sformatf("seq %0d listed as held", held[i]),
                      pb.req.describe());
        expect_true(pb.req.blk.size() == 1 && pb.req.blk[0] == k - 1 && pb.req.mask[0] == mask, {tag, " B's request"},
                    $sformatf("block %0d lanes %04h", k - 1, mask), pb.req.describe());
      end

      // The IR burst and B's answer to it
      parsed_a = env.bursts_parsed[SIDE_A];
      wait_parsed(SIDE_A, parsed_a, 400000, pn);
      harq_bursts(SIDE_A, 1);
      for (int i = CNT_FRAG_HELD; i <= CNT_HELD_RELEASED; i++) env.apb[SIDE_B].read_counter(i, c1[i]);
      audit_eq({tag, " B held fragments recovered (counter 39)"}, held.size(),
               c1[CNT_HELD_RECOVERED] - c0[CNT_HELD_RECOVERED]);
      audit_eq({tag, " B held fragments released (counter 40)"}, 0, c1[CNT_HELD_RELEASED] - c0[CNT_HELD_RELEASED]);
      if (pn != null)
        foreach (pn.frags[i])
          foreach (held[j])
            if (pn.frags[i].h.ftype == FRAG_DATA && int'(pn.frags[i].h.seq) == held[j])
              bnh_log::error({tag, " A's next burst"}, $sformatf("held seq %0d not sent again", held[j]),
                             $sformatf("sent in burst %0d", pn.rec.index));
      reached++;
    end
    // The model follows no burst heard cut, so it takes the IR that serves one as rejected and
    // gives wrong lower bounds after it; the counts of each cut were checked above instead
    for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) env.harq.dir[0].lo[i] = 0;
    harq_finish("cut at a block boundary", 0);
    expect_true(reached == 2, "cuts at a block boundary", "2 reached", $sformatf("%0d", reached));
  endtask

  // FEC OFF, CUT BEFORE END
  // Region beats of a FEC-off burst whose slots start at f0, all 1060 bytes, for one kind of cut:
  // 0 none (the header beat alone), 1 and 2 exactly 12 and 16 bytes before a payload's end, 3 more
  // than 32 bytes before one, 4 inside a fragment header after the first. -1 when none fits.
  function int edge_cut_beats(int kind, int f0);
    int slot_bytes;
    slot_bytes = frag + 36;
    case (kind)
      0: return 0;
      1, 2: begin
        int c;
        c = kind == 1 ? 12 : 16;
        for (int j = 0; j < 40; j++)
          if ((f0 + slot_bytes * j + 32 + frag - c) % 64 == 0) return (f0 + slot_bytes * j + 32 + frag - c) / 64;
      end
      3: begin
        int j;
        int r;
        j = $urandom_range(5);
        r = (f0 + slot_bytes * j + 32) / 64 + 1 + $urandom_range(8);
        if (64 * r < f0 + slot_bytes * j + 32 + frag - 32) return r;
      end
      default:
        for (int j = 1; j < 40; j++) begin
          int r;
          r = (f0 + slot_bytes * j) / 64 + 1;
          if (64 * r < f0 + slot_bytes * j + 32) return r;
        end
    endcase
    return -1;
  endfunction

  // FEC off, 1 KiB fragments: A's DATA burst reaches B cut without bb_rx_last, and RX_HOLD_MAX
  // ends it. Each cut counts one failure at B, a failed fragment header (counter 8) when it falls
  // before a fragment header has arrived whole, a failed fragment (counter 9) when it falls
  // inside a fragment whose header decoded, and the burst counts as cut off (counter 29).
  task t_fecoff_cut_counts();
    string names[5] = '{"header beat alone", "12 bytes before a payload's end", "16 bytes before a payload's end",
                        "more than 32 bytes before a payload's end", "inside a fragment header"};
    int done[5];
    burst_max = 64 * 1024;
    frag = 1024;
    exp_timeouts = '{-1, -1};
    bring_up(0);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 3, 1000000);
    foreach (names[kind])
      for (int attempt = 0; attempt < 4 && done[kind] == 0 && !env.stop_requested; attempt++) begin
        bnh_burst_rec rec;
        bnh_parsed pa;
        bnh_parsed pb;
        bit [103:0] f;
        burst_hdr_t h;
        longint c0[3];
        longint c1[3];
        int ids[3] = '{CNT_FHDR_FAIL, CNT_CRC_FAIL, CNT_TRUNC_RX};
        int f0;
        int r;
        int whole;
        longint parsed_b;
        string tag;
        bit ok;
        tag = $sformatf("cut %s", names[kind]);

        // A's next DATA burst, from its header beat during the preamble
        rec = env.ch.cur[SIDE_A];
        while ((env.ch.cur[SIDE_A] == null || env.ch.cur[SIDE_A] == rec || env.ch.state[SIDE_A] != 1) &&
               !env.stop_requested)
          cycles(1);
        rec = env.ch.cur[SIDE_A];
        if (!bnh_codec::hdr_decode_clean(env.bb[SIDE_A].tx_data[255:0], f)) continue;
        h = burst_hdr_t'(f);
        if (h.btype != BURST_DATA || h.mode != MODE_OFF) continue;
        f0 = int'(h.ack_len);
        r = edge_cut_beats(kind, f0);
        if (r < 0) continue;
        rec.rx_beats = 1 + r;
        rec.rx_last_early = 0;
        foreach (ids[i]) env.apb[SIDE_B].read_counter(ids[i], c0[i]);
        expect_true(rec.beats.size() == 0, {tag, " counters"}, "read before the burst's header beat",
                    $sformatf("at beat %0d", rec.beats.size()));
        while (env.ch.cur[SIDE_A] == rec && !env.stop_requested) cycles(10);
        parsed_b = env.bursts_parsed[SIDE_B];
        pa = null;
        for (int i = 0; i < 1000 && pa == null && !env.stop_requested; i++) begin
          if (env.last_parsed[SIDE_A] != null && env.last_parsed[SIDE_A].rec == rec) pa = env.last_parsed[SIDE_A];
          cycles(1);
        end

        // Every slot up to the cut full, and the burst going on past it
        ok = pa != null && pa.ok && rec.beats.size() > r + 2 && !rec.cut;
        whole = 0;
        if (ok) begin
          for (int i = 0; i < pa.frags.size() && pa.frags[i].off < 64 * r; i++) begin
            if (pa.frags[i].h.ftype != FRAG_DATA || int'(pa.frags[i].h.len_m1) != frag - 1 ||
                pa.frags[i].off != f0 + i * (frag + 36))
              ok = 0;
            if (pa.frags[i].slot_end <= 64 * r) whole++;
          end
          if (pa.frags.size() <= whole || pa.frags[whole].h.ftype != FRAG_DATA) ok = 0;
        end
        wait_parsed(SIDE_B, parsed_b, 400000, pb);
        if (!ok) begin
          bnh_log::info($sformatf("%s: burst %0d of A not as planned", tag, rec.index));
          continue;
        end
        foreach (ids[i]) env.apb[SIDE_B].read_counter(ids[i], c1[i]);
        bnh_log::info($sformatf("%s: burst %0d of A, section %0d bytes, %0d region beats heard (%0d bytes), %0d fragments whole before the cut; B counters: fragment headers failed +%0d, fragments failed +%0d, cut off +%0d",
                                tag, rec.index, f0, r, 64 * r, whole, c1[0] - c0[0], c1[1] - c0[1], c1[2] - c0[2]));
        audit_eq({tag, " B fragment headers failed (counter 8)"}, (kind == 0 || kind == 4) ? 1 : 0, c1[0] - c0[0]);
        audit_eq({tag, " B fragments failed (counter 9)"}, (kind == 0 || kind == 4) ? 0 : 1, c1[1] - c0[1]);
        audit_eq({tag, " B bursts cut off (counter 29)"}, 1, c1[2] - c0[2]);
        done[kind] = 1;
      end
    foreach (names[kind]) expect_true(done[kind] == 1, {"cut ", names[kind]}, "reached", "not in 4 tries");
    stop_traffic();
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_harq_edge(output bit found);
    found = 1;
    case (name)
      "harq_linkdown_rx": t_harq_linkdown_rx();
      "harq_linkdown_tx": t_harq_linkdown_tx();
      "harq_kept_shared_beat": t_harq_kept_shared_beat();
      "harq_cut_boundary_hold": t_harq_cut_boundary_hold();
      "fecoff_cut_counts": t_fecoff_cut_counts();
      default: found = 0;
    endcase
  endtask
