  // SHORT CHECKS FOR PLANTED FAULTS
  // Each reaches one behaviour that the longer tests leave unchecked, in as few cycles as it can.

  // Every receive counter of the decoder and the receive check against the bursts heard. B's
  // fragments received match A's DATA slots on air exactly once traffic has stopped; the codeword
  // counters only grow, so they are held to what had been heard before they were read.
  task t_mut_counters();
    longint slots;
    longint codewords;
    longint seen;
    env.keep_parsed = 1;
    reset_all();
    env.ch.cw_errors = 2;
    configure_both(2);
    link_up_both();
    egress_ready(100);
    traffic(SIDE_A, frames_given ? frames : 12);
    drain();
    check_counters();

    slots = 0;
    codewords = 0;
    foreach (env.parsed_q[SIDE_A][i]) begin
      bnh_parsed p;
      p = env.parsed_q[SIDE_A][i];
      if (!p.ok || p.rec.dropped) continue;
      if (p.mode != 0) codewords += longint'((p.rec.beats.size() - 1) / (4 * env.irs_depth)) * env.irs_depth;
      foreach (p.frags[j]) if (p.frags[j].h.ftype == FRAG_DATA) slots++;
    end
    expect_true(slots > 0 && codewords > 0, "A bursts heard", "DATA slots and coded blocks",
                $sformatf("%0d slots, %0d codewords", slots, codewords));
    env.apb[SIDE_B].read_counter(CNT_FRAG_RCVD, seen);
    expect_true(seen == slots, "B fragments received", $sformatf("%0d", slots), $sformatf("%0d", seen));
    env.apb[SIDE_B].read_counter(CNT_CW_CORRECTED, seen);
    expect_true(seen >= codewords, "B codewords corrected", $sformatf("at least %0d", codewords),
                $sformatf("%0d", seen));
    env.apb[SIDE_B].read_counter(CNT_SYM_CORRECTED, seen);
    expect_true(seen >= 2 * codewords, "B symbols corrected", $sformatf("at least %0d", 2 * codewords),
                $sformatf("%0d", seen));
    env.apb[SIDE_B].read_counter(CNT_CW_FAILED, seen);
    expect_true(seen == 0, "B codewords failed", "0", $sformatf("%0d", seen));
    env.apb[SIDE_B].read_counter(CNT_DUP_DROP, seen);
    expect_true(seen == 0, "B duplicates dropped", "0", $sformatf("%0d", seen));
  endtask

  // One fragment lost with FEC off, far enough behind the newest seq that B's next section is
  // RANGES. The model checks the section's runs against the fragments B holds.
  task t_mut_ranges();
    int next;
    int spoils;
    exp_timeouts = '{0, 0};
    burst_max = 64 * 1024;
    frag = 1024;
    bring_up(0);
    corner_checks();
    egress_ready(100);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 2, 2000000);
    next = env.arq[SIDE_A].next_seq;
    spoils = hooks[SIDE_A].payload_spoils;
    hooks[SIDE_A].spoil_once[(next+5)&'hFFFF] = 1;
    while (hooks[SIDE_A].payload_spoils == spoils && !env.stop_requested) cycles(10);
    wait_burst_end(SIDE_A);
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 2, 2000000);
    stop_traffic();
    drain();
    check_counters();
    require_cover(env.arq[SIDE_A].cov_form[2], "RANGES sections");
  endtask

  // Class 0 sends short flushed fragments, classes 2 and 3 long ones, and class 1 stays idle. With
  // FEC off one fragment is lost, so B holds the class's later fragments behind the hole. When the
  // resend fills it, the held fragments leave back to back while the long fragments of the same
  // burst take the allocator, so frees wait and the class's completion queue fills.
  task t_mut_cq_full();
    int next;
    int spoils;
    exp_timeouts = '{0, 0};
    raw_mbps = 160000;
    burst_max = (env.buf_bytes >= 1024 * 1024) ? 256 * 1024 : 32 * 1024;
    frag = 4096;
    lifetime_us = 60000;
    bring_up(0);
    corner_checks();
    flush_idle_both(8);
    egress_ready(100);
    set_gaps(SIDE_A, 12, 16);
    for (int i = 0; i < 600; i++) begin
      env.src[SIDE_A][0].directed.push_back(frame_for_payload((i % 8 == 7) ? 8000 : 60));
      if (i < 200)
        for (int c = 2; c < num_classes; c++) env.src[SIDE_A][c].directed.push_back(frame_for_payload(8000));
    end
    wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 2, 2000000);
    for (int round = 0; round < 3 && !env.stop_requested; round++) begin
      next = env.arq[SIDE_A].next_seq;
      spoils = hooks[SIDE_A].payload_spoils;
      hooks[SIDE_A].spoil_once[(next+2)&'hFFFF] = 1;
      while (hooks[SIDE_A].payload_spoils == spoils && !env.stop_requested) cycles(10);
      wait_burst_end(SIDE_A);
      wait_data_bursts(SIDE_A, int'(env.bursts_with_frags[SIDE_A]) + 2, 2000000);
    end
    drain();
    check_counters();
  endtask

  // ACK_LAT_LAST and ACK_LAT_WORST stay 0 until a burst has been heard, though A builds the ACK
  // section of its SETUP before that. B is enabled only after A's first SETUP has gone out.
  task t_mut_ack_lat();
    bit ok_a;
    bit ok_b;
    link_stable = 0;
    exp_timeouts = '{-1, -1};
    reset_all();
    configure_both(2);
    start_link(SIDE_A);
    wait_burst_start(SIDE_A);
    while (env.ch.state[SIDE_A] != 0 && !env.stop_requested) cycles(1);
    cycles(200);
    env.apb[SIDE_A].read_expect(REG_ACK_LAT_LAST, 0);
    env.apb[SIDE_A].read_expect(REG_ACK_LAT_WORST, 0);
    start_link(SIDE_B);
    wait_link(2, SIDE_A, 400000, ok_a);
    wait_link(2, SIDE_B, 400000, ok_b);
    expect_true(ok_a && ok_b, "link-up", "both ends up", $sformatf("A up %0d, B up %0d", ok_a, ok_b));
    egress_ready(100);
    traffic(SIDE_A, frames_given ? frames : 5);
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_mutants(output bit found);
    found = 1;
    case (name)
      "mut_counters": t_mut_counters();
      "mut_ranges": t_mut_ranges();
      "mut_cq_full": t_mut_cq_full();
      "mut_ack_lat": t_mut_ack_lat();
      default: found = 0;
    endcase
  endtask
