typedef class bnh_beat_hook;

// DIRECTED ACTIONS ON ONE BURST
// Set through bnh_channel::act for a burst by its index among the bursts its side has sent, or
// armed with bnh_channel::arm for the next burst of a side that carries what the action needs.
// Spoilt CRCs, IR entries and region bytes are changed as sent: under FEC the parity of every lane
// codeword touched is brought up to date, so the peer's decoder passes the change on.
class bnh_burst_act;
  bit drop;  // lost whole, as if never heard
  bit quiet;  // no random errors, drops or header failures
  bit ack_crc;  // last byte of the ACK section's CRC inverted
  bit req_crc;  // last byte of the request section's CRC inverted
  int spoil_offsets[$];  // region bytes inverted
  int xor_offsets[$];  // region bytes changed by the matching xor_values
  bit [7:0] xor_values[$];
  int ir_entries[$];  // IR entries to spoil
  int ir_half = -1;  // code block of each spoilt entry, -1 a random one
  int kill_offset = -1;  // region offset whose IRS block loses every codeword, -1 none
  int kill_syms = -1;  // symbol errors per codeword of that block, -1 t+1 of the burst's mode

  // Armed actions wait for a burst that carries these
  bit need_data;
  bit need_req;  // req_len non-zero
  bit need_ir;  // ir_count non-zero
endclass

// ONE BURST ON AIR
class bnh_burst_rec;
  int side;  // transmitter
  int index;  // bursts of this side so far
  longint t_start;  // bb_tx_valid with bb_tx_first
  longint t_end;  // last beat delivered
  bit [511:0] beats[$];  // as sent
  bit [511:0] hdr_seen;  // header beat as delivered
  int err_pos[$];  // beat * 64 + byte of every byte delivered in error
  bit dropped;  // preamble lost, nothing delivered
  bit cut;  // transmitter reset before bb_tx_last
  bit rx_reset;  // receiver in reset during the burst
  bit hdr_corrupted;
  int killed_block;  // -1 none
  int mode;  // FEC mode named in the header
  int rx_beats = -1;  // beats that reached the peer when truncated, -1 all
  bit rx_last_early;  // the last beat that reached the peer carried bb_rx_last
  int spoiled_seqs[$];  // fragments whose CRC was spoilt on purpose
  bnh_burst_rec prefix;  // earlier burst whose start reached the peer just before this one
  int prefix_beats;
  int prefix_gap;  // idle cycles between the prefix and this burst's header beat
  int bad_after_gap = -1;  // a failed header followed this burst after so many idle cycles

  // Directed actions taken on this burst
  bit quiet;
  bit ack_spoiled;  // ACK section's CRC spoilt as sent
  bit req_spoiled;  // request section's CRC spoilt as sent
  int ir_spoiled[$];  // IR entries spoilt as sent
  int ir_spoiled_half[$];  // code block of each, 0 or 1
  int ir_spoiled_word[$];  // Golay word of that block given four flips
  int cw_killed_block = -1;  // IRS block whose codewords all got cw_killed_syms errors
  bit [511:0] as_sent[int];  // beats changed as sent, by beat
  int cw_killed_syms;

  function bit is_spoiled(int seq);
    foreach (spoiled_seqs[i]) if (spoiled_seqs[i] == seq) return 1;
    return 0;
  endfunction
  int hdr_copies_spoilt;  // directed: header copies spoilt by a hook

  // Directed: a clean copy followed this burst to the peer, or a header beat cut it off
  bit replayed;
  int replay_gap = -1;
  longint replay_first;  // cycles the copy's first and last beats are due at the peer
  longint replay_last;
  bit cut_by_hdr;
  int cut_gap = -1;
  int cut_ack_len;  // ack_len named by the cutting header

  // Directed: after the truncated beats, a clean copy of the whole burst reached the peer
  int copy_gap = -1;
  bit copied;
endclass

typedef struct {
  longint due;
  bit [511:0] data;
  bit first;
  bit last;
} bnh_rx_beat_t;

// BASEBAND CHANNEL
class bnh_channel;
  virtual bnh_bb_if bb[2];
  int irs_depth;

  // Knobs
  int raw_mbps = 128000;
  longint preamble_cycles = 726;
  int latency = 2;  // cycles from bb_tx handshake to bb_rx beat
  real ber = 0.0;
  int drop_pct = 0;  // lost preambles, percent of bursts
  int hdr_corrupt_pct = 0;
  int byte_burst_pct = 0;  // bursts carrying one byte error burst
  int byte_burst_max = 64;
  int drop_next[2];  // directed: lose the next n bursts of a side
  int target_btype[2];  // directed actions hit only bursts of this type, -1 any
  longint turnaround_cycles = 384;
  longint timeout_cycles[2];  // response timeout of each side, 0 unchecked
  longint last_tx_end[2];
  bit heard_since_tx[2];  // a peer beat reached this side since its own last burst
  bit [511:0] prev_data[2];
  bit prev_wait[2];  // beat offered last cycle and not taken
  int reset_cycles[2];
  bit ready_in_reset[2];  // offer bb_tx_ready while the transmitter is in reset
  int hdr_corrupt_next[2];
  int kill_block_next[2];  // directed: destroy this IRS block of the next burst, -1 none
  int kill_block_min_blocks = 4;  // only bursts of at least this many blocks
  int quiet_bursts[2];  // directed: the next n bursts of a side carry no errors
  int cw_errors = 0;  // symbol errors put in every lane codeword of coded bursts
  bnh_beat_hook hook[2];  // directed: spoils chosen slots or picks the block to destroy
  bit cw_hit[2][16][256];

  // State per transmitting side
  int state[2];  // 0 idle, 1 preamble, 2 on air
  longint pre_left[2];
  longint rate_acc[2];
  bit ready_q[2];
  bnh_burst_rec cur[2];
  int bursts[2];
  bnh_rx_beat_t pipe[2][$];
  longint bits_to_error[2];
  bit airborne[2];  // preamble or beats of this side's burst still on air
  longint last_rx_end[2];  // cycle bb_rx_last reached this side
  int burst_err_beat[2];
  int burst_err_len[2];

  bnh_burst_rec done_q[$];
  longint beats_moved;
  longint overlaps;
  longint underflows;

  // Receive pacing: beats reach the peer in runs of this many consecutive cycles, 0 as taken
  int rx_run[2];
  int rx_run_left[2];

  // Coverage of the transmit valid check
  longint air_cycles[2];  // cycles after the preamble up to bb_tx_last
  longint ready_on_air[2];  // of those, cycles with ready high
  longint beats_on_air[2];
  longint underflow_side[2];

  // Directed: only the first trunc_beats beats of the next targeted burst reach the peer. With
  // trunc_with_last the last of them carries bb_rx_last and is held until the burst ends, so the
  // peer never answers while this side is still sending.
  int trunc_beats[2];
  bit trunc_with_last[2];
  bnh_rx_beat_t trunc_held[2];
  bit trunc_held_valid[2];

  // Directed: the next truncated burst of a side is followed by a clean copy of the whole burst,
  // as sent, trunc_copy_gap idle cycles after its last delivered beat
  int trunc_copy_gap[2] = '{-1, -1};
  longint trunc_copies[2];

  // Directed: the first prefix_beats beats of prefix_rec reach the peer just before the next
  // targeted burst, which then cuts them off with its header beat after prefix_gap idle cycles
  bnh_burst_rec prefix_rec[2];
  int prefix_beats[2];
  int prefix_gap[2];
  longint shift[2];  // extra delivery delay of the current burst

  // Directed: a burst with a failed header follows the next targeted burst after bad_after_gap
  // idle cycles
  int bad_after_gap[2];
  int bad_after_beats = 4;

  // Directed: the CRC of every DATA fragment with this seq is spoilt, FEC off only
  int spoil_seq[2];
  longint spoil_count[2];
  bit walk_on[2];
  int walk_off[2];
  int spoil_at[2];

  bnh_burst_rec last_done[2];

  // PER-DIRECTION AND PER-BURST CONTROL
  real ber_side[2] = '{-1.0, -1.0};  // BER of one direction, negative for the common ber
  bnh_burst_act act_at[2][int];  // actions by burst index
  bnh_burst_act armed[2][$];  // actions for the next bursts that carry what they need
  bit [7:0] sent_xor[2][int];  // changes as sent to the burst on air, by beat * 64 + byte
  bit kill_at[2][int];  // bytes of the burst on air hit by the codeword kill

  // Private error generator: with own_rng set, the random bit errors of each direction come from
  // their own sequence, so two parts of one test can see the same error gaps
  bit own_rng;
  longint unsigned rng_state[2];

  function new(virtual bnh_bb_if a, virtual bnh_bb_if b, int irs_depth);
    bb[0] = a;
    bb[1] = b;
    this.irs_depth = irs_depth;
    for (int s = 0; s < 2; s++) begin
      kill_block_next[s] = -1;
      target_btype[s] = -1;
      last_rx_end[s] = -1;
      last_tx_end[s] = -1;
      bits_to_error[s] = 0;
      spoil_seq[s] = -1;
      bad_after_gap[s] = -1;
    end
  endfunction

  function int block_beats();
    return 4 * irs_depth;
  endfunction

  function real rate(int s);
    return ber_side[s] >= 0.0 ? ber_side[s] : ber;
  endfunction

  // Uniform in (0, 1) from a side's own xorshift sequence
  function real own_uniform(int s);
    longint unsigned x;
    x = rng_state[s];
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rng_state[s] = x;
    return (real'(x >> 11) + 1.0) / 9007199254740994.0;
  endfunction

  function longint geometric(int s);
    real u;
    if (rate(s) <= 0.0) return 64'h7FFF_FFFF_FFFF;
    if (own_rng) u = own_uniform(s);
    else u = (real'($urandom()) + 1.0) / 4294967297.0;
    return longint'($floor($ln(u) / $ln(1.0 - rate(s))));
  endfunction

  function void set_ber(real value);
    ber = value;
    for (int s = 0; s < 2; s++) bits_to_error[s] = geometric(s);
  endfunction

  function void set_ber_side(int s, real value);
    ber_side[s] = value;
    bits_to_error[s] = geometric(s);
  endfunction

  // Restarts both sides' own error sequences from one seed
  function void reseed_errors(int seed);
    own_rng = 1;
    for (int s = 0; s < 2; s++) rng_state[s] = 64'h9E37_79B9_7F4A_7C15 * longint'(2 * seed + s + 1);
    for (int s = 0; s < 2; s++) bits_to_error[s] = geometric(s);
  endfunction

  // Action on burst index of side s, made when first asked for
  function bnh_burst_act act(int s, int index);
    if (!act_at[s].exists(index)) act_at[s][index] = new();
    return act_at[s][index];
  endfunction

  function bnh_burst_act next_act(int s, int ahead = 0);
    return act(s, bursts[s] + ahead);
  endfunction

  function void arm(int s, bnh_burst_act a);
    armed[s].push_back(a);
  endfunction

  task drive_idle(int s);
    bb[s].tx_ready <= 1'b0;
    bb[1-s].rx_valid <= 1'b0;
    bb[1-s].rx_first <= 1'b0;
    bb[1-s].rx_last <= 1'b0;
    bb[1-s].rx_data <= '0;
  endtask

  // Errors on one beat of a burst; beat 0 is the header
  function bit [511:0] corrupt(int s, bnh_burst_rec r, int beat_no, bit [511:0] d);
    bit [511:0] e;
    bit [511:0] sent;
    bit quiet;
    sent = d;
    if (sent_xor[s].size() != 0)
      for (int i = 0; i < 64; i++)
        if (sent_xor[s].exists(64 * beat_no + i)) sent[8*i+:8] ^= sent_xor[s][64*beat_no+i];
    if (sent != d) r.as_sent[beat_no] = sent;
    e = sent;
    quiet = quiet_bursts[s] > 0 || r.quiet;
    if (hook[s] != null) hook[s].on_beat(r, beat_no, d, e);

    if (beat_no == 0 && r.hdr_corrupted) begin
      // Four flips in each of three words of each copy: every Golay word so hit is rejected
      for (int copy = 0; copy < 2; copy++) begin
        int first_word;
        first_word = $urandom_range(7);
        for (int w = first_word; w < first_word + 3; w++)
          for (int j = 0; j < 4; j++) e[256*copy+10*(6*j+$urandom_range(5))+w] ^= 1'b1;
      end
    end

    if (r.killed_block >= 0 && beat_no >= 1 + r.killed_block * block_beats() &&
        beat_no < 1 + (r.killed_block + 1) * block_beats())
      for (int i = 0; i < 64; i++) e[8*i+:8] = e[8*i+:8] ^ 8'($urandom_range(255, 1));

    if (kill_at[s].size() != 0)
      for (int i = 0; i < 64; i++)
        if (kill_at[s].exists(64 * beat_no + i)) e[8*i+:8] = e[8*i+:8] ^ 8'($urandom_range(255, 1));

    // Exactly cw_errors symbols of every lane codeword, none in the pad slot
    if (!quiet && cw_errors > 0 && beat_no >= 1 && r.mode != 0) begin
      int sym;
      int b;
      sym = 64 / irs_depth;
      b = (beat_no - 1) % block_beats();
      if (b == 0)
        for (int lane = 0; lane < irs_depth; lane++) begin
          int placed;
          for (int slot = 0; slot < 256; slot++) cw_hit[s][lane][slot] = 0;
          placed = 0;
          while (placed < cw_errors) begin
            int slot;
            slot = $urandom_range(255, 1);
            if (!cw_hit[s][lane][slot]) begin
              cw_hit[s][lane][slot] = 1;
              placed++;
            end
          end
        end
      for (int i = 0; i < 64; i++)
        if (cw_hit[s][i/sym][b*sym+i%sym]) e[8*i+:8] = e[8*i+:8] ^ 8'($urandom_range(255, 1));
    end

    if (!quiet && burst_err_len[s] > 0 && beat_no >= burst_err_beat[s]) begin
      for (int i = 0; i < 64 && burst_err_len[s] > 0; i++) begin
        e[8*i+:8] = e[8*i+:8] ^ 8'($urandom_range(255, 1));
        burst_err_len[s]--;
      end
    end

    if (!quiet && rate(s) > 0.0) begin
      while (bits_to_error[s] < 512) begin
        e[bits_to_error[s]] ^= 1'b1;
        bits_to_error[s] += 1 + geometric(s);
      end
      bits_to_error[s] -= 512;
    end

    // Changes as sent are not channel errors
    for (int i = 0; i < 64; i++) if (e[8*i+:8] != sent[8*i+:8]) r.err_pos.push_back(64 * beat_no + i);
    return e;
  endfunction

  function void start_burst(int s);
    bnh_burst_rec r;
    bit [103:0] f;
    burst_hdr_t h;
    bit targeted;
    bit calm;
    bnh_burst_act a;
    r = new();
    r.side = s;
    r.index = bursts[s]++;
    r.t_start = bnh_log::cycle;
    r.killed_block = -1;
    // A burst whose preamble was lost cannot be heard, so only audible bursts count
    if (airborne[1-s] && !(cur[1-s] != null && cur[1-s].dropped)) begin
      overlaps++;
      bnh_log::error($sformatf("half duplex side %0d", s), "peer burst off the air",
                     "burst started while the peer burst is on air");
    end
    if (last_rx_end[s] >= 0 && bnh_log::cycle - last_rx_end[s] < turnaround_cycles - 2)
      bnh_log::error($sformatf("turnaround side %0d", s),
                     $sformatf("burst start %0d cycles after bb_rx_last", turnaround_cycles),
                     $sformatf("%0d cycles", bnh_log::cycle - last_rx_end[s]));

    // Directed actions may wait for a burst type, read from the clean header
    h = burst_hdr_t'(0);
    if (bnh_codec::hdr_decode_clean(bb[s].tx_data[255:0], f)) h = burst_hdr_t'(f);
    r.mode = int'(h.mode);

    // A burst that answers nothing waits for the response timeout
    if (timeout_cycles[s] > 0 && last_tx_end[s] >= 0 && !heard_since_tx[s] && h.btype != BURST_SETUP &&
        bnh_log::cycle - last_tx_end[s] < timeout_cycles[s] - 4)
      bnh_log::error($sformatf("timeout side %0d", s),
                     $sformatf("unanswered burst at least %0d cycles after the last", timeout_cycles[s]),
                     $sformatf("%0d cycles", bnh_log::cycle - last_tx_end[s]));
    targeted = target_btype[s] < 0 || int'(h.btype) == target_btype[s];

    // This burst's own action, else the first armed one if the burst carries what it needs
    a = null;
    if (act_at[s].exists(r.index)) begin
      a = act_at[s][r.index];
      act_at[s].delete(r.index);
    end else if (armed[s].size() != 0 && (!armed[s][0].need_data || h.btype == BURST_DATA) &&
                 (!armed[s][0].need_req || h.req_len != 0) && (!armed[s][0].need_ir || h.ir_count != 0))
      a = armed[s].pop_front();
    r.quiet = a != null && a.quiet;
    calm = quiet_bursts[s] > 0 || r.quiet;

    if (targeted && drop_next[s] > 0) begin
      r.dropped = 1;
      drop_next[s]--;
    end else if (!calm && $urandom_range(99) < drop_pct) r.dropped = 1;
    if (a != null && a.drop) r.dropped = 1;
    if (targeted && hdr_corrupt_next[s] > 0) begin
      r.hdr_corrupted = 1;
      hdr_corrupt_next[s]--;
    end else if (!calm && $urandom_range(99) < hdr_corrupt_pct) r.hdr_corrupted = 1;
    if (targeted && kill_block_next[s] >= 0) r.killed_block = kill_block_next[s];
    if (targeted && trunc_beats[s] > 0) begin
      r.rx_beats = trunc_beats[s];
      r.rx_last_early = trunc_with_last[s];
      r.copy_gap = trunc_copy_gap[s];
      trunc_beats[s] = 0;
      trunc_copy_gap[s] = -1;
    end
    if (targeted && prefix_rec[s] != null) begin
      r.prefix = prefix_rec[s];
      r.prefix_beats = prefix_beats[s];
      r.prefix_gap = prefix_gap[s];
      prefix_rec[s] = null;
    end
    if (targeted && bad_after_gap[s] >= 0) begin
      r.bad_after_gap = bad_after_gap[s];
      bad_after_gap[s] = -1;
    end
    shift[s] = 0;
    trunc_held_valid[s] = 0;
    walk_on[s] = (spoil_seq[s] >= 0 || spoil_pct[s] > 0) && int'(h.mode) == 0;
    walk_off[s] = int'(h.ack_len) + int'(h.req_len) + IR_ENTRY_BYTES * int'(h.ir_count);
    spoil_at[s] = -1;
    burst_err_len[s] = 0;
    sent_xor[s].delete();
    kill_at[s].delete();
    if (a != null) plan_act(s, r, h, a);
    if (!calm && $urandom_range(99) < byte_burst_pct) begin
      burst_err_beat[s] = $urandom_range(200);
      burst_err_len[s]  = $urandom_range(byte_burst_max, 1);
    end
    cur[s] = r;
    airborne[s] = 1;
    state[s] = 1;
    pre_left[s] = preamble_cycles;
    rate_acc[s] = 0;
  endfunction

  function void end_burst(int s);
    bnh_burst_rec r;
    r = cur[s];
    if (quiet_bursts[s] > 0) quiet_bursts[s]--;
    // A directed kill counts only where the burst reached the block
    if (r.killed_block >= 0) begin
      if (r.beats.size() > 1 + r.killed_block * block_beats()) kill_block_next[s] = -1;
      else r.killed_block = -1;
    end
    if (r.cw_killed_block >= 0 && r.beats.size() <= 1 + r.cw_killed_block * block_beats()) r.cw_killed_block = -1;
    sent_xor[s].delete();
    kill_at[s].delete();
    if (trunc_held_valid[s]) begin
      trunc_held[s].due = bnh_log::cycle + latency + shift[s];
      pipe[s].push_back(trunc_held[s]);
      trunc_held_valid[s] = 0;
    end
    if (r.copy_gap >= 0 && !r.cut && !r.dropped && pipe[s].size() != 0)
      push_copy(s, r, pipe[s][pipe[s].size()-1].due);
    if (r.bad_after_gap >= 0 && !r.cut && !r.dropped) push_bad_after(s, r);
    rxq_end(s, r);
    last_done[s] = r;
    done_q.push_back(r);
    last_tx_end[s] = bnh_log::cycle;
    heard_since_tx[s] = 0;
    cur[s] = null;
    state[s] = 0;
  endfunction


  // SECTIONS CHANGED AS SENT AND CODEWORDS KILLED

  // Block, beat within the block and byte of a region offset under a coded mode
  function void region_at(int mode, int offset, output int block, output int beat, output int byte_no);
    int k;
    int sym;
    int low;
    int idx;
    k = bnh_codec::mode_k_int(mode);
    sym = 64 / irs_depth;
    block = offset / (irs_depth * k);
    low = offset % (irs_depth * k);
    idx = 0;
    beat = 0;
    byte_no = 0;
    for (int b = 0; b < block_beats(); b++) begin
      int data_slots;
      data_slots = 0;
      for (int j = 0; j < sym; j++) if (b * sym + j >= 1 && b * sym + j <= k) data_slots++;
      if (idx + irs_depth * data_slots <= low) begin
        idx += irs_depth * data_slots;
        continue;
      end
      for (int i = 0; i < 64; i++) begin
        int slot;
        slot = b * sym + i % sym;
        if (slot < 1 || slot > k) continue;
        if (idx == low) begin
          beat = b;
          byte_no = i;
          return;
        end
        idx++;
      end
    end
  endfunction

  function void add_sent_xor(int s, int pos, bit [7:0] value);
    if (sent_xor[s].exists(pos)) sent_xor[s][pos] ^= value;
    else sent_xor[s][pos] = value;
  endfunction

  // One region byte changed as sent. Under FEC the lane codeword's parity takes the parity of the
  // change itself, which by linearity keeps the codeword valid.
  function void spoil_as_sent(int s, int mode, int offset, bit [7:0] value);
    int block;
    int beat;
    int byte_no;
    int sym;
    int k;
    int lane;
    int slot;
    int first_beat;
    byte unsigned data[];
    byte unsigned par[];
    if (mode == 0) begin
      add_sent_xor(s, 64 * (1 + offset / 64) + offset % 64, value);
      return;
    end
    region_at(mode, offset, block, beat, byte_no);
    sym = 64 / irs_depth;
    k = bnh_codec::mode_k_int(mode);
    first_beat = 1 + block * block_beats();
    add_sent_xor(s, 64 * (first_beat + beat) + byte_no, value);
    lane = byte_no / sym;
    slot = beat * sym + byte_no % sym;
    data = new[k];
    foreach (data[i]) data[i] = 0;
    data[slot-1] = value;
    bnh_codec::rs_parity(mode, data, par);
    foreach (par[j]) begin
      int p;
      p = k + 1 + j;
      add_sent_xor(s, 64 * (first_beat + p / sym) + lane * sym + p % sym, par[j]);
    end
  endfunction

  // Four flips in one Golay word of a code block, which the word's decoder always rejects
  function bit [255:0] golay_flips(int word);
    bit used[24];
    int placed;
    golay_flips = '0;
    foreach (used[j]) used[j] = 0;
    placed = 0;
    while (placed < 4) begin
      int j;
      j = $urandom_range(23);
      if (!used[j]) begin
        used[j] = 1;
        golay_flips[10*j+word] = 1'b1;
        placed++;
      end
    end
  endfunction

  // Plans the burst's action from its clean header
  function void plan_act(int s, bnh_burst_rec r, burst_hdr_t h, bnh_burst_act a);
    int mode;
    int sections;
    mode = int'(h.mode);
    sections = int'(h.ack_len) + int'(h.req_len);
    if (a.ack_crc && h.ack_len >= 4) begin
      spoil_as_sent(s, mode, int'(h.ack_len) - 1, 8'hFF);
      r.ack_spoiled = 1;
    end
    if (a.req_crc && h.req_len >= 4) begin
      spoil_as_sent(s, mode, sections - 1, 8'hFF);
      r.req_spoiled = 1;
    end

    foreach (a.spoil_offsets[n]) spoil_as_sent(s, mode, a.spoil_offsets[n], 8'hFF);
    foreach (a.xor_offsets[n]) spoil_as_sent(s, mode, a.xor_offsets[n], a.xor_values[n]);

    foreach (a.ir_entries[n]) begin
      int half;
      int word;
      int base;
      bit [255:0] flips;
      if (a.ir_entries[n] < 0 || a.ir_entries[n] >= int'(h.ir_count)) continue;
      half = a.ir_half >= 0 ? a.ir_half : int'($urandom_range(1));
      word = $urandom_range(9);
      base = sections + IR_ENTRY_BYTES * a.ir_entries[n] + CODE_BLOCK_BYTES * half;
      flips = golay_flips(word);
      for (int i = 0; i < 32; i++) if (flips[8*i+:8] != 0) spoil_as_sent(s, mode, base + i, flips[8*i+:8]);
      r.ir_spoiled.push_back(a.ir_entries[n]);
      r.ir_spoiled_half.push_back(half);
      r.ir_spoiled_word.push_back(word);
    end

    // An error burst over the same slots of every lane codeword of one block, centred on the
    // offset's slot
    if (a.kill_offset >= 0 && mode != 0) begin
      int block;
      int beat;
      int byte_no;
      int sym;
      int n;
      int first;
      region_at(mode, a.kill_offset, block, beat, byte_no);
      sym = 64 / irs_depth;
      n = a.kill_syms >= 0 ? a.kill_syms : bnh_codec::mode_t_int(mode) + 1;
      if (n > 255) n = 255;
      first = beat * sym + byte_no % sym - n / 2;
      if (first < 1) first = 1;
      if (first + n > 256) first = 256 - n;
      for (int lane = 0; lane < irs_depth; lane++)
        for (int slot = first; slot < first + n; slot++)
          kill_at[s][64*(1+block*block_beats()+slot/sym)+lane*sym+slot%sym] = 1;
      r.cw_killed_block = block;
      r.cw_killed_syms = n;
    end
  endfunction

  // Next delivery cycle after t at the raw-rate duty
  function longint paced(longint t, ref longint acc);
    do begin
      t++;
      acc += raw_mbps;
    end while (acc < BEAT_RATE_MBPS);
    acc -= BEAT_RATE_MBPS;
    return t;
  endfunction

  // Start of an earlier burst, cut off by the header beat of the burst now starting
  function void push_prefix(int s, bnh_burst_rec r);
    longint t;
    longint acc;
    bnh_rx_beat_t b;
    t = bnh_log::cycle + latency;
    acc = 0;
    for (int i = 0; i < r.prefix_beats && i < r.prefix.beats.size(); i++) begin
      b.data = r.prefix.beats[i];
      b.first = (i == 0);
      b.last = 0;
      b.due = t;
      pipe[s].push_back(b);
      if (i + 1 < r.prefix_beats) t = paced(t, acc);
    end
    shift[s] = t + r.prefix_gap + 1 - (bnh_log::cycle + latency);
  endfunction

  // A burst whose header copies both fail, after the burst just ended
  function void push_bad_after(int s, bnh_burst_rec r);
    longint t;
    longint acc;
    bnh_rx_beat_t b;
    bit [511:0] h;
    h = r.beats[0];
    for (int copy = 0; copy < 2; copy++)
      for (int w = 0; w < 3; w++)
        for (int j = 0; j < 4; j++) h[256*copy+10*(6*j+$urandom_range(5))+w] ^= 1'b1;
    t = bnh_log::cycle + latency + shift[s] + r.bad_after_gap + 1;
    acc = 0;
    for (int i = 0; i < bad_after_beats; i++) begin
      b.data = (i == 0) ? h : {16{$urandom()}};
      b.first = (i == 0);
      b.last = (i == bad_after_beats - 1);
      b.due = t;
      pipe[s].push_back(b);
      t = paced(t, acc);
    end
  endfunction

  function byte unsigned region_byte(bnh_burst_rec r, int i);
    return r.beats[1+i/64][8*(i%64)+:8];
  endfunction

  // Follows the slots of a burst with FEC off as its beats are taken, to find the CRC to spoil
  function void walk_slots(int s, int region_bytes);
    while (walk_on[s] && walk_off[s] + 32 <= region_bytes) begin
      bit [255:0] blk;
      bit [103:0] f;
      frag_hdr_t fh;
      for (int i = 0; i < 32; i++) blk[8*i+:8] = region_byte(cur[s], walk_off[s] + i);
      if (!bnh_codec::hdr_decode_clean(blk, f)) begin
        walk_on[s] = 0;
        return;
      end
      fh = frag_hdr_t'(f);
      case (fh.ftype)
        FRAG_DATA: begin
          // One spoil at a time: a random pick waits until the previous spoilt byte has gone out
          if (int'(fh.seq) == spoil_seq[s] ||
              (spoil_pct[s] > 0 && spoil_at[s] < region_bytes - 64 && $urandom_range(99) < spoil_pct[s])) begin
            spoil_at[s] = walk_off[s] + 32 + ((int'(fh.len_m1) + 4) & ~3);
            cur[s].spoiled_seqs.push_back(int'(fh.seq));
            spoil_count[s]++;
          end
          walk_off[s] += int'(slot_bytes(fh.len_m1));
        end
        FRAG_SKIP: walk_off[s] += 288;
        default: walk_on[s] = 0;
      endcase
    end
  endfunction

  // REPLAYS AND CUTTING HEADERS
  // Directed: a clean copy of the next DATA burst of a side reaches the peer replay_gap idle
  // cycles after that burst's last beat. The copy is paced like the burst itself.
  int replay_gap[2] = '{-1, -1};
  longint replays_sent[2];

  // Directed: the next truncated burst of a side (trunc_beats, without bb_rx_last) is cut off by
  // a header beat alone, cut_gap idle cycles after its last delivered beat. The header repeats the
  // burst's own fields with ack_len changed by cut_ack_delta, and carries bb_rx_last itself.
  int cut_gap[2] = '{-1, -1};
  int cut_ack_delta[2];
  longint cuts_sent[2];

  // Directed: the cutting header names this burst type instead of the burst's own, -1 its own,
  // and an epoch moved by cut_epoch_delta
  int cut_btype[2] = '{-1, -1};
  int cut_epoch_delta[2];

  // Directed: the CRC of this percentage of DATA fragments is spoilt, FEC off only
  int spoil_pct[2];

  // Directed: the copy's ACK section fails its CRC, so that the copy brings only its slots
  bit replay_spoil_ack = 1;

  bit [511:0] beats_copy[$];

  // Flips the last byte of the ACK section in beats_copy, parity recomputed under FEC
  function void spoil_ack_crc(int mode, int ack_len);
    int sym;
    int k;
    int idx;
    int lane;
    byte unsigned data[];
    byte unsigned par[];
    if (ack_len < 4) return;
    if (mode == 0) begin
      beats_copy[1+(ack_len-1)/64][8*((ack_len-1)%64)+:8] ^= 8'hFF;
      return;
    end
    sym = 64 / irs_depth;
    k = bnh_codec::mode_k_int(mode);
    idx = 0;
    lane = -1;
    for (int b = 0; b < 4 * irs_depth && lane < 0; b++)
      for (int i = 0; i < 64 && lane < 0; i++) begin
        int slot;
        slot = b * sym + i % sym;
        if (slot < 1 || slot > k) continue;
        if (idx == ack_len - 1) begin
          beats_copy[1+b][8*i+:8] ^= 8'hFF;
          lane = i / sym;
        end
        idx++;
      end
    if (lane < 0) return;
    data = new[k];
    for (int slot = 1; slot <= k; slot++) data[slot-1] = beats_copy[1+slot/sym][8*(lane*sym+slot%sym)+:8];
    bnh_codec::rs_parity(mode, data, par);
    for (int slot = k + 1; slot < 256; slot++) beats_copy[1+slot/sym][8*(lane*sym+slot%sym)+:8] = par[slot-k-1];
  endfunction

  function void rxq_end(int s, bnh_burst_rec r);
    bit [103:0] f;
    burst_hdr_t h;
    longint t;
    longint acc;
    bnh_rx_beat_t b;
    if (replay_gap[s] < 0 || r.cut || r.dropped || r.rx_beats >= 0 || r.prefix != null) return;
    if (!bnh_codec::hdr_decode_clean(r.beats[0][255:0], f)) return;
    h = burst_hdr_t'(f);
    if (h.btype != BURST_DATA) return;
    r.replayed = 1;
    r.replay_gap = replay_gap[s];
    replay_gap[s] = -1;
    t = bnh_log::cycle + latency + shift[s] + r.replay_gap + 1;
    r.replay_first = t;
    acc = 0;
    beats_copy = r.beats;
    if (replay_spoil_ack) spoil_ack_crc(int'(h.mode), int'(h.ack_len));
    for (int i = 0; i < beats_copy.size(); i++) begin
      b.data = beats_copy[i];
      b.first = (i == 0);
      b.last = (i == beats_copy.size() - 1);
      b.due = t;
      pipe[s].push_back(b);
      t = paced(t, acc);
    end
    r.replay_last = t;
    replays_sent[s]++;
  endfunction

  // The whole burst as sent, after a truncated delivery that ended at last_due
  function void push_copy(int s, bnh_burst_rec r, longint last_due);
    longint t;
    longint acc;
    bnh_rx_beat_t b;
    t = last_due + r.copy_gap + 1;
    r.replay_first = t;
    acc = 0;
    for (int i = 0; i < r.beats.size(); i++) begin
      b.data = r.beats[i];
      b.first = (i == 0);
      b.last = (i == r.beats.size() - 1);
      b.due = t;
      pipe[s].push_back(b);
      if (i + 1 < r.beats.size()) t = paced(t, acc);
    end
    r.replay_last = t;
    r.copied = 1;
    trunc_copies[s]++;
  endfunction

  function void rxq_cut_after(int s, bnh_burst_rec r, longint last_due);
    bit [103:0] f;
    burst_hdr_t h;
    bit [255:0] blk;
    bnh_rx_beat_t b;
    if (cut_gap[s] < 0) return;
    if (!bnh_codec::hdr_decode_clean(r.beats[0][255:0], f)) return;
    h = burst_hdr_t'(f);
    h.ack_len = 16'(int'(h.ack_len) + cut_ack_delta[s]);
    if (cut_btype[s] >= 0) h.btype = burst_type_e'(cut_btype[s]);
    h.epoch = 8'(int'(h.epoch) + cut_epoch_delta[s]);
    blk = bnh_codec::hdr_encode(104'(h));
    r.cut_by_hdr = 1;
    r.cut_gap = cut_gap[s];
    r.cut_ack_len = int'(h.ack_len);
    b.data = {blk, blk};
    b.first = 1;
    b.last = 1;
    b.due = last_due + cut_gap[s] + 1;
    pipe[s].push_back(b);
    cut_gap[s] = -1;
    cuts_sent[s]++;
  endfunction

  task tick();
    for (int s = 0; s < 2; s++) begin
      bit v;
      bit ready_now;
      v = bb[s].tx_valid;
      ready_now = ready_q[s];

      // Receiver side of this direction
      if (!bb[1-s].rst_n && cur[s] != null) cur[s].rx_reset = 1;
      if (rx_run[s] > 0 && rx_run_left[s] == 0 && pipe[s].size() != 0 &&
          (pipe[s].size() >= rx_run[s] || pipe[s][pipe[s].size()-1].last || state[s] == 0))
        rx_run_left[s] = rx_run[s];
      if (pipe[s].size() != 0 && pipe[s][0].due <= bnh_log::cycle && (rx_run[s] == 0 || rx_run_left[s] > 0)) begin
        bnh_rx_beat_t b;
        if (rx_run_left[s] > 0) rx_run_left[s]--;
        b = pipe[s].pop_front();
        heard_since_tx[1-s] = 1;
        bb[1-s].rx_valid <= 1'b1;
        bb[1-s].rx_data  <= b.data;
        bb[1-s].rx_first <= b.first;
        bb[1-s].rx_last  <= b.last;
        if (b.last) last_rx_end[1-s] = bnh_log::cycle + 1;
      end else begin
        bb[1-s].rx_valid <= 1'b0;
        bb[1-s].rx_first <= 1'b0;
        bb[1-s].rx_last  <= 1'b0;
      end
      if (state[s] == 0 && pipe[s].size() == 0) airborne[s] = 0;

      // Transmitter in reset: idle, and a burst under way is cut off
      reset_cycles[s] = bb[s].rst_n ? 0 : reset_cycles[s] + 1;
      if (!bb[s].rst_n) begin
        if (v && reset_cycles[s] > 2) bnh_log::error($sformatf("side %0d reset", s), "bb_tx_valid low", "high");
        if (cur[s] != null) begin
          cur[s].cut = 1;
          end_burst(s);
        end
        ready_q[s] = 0;
        bb[s].tx_ready <= ready_in_reset[s];
        continue;
      end

      case (state[s])
        0: begin
          if (v) begin
            if (!bb[s].tx_first)
              bnh_log::error($sformatf("side %0d tx", s), "bb_tx_first on a burst's first beat",
                             "bb_tx_valid without bb_tx_first");
            start_burst(s);
          end
        end
        1: begin
          if (!v)
            bnh_log::error($sformatf("side %0d tx", s), "bb_tx_valid held through the preamble",
                           "valid fell");
          else if (bb[s].tx_data != prev_data[s])
            bnh_log::error($sformatf("side %0d tx", s), "header beat unchanged until taken", "changed");
          if (pre_left[s] > 0) pre_left[s]--;
          if (pre_left[s] == 0) state[s] = 2;
        end
        default: begin
          air_cycles[s]++;
          if (ready_now) ready_on_air[s]++;
          if (!v) begin
            underflows++;
            underflow_side[s]++;
            bnh_log::error($sformatf("side %0d tx", s), "bb_tx_valid high from first to last",
                           $sformatf("valid low at beat %0d%s", cur[s].beats.size(),
                                     ready_now ? ", underflow" : ""));
          end else if (prev_wait[s] && bb[s].tx_data != prev_data[s])
            bnh_log::error($sformatf("side %0d tx", s), "beat unchanged until taken", "changed");
          if (ready_now && v) begin
            bit [511:0] d;
            int n;
            bnh_rx_beat_t b;
            n = cur[s].beats.size();
            d = bb[s].tx_data;
            if (bb[s].tx_first != (n == 0))
              bnh_log::error($sformatf("side %0d tx", s), "bb_tx_first on the header beat only",
                             $sformatf("bb_tx_first %0d at beat %0d", bb[s].tx_first, n));
            cur[s].beats.push_back(d);
            beats_moved++;
            beats_on_air[s]++;
            if (n > 0 && walk_on[s]) walk_slots(s, 64 * n);
            if (!cur[s].dropped) begin
              if (n == 0 && cur[s].prefix != null) push_prefix(s, cur[s]);
              b.data = corrupt(s, cur[s], n, d);
              if (spoil_at[s] >= 64 * (n - 1) && spoil_at[s] < 64 * n)
                b.data[8*(spoil_at[s]-64*(n-1))+:8] = ~b.data[8*(spoil_at[s]-64*(n-1))+:8];
              if (n == 0) cur[s].hdr_seen = b.data;
              b.first = (n == 0);
              b.last = bb[s].tx_last;
              b.due = bnh_log::cycle + latency + shift[s];
              if (cur[s].rx_beats < 0) pipe[s].push_back(b);
              else begin
                // The unfinished block of a truncated burst fails at the peer. A clean copy of the
                // whole burst that follows brings every byte, so then nothing is marked lost.
                int lost_from;
                lost_from = 1 + ((cur[s].rx_beats - 1) / block_beats()) * block_beats();
                if (n >= lost_from && n > 0 && cur[s].copy_gap < 0)
                  for (int i = 0; i < 64; i++) cur[s].err_pos.push_back(64 * n + i);
                if (n == cur[s].rx_beats - 1 && cur[s].rx_last_early && !b.last) begin
                  b.last = 1;
                  trunc_held[s] = b;
                  trunc_held_valid[s] = 1;
                end else if (n < cur[s].rx_beats) begin
                  pipe[s].push_back(b);
                  if (n == cur[s].rx_beats - 1) rxq_cut_after(s, cur[s], b.due);
                end
              end
            end
            if (bb[s].tx_last) begin
              cur[s].t_end = bnh_log::cycle + latency;
              end_burst(s);
            end
          end
        end
      endcase

      prev_wait[s] = v && !(ready_now && state[s] == 2);
      prev_data[s] = bb[s].tx_data;

      // Ready for the next cycle at the raw-rate duty
      ready_q[s] = 0;
      if (state[s] == 2) begin
        rate_acc[s] += raw_mbps;
        if (rate_acc[s] >= BEAT_RATE_MBPS) begin
          rate_acc[s] -= BEAT_RATE_MBPS;
          ready_q[s] = 1;
        end
      end
      bb[s].tx_ready <= ready_q[s];
    end
  endtask
endclass
