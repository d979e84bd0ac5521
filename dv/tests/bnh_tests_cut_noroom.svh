  // FEC-OFF CUT INSIDE A FRAGMENT WITHOUT ROOM

  localparam int CNR_CAP = 32;  // B's capacity for the stalled class, blocks
  localparam int CNR_CAP_HEARD = 96;  // the capacity A hears in B's SETUP_ACK
  localparam int CNR_SECTION = 44;  // ACK section of form ALL
  localparam int CNR_ROUNDS = 4;
  // A 1 KiB fragment right after a 44-byte section is cut after 500 of its payload bytes
  localparam int CNR_CUT_BEATS = (CNR_SECTION + 32 + 512) / 64;

  bit cnr_exempt_on;

  // B's SETUP_ACK reaches A naming cap_heard blocks for class c instead of cap, with the section's
  // CRC-32 brought up to date by linearity. The section of a SETUP_ACK has form ALL.
  function bnh_burst_act cnr_cap_act(int c, int cap, int cap_heard);
    bnh_burst_act a;
    byte unsigned delta[$];
    byte unsigned zero[$];
    bit [31:0] change;
    bit [31:0] crc_change;
    a = new();
    a.quiet = 1;
    change = 32'(cap) ^ 32'(cap_heard);
    for (int i = 0; i < CNR_SECTION - 4; i++) begin
      delta.push_back(0);
      zero.push_back(0);
    end
    for (int i = 0; i < 4; i++) delta[24+4*c+i] = change[8*i+:8];
    crc_change = bnh_codec::crc32_bytes(delta) ^ bnh_codec::crc32_bytes(zero);
    foreach (delta[i])
      if (delta[i] != 0) begin
        a.xor_offsets.push_back(i);
        a.xor_values.push_back(delta[i]);
      end
    for (int i = 0; i < 4; i++)
      if (crc_change[8*i+:8] != 0) begin
        a.xor_offsets.push_back(CNR_SECTION - 4 + i);
        a.xor_values.push_back(crc_change[8*i+:8]);
      end
    return a;
  endfunction

  // Blocks of class c that B holds by its last ACK section: the new fragments A sent, less the
  // blocks B freed and the fragments B has not resolved
  function longint cnr_held_blocks(int c);
    bnh_arq_dir d;
    longint n;
    d = env.arq[SIDE_A];
    n = d.reserved[c] - d.freed_abs[c];
    for (int x = d.base; seq_before(x & 'hFFFF, d.next_seq); x++)
      if (d.sent.exists(x & 'hFFFF) && int'(d.sent[x&'hFFFF].h.cls) == c && !d.sent[x&'hFFFF].skipped &&
          !d.is_resolved(x & 'hFFFF))
        n -= (longint'(d.sent[x&'hFFFF].h.len_m1) + 256) / 256;
    return n;
  endfunction

  // Fragments B has no room for are not acknowledged, so every seq A may send in a burst is left
  // out of the model's completeness check while the class is stalled
  task cnr_exempt();
    bnh_burst_rec seen;
    while (cnr_exempt_on) begin
      if (env.ch.cur[SIDE_A] != null && env.ch.cur[SIDE_A] != seen) begin
        int span;
        seen = env.ch.cur[SIDE_A];
        span = seq_diff(env.arq[SIDE_A].next_seq, env.arq[SIDE_A].base) + burst_max / 288 + 1;
        for (int i = 0; i < span; i++) seen.spoiled_seqs.push_back((env.arq[SIDE_A].base + i) & 'hFFFF);
      end
      cycles(1);
    end
  endtask

  // A's class c fills B's store past its capacity while B's egress port is stalled. B's counters
  // and IRQ bits of the refused fragments are read during B's answers, before the next burst of A.
  task cnr_fill(int c, output bit full);
    longint freed_prev;
    longint outstanding;
    longint nospace;
    int stable;
    full = 0;
    stable = 0;
    freed_prev = -1;
    outstanding = 0;
    for (int i = 0; i < 80 && !full && !env.stop_requested; i++) begin
      longint parsed_b;
      bnh_parsed pb;
      parsed_b = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, parsed_b, 400000, pb);
      if (env.arq[SIDE_A].reserved[c] - env.arq[SIDE_A].freed_abs[c] > outstanding)
        outstanding = env.arq[SIDE_A].reserved[c] - env.arq[SIDE_A].freed_abs[c];
      stable = (env.arq[SIDE_A].freed_abs[c] == freed_prev) ? stable + 1 : 0;
      freed_prev = env.arq[SIDE_A].freed_abs[c];
      rxq_counter(SIDE_B, CNT_RX_NOSPACE, nospace);
      full = stable >= 2 && nospace > 0 && cnr_held_blocks(c) > CNR_CAP - 4;
    end
    bnh_log::info($sformatf("fill: B holds %0d of %0d blocks of class %0d, %0d freed, A at most %0d outstanding, %0d fragments dropped without room",
                            cnr_held_blocks(c), CNR_CAP, c, env.arq[SIDE_A].freed_abs[c], outstanding, nospace));
    expect_true(outstanding > CNR_CAP, "fill", $sformatf("A's credit used past B's %0d blocks", CNR_CAP),
                $sformatf("%0d blocks outstanding", outstanding));
    expect_true(full, "fill", "B's store full with its egress stalled and fragments dropped without room",
                $sformatf("%0d blocks held, %0d dropped", cnr_held_blocks(c), nospace));
  endtask

  // One cut: A's next DATA burst reaches B cut after CNR_CUT_BEATS region beats, inside the first
  // fragment's payload. reached is 0 when the burst was not as planned.
  task cnr_case(int c, int round, int limit, output bit reached);
    int ids[7] = '{CNT_FHDR_FAIL, CNT_CRC_FAIL, CNT_RX_NOSPACE, CNT_TRUNC_RX, CNT_BURST_RX, CNT_ACK_FAIL,
                   CNT_DUP_DROP};
    string names[7] = '{"fragment headers failed (counter 8)", "fragments failed (counter 9)",
                        "fragments dropped without room (counter 21)", "bursts cut off (counter 29)",
                        "bursts heard (counter 16)", "ACK sections failed (counter 13)",
                        "duplicates dropped (counter 10)"};
    longint exp_delta[7] = '{0, 1, 1, 1, 1, 0, 0};
    longint c0[7];
    longint c1[7];
    bnh_burst_rec rec;
    bnh_parsed pp;
    bnh_parsed pb;
    bnh_frag first;
    bnh_la_figures fig;
    string fraction;
    bit [31:0] irq;
    bit [31:0] status;
    longint parsed_b;
    longint held;
    longint freed0;
    int len;
    int blocks;
    int heard;
    int exp_row;
    string tag;
    reached = 0;
    tag = $sformatf("round %0d", round);
    cct_back_to_off(tag);

    // Armed during B's answer, with B's counters read before A's next burst starts
    wait_burst_start(SIDE_B);
    parsed_b = env.bursts_parsed[SIDE_B];
    env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
    env.ch.trunc_beats[SIDE_A] = 1 + CNR_CUT_BEATS;
    env.ch.trunc_with_last[SIDE_A] = 0;
    env.apb[SIDE_B].write(REG_LA_FAIL_LIMIT, 32'(limit));
    env.apb[SIDE_B].write(REG_IRQ_STATUS, 32'((1 << IRQ_CRC_FAIL) | (1 << IRQ_RX_DROP)));
    foreach (ids[i]) rxq_counter(SIDE_B, ids[i], c0[i]);
    if (env.ch.trunc_beats[SIDE_A] == 0) begin
      bnh_log::info({tag, ": B's counters read after A's burst started, tried again"});
      env.ch.target_btype[SIDE_A] = -1;
      wait_burst_start(SIDE_A);
      return;
    end

    // B's store as its answer shows it, before the cut fragment arrives
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    held = cnr_held_blocks(c);
    freed0 = env.arq[SIDE_A].freed_abs[c];

    wait_burst_start(SIDE_A);
    rec = env.ch.cur[SIDE_A];
    while (env.ch.last_done[SIDE_A] != rec && !env.stop_requested) cycles(1);
    env.ch.trunc_beats[SIDE_A] = 0;
    env.ch.target_btype[SIDE_A] = -1;
    pp = cas_whole(rec);
    parsed_b = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_B, parsed_b, 400000, pb);
    foreach (ids[i]) rxq_counter(SIDE_B, ids[i], c1[i]);
    env.apb[SIDE_B].read(REG_IRQ_STATUS, irq);
    env.apb[SIDE_B].read(REG_STATUS, status);

    // The first slot a DATA fragment of class c, its header whole and its payload cut
    heard = 64 * CNR_CUT_BEATS;
    first = (pp.ok && pp.frags.size() != 0) ? pp.frags[0] : null;
    len = (first != null) ? int'(first.h.len_m1) + 1 : 0;
    blocks = (len + 255) / 256;
    if (rec.rx_beats != 1 + CNR_CUT_BEATS || rec.rx_last_early || rec.cut_by_hdr || rec.hdr_corrupted ||
        rec.beats.size() <= 1 + CNR_CUT_BEATS || !pp.ok || pp.mode != 0 || pp.hdr.btype != BURST_DATA ||
        first == null || first.h.ftype != FRAG_DATA || int'(first.h.cls) != c ||
        first.off != int'(pp.hdr.ack_len) || first.off + 32 >= heard || heard >= first.off + 32 + len ||
        pb == null || pb.rec.t_start < rec.t_start || !pb.ack_ok) begin
      bnh_log::info($sformatf("%s: A's burst %0d (mode %0d, %0d of %0d beats heard, parsed %0d, first slot %0s) not a FEC-off DATA burst cut inside its first payload, tried again",
                              tag, rec.index, pp.mode, rec.rx_beats, rec.beats.size(), pp.ok,
                              first == null ? "none" : $sformatf("at %0d, type %0d, class %0d, %0d bytes",
                                                                 first.off, first.h.ftype, first.h.cls, len)));
      return;
    end
    if (held + blocks <= CNR_CAP || env.arq[SIDE_A].freed_abs[c] != freed0) begin
      bnh_log::info($sformatf("%s: B held %0d blocks, freed %0d then %0d: room for the %0d-block fragment, tried again",
                              tag, held, freed0, env.arq[SIDE_A].freed_abs[c], blocks));
      return;
    end
    reached = 1;

    // Counters: the refused fragment, and the cut inside it as one failed fragment
    bnh_log::info($sformatf("%s: A's burst %0d, seq %0d (%0d bytes) first, %0d payload bytes heard, B held %0d of %0d blocks; B counters 8 +%0d, 9 +%0d, 21 +%0d, 29 +%0d, 16 +%0d, 13 +%0d, 10 +%0d; IRQ %03h",
                            tag, rec.index, first.h.seq, len, heard - first.off - 32, held, CNR_CAP, c1[0] - c0[0],
                            c1[1] - c0[1], c1[2] - c0[2], c1[3] - c0[3], c1[4] - c0[4], c1[5] - c0[5],
                            c1[6] - c0[6], irq[8:0]));
    foreach (ids[i]) audit_eq({tag, " B ", names[i]}, exp_delta[i], c1[i] - c0[i]);
    expect_true(irq[IRQ_CRC_FAIL], {tag, " B IRQ fragment failed"}, "bit 4 set", $sformatf("%03h", irq[8:0]));
    expect_true(irq[IRQ_RX_DROP], {tag, " B IRQ receive drop"}, "bit 8 set", $sformatf("%03h", irq[8:0]));
    expect_true(!pb.is_resolved(int'(first.h.seq)), {tag, " B's answer"}, $sformatf("seq %0d missing", first.h.seq),
                "resolved");

    // Adaptation: one failed fragment of one checked
    fig = new();
    fig.mode = 0;
    fig.cut = 1;
    fig.cut_in_fragment = 1;
    exp_row = cct_row(tag, fig, limit, int'(pb.hdr.req_mode), status[21:20], fraction);
    bnh_log::info($sformatf("%s: limit %0d/65536, fraction %s, B asks for %0d, model row %0d", tag, limit,
                            fraction, pb.hdr.req_mode, exp_row));
  endtask

  // FEC off, HARQ inactive, 1 KiB fragments. B's class c has 32 blocks of receive capacity, but
  // the channel changes B's SETUP_ACK so that A hears 96. With B's egress port of that class
  // stalled, A fills B's store and its further fragments find no room. Each round cuts A's next
  // DATA burst inside the payload of its first fragment, one B has no room for, and RX_HOLD_MAX
  // ends the burst. B's LA_FAIL_LIMIT is set exactly at and one step below one half, the fraction
  // of one failed fragment of one checked.
  task t_fecoff_cut_noroom();
    string round_names[2] = '{"at", "below"};
    int c;
    int done;
    bit full;
    bit [31:0] hold;
    string rand_state;
    burst_max = 16 * 1024;
    frag = 1024;
    lifetime_us = 60000;
    c = num_classes - 1;
    reset_all();
    configure_both(FEC_ADAPTIVE);
    for (int s = 0; s < 2; s++) begin
      env.apb[s].write(REG_FEC, 32'h09);
      env.apb[s].write(REG_LA_FAIL_LIMIT, 32'hFFFF);
      for (int m = 0; m < 4; m++) env.apb[s].write(REG_LA_ROW_B + 12'(8 * m), 32'h03FF);
    end
    env.apb[SIDE_B].write(REG_RX_CAP + 12'(4 * c), CNR_CAP);

    // B's first burst is its SETUP_ACK
    env.ch.act_at[SIDE_B][env.ch.bursts[SIDE_B]] = cnr_cap_act(c, CNR_CAP, CNR_CAP_HEARD);
    env.keep_parsed = 1;
    link_up_both();
    env.keep_parsed = 0;
    begin
      bnh_parsed p;
      p = env.parsed_q[SIDE_B].size() != 0 ? env.parsed_q[SIDE_B][0] : null;
      expect_true(p != null && p.hdr.btype == BURST_SETUP_ACK && p.ack_ok && int'(p.hdr.ack_len) == CNR_SECTION &&
                  p.cap[c] == CNR_CAP && p.rec.as_sent.size() != 0, "SETUP_ACK",
                  $sformatf("B's SETUP_ACK with a %0d-byte section naming %0d blocks, changed on air", CNR_SECTION,
                            CNR_CAP), p == null ? "none" : $sformatf("type %0d, %0d bytes, %0d blocks, %0d beats changed",
                                                                     p.hdr.btype, p.hdr.ack_len, p.cap[c],
                                                                     p.rec.as_sent.size()));
    end
    for (int s = 0; s < 2; s++) env.parsed_q[s].delete();
    env.arq[SIDE_A].cap[c] = CNR_CAP_HEARD;
    env.apb[SIDE_B].read(REG_RX_HOLD_MAX, hold);
    bnh_log::info($sformatf("class %0d, B's capacity %0d blocks, %0d heard by A, RX_HOLD_MAX %0d, cut after %0d region beats",
                            c, CNR_CAP, CNR_CAP_HEARD, hold, CNR_CUT_BEATS));

    // The watcher's fork must leave this process's random sequence as it was
    cnr_exempt_on = 1;
    rand_state = process::self().get_randstate();
    fork
      cnr_exempt();
    join_none
    process::self().set_randstate(rand_state);

    egress_ready(100);
    env.snk[SIDE_B][c].stalled = 1;
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0, 1 << c);
    cnr_fill(c, full);

    done = 0;
    for (int r = 0; r < CNR_ROUNDS && full && !env.stop_requested; r++) begin
      bit reached;
      int limit;
      limit = 'h8000 - (r % 2);
      for (int attempt = 0; attempt < 4 && !env.stop_requested; attempt++) begin
        cnr_case(c, r, limit, reached);
        if (reached) break;
      end
      expect_true(reached, $sformatf("round %0d, limit %s the fraction", r, round_names[r%2]), "reached",
                  "not in 4 tries");
      if (reached) done++;
    end
    bnh_log::info($sformatf("%0d of %0d rounds run", done, CNR_ROUNDS));

    // Released while B answers, so that B's store has drained before A's next burst
    stop_traffic();
    wait_burst_start(SIDE_B);
    env.snk[SIDE_B][c].stalled = 0;
    drain();
    cnr_exempt_on = 0;
    check_counters();
  endtask

  // Tests of this group, dispatched by name
  task run_cut_noroom(output bit found);
    found = 1;
    case (name)
      "fecoff_cut_noroom": t_fecoff_cut_noroom();
      default: found = 0;
    endcase
  endtask
