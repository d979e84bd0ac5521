  // GOODPUT AND ADAPTATION MEASUREMENTS

  bit marking_lossy;

  // Goodput configuration: 1 MiB bursts (a quarter of the store on smaller builds), 1 KiB
  // fragments, lifetime 500 us, saturated one-way traffic on every class
  task goodput_setup(int fec_mode, bit example_table);
    exp_timeouts = '{-1, -1};
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 1024 * 1024 : env.buf_bytes / 4;
    frag = 1024;
    lifetime_us = 500;
    reset_all();
    configure_both(fec_mode);
    if (example_table) begin
      for (int s = 0; s < 2; s++) env.apb[s].bnh_la_table(2, 3.0, 1.0, 4);
      for (int d = 0; d < 2; d++) env.arq[d].enter_above[2] = 3 * 256;
    end
    link_up_both();
    env.ch.set_ber(ber_given ? ber : 1e-4);
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    // The model cannot follow a class stream past an unsent fragment that expired, which a 500 us
    // lifetime allows, so only the scoreboard checks the bytes here
    env.arq[SIDE_A].stream_check = 0;
    fork
      mark_lossy();
    join_none
  endtask

  // A 500 us lifetime may expire frames, so every frame from A may be lost. The loss is checked
  // against the expiry counters at the end instead.
  task mark_lossy();
    marking_lossy = 1;
    while (marking_lossy) begin
      env.sb.lossy[SIDE_A] = 1;
      for (int c = 0; c < 4; c++) begin
        for (int i = 0; i < env.sb.exp_q[SIDE_A][c].size(); i++) env.sb.exp_q[SIDE_A][c][i].may_lose = 1;
        if (env.src[SIDE_A][c].cur != null) env.src[SIDE_A][c].cur.may_lose = 1;
      end
      cycles(1000);
    end
  endtask

  // Frames lost from A only where A counted an expired fragment
  task check_loss_expiry();
    longint lost;
    longint expired;
    lost = 0;
    for (int c = 0; c < 4; c++) lost += env.sb.lost[SIDE_A][c] + env.sb.partial[SIDE_A][c];
    expired = env.apb[SIDE_A].cnt[CNT_FRAG_EXPIRED] + env.apb[SIDE_A].cnt[CNT_UNSENT_EXPIRED];
    bnh_log::info($sformatf("frames lost from A %0d, fragments expired at A %0d", lost, expired));
    expect_true(lost == 0 || expired != 0, "loss without expiry", "no frame lost while nothing expired",
                $sformatf("%0d frames lost", lost));
  endtask

  // Ends the measured traffic on a clean channel, so that what is left is delivered or expires.
  // Every frame may be lost here, so the wait ends once deliveries stop for a few exchanges. The
  // quiet time counts from the clean channel at the earliest: a run that delivered nothing on the
  // noisy channel still holds unexpired fragments that the first clean exchanges deliver.
  task goodput_finish();
    longint t0;
    longint quiet_from;
    stop_traffic();
    env.ch.set_ber(0.0);
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 3000000 && !env.stop_requested) begin
      quiet_from = (env.sb.last_delivery_cycle > t0) ? env.sb.last_delivery_cycle : t0;
      if (!sources_busy() && env.sb.pending(SIDE_A) == 0) break;
      if (!sources_busy() && bnh_log::cycle - quiet_from > 200000) break;
      cycles(500);
    end
    cycles(20000);
    marking_lossy = 0;
    env.sb.settle(SIDE_A);
    env.sb.settle(SIDE_B);
    check_counters();
    check_loss_expiry();
  endtask

  function int first_data_burst();
    for (int i = 0; i < env.start_data[SIDE_A].size(); i++) if (env.start_data[SIDE_A][i]) return i;
    return -1;
  endfunction

  // Bytes delivered at B and cycles between the starts of A's bursts first and last
  task burst_window(int first, int last, output longint bytes, output longint span);
    while (env.start_cycle[SIDE_A].size() <= last && !env.stop_requested) cycles(200);
    bytes = 0;
    span  = 0;
    if (env.start_cycle[SIDE_A].size() <= last) return;
    bytes = env.start_bytes[SIDE_A][last] - env.start_bytes[SIDE_A][first];
    span  = env.start_cycle[SIDE_A][last] - env.start_cycle[SIDE_A][first];
  endtask

  function real gbps(longint bytes, longint span);
    return span > 0 ? real'(bytes) * 8.0 / (real'(span) * CLK_NS) : 0.0;
  endfunction

  // One point of the adaptation table: +FEC=0 to 3 fixed, 4 adaptive with the driver's example
  // row, +BER, over +BURSTS of A's bursts after its first burst with fragments
  task t_adapt_goodput();
    int mode;
    int bursts;
    int first;
    int modes[$];
    longint bytes;
    longint span;
    longint seen;
    string list;
    mode = fec_given ? fec : FEC_ADAPTIVE;
    bursts = 20;
    void'($value$plusargs("BURSTS=%d", bursts));
    goodput_setup(mode, mode == FEC_ADAPTIVE);
    wait_data_bursts(SIDE_A, 1, 1000000);
    first = first_data_burst();
    if (first < 0) return;

    // Modes of A's bursts with fragments, from the first one on
    seen = env.bursts_parsed[SIDE_A];
    while (env.start_cycle[SIDE_A].size() <= first + 1 + bursts && !env.stop_requested) begin
      if (env.bursts_parsed[SIDE_A] != seen) begin
        seen = env.bursts_parsed[SIDE_A];
        if (env.last_parsed[SIDE_A].has_frags()) modes.push_back(env.last_parsed[SIDE_A].mode);
      end
      cycles(50);
    end
    burst_window(first + 1, first + 1 + bursts, bytes, span);
    list = "";
    foreach (modes[i]) list = {list, $sformatf(" %0d", modes[i])};
    $display("ADAPT GOODPUT fec %0d ber %0.0e bytes %0d cycles %0d gbps %0.2f bursts %0d to %0d modes%s",
             mode, env.ch.ber, bytes, span, gbps(bytes, span), 2, 1 + bursts, list);
    expect_true(span > 0, "adaptation goodput", $sformatf("%0d bursts of A measured", bursts), "too few");
    goodput_finish();
  endtask

  // The driver's example configuration: adaptive with the example row, four bursts after the first
  task t_goodput_driver();
    int data_idx[$];
    longint bytes;
    longint span;
    goodput_setup(FEC_ADAPTIVE, 1);
    wait_data_bursts(SIDE_A, 7, 3000000);
    for (int i = 0; i < env.start_data[SIDE_A].size(); i++) if (env.start_data[SIDE_A][i]) data_idx.push_back(i);
    if (data_idx.size() >= 6) begin
      burst_window(data_idx[1], data_idx[5], bytes, span);
      $display("GOODPUT %0.2f Gbps over bursts 2 to 5 (%0d bytes in %0d cycles), target 100 Gbps",
               gbps(bytes, span), bytes, span);
      if (env.buf_bytes >= 2 * 1024 * 1024)
        expect_true(gbps(bytes, span) >= 100.0, "goodput", "at least 100 Gbps",
                    $sformatf("%0.2f Gbps", gbps(bytes, span)));
      else $display("GOODPUT target applies to the default build only");
    end
    goodput_finish();
  endtask

  // DRR AT THE SMALLEST QUANTUM

  localparam int DRR_QUANTUM_MIN = 256;
  localparam int END_BYTES = 32;
  localparam int DRR_SLOT_BYTES = 32 + 256 + 4;  // header, 256 B payload, CRC

  // Shares of the new bytes of classes 1 to 3 since the snapshot, against their quanta
  task check_drr_shares(longint b0[4], int quantum[4], string phase);
    longint b1[4];
    longint total;
    longint quanta;
    b1 = env.arq[SIDE_A].new_bytes;
    total = 0;
    quanta = 0;
    for (int c = 1; c < num_classes; c++) begin
      total += b1[c] - b0[c];
      quanta += quantum[c];
    end
    $display("DRR %s class 0 %0d bytes, classes 1 to 3 %0d bytes", phase, b1[0] - b0[0], total);
    for (int c = 1; c < num_classes; c++) begin
      real share;
      real want;
      share = total > 0 ? real'(b1[c] - b0[c]) / real'(total) : 0.0;
      want = real'(quantum[c]) / real'(quanta);
      $display("DRR %s class %0d quantum %0d share %0.3f, quantum share %0.3f", phase, c, quantum[c], share,
               want);
      expect_true(share > want * 0.9 && share < want * 1.1, $sformatf("DRR %s share class %0d", phase, c),
                  $sformatf("%0.3f within 10%%", want), $sformatf("%0.3f", share));
    end
  endtask

  // A's bursts while the classes are backlogged. Each must be filled to BURST_MAX, and its beats
  // must leave at the baseband's pace from the header beat to the last, so that the picks kept
  // up with the link.
  task watch_drr_bursts(int bursts, ref int checked, ref longint slots, ref longint air);
    longint seen;
    int data_seen;
    seen = env.bursts_parsed[SIDE_A];
    data_seen = 0;
    while (data_seen < bursts && !env.stop_requested) begin
      bnh_parsed p;
      longint burst_air;
      longint paced;
      cycles(20);
      if (env.bursts_parsed[SIDE_A] == seen) continue;
      seen = env.bursts_parsed[SIDE_A];
      p = env.last_parsed[SIDE_A];
      if (!p.has_frags()) continue;
      data_seen++;
      checked++;
      burst_air = p.rec.t_end - env.ch.latency - p.rec.t_start - env.ch.preamble_cycles;
      paced = (longint'(p.rec.beats.size()) * BEAT_RATE_MBPS + raw_mbps - 1) / raw_mbps;
      slots += p.frags.size();
      air += burst_air;
      expect_true(p.used + END_BYTES + DRR_SLOT_BYTES > burst_max, $sformatf("A burst %0d fill", p.rec.index),
                  $sformatf("no room for another %0d-byte slot within %0d", DRR_SLOT_BYTES, burst_max),
                  $sformatf("%0d bytes of slots and ACK, %0d fragments", p.used, p.frags.size()));
      expect_true(burst_air <= paced + 4, $sformatf("A burst %0d pace", p.rec.index),
                  $sformatf("%0d beats in at most %0d cycles", p.rec.beats.size(), paced + 4),
                  $sformatf("%0d cycles", burst_air));
    end
  endtask

  // Classes 1 to 3 backlogged under DRR at the smallest quantum with 256 B fragments, FEC off at
  // 160 Gbps (+RAW_MBPS), beside a class 0 at about a tenth of the link. Equal quanta first, then
  // 1:2:4.
  task t_drr_min_quantum();
    int quantum[4];
    longint b0[4];
    int checked;
    longint slots;
    longint air;
    real slot_cycles;
    burst_max = 256 * 1024;
    frag = 256;
    raw_mbps = 160000;
    void'($value$plusargs("RAW_MBPS=%d", raw_mbps));
    reset_all();
    configure_both(0);
    quantum = '{4096, DRR_QUANTUM_MIN, DRR_QUANTUM_MIN, DRR_QUANTUM_MIN};
    for (int c = 1; c < num_classes; c++)
      env.apb[SIDE_A].write(REG_DRR_QUANTUM + 12'(4 * c), 32'(quantum[c]));
    for (int c = 1; c < num_classes; c++)
      env.apb[SIDE_A].read_expect(REG_DRR_QUANTUM + 12'(4 * c), 32'(quantum[c]));
    link_up_both();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0, 'hE);
    traffic(SIDE_A, 1000000, 64, 1500, 0, 90, 'h1);
    wait_data_bursts(SIDE_A, 2, 2000000);

    // Equal quanta
    checked = 0;
    slots = 0;
    air = 0;
    b0 = env.arq[SIDE_A].new_bytes;
    watch_drr_bursts(8, checked, slots, air);
    check_drr_shares(b0, quantum, "equal");

    // Quanta 1:2:4, written while linked, measured from the second burst after
    for (int c = 1; c < num_classes; c++) begin
      quantum[c] = DRR_QUANTUM_MIN << (c - 1);
      env.apb[SIDE_A].write(REG_DRR_QUANTUM + 12'(4 * c), 32'(quantum[c]));
    end
    watch_drr_bursts(2, checked, slots, air);
    b0 = env.arq[SIDE_A].new_bytes;
    watch_drr_bursts(8, checked, slots, air);
    check_drr_shares(b0, quantum, "weighted");
    stop_traffic();

    // Fragment rate on air against the time a 256 B slot takes on the link
    slot_cycles = real'(DRR_SLOT_BYTES) / 64.0 * real'(BEAT_RATE_MBPS) / real'(raw_mbps);
    $write("DRR %0d bursts filled, %0d fragments in %0d cycles on air, %0.3f fragments per cycle ", checked,
           slots, air, air > 0 ? real'(slots) / real'(air) : 0.0);
    $display("(%0.2f cycles each), slot time %0.2f cycles, pick bound 4 cycles",
             slots > 0 ? real'(air) / real'(slots) : 0.0, slot_cycles);
    expect_true(checked == 18, "DRR bursts", "18 bursts with fragments checked", $sformatf("%0d", checked));
    expect_true(env.ch.underflow_side[SIDE_A] == 0, "DRR underflow", "no beat missing on air",
                $sformatf("%0d", env.ch.underflow_side[SIDE_A]));
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_perf(output bit found);
    found = 1;
    case (name)
      "adapt_goodput": t_adapt_goodput();
      "goodput_driver": t_goodput_driver();
      "drr_min_quantum": t_drr_min_quantum();
      default: found = 0;
    endcase
  endtask
