  // HARQ CLOSURE: COVER POINTS, NO-REGION RELEASE AND REQUESTS AT THE SMALLEST BURST_MAX

  // Events per direction (index: the sender), seen by the watcher below. The model's events are
  // read from the bursts as sent and as heard, and each count is capped at the end of the test by
  // the receiver's own counter of the same outcome.
  longint hc_suspect_recovered[2];  // wrongly corrected suspects replayed right under a recovered fragment
  longint hc_released_combined[2];  // released fragments over a codeword that had an accepted entry
  longint hc_held_full[2];  // bursts that held HARQ_KEEP fragments, their half of the held queue
  longint hc_req_failed[2];  // requests of the receiver that the sender had to serve and did not

  // Sender's last DATA or ACK_REQ burst, and a request for it waiting for the sender's next burst
  int hc_num[2] = '{-1, -1};
  int hc_mode[2];
  int hc_blocks[2];
  bnh_parsed hc_req[2];

  // Every burst's sections and END within BURST_MAX (set by the tests of this group)
  int hc_req_max = 4132;  // longest request section, the largest slot
  bit hc_budget;
  longint hc_budget_checked;
  int hc_most_ranges;
  longint hc_requests_seen;
  int hc_drops;  // answers of B lost on purpose, each answered by a timeout of A

  // Runs beside every test, and does nothing until a test creates the HARQ model
  task harq_cover_watch();
    bnh_harq_kept seen_wait[2];
    bnh_harq_kept seen_prev[2];
    bnh_parsed seen_parsed[2];
    forever begin
      @(posedge env.bb[0].clk);
      for (int s = 0; s < 2; s++)
        if (env.last_parsed[s] != null && env.last_parsed[s] != seen_parsed[s]) begin
          seen_parsed[s] = env.last_parsed[s];
          harq_cover_burst(seen_parsed[s]);
        end
      if (env.harq == null) continue;
      for (int d = 0; d < 2; d++) begin
        bnh_harq_dir m;
        m = env.harq.dir[d];
        if (m.wait_for != null && m.wait_for != seen_wait[d]) begin
          seen_wait[d] = m.wait_for;
          if (m.wait_for.held.size() >= m.keep_max) hc_held_full[d]++;
        end
        if (m.prev != null && m.prev != seen_prev[d]) begin
          seen_prev[d] = m.prev;
          harq_cover_verdicts(d, m.prev);
        end
      end
    end
  endtask

  // Verdicts of one ended wait
  function void harq_cover_verdicts(int d, bnh_harq_kept w);
    bit counted[int];
    foreach (w.held[i]) begin
      bnh_harq_held h;
      bit combined;
      h = w.held[i];
      combined = 0;
      foreach (h.keys[j]) if (w.kept.exists(h.keys[j]) && w.entry.exists(h.keys[j])) combined = 1;
      if (h.state == 2 && combined) hc_released_combined[d]++;
      if (h.state == 1)
        foreach (h.keys[j]) begin
          int key;
          key = h.keys[j];
          if (w.kept.exists(key) && w.v.suspect(key) && w.v.cw_state(key) == 1 && !counted.exists(key)) begin
            counted[key] = 1;
            hc_suspect_recovered[d]++;
          end
        end
    end
  endfunction

  // One burst as sent: the budget check, and the requests that the sender left unserved
  function void harq_cover_burst(bnh_parsed p);
    int s;
    s = p.rec.side;
    if (!p.ok) return;

    // Sections and END within BURST_MAX
    if (hc_budget && p.ack_ok && !p.rec.cut) begin
      int sections;
      int used;
      sections = int'(p.hdr.ack_len) + int'(p.hdr.req_len) + 32;
      used = p.used + 32;
      hc_budget_checked++;
      if (sections > burst_max || used > burst_max)
        bnh_log::error($sformatf("burst %0d of side %0d within BURST_MAX", p.rec.index, s),
                       $sformatf("ACK section, request section and END in %0d bytes, region in %0d", burst_max, burst_max),
                       $sformatf("%0d bytes (ACK %0d, request %0d), region %0d", sections, p.hdr.ack_len,
                                 p.hdr.req_len, used));
      if (p.req != null && p.req.ok) begin
        int keep;
        int longest;
        hc_requests_seen++;
        if (p.req.first.size() > hc_most_ranges) hc_most_ranges = p.req.first.size();

        // Length limit of the request section: at most the largest slot, and at most 1,030
        // entries, of which the block entries of one burst's HARQ_KEEP kept codewords
        keep = env.buf_bytes / 4096;
        longest = 12 + 4 * (keep + 2 * keep);
        if (longest > hc_req_max) longest = hc_req_max;
        if (int'(p.hdr.req_len) > longest || p.req.blk.size() + p.req.first.size() > 1030 || p.req.blk.size() > keep)
          bnh_log::error($sformatf("burst %0d of side %0d request section length", p.rec.index, s),
                         $sformatf("at most %0d bytes, 1030 entries and %0d block entries", longest, keep),
                         $sformatf("%0d bytes, %0d block and %0d range entries", p.hdr.req_len, p.req.blk.size(),
                                   p.req.first.size()));
      end
    end

    if (env.harq == null || !env.harq.active) return;
    if (p.hdr.btype != BURST_DATA && p.hdr.btype != BURST_ACK_REQ) begin
      hc_req[0] = null;
      hc_req[1] = null;
      hc_num[s] = -1;
      return;
    end

    // A request of the peer that named our last burst and had a codeword to serve, heard whole
    // with its header, and answered with no entry although one fits: the request failed
    if (hc_req[s] != null) begin
      if (p.hdr.epoch == hc_req[s].hdr.epoch && p.hdr.ir_count == 0 &&
          int'(p.hdr.ack_len) + int'(p.hdr.req_len) + 32 + IR_ENTRY_BYTES <= burst_max)
        hc_req_failed[s]++;
      hc_req[s] = null;
    end

    // This burst's own request, for the peer's last burst
    hc_req[1-s] = null;
    if (p.req != null && p.req.ok && p.req.blk.size() != 0 && p.hdr_sure && !p.rec.dropped && !p.rec.cut &&
        !p.rec.rx_reset && p.rec.rx_beats < 0 && p.rec.prefix == null && !p.rec.cut_by_hdr &&
        hc_num[1-s] == p.req.burst_num && hc_mode[1-s] != 0) begin
      int limit;
      bit servable;
      limit = env.buf_bytes < 1048576 ? env.buf_bytes : 1048576;
      servable = 0;
      foreach (p.req.blk[i])
        if (p.req.blk[i] < hc_blocks[1-s] &&
            (p.req.blk[i] + 1) * env.irs_depth * bnh_codec::mode_k_int(hc_mode[1-s]) <= limit)
          servable = 1;
      if (servable) hc_req[1-s] = p;
    end

    hc_num[s] = int'(p.hdr.burst_num);
    hc_mode[s] = p.mode;
    hc_blocks[s] = (p.rec.beats.size() - 1) / (4 * env.irs_depth);
  endfunction

  // End of every test with the HARQ model: the counts above, each confirmed by the receiver's
  // counter, and the points that the counters give alone
  task harq_cover_close();
    longint c[2][int];
    int ids[6] = '{CNT_CW_NOT_KEPT, CNT_FRAG_HELD, CNT_HELD_RECOVERED, CNT_HELD_RELEASED, CNT_IR_ACCEPTED,
                   CNT_IR_REJECTED};
    if (env.harq == null || env.stop_requested) return;
    for (int s = 0; s < 2; s++)
      foreach (ids[i]) begin
        longint v;
        env.apb[s].read_counter(ids[i], v);
        c[s][ids[i]] = v;
      end
    for (int d = 0; d < 2; d++) begin
      int r;
      longint keep;
      r = 1 - d;
      keep = env.buf_bytes / 4096;
      env.cov_harq_suspect_recovered += harq_cover_min(hc_suspect_recovered[d], c[r][CNT_HELD_RECOVERED]);
      if (c[r][CNT_IR_ACCEPTED] != 0)
        env.cov_harq_released_combined += harq_cover_min(hc_released_combined[d], c[r][CNT_HELD_RELEASED]);
      env.cov_harq_held_full += harq_cover_min(hc_held_full[d], c[r][CNT_FRAG_HELD] / keep);
      env.cov_harq_req_failed += hc_req_failed[d];
      env.cov_harq_not_kept += c[r][CNT_CW_NOT_KEPT];
      env.cov_harq_ir_rejected += c[r][CNT_IR_REJECTED];
      bnh_log::info($sformatf(
                    "HARQ closure %s: suspects recovered %0d, released after a combine %0d, bursts filling the held queue %0d, requests failed %0d; receiver's counters: not kept %0d, held %0d, recovered %0d, released %0d, entries accepted %0d, rejected %0d",
                    env.harq.dir[d].name, hc_suspect_recovered[d], hc_released_combined[d], hc_held_full[d],
                    hc_req_failed[d], c[r][CNT_CW_NOT_KEPT], c[r][CNT_FRAG_HELD], c[r][CNT_HELD_RECOVERED],
                    c[r][CNT_HELD_RELEASED], c[r][CNT_IR_ACCEPTED], c[r][CNT_IR_REJECTED]));
    end
  endtask

  function longint harq_cover_min(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // NO REGION AFTER A HELD BURST

  // Seqs of a burst's DATA fragments
  function void harq_data_seqs(bnh_parsed p, ref bit seqs[int]);
    foreach (p.frags[i]) if (p.frags[i].h.ftype == FRAG_DATA) seqs[int'(p.frags[i].h.seq)] = 1;
  endfunction

  // One round: a DATA burst N of A with held fragments at B, then the first burst that B hears
  // after it carries no region (A's next DATA burst cut after its header beat) or no IR (A's
  // ACK_REQ after B's answer is lost). Returns whether the scenario was reached.
  task harq_no_region_round(bit cut, int round, output bit reached);
    bnh_burst_rec rec;
    bnh_parsed pn;
    bnh_parsed pa;
    bnh_parsed pb;
    longint c_start[int];
    longint c_now[int];
    longint n_parsed;
    int ids[3] = '{CNT_FRAG_HELD, CNT_HELD_RECOVERED, CNT_HELD_RELEASED};
    int held[$];
    bit in_n[int];
    bit pending[int];
    string tag;
    bit late;
    reached = 0;
    tag = $sformatf("no region round %0d (%s)", round, cut ? "header alone" : "ACK_REQ");

    foreach (ids[i]) env.apb[SIDE_B].read_counter(ids[i], c_start[ids[i]]);

    // N, with a codeword under its first slot that fails and is kept
    harq_arm_slots(SIDE_A, t_of(2) + 3, 0, 2);
    harq_hit(SIDE_A, 400000, rec);
    if (rec == null) return;
    pn = env.last_parsed[SIDE_A];
    if (pn == null || pn.rec != rec) begin
      bnh_log::error({tag, " N parsed"}, $sformatf("burst %0d", rec.index), "another burst");
      return;
    end
    if (cut) begin
      env.ch.target_btype[SIDE_A] = int'(BURST_DATA);
      env.ch.trunc_beats[SIDE_A] = 1;
      env.ch.trunc_with_last[SIDE_A] = 1;
    end else begin
      bnh_burst_act act;
      act = env.ch.next_act(SIDE_B);
      act.drop = 1;
      hc_drops++;
    end

    // B's answer to N lists the fragments it holds
    n_parsed = env.bursts_parsed[SIDE_B];
    wait_burst_start(SIDE_B);
    foreach (ids[i]) env.apb[SIDE_B].read_counter(ids[i], c_now[ids[i]]);
    wait_parsed(SIDE_B, n_parsed, 400000, pb);
    harq_data_seqs(pn, in_n);
    if (pb != null && pb.req != null && pb.req.ok)
      foreach (pb.req.first[i])
        for (int j = 0; j < pb.req.count[i]; j++) begin
          int s;
          s = (pb.req.first[i] + j) & 'hFFFF;
          if (in_n.exists(s)) held.push_back(s);
        end
    audit_eq({tag, " B held fragments of N listed in its answer"}, c_now[CNT_FRAG_HELD] - c_start[CNT_FRAG_HELD],
             held.size());
    audit_eq({tag, " B released before the burst without IR"}, 0,
             c_now[CNT_HELD_RELEASED] - c_start[CNT_HELD_RELEASED]);

    // The burst with no region, or with no IR
    n_parsed = env.bursts_parsed[SIDE_A];
    wait_parsed(SIDE_A, n_parsed, 400000, pa);
    env.ch.trunc_beats[SIDE_A] = 0;
    env.ch.target_btype[SIDE_A] = -1;
    if (pa == null) return;
    if (cut && (pa.rec.rx_beats != 1 || !pa.rec.rx_last_early || pa.hdr.btype != BURST_DATA)) begin
      bnh_log::info($sformatf("%s: burst %0d of A not cut to its header, tried again", tag, pa.rec.index));
      return;
    end
    if (!cut && (pa.hdr.btype != BURST_ACK_REQ || pa.hdr.ir_count != 0)) begin
      bnh_log::error({tag, " A's burst after the lost answer"}, "ACK_REQ without IR",
                     $sformatf("type %0d with %0d entries", pa.hdr.btype, pa.hdr.ir_count));
      return;
    end
    if (held.size() == 0) begin
      bnh_log::info($sformatf("%s: nothing held in burst %0d, tried again", tag, rec.index));
      return;
    end
    reached = 1;

    // Released at that burst and none recovered. The release takes effect once B's answer has
    // taken its sections, so the counter is read when that answer has ended.
    n_parsed = env.bursts_parsed[SIDE_B];
    wait_parsed(SIDE_B, n_parsed, 400000, pb);
    c_start = c_now;
    foreach (ids[i]) env.apb[SIDE_B].read_counter(ids[i], c_now[ids[i]]);
    audit_eq({tag, " B held fragments released by the end of its answer"}, held.size(),
             c_now[CNT_HELD_RELEASED] - c_start[CNT_HELD_RELEASED]);
    late = c_now[CNT_HELD_RELEASED] - c_start[CNT_HELD_RELEASED] < held.size();
    audit_eq({tag, " B held fragments recovered by the end of its answer"}, 0,
             c_now[CNT_HELD_RECOVERED] - c_start[CNT_HELD_RECOVERED]);
    bnh_log::info($sformatf("%s: %0d fragments of burst num %0d held, released at burst %0d of A (type %0d, %0d beats heard)",
                            tag, held.size(), pn.hdr.burst_num, pa.rec.index, pa.hdr.btype,
                            pa.rec.rx_beats < 0 ? pa.rec.beats.size() : pa.rec.rx_beats));

    // Each released seq is listed while its verdict waits for our sections, never sent while
    // listed, unresolved until sent, and sent in A's first burst after B's first answer that no
    // longer lists it
    foreach (held[i]) pending[held[i]] = 1;
    for (int x = 0; x < 3 && pending.size() != 0 && pb != null && !env.stop_requested; x++) begin
      bit listed[int];
      bit sent[int];
      foreach (pending[s]) if (pb.req != null && pb.req.ok && pb.req.lists(s)) listed[s] = 1;
      if (x == 0 && cut)
        audit_eq({tag, " seqs still listed in B's answer to the burst without a region"}, pending.size(),
                 listed.size());
      n_parsed = env.bursts_parsed[SIDE_A];
      wait_parsed(SIDE_A, n_parsed, 400000, pa);
      if (pa == null) break;
      harq_data_seqs(pa, sent);
      foreach (pending[s]) begin
        if (pb.ack_ok && pb.is_resolved(s))
          bnh_log::error($sformatf("%s seq %0d", tag, s), "unresolved in B's ACK section until resent",
                         $sformatf("resolved in burst %0d of B", pb.rec.index));
        if (listed.exists(s) && sent.exists(s))
          bnh_log::error($sformatf("%s seq %0d", tag, s), "kept back while B lists it",
                         $sformatf("sent in burst %0d of A", pa.rec.index));
        if (!listed.exists(s) && !sent.exists(s))
          bnh_log::error($sformatf("%s seq %0d", tag, s),
                         $sformatf("sent in burst %0d of A, the first after B stopped listing it", pa.rec.index),
                         "not sent");
      end
      foreach (sent[s])
        if (pending.exists(s)) begin
          bnh_log::info($sformatf("%s: seq %0d sent again in burst %0d of A, %0d exchanges after the release", tag,
                                  s, pa.rec.index, x + 1));
          pending.delete(s);
        end
      n_parsed = env.bursts_parsed[SIDE_B];
      wait_parsed(SIDE_B, n_parsed, 400000, pb);
      // A late release is followed to the answer where the counter shows it
      if (late) begin
        longint released;
        env.apb[SIDE_B].read_counter(CNT_HELD_RELEASED, released);
        bnh_log::info($sformatf("%s: B's held fragments released %0d of %0d by the end of burst %0d of B", tag,
                                released - c_start[CNT_HELD_RELEASED], held.size(), pb == null ? -1 : pb.rec.index));
        late = released - c_start[CNT_HELD_RELEASED] < held.size();
      end
    end
    audit_eq({tag, " released seqs not sent again within three exchanges"}, 0, pending.size());
  endtask

  // Held fragments released by the first burst heard after N when that burst carries no region or
  // no IR, and sent again; ACK_REQ rounds first, while the model follows every burst
  task t_harq_no_region();
    int ackreq_rounds;
    int cut_rounds;
    burst_max = 64 * 1024;
    harq_bring_up(2);
    traffic(SIDE_A, 1000000, 64, 9000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    for (int attempt = 0; attempt < 4 && ackreq_rounds < 2 && !env.stop_requested; attempt++) begin
      bit reached;
      harq_no_region_round(0, attempt, reached);
      if (reached) ackreq_rounds++;
      harq_bursts(SIDE_A, 2);
    end
    if (!env.harq.dir[0].exact)
      bnh_log::error("no region model", "A to B followed exactly through the ACK_REQ rounds",
                     env.harq.dir[0].why_inexact);
    for (int attempt = 0; attempt < 4 && cut_rounds < 2 && !env.stop_requested; attempt++) begin
      bit reached;
      harq_no_region_round(1, attempt, reached);
      if (reached) cut_rounds++;
      harq_bursts(SIDE_A, 2);
    end
    // The model cannot follow a burst heard as its header alone, and keeps bounds from there
    exp_timeouts[SIDE_A] = hc_drops;
    harq_finish("no region", 0);
    audit_eq("no region rounds after an ACK_REQ", 2, ackreq_rounds);
    audit_eq("no region rounds after a header alone", 2, cut_rounds);
  endtask

  // REQUESTS AT THE SMALLEST BURST_MAX

  // Many held fragments from random bit errors on A's bursts at the smallest BURST_MAX, with 256 B
  // fragments: every burst keeps its sections and END within BURST_MAX
  task t_harq_req_cut();
    real rate;
    burst_max = 5232;
    frag = 256;
    harq_bring_up(2);
    hc_budget = 1;
    // About what 160 bursts carry, so that no backlog is left to drain at 5,232 bytes a burst
    traffic(SIDE_A, 720 / num_classes, 64, 2000, 0, 0);
    wait_data_bursts(SIDE_A, 2, 1000000);
    rate = ber_given ? ber : 3e-3;
    env.ch.set_ber_side(SIDE_A, rate);
    harq_bursts(SIDE_A, 160, 6000000);
    env.ch.set_ber_side(SIDE_A, 0.0);
    harq_finish("request at the smallest BURST_MAX", 0);
    bnh_log::info($sformatf("BURST_MAX %0d at BER %g: %0d bursts checked, %0d request sections, at most %0d ranges in one",
                            burst_max, rate, hc_budget_checked, hc_requests_seen, hc_most_ranges));
    harq_expect("bursts checked against BURST_MAX", hc_budget_checked, 300);
    harq_expect("held fragments", env.harq.dir[0].cov_held, 64);
    harq_expect("request sections with two ranges or more", hc_most_ranges, 2);
  endtask

  // Tests of this group, dispatched by name
  task run_harq_cover(output bit found);
    found = 1;
    if (name == "harq_no_region") t_harq_no_region();
    else if (name == "harq_req_cut") t_harq_req_cut();
    else found = 0;
  endtask
