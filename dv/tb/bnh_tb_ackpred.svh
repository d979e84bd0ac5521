// RECEIVER STATE BEHIND EACH ACK SECTION
// What one direction's receiver holds at the start of one of its own bursts. A seq is sure when
// every byte of its slot up to the CRC surely arrived intact, and possible unless it surely failed.
class bnh_ack_snap;
  int base_sure;
  int base_poss;
  bit sure[int];
  bit poss[int];
  longint freed_max[4];
  longint cycle;
  string heard;  // the last copy heard, for messages
  bnh_ack_snap pre;  // the state before the last copy, while no other burst followed it
endclass

class bnh_ack_dir;
  int dir;  // sending side
  string name;
  int window;
  int irs_depth;
  int epoch = -1;

  // Receiver: seqs resolved at or after each base
  int base_sure;
  int base_poss;
  bit sure[int];
  bit poss[int];

  // Sender's class streams: class << 16 | class_seq to seq and blocks
  int cs_seq[int];
  int cs_blocks[int];
  int cs_next[4];
  longint freed_max[4];

  bnh_ack_snap snaps[int];  // by index of the receiver's burst
  string heard = "no copy heard";
  string where[int];  // where each seq last reached the receiver, for messages
  bnh_ack_snap pre_copy;

  // Counts and cover
  longint sections_exact;
  longint sections_bounded;
  longint seqs_compared;
  longint holes_compared;
  longint form_exact[3];
  longint fragments_good;
  longint fragments_lost;
  longint skips_applied;
  longint replays_applied;
  longint freed_exact;
  longint mismatches;
  longint stale;  // sections that showed the state before the last copy

  function new(int dir, int window, int irs_depth);
    this.dir = dir;
    this.window = window;
    this.irs_depth = irs_depth;
    name = dir == 0 ? "A->B" : "B->A";
  endfunction

  function void reset(int new_epoch);
    epoch = new_epoch;
    base_sure = 0;
    base_poss = 0;
    sure.delete();
    poss.delete();
    cs_seq.delete();
    cs_blocks.delete();
    for (int c = 0; c < 4; c++) begin
      cs_next[c] = 0;
      freed_max[c] = 0;
    end
    snaps.delete();
    where.delete();
  endfunction

  function bit is_poss(int seq);
    return seq_before(seq, base_poss) || poss.exists(seq);
  endfunction

  function bit is_sure(int seq);
    return seq_before(seq, base_sure) || sure.exists(seq);
  endfunction

  function void resolve(int seq, bit surely);
    if (!seq_before(seq, base_poss)) poss[seq] = 1;
    if (surely && !seq_before(seq, base_sure)) sure[seq] = 1;
  endfunction

  // Bases past resolved seqs, and the delivery pointer of each class as far as it can have gone
  function void advance();
    while (poss.exists(base_poss)) begin
      poss.delete(base_poss);
      base_poss = (base_poss + 1) & 'hFFFF;
    end
    while (sure.exists(base_sure)) begin
      sure.delete(base_sure);
      base_sure = (base_sure + 1) & 'hFFFF;
    end
    for (int c = 0; c < 4; c++)
      while (cs_seq.exists((c << 16) | cs_next[c]) && is_poss(cs_seq[(c<<16)|cs_next[c]])) begin
        freed_max[c] += cs_blocks[(c<<16)|cs_next[c]];
        cs_next[c] = (cs_next[c] + 1) & 'hFFFF;
      end
  endfunction

  function bnh_ack_snap snap();
    bnh_ack_snap s;
    s = new();
    s.base_sure = base_sure;
    s.base_poss = base_poss;
    s.sure = sure;
    s.poss = poss;
    for (int c = 0; c < 4; c++) s.freed_max[c] = freed_max[c];
    s.cycle = bnh_log::cycle;
    s.heard = heard;
    s.pre = pre_copy;
    return s;
  endfunction

  // Slots of a burst of this direction as the receiver gets them. clean marks a copy delivered
  // without errors (the channel's replay).
  function void deliver(bnh_parsed p, bit clean);
    bnh_burst_rec r;
    int t;
    int sym;
    int bpb;
    int nblk;
    int lane_err[int];
    bit some_bad[int];  // a codeword of the block may fail
    bit all_bad[int];  // every codeword of the block fails
    bit surely;
    int delivered;
    r = p.rec;
    if (p.hdr.btype != BURST_DATA || int'(p.hdr.epoch) != epoch) return;
    if (!clean && (r.dropped || r.hdr_corrupted || r.rx_reset)) return;
    surely = clean || p.hdr_sure;
    delivered = p.region.size();

    if (!clean && p.mode != 0) begin
      t = bnh_codec::mode_t_int(p.mode);
      sym = 64 / irs_depth;
      bpb = 4 * irs_depth;
      foreach (r.err_pos[n]) begin
        int beat;
        int byte_no;
        int slot;
        int key;
        beat = r.err_pos[n] / 64;
        byte_no = r.err_pos[n] % 64;
        if (beat == 0) continue;
        slot = ((beat - 1) % bpb) * sym + byte_no % sym;
        if (slot == 0) continue;
        key = ((beat - 1) / bpb) * 16 + byte_no / sym;
        if (!lane_err.exists(key)) lane_err[key] = 0;
        lane_err[key]++;
      end
      foreach (lane_err[key])
        if (lane_err[key] > t) some_bad[key/16] = 1;
      foreach (some_bad[b]) begin
        bit all;
        all = 1;
        for (int lane = 0; lane < irs_depth; lane++)
          if (!lane_err.exists(b * 16 + lane) || lane_err[b*16+lane] <= t) all = 0;
        if (all) all_bad[b] = 1;
      end
    end else if (!clean && r.rx_beats > 0) delivered = 64 * (r.rx_beats - 1);

    foreach (p.frags[i]) begin
      bnh_frag fr;
      int crc_end;
      bit hdr_some;
      bit hdr_all;
      bit body_some;
      bit body_all;
      fr = p.frags[i];
      if (fr.h.ftype == FRAG_SKIP) crc_end = fr.off + 32;
      else crc_end = fr.off + 36 + ((int'(fr.h.len_m1) + 4) & ~3);
      hdr_some = 0;
      hdr_all = 0;
      body_some = 0;
      body_all = 0;
      if (!clean && p.mode != 0) begin
        for (int b = fr.off / p.block_bytes; b <= (fr.off + 31) / p.block_bytes; b++) begin
          if (some_bad.exists(b)) hdr_some = 1;
          if (all_bad.exists(b)) hdr_all = 1;
        end
        for (int b = (fr.off + 32) / p.block_bytes; crc_end > fr.off + 32 && b <= (crc_end - 1) / p.block_bytes; b++) begin
          if (some_bad.exists(b)) body_some = 1;
          if (all_bad.exists(b)) body_all = 1;
        end
      end else if (!clean) begin
        // FEC off: bytes in error fail the slot; beats never delivered are lost
        if (crc_end > delivered) begin
          hdr_all = fr.off + 32 > delivered;
          body_all = 1;
        end
        if (crc_end > p.first_err_off) body_some = 1;
        if (fr.off + 32 > p.first_err_off) hdr_some = 1;
      end
      // A failed fragment header ends the usable part of the burst
      if (hdr_all) begin
        fragments_lost += p.frags.size() - i;
        break;
      end
      if (body_all || (!clean && fr.h.ftype == FRAG_DATA && r.is_spoiled(int'(fr.h.seq)))) begin
        fragments_lost++;
        continue;
      end
      resolve(int'(fr.h.seq), surely && !hdr_some && !body_some);
      where[int'(fr.h.seq)] = $sformatf("slot %0d to %0d of burst %0d (mode %0d, first error at %0d, %0d delivered)",
                                        fr.off, crc_end, r.index, p.mode, p.mode == 0 ? p.first_err_off : -1,
                                        delivered);
      if (fr.h.ftype == FRAG_SKIP) skips_applied++;
      else fragments_good++;
      // Past a header that may have failed, nothing further is sure
      if (hdr_some) surely = 0;
    end
    if (clean) replays_applied++;
    advance();
  endfunction

  // Sender's burst: class_seq map of every slot it names
  function void note_sent(bnh_parsed p);
    if (p.hdr.btype != BURST_DATA || int'(p.hdr.epoch) != epoch) return;
    foreach (p.frags[i]) begin
      int key;
      key = (int'(p.frags[i].h.cls) << 16) | int'(p.frags[i].h.class_seq);
      if (cs_seq.exists(key)) continue;
      cs_seq[key] = int'(p.frags[i].h.seq);
      cs_blocks[key] = int'(len_blocks(p.frags[i].h.len_m1));
    end
  endfunction

  string ctx_now;

  function void fail(string tag, string expected, string seen);
    mismatches++;
    bnh_log::error(tag, expected, {seen, ctx_now});
  endfunction

  // Bytes 0 to 7 and the body of the section that a state calls for
  function void expect_bytes(bnh_ack_snap s, output byte unsigned exp[$], output int form, output int holes);
    int base;
    int last;
    int span;
    bit bits[$];
    int runs_off[$];
    int runs_len[$];
    int body;
    exp.delete();
    base = s.base_poss;
    last = -1;
    foreach (s.poss[x]) if (seq_diff(x, base) < window && seq_diff(x, base) > last) last = seq_diff(x, base);
    span = last + 1;
    for (int i = 0; i < span; i++) bits.push_back(s.poss.exists((base + i) & 'hFFFF));
    holes = 0;
    for (int i = 0; i < span; i++)
      if (!bits[i] && (i == 0 || bits[i-1])) begin
        int n;
        n = 0;
        while (i + n < span && !bits[i+n]) n++;
        runs_off.push_back(i);
        runs_len.push_back(n);
        holes += n;
      end
    if (span == 0) begin
      form = 0;
      body = 0;
    end else if (4 * runs_off.size() < 4 * ((span + 31) / 32)) begin
      form = 2;
      body = 4 * runs_off.size();
    end else begin
      form = 1;
      body = 4 * ((span + 31) / 32);
    end
    exp.push_back(8'(base));
    exp.push_back(8'(base >> 8));
    exp.push_back(8'(base + span));
    exp.push_back(8'((base + span) >> 8));
    exp.push_back(8'(form));
    exp.push_back(8'h00);
    exp.push_back(8'(body));
    exp.push_back(8'(body >> 8));
    for (int i = 0; i < body; i++) begin
      byte unsigned e;
      if (form == 1) begin
        e = 0;
        for (int b = 0; b < 8; b++) if (8 * i + b < span && bits[8*i+b]) e[b] = 1;
      end else begin
        int v;
        v = (i % 4 < 2) ? runs_off[i/4] : runs_len[i/4];
        e = (i % 2 == 0) ? 8'(v) : 8'(v >> 8);
      end
      exp.push_back(e);
    end
  endfunction

  function bit is_in(bnh_ack_snap s, int seq);
    return seq_before(seq, s.base_poss) || s.poss.exists(seq);
  endfunction

  // First byte where a section differs from the expected bytes, -1 none
  function int differs(bnh_parsed p, byte unsigned exp[$]);
    if (int'(p.hdr.ack_len) != 36 + exp.size()) return -2;
    for (int i = 0; i < exp.size(); i++) if (p.region[i < 8 ? i : i + 32] != exp[i]) return i;
    return -1;
  endfunction

  function string describe(byte unsigned exp[$]);
    return $sformatf("base %0d end %0d form %0d body %0d", {exp[1], exp[0]}, {exp[3], exp[2]}, exp[4],
                     exp.size() - 8);
  endfunction

  // The section in a burst of the receiver against the snapshot taken when that burst started
  function void check(bnh_parsed p, bnh_ack_snap s, bit freed_final);
    string tag;
    byte unsigned exp[$];
    byte unsigned pre[$];
    int form;
    int holes;
    int at;
    bit exact;
    tag = $sformatf("%s section of burst %0d", name, p.rec.index);
    ctx_now = $sformatf(" [burst started at cycle %0d, %s]", s.cycle, s.heard);
    exact = s.base_sure == s.base_poss && s.sure.size() == s.poss.size();

    // Every sure seq resolved, every resolved seq possible
    if (seq_before(p.ack_base, s.base_sure) && !exact)
      fail({tag, " received"}, $sformatf("seq %0d resolved (received before the burst started, %s)", p.ack_base,
                                         where.exists(p.ack_base) ? where[p.ack_base] : "?"),
           $sformatf("missing, base %0d end %0d", p.ack_base, p.ack_end));
    foreach (s.sure[x])
      if (!p.is_resolved(x)) begin
        if (!exact) fail({tag, " received"}, $sformatf("seq %0d resolved (received before the burst started, %s)", x,
                                                     where.exists(x) ? where[x] : "?"),
                         $sformatf("missing, base %0d end %0d", p.ack_base, p.ack_end));
        break;
      end
    if (seq_before(s.base_poss, p.ack_base))
      fail({tag, " base"}, $sformatf("at most %0d (seq %0d never arrived)", s.base_poss, s.base_poss),
           $sformatf("%0d", p.ack_base));
    for (int i = 0; i < p.ack_bits.size(); i++)
      if (p.ack_bits[i] && !s.poss.exists((p.ack_base + i) & 'hFFFF) &&
          !seq_before((p.ack_base + i) & 'hFFFF, s.base_poss)) begin
        fail({tag, " not received"}, $sformatf("seq %0d missing (not received before the burst started)",
                                               (p.ack_base + i) & 'hFFFF), "resolved");
        break;
      end

    // Freed counts: the delivery pointer cannot pass an unresolved slot
    for (int c = 0; c < 4; c++) begin
      bit [19:0] top;
      top = 20'(s.freed_max[c]);
      if (20'(top - p.freed[c]) >= 20'h80000)
        fail({tag, " freed"}, $sformatf("class %0d at most %0d blocks", c, top), $sformatf("%0d", p.freed[c]));
      else if (freed_final && p.freed[c] != top)
        fail({tag, " freed at rest"}, $sformatf("class %0d exactly %0d blocks", c, top), $sformatf("%0d", p.freed[c]));
      else if (freed_final) freed_exact++;
    end

    if (!exact) begin
      sections_bounded++;
      return;
    end

    // Exact section: base, end, form, length and body, byte for byte
    expect_bytes(s, exp, form, holes);
    at = differs(p, exp);
    if (at == -1) begin
      sections_exact++;
      seqs_compared += seq_diff({exp[3], exp[2]}, {exp[1], exp[0]});
      holes_compared += holes;
      form_exact[form]++;
      return;
    end

    // Told apart: a section that matches the state before the last copy was read before that copy
    if (s.pre != null && s.pre.base_sure == s.pre.base_poss && s.pre.sure.size() == s.pre.poss.size()) begin
      int pre_form;
      int pre_holes;
      expect_bytes(s.pre, pre, pre_form, pre_holes);
      if (differs(p, pre) == -1) begin
        stale++;
        fail({tag, " read before the copy"}, describe(exp),
             $sformatf("%s, the state before the copy", describe(pre)));
        return;
      end
    end
    // The seqs on which the section and the prediction differ, and whether each came with the copy
    begin
      string diffs;
      int n;
      diffs = "";
      n = 0;
      for (int x = s.base_sure - 64; seq_before(x & 'hFFFF, (s.base_poss + window) & 'hFFFF) && n < 6; x++) begin
        bit want;
        bit got;
        want = is_in(s, x & 'hFFFF);
        got = p.is_resolved(x & 'hFFFF);
        if (want != got) begin
          diffs = {diffs, $sformatf(" %0d%s%s", x & 'hFFFF, got ? "+" : "-",
                                    (s.pre != null && !is_in(s.pre, x & 'hFFFF)) ? "c" : "")};
          n++;
        end
      end
      ctx_now = {ctx_now, " seqs resolved (+) or missing (-) against the prediction, c from the copy:", diffs};
    end
    fail({tag, at == -2 ? " length" : (at < 8 ? " fields" : " body")},
         $sformatf("%s (ack_len %0d)%s", describe(exp), 36 + exp.size(),
                   at >= 8 ? $sformatf(", body byte %0d = %02h", at - 8, exp[at]) : ""),
         $sformatf("base %0d end %0d form %0d ack_len %0d%s", p.ack_base, p.ack_end, p.ack_form, p.hdr.ack_len,
                   at >= 8 ? $sformatf(", body byte %0d = %02h", at - 8, p.region[at+32]) : ""));
  endfunction
endclass

// BOTH DIRECTIONS, FED BY THE ENVIRONMENT
class bnh_ack_pred;
  bnh_ack_dir d[2];
  bnh_channel ch;
  bit freed_final;  // the link is at rest: freed counts must be exact

  function new(int window, int irs_depth, bnh_channel ch);
    d[0] = new(0, window, irs_depth);
    d[1] = new(1, window, irs_depth);
    this.ch = ch;
  endfunction

  // A side starts a burst: its sections report the other direction
  function void on_start(int side, int index);
    if (d[1-side].epoch >= 0) d[1-side].snaps[index] = d[1-side].snap();
  endfunction

  function void on_burst(bnh_parsed p);
    int s;
    s = p.rec.side;
    if (!p.ok) return;
    if (p.hdr.btype == BURST_SETUP || p.hdr.btype == BURST_SETUP_ACK) begin
      if (int'(p.hdr.epoch) != d[0].epoch) begin
        d[0].reset(int'(p.hdr.epoch));
        d[1].reset(int'(p.hdr.epoch));
      end
      return;
    end

    // As the receiver of the other direction: its section
    if (p.ack_ok && int'(p.hdr.epoch) == d[1-s].epoch && d[1-s].snaps.exists(p.rec.index) && !p.rec.cut &&
        (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ))
      d[1-s].check(p, d[1-s].snaps[p.rec.index], freed_final);
    d[1-s].snaps.delete(p.rec.index);

    // As the sender of its own direction: what the peer gets
    d[s].note_sent(p);
    d[s].deliver(p, 0);
    d[s].pre_copy = null;
    if (p.rec.replayed) begin
      d[s].pre_copy = d[s].snap();
      d[s].deliver(p, 1);
      d[s].heard = $sformatf("copy of burst %0d due %0d to %0d after %0d idle cycles", p.rec.index,
                             p.rec.replay_first, p.rec.replay_last, p.rec.replay_gap);
    end
  endfunction

  function string summary(int dir);
    bnh_ack_dir x;
    x = d[dir];
    return $sformatf(
        "ACK sections %s: %0d compared byte for byte (ALL %0d, BITMAP %0d, RANGES %0d), %0d bounded, %0d seqs and %0d holes compared, %0d fragments and %0d SKIPs received, %0d lost, %0d replays, %0d freed counts exact at rest, %0d mismatches (%0d of them the state before a copy)",
        x.name, x.sections_exact, x.form_exact[0], x.form_exact[1], x.form_exact[2], x.sections_bounded,
        x.seqs_compared, x.holes_compared, x.fragments_good, x.skips_applied, x.fragments_lost, x.replays_applied,
        x.freed_exact, x.mismatches, x.stale);
  endfunction
endclass
