// TWO INSTANCES, CHANNEL, MODEL AND SCOREBOARD
class bnh_env;
  int buf_bytes;
  int irs_depth;
  int num_classes;

  virtual bnh_bb_if bb[2];
  bnh_apb_agent apb[2];
  bnh_axis_source src[2][4];
  bnh_axis_sink snk[2][4];
  bnh_channel ch;
  bnh_scoreboard sb;
  bnh_parser parser;
  bnh_arq_dir arq[2];

  // Watchdog
  longint watchdog_cycles = 400000;
  longint max_cycles = 20000000;
  longint last_progress;
  longint progress_sig;
  bit stop_requested;

  // Burst starts: cycle and client bytes delivered from side A and B so far
  longint start_cycle[2][$];
  longint start_bytes[2][$];
  bit start_data[2][$];
  longint bursts_parsed[2];
  longint bursts_with_frags[2];
  longint ack_only_bursts[2];
  bnh_parsed last_parsed[2];
  bit trace;
  int reset_cycles[2];  // clk edges since rst_n fell
  bit keep_parsed;  // keep every parsed burst for tests that read them all
  bnh_parsed parsed_q[2][$];
  longint setups_sent[2];  // SETUP bursts seen on air

  // ACK section prediction, for the tests that create it
  bnh_ack_pred ackp;

  // HARQ reference model, for the tests that create it
  bnh_harq_model harq;

  // HARQ closure points, counted by the tests at their end
  longint cov_harq_suspect_recovered;
  longint cov_harq_released_combined;
  longint cov_harq_not_kept;
  longint cov_harq_held_full;
  longint cov_harq_req_failed;
  longint cov_harq_ir_rejected;

  function new(int buf_bytes, int irs_depth, int num_classes, virtual bnh_bb_if bb_a,
               virtual bnh_bb_if bb_b, virtual bnh_apb_if apb_a, virtual bnh_apb_if apb_b,
               virtual bnh_axis_if ing[2][4], virtual bnh_axis_if egr[2][4]);
    bnh_codec::build();
    this.buf_bytes = buf_bytes;
    this.irs_depth = irs_depth;
    this.num_classes = num_classes;
    bb[0] = bb_a;
    bb[1] = bb_b;
    apb[0] = new("A", apb_a, buf_bytes, irs_depth, num_classes);
    apb[1] = new("B", apb_b, buf_bytes, irs_depth, num_classes);
    sb = new();
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) begin
        src[s][c] = new($sformatf("%s ingress %0d", s ? "B" : "A", c), ing[s][c], s, c);
        snk[s][c] = new($sformatf("%s egress %0d", s ? "B" : "A", c), egr[s][c], s, c);
        snk[s][c].sb = sb;
      end
    ch = new(bb_a, bb_b, irs_depth);
    parser = new(irs_depth, num_classes);
    arq[0] = new(0, buf_bytes / 256, num_classes);
    arq[1] = new(1, buf_bytes / 256, num_classes);
  endfunction

  function void set_fixed_mode(int mode);
    arq[0].fixed_mode = mode;
    arq[1].fixed_mode = mode;
  endfunction

  function void set_frag_max(int bytes);
    arq[0].frag_max = bytes;
    arq[1].frag_max = bytes;
  endfunction

  task drive_idle();
    for (int s = 0; s < 2; s++) begin
      apb[s].idle();
      for (int c = 0; c < 4; c++) begin
        src[s][c].drive_idle();
        snk[s][c].vif.tready <= 1'b0;
      end
      ch.drive_idle(s);
    end
  endtask

  function void on_burst(bnh_burst_rec r);
    bnh_parsed p;
    int s;
    s = r.side;
    p = parser.parse(r);
    last_parsed[s] = p;
    if (keep_parsed) parsed_q[s].push_back(p);
    if (trace)
      $display("[%0d] burst %0d of %s: start %0d, %0d beats, type %0d epoch %0d num %0d mode %0d req %0d, ack base %0d end %0d, %0d slots%s%s%s%s",
               bnh_log::cycle, r.index, s ? "B" : "A", r.t_start, r.beats.size(), p.hdr.btype, p.hdr.epoch,
               p.hdr.burst_num, p.mode, p.hdr.req_mode, p.ack_base, p.ack_end, p.frags.size(),
               r.dropped ? ", dropped" : "", r.cut ? ", cut" : "", r.hdr_corrupted ? ", header spoilt" : "",
               p.ok && !p.hdr_sure ? ", not sure" : "");
    if (!p.ok) return;
    if (harq != null) harq.on_sent(p);
    bursts_parsed[s]++;
    if (p.has_frags()) bursts_with_frags[s]++;
    else ack_only_bursts[s]++;
    if (r.index < start_data[s].size()) start_data[s][r.index] = p.has_frags();

    if (p.hdr.btype == BURST_SETUP) setups_sent[s]++;

    // Link events
    if (p.hdr.btype == BURST_SETUP || p.hdr.btype == BURST_SETUP_ACK) begin
      arq[s].reset(int'(p.hdr.epoch));
      arq[1-s].set_cap(p);
    end
    arq[s].on_send(p);
    arq[1-s].on_ack(p, 1'b1);
    if (ackp != null) ackp.on_burst(p);
  endfunction

  function longint progress_signature();
    longint n;
    n = ch.beats_moved + apb[0].accesses + apb[1].accesses;
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) n += src[s][c].bytes_sent + snk[s][c].beats;
    return n;
  endfunction

  task tick();
    bnh_log::cycle++;
    if (harq != null) harq.tick();
    for (int s = 0; s < 2; s++) begin
      bit rst;
      rst = !bb[s].rst_n;
      reset_cycles[s] = rst ? reset_cycles[s] + 1 : 0;
      for (int c = 0; c < num_classes; c++) begin
        // A random start state may show for one edge before the asynchronous reset settles
        snk[s][c].reset_settled = reset_cycles[s] > 2;
        if (rst && reset_cycles[s] > 2 && src[s][c].vif.tready)
          bnh_log::error($sformatf("%s reset", src[s][c].name), "tready low in reset", "high");
        if (rst && !src[s][c].in_reset && src[s][c].cur != null) sb.cut(s, c);
        src[s][c].in_reset = rst;
        snk[s][c].in_reset = rst;
        src[s][c].tick();
        snk[s][c].tick();
        while (src[s][c].accepted_q.size() != 0) begin
          bnh_frame f;
          f = src[s][c].accepted_q.pop_front();
          sb.add(f);
          arq[s].stream_add(f);
        end
      end
    end

    // Burst starts, for goodput windows
    for (int s = 0; s < 2; s++)
      if (ch.state[s] == 0 && bb[s].tx_valid && bb[s].rst_n) begin
        if (ackp != null) ackp.on_start(s, ch.bursts[s]);
        start_cycle[s].push_back(bnh_log::cycle);
        start_bytes[s].push_back(sb.total_delivered_bytes(s));
        start_data[s].push_back(0);
      end
    ch.tick();
    while (ch.done_q.size() != 0) on_burst(ch.done_q.pop_front());

    // Watchdog
    if (progress_signature() != progress_sig) begin
      progress_sig = progress_signature();
      last_progress = bnh_log::cycle;
    end
    if (bnh_log::cycle - last_progress > watchdog_cycles && !stop_requested) begin
      bnh_log::error("watchdog", $sformatf("progress within %0d cycles", watchdog_cycles), "none");
      stop_requested = 1;
    end
    if (bnh_log::cycle > max_cycles && !stop_requested) begin
      bnh_log::error("watchdog", $sformatf("test done within %0d cycles", max_cycles), "overrun");
      stop_requested = 1;
    end
  endtask

  // COVER REPORT
  // One line per cover point of the test plan, summed over both directions, printed at the end of
  // every test for the regression runner and the coverage target to read
  function void cover_report();
    longint most_ranges;
    most_ranges = arq[0].cov_ranges_max > arq[1].cov_ranges_max ? arq[0].cov_ranges_max : arq[1].cov_ranges_max;
    cover_point("fragments sent new", arq[0].new_frags + arq[1].new_frags);
    cover_point("fragments resent", arq[0].resent + arq[1].resent);
    cover_point("SKIPs", arq[0].skips + arq[1].skips);
    cover_point("ACK sections checked", arq[0].acks_checked + arq[1].acks_checked);
    cover_point("surely received fragments checked", arq[0].sure_checked + arq[1].sure_checked);
    cover_point("resend duties checked", arq[0].obligations_checked + arq[1].obligations_checked);
    cover_point("ACK sections of form ALL", arq[0].cov_form[0] + arq[1].cov_form[0]);
    cover_point("ACK sections of form BITMAP", arq[0].cov_form[1] + arq[1].cov_form[1]);
    cover_point("ACK sections of form RANGES", arq[0].cov_form[2] + arq[1].cov_form[2]);
    cover_point("most ranges in one ACK section", most_ranges);
    cover_point("ACK bursts lost whole", arq[0].cov_ack_burst_lost + arq[1].cov_ack_burst_lost);
    cover_point("missing seqs on both sides of the wrap", arq[0].cov_wrap_hole + arq[1].cov_wrap_hole);
    cover_point("SKIPs sent across the wrap", arq[0].cov_wrap_skip + arq[1].cov_wrap_skip);
    cover_point("ACK base across the wrap", arq[0].cov_wrap_base + arq[1].cov_wrap_base);
    cover_point("new mode in a header with one copy spoilt", arq[0].cov_mode_hdr[0] + arq[1].cov_mode_hdr[0]);
    cover_point("new mode in a header with both copies spoilt", arq[0].cov_mode_hdr[1] + arq[1].cov_mode_hdr[1]);
    cover_point("new request in a header with one copy spoilt", arq[0].cov_req_hdr[0] + arq[1].cov_req_hdr[0]);
    cover_point("new request in a header with both copies spoilt", arq[0].cov_req_hdr[1] + arq[1].cov_req_hdr[1]);
    cover_point("fragments spanning into a destroyed block", arq[0].cov_span_kill + arq[1].cov_span_kill);
    cover_point("receive capacity used up behind a hole", arq[0].cov_store_full + arq[1].cov_store_full);
    cover_point("SKIP of such a hole", arq[0].cov_skip_full + arq[1].cov_skip_full);
    cover_point("new fragments of its class after that SKIP", arq[0].cov_credit_resumed + arq[1].cov_credit_resumed);
    cover_point("SKIPs resent", arq[0].cov_skip_resent + arq[1].cov_skip_resent);
    cover_point("resends carried over for lack of room", arq[0].cov_carried + arq[1].cov_carried);
    cover_point("HARQ suspect codewords recovered", cov_harq_suspect_recovered);
    cover_point("HARQ held fragments released after a failed combine", cov_harq_released_combined);
    cover_point("HARQ kept store full, failed codewords not kept", cov_harq_not_kept);
    cover_point("HARQ held queue full for a burst", cov_harq_held_full);
    cover_point("HARQ request sections failed", cov_harq_req_failed);
    cover_point("HARQ IR entries rejected by the receiver", cov_harq_ir_rejected);
    if (harq != null) begin
      cover_point("HARQ fragments held", harq.dir[0].cov_held + harq.dir[1].cov_held);
      cover_point("HARQ held fragments recovered", harq.dir[0].cov_recovered + harq.dir[1].cov_recovered);
      cover_point("HARQ held fragments released", harq.dir[0].cov_released + harq.dir[1].cov_released);
      cover_point("HARQ held seqs skipped", harq.dir[0].cov_skipped + harq.dir[1].cov_skipped);
      cover_point("HARQ suspect codewords kept", harq.dir[0].cov_suspect_kept + harq.dir[1].cov_suspect_kept);
      cover_point("HARQ failed codewords not kept", harq.dir[0].cov_not_kept + harq.dir[1].cov_not_kept);
      cover_point("HARQ IR entries rejected", harq.dir[0].cov_entries_rejected + harq.dir[1].cov_entries_rejected);
      cover_point("HARQ kept codewords failed again", harq.dir[0].cov_failed_again + harq.dir[1].cov_failed_again);
      cover_point("HARQ request sections checked", harq.dir[0].cov_requests_checked + harq.dir[1].cov_requests_checked);
      cover_point("HARQ IR sections checked", harq.dir[0].cov_ir_checked + harq.dir[1].cov_ir_checked);
      cover_point("HARQ copy of a held seq dropped as a duplicate",
                  harq.dir[0].cov_copies_held_back + harq.dir[1].cov_copies_held_back);
      cover_point("HARQ SKIP meeting a held record before its verdict",
                  harq.dir[0].cov_skips_held_back + harq.dir[1].cov_skips_held_back);
    end
  endfunction

  function void cover_point(string point, longint count);
    $display("cover point %s: %0d", point, count);
  endfunction
endclass
