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
  // Every frame may be lost here, so the wait ends once deliveries stop for a few exchanges.
  task goodput_finish();
    longint t0;
    stop_traffic();
    env.ch.set_ber(0.0);
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < 3000000 && !env.stop_requested) begin
      if (!sources_busy() && env.sb.pending(SIDE_A) == 0) break;
      if (!sources_busy() && bnh_log::cycle - env.sb.last_delivery_cycle > 200000) break;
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

  // Tests of this group, dispatched by name
  task run_perf(output bit found);
    found = 1;
    case (name)
      "adapt_goodput": t_adapt_goodput();
      "goodput_driver": t_goodput_driver();
      default: found = 0;
    endcase
  endtask
