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
    // Frames under way may be lost at the link-down, which can come at once
    barrier(SIDE_A);
    barrier(SIDE_B);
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
    // And so may frames with bytes sent since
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
    // Small transmit shares, so that the backlog drains in a few bursts at the end
    tx_limit_both(40);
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

  // A CUT-OFF DATA BURST MET BY THE PEER'S TIMEOUT ACK_REQ

  int lr_hold_max = 3000;
  longint lr_init_timeout = 765;
  int lr_turnaround_a = 20;

  // One DATA burst of A reaches B as its first region_beats region beats, without bb_rx_last. A
  // times out on it and its ACK_REQ reaches B while B still holds the cut burst, so the ACK_REQ's
  // header ends it. B answers once, after the ACK_REQ, with the ACK section built after it.
  task lr_cut_once(int region_beats, int turnaround, string tag, output bit done);
    bnh_burst_rec rec;
    bnh_parsed req;
    bnh_parsed answer;
    longint cut_at;
    longint req_at;
    longint first_at;
    longint trunc0;
    longint trunc1;
    longint exact0;
    longint bounded0;
    int first_b;
    bnh_ack_dir x;
    done = 0;
    x = env.ackp.d[SIDE_A];

    // B's turnaround for its answer, written and armed while B answers, so that A's next burst is
    // the one cut
    wait_burst_start(SIDE_B);
    env.apb[SIDE_B].write(REG_TURNAROUND, 32'(turnaround));
    env.ch.turnaround_cycles = (turnaround < lr_turnaround_a) ? turnaround : lr_turnaround_a;
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.trunc_beats[SIDE_A] = 1 + region_beats;
    env.ch.trunc_with_last[SIDE_A] = 0;
    env.apb[SIDE_B].read_counter(CNT_TRUNC_RX, trunc0);
    wait_burst_start(SIDE_A);
    rec = env.ch.cur[SIDE_A];
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    env.ch.target_btype[SIDE_A] = -1;
    if (rec.rx_beats != 1 + region_beats || rec.beats.size() <= rec.rx_beats) begin
      env.ch.trunc_beats[SIDE_A] = 0;
      bnh_log::info($sformatf("%s: burst %0d of A has %0d beats, not cut at %0d, tried again", tag, rec.index,
                              rec.beats.size(), 1 + region_beats));
      return;
    end
    first_b = env.ch.bursts[SIDE_B];
    exact0 = x.sections_exact;
    bounded0 = x.sections_bounded;
    // The header beat leaves after the preamble; beats are back to back
    first_at = rec.t_start + env.ch.preamble_cycles + env.ch.latency;
    cut_at = first_at + region_beats;

    // A's next burst is its timeout ACK_REQ, which reaches B inside the hold limit of the cut burst
    lr_burst_at(SIDE_A, rec.index + 1, 4 * lr_init_timeout + 20000, req);
    if (req == null) begin
      bnh_log::error({tag, " A's next burst"}, "a timeout ACK_REQ", "none");
      return;
    end
    req_at = req.rec.t_start + env.ch.preamble_cycles + env.ch.latency;
    bnh_log::info($sformatf("%s: burst %0d of A (mode %0d, %0d beats) cut after %0d region beats at cycle %0d; A's burst %0d type %0d reaches B at %0d, %0d cycles after the cut, %0d after the cut burst's header",
                            tag, rec.index, rec.mode, rec.beats.size(), region_beats, cut_at, req.rec.index,
                            req.hdr.btype, req_at, req_at - cut_at, req_at - first_at));
    audit_eq({tag, " A's burst after the cut"}, int'(BURST_ACK_REQ), int'(req.hdr.btype));
    expect_true(req_at - first_at < lr_hold_max - 64, {tag, " ACK_REQ"},
                $sformatf("at B within %0d cycles of the cut burst's header", lr_hold_max - 64),
                $sformatf("%0d cycles", req_at - first_at));
    audit_eq({tag, " B bursts before the ACK_REQ"}, 0, env.ch.bursts[SIDE_B] - first_b);

    // B's answer follows the ACK_REQ and carries the section the model gives after it
    lr_burst_at(SIDE_B, first_b, 4 * lr_init_timeout + 20000, answer);
    if (answer == null) begin
      bnh_log::error({tag, " B's answer"}, "a burst after the ACK_REQ", "none");
      return;
    end
    bnh_log::info($sformatf("%s: B's burst %0d type %0d starts at cycle %0d, %0d after the ACK_REQ's last beat (turnaround %0d); section base %0d end %0d form %0d, %s",
                            tag, answer.rec.index, answer.hdr.btype, answer.rec.t_start,
                            answer.rec.t_start - req.rec.t_end, turnaround, answer.ack_base, answer.ack_end, answer.ack_form,
                            x.sections_exact > exact0 ? "compared byte for byte" :
                            (x.sections_bounded > bounded0 ? "bounded" : "not compared")));
    expect_true(answer.rec.t_start >= req.rec.t_end + turnaround - 2, {tag, " B's answer"},
                "after the ACK_REQ and the turnaround",
                $sformatf("at cycle %0d, ACK_REQ's last beat at %0d", answer.rec.t_start, req.rec.t_end));
    expect_true(answer.ack_ok, {tag, " B's answer section"}, "CRC good", "failed");
    expect_true(x.sections_exact + x.sections_bounded > exact0 + bounded0, {tag, " B's answer section"},
                "compared with the model", "not compared");
    if (rec.mode != 0)
      expect_true(x.sections_exact > exact0, {tag, " B's answer section"}, "compared byte for byte",
                  "bounded only");
    env.apb[SIDE_B].read_counter(CNT_TRUNC_RX, trunc1);
    audit_eq({tag, " B bursts cut off"}, 1, trunc1 - trunc0);
    done = 1;
  endtask

  // Responder B, fixed mode (RS(255,239), RS(255,223) or off by the test's name, +FEC=m), 5,232-byte bursts of 1 KiB fragments
  // from A with back-to-back beats, B sending nothing but answers. The first cuts fall at the
  // documented region beats (37 and 38 at RS(255,239), 39 at RS(255,223)) with a turnaround of 21
  // cycles; with FEC off at 38, and early in the burst (12, 9 and 6) with turnarounds of 32 to 54
  // cycles. The others fall at random region beats with turnarounds of 4 to 96 cycles.
  task t_cut_ack_req(int default_mode);
    int mode;
    int cut_beats[$];
    int turnarounds[$];
    int total;
    int cases;
    int extra;
    mode = fec_given ? fec : default_mode;
    extra = 4;
    void'($value$plusargs("LR_CUTS=%d", extra));
    burst_max = 5232;
    frag = 1024;
    lifetime_us = 60000;
    preamble_ns = 200;
    turnaround_ns = 53;
    raw_mbps = int'(BEAT_RATE_MBPS);
    exp_timeouts = '{-1, -1};
    env.keep_parsed = 1;
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    bring_up(mode);
    lr_turnaround_a = int'(env.ch.turnaround_cycles);
    for (int s = 0; s < 2; s++) env.apb[s].write(REG_RX_HOLD_MAX, 32'(lr_hold_max));
    env.apb[SIDE_A].t_init = lr_init_timeout;
    env.apb[SIDE_B].t_resp = 2 * lr_init_timeout + env.ch.preamble_cycles + 4 * env.irs_depth + 1 + 96 + 256;
    env.apb[SIDE_A].write(REG_TIMEOUT_INIT, 32'(env.apb[SIDE_A].t_init));
    env.apb[SIDE_B].write(REG_TIMEOUT_RESP, 32'(env.apb[SIDE_B].t_resp));
    env.ch.timeout_cycles[SIDE_A] = env.apb[SIDE_A].t_init;
    env.ch.timeout_cycles[SIDE_B] = env.apb[SIDE_B].t_resp;
    // A small transmit share, so that the backlog drains in a few bursts at the end
    for (int c = 0; c < num_classes; c++) env.apb[SIDE_A].write(REG_TX_LIMIT + 12'(4 * c), 32'd40);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 1024, 9000, 0, 0);
    // With FEC off, spoilt CRCs leave holes, so that B's sections carry a body to rebuild
    env.ch.spoil_pct[SIDE_A] = (mode == 0) ? 30 : 0;
    void'($value$plusargs("LR_SPOIL_PCT=%d", env.ch.spoil_pct[SIDE_A]));
    wait_data_bursts(SIDE_A, 2, 200000);

    case (mode)
      2: begin
        cut_beats = '{37, 38};
        turnarounds = '{lr_turnaround_a, lr_turnaround_a};
      end
      3: begin
        cut_beats = '{39};
        turnarounds = '{lr_turnaround_a};
      end
      default: begin
        cut_beats = '{38, 12, 9, 6};
        turnarounds = '{lr_turnaround_a, 32, 54, 45};
      end
    endcase
    // Region beats of A's last full DATA burst
    total = 0;
    for (int i = env.parsed_q[SIDE_A].size() - 1; i >= 0 && total == 0; i--)
      if (env.parsed_q[SIDE_A][i].ok && env.parsed_q[SIDE_A][i].hdr.btype == BURST_DATA &&
          env.parsed_q[SIDE_A][i].frags.size() >= 4)
        total = env.parsed_q[SIDE_A][i].rec.beats.size() - 1;
    expect_true(total > 2, "A's DATA bursts", "one of four 1 KiB fragments", "none");
    for (int i = 0; i < extra; i++) begin
      cut_beats.push_back($urandom_range(total - 2, 1));
      turnarounds.push_back($urandom_range(96, 4));
    end
    begin
      int cut_from;
      int cut_step;
      int ta_from;
      int ta_step;
      cut_from = -1;
      if ($value$plusargs("LR_CUT_FROM=%d", cut_from)) begin
        cut_step = 1;
        ta_from = lr_turnaround_a;
        ta_step = 0;
        void'($value$plusargs("LR_CUT_STEP=%d", cut_step));
        void'($value$plusargs("LR_TA_FROM=%d", ta_from));
        void'($value$plusargs("LR_TA_STEP=%d", ta_step));
        cut_beats.delete();
        turnarounds.delete();
        for (int i = 0; i < extra; i++) begin
          cut_beats.push_back(cut_from + i * cut_step);
          turnarounds.push_back(ta_from + i * ta_step);
        end
      end
    end
    cases = 0;
    foreach (cut_beats[i]) begin
      bit done;
      for (int attempt = 0; attempt < 3 && !env.stop_requested; attempt++) begin
        lr_cut_once(cut_beats[i], turnarounds[i], $sformatf("cut %0d at %0d", i, cut_beats[i]), done);
        if (done) break;
      end
      cases += done;
    end
    audit_eq("cuts met by the ACK_REQ", cut_beats.size(), cases);

    stop_traffic();
    wait_quiet(400000, "after the cuts");
    for (int s = 0; s < 2; s++) bnh_log::info(env.ackp.summary(s));
    check_counters();
  endtask

  // RESETS OF ONE DOMAIN DURING AN APB ACCESS

  // One access with a reset of one domain falling offset ps after the pclk edge that starts it
  // (the setup phase), held for hold pclk cycles. pclk_side selects presetn, else rst_n.
  task lr_reset_in_access(int side, bit pclk_side, int offset, int hold, bit write, bit [11:0] addr,
                          bit [31:0] wdata, output bit [31:0] rdata, output bit err, output longint t_reset,
                          output longint t_done, output bit ready_at_reset);
    bit [31:0] rd;
    bit e;
    t_reset = -1;
    fork
      begin
        env.apb[side].access(write, addr, wdata, rd, e);
        t_done = longint'($time);
      end
      begin
        @(posedge env.apb[side].vif.pclk);
        #(offset);
        t_reset = longint'($time);
        ready_at_reset = env.apb[side].vif.pready;
        if (pclk_side) begin
          env.apb[side].vif.presetn = 1'b0;
          env.apb[side].idle();
        end else env.bb[side].rst_n = 1'b0;
        repeat (hold) @(posedge env.apb[side].vif.pclk);
        if (pclk_side) env.apb[side].vif.presetn = 1'b1;
        else env.bb[side].rst_n = 1'b1;
      end
    join
    rdata = rd;
    err = e;
  endtask

  // rst_n falls at a sweep of offsets over a write, then a read, of SCRATCH, with the link down.
  // An access completed at a pclk edge before rst_n fell, or whose PREADY was already high, is
  // done; one still waiting for the clk side when it fell completes with PSLVERR. A write cut off leaves SCRATCH at its reset value or written whole,
  // and a read that completes OKAY returns the register's value.
  task lr_clk_reset_sweep(int side, int steps, int step_ps);
    int okay;
    int refused;
    string outcomes;
    okay = 0;
    refused = 0;
    outcomes = "";
    for (int k = 0; k < steps && !env.stop_requested; k++) begin
      bit [31:0] rd;
      bit err;
      bit write;
      bit [31:0] value;
      longint t_reset;
      longint t_done;
      bit ready;
      string tag;
      write = k % 2 == 0;
      value = 32'hC0DE_0000 | 32'(k);
      tag = $sformatf("clk reset %0d ps into a %s", k * step_ps, write ? "write" : "read");
      env.apb[side].write(REG_SCRATCH, write ? 32'h1111_1111 : value);
      lr_reset_in_access(side, 0, k * step_ps, 3, write, REG_SCRATCH, value, rd, err, t_reset, t_done, ready);
      if (err) refused++;
      else okay++;
      outcomes = {outcomes, err ? "E" : "O"};
      // Still in flight when rst_n fell, waiting for the clk side: PSLVERR. An access whose PREADY
      // was already high was done before the reset and completes OKAY.
      if (t_done > t_reset && !ready)
        expect_true(err, {tag, " access waiting"},
                    $sformatf("PSLVERR, completed at %0d ps after rst_n fell at %0d", t_done, t_reset), "OKAY");
      if (t_done > t_reset && ready)
        expect_true(!err, {tag, " access in its last cycle"},
                    $sformatf("OKAY, PREADY high before rst_n fell at %0d", t_reset), "PSLVERR");
      if (!err && !write)
        expect_true(rd == value, {tag, " read data"}, $sformatf("%08h", value), $sformatf("%08h", rd));

      // The register after the reset: written whole by the cut write or at its reset value
      cycles(16);
      env.apb[side].read(REG_SCRATCH, rd);
      if (write)
        expect_true(rd == 0 || rd == value, {tag, " SCRATCH"}, $sformatf("0 or %08h", value), $sformatf("%08h", rd));
      else expect_true(rd == 0, {tag, " SCRATCH"}, "0, the reset value", $sformatf("%08h", rd));
      env.apb[side].read_expect(REG_CTRL, 0);
    end
    bnh_log::info($sformatf("clk reset sweep on %s, %0d ps steps: %0d accesses OKAY, %0d refused (%s)", side ? "B" : "A",
                            step_ps, okay, refused, outcomes));
    expect_true(okay > 0 && refused > 0, "clk reset sweep", "both outcomes reached", $sformatf("%0d OKAY, %0d refused",
                                                                                            okay, refused));
  endtask

  // presetn falls at a sweep of offsets over a write of FEC while linked and carrying traffic. The
  // write is done whole or not at all, nothing else is written, and the link stays up.
  task lr_pclk_reset_sweep(int side, int steps, int step_ps, bit [31:0] ctrl);
    bit [31:0] old_fec;
    bit [31:0] new_fec;
    int done_whole;
    int not_done;
    string outcomes;
    // Bits that take effect at the next link-up only: HARQ offer and the mode after link-up
    old_fec = 32'h28;
    new_fec = 32'h78;
    done_whole = 0;
    not_done = 0;
    outcomes = "";
    for (int k = 0; k < steps && !env.stop_requested; k++) begin
      bit [31:0] rd;
      bit [31:0] again;
      bit err;
      longint t_reset;
      longint t_done;
      bit ready;
      string tag;
      tag = $sformatf("pclk reset %0d ps into a FEC write", k * step_ps);
      env.apb[side].write(REG_FEC, old_fec);
      env.apb[side].write(REG_SCRATCH, 32'h2222_0000 | 32'(k));
      lr_reset_in_access(side, 1, k * step_ps, 4, 1'b1, REG_FEC, new_fec, rd, err, t_reset, t_done, ready);
      env.apb[side].read(REG_FEC, rd);
      expect_true(rd == old_fec || rd == new_fec, {tag, " FEC"}, $sformatf("%08h or %08h", old_fec, new_fec),
                  $sformatf("%08h", rd));
      if (rd == new_fec) done_whole++;
      else not_done++;
      outcomes = {outcomes, rd == new_fec ? (err ? "w" : "W") : (err ? "-" : "?")};
      if (!err) audit_eq({tag, " FEC after a write completed OKAY"}, new_fec, rd);
      env.apb[side].read_expect(REG_CTRL, ctrl);
      env.apb[side].read_expect(REG_SCRATCH, 32'h2222_0000 | 32'(k));
      env.apb[side].read_expect(REG_STATUS, 32'h2, 32'h3);
      // Not repeated or done late
      env.apb[side].read(REG_FEC, again);
      audit_eq({tag, " FEC read again"}, rd, again);
    end
    env.apb[side].write(REG_FEC, old_fec);
    bnh_log::info($sformatf("pclk reset sweep on %s, %0d ps steps: FEC write done %0d times, not done %0d (%s)",
                            side ? "B" : "A", step_ps, done_whole, not_done, outcomes));
    expect_true(done_whole > 0 && not_done > 0, "pclk reset sweep", "both outcomes reached",
                $sformatf("%0d done, %0d not done", done_whole, not_done));
  endtask

  task t_apb_reset_mid_access();
    burst_max = 16 * 1024;
    frag = 1024;
    preamble_ns = 200;
    turnaround_ns = 200;
    // The clk domain reset alone while the link is down, over about ten pclk cycles from the
    // access's setup phase, at steps that move across both clocks' phases
    reset_all();
    lr_clk_reset_sweep(SIDE_A, 40, 2513);
    lr_clk_reset_sweep(SIDE_B, 12, 8111);

    // The pclk domain reset alone while linked and carrying traffic both ways
    reset_all();
    configure_both(2);
    link_up_both();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 2000, 0, 20);
    traffic(SIDE_B, 1000000, 64, 2000, 0, 20);
    wait_data_bursts(SIDE_A, 2, 200000);
    lr_pclk_reset_sweep(SIDE_A, 24, 1787, 32'h1);
    lr_pclk_reset_sweep(SIDE_B, 8, 5347, 32'h3);
    stop_traffic();
    wait_quiet(400000, "after the pclk resets");
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_link_race(output bit found);
    found = 1;
    case (name)
      "drr_quantum_reset": t_drr_quantum_reset();
      "link_en_bounce": t_link_en_bounce();
      "cut_ack_req": t_cut_ack_req(2);
      "cut_ack_req_223": t_cut_ack_req(3);
      "cut_ack_req_fecoff": t_cut_ack_req(0);
      "apb_reset_mid_access": t_apb_reset_mid_access();
      default: found = 0;
    endcase
  endtask
