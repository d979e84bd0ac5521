typedef class bnh_harq_request;
typedef class bnh_harq_entry;
typedef class bnh_harq_fmt;

// FRAGMENT SLOT OF A BURST
class bnh_frag;
  frag_hdr_t h;
  int off;  // region offset of the header
  int slot_end;  // region offset after the slot
  bit [31:0] crc;  // payload CRC as sent
endclass

// BURST AS SENT, WITH ITS RECEPTION OUTLOOK
class bnh_parsed;
  bnh_burst_rec rec;
  bit ok;  // header and region parsed
  burst_hdr_t hdr;
  int mode;
  byte unsigned region[$];
  int block_bytes;  // region bytes per IRS block (4096 with FEC off)
  bit ack_ok;
  int ack_base;
  int ack_end;
  int ack_form;
  bit [19:0] freed[4];
  int cap[4];
  bit ack_bits[$];  // seq ack_base + i resolved
  bnh_frag frags[$];
  int used;  // ACK section and fragment slots
  bit hdr_sure;  // the receiver surely decodes the header
  bit hdr_lost;  // the receiver surely loses the header
  int clean_blocks;  // leading blocks whose codewords all carry at most t errors
  longint metric_x256;
  int first_err_off;  // region offset of the first byte in error, FEC off  // symbol errors per codeword, failed ones as t+1, times 256
  bit ack_possible;  // the ACK section may have arrived
  bnh_harq_request req;  // request section, null when req_len is zero
  bnh_harq_entry ir[$];  // IR section
  int frag_start;  // region offset of the first fragment slot

  function bit has_frags();
    return frags.size() != 0;
  endfunction

  // Region bytes [0, upto) surely arrive intact
  function bit sure_upto(int upto);
    if (!hdr_sure) return 0;
    if (mode == 0) return upto <= first_err_off;
    return (upto - 1) / block_bytes < clean_blocks;
  endfunction

  function bit possible();
    return !rec.dropped && !hdr_lost && !rec.rx_reset;
  endfunction

  function bit is_resolved(int seq);
    int i;
    if (!ack_ok) return 0;
    if (seq_before(seq, ack_base)) return 1;
    i = seq_diff(seq, ack_base);
    return i < ack_bits.size() && ack_bits[i];
  endfunction
endclass

// BURST PARSER AND FORMAT CHECKS
class bnh_parser;
  int irs_depth;
  int num_classes;
  bit check_parity = 1;
  int burst_max = 'h100000;
  longint parity_blocks;

  function new(int irs_depth, int num_classes);
    this.irs_depth = irs_depth;
    this.num_classes = num_classes;
  endfunction

  function string who(bnh_parsed p);
    return $sformatf("burst %0d of side %0d", p.rec.index, p.rec.side);
  endfunction

  function int le16(bnh_parsed p, int o);
    return int'(p.region[o]) | (int'(p.region[o+1]) << 8);
  endfunction

  function bit [31:0] le32(bnh_parsed p, int o);
    return {p.region[o+3], p.region[o+2], p.region[o+1], p.region[o]};
  endfunction

  function bit [31:0] crc_range(bnh_parsed p, int o, int n);
    bit [31:0] s;
    s = 32'hFFFFFFFF;
    for (int i = o; i < o + n; i++) s = bnh_codec::crc32_step(s, p.region[i]);
    return ~s;
  endfunction

  function bit zero_range(bnh_parsed p, int o, int n, string what);
    for (int i = o; i < o + n; i++)
      if (p.region[i] != 0) begin
        bnh_log::error({who(p), " ", what}, "zero fill", $sformatf("byte %0d = %02h", i, p.region[i]));
        return 0;
      end
    return 1;
  endfunction

  // Coded beats to region bytes, checking pads and parity
  function bit unframe(bnh_parsed p);
    int nb;
    int bpb;
    int sym;
    int k;
    nb = p.rec.beats.size() - 1;
    if (p.mode == 0) begin
      p.block_bytes = 4096;
      for (int b = 1; b <= nb; b++)
        for (int i = 0; i < 64; i++) p.region.push_back(p.rec.beats[b][8*i+:8]);
      return 1;
    end
    bpb = 4 * irs_depth;
    sym = 64 / irs_depth;
    k = bnh_codec::mode_k_int(p.mode);
    p.block_bytes = irs_depth * k;
    if (p.rec.cut) nb = nb - nb % bpb;
    else if (nb == 0 || nb % bpb != 0) begin
      bnh_log::error({who(p), " blocks"}, $sformatf("a multiple of %0d coded beats", bpb),
                     $sformatf("%0d beats", nb));
      return 0;
    end
    for (int blk = 0; blk < nb / bpb; blk++) begin
      byte unsigned cw[16][256];
      for (int b = 0; b < bpb; b++) begin
        bit [511:0] d;
        d = p.rec.beats[1+blk*bpb+b];
        for (int i = 0; i < 64; i++) begin
          int lane;
          int slot;
          lane = i / sym;
          slot = b * sym + i % sym;
          cw[lane][slot] = d[8*i+:8];
          if (slot >= 1 && slot <= k) p.region.push_back(d[8*i+:8]);
        end
      end
      for (int lane = 0; lane < irs_depth; lane++) begin
        if (cw[lane][0] != 0)
          bnh_log::error({who(p), " pad"}, "slot 0 zero", $sformatf("block %0d lane %0d: %02h",
                                                                   blk, lane, cw[lane][0]));
        if (check_parity) begin
          byte unsigned data[];
          byte unsigned par[];
          data = new[k];
          for (int s = 0; s < k; s++) data[s] = cw[lane][1+s];
          bnh_codec::rs_parity(p.mode, data, par);
          parity_blocks++;
          for (int s = 0; s < 255 - k; s++)
            if (par[s] != cw[lane][k+1+s]) begin
              bnh_log::error({who(p), " parity"}, $sformatf("%02h", par[s]), $sformatf(
                             "%02h at block %0d lane %0d slot %0d", cw[lane][k+1+s], blk, lane, k + 1 + s));
              break;
            end
        end
      end
    end
    return 1;
  endfunction

  function void parse_ack(bnh_parsed p);
    int len;
    int body;
    int span;
    int runs;
    int bitmap_body;
    bit [31:0] crc;
    len = int'(p.hdr.ack_len);
    p.ack_ok = 0;
    if (p.rec.cut && len > p.region.size()) return;
    if (len < 44 || len % 4 != 0 || len > p.region.size()) begin
      bnh_log::error({who(p), " ack_len"}, "multiple of four, at least 44, inside the region",
                     $sformatf("%0d", len));
      return;
    end
    p.ack_base = le16(p, 0);
    p.ack_end = le16(p, 2);
    p.ack_form = p.region[4];
    body = le16(p, 6);
    if (p.region[5] != 0) bnh_log::error({who(p), " ack"}, "byte 5 zero", $sformatf("%02h", p.region[5]));
    if (40 + body + 4 != len) begin
      bnh_log::error({who(p), " ack"}, $sformatf("body length %0d", len - 44), $sformatf("%0d", body));
      return;
    end
    crc = crc_range(p, 0, 40 + body);
    if (crc != le32(p, 40 + body)) begin
      bnh_log::error({who(p), " ack crc"}, $sformatf("%08h", crc), $sformatf("%08h", le32(p, 40 + body)));
      return;
    end
    for (int c = 0; c < 4; c++) begin
      bit [31:0] w;
      w = le32(p, 8 + 4 * c);
      if (w[31:20] != 0) bnh_log::error({who(p), " ack freed"}, "bits 31:20 zero", $sformatf("%08h", w));
      p.freed[c] = w[19:0];
      p.cap[c] = int'(le32(p, 24 + 4 * c));
    end

    span = seq_diff(p.ack_end, p.ack_base);
    if (span >= 'h8000) begin
      bnh_log::error({who(p), " ack"}, "end after base", $sformatf("base %0d end %0d", p.ack_base, p.ack_end));
      return;
    end
    p.ack_bits.delete();
    for (int i = 0; i < span; i++) p.ack_bits.push_back(1'b1);
    bitmap_body = 4 * ((span + 31) / 32);

    case (p.ack_form)
      0: begin
        if (span != 0 || body != 0)
          bnh_log::error({who(p), " ack ALL"}, "base equal to end, no body",
                         $sformatf("span %0d body %0d", span, body));
      end
      1: begin
        if (body != bitmap_body)
          bnh_log::error({who(p), " ack BITMAP"}, $sformatf("body %0d", bitmap_body), $sformatf("%0d", body));
        for (int i = 0; i < 8 * body; i++) begin
          bit v;
          v = p.region[40+i/8][i%8];
          if (i < span) p.ack_bits[i] = v;
          else if (v) begin
            bnh_log::error({who(p), " ack BITMAP"}, "zero bits past end", $sformatf("bit %0d", i));
            break;
          end
        end
      end
      2: begin
        int prev_end;
        prev_end = -1;
        for (int r = 0; r < body / 4; r++) begin
          int o;
          int n;
          o = le16(p, 40 + 4 * r);
          n = le16(p, 42 + 4 * r);
          if (n == 0 || o <= prev_end || o + n > span) begin
            bnh_log::error({who(p), " ack RANGES"}, "ascending, separate runs inside [base, end)",
                           $sformatf("range %0d offset %0d length %0d", r, o, n));
            break;
          end
          for (int i = o; i < o + n; i++) p.ack_bits[i] = 0;
          prev_end = o + n;
        end
        if (body >= bitmap_body)
          bnh_log::error({who(p), " ack form"}, $sformatf("BITMAP (%0d bytes)", bitmap_body),
                         $sformatf("RANGES of %0d bytes", body));
      end
      default: begin
        bnh_log::error({who(p), " ack form"}, "0, 1 or 2", $sformatf("%0d", p.ack_form));
        return;
      end
    endcase

    // Base is unresolved and end - 1 resolved
    if (span != 0 && (p.ack_bits[0] || !p.ack_bits[span-1]))
      bnh_log::error({who(p), " ack edges"}, "seq base missing and seq end-1 resolved",
                     $sformatf("bit0 %0d bit%0d %0d", p.ack_bits[0], span - 1, p.ack_bits[span-1]));
    if (p.ack_form == 1) begin
      runs = 0;
      for (int i = 0; i < span; i++) if (!p.ack_bits[i] && (i == 0 || p.ack_bits[i-1])) runs++;
      if (4 * runs < bitmap_body)
        bnh_log::error({who(p), " ack form"}, $sformatf("RANGES (%0d bytes)", 4 * runs),
                       $sformatf("BITMAP of %0d bytes", bitmap_body));
    end
    p.ack_ok = 1;
  endfunction

  // Request and IR sections between the ACK section and the first slot
  function void parse_harq(bnh_parsed p);
    string why;
    int off;
    off = int'(p.hdr.ack_len);
    p.frag_start = off + int'(p.hdr.req_len) + 64 * int'(p.hdr.ir_count);
    if (p.hdr.btype != BURST_SETUP && p.hdr.btype != BURST_SETUP_ACK && p.hdr.harq)
      bnh_log::error({who(p), " header"}, "harq zero in DATA and ACK_REQ", "set");
    if (p.hdr.req_len != 0) begin
      p.req = bnh_harq_fmt::request(p, off, int'(p.hdr.req_len), why);
      if (!p.req.ok && !p.rec.cut)
        bnh_log::error({who(p), " request section"}, "well formed with its CRC-32", why);
    end
    off += int'(p.hdr.req_len);
    for (int i = 0; i < int'(p.hdr.ir_count); i++) begin
      bnh_harq_entry e;
      if (off + 64 > p.region.size()) break;
      e = bnh_harq_fmt::entry(p, off, why);
      if (!e.ok)
        bnh_log::error({who(p), " IR entry"}, $sformatf("entry %0d well formed", i), why);
      p.ir.push_back(e);
      off += 64;
    end
  endfunction

  function void parse_frags(bnh_parsed p);
    int off;
    off = p.frag_start;
    forever begin
      bit [255:0] blk;
      bit [103:0] f;
      bnh_frag fr;
      if (off + 32 > p.region.size()) begin
        if (!p.rec.cut)
          bnh_log::error({who(p), " END"}, "END header inside the region", $sformatf("offset %0d", off));
        return;
      end
      for (int i = 0; i < 32; i++) blk[8*i+:8] = p.region[off+i];
      if (!bnh_codec::hdr_decode_clean(blk, f)) begin
        bnh_log::error({who(p), " fragment header"}, "a header code block",
                       $sformatf("garbage at offset %0d", off));
        return;
      end
      fr = new();
      fr.h = frag_hdr_t'(f);
      fr.off = off;
      if (fr.h.spare != 0)
        bnh_log::error({who(p), " fragment header"}, "spare zero", $sformatf("%h", fr.h.spare));
      case (fr.h.ftype)
        FRAG_END: begin
          if (f[103:2] != 0)
            bnh_log::error({who(p), " END"}, "zero fields", $sformatf("%h", f));
          p.used = off;
          off += 32;
          void'(zero_range(p, off, p.region.size() - off, "fill after END"));
          if (p.region.size() - off >= p.block_bytes)
            bnh_log::error({who(p), " fill"}, "fill within the last block",
                           $sformatf("%0d bytes after END", p.region.size() - off));
          return;
        end
        FRAG_DATA: begin
          int len;
          int padded;
          len = int'(fr.h.len_m1) + 1;
          padded = (len + 3) & ~3;
          if (off + 32 + padded + 4 > p.region.size()) begin
            if (!p.rec.cut)
              bnh_log::error({who(p), " fragment"}, "slot inside the region", $sformatf("offset %0d", off));
            return;
          end
          if (int'(fr.h.cls) >= num_classes)
            bnh_log::error({who(p), " fragment class"}, $sformatf("below %0d", num_classes),
                           $sformatf("%0d", fr.h.cls));
          if (fr.h.ffo_valid && int'(fr.h.ffo) >= len)
            bnh_log::error({who(p), " fragment ffo"}, "delimiter start inside the payload",
                           $sformatf("ffo %0d len %0d", fr.h.ffo, len));
          fr.crc = crc_range(p, off + 32, len);
          if (fr.crc != le32(p, off + 32 + padded))
            bnh_log::error({who(p), " fragment crc"}, $sformatf("%08h", fr.crc),
                           $sformatf("%08h seq %0d", le32(p, off + 32 + padded), fr.h.seq));
          void'(zero_range(p, off + 32 + len, padded - len, "payload pad"));
          fr.slot_end = off + int'(slot_bytes(fr.h.len_m1));
          if (fr.slot_end > p.region.size()) begin
            if (!p.rec.cut)
              bnh_log::error({who(p), " fragment"}, "slot inside the region", $sformatf("offset %0d", off));
            else p.frags.push_back(fr);
            return;
          end
          void'(zero_range(p, off + 36 + padded, fr.slot_end - off - 36 - padded, "slot fill"));
        end
        FRAG_SKIP: begin
          fr.slot_end = off + 288;
          if (fr.slot_end > p.region.size()) begin
            if (!p.rec.cut)
              bnh_log::error({who(p), " SKIP"}, "slot inside the region", $sformatf("offset %0d", off));
            else p.frags.push_back(fr);
            return;
          end
          void'(zero_range(p, off + 32, 256, "SKIP fill"));
        end
        default: begin
          bnh_log::error({who(p), " fragment type"}, "DATA, SKIP or END", "3");
          return;
        end
      endcase
      p.frags.push_back(fr);
      off = fr.slot_end;
    end
  endfunction

  // What the receiver surely gets, from the errors the channel put in
  function void outlook(bnh_parsed p);
    int worst[2];
    int bad_block;
    int lane_err[int];
    bnh_burst_rec r;
    r = p.rec;
    for (int c = 0; c < 2; c++)
      worst[c] = bnh_codec::hdr_worst_word_errors(r.beats[0][256*c+:256], r.hdr_seen[256*c+:256]);
    p.hdr_sure = !r.dropped && !r.cut && !r.rx_reset && (worst[0] <= 3 || worst[1] <= 3);
    p.hdr_lost = r.dropped || r.hdr_corrupted;

    bad_block = 1 << 30;
    p.first_err_off = 1 << 30;
    foreach (r.err_pos[n]) begin
      int beat;
      int byte_no;
      int blk;
      beat = r.err_pos[n] / 64;
      byte_no = r.err_pos[n] % 64;
      if (beat == 0) continue;
      blk = (beat - 1) / (4 * irs_depth);
      if (p.mode == 0) begin
        blk = (beat - 1) / 64;
        if (blk < bad_block) bad_block = blk;
        if ((beat - 1) * 64 + byte_no < p.first_err_off) p.first_err_off = (beat - 1) * 64 + byte_no;
      end else begin
        int sym;
        int slot;
        int key;
        sym = 64 / irs_depth;
        slot = ((beat - 1) % (4 * irs_depth)) * sym + byte_no % sym;
        if (slot == 0) continue;
        key = blk * 16 + byte_no / sym;
        if (!lane_err.exists(key)) lane_err[key] = 0;
        lane_err[key]++;
        if (lane_err[key] > bnh_codec::mode_t_int(p.mode) && blk < bad_block) bad_block = blk;
      end
    end
    p.clean_blocks = bad_block;
    if (p.mode != 0 && p.region.size() != 0) begin
      longint sum;
      longint cws;
      int t;
      t = bnh_codec::mode_t_int(p.mode);
      sum = 0;
      foreach (lane_err[key]) sum += (lane_err[key] > t) ? t + 1 : lane_err[key];
      cws = longint'(p.region.size() / p.block_bytes) * irs_depth;
      p.metric_x256 = sum * 256 / cws;
    end
    p.ack_possible = p.possible() && r.killed_block != 0;
  endfunction

  function bnh_parsed parse(bnh_burst_rec r);
    bnh_parsed p;
    bit [103:0] f;
    p = new();
    p.rec = r;
    p.ok = 0;
    if (r.beats.size() == 0) return p;
    if (!bnh_codec::hdr_decode_clean(r.beats[0][255:0], f)) begin
      bnh_log::error({who(p), " header"}, "header code block", $sformatf("%h", r.beats[0][255:0]));
      return p;
    end
    if (r.beats[0][511:256] != r.beats[0][255:0])
      bnh_log::error({who(p), " header"}, "two equal copies", "copies differ");
    p.hdr = burst_hdr_t'(f);
    p.mode = int'(p.hdr.mode);
    if (p.hdr.spare != 0) bnh_log::error({who(p), " header"}, "spare zero", $sformatf("%h", p.hdr.spare));
    if (!unframe(p)) return p;
    parse_ack(p);
    if (!p.ack_ok) begin
      // A burst cut off before its ACK section ended carries nothing usable
      if (r.cut) begin
        p.ok = 1;
        outlook(p);
      end
      return p;
    end
    parse_harq(p);
    parse_frags(p);
    if (r.cut) begin
      outlook(p);
      p.ok = 1;
      return p;
    end
    if (!p.has_frags() && p.mode != int'(MODE_RS223))
      bnh_log::error({who(p), " mode"}, "RS(255,223) without fragments", $sformatf("mode %0d", p.mode));
    if (p.has_frags() && p.used + 32 > burst_max)
      bnh_log::error({who(p), " burst_max"}, $sformatf("ACK section, slots and END within %0d bytes", burst_max),
                     $sformatf("%0d bytes", p.used + 32));
    if (!p.has_frags() && p.hdr.req_len == 0 && p.hdr.ir_count == 0 && p.region.size() > p.block_bytes)
      bnh_log::error({who(p), " blocks"}, "one IRS block without fragments",
                     $sformatf("%0d region bytes", p.region.size()));
    outlook(p);
    p.ok = 1;
    return p;
  endfunction
endclass

// ARQ STATE OF ONE DIRECTION
class bnh_sent_frag;
  frag_hdr_t h;
  bit [31:0] crc;
  bit skipped;
  longint stream_start;  // class stream offset of the payload, -1 unknown
endclass

// Class stream extent of one client frame, delimiter included
class bnh_frame_span;
  longint first;
  longint last;  // one past
  bnh_frame frame;
endclass

class bnh_arq_dir;
  int dir;  // sending side
  string name;
  int window;
  int num_classes;
  int fixed_mode = -1;  // -1 adaptive
  int mode_alt = -1;  // a second mode allowed while a FEC write lands, -1 none
  int frag_max = 4096;

  // Link
  bit active;
  int epoch;
  bit peer_joined;  // the receiver has answered in this epoch

  // Sender
  int next_seq;
  int class_seq_next[4];
  longint reserved[4];
  bit brk_due[4];
  bnh_sent_frag sent[int];
  int burst_num;
  bit burst_num_valid;

  // Receiver as seen in its ACK sections
  bit possibly[int];
  bit sure[int];
  bit resolved[int];  // seqs at or after base
  int base;
  longint freed_abs[4];
  bit [19:0] freed_last[4];
  int cap[4];
  int cap_epoch;
  bit cap_possible;

  // Mode the receiver last requested, when the sender surely heard it; -1 unknown
  int req_mode_heard;
  int modes_checked;

  // Adaptation rows (enter_above, 8.8) and the lowest mode the receiver may request next
  int enter_above[4] = '{0, 64, 256, 768};
  int la_floor;
  int la_prev_req;
  int la_checked;

  // What the sender surely took from the last ACK it heard
  bit proc_valid;
  bnh_parsed proc;
  bit missing[int];

  // Class byte streams as the ingress ports took them, checked against new fragments
  bit stream_check = 1;
  int max_frame = 9216;
  byte unsigned exp_stream[4][$];
  longint stream_pos[4];  // stream offset of exp_stream[c][0]
  longint delim_at[4][$];  // stream offsets of delimiters not yet passed
  longint stream_checked;
  bit trace;

  longint new_frags;
  longint new_bytes[4];
  longint resent;
  longint skips;
  longint acks_checked;
  longint sure_checked;
  longint obligations_checked;

  // Directed checks, off unless a test sets them
  bnh_scoreboard sb;  // frames of doomed or skipped fragments are marked as allowed to be lost
  bit doomed[int];  // seqs the channel will never let through
  bit strict_resend;  // every resend follows an ACK that may have shown it missing
  bit room_check;  // every missing seq goes in the next burst that has room for it
  int burst_max = 'h100000;
  bit may_owe[int];
  bnh_frame_span spans[4][$];
  longint room_checked;
  longint resends_justified;

  // COVER POINTS
  longint cov_form[3];  // ACK sections by form
  int cov_ranges_max;  // most ranges in one section
  int last_ranges;
  int last_form = -1;
  longint cov_ack_burst_lost;  // receiver bursts with an ACK section lost whole
  longint cov_wrap_hole;  // accepted ACK missing seqs on both sides of 65535 to 0
  longint cov_wrap_skip;  // SKIP of a seq before the wrap sent after next_seq wrapped
  longint cov_wrap_base;  // ACK base moved across the wrap
  longint cov_mode_hdr[2];  // new mode announced by a header with one or both copies spoilt
  longint cov_req_hdr[2];  // new request carried by a header with one or both copies spoilt
  longint cov_span_kill;  // fragment crossing into a destroyed IRS block
  longint cov_store_full;  // hole with its class's receive capacity used up behind it
  longint cov_skip_full;  // SKIP of such a hole
  longint cov_credit_resumed;  // new fragment of that class after the SKIP
  longint cov_skip_resent;  // SKIP of one seq sent more than once
  longint cov_carried;  // missing seqs left for a later burst for lack of room
  int resend_count[int];
  int last_data_mode = -1;
  int last_req = -1;
  bit full_behind[int];
  bit resume_due[4];
  int skip_count[int];

  function new(int dir, int window, int num_classes);
    this.dir = dir;
    this.window = window;
    this.num_classes = num_classes;
    name = dir == 0 ? "A->B" : "B->A";
    cap_epoch = -1;
  endfunction

  function void reset(int new_epoch);
    if (link_track) link_close();
    link_drop_done = 0;
    heard_valid = 0;
    active = 1;
    epoch = new_epoch;
    peer_joined = 0;
    next_seq = 0;
    for (int c = 0; c < 4; c++) begin
      class_seq_next[c] = 0;
      reserved[c] = 0;
      brk_due[c] = 1;
      freed_abs[c] = 0;
      freed_last[c] = 0;
    end
    sent.delete();
    possibly.delete();
    sure.delete();
    resolved.delete();
    missing.delete();
    base = 0;
    burst_num_valid = 0;
    proc_valid = 0;
    req_mode_heard = -1;
    la_floor = -1;
    la_prev_req = -1;
    may_owe.delete();
    full_behind.delete();
    skip_count.delete();
    last_data_mode = -1;
    last_req = -1;
    resend_count.delete();
    for (int c = 0; c < 4; c++) resume_due[c] = 0;
  endfunction

  // LINK-DOWN ACCOUNTING
  // Every new fragment of the epoch is kept by its class stream range. When the next epoch starts,
  // both ends have passed their link-down, so the frames with a byte in one of them that were not
  // yet delivered are the frames in flight. Any other frame must survive the link-down.
  bit link_track;
  int link_margin = 32768;  // egress bytes that may sit past the delivery pointer at a flush
  int link_cls[$];
  longint link_first[$];
  int link_len[$];
  int link_seq[$];
  longint link_sent_frags[4];  // new fragments of every epoch, by class
  longint link_held[4];  // fragments the receiver surely held at a link-down, by class
  longint link_epochs_closed;
  longint link_frames_marked;
  bit link_untracked;  // a fragment whose stream offset was unknown

  // Sent fragments the sender drops at its link-down, by class: new fragments of the epoch that no
  // ACK section it took resolved, less those whose SKIP went out, whose chains went back at expiry.
  // A test calls link_drop_count once the sender can take no further section of the epoch, else it
  // runs when the next epoch starts.
  longint link_dropped[4];
  bit link_drop_done;  // counted for this epoch
  bit link_drop_unsure;  // a section the sender may or may not have taken
  bit heard_valid;
  bnh_parsed heard;  // last section the sender surely took

  function void link_drop_count();
    if (link_drop_done) return;
    link_drop_done = 1;
    foreach (link_seq[i]) begin
      if (heard_valid && heard.is_resolved(link_seq[i])) continue;
      if (sent.exists(link_seq[i]) && sent[link_seq[i]].skipped) continue;
      link_dropped[link_cls[i]]++;
    end
  endfunction

  function void link_note(int c, longint first, int len, int seq);
    link_cls.push_back(c);
    link_first.push_back(first);
    link_len.push_back(len);
    link_seq.push_back(seq);
    link_sent_frags[c]++;
  endfunction

  // Stream offset of the first frame of a class not yet delivered, or the stream end
  function longint link_delivered_end(int c);
    if (sb != null && sb.exp_q[dir][c].size() != 0)
      for (int i = spans[c].size() - 1; i >= 0; i--) if (spans[c][i].frame == sb.exp_q[dir][c][0]) return spans[c][i].first;
    return stream_pos[c] + exp_stream[c].size();
  endfunction

  function void link_close();
    longint done_end[4];
    int from[4];
    link_drop_count();
    if (link_cls.size() == 0) return;
    for (int c = 0; c < 4; c++) begin
      done_end[c] = link_delivered_end(c);
      from[c] = 0;
    end

    // Fragments of a class go out in stream order, as do the spans of its frames
    foreach (link_cls[i]) begin
      int c;
      c = link_cls[i];
      if (link_first[i] < 0) begin
        link_untracked = 1;
        continue;
      end
      while (from[c] < spans[c].size() && spans[c][from[c]].last <= link_first[i]) from[c]++;
      for (int k = from[c]; k < spans[c].size() && spans[c][k].first < link_first[i] + link_len[i]; k++)
        if (!spans[c][k].frame.may_lose) begin
          spans[c][k].frame.may_lose = 1;
          link_frames_marked++;
        end
      if (sb != null) sb.lossy[dir] = 1;
      if (is_resolved(link_seq[i]) && link_first[i] >= done_end[c] + link_margin) link_held[c]++;
    end
    if (trace)
      bnh_log::info($sformatf("%s epoch %0d closed: %0d fragments, held %0d/%0d/%0d/%0d", name, epoch,
                              link_cls.size(), link_held[0], link_held[1], link_held[2], link_held[3]));
    link_cls.delete();
    link_first.delete();
    link_len.delete();
    link_seq.delete();
    link_epochs_closed++;
  endfunction

  function string cover_line();
    return $sformatf(
        "cover %s: ACK forms ALL %0d BITMAP %0d RANGES %0d (most ranges %0d), ACK bursts lost whole %0d, wrap holes %0d, wrap SKIPs %0d, base wraps %0d, mode headers spoilt %0d/%0d, request headers spoilt %0d/%0d, spanning fragments under a dead block %0d, store full behind a hole %0d, its SKIPs %0d, credit resumed %0d, SKIPs resent %0d, resends carried over %0d",
        name, cov_form[0], cov_form[1], cov_form[2], cov_ranges_max, cov_ack_burst_lost, cov_wrap_hole,
        cov_wrap_skip, cov_wrap_base, cov_mode_hdr[0], cov_mode_hdr[1], cov_req_hdr[0], cov_req_hdr[1],
        cov_span_kill, cov_store_full, cov_skip_full, cov_credit_resumed, cov_skip_resent, cov_carried);
  endfunction

  // Frames with a byte in [first, first + len) of a class stream may be lost
  function void mark_lossy(int c, longint first, int len);
    if (sb == null || first < 0) return;
    for (int i = 0; i < spans[c].size(); i++)
      if (spans[c][i].first < first + len && spans[c][i].last > first) begin
        spans[c][i].frame.may_lose = 1;
        sb.lossy[dir] = 1;
      end
  endfunction

  function void stream_add(bnh_frame f);
    int n;
    bit err;
    n = (f.data.size() > max_frame) ? max_frame : f.data.size();
    err = f.bad || f.data.size() > max_frame;
    begin
      bnh_frame_span sp;
      sp = new();
      sp.first = stream_pos[f.cls] + exp_stream[f.cls].size();
      sp.last = sp.first + 4 + n;
      sp.frame = f;
      spans[f.cls].push_back(sp);
      if (spans[f.cls].size() > 20000) void'(spans[f.cls].pop_front());
    end
    delim_at[f.cls].push_back(stream_pos[f.cls] + exp_stream[f.cls].size());
    exp_stream[f.cls].push_back(8'(n));
    exp_stream[f.cls].push_back(8'(n >> 8));
    exp_stream[f.cls].push_back({7'b0, err});
    exp_stream[f.cls].push_back(8'h00);
    for (int i = 0; i < n; i++) exp_stream[f.cls].push_back(f.data[i]);
  endfunction

  // A new fragment's payload is the next piece of its class stream
  function void stream_take(bnh_parsed p, bnh_frag fr, string tag);
    int c;
    int len;
    longint first_delim;
    c = int'(fr.h.cls);
    len = int'(fr.h.len_m1) + 1;
    if (!stream_check) return;
    if (exp_stream[c].size() < len) begin
      bnh_log::error({tag, " stream"}, $sformatf("%0d bytes of class %0d taken at ingress", len, c),
                     $sformatf("only %0d, seq %0d", exp_stream[c].size(), fr.h.seq));
      stream_check = 0;
      return;
    end
    for (int i = 0; i < len; i++)
      if (p.region[fr.off+32+i] != exp_stream[c][i]) begin
        bnh_log::error({tag, " stream"}, $sformatf("class %0d stream byte %0d = %02h", c, stream_pos[c] + i,
                       exp_stream[c][i]), $sformatf("%02h at payload byte %0d of seq %0d",
                       p.region[fr.off+32+i], i, fr.h.seq));
        stream_check = 0;
        return;
      end
    first_delim = -1;
    while (delim_at[c].size() != 0 && delim_at[c][0] < stream_pos[c] + len) begin
      if (first_delim < 0) first_delim = delim_at[c][0] - stream_pos[c];
      void'(delim_at[c].pop_front());
    end
    if (fr.h.ffo_valid != (first_delim >= 0) || (first_delim >= 0 && int'(fr.h.ffo) != first_delim))
      bnh_log::error({tag, " ffo"}, first_delim >= 0 ? $sformatf("ffo %0d", first_delim) : "no frame start",
                     $sformatf("ffo_valid %0d ffo %0d, seq %0d", fr.h.ffo_valid, fr.h.ffo, fr.h.seq));
    for (int i = 0; i < len; i++) void'(exp_stream[c].pop_front());
    stream_pos[c] += len;
    stream_checked++;
  endfunction

  function void set_cap(bnh_parsed p);
    if (!p.ack_ok) return;
    for (int c = 0; c < 4; c++) cap[c] = p.cap[c];
    cap_epoch = int'(p.hdr.epoch);
    cap_possible = p.ack_possible;
  endfunction

  function bit is_resolved(int seq);
    return seq_before(seq, base) || resolved.exists(seq);
  endfunction

  // The sender's burst
  function void on_send(bnh_parsed p);
    bit seen[int];
    bit new_seen;
    int new_before;
    int late_resends;
    int first_late;
    string tag;
    tag = $sformatf("%s burst %0d", name, p.rec.index);
    if (!active || !p.ok || int'(p.hdr.epoch) != epoch) return;
    if (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ) begin
      if (burst_num_valid && int'(p.hdr.burst_num) != ((burst_num + 1) & 'hFFFF))
        bnh_log::error({tag, " burst_num"}, $sformatf("%0d", (burst_num + 1) & 'hFFFF),
                       $sformatf("%0d", p.hdr.burst_num));
      burst_num = int'(p.hdr.burst_num);
      burst_num_valid = 1;
    end
    if (p.hdr.btype == BURST_ACK_REQ && p.has_frags())
      bnh_log::error({tag, " ACK_REQ"}, "no fragments", $sformatf("%0d", p.frags.size()));
    if (fixed_mode >= 0 && p.has_frags() && p.mode != fixed_mode && p.mode != mode_alt)
      bnh_log::error({tag, " mode"}, $sformatf("fixed mode %0d", fixed_mode), $sformatf("%0d", p.mode));
    if (fixed_mode < 0 && p.has_frags() && req_mode_heard >= 0) begin
      modes_checked++;
      if (p.mode != req_mode_heard && p.mode != mode_alt)
        bnh_log::error({tag, " mode"}, $sformatf("requested mode %0d", req_mode_heard), $sformatf("%0d", p.mode));
    end

    if (p.rec.killed_block > 0 && p.mode != 0)
      foreach (p.frags[i]) begin
        int border;
        border = p.rec.killed_block * p.block_bytes;
        if (p.frags[i].h.ftype == FRAG_DATA && p.frags[i].off < border && p.frags[i].slot_end > border)
          cov_span_kill++;
      end
    if (p.has_frags()) begin
      if (p.rec.hdr_copies_spoilt > 0 && last_data_mode >= 0 && p.mode != last_data_mode)
        cov_mode_hdr[p.rec.hdr_copies_spoilt-1]++;
      last_data_mode = p.mode;
    end

    new_seen = 0;
    new_before = 0;
    late_resends = 0;
    foreach (p.frags[i]) begin
      bnh_frag fr;
      int seq;
      int c;
      fr = p.frags[i];
      seq = int'(fr.h.seq);
      c = int'(fr.h.cls);
      if (seen.exists(seq)) begin
        bnh_log::error({tag, " duplicate"}, "each seq once per burst", $sformatf("seq %0d twice", seq));
        continue;
      end
      seen[seq] = 1;

      if (fr.h.ftype == FRAG_DATA && seq == next_seq) begin
        bnh_sent_frag s;
        int nblk;
        new_seen = 1;
        if (late_resends == 0) new_before++;
        new_frags++;
        new_bytes[c] += int'(fr.h.len_m1) + 1;
        nblk = int'(len_blocks(fr.h.len_m1));
        if (int'(fr.h.class_seq) != class_seq_next[c])
          bnh_log::error({tag, " class_seq"}, $sformatf("%0d on class %0d", class_seq_next[c], c),
                         $sformatf("%0d seq %0d", fr.h.class_seq, seq));
        if (brk_due[c] && !fr.h.brk)
          bnh_log::error({tag, " brk"}, $sformatf("break flag on class %0d's first fragment", c),
                         $sformatf("clear, seq %0d", seq));
        if (int'(fr.h.len_m1) + 1 > frag_max)
          bnh_log::error({tag, " length"}, $sformatf("at most %0d", frag_max),
                         $sformatf("%0d seq %0d", int'(fr.h.len_m1) + 1, seq));
        if (seq_diff(seq, base) >= window)
          bnh_log::error({tag, " window"}, $sformatf("seq - base below %0d", window),
                         $sformatf("seq %0d base %0d", seq, base));
        if (cap_epoch != epoch || !cap_possible)
          bnh_log::error({tag, " capacity"}, "peer capacities heard before new fragments",
                         $sformatf("seq %0d sent without them", seq));
        else if (reserved[c] + nblk - freed_abs[c] > cap[c])
          bnh_log::error({tag, " credit"}, $sformatf("class %0d within %0d blocks", c, cap[c]),
                         $sformatf("reserved %0d + %0d - freed %0d", reserved[c], nblk, freed_abs[c]));
        reserved[c] += nblk;
        s = new();
        s.stream_start = stream_check ? stream_pos[c] : -1;
        stream_take(p, fr, tag);
        if (link_track) link_note(c, s.stream_start, int'(fr.h.len_m1) + 1, seq);
        class_seq_next[c] = (class_seq_next[c] + 1) & 'hFFFF;
        brk_due[c] = 0;
        s.h = fr.h;
        s.crc = fr.crc;
        sent[seq] = s;
        may_owe.delete(seq);
        if (doomed.exists(seq)) mark_lossy(c, s.stream_start, int'(fr.h.len_m1) + 1);
        if (resume_due[c]) begin
          cov_credit_resumed++;
          resume_due[c] = 0;
        end
        next_seq = (next_seq + 1) & 'hFFFF;
      end else if (sent.exists(seq)) begin
        bnh_sent_frag s;
        s = sent[seq];
        if (new_seen) begin
          if (late_resends == 0) first_late = seq;
          late_resends++;
        end
        if (fr.h.cls != s.h.cls || fr.h.class_seq != s.h.class_seq || fr.h.len_m1 != s.h.len_m1)
          bnh_log::error({tag, " resend"}, $sformatf("seq %0d as first sent", seq), "fields differ");
        if (proc_valid && proc.is_resolved(seq))
          bnh_log::error({tag, " resend"}, "no resend of an acknowledged seq", $sformatf("seq %0d", seq));
        if (strict_resend) begin
          if (!may_owe.exists(seq))
            bnh_log::error({tag, " resend"}, $sformatf("seq %0d resent only after an ACK that showed it missing", seq),
                           "no such ACK since its last send");
          else resends_justified++;
        end
        may_owe.delete(seq);
        if (fr.h.ftype == FRAG_DATA) begin
          resent++;
          if (!resend_count.exists(seq)) resend_count[seq] = 0;
          resend_count[seq]++;
          if (s.skipped)
            bnh_log::error({tag, " resend"}, "no data after a SKIP", $sformatf("seq %0d", seq));
          if (fr.crc != s.crc || fr.h.ffo != s.h.ffo || fr.h.ffo_valid != s.h.ffo_valid || fr.h.brk != s.h.brk)
            bnh_log::error({tag, " resend"}, $sformatf("seq %0d unchanged", seq), "payload or header changed");
        end else begin
          skips++;
          if (!s.skipped) mark_lossy(c, s.stream_start, int'(fr.h.len_m1) + 1);
          s.skipped = 1;
          if (!skip_count.exists(seq)) skip_count[seq] = 0;
          skip_count[seq]++;
          if (skip_count[seq] == 2) cov_skip_resent++;
          if (seq >= 'hE000 && next_seq < 'h2000) cov_wrap_skip++;
          if (full_behind.exists(seq)) begin
            full_behind.delete(seq);
            cov_skip_full++;
            resume_due[c] = 1;
          end
        end
      end else begin
        bnh_log::error({tag, " seq"}, $sformatf("new seq %0d or a sent one", next_seq),
                       $sformatf("%s seq %0d", fr.h.ftype == FRAG_SKIP ? "SKIP" : "DATA", seq));
      end
    end

    // One report per burst for retransmissions taken after new fragments
    if (late_resends != 0)
      bnh_log::error({tag, " order"}, "retransmissions before new fragments",
                     $sformatf("%0d resends from seq %0d after the first %0d new fragments", late_resends, first_late,
                               new_before));

    if (trace && p.has_frags()) begin
      string list;
      list = "";
      foreach (p.frags[i])
        if (i < 24 || i == p.frags.size() - 1)
          list = {list, $sformatf(" %s%0d/c%0d", p.frags[i].h.ftype == FRAG_SKIP ? "S" : "", p.frags[i].h.seq,
                                  p.frags[i].h.cls)};
      $display("[%0d] %s: seqs%s; owed %0d, next %0d", bnh_log::cycle, tag, list, missing.size(), next_seq);
    end

    // A missing seq may stay out only when even the largest one left out would not fit
    if (room_check && p.hdr.btype == BURST_DATA && missing.size() != 0) begin
      int widest;
      int left;
      widest = 0;
      left = 0;
      foreach (missing[seq])
        if (!seen.exists(seq)) begin
          int w;
          left++;
          w = 288;
          if (sent.exists(seq) && !sent[seq].skipped) begin
            int len;
            len = int'(sent[seq].h.len_m1) + 1;
            if (36 + ((len + 3) & ~3) > w) w = 36 + ((len + 3) & ~3);
          end
          if (w > widest) widest = w;
        end
      room_checked++;
      if (left != 0 && p.used + 32 + widest <= burst_max)
        bnh_log::error({tag, " room"}, $sformatf("%0d missing seqs in a burst with room for them", left),
                       $sformatf("left out with %0d of %0d bytes used", p.used + 32, burst_max));
      else if (left != 0) cov_carried++;
    end

    // Every seq missing in the last ACK heard goes before new fragments
    if (new_seen) begin
      int left_out;
      int first_left;
      left_out = 0;
      foreach (missing[seq]) begin
        obligations_checked++;
        if (!seen.exists(seq)) begin
          if (left_out == 0) first_left = seq;
          left_out++;
        end
      end
      if (left_out != 0)
        bnh_log::error({tag, " retransmission"}, $sformatf("all %0d missing seqs resent before new fragments",
                       missing.size()), $sformatf("%0d left out, the first seq %0d", left_out, first_left));
      missing.delete();
    end else begin
      foreach (seen[seq])
        if (missing.exists(seq)) begin
          obligations_checked++;
          missing.delete(seq);
        end
    end

    // A move up is immediate: the receiver's next request is at least the strongest row exceeded.
    // A burst heard as its header beat alone, with bb_rx_last, has no figures.
    la_floor = -1;
    if (fixed_mode < 0 && p.mode != 0 && p.hdr_sure && peer_joined && !(p.rec.rx_beats == 1 && p.rec.rx_last_early))
      for (int m = 3; m > 0; m--)
        if (p.metric_x256 > enter_above[m] + 2) begin
          la_floor = m;
          break;
        end

    // Receiver outlook
    if (p.possible())
      foreach (p.frags[i]) possibly[int'(p.frags[i].h.seq)] = 1;
    if (peer_joined)
      foreach (p.frags[i])
        if (p.sure_upto(p.frags[i].slot_end) && !p.rec.is_spoiled(int'(p.frags[i].h.seq)))
          sure[int'(p.frags[i].h.seq)] = 1;
  endfunction

  // The receiver's burst, carrying its ACK section for this direction
  function void on_ack(bnh_parsed p, bit sender_hears);
    string tag;
    int span;
    int old_base;
    tag = $sformatf("%s ack in burst %0d", name, p.rec.index);
    if (active && p.ok && int'(p.hdr.epoch) == epoch && fixed_mode < 0 && p.hdr.btype != BURST_SETUP) begin
      if (la_floor >= 0) begin
        la_checked++;
        if (int'(p.hdr.req_mode) < la_floor)
          bnh_log::error({tag, " adaptation"}, $sformatf("requested mode at least %0d", la_floor),
                         $sformatf("%0d", p.hdr.req_mode));
      end
      if (la_prev_req >= 0 && int'(p.hdr.req_mode) + 1 < la_prev_req)
        bnh_log::error({tag, " adaptation"}, $sformatf("one row down at most from %0d", la_prev_req),
                       $sformatf("%0d", p.hdr.req_mode));
      la_prev_req = int'(p.hdr.req_mode);
      la_floor = -1;
    end
    if (active && p.ok && int'(p.hdr.epoch) == epoch)
      req_mode_heard = (p.hdr_sure && p.hdr.btype != BURST_SETUP) ? int'(p.hdr.req_mode) : -1;
    if (active && p.ok && int'(p.hdr.epoch) == epoch &&
        (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ)) begin
      if (p.rec.hdr_copies_spoilt > 0 && last_req >= 0 && int'(p.hdr.req_mode) != last_req)
        cov_req_hdr[p.rec.hdr_copies_spoilt-1]++;
      last_req = int'(p.hdr.req_mode);
    end
    if (!active || !p.ok || !p.ack_ok || int'(p.hdr.epoch) != epoch) return;
    if (p.hdr.btype == BURST_SETUP) return;
    peer_joined = 1;
    acks_checked++;
    if (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ) begin
      int runs;
      runs = 0;
      for (int i = 0; i < p.ack_bits.size(); i++) if (!p.ack_bits[i] && (i == 0 || p.ack_bits[i-1])) runs++;
      if (p.ack_form >= 0 && p.ack_form < 3) cov_form[p.ack_form]++;
      if (p.ack_form == 2 && runs > cov_ranges_max) cov_ranges_max = runs;
      last_ranges = runs;
      last_form = p.ack_form;
      if (p.rec.dropped) cov_ack_burst_lost++;
    end

    span = seq_diff(p.ack_end, p.ack_base);
    if (seq_before(p.ack_base, base))
      bnh_log::error({tag, " base"}, $sformatf("at or after %0d", base), $sformatf("%0d", p.ack_base));
    if (seq_diff(p.ack_end, base) > seq_diff(next_seq, base))
      bnh_log::error({tag, " end"}, $sformatf("at most next seq %0d", next_seq), $sformatf("%0d", p.ack_end));

    // Newly resolved seqs must have been on air to the receiver
    old_base = base;
    for (int x = old_base; seq_before(x & 'hFFFF, p.ack_base); x++)
      if (!resolved.exists(x & 'hFFFF) && !possibly.exists(x & 'hFFFF))
        bnh_log::error({tag, " base"}, $sformatf("seq %0d received before passing it", x & 'hFFFF),
                       "never reached the receiver");
    for (int i = 0; i < span; i++) begin
      int x;
      x = (p.ack_base + i) & 'hFFFF;
      if (p.ack_bits[i] && !resolved.exists(x) && !possibly.exists(x))
        bnh_log::error({tag, " bitmap"}, $sformatf("seq %0d unresolved", x), "resolved");
    end

    if (old_base >= 'hE000 && p.ack_base < 'h2000) cov_wrap_base++;

    // Update the resolved set
    for (int x = old_base; seq_before(x & 'hFFFF, p.ack_base); x++) begin
      resolved.delete(x & 'hFFFF);
      possibly.delete(x & 'hFFFF);
    end
    base = p.ack_base;
    for (int i = 0; i < span; i++) if (p.ack_bits[i]) resolved[(p.ack_base+i)&'hFFFF] = 1;

    // Surely received fragments are acknowledged
    foreach (sure[x]) begin
      sure_checked++;
      if (!is_resolved(x))
        bnh_log::error({tag, " completeness"}, $sformatf("seq %0d resolved", x), "missing");
    end
    sure.delete();

    // Freed counts
    for (int c = 0; c < 4; c++) begin
      int delta;
      delta = int'(p.freed[c] - freed_last[c]);
      if (delta >= 'h80000)
        bnh_log::error({tag, " freed"}, $sformatf("class %0d non-decreasing from %0d", c, freed_last[c]),
                       $sformatf("%0d", p.freed[c]));
      else begin
        freed_abs[c] += delta;
        freed_last[c] = p.freed[c];
      end
      if (freed_abs[c] > reserved[c])
        bnh_log::error({tag, " freed"}, $sformatf("class %0d at most reserved %0d", c, reserved[c]),
                       $sformatf("%0d", freed_abs[c]));
    end

    // Holes of a class whose receive capacity is used up behind them
    if (cap_epoch == epoch)
      for (int c = 0; c < num_classes; c++)
        if (longint'(cap[c]) - (reserved[c] - freed_abs[c]) < longint'((frag_max + 255) / 256))
          for (int x = base; seq_before(x & 'hFFFF, next_seq); x++)
            if (sent.exists(x & 'hFFFF) && int'(sent[x&'hFFFF].h.cls) == c && !is_resolved(x & 'hFFFF) &&
                !full_behind.exists(x & 'hFFFF) && !sent[x&'hFFFF].skipped) begin
              full_behind[x&'hFFFF] = 1;
              cov_store_full++;
            end

    // Sections the sender took, as far as the air shows
    if (sender_hears && (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ)) begin
      if (p.possible() && p.sure_upto(int'(p.hdr.ack_len))) begin
        heard = p;
        heard_valid = 1;
      end else if (p.ack_possible) link_drop_unsure = 1;
    end

    // The sender may have accepted this section: any seq it shows missing may be resent
    if (sender_hears && p.ack_possible && (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ))
      for (int x = base; seq_before(x & 'hFFFF, next_seq); x++)
        if (!is_resolved(x & 'hFFFF)) may_owe[x&'hFFFF] = 1;

    // The sender accepted this section: it owes every missing seq
    if (sender_hears && p.sure_upto(int'(p.hdr.ack_len)) &&
        (p.hdr.btype == BURST_DATA || p.hdr.btype == BURST_ACK_REQ)) begin
      bit lower;
      bit upper;
      proc = p;
      proc_valid = 1;
      missing.delete();
      lower = 0;
      upper = 0;
      for (int x = base; seq_before(x & 'hFFFF, next_seq); x++)
        if (!is_resolved(x & 'hFFFF) && !(p.req != null && p.req.ok && p.req.lists(x & 'hFFFF))) begin
          missing[x&'hFFFF] = 1;
          if ((x & 'hFFFF) >= 'hE000) upper = 1;
          if ((x & 'hFFFF) < 'h2000) lower = 1;
        end
      if (upper && lower) cov_wrap_hole++;
    end
  endfunction
endclass

// FIGURES OF ONE BURST FOR ADAPTATION
class bnh_la_figures;
  int mode;  // mode the burst was received in
  longint symbols;  // corrected symbols
  longint codewords;
  longint failed_codewords;
  int hdr_bits;  // bits corrected in the header copy used, FEC off
  longint fragments;  // fragments checked, FEC off
  longint failed_fragments;
  bit ack_failed;  // the burst's ACK section failed its CRC
  bit cut;  // cut off before its END header
  bit cut_in_fragment;  // the cut fell inside a fragment whose header decoded

  function bnh_la_figures copy();
    bnh_la_figures f;
    f = new();
    f.mode = mode;
    f.symbols = symbols;
    f.codewords = codewords;
    f.failed_codewords = failed_codewords;
    f.hdr_bits = hdr_bits;
    f.fragments = fragments;
    f.failed_fragments = failed_fragments;
    f.ack_failed = ack_failed;
    f.cut = cut;
    f.cut_in_fragment = cut_in_fragment;
    return f;
  endfunction

  // The failure a cut FEC-off burst adds goes to counter 9 inside a decoded fragment, else to 8
  function int cut_header_failures();
    return (mode == 0 && cut && !cut_in_fragment) ? 1 : 0;
  endfunction

  function int cut_fragment_failures();
    return (mode == 0 && cut && cut_in_fragment) ? 1 : 0;
  endfunction
endclass

// ADAPTATION OF ONE RECEIVE DIRECTION
// The receiver's row, written from the rules of link adaptation, one burst at a time. Thresholds
// and limits are register values (8.8 and 0.16), so every comparison is made on integers.
class bnh_la_ref;
  // Registers
  int enter_above[4] = '{0, 64, 256, 768};
  int leave_below[4] = '{0, 12, 128, 640};
  int hold_bursts[4] = '{4, 4, 4, 4};
  int fail_limit = 'h0800;
  int shift = 2;

  // State
  int row;
  longint sum_errors;
  longint sum_codewords;
  int below_run;

  // Last burst
  longint fail_num;
  longint fail_den;
  longint errors;
  longint codewords;
  int asked;

  function void reset(int initial_row);
    row = initial_row;
    sum_errors = 0;
    sum_codewords = 0;
    below_run = 0;
  endfunction

  function bnh_la_ref copy();
    bnh_la_ref r;
    r = new();
    r.enter_above = enter_above;
    r.leave_below = leave_below;
    r.hold_bursts = hold_bursts;
    r.fail_limit = fail_limit;
    r.shift = shift;
    r.row = row;
    r.sum_errors = sum_errors;
    r.sum_codewords = sum_codewords;
    r.below_run = below_run;
    return r;
  endfunction

  function string fraction_text();
    return $sformatf("%0d/%0d", fail_num, fail_den);
  endfunction

  // Row after one burst
  function int evaluate(bnh_la_figures f);
    int by_metric;
    int by_fail;

    // Figures
    if (f.mode != 0) begin
      errors = f.symbols + longint'(bnh_codec::mode_t_int(f.mode) + 1) * f.failed_codewords;
      codewords = f.codewords;
      fail_num = f.failed_codewords + f.ack_failed;
      fail_den = f.codewords + 1;
    end else begin
      // A cut burst adds one failure, also one fragment checked, whichever counter it goes to. A
      // coded cut burst has its unfinished IRS block among the failed codewords given.
      errors = 17 * longint'(f.hdr_bits);
      codewords = 2;
      fail_num = f.failed_fragments + f.cut + f.ack_failed;
      fail_den = f.fragments + f.cut + 1;
    end

    // Row asked for
    by_metric = 0;
    for (int m = 3; m > 0; m--)
      if (errors * 256 > longint'(enter_above[m]) * codewords) begin
        by_metric = m;
        break;
      end
    if (f.mode == 0 && by_metric > row + 1) by_metric = row + 1;
    by_fail = 0;
    if (fail_num * 65536 > longint'(fail_limit) * fail_den) by_fail = (row < 3) ? row + 1 : 3;
    asked = (by_fail > by_metric) ? by_fail : by_metric;

    // Smoothed sums
    sum_errors = sum_errors - (sum_errors >>> shift) + errors;
    sum_codewords = sum_codewords - (sum_codewords >>> shift) + codewords;

    // Up at once, down one row after a run of bursts below
    if (asked > row) begin
      row = asked;
      below_run = 0;
    end else if (asked < row && sum_errors * 256 < longint'(leave_below[row]) * sum_codewords) begin
      below_run++;
      if (below_run >= hold_bursts[row]) begin
        row--;
        below_run = 0;
      end
    end else below_run = 0;
    return row;
  endfunction
endclass

// DIRECTED SPOILS ON ONE SIDE'S TRANSMIT PATH
// The hook follows the region of each DATA burst as it goes on air, from the beats as sent, and
// spoils chosen slots or picks the IRS block to destroy before that block is sent.
class bnh_beat_hook;
  int irs_depth;

  // Knobs
  bit spoil_once[int];  // DATA payload of these seqs spoilt at their next send (FEC off)
  bit spoil_always[int];  // DATA payload of these seqs spoilt at every send (FEC off)
  int skip_spoil[int];  // SKIP headers of these seqs spoilt this many more times (FEC off)
  int span_kill_left;  // bursts still to get a destroyed block under a spanning fragment
  bit span_inside;  // the block lies wholly inside one payload, else a fragment crosses into it
  int hdr_spoil_left;  // headers still to spoil that change mode (sender) or request (receiver)
  bit spoil_mode_change;
  bit spoil_req_change;
  int ack_spoil_left;  // DATA bursts still to get the last byte of their ACK section spoilt (FEC off)

  // What was done
  int payload_spoils;
  int ack_spoils;
  int skip_spoils;
  int span_seq[$];  // fragment over the destroyed block
  int span_prev[$];  // the fragment before it, -1 none
  int span_next[$];  // the fragment after the destroyed block (inside variant), -1 none
  int hdr_spoils[2];  // one copy, both copies
  int last_mode = -1;
  int last_req = -1;

  // Region walk of the burst on air
  bit walking;
  bit had_frags;  // the burst on air carries a fragment
  int burst_mode = -1;
  int mode;
  int k;
  int sym;
  int block_bytes;
  int pos;
  int slot_start;
  byte unsigned hbuf[32];
  int spoil_off;
  int flip_from;
  int prev_seq;
  bit want_next;

  function new(int irs_depth);
    this.irs_depth = irs_depth;
  endfunction

  // Field bit n of a header code block whose first 26 bytes are in
  function bit early_bit(int n);
    int b;
    b = 10 * (12 + n % 12) + n / 12;
    return hbuf[b/8][b%8];
  endfunction

  function void spoil_header(bnh_burst_rec r, inout bit [511:0] e);
    if (hdr_spoil_left <= 0) return;
    hdr_spoil_left--;
    if ((hdr_spoils[0] + hdr_spoils[1]) % 2 == 0) begin
      // Copy 0 only: four flips in each of three Golay words
      int first_word;
      first_word = $urandom_range(7);
      for (int w = first_word; w < first_word + 3; w++)
        for (int j = 0; j < 4; j++) e[10*(6*j+$urandom_range(5))+w] ^= 1'b1;
      r.hdr_copies_spoilt = 1;
      hdr_spoils[0]++;
    end else begin
      r.hdr_corrupted = 1;
      r.hdr_copies_spoilt = 2;
      hdr_spoils[1]++;
    end
  endfunction

  function void start(bnh_burst_rec r, bit [511:0] d, inout bit [511:0] e);
    bit [103:0] f;
    burst_hdr_t h;
    walking = 0;
    // The mode of a burst counts once it showed a fragment, because bursts without any use RS(255,223)
    if (had_frags) last_mode = burst_mode;
    had_frags = 0;
    burst_mode = -1;
    if (!bnh_codec::hdr_decode_clean(d[255:0], f)) return;
    h = burst_hdr_t'(f);
    if (spoil_mode_change && h.btype == BURST_DATA && last_mode >= 0 && int'(h.mode) != last_mode)
      spoil_header(r, e);
    burst_mode = int'(h.mode);
    if (spoil_req_change && (h.btype == BURST_DATA || h.btype == BURST_ACK_REQ)) begin
      if (last_req >= 0 && int'(h.req_mode) != last_req) spoil_header(r, e);
      last_req = int'(h.req_mode);
    end
    if (h.btype != BURST_DATA) return;
    mode = int'(h.mode);
    k = bnh_codec::mode_k_int(mode);
    sym = 64 / irs_depth;
    block_bytes = (mode == 0) ? 4096 : irs_depth * k;
    pos = 0;
    slot_start = int'(h.ack_len);
    spoil_off = -1;
    if (ack_spoil_left > 0 && mode == 0 && slot_start > 0) begin
      spoil_off = slot_start - 1;
      ack_spoil_left--;
      ack_spoils++;
    end
    flip_from = -1;
    prev_seq = -1;
    want_next = 0;
    walking = 1;
  endfunction

  // Type and seq are known after byte 25 of a fragment header, before its last Golay bits go out
  function void early_header();
    int seq;
    seq = 0;
    for (int j = 0; j < 16; j++) seq |= int'(early_bit(5 + j)) << j;
    if ({early_bit(1), early_bit(0)} == 2'(FRAG_SKIP) && mode == 0 && skip_spoil.exists(seq) &&
        skip_spoil[seq] > 0) begin
      // Bytes 26 to 29 hold four bits of Golay words 8 and 9, which the code then rejects
      flip_from = slot_start + 26;
      skip_spoil[seq]--;
      skip_spoils++;
    end
  endfunction

  function bit header_done(bnh_burst_rec r);
    bit [255:0] blk;
    bit [103:0] f;
    frag_hdr_t fh;
    int seq;
    int slot_end;
    int crc_end;
    for (int i = 0; i < 32; i++) blk[8*i+:8] = hbuf[i];
    if (!bnh_codec::hdr_decode_clean(blk, f)) return 0;
    fh = frag_hdr_t'(f);
    if (fh.ftype == FRAG_END) begin
      if (want_next) span_next.push_back(-1);
      return 0;
    end
    seq = int'(fh.seq);
    had_frags = 1;
    if (want_next) begin
      span_next.push_back(seq);
      want_next = 0;
    end
    if (fh.ftype == FRAG_SKIP) begin
      slot_end = slot_start + 288;
      crc_end = slot_start + 32;
    end else begin
      int padded;
      padded = (int'(fh.len_m1) + 4) & ~3;
      crc_end = slot_start + 36 + padded;
      slot_end = (crc_end - slot_start < 288) ? slot_start + 288 : crc_end;
      if (mode == 0 && (spoil_always.exists(seq) || spoil_once.exists(seq))) begin
        spoil_off = slot_start + 32;
        spoil_once.delete(seq);
        payload_spoils++;
      end
    end

    // Destroyed block under a fragment that spans blocks
    if (fh.ftype == FRAG_DATA && span_kill_left > 0 && mode != 0 && r.killed_block < 0 && prev_seq >= 0) begin
      int j;
      j = -1;
      if (span_inside) begin
        int first_full;
        first_full = (slot_start + 32 + block_bytes - 1) / block_bytes;
        if ((first_full + 1) * block_bytes <= crc_end) j = first_full;
      end else begin
        int last_blk;
        last_blk = (crc_end - 1) / block_bytes;
        if (last_blk >= 1 && slot_start / block_bytes == last_blk - 1 && slot_start + 32 <= last_blk * block_bytes)
          j = last_blk;
      end
      if (j >= 1) begin
        r.killed_block = j;
        span_kill_left--;
        span_seq.push_back(seq);
        span_prev.push_back(prev_seq);
        if (span_inside) want_next = 1;
        else span_next.push_back(-1);
      end
    end
    prev_seq = seq;
    slot_start = slot_end;
    return 1;
  endfunction

  virtual function void on_beat(bnh_burst_rec r, int beat_no, bit [511:0] d, inout bit [511:0] e);
    if (beat_no == 0) begin
      start(r, d, e);
      return;
    end
    if (!walking) return;
    for (int i = 0; i < 64; i++) begin
      int x;
      if (mode != 0) begin
        int slot;
        slot = ((beat_no - 1) % (4 * irs_depth)) * sym + i % sym;
        if (slot < 1 || slot > k) continue;
      end
      x = pos++;
      if (x < slot_start) begin
        if (x == spoil_off) e[8*i+:8] = e[8*i+:8] ^ 8'h5A;
        continue;
      end
      hbuf[x-slot_start] = d[8*i+:8];
      if (flip_from >= 0 && x >= flip_from && x < flip_from + 4) e[8*i+:8] = e[8*i+:8] ^ 8'hFF;
      if (x == slot_start + 25) early_header();
      if (x == slot_start + 31) begin
        flip_from = -1;
        if (!header_done(r)) begin
          walking = 0;
          return;
        end
      end
    end
  endfunction
endclass

// SLOT COPY ON ONE SIDE'S TRANSMIT PATH
// Armed with the bytes of a fragment slot sent earlier, the hook puts them over the first slot of
// the next DATA burst with FEC off, as delivered to the peer, and cuts that burst after cut_from
// bytes of the slot with no bb_rx_last. Any other next burst disarms it untouched.
class bnh_slot_copy_hook extends bnh_beat_hook;
  bit armed;
  byte unsigned slot[$];
  int cut_from;  // slot bytes after which no more region beats reach the peer

  // Burst the copy went into
  bnh_burst_rec last_rec;
  int applied;
  int slot_start;
  int cut_beats;  // region beats heard

  function new(int irs_depth);
    super.new(irs_depth);
  endfunction

  function void arm(byte unsigned bytes[$], int cut_from);
    slot = bytes;
    this.cut_from = cut_from;
    armed = 1;
  endfunction

  virtual function void on_beat(bnh_burst_rec r, int beat_no, bit [511:0] d, inout bit [511:0] e);
    if (beat_no == 0) begin
      bit [103:0] f;
      burst_hdr_t h;
      walking = 0;
      if (!armed) return;
      armed = 0;
      if (!bnh_codec::hdr_decode_clean(d[255:0], f)) return;
      h = burst_hdr_t'(f);
      if (h.btype != BURST_DATA || h.mode != MODE_OFF || h.req_len != 0 || h.ir_count != 0) return;
      slot_start = int'(h.ack_len);
      cut_beats = (slot_start + cut_from) / 64;
      r.rx_beats = 1 + cut_beats;
      r.rx_last_early = 0;
      last_rec = r;
      applied++;
      walking = 1;
      return;
    end
    if (!walking || r != last_rec) return;
    for (int i = 0; i < 64; i++) begin
      int x;
      x = 64 * (beat_no - 1) + i - slot_start;
      if (x >= 0 && x < slot.size()) e[8*i+:8] = slot[x];
    end
  endfunction
endclass

`include "bnh_tb_ackpred.svh"
