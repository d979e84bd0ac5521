  // HARQ LINK-DOWN AT THE RECEIVER DURING A REPLAY

  // One round: every lane of blocks 1 to last of a DATA burst of A fails at B, and B's LINK_EN is
  // cleared delay cycles after the block that ends A's next IR section has reached B, while B
  // combines and replays (16 kept codewords take about 580 cycles at the minimum build). B goes
  // down at once, or after an answer already decided, its held records end as flushed and no
  // verdict or delivery follows. A goes down by its timeouts and both come up again.
  task hr_round(int last, int delay, string tag, ref int cut_short);
    bnh_burst_rec rec;
    bnh_burst_rec ir_rec;
    bnh_burst_rec answer;
    burst_hdr_t h;
    int first_b;
    longint t0;
    longint t_blk;
    longint t_down;
    longint held0;
    longint recovered0;
    longint released0;
    longint at_down[NUM_CNT];
    longint later;
    longint frames_down;
    longint frames_up;
    int ir_end;
    int blk;
    bit ok;

    env.apb[SIDE_B].read_counter(CNT_FRAG_HELD, held0);
    env.apb[SIDE_B].read_counter(CNT_HELD_RECOVERED, recovered0);
    env.apb[SIDE_B].read_counter(CNT_HELD_RELEASED, released0);
    edge_arm_blocks(SIDE_A, 1, last, t_of(2) + 2);
    harq_hit(SIDE_A, 400000, rec);
    if (rec == null) return;

    // A's next burst with IR entries, followed by the model up to its start only
    ir_rec = null;
    t0 = bnh_log::cycle;
    while (ir_rec == null && bnh_log::cycle - t0 < 400000 && !env.stop_requested) begin
      bnh_burst_rec c;
      bit [103:0] f;
      cycles(1);
      c = env.ch.cur[SIDE_A];
      if (c == null || c == rec || c.beats.size() < 1) continue;
      if (bnh_codec::hdr_decode_clean(c.beats[0][255:0], f)) begin
        h = burst_hdr_t'(f);
        if (h.ir_count != 0) ir_rec = c;
      end
      rec = c;
    end
    if (ir_rec == null) begin
      bnh_log::error({tag, " A's IR burst"}, "a burst of A with IR entries", "none");
      return;
    end
    env.harq.suspended = 1;
    for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) env.harq.dir[0].hi[i] += 2 * env.harq.dir[0].keep_max + 64;
    barrier(SIDE_A);
    barrier(SIDE_B);

    // The block that holds the IR section's last byte, whole at B
    ir_end = int'(h.ack_len) + int'(h.req_len) + IR_ENTRY_BYTES * int'(h.ir_count) - 1;
    blk = ir_end / block_bytes(int'(h.mode));
    while (ir_rec.beats.size() < 1 + (blk + 1) * 4 * env.irs_depth && env.ch.cur[SIDE_A] == ir_rec &&
           !env.stop_requested)
      cycles(1);
    t_blk = bnh_log::cycle + env.ch.latency;
    while (bnh_log::cycle < t_blk + delay && !env.stop_requested) cycles(1);
    first_b = env.ch.bursts[SIDE_B];
    answer = (env.ch.state[SIDE_B] != 0) ? env.ch.cur[SIDE_B] : null;
    env.apb[SIDE_B].write(REG_CTRL, 32'(ROLE_RESPONDER << 1));
    t_down = bnh_log::cycle;

    // An answer of B already decided goes out first, and B goes down at its end
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 1600 && !env.stop_requested) begin
      if (env.ch.bursts[SIDE_B] != first_b && answer == null) answer = env.ch.cur[SIDE_B];
      if (answer != null && env.ch.last_done[SIDE_B] == answer) break;
      cycles(1);
    end
    while (answer != null && env.ch.last_done[SIDE_B] != answer && !env.stop_requested) cycles(1);
    if (answer != null) t_down = bnh_log::cycle;

    // A frame that the flush cut short closes at B's egress within a few cycles
    cycles(200);
    frames_down = 0;
    for (int c = 0; c < 4; c++) frames_down += env.snk[SIDE_B][c].frames;
    for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) env.apb[SIDE_B].read_counter(i, at_down[i]);
    bnh_log::info($sformatf("%s: A's IR burst %0d has %0d entries, its section ends in block %0d, whole at B in cycle %0d; B's LINK_EN cleared by cycle %0d, %s, B down %s; B has held %0d, recovered %0d and released %0d of them, failed again %0d in all",
                            tag, ir_rec.index, h.ir_count, blk, t_blk, t_down,
                            env.ch.cur[SIDE_A] == ir_rec ? "the burst still on air" : "the burst over",
                            answer == null ? "at once" : $sformatf("after its answer %0d", answer.index),
                            at_down[CNT_FRAG_HELD] - held0, at_down[CNT_HELD_RECOVERED] - recovered0,
                            at_down[CNT_HELD_RELEASED] - released0, at_down[CNT_CW_FAILED_AGAIN]));

    // Nothing of the closing epoch counts or is delivered after the link-down
    wait_link(-1, SIDE_A, 8 * env.apb[SIDE_A].t_init + 200000, ok);
    expect_true(ok, {tag, " A link-down"}, "by its timeouts", "still up");
    for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) begin
      if (i == CNT_IR_SENT) continue;
      env.apb[SIDE_B].read_counter(i, later);
      audit_eq($sformatf("%s B counter %0d after its link-down", tag, i), at_down[i], later);
    end
    frames_up = 0;
    for (int c = 0; c < 4; c++) frames_up += env.snk[SIDE_B][c].frames;
    audit_eq({tag, " frames delivered at B after its link-down"}, 0, frames_up - frames_down);
    if (at_down[CNT_HELD_RECOVERED] - recovered0 + at_down[CNT_HELD_RELEASED] - released0 < at_down[CNT_FRAG_HELD] - held0)
      cut_short++;

    quiet_both();
    link_up_both();
    harq_status(1);
  endtask

  // Two to five rounds of a link-down at the receiver while it replays, each followed by a new
  // link, then held bursts that the model follows exactly
  task t_harq_ldn_replay();
    int delays[$];
    int last;
    int cut_short;
    bnh_burst_rec rec;
    burst_max = 64 * 1024;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 3, 1000000);
    harq_hold_ready();
    // As many blocks as the kept store takes from one burst, at most 8
    last = (env.buf_bytes / 4096) / env.irs_depth;
    if (last > 8) last = 8;
    delays = '{0, 300, 480, 520, 560};
    cut_short = 0;
    foreach (delays[k]) begin
      if (env.stop_requested) break;
      hr_round(last, delays[k], $sformatf("round %0d, %0d cycles after the IR section", k, delays[k]), cut_short);
    end
    expect_true(cut_short > 0, "replays cut", "a link-down before the last verdict of its replay",
                $sformatf("%0d of %0d", cut_short, delays.size()));
    edge_after_relink(SIDE_A);
    edge_settle();
    harq_finish("link-down during the replay");
    harq_expect("held fragments after the last new link-up", env.harq.dir[0].cov_held, 2);
    harq_expect("recovered fragments after the last new link-up", env.harq.dir[0].cov_recovered, 2);
  endtask

  // Tests of this group, dispatched by name
  task run_harq_ldn_replay(output bit found);
    found = 1;
    case (name)
      "harq_ldn_replay": t_harq_ldn_replay();
      default: found = 0;
    endcase
  endtask
