  // RACES AT THE LINK, THE RECEIVER AND THE REGISTER BRIDGE

  // PER-CLASS REGISTERS OF CLASSES THE BUILD LACKS

  // Reset value of a per-class register of class c
  function bit [31:0] lr_class_reset(bit [11:0] base, int c);
    if (c >= num_classes) return 0;
    if (base == REG_DRR_QUANTUM) return 4096;
    return 32'(env.buf_bytes / 256 / num_classes);
  endfunction

  task lr_class_regs(int side, string what);
    bit [11:0] bases[3] = '{REG_DRR_QUANTUM, REG_TX_LIMIT, REG_RX_CAP};
    string names[3] = '{"DRR_QUANTUM", "TX_LIMIT", "RX_CAP"};
    for (int c = 0; c < 4; c++)
      foreach (bases[r]) begin
        bit [31:0] v;
        env.apb[side].read(bases[r] + 12'(4 * c), v);
        expect_true(v == lr_class_reset(bases[r], c), $sformatf("%s %s %s[%0d]", what, side ? "B" : "A", names[r], c),
                    $sformatf("%08h", lr_class_reset(bases[r], c)), $sformatf("%08h", v));
      end
    env.apb[side].read_expect(REG_CLASSES, 32'((1 << num_classes) - 1));
  endtask

  // Every per-class register after both resets, then after values were written to every class and
  // the clk domain alone was reset
  task t_drr_quantum_reset();
    reset_all();
    for (int s = 0; s < 2; s++) lr_class_regs(s, "after reset");
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) begin
        env.apb[s].write(REG_DRR_QUANTUM + 12'(4 * c), 32'h0000_0700);
        env.apb[s].write(REG_TX_LIMIT + 12'(4 * c), 32'd5);
        env.apb[s].write(REG_RX_CAP + 12'(4 * c), 32'd5);
      end
    for (int s = 0; s < 2; s++) env.apb[s].read_expect(REG_DRR_QUANTUM, 32'h0000_0700);
    for (int s = 0; s < 2; s++) env.bb[s].rst_n <= 1'b0;
    cycles(32);
    for (int s = 0; s < 2; s++) env.bb[s].rst_n <= 1'b1;
    cycles(32);
    for (int s = 0; s < 2; s++) lr_class_regs(s, "after clk reset");
  endtask

  // LINK_EN CLEARED AND SET AGAIN WITHIN ONE BURST

  // A DATA burst of a side on air with at least beats beats taken. An answer without fragments is
  // one IRS block, so more beats than that mean a burst with fragments.
  task lr_data_on_air(int side, int beats, output bnh_burst_rec rec);
    rec = null;
    while (rec == null && !env.stop_requested) begin
      bnh_burst_rec r;
      bit [103:0] f;
      burst_hdr_t h;
      wait_burst_start(side);
      r = env.ch.cur[side];
      while (env.ch.cur[side] == r && r.beats.size() < beats && !env.stop_requested) cycles(1);
      if (env.ch.cur[side] != r || r.beats.size() == 0) continue;
      if (!bnh_codec::hdr_decode_clean(r.beats[0][255:0], f)) continue;
      h = burst_hdr_t'(f);
      if (h.btype == BURST_DATA) rec = r;
    end
  endtask

  // First burst of a side with index first or later, once parsed
  task lr_burst_at(int side, int first, longint limit, output bnh_parsed p);
    longint t0;
    p = null;
    t0 = bnh_log::cycle;
    while (env.parsed_q[side].size() <= first && bnh_log::cycle - t0 < limit && !env.stop_requested) cycles(4);
    if (env.parsed_q[side].size() > first) p = env.parsed_q[side][first];
  endtask

  // A's LINK_EN cleared and set again while a DATA burst is on air, its own (on_air SIDE_A) or
  // B's as A receives it. Either way the clear was made while linked, so A goes down once the
  // burst is over (at once in B's burst), counts the link-down and raises bit 1, and its next burst
  // is a SETUP of the next epoch, on which B restarts.
  task lr_bounce(int on_air, string tag);
    bnh_burst_rec rec;
    bnh_parsed p;
    bit [31:0] st;
    int epoch;
    int next_a;
    longint down[2];
    longint restarts_b;
    longint n;
    longint t_clear;
    longint t_set;
    longint limit;
    env.apb[SIDE_A].read(REG_STATUS, st);
    epoch = int'(st[15:8]);
    audit_eq({tag, " A link state before"}, 2, st[1:0]);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read_counter(CNT_LINK_DOWN, down[s]);
      env.apb[s].write(REG_IRQ_STATUS, 32'h3);
    end
    env.apb[SIDE_B].read_counter(CNT_RESTART, restarts_b);

    lr_data_on_air(on_air, 4 * env.irs_depth + 8, rec);
    if (rec == null) return;
    next_a = env.ch.bursts[SIDE_A];
    env.apb[SIDE_A].write(REG_CTRL, 32'(ROLE_INITIATOR << 1));
    t_clear = bnh_log::cycle;
    env.apb[SIDE_A].write(REG_CTRL, 32'(1 | (ROLE_INITIATOR << 1)));
    t_set = bnh_log::cycle;
    bnh_log::info($sformatf("%s: burst %0d of %s on air from cycle %0d, %0d beats taken; LINK_EN cleared by cycle %0d, set by %0d",
                            tag, rec.index, on_air ? "B" : "A", rec.t_start, rec.beats.size(), t_clear, t_set));
    expect_true(env.ch.cur[on_air] == rec, {tag, " bounce"}, "clear and set done before the burst's last beat",
                "burst over first");
    while (env.ch.last_done[on_air] != rec && !env.stop_requested) cycles(1);
    bnh_log::info($sformatf("%s: burst %0d ended at cycle %0d with %0d beats", tag, rec.index, bnh_log::cycle,
                            rec.beats.size()));
    expect_true(!rec.cut, {tag, " burst"}, "completed up to bb_tx_last", "cut");
    // Frames with bytes sent in the closing epoch may be lost at the link-down
    barrier(SIDE_A);
    barrier(SIDE_B);

    // A's next burst: SETUP of the next epoch
    limit = 3 * env.apb[SIDE_A].t_init + 4000;
    lr_burst_at(SIDE_A, (on_air == SIDE_A) ? rec.index + 1 : next_a, limit, p);
    if (p == null) bnh_log::error({tag, " A's next burst"}, "a SETUP", "none");
    else begin
      bnh_log::info($sformatf("%s: A's next burst %0d starts at cycle %0d: type %0d epoch %0d burst_num %0d", tag,
                              p.rec.index, p.rec.t_start, p.hdr.btype, p.hdr.epoch, p.hdr.burst_num));
      audit_eq({tag, " A's next burst type"}, int'(BURST_SETUP), int'(p.hdr.btype));
      audit_eq({tag, " A's next burst epoch"}, (epoch + 1) & 'hFF, int'(p.hdr.epoch));
    end
    ev_wait_up(tag, limit, epoch);
    env.apb[SIDE_A].read(REG_STATUS, st);
    audit_eq({tag, " epoch after"}, (epoch + 1) & 'hFF, st[15:8]);

    // Link-down counted once at each end, B by its restart; both link bits raised
    for (int s = 0; s < 2; s++) begin
      env.apb[s].read_counter(CNT_LINK_DOWN, n);
      audit_eq($sformatf("%s %s link-downs", tag, s ? "B" : "A"), 1, n - down[s]);
      env.apb[s].read(REG_IRQ_STATUS, st);
      expect_true(st[1:0] == 2'b11, $sformatf("%s %s IRQ_STATUS", tag, s ? "B" : "A"), "link-down and link-up bits set",
                  $sformatf("%03h", st));
    end
    env.apb[SIDE_B].read_counter(CNT_RESTART, n);
    audit_eq({tag, " B restarts"}, 1, n - restarts_b);
  endtask

  task t_link_en_bounce();
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    preamble_ns = 200;
    turnaround_ns = 200;
    env.keep_parsed = 1;
    bring_up(2);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 2000, 0, 0);
    traffic(SIDE_B, 1000000, 64, 2000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 200000);
    lr_bounce(SIDE_A, "bounce in A's burst");
    barrier(SIDE_A);
    barrier(SIDE_B);
    wait_data_bursts(SIDE_B, env.bursts_with_frags[SIDE_B] + 2, 200000);
    lr_bounce(SIDE_B, "bounce in B's burst");

    // Traffic resumes: frames sent from here on all arrive
    stop_traffic();
    barrier(SIDE_A);
    barrier(SIDE_B);
    traffic(SIDE_A, 10, 64, 2000);
    traffic(SIDE_B, 10, 64, 2000);
    wait_quiet(400000, "after the bounces");
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_link_race(output bit found);
    found = 1;
    case (name)
      "drr_quantum_reset": t_drr_quantum_reset();
      "link_en_bounce": t_link_en_bounce();
      default: found = 0;
    endcase
  endtask
