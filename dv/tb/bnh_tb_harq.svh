// REQUEST SECTION AS SENT
class bnh_harq_request;
  bit ok;  // format and CRC as the specification lays them out
  int burst_num;
  int blk[$];
  int mask[$];
  int first[$];
  int count[$];

  function bit lists(int seq);
    foreach (first[i]) if (seq_diff(seq, first[i]) < count[i]) return 1;
    return 0;
  endfunction

  function string describe();
    string s;
    s = $sformatf("N %0d, blocks", burst_num);
    foreach (blk[i]) s = {s, $sformatf(" %0d:%04h", blk[i], mask[i])};
    s = {s, ", ranges"};
    foreach (first[i]) s = {s, $sformatf(" %0d+%0d", first[i], count[i])};
    return s;
  endfunction
endclass

// IR ENTRY AS SENT
class bnh_harq_entry;
  bit ok;  // both halves decode with the fields the specification gives them
  int burst_num;
  int block;
  int lane;
  int mode;
  byte unsigned values[16];
  int off;  // region offset of the entry
endclass

// REFERENCE REED-SOLOMON DECODER
// Works on error patterns: exponent position (255 - slot) to value
class bnh_rs_ref;
  static function byte unsigned gf_pow(int e);
    e = e % 255;
    if (e < 0) e += 255;
    return bnh_codec::gf_exp[e];
  endfunction

  static function byte unsigned gf_inv(byte unsigned a);
    return bnh_codec::gf_exp[(255 - int'(bnh_codec::gf_log[a])) % 255];
  endfunction

  static function void syndromes(byte unsigned e[int], int nsyn, output byte unsigned s[]);
    s = new[nsyn];
    for (int i = 0; i < nsyn; i++) begin
      s[i] = 0;
      foreach (e[pos]) s[i] ^= bnh_codec::gf_mul(e[pos], gf_pow(i * pos));
    end
  endfunction

  static function byte unsigned poly_eval(byte unsigned c[], byte unsigned x);
    byte unsigned y;
    byte unsigned xp;
    y  = 0;
    xp = 1;
    foreach (c[i]) begin
      y ^= bnh_codec::gf_mul(c[i], xp);
      xp = bnh_codec::gf_mul(xp, x);
    end
    return y;
  endfunction

  // Berlekamp-Massey, Chien and Forney with nsyn syndromes and first root alpha^0. ok is set when
  // the locator's degree is at most nsyn / 2 and equals the roots found; ehat is then the pattern
  // the decoder removes, checked against every syndrome.
  static function bit decode(byte unsigned e[int], int nsyn, output byte unsigned ehat[int]);
    byte unsigned s[];
    syndromes(e, nsyn, s);
    return decode_syn(s, nsyn, ehat);
  endfunction

  static function bit decode_syn(byte unsigned s[], int nsyn, output byte unsigned ehat[int]);
    byte unsigned c[];
    byte unsigned b[];
    byte unsigned om[];
    byte unsigned dl[];
    byte unsigned chk[];
    byte unsigned bb;
    int l;
    int m;
    int roots;
    ehat.delete();
    c = new[nsyn + 1];
    b = new[nsyn + 1];
    foreach (c[i]) begin
      c[i] = 0;
      b[i] = 0;
    end
    c[0] = 1;
    b[0] = 1;
    l = 0;
    m = 1;
    bb = 1;
    for (int n = 0; n < nsyn; n++) begin
      byte unsigned d;
      byte unsigned coef;
      byte unsigned t[];
      d = s[n];
      for (int i = 1; i <= l; i++) d ^= bnh_codec::gf_mul(c[i], s[n-i]);
      if (d == 0) begin
        m++;
        continue;
      end
      coef = bnh_codec::gf_mul(d, gf_inv(bb));
      t = c;
      for (int i = 0; i + m <= nsyn; i++) c[i+m] ^= bnh_codec::gf_mul(coef, b[i]);
      if (2 * l <= n) begin
        l = n + 1 - l;
        b = t;
        bb = d;
        m = 1;
      end else m++;
    end
    if (2 * l > nsyn) return 0;
    for (int i = l + 1; i <= nsyn; i++) if (c[i] != 0) return 0;

    // Error evaluator and the locator's derivative
    om = new[nsyn];
    foreach (om[i]) begin
      om[i] = 0;
      for (int j = 0; j <= i && j <= l; j++) om[i] ^= bnh_codec::gf_mul(s[i-j], c[j]);
    end
    dl = new[nsyn];
    foreach (dl[i]) dl[i] = (i + 1 <= nsyn && (i % 2) == 0) ? c[i+1] : 8'h00;

    roots = 0;
    for (int pos = 0; pos < 255; pos++) begin
      byte unsigned xinv;
      xinv = gf_pow(-pos);
      if (poly_eval(c, xinv) == 0) begin
        byte unsigned den;
        roots++;
        den = poly_eval(dl, xinv);
        if (den == 0) return 0;
        ehat[pos] = bnh_codec::gf_mul(gf_pow(pos), bnh_codec::gf_mul(poly_eval(om, xinv), gf_inv(den)));
      end
    end
    if (roots != l) return 0;
    syndromes(ehat, nsyn, chk);
    foreach (chk[i])
      if (chk[i] != s[i]) begin
        bnh_log::error("harq reference decoder", "a pattern that meets every syndrome",
                       $sformatf("syndrome %0d differs", i));
        return 0;
      end
    return 1;
  endfunction

  // c(alpha^(2t + j)) of a lane codeword, slot s the coefficient of x^(255 - s)
  static function void ir_values(byte unsigned cw[256], int t, output byte unsigned v[16]);
    for (int j = 0; j < 16; j++) begin
      v[j] = 0;
      for (int slot = 1; slot < 256; slot++)
        if (cw[slot] != 0) v[j] ^= bnh_codec::gf_mul(cw[slot], gf_pow((2 * t + j) * (255 - slot)));
    end
  endfunction
endclass

// IRS GEOMETRY: REGION OFFSET INSIDE A BLOCK TO BEAT, BYTE, LANE AND SLOT
class bnh_harq_geom;
  static int depth;
  static int beat_of[4][$];
  static int pos_of[4][$];
  static int lane_lo[4][16];  // block offset of each lane's first and last data byte
  static int lane_hi[4][16];

  static function void build(int irs_depth);
    int p;
    if (depth == irs_depth) return;
    depth = irs_depth;
    p = 64 / irs_depth;
    for (int m = 1; m < 4; m++) begin
      int k;
      k = bnh_codec::mode_k_int(m);
      beat_of[m].delete();
      pos_of[m].delete();
      for (int b = 0; b < 4 * irs_depth; b++)
        for (int i = 0; i < 64; i++) begin
          int slot;
          slot = b * p + i % p;
          if (slot >= 1 && slot <= k) begin
            beat_of[m].push_back(b);
            pos_of[m].push_back(i);
          end
        end
      for (int lane = 0; lane < 16; lane++) begin
        lane_lo[m][lane] = -1;
        lane_hi[m][lane] = -1;
      end
      for (int j = 0; j < pos_of[m].size(); j++) begin
        int lane;
        lane = pos_of[m][j] / p;
        if (lane_lo[m][lane] < 0) lane_lo[m][lane] = j;
        lane_hi[m][lane] = j;
      end
    end
  endfunction

  static function int block_bytes(int mode);
    return depth * bnh_codec::mode_k_int(mode);
  endfunction

  // Codeword key (block * 16 + lane), beat of the burst and byte position of a region offset
  static function void locate(int mode, int off, output int key, output int beat, output int pos,
                              output int slot);
    int bb;
    int j;
    int p;
    p = 64 / depth;
    bb = block_bytes(mode);
    j = off % bb;
    pos = pos_of[mode][j];
    beat = 1 + (off / bb) * 4 * depth + beat_of[mode][j];
    key = (off / bb) * 16 + pos / p;
    slot = beat_of[mode][j] * p + pos % p;
  endfunction
endclass

// SECTION PARSING, FOR THE PARSER
class bnh_harq_fmt;
  static function bnh_harq_request request(bnh_parsed p, int off, int len, output string why);
    bnh_harq_request q;
    int nb;
    int nr;
    bit [31:0] crc;
    bit [31:0] s;
    q = new();
    why = "";
    if (len < 12 || len % 4 != 0 || off + len > p.region.size()) begin
      why = $sformatf("req_len %0d", len);
      return q;
    end
    q.burst_num = int'(p.region[off]) | (int'(p.region[off+1]) << 8);
    nb = int'(p.region[off+2]) | (int'(p.region[off+3]) << 8);
    nr = int'(p.region[off+4]) | (int'(p.region[off+5]) << 8);
    if (p.region[off+6] != 0 || p.region[off+7] != 0) why = "bytes 6 and 7 not zero";
    if (12 + 4 * (nb + nr) != len) why = $sformatf("req_len %0d for %0d blocks and %0d ranges", len, nb, nr);
    s = 32'hFFFFFFFF;
    for (int i = off; i < off + len - 4; i++) s = bnh_codec::crc32_step(s, p.region[i]);
    crc = ~s;
    if (crc != {p.region[off+len-1], p.region[off+len-2], p.region[off+len-3], p.region[off+len-4]})
      why = "CRC-32";
    if (why != "") return q;
    for (int i = 0; i < nb; i++) begin
      bit [31:0] w;
      w = {p.region[off+11+4*i], p.region[off+10+4*i], p.region[off+9+4*i], p.region[off+8+4*i]};
      if (w[15:12] != 0) why = "block entry bits 15:12";
      if (i > 0 && int'(w[11:0]) <= q.blk[i-1]) why = "block entries rising";
      if (w[31:16] == 0) why = "block entry lane mask";
      q.blk.push_back(int'(w[11:0]));
      q.mask.push_back(int'(w[31:16]));
    end
    for (int i = 0; i < nr; i++) begin
      bit [31:0] w;
      int o;
      o = off + 8 + 4 * nb + 4 * i;
      w = {p.region[o+3], p.region[o+2], p.region[o+1], p.region[o]};
      if (w[31:16] == 0) why = "range of no seq";
      if (i > 0 && (seq_diff(int'(w[15:0]), q.first[i-1]) <= q.count[i-1] ||
                    seq_diff(int'(w[15:0]), q.first[i-1]) >= 'h8000))
        why = "ranges ascending, apart and maximal";
      q.first.push_back(int'(w[15:0]));
      q.count.push_back(int'(w[31:16]));
    end
    q.ok = why == "";
    return q;
  endfunction

  static function bnh_harq_entry entry(bnh_parsed p, int off, output string why);
    bnh_harq_entry e;
    bit [103:0] f[2];
    e = new();
    e.off = off;
    why = "";
    for (int h = 0; h < 2; h++) begin
      bit [255:0] blk;
      for (int i = 0; i < 32; i++) blk[8*i+:8] = p.region[off+32*h+i];
      if (!bnh_codec::hdr_decode_clean(blk, f[h])) begin
        why = $sformatf("half %0d not a code block", h);
        return e;
      end
      if (f[h][0] != h[0]) why = $sformatf("half bit of block %0d", h);
      if (f[h][103:99] != 0) why = "spare bits";
    end
    if (f[0][34:1] != f[1][34:1]) why = "halves name different codewords";
    e.burst_num = int'(f[0][16:1]);
    e.block = int'(f[0][28:17]);
    e.lane = int'(f[0][32:29]);
    e.mode = int'(f[0][34:33]);
    for (int h = 0; h < 2; h++) for (int i = 0; i < 8; i++) e.values[8*h+i] = f[h][35+8*i+:8];
    e.ok = why == "";
    return e;
  endfunction
endclass

// ONE BURST AS THE PEER RECEIVED IT
class bnh_harq_view;
  bnh_parsed p;
  bit [511:0] rx[$];
  longint t_beat[$];  // cycle of each beat
  longint t_first;
  longint t_last;
  bit exact = 1;  // the model knows how the receiver decoded it
  bit clean_copy;  // a copy of the burst without the changes made as sent
  bit hdr_ok;
  int nblocks;
  int t;
  bit touched[int];  // codewords with any error
  int state[int];  // 1 corrected wrongly, 2 failed; absent or 0 decoded right
  int corrections[int];
  byte unsigned err[int][int];  // true error pattern by key and exponent position
  byte unsigned fix[int][int];  // miscorrected: pattern the decoder applied
  byte unsigned refix[int][int];  // pattern applied by a replay that decoded wrongly
  bit bad_block[int];  // blocks with a codeword not decoded right

  function int cw_state(int key);
    return state.exists(key) ? state[key] : 0;
  endfunction

  function bit suspect(int key);
    return p.mode == 1 && corrections.exists(key) && corrections[key] == 3;
  endfunction

  // Beat as sent: a region byte spoilt as sent, with its parity, is what the decoder passes on
  function bit [511:0] sent_beat(int b);
    return (!clean_copy && p.rec.as_sent.exists(b)) ? p.rec.as_sent[b] : p.rec.beats[b];
  endfunction

  // Region byte as the decoder passed it on
  function byte unsigned post(int off);
    int key;
    int beat;
    int pos;
    int slot;
    byte unsigned b;
    if (p.mode == 0) return rx[1+off/64][8*(off%64)+:8];
    bnh_harq_geom::locate(p.mode, off, key, beat, pos, slot);
    b = p.region[off];
    if (!clean_copy && p.rec.as_sent.exists(beat)) b = p.rec.as_sent[beat][8*pos+:8];
    if (!bad_block.exists(key / 16)) return b;
    if (cw_state(key) == 2) return rx[beat][8*pos+:8];
    if (cw_state(key) == 1) begin
      if (err[key].exists(255 - slot)) b ^= err[key][255-slot];
      if (fix[key].exists(255 - slot)) b ^= fix[key][255-slot];
    end
    return b;
  endfunction

  function bit post_equal(int off, int len);
    for (int i = off; i < off + len; i++) if (post(i) != p.region[i]) return 0;
    return 1;
  endfunction

  // A 32-byte code block decodes to what was sent: at most three flips in each Golay word. A word
  // with four or more is taken as failed, which its CRC-16 confirms but for one case in 65536.
  function bit block_good(int off);
    bit [255:0] sent;
    bit [255:0] seen;
    for (int i = 0; i < 32; i++) begin
      sent[8*i+:8] = p.region[off+i];
      seen[8*i+:8] = post(off + i);
    end
    return bnh_codec::hdr_worst_word_errors(sent, seen) <= 3;
  endfunction

  function void keys_of(int off, int len, ref bit keys[int]);
    int key;
    int beat;
    int pos;
    int slot;
    for (int i = off; i < off + len; i++) begin
      bnh_harq_geom::locate(p.mode, i, key, beat, pos, slot);
      keys[key] = 1;
    end
  endfunction

  function void decode();
    int bpb;
    int worst[2];
    bnh_burst_rec r;
    r = p.rec;
    for (int c = 0; c < 2; c++)
      worst[c] = bnh_codec::hdr_worst_word_errors(r.beats[0][256*c+:256], rx[0][256*c+:256]);
    hdr_ok = worst[0] <= 3 || worst[1] <= 3;
    if (!hdr_ok && worst[0] < 4 && worst[1] < 4) exact = 0;
    if (p.mode == 0) begin
      nblocks = 0;
      return;
    end
    t = bnh_codec::mode_t_int(p.mode);
    bpb = 4 * bnh_harq_geom::depth;
    nblocks = (rx.size() - 1) / bpb;
    if (nblocks > (r.beats.size() - 1) / bpb) nblocks = (r.beats.size() - 1) / bpb;
    for (int b = 1; b < 1 + nblocks * bpb; b++) begin
      bit [511:0] sent;
      sent = sent_beat(b);
      if (rx[b] != sent)
        for (int i = 0; i < 64; i++)
          if (rx[b][8*i+:8] != sent[8*i+:8]) begin
            int p_sym;
            int slot;
            int key;
            p_sym = 64 / bnh_harq_geom::depth;
            slot = ((b - 1) % bpb) * p_sym + i % p_sym;
            key = ((b - 1) / bpb) * 16 + i / p_sym;
            if (slot == 0) continue;
            touched[key] = 1;
            err[key][255-slot] = rx[b][8*i+:8] ^ sent[8*i+:8];
          end
    end
    foreach (touched[key]) begin
      int w;
      w = err[key].size();
      if (w <= t) begin
        corrections[key] = w;
        state[key] = 0;
      end else begin
        byte unsigned e[int];
        byte unsigned ehat[int];
        e = err[key];
        if (bnh_rs_ref::decode(e, 2 * t, ehat)) begin
          state[key] = 1;
          corrections[key] = ehat.size();
          fix[key] = ehat;
        end else state[key] = 2;
        bad_block[key/16] = 1;
      end
    end
  endfunction

  // The replay's outcome with 2t + 16 syndromes: 0 right, 1 wrong, 2 failed again
  function int replay(int key);
    byte unsigned e[int];
    byte unsigned ehat[int];
    if (!err.exists(key) || err[key].size() <= t + 8) return 0;
    e = err[key];
    if (!bnh_rs_ref::decode(e, 2 * t + 16, ehat)) return 2;
    refix[key] = ehat;
    return 1;
  endfunction

  // Region byte in the reorder store after the replay: a kept codeword's bytes are those of its
  // replay, which starts again from the bytes received
  function byte unsigned replayed(int off, ref bit kept[int], ref int outcome[int]);
    int key;
    int beat;
    int pos;
    int slot;
    byte unsigned b;
    bnh_harq_geom::locate(p.mode, off, key, beat, pos, slot);
    if (!kept.exists(key) || !outcome.exists(key) || outcome[key] == 2) return post(off);
    b = p.region[off];
    if (!clean_copy && p.rec.as_sent.exists(beat)) b = p.rec.as_sent[beat][8*pos+:8];
    if (outcome[key] == 1) begin
      if (err[key].exists(255 - slot)) b ^= err[key][255-slot];
      if (refix[key].exists(255 - slot)) b ^= refix[key][255-slot];
    end
    return b;
  endfunction
endclass

// HELD FRAGMENT
class bnh_harq_held;
  int seq;
  int cls;
  int class_seq;
  int keys[$];  // codewords under the payload and the CRC field
  int decide[$];  // kept codewords that decide its verdict
  int off;  // region offset of the first payload byte
  int len;
  int state;  // 0 waiting, 1 recovered, 2 released, 3 skipped, 4 flushed
endclass

// CODEWORDS KEPT FROM ONE BURST
class bnh_harq_kept;
  int burst_num;
  int mode;
  bnh_harq_view v;
  bit kept[int];
  bit asked[int];
  bit entry[int];  // accepted IR entry
  bnh_harq_held held[$];
  longint t_end;
  longint replay_end;  // latest end of its replay, once the wait has ended
  bit waiting;
endclass

// ONE DIRECTION: SENDER d, RECEIVER 1 - d
class bnh_harq_dir;
  int d;
  string name;
  int keep_max;
  int held_max;
  int store_limit;  // region bytes whose values the sender keeps
  longint hold_off;  // cycles after a clk reset in which no fragment is held
  longint rst_rise = -1;  // last release of the receiver's clk reset
  int burst_max = 'h100000;
  bnh_arq_dir arq;  // ARQ model of the same direction
  bit exact = 1;  // cleared for the rest of the epoch at anything the model cannot follow
  string why_inexact;

  // Receiver
  bit resolved[int];
  bnh_harq_held held_by_seq[int];
  bnh_harq_kept wait_for;  // burst waiting for its IR
  bnh_harq_kept prev;  // burst of the last wait that ended, replay maybe under way
  bit req_due;  // the receiver's next burst carries the request built now
  bnh_harq_request req_pred;  // null: empty, or only undecided seqs
  int req_num;  // burst_num of the request due
  bit may_list[int];  // seqs whose verdict may land before the request is built
  int deferred[int];  // verdicts our next answer lists: 1 recovered, 2 released
  longint deferred_due[int];  // and the cycle by which each surely landed
  bnh_harq_held deferred_rec[int];  // their held records
  int undecided[int];  // verdicts that may land before or after the end of the burst heard
  longint undecided_due[int];
  int carried[int];  // verdicts listed by our last answer, maybe still in the replay
  longint carried_due[int];
  longint heard_end;  // last beat of the last burst heard
  int settled[int];  // verdicts in effect at our next answer
  longint verdict_due[int];  // cycle by which a verdict not yet seen in effect surely landed
  int verdict_cnt[int];  // and the counter of each

  // Sender
  bnh_parsed sent_by_num[int];
  int last_sent_num = -1;
  bit serve_due;
  bnh_harq_request served;  // accepted request to serve in the next burst
  bit protect[int];  // peer-held list, as far as the air shows

  // Counter bounds (receiver side counters in rx_*, the sender's IR count in ir_sent)
  longint lo[NUM_CNT];
  longint hi[NUM_CNT];
  longint resends_of_listed;
  longint recovered_seqs;

  // Coverage
  longint cov_held;
  longint cov_recovered;
  longint cov_released;
  longint cov_suspect_kept;
  longint cov_entries_rejected;
  longint cov_failed_again;
  longint cov_not_asked;  // kept codewords dropped at the end of the wait, under no held fragment
  longint cov_no_entry;  // waits ended without an accepted entry
  longint cov_span_only;  // asked for by a held fragment's block span, under none of its bytes
  longint cov_skipped;
  longint cov_requests_checked;
  longint cov_ir_checked;
  longint cov_not_kept;
  longint cov_copies;  // copies of a held seq heard while it waits
  longint cov_copies_held_back;  // of those, copies met while the verdict was held back
  longint cov_skips_held_back;  // SKIPs of a held seq met while its verdict was held back
  longint cov_recovered_unlisted;  // recovered seqs neither acknowledged nor listed
  longint cov_mode_changes;  // IR bursts in another mode than the burst they serve
  longint cov_held_back;  // verdicts listed again by an answer after the wait ended
  longint cov_in_time;  // verdicts checked as in effect at an answer

  function new(int d, int buf_bytes, int num_classes);
    this.d = d;
    hold_off = longint'(num_classes) * (buf_bytes / 256);
    name = d ? "B to A" : "A to B";
    keep_max = buf_bytes / 4096;
    held_max = 2 * keep_max;
    store_limit = buf_bytes < 1048576 ? buf_bytes : 1048576;
  endfunction

  function void count(int i, longint n = 1);
    lo[i] += n;
    hi[i] += n;
  endfunction

  function void count_maybe(int i, longint n = 1);
    hi[i] += n;
  endfunction

  function void inexact(string why);
    if (exact) bnh_log::info($sformatf("HARQ model %s: bounds only from here, %s", name, why));
    exact = 0;
    why_inexact = why;
    for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) hi[i] = 64'h7FFF_FFFF;
  endfunction

  // Link-up, link-down or restart: every held record ends as flushed
  function void flush();
    foreach (held_by_seq[s]) if (held_by_seq[s].state == 0) held_by_seq[s].state = 4;
    held_by_seq.delete();
    resolved.delete();
    wait_for = null;
    prev = null;
    req_due = 0;
    req_pred = null;
    may_list.delete();
    deferred.delete();
    deferred_due.delete();
    deferred_rec.delete();
    undecided.delete();
    undecided_due.delete();
    carried.delete();
    carried_due.delete();
    settled.delete();
    verdict_due.delete();
    verdict_cnt.delete();
    sent_by_num.delete();
    last_sent_num = -1;
    serve_due = 0;
    served = null;
    protect.delete();
  endfunction

  function void clear_counters();
    foreach (lo[i]) begin
      lo[i] = 0;
      hi[i] = 0;
    end
  endfunction

  // RECEIVER: A BURST OF THE SENDER AS HEARD
  function void on_data_view(bnh_harq_view v, bit active);
    bnh_harq_kept k;
    int pending;
    bit both_busy;
    bnh_parsed p;
    p = v.p;
    if (!active) return;
    if (!v.exact) inexact($sformatf("header of burst %0d near the code's limit", p.rec.index));

    heard_end = v.t_last;

    // A verdict that our last answer listed is in effect at the next one when it surely landed
    // before the end of this burst. A long replay runs on past it, so the answer may list the
    // verdict again.
    foreach (carried[s])
      if (carried_due[s] < v.t_last) settled[s] = carried[s];
      else begin
        undecided[s] = carried[s];
        undecided_due[s] = carried_due[s];
      end
    carried.delete();
    carried_due.delete();

    if (!v.hdr_ok) begin
      // No decoded header: the wait goes on, and the request that follows is not predicted
      req_due = 0;
      return;
    end

    // Keep
    k = new();
    k.burst_num = int'(p.hdr.burst_num);
    k.mode = p.mode;
    k.v = v;
    k.t_end = v.t_last;
    // Both banks are in use when a burst waits for its IR and the replay before it may still run.
    // The replay's bound is the specification's 64 cycles per codeword, so a start inside it can
    // go either way.
    both_busy = 0;
    if (wait_for != null && prev != null && prev.kept.size() != 0 && v.t_first <= prev.replay_end)
      inexact($sformatf("burst %0d starts while the replay of burst num %0d may run", p.rec.index, prev.burst_num));
    if (p.hdr.btype == BURST_DATA && p.mode != 0) begin
      int room;
      room = keep_max;
      for (int blk = 0; blk < v.nblocks; blk++) begin
        int want;
        int failed;
        if (!v.bad_block.exists(blk) && !(p.mode == 1 && v.touched.size() != 0)) continue;
        want = 0;
        failed = 0;
        for (int lane = 0; lane < bnh_harq_geom::depth; lane++) begin
          int key;
          key = blk * 16 + lane;
          if (v.cw_state(key) == 2) failed++;
          if (v.cw_state(key) == 2 || v.suspect(key)) want++;
        end
        if (want == 0) continue;
        if (!both_busy && want <= room) begin
          room -= want;
          for (int lane = 0; lane < bnh_harq_geom::depth; lane++) begin
            int key;
            key = blk * 16 + lane;
            if (v.cw_state(key) == 2 || v.suspect(key)) begin
              k.kept[key] = 1;
              if (v.suspect(key)) cov_suspect_kept++;
            end
          end
          count(CNT_CW_KEPT, want);
        end else begin
          count(CNT_CW_NOT_KEPT, failed);
          cov_not_kept += failed;
        end
      end
      // A block left unfinished by a region that ended early fails whole and is not kept
      if (v.rx.size() < p.rec.beats.size() &&
          v.rx.size() - 1 > v.nblocks * 4 * bnh_harq_geom::depth) begin
        count(CNT_CW_NOT_KEPT, bnh_harq_geom::depth);
        cov_not_kept += bnh_harq_geom::depth;
      end
    end

    // IR entries of this burst, for the burst waiting. Of a region that ended early, an entry
    // that did not arrive whole is not counted, and one whole in its unfinished block is not
    // followed.
    foreach (p.ir[i]) begin
      bnh_harq_entry e;
      int key;
      e = p.ir[i];
      key = e.block * 16 + e.lane;
      if (v.rx.size() < p.rec.beats.size() && p.mode != 0 && 64 * (i + 1) + int'(p.hdr.ack_len) +
          int'(p.hdr.req_len) > v.nblocks * bnh_harq_geom::block_bytes(p.mode)) begin
        int beat;
        int pos;
        int slot;
        bnh_harq_geom::locate(p.mode, e.off + 63, key, beat, pos, slot);
        if (beat < v.rx.size())
          inexact($sformatf("IR entry %0d of burst %0d in a block left unfinished", i, p.rec.index));
        continue;
      end
      if (e.ok && wait_for != null && e.burst_num == wait_for.burst_num && wait_for.kept.exists(key) &&
          !wait_for.entry.exists(key) && v.block_good(e.off) && v.block_good(e.off + 32) &&
          (p.mode == 0 || 64 * (i + 1) + int'(p.hdr.ack_len) + int'(p.hdr.req_len) <=
           v.nblocks * bnh_harq_geom::block_bytes(p.mode))) begin
        wait_for.entry[key] = 1;
        count(CNT_IR_ACCEPTED);
      end else begin
        count(CNT_IR_REJECTED);
        cov_entries_rejected++;
      end
    end

    // End of the wait: replay and verdicts
    if (wait_for != null && p.mode != wait_for.mode && p.ir.size() != 0 && v.rx.size() > 1)
      cov_mode_changes++;
    may_list.delete();
    foreach (undecided[s]) may_list[s] = 1;
    begin
      int landed[$];
      foreach (verdict_due[s]) if (verdict_due[s] < v.t_first) landed.push_back(s);
      foreach (landed[i]) begin
        verdict_due.delete(landed[i]);
        verdict_cnt.delete(landed[i]);
      end
    end
    if (wait_for != null) end_wait(wait_for, v);
    wait_for = k.kept.size() != 0 ? k : null;

    // Fragments in order, while their headers decode. Each kept-store bank has half of the held
    // queue, so one burst holds at most HARQ_KEEP fragments, and none while the reorder store
    // prepares its held-slot table after a clk reset.
    pending = 0;
    if (rst_rise >= 0 && v.t_first < rst_rise + hold_off) begin
      if (v.t_last >= rst_rise + hold_off) inexact($sformatf("burst %0d heard as holds become possible after reset", p.rec.index));
      pending = keep_max;
    end
    if (p.hdr.btype == BURST_DATA)
      foreach (p.frags[i]) begin
        bnh_frag fr;
        int seq;
        fr = p.frags[i];
        seq = int'(fr.h.seq);
        if (fr.h.ftype == FRAG_END) break;
        if (fr.slot_end > v.nblocks * bnh_harq_geom::block_bytes(p.mode) && p.mode != 0) break;
        if (!v.block_good(fr.off)) break;
        // A verdict held back until our answer's sections has not taken effect, so the record
        // still holds the seq: a copy is dropped as a duplicate, and a SKIP ends the record
        // instead of its verdict
        if (deferred.exists(seq)) begin
          if (fr.h.ftype == FRAG_SKIP) skip_held_back(seq);
          else begin
            cov_copies++;
            cov_copies_held_back++;
            if (arq != null) arq.sure.delete(seq);
          end
          continue;
        end
        // The wait ended at the IR section, before the fragments, but a verdict may still land
        // after this one was heard. A copy is then taken as dropped, which keeps the counts lower
        // bounds, and a SKIP may have ended the record before its verdict.
        if (verdict_due.exists(seq) && frag_time(v, fr.off) < verdict_due[seq]) begin
          inexact($sformatf("seq %0d heard again in burst %0d while its verdict may be pending", seq, p.rec.index));
          if (fr.h.ftype == FRAG_SKIP) begin
            lo[verdict_cnt[seq]]--;
            resolved[seq] = 1;
          end else if (arq != null) arq.sure.delete(seq);
          verdict_due.delete(seq);
          continue;
        end
        if (fr.h.ftype == FRAG_SKIP) begin
          if (held_by_seq.exists(seq) && held_by_seq[seq].state == 0) begin
            held_by_seq[seq].state = 3;
            cov_skipped++;
          end
          resolved[seq] = 1;
          continue;
        end
        if (held_by_seq.exists(seq) && held_by_seq[seq].state == 0) begin
          // Dropped as a duplicate, so a clean copy is not acknowledged on its own account
          cov_copies++;
          if (arq != null) arq.sure.delete(seq);
          continue;
        end
        if (resolved.exists(seq)) continue;
        begin
          int len;
          int padded;
          bit keys[int];
          bit any_failed;
          bit all_failed_kept;
          bit any_suspect;
          bit all_suspect_kept;
          bit crc_good;
          bit [31:0] crc;
          bit [31:0] s;
          len = int'(fr.h.len_m1) + 1;
          padded = (len + 3) & ~3;
          if (p.mode != 0) begin
            v.keys_of(fr.off + 32, len, keys);
            v.keys_of(fr.off + 32 + padded, 4, keys);
          end
          any_failed = 0;
          all_failed_kept = 1;
          any_suspect = 0;
          all_suspect_kept = 1;
          foreach (keys[key]) begin
            if (v.cw_state(key) == 2) begin
              any_failed = 1;
              if (!k.kept.exists(key)) all_failed_kept = 0;
            end
            if (v.suspect(key)) begin
              any_suspect = 1;
              if (!k.kept.exists(key)) all_suspect_kept = 0;
            end
          end
          crc_good = 1;
          if (any_failed || any_suspect || v.bad_block.size() != 0) begin
            bit do_crc;
            do_crc = 0;
            foreach (keys[key]) if (v.cw_state(key) != 0) do_crc = 1;
            if (do_crc) begin
              s = 32'hFFFFFFFF;
              for (int j = 0; j < len; j++) s = bnh_codec::crc32_step(s, v.post(fr.off + 32 + j));
              crc = ~s;
              crc_good = crc == {v.post(fr.off + 35 + padded), v.post(fr.off + 34 + padded),
                                 v.post(fr.off + 33 + padded), v.post(fr.off + 32 + padded)};
            end
          end
          if (!any_failed && crc_good) begin
            resolved[seq] = 1;
            continue;
          end
          if (((any_failed && all_failed_kept) || (!any_failed && !crc_good && any_suspect && all_suspect_kept)) &&
              pending < keep_max) begin
            bnh_harq_held h;
            h = new();
            h.seq = seq;
            h.cls = int'(fr.h.cls);
            h.class_seq = int'(fr.h.class_seq);
            h.off = fr.off + 32;
            h.len = len;
            foreach (keys[key]) h.keys.push_back(key);
            // Asked for: every kept codeword of the blocks from its first payload byte to the
            // last byte of its CRC field, whichever lanes its own bytes fall in. Each of them
            // also decides its verdict unless its data bytes in that block all lie before the
            // first payload byte or all after the last byte of the CRC field, which takes in
            // every kept codeword under its own bytes.
            begin
              int bb;
              int first;
              int last;
              bb = bnh_harq_geom::block_bytes(p.mode);
              first = fr.off + 32;
              last = fr.off + 35 + padded;
              for (int blk = first / bb; blk <= last / bb; blk++)
                for (int lane = 0; lane < bnh_harq_geom::depth; lane++)
                  if (k.kept.exists(blk * 16 + lane)) begin
                    k.asked[blk*16+lane] = 1;
                    if (blk * bb + bnh_harq_geom::lane_hi[p.mode][lane] >= first &&
                        blk * bb + bnh_harq_geom::lane_lo[p.mode][lane] <= last)
                      h.decide.push_back(blk * 16 + lane);
                  end
            end
            k.held.push_back(h);
            held_by_seq[seq] = h;
            pending++;
            count(CNT_FRAG_HELD);
            cov_held++;
          end
        end
      end

    // Request built for this burst
    req_due = 1;
    req_num = k.burst_num;
    req_pred = null;
    if (wait_for != null || deferred.size() != 0) begin
      bnh_harq_request q;
      bit listed[int];
      bit any;
      q = new();
      q.ok = 1;
      q.burst_num = k.burst_num;
      for (int blk = 0; blk < v.nblocks && wait_for != null; blk++) begin
        int mask;
        mask = 0;
        for (int lane = 0; lane < 16; lane++) if (k.asked.exists(blk * 16 + lane)) mask |= 1 << lane;
        if (mask != 0) begin
          q.blk.push_back(blk);
          q.mask.push_back(mask);
        end
      end
      any = 0;
      foreach (k.held[i]) if (k.held[i].state == 0) begin
        listed[k.held[i].seq] = 1;
        any = 1;
      end
      if (!any && k.held.size() != 0) inexact("every held seq of a burst skipped before its request");
      foreach (deferred[s]) begin
        listed[s] = 1;
        any = 1;
      end
      foreach (listed[s]) begin
        q.first.push_back(s);
        q.count.push_back(1);
      end
      if (any || q.blk.size() != 0) req_pred = q;
    end
  endfunction

  // The record retires as skipped, and counts neither as recovered nor as released
  function void skip_held_back(int seq);
    int i;
    i = deferred[seq] == 1 ? CNT_HELD_RECOVERED : CNT_HELD_RELEASED;
    lo[i]--;
    hi[i]--;
    if (deferred[seq] == 1) begin
      cov_recovered--;
      recovered_seqs--;
    end else cov_released--;
    if (deferred_rec.exists(seq)) deferred_rec[seq].state = 3;
    deferred.delete(seq);
    deferred_rec.delete(seq);
    resolved[seq] = 1;
    cov_skipped++;
    cov_skips_held_back++;
  endfunction

  // Cycles from the last beat of the IR section to its verdicts: the block's decode, the replay's
  // 64 cycles per codeword with an entry, a few per kept codeword and the patch writes. Only a wait
  // without an entry, whose releases need no decode or patch write, is taken as surely done within
  // them; other verdicts before the end of the burst heard are taken as undecided.
  function longint verdict_bound(int kept, int with_entry);
    return 8 * 4 * bnh_harq_geom::depth + 64 * with_entry + 16 * kept + 512;
  endfunction

  // The wait ends once the IR section of v has been received, or at the end of its region
  function void ir_received(bnh_harq_view v, output longint t_ir, output longint t_blk);
    int off;
    int key;
    int beat;
    int pos;
    int slot;
    int blk_end;
    bnh_parsed p;
    p = v.p;
    off = p.frag_start > 0 ? p.frag_start - 1 : 0;
    if (p.mode == 0) begin
      beat = 1 + off / 64;
      blk_end = beat;
    end else begin
      bnh_harq_geom::locate(p.mode, off, key, beat, pos, slot);
      blk_end = (off / bnh_harq_geom::block_bytes(p.mode) + 1) * 4 * bnh_harq_geom::depth;
    end
    if (beat >= v.t_beat.size()) beat = v.t_beat.size() - 1;
    if (blk_end >= v.t_beat.size()) blk_end = v.t_beat.size() - 1;
    t_ir = v.t_beat[beat];
    t_blk = v.t_beat[blk_end];
  endfunction

  // Cycle at which the header of the fragment at a region offset was received
  function longint frag_time(bnh_harq_view v, int off);
    int key;
    int beat;
    int pos;
    int slot;
    if (v.p.mode == 0) beat = 1 + (off + 31) / 64;
    else bnh_harq_geom::locate(v.p.mode, off + 31, key, beat, pos, slot);
    if (beat >= v.t_beat.size()) beat = v.t_beat.size() - 1;
    return v.t_beat[beat];
  endfunction

  // Only the codewords asked for are replayed, and none when no entry was accepted at all
  function void end_wait(bnh_harq_kept w, bnh_harq_view v);
    int with_entry;
    int outcome[int];
    bit under[int];
    longint t_ir;
    longint t_blk;
    longint t_done;
    with_entry = 0;
    if (w.entry.size() == 0) cov_no_entry++;
    foreach (w.held[i]) foreach (w.held[i].keys[j]) under[w.held[i].keys[j]] = 1;
    foreach (w.kept[key]) begin
      if (!w.asked.exists(key)) begin
        cov_not_asked++;
        continue;
      end
      if (!under.exists(key)) cov_span_only++;
      if (!w.entry.exists(key)) begin
        outcome[key] = 2;
        if (w.entry.size() != 0) begin
          count(CNT_CW_FAILED_AGAIN);
          cov_failed_again++;
        end
      end else begin
        with_entry++;
        outcome[key] = w.v.replay(key);
        if (outcome[key] == 2) begin
          count(CNT_CW_FAILED_AGAIN);
          cov_failed_again++;
        end
      end
    end
    ir_received(v, t_ir, t_blk);
    t_done = t_blk + verdict_bound(w.kept.size(), with_entry);
    foreach (w.held[i]) begin
      bnh_harq_held h;
      bit good;
      h = w.held[i];
      if (h.state != 0) continue;
      // Recovered when none of its deciding codewords failed again and the CRC-32 of the
      // payload after the replay equals its CRC field after the replay
      good = with_entry != 0;
      foreach (h.decide[j]) if (outcome.exists(h.decide[j]) && outcome[h.decide[j]] == 2) good = 0;
      if (good) begin
        bit [31:0] s;
        bit [31:0] field;
        int crc_off;
        s = 32'hFFFFFFFF;
        for (int j = 0; j < h.len; j++) s = bnh_codec::crc32_step(s, w.v.replayed(h.off + j, w.kept, outcome));
        crc_off = h.off + ((h.len + 3) & ~3);
        for (int j = 0; j < 4; j++) field[8*j+:8] = w.v.replayed(crc_off + j, w.kept, outcome);
        good = ~s == field;
      end
      verdict_due[h.seq] = t_done;
      verdict_cnt[h.seq] = good ? CNT_HELD_RECOVERED : CNT_HELD_RELEASED;
      // A verdict that lands after the end of the burst heard waits for our answer's sections
      if (t_ir >= v.t_last) begin
        deferred[h.seq] = good ? 1 : 2;
        deferred_due[h.seq] = t_done;
        deferred_rec[h.seq] = h;
      end else if (with_entry == 0 && t_done < v.t_last) settled[h.seq] = good ? 1 : 2;
      else begin
        undecided[h.seq] = good ? 1 : 2;
        undecided_due[h.seq] = t_done;
        may_list[h.seq] = 1;
      end
      if (good) begin
        h.state = 1;
        count(CNT_HELD_RECOVERED);
        cov_recovered++;
        recovered_seqs++;
        resolved[h.seq] = 1;
      end else begin
        h.state = 2;
        count(CNT_HELD_RELEASED);
        cov_released++;
      end
      held_by_seq.delete(h.seq);
    end
    w.waiting = 0;
    w.replay_end = t_done;
    prev = w;
  endfunction

  // RECEIVER'S BURST AS SENT: ITS REQUEST SECTION
  function void check_request(bnh_parsed p, bit active);
    string tag;
    tag = $sformatf("%s request in burst %0d of side %0d", name, p.rec.index, 1 - d);
    if (!active) begin
      if (p.hdr.req_len != 0 || p.hdr.ir_count != 0)
        bnh_log::error({tag, " HARQ off"}, "req_len and ir_count zero",
                       $sformatf("%0d and %0d", p.hdr.req_len, p.hdr.ir_count));
      return;
    end

    // The ACK section and the request section show every held seq in the same state
    if (p.ack_ok && p.req != null && p.req.ok)
      foreach (p.req.first[i])
        for (int j = 0; j < p.req.count[i]; j++)
          if (p.is_resolved((p.req.first[i] + j) & 'hFFFF)) begin
            bnh_log::error({tag, " sections agree"}, $sformatf("seq %0d listed as held and unresolved in the ACK section",
                           (p.req.first[i] + j) & 'hFFFF), $sformatf("resolved in ACK base %0d end %0d beside %s",
                           p.ack_base, p.ack_end, p.req.describe()));
            break;
          end

    // Listed by our last answer, and no burst heard since
    foreach (carried[s]) begin
      undecided[s] = carried[s];
      undecided_due[s] = carried_due[s];
    end
    carried.delete();
    carried_due.delete();

    // An undecided verdict that this answer lists had not taken effect, and one that it leaves out
    // has
    foreach (undecided[s])
      if (p.req != null && p.req.ok && p.req.lists(s)) begin
        deferred[s] = undecided[s];
        deferred_due[s] = undecided_due[s];
      end else if (!settled.exists(s)) settled[s] = undecided[s];
    undecided.delete();
    undecided_due.delete();

    // Verdicts in effect: a recovered seq is acknowledged, and no such seq is listed again
    if (exact)
      foreach (settled[s]) begin
        // A released seq may have been heard and held again since
        if (held_by_seq.exists(s) && held_by_seq[s].state == 0) continue;
        if (p.req != null && p.req.ok && p.req.lists(s))
          bnh_log::error({tag, " settled seq"}, $sformatf("seq %0d, %s, not listed", s,
                         settled[s] == 1 ? "recovered" : "released"), "listed");
        else if (settled[s] == 1 && p.ack_ok && !p.is_resolved(s)) begin
          cov_recovered_unlisted++;
          bnh_log::error({tag, " recovered seq"}, $sformatf("seq %0d resolved in the ACK section", s),
                         $sformatf("unresolved in ACK base %0d end %0d", p.ack_base, p.ack_end));
        end
      end
    cov_in_time += settled.size();
    cov_held_back += deferred.size();
    foreach (settled[s]) begin
      verdict_due.delete(s);
      verdict_cnt.delete(s);
    end
    settled.delete();

    // A listed verdict was held back from the end of the burst heard, or is still in the replay,
    // which stalls while verdicts wait for our sections, so that wait is added to its bound
    foreach (deferred[s]) begin
      carried[s] = deferred[s];
      carried_due[s] = deferred_due[s] + (bnh_log::cycle - heard_end);
    end
    deferred.delete();
    deferred_due.delete();
    deferred_rec.delete();

    if (!req_due) return;
    req_due = 0;
    if (!exact) return;
    cov_requests_checked++;
    if (req_pred == null) begin
      bit only_undecided;
      only_undecided = p.req != null && p.req.ok && p.req.burst_num == req_num && p.req.blk.size() == 0;
      if (only_undecided)
        foreach (p.req.first[i])
          for (int j = 0; j < p.req.count[i]; j++) if (!may_list.exists((p.req.first[i] + j) & 'hFFFF)) only_undecided = 0;
      if (p.hdr.req_len != 0 && !only_undecided)
        bnh_log::error({tag, " empty"}, "req_len 0, nothing held", $sformatf("%0d: %s", p.hdr.req_len,
                       p.req == null ? "unparsed" : p.req.describe()));
      return;
    end
    if (p.req == null || !p.req.ok) begin
      bnh_log::error(tag, req_pred.describe(), p.hdr.req_len == 0 ? "none" : "malformed");
      return;
    end
    if (p.req.burst_num != req_pred.burst_num || p.req.blk.size() != req_pred.blk.size()) begin
      bnh_log::error({tag, " blocks"}, req_pred.describe(), p.req.describe());
      return;
    end
    foreach (req_pred.blk[i])
      if (p.req.blk[i] != req_pred.blk[i] || p.req.mask[i] != req_pred.mask[i]) begin
        bnh_log::error({tag, " blocks"}, req_pred.describe(), p.req.describe());
        return;
      end
    foreach (req_pred.first[i])
      if (!p.req.lists(req_pred.first[i])) begin
        bnh_log::error({tag, " ranges"}, $sformatf("held seq %0d listed (%s)", req_pred.first[i],
                       req_pred.describe()), p.req.describe());
        return;
      end
    foreach (p.req.first[i])
      for (int j = 0; j < p.req.count[i]; j++) begin
        int s;
        s = (p.req.first[i] + j) & 'hFFFF;
        if (!req_pred.lists(s) && !may_list.exists(s)) begin
          bnh_log::error({tag, " ranges"}, req_pred.describe(), $sformatf("%s, seq %0d not held", p.req.describe(), s));
          return;
        end
      end
  endfunction

  // SENDER: THE RECEIVER'S BURST AS HEARD, WITH ITS REQUEST
  function void on_request_view(bnh_harq_view v, bit active);
    bnh_parsed p;
    bit took;
    p = v.p;
    if (!active) return;
    took = 0;
    if (v.hdr_ok && p.req != null && p.req.ok &&
        (p.mode == 0 || int'(p.hdr.ack_len) + int'(p.hdr.req_len) <= v.nblocks * bnh_harq_geom::block_bytes(p.mode)))
      took = v.post_equal(int'(p.hdr.ack_len), int'(p.hdr.req_len));
    if (!v.hdr_ok) begin
      if (protect.size() != 0) protect.delete();
      serve_due = 0;
      return;
    end

    // Peer-held list
    protect.delete();
    if (took) foreach (p.req.first[i]) for (int j = 0; j < p.req.count[i]; j++) protect[(p.req.first[i]+j)&'hFFFF] = 1;

    // Served in the next burst when it names the last burst sent
    serve_due = 1;
    served = (took && p.req.burst_num == last_sent_num && p.req.blk.size() != 0) ? p.req : null;
  endfunction

  // SENDER'S BURST AS SENT: IR SECTION AND RESENDS
  function void check_send(bnh_parsed p, bit active);
    string tag;
    tag = $sformatf("%s IR in burst %0d of side %0d", name, p.rec.index, d);
    if (!p.ok) return;
    count(CNT_IR_SENT, p.ir.size());
    if (!active) begin
      if (p.hdr.btype != BURST_SETUP && p.hdr.btype != BURST_SETUP_ACK && p.hdr.harq)
        bnh_log::error({tag, " harq field"}, "zero outside SETUP and SETUP_ACK", "set");
      return;
    end
    if (p.hdr.btype != BURST_SETUP && p.hdr.btype != BURST_SETUP_ACK && p.hdr.harq)
      bnh_log::error({tag, " harq field"}, "zero outside SETUP and SETUP_ACK", "set");

    // Resends of seqs on the peer-held list
    foreach (p.frags[i])
      if (p.frags[i].h.ftype == FRAG_DATA && protect.exists(int'(p.frags[i].h.seq))) begin
        resends_of_listed++;
        bnh_log::error({tag, " resend"}, $sformatf("seq %0d held by the peer not resent", p.frags[i].h.seq),
                       "resent");
      end

    if (serve_due && exact) begin
      bnh_harq_entry want[$];
      int room;
      cov_ir_checked++;
      if (served != null && sent_by_num.exists(served.burst_num)) begin
        bnh_parsed n;
        int t;
        n = sent_by_num[served.burst_num];
        t = bnh_codec::mode_t_int(n.mode);
        foreach (served.blk[b])
          for (int lane = 0; lane < 16; lane++)
            if (served.mask[b][lane] && (served.blk[b] + 1) * bnh_harq_geom::block_bytes(n.mode) <= store_limit &&
                n.mode != 0 && served.blk[b] < (n.rec.beats.size() - 1) / (4 * bnh_harq_geom::depth)) begin
              bnh_harq_entry e;
              byte unsigned cw[256];
              e = new();
              e.burst_num = served.burst_num;
              e.block = served.blk[b];
              e.lane = lane;
              e.mode = n.mode;
              lane_codeword(n, served.blk[b], lane, cw);
              bnh_rs_ref::ir_values(cw, t, e.values);
              want.push_back(e);
            end
      end
      room = (int'(p.hdr.ack_len) + int'(p.hdr.req_len) + 32 <= burst_max) ?
          (burst_max - int'(p.hdr.ack_len) - int'(p.hdr.req_len) - 32) / 64 : 0;
      while (want.size() > room) void'(want.pop_back());
      if (p.ir.size() != want.size())
        bnh_log::error({tag, " count"}, $sformatf("%0d entries", want.size()), $sformatf("%0d", p.ir.size()));
      else
        foreach (want[i]) begin
          bnh_harq_entry e;
          e = p.ir[i];
          if (!e.ok || e.burst_num != want[i].burst_num || e.block != want[i].block || e.lane != want[i].lane ||
              e.mode != want[i].mode || e.values != want[i].values) begin
            bnh_log::error({tag, " entry"}, $sformatf("entry %0d: N %0d block %0d lane %0d mode %0d, values %p", i,
                           want[i].burst_num, want[i].block, want[i].lane, want[i].mode, want[i].values),
                           $sformatf("ok %0d N %0d block %0d lane %0d mode %0d, values %p", e.ok, e.burst_num, e.block,
                                     e.lane, e.mode, e.values));
            break;
          end
        end
    end
    serve_due = 0;
    served = null;
    if (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ) begin
      sent_by_num[int'(p.hdr.burst_num)] = p;
      sent_by_num.delete((int'(p.hdr.burst_num) - 4) & 'hFFFF);
      last_sent_num = int'(p.hdr.burst_num);
    end
  endfunction

  function void lane_codeword(bnh_parsed n, int blk, int lane, output byte unsigned cw[256]);
    int p_sym;
    int bpb;
    p_sym = 64 / bnh_harq_geom::depth;
    bpb = 4 * bnh_harq_geom::depth;
    for (int b = 0; b < bpb; b++)
      for (int i = 0; i < p_sym; i++) cw[b*p_sym+i] = n.rec.beats[1+blk*bpb+b][8*(lane*p_sym+i)+:8];
  endfunction

  function bit lists_held(int seq);
    return protect.exists(seq);
  endfunction

  function string cover_line();
    return $sformatf(
        "HARQ %s: held %0d recovered %0d released %0d skipped %0d, suspects kept %0d, not kept %0d, entries rejected %0d, failed again %0d, not asked for %0d, asked for by a block span alone %0d, waits without an entry %0d, requests checked %0d, IR sections checked %0d, verdicts checked in effect %0d, listed again after the wait %0d, copies %0d and SKIPs %0d met while held back%s",
        name, cov_held, cov_recovered, cov_released, cov_skipped, cov_suspect_kept, cov_not_kept,
        cov_entries_rejected, cov_failed_again, cov_not_asked, cov_span_only, cov_no_entry, cov_requests_checked, cov_ir_checked, cov_in_time, cov_held_back,
        cov_copies_held_back, cov_skips_held_back,
        exact ? "" : {", bounds only: ", why_inexact});
  endfunction
endclass

// BOTH DIRECTIONS, WITH THE RECEIVED BEATS
class bnh_harq_model;
  virtual bnh_bb_if bb[2];
  bnh_harq_dir dir[2];
  bit active;  // HARQ active in the current epoch, from the SETUP_ACK on air
  bit suspended;  // a side was reset: nothing is followed until the next SETUP_ACK
  bit setup_harq;
  int epoch = -1;

  // Beats as the receiver of each side got them
  bit [511:0] cap[2][$];
  longint cap_t[2][$];
  longint cap_first[2];
  bit in_reset[2];
  bit cap_open[2];
  bnh_harq_view ready_q[2][$];  // closed captures
  bnh_parsed sent_q[2][$];  // bursts as sent, by transmitter, waiting for their capture

  function new(virtual bnh_bb_if a, virtual bnh_bb_if b, int buf_bytes, int irs_depth, int num_classes);
    bb[0] = a;
    bb[1] = b;
    bnh_harq_geom::build(irs_depth);
    dir[0] = new(0, buf_bytes, num_classes);
    dir[1] = new(1, buf_bytes, num_classes);
  endfunction

  function void set_burst_max(int n);
    dir[0].burst_max = n;
    dir[1].burst_max = n;
  endfunction

  // Each clk edge, before the channel drives the next beat
  function void tick();
    for (int r = 0; r < 2; r++) begin
      if (!bb[r].rst_n) begin
        cap_open[r] = 0;
        in_reset[r] = 1;
        continue;
      end
      if (in_reset[r]) begin
        // Side r receives direction 1 - r
        dir[1-r].rst_rise = bnh_log::cycle;
        in_reset[r] = 0;
      end
      if (bb[r].rx_valid) begin
        if (bb[r].rx_first) begin
          if (cap_open[r]) close(r);
          cap[r].delete();
          cap_t[r].delete();
          cap_first[r] = bnh_log::cycle;
          cap_open[r] = 1;
        end
        if (cap_open[r]) begin
          cap[r].push_back(bb[r].rx_data);
          cap_t[r].push_back(bnh_log::cycle);
          if (bb[r].rx_last) close(r);
        end
      end
    end
    pair();
  endfunction

  function void close(int r);
    bnh_harq_view v;
    v = new();
    v.rx = cap[r];
    v.t_beat = cap_t[r];
    v.t_first = cap_first[r];
    v.t_last = bnh_log::cycle;
    ready_q[r].push_back(v);
    cap_open[r] = 0;
  endfunction

  // A burst as sent, from the environment
  function void on_sent(bnh_parsed p);
    int s;
    s = p.rec.side;
    if (!p.ok) return;
    if (p.hdr.btype == BURST_SETUP || p.hdr.btype == BURST_SETUP_ACK) begin
      if (int'(p.hdr.epoch) != epoch || p.hdr.btype == BURST_SETUP_ACK) begin
        dir[0].flush();
        dir[1].flush();
      end
      epoch = int'(p.hdr.epoch);
      if (p.hdr.btype == BURST_SETUP) begin
        setup_harq = p.hdr.harq;
        active = 0;
      end
      if (p.hdr.btype == BURST_SETUP_ACK) begin
        if (p.hdr.harq && !setup_harq)
          bnh_log::error("HARQ SETUP_ACK", "harq clear when the SETUP's was clear", "set");
        active = p.hdr.harq;
        suspended = 0;
      end
    end
    if (suspended) return;
    dir[1-s].check_request(p, active && int'(p.hdr.epoch) == epoch);
    dir[s].check_send(p, active && int'(p.hdr.epoch) == epoch);
    // A burst lost whole, or heard while the receiver was in reset, leaves no capture
    if (!p.rec.dropped && !p.rec.rx_reset) sent_q[s].push_back(p);
  endfunction

  // Joins each capture to its burst as sent
  function void pair();
    if (suspended) begin
      for (int s = 0; s < 2; s++) begin
        sent_q[s].delete();
        ready_q[s].delete();
      end
      return;
    end
    for (int s = 0; s < 2; s++)
      while (sent_q[s].size() != 0 && ready_q[1-s].size() != 0) begin
        bnh_parsed p;
        bnh_harq_view v;
        bnh_harq_view views[$];
        bit whole;
        p = sent_q[s][0];
        // The first beats alone, then a clean copy of the whole burst: two bursts heard
        if (p.rec.copied && ready_q[1-s].size() < 2) break;
        void'(sent_q[s].pop_front());
        views.push_back(ready_q[1-s].pop_front());
        if (p.rec.copied) views.push_back(ready_q[1-s].pop_front());
        v = views[0];
        whole = v != null;
        if (whole) whole = v.rx.size() != 0;
        if (whole) whole = v.rx[0] == p.rec.hdr_seen && !p.rec.cut && !p.rec.rx_reset &&
            p.rec.prefix == null && !p.rec.replayed && !p.rec.cut_by_hdr;
        // Each step on its own, so that no simulator reads the second view unless it exists
        if (p.rec.copied) begin
          bnh_harq_view copy;
          whole = whole && p.rec.rx_beats >= 1 && p.rec.rx_last_early && v.rx.size() == p.rec.rx_beats;
          copy = (views.size() > 1) ? views[1] : null;
          if (copy == null) whole = 0;
          else if (whole) whole = copy.rx.size() == p.rec.beats.size() && copy.rx.size() != 0 &&
              copy.rx[0] == p.rec.beats[0];
        end else whole = whole && p.rec.rx_beats < 0;
        if (!whole) begin
          if (active) begin
            dir[s].inexact($sformatf("burst %0d of side %0d not heard whole", p.rec.index, s));
            dir[1-s].inexact($sformatf("burst %0d of side %0d not heard whole", p.rec.index, s));
          end
          sent_q[s].delete();
          ready_q[1-s].delete();
          break;
        end
        foreach (views[i]) begin
          v = views[i];
          v.p = p;
          v.clean_copy = i == 1;
          v.decode();
          if (suspended || !active || int'(p.hdr.epoch) != epoch) continue;
          dir[s].on_data_view(v, 1);
          dir[1-s].on_request_view(v, 1);
        end
      end
  endfunction

  // A reset of one clk domain alone clears that side's counters
  function void side_reset(int side);
    for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) begin
      if (i == CNT_IR_SENT) begin
        dir[side].lo[i] = 0;
        dir[side].hi[i] = 0;
      end else begin
        dir[1-side].lo[i] = 0;
        dir[1-side].hi[i] = 0;
      end
    end
    cap_open[side] = 0;
    suspended = 1;
    dir[0].inexact($sformatf("side %0d reset", side));
    dir[1].inexact($sformatf("side %0d reset", side));
    dir[0].flush();
    dir[1].flush();
    sent_q[0].delete();
    sent_q[1].delete();
    ready_q[0].delete();
    ready_q[1].delete();
  endfunction

  // Counters 36 to 44 of each side against the bounds
  function void check_counters(bnh_apb_agent apb[2], bit verbose = 1);
    for (int s = 0; s < 2; s++)
      for (int i = CNT_CW_KEPT; i <= CNT_CW_FAILED_AGAIN; i++) begin
        bnh_harq_dir m;
        longint seen;
        m = (i == CNT_IR_SENT) ? dir[s] : dir[1-s];
        seen = apb[s].cnt[i];
        if (seen < m.lo[i] || seen > m.hi[i])
          bnh_log::error($sformatf("side %0d HARQ counter %0d", s, i),
                         m.lo[i] == m.hi[i] ? $sformatf("%0d", m.lo[i]) : $sformatf("%0d to %0d", m.lo[i], m.hi[i]),
                         $sformatf("%0d", seen));
        else if (verbose && m.lo[i] != m.hi[i])
          bnh_log::info($sformatf("side %0d HARQ counter %0d: %0d within %0d to %0d", s, i, seen, m.lo[i], m.hi[i]));
      end
  endfunction

  function longint predicted(int side, int i);
    return (i == CNT_IR_SENT) ? dir[side].lo[i] : dir[1-side].lo[i];
  endfunction
endclass

// DIRECTED ERRORS FOR HARQ
// Symbol errors in chosen codewords of the next burst that matches. A target names a region byte
// from the start of a section (0 region, 1 request section, 2 IR section, 3 first slot) or, with
// kind 4, a codeword key (block * 16 + lane). Its codeword gets nerr symbol errors, the byte itself
// first with flip when flip is non-zero.
class bnh_harq_hook extends bnh_beat_hook;
  int kind[$];
  int offset[$];
  int nerr[$];
  byte unsigned flip[$];
  bit armed;
  int want_mode = -1;
  bit need_ir;
  bit need_req;
  int repeat_bursts;  // further bursts that get the same targets
  byte unsigned map[int];  // key * 256 + slot to the value added
  bit on_burst;
  longint hits;
  int applied;
  int missed;  // targets with no byte to hit
  bnh_burst_rec last_rec;

  function new(int irs_depth);
    super.new(irs_depth);
    bnh_harq_geom::build(irs_depth);
  endfunction

  function void clear();
    kind.delete();
    offset.delete();
    nerr.delete();
    flip.delete();
    armed = 0;
    want_mode = -1;
    need_ir = 0;
    need_req = 0;
    repeat_bursts = 0;
  endfunction

  function void add(int k, int off, int n, byte unsigned f = 0);
    kind.push_back(k);
    offset.push_back(off);
    nerr.push_back(n);
    flip.push_back(f);
  endfunction

  function void place(int key, int slot, byte unsigned v);
    if (v == 0) v = 8'($urandom_range(255, 1));
    map[key*256+slot] = v;
  endfunction

  function void resolve(burst_hdr_t h);
    int mode;
    mode = int'(h.mode);
    map.delete();
    foreach (kind[i]) begin
      int key;
      int beat;
      int pos;
      int slot;
      int placed;
      int base;
      case (kind[i])
        1: base = int'(h.ack_len);
        2: base = int'(h.ack_len) + int'(h.req_len);
        3: base = int'(h.ack_len) + int'(h.req_len) + 64 * int'(h.ir_count);
        default: base = 0;
      endcase
      if (kind[i] == 5) begin
        // A request byte in a codeword that holds no byte of the ACK section
        bit ack_keys[int];
        int found;
        found = -1;
        for (int j = 0; j < int'(h.ack_len); j++) begin
          bnh_harq_geom::locate(mode, j, key, beat, pos, slot);
          ack_keys[key] = 1;
        end
        for (int j = int'(h.ack_len); j < int'(h.ack_len) + int'(h.req_len) && found < 0; j++) begin
          bnh_harq_geom::locate(mode, j, key, beat, pos, slot);
          if (!ack_keys.exists(key)) found = j;
        end
        if (found < 0) begin
          missed++;
          continue;
        end
        bnh_harq_geom::locate(mode, found, key, beat, pos, slot);
      end else if (kind[i] == 4) begin
        key = offset[i];
        slot = $urandom_range(255, 1);
      end else bnh_harq_geom::locate(mode, base + offset[i], key, beat, pos, slot);
      place(key, slot, flip[i]);
      placed = 1;
      while (placed < nerr[i]) begin
        int sl;
        sl = $urandom_range(255, 1);
        if (!map.exists(key * 256 + sl)) begin
          place(key, sl, 0);
          placed++;
        end
      end
    end
  endfunction

  virtual function void on_beat(bnh_burst_rec r, int beat_no, bit [511:0] d, inout bit [511:0] e);
    if (beat_no == 0) begin
      bit [103:0] f;
      burst_hdr_t h;
      on_burst = 0;
      if (!armed || !bnh_codec::hdr_decode_clean(d[255:0], f)) return;
      h = burst_hdr_t'(f);
      if (h.btype != BURST_DATA || h.mode == MODE_OFF || (want_mode >= 0 && int'(h.mode) != want_mode) ||
          (need_ir && h.ir_count == 0) || (need_req && h.req_len == 0))
        return;
      resolve(h);
      on_burst = 1;
      applied++;
      last_rec = r;
      if (repeat_bursts > 0) repeat_bursts--;
      else armed = 0;
      return;
    end
    if (!on_burst) return;
    begin
      int p;
      int bpb;
      int blk;
      int bb;
      p = 64 / bnh_harq_geom::depth;
      bpb = 4 * bnh_harq_geom::depth;
      blk = (beat_no - 1) / bpb;
      bb = (beat_no - 1) % bpb;
      for (int i = 0; i < 64; i++) begin
        int k;
        k = (blk * 16 + i / p) * 256 + bb * p + i % p;
        if (map.exists(k)) begin
          e[8*i+:8] = e[8*i+:8] ^ map[k];
          hits++;
        end
      end
    end
  endfunction
endclass
