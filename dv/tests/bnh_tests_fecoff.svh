  // FEC OFF UNDER EXPIRY
  // FEC off at BER 1e-3 with 256-byte fragments lets about one fragment in eight through, and a
  // lifetime of about five exchanges (seven at the minimum build) makes A skip expired fragments in
  // burst after burst while some frames of every class still arrive whole. Frames of A are
  // allowed to be lost in that phase, but every frame delivered is matched byte for byte and in
  // class order against what A took. A clean phase follows, whose frames must all arrive.
  // fecoff_flood offers class 0 at the full ingress rate as well, so that its unsent fragments
  // expire at the head of its queue back to back and the other classes get little of the link.

  localparam int FECOFF_LIFETIME_US = 50;
  localparam int FECOFF_NOISY_BURSTS = 30;  // A's bursts with fragments after its first SKIP

  // Frames still held at A once the channel is clean are delivered or expire within a few
  // lifetimes. The wait ends when the scoreboard holds nothing, or when deliveries stopped for
  // three lifetimes counted from the clean channel at the earliest.
  task fecoff_settle(longint limit);
    longint t0;
    longint quiet_from;
    t0 = bnh_log::cycle;
    while (bnh_log::cycle - t0 < limit && !env.stop_requested) begin
      quiet_from = (env.sb.last_delivery_cycle > t0) ? env.sb.last_delivery_cycle : t0;
      if (env.sb.pending(SIDE_A) == 0) break;
      if (bnh_log::cycle - quiet_from > 3 * FECOFF_LIFETIME_US * cycles_per_us()) break;
      cycles(500);
    end
  endtask

  task t_fecoff_expiry(bit flood);
    longint seen;
    int data_bursts;
    int skip_bursts;
    int run;
    int longest_run;
    longint noisy_whole[4];
    longint noisy_partial[4];
    longint n;
    longint t0;
    exp_timeouts = '{-1, -1};
    frag = 256;
    burst_max = (env.buf_bytes >= 2 * 1024 * 1024) ? 64 * 1024 : env.buf_bytes / 4;
    lifetime_us = FECOFF_LIFETIME_US;
    bring_up(0);
    egress_ready(100);
    // Class 0 has strict priority, so it offers less than the link carries and leaves the other
    // classes their share
    traffic(SIDE_A, 1000000, 64, 600, 0, flood ? 0 : 90, 'h1);
    traffic(SIDE_A, 1000000, 64, 600, 0, 0, 'hE);
    // Unsent fragments expire too, which the model's stream check cannot follow
    env.arq[SIDE_A].stream_check = 0;
    env.ch.set_ber(ber_given ? ber : 1e-3);
    fork
      mark_lossy();
    join_none

    // Noisy phase: A's bursts with fragments, counted from its first SKIP
    seen = env.bursts_parsed[SIDE_A];
    data_bursts = 0;
    skip_bursts = 0;
    run = 0;
    longest_run = 0;
    t0 = bnh_log::cycle;
    while (data_bursts < FECOFF_NOISY_BURSTS && !env.stop_requested && bnh_log::cycle - t0 < 3000000) begin
      bnh_parsed p;
      bit has_skip;
      cycles(50);
      if (env.bursts_parsed[SIDE_A] == seen) continue;
      seen = env.bursts_parsed[SIDE_A];
      p = env.last_parsed[SIDE_A];
      if (!p.has_frags()) continue;
      has_skip = 0;
      foreach (p.frags[i]) if (p.frags[i].h.ftype == FRAG_SKIP) has_skip = 1;
      if (skip_bursts == 0 && !has_skip) continue;
      data_bursts++;
      if (has_skip) begin
        skip_bursts++;
        run++;
        if (run > longest_run) longest_run = run;
      end else run = 0;
    end
    for (int c = 0; c < num_classes; c++) begin
      noisy_whole[c] = env.sb.delivered[SIDE_A][c];
      noisy_partial[c] = env.sb.partial[SIDE_A][c];
    end
    bnh_log::info($sformatf("%0d of A's %0d bursts with fragments since its first SKIP carried SKIPs, %0d in a row",
                            skip_bursts, data_bursts, longest_run));

    // Clean phase: what A still holds is delivered or expires, then new frames must all arrive
    // Frames taken since the last pass of the marking loop may be lost too
    stop_traffic();
    barrier(SIDE_A);
    marking_lossy = 0;
    env.ch.set_ber(0.0);
    cycles(2000);
    fecoff_settle(2000000);
    barrier(SIDE_A);
    traffic(SIDE_A, 4, 64, 1000, 0, 0);
    drain();
    check_counters();
    check_loss_expiry();

    // The case itself: SKIPs in burst after burst, and whole frames of every class among them
    expect_true(data_bursts == FECOFF_NOISY_BURSTS, "noisy phase", $sformatf("%0d bursts of A", FECOFF_NOISY_BURSTS),
                $sformatf("%0d", data_bursts));
    expect_true(skip_bursts * 4 >= data_bursts * 3 && longest_run >= 8, "SKIPs back to back",
                "at least three bursts in four with SKIPs, eight of them in a row",
                $sformatf("%0d of %0d, %0d in a row", skip_bursts, data_bursts, longest_run));
    for (int c = 0; c < num_classes; c++) begin
      bnh_log::info($sformatf("class %0d in the noisy phase: %0d frames whole, %0d cut short", c, noisy_whole[c],
                              noisy_partial[c]));
      if (c == 0 || !flood)
        expect_true(noisy_whole[c] > 0, $sformatf("class %0d noisy deliveries", c),
                    "whole frames delivered between the SKIPs", "none");
    end

    // Every frame at B's ports went through the scoreboard's byte comparison
    for (int c = 0; c < num_classes; c++)
      expect_true(env.snk[SIDE_B][c].frames == env.sb.delivered[SIDE_A][c] + env.sb.partial[SIDE_A][c],
                  $sformatf("class %0d frames compared", c),
                  $sformatf("%0d frames at B's port", env.snk[SIDE_B][c].frames),
                  $sformatf("%0d matched", env.sb.delivered[SIDE_A][c] + env.sb.partial[SIDE_A][c]));

    env.apb[SIDE_A].read_counter(CNT_FRAG_EXPIRED, n);
    expect_true(n > 0, "A sent fragments expired", "some", "0");
    env.apb[SIDE_A].read_counter(CNT_SKIP_SENT, n);
    expect_true(n == env.arq[SIDE_A].skips, "A SKIPs sent", $sformatf("%0d seen on air", env.arq[SIDE_A].skips),
                $sformatf("%0d", n));
    env.apb[SIDE_B].read_counter(CNT_SKIP_RCVD, n);
    expect_true(n > 0, "B SKIPs received", "some", "0");
  endtask

  task run_fecoff(output bit found);
    found = 1;
    case (name)
      "fecoff_expiry": t_fecoff_expiry(0);
      "fecoff_flood": t_fecoff_expiry(1);
      default: found = 0;
    endcase
  endtask
