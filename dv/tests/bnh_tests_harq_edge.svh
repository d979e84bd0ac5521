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

    relink(SIDE_A);
    harq_status(1);
    env.apb[SIDE_A].read_counter(CNT_CW_KEPT, kept0);
    expect_true(kept0 == kept1, "A counter 36 after the new link-up", $sformatf("%0d", kept1), $sformatf("%0d", kept0));
    env.harq.dir[1].lo[CNT_CW_KEPT] += kept1;
    env.harq.dir[1].hi[CNT_CW_KEPT] += kept1;
    edge_after_relink(SIDE_B);
    harq_finish("link-down while receiving");
    harq_expect("held fragments after the new link-up", env.harq.dir[1].cov_held, 2);
    harq_expect("recovered fragments after the new link-up", env.harq.dir[1].cov_recovered, 2);
  endtask

  // A's burst that carries IR entries: LINK_EN of A cleared once its fifth beat has gone. The
  // burst is completed, then A's link goes down; B takes the IR, and the link comes back.
  task t_harq_linkdown_tx();
    bnh_burst_rec rec;
    bnh_burst_rec ir_rec;
    longint t0;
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
      if (c != null && c != rec && c.beats.size() >= 5) begin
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
    env.apb[SIDE_A].write(REG_CTRL, 0);
    bnh_log::info($sformatf("LINK_EN of A cleared in cycle %0d, at beat %0d of its burst %0d with IR entries",
                            bnh_log::cycle, ir_rec.beats.size(), ir_rec.index));
    while (env.ch.cur[SIDE_A] == ir_rec && !env.stop_requested) cycles(10);
    expect_true(!ir_rec.cut, "A's IR burst", "completed on air", "cut off");
    relink(SIDE_A);
    harq_status(1);
    for (int round = 0; round < 2; round++) begin
      harq_arm_slots(SIDE_A, t_of(2) + 2, 0, 2);
      harq_hit(SIDE_A, 400000, rec);
      harq_bursts(SIDE_A, 2);
    end
    harq_finish("link-down during an IR burst");
    harq_expect("recovered fragments", env.harq.dir[0].cov_recovered, 2);
  endtask

  // Tests of this group, dispatched by name
  task run_harq_edge(output bit found);
    found = 1;
    case (name)
      "harq_linkdown_rx": t_harq_linkdown_rx();
      "harq_linkdown_tx": t_harq_linkdown_tx();
      default: found = 0;
    endcase
  endtask
