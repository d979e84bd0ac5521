  // BURST WITH NO REGION

  // A DATA burst of A whose header beat carries bb_rx_last reaches B. B counts it as heard and cut
  // off, adds no codeword, ACK section or fragment figures, and adaptation takes no step for it.
  task t_header_alone_burst();
    int ids[9] = '{RXQ_CNT_CW_CORRECTED, RXQ_CNT_CW_FAILED, RXQ_CNT_SYM_CORRECTED, RXQ_CNT_ACK_FAIL,
                   RXQ_CNT_BURST_RX, RXQ_CNT_TRUNC, 7, 8, 9};
    string names[9] = '{"codewords corrected", "codewords failed", "symbols corrected", "ACK sections failed",
                        "bursts heard", "bursts cut off", "burst headers failed", "fragment headers failed",
                        "fragments failed"};
    longint expect_delta[9] = '{0, 0, 0, 0, 1, 1, 0, 0, 0};
    int cases;
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    env.ackp = new(env.buf_bytes / 256, env.irs_depth, env.ch);
    reset_all();
    configure_both(FEC_ADAPTIVE);
    // Adaptive from RS(255,249), which clean bursts never leave within the test
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h19);
      rxq_la_rows(s, 5.0, 255);
    end
    link_up_both();
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);

    for (int attempt = 0; cases < 3 && attempt < 8 && !env.stop_requested; attempt++) begin
      bnh_burst_rec rec;
      bnh_parsed pb;
      bnh_parsed pn;
      longint c0[9];
      longint c1[9];
      bit [31:0] status0;
      bit [31:0] status1;
      longint parsed_b;
      string tag;

      // B's counters are read during its answer, before A's next burst, which is the one armed here
      wait_burst_start(SIDE_B);
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = 1;
      env.ch.trunc_with_last[SIDE_A] = 1;
      for (int i = 0; i < 9; i++) rxq_counter(SIDE_B, ids[i], c0[i]);
      env.apb[SIDE_B].read(REG_STATUS, status0);
      if (env.ch.trunc_beats[SIDE_A] == 0) begin
        bnh_log::info("counters read too late, tried again");
        continue;
      end
      wait_burst_start(SIDE_A);
      rec = env.ch.cur[SIDE_A];
      while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
      env.ch.trunc_beats[SIDE_A] = 0;
      env.ch.target_btype[SIDE_A] = -1;
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      for (int i = 0; i < 9; i++) rxq_counter(SIDE_B, ids[i], c1[i]);
      env.apb[SIDE_B].read(REG_STATUS, status1);
      tag = $sformatf("no region %0d", cases);
      if (rec.rx_beats != 1 || rec.beats.size() < 2 || rec.hdr_corrupted || pb == null) begin
        bnh_log::info($sformatf("%s: burst %0d of %0d beats not cut to its header, tried again", tag, rec.index,
                                rec.beats.size()));
        continue;
      end
      cases++;
      bnh_log::info($sformatf("%s: burst %0d (mode %0d) of %0d beats heard as its header alone; B asks for %0d, STATUS %08h",
                              tag, rec.index, rec.mode, rec.beats.size(), pb.hdr.req_mode, status1));
      for (int i = 0; i < 9; i++) audit_eq({tag, " B ", names[i]}, expect_delta[i], c1[i] - c0[i]);
      audit_eq({tag, " header mode"}, 1, rec.mode);
      audit_eq({tag, " B's answer requests"}, 1, int'(pb.hdr.req_mode));
      audit_eq({tag, " B STATUS mode requested before"}, 1, int'(status0[21:20]));
      audit_eq({tag, " B STATUS mode requested"}, 1, int'(status1[21:20]));
      audit_eq({tag, " B STATUS last header mode"}, 1, int'(status1[19:18]));

      // The next answer of B still asks for RS(255,249)
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pn);
      audit_eq({tag, " B's next answer requests"}, 1, pn == null ? -1 : int'(pn.hdr.req_mode));
    end
    audit_eq("bursts with no region heard", 3, cases);
    stop_traffic();
    drain();
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_rxend(output bit found);
    found = 1;
    case (name)
      "header_alone_burst": t_header_alone_burst();
      default: found = 0;
    endcase
  endtask
