// Testbench of the receive check with HARQ: holds, IR entries, held bitmap and late verdicts.
module tb_rxchk_harq;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = BUF_BYTES_MAX;
  parameter int unsigned IRS_DEPTH = IRS_DEPTH_MAX;  // taken for the row's build, unused here

  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned WAIT_LIMIT = 4000;
  localparam logic [EPOCH_W-1:0] EPOCH = 8'h35;

  `include "bnh_tb_codec.svh"

  // CLOCK, RESET, COUNTERS
  logic        clk;
  logic        rst_n;
  int unsigned cyc;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "tb_rxchk_harq: watchdog at cycle %0d", cyc);
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors < 60) begin
      $display("ERROR at cycle %0d: %s", cyc, what);
    end
  endfunction

  // DUT
  cfg_t                                                cfg;
  logic                                                linkup;
  logic                                                linkdown;
  logic                                                linked;
  logic                                                harq;
  logic                                                hdr_valid;
  logic                                                hdr_ok;
  logic                                                region_valid;
  burst_hdr_t                                          region_hdr;
  logic                                                region_cut;
  logic                                                rx_end;
  logic                                                rx_region;
  logic                                                dec_valid;
  logic          [          BEAT_W-1:0]                dec_data;
  logic          [      BEAT_BYTES-1:0]                dec_fail;
  logic          [      BEAT_BYTES-1:0]                dec_suspect;
  logic          [      BEAT_BYTES-1:0]                dec_kept;
  logic                                                dec_first;
  logic                                                dec_last;
  logic                                                frag_valid;
  rx_frag_t                                            frag;
  logic                                                data_valid;
  logic          [          BEAT_W-1:0]                data;
  logic                                                data_last;
  logic                                                verdict_valid;
  logic                                                verdict_ok;
  logic                                                verdict_hold;
  logic                                                skip_valid;
  rx_skip_t                                            skip;
  logic          [ NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] free_blks;
  logic                                                late_valid;
  harq_verdict_t                                       late;
  logic                                                late_ready;
  logic                                                hold_ok;
  logic                                                hold_room;
  logic                                                hold_valid;
  hold_rec_t                                           hold;
  logic                                                ir_valid;
  logic          [IR_ENTRY_BYTES*8-1:0]                ir_entry;
  logic                                                ir_end;
  logic                                                ack_hdr_ok;
  logic                                                held_rd_en;
  logic          [                 7:0]                held_rd_addr;
  logic                                                held_rd_gnt;
  logic          [                63:0]                held_rd_data;
  logic                                                hqr_verdict_valid;
  harq_verdict_t                                       hqr_verdict;
  logic                                                hqr_verdict_ready;
  logic                                                bm_rd_en;
  logic          [                 7:0]                bm_rd_addr;
  logic                                                bm_rd_gnt;
  logic          [                63:0]                bm_rd_data;
  logic          [           SEQ_W-1:0]                ack_base;
  logic          [           SEQ_W-1:0]                ack_end;
  logic                                                ack_done;
  logic                                                sec_taken;
  logic          [          SEQ_W-1:0]                held_end;
  logic                                                la_valid;
  logic                                                la_hdr_ok;
  fec_mode_e                                           la_mode;
  logic          [                 5:0]                la_hdr_bits;
  logic          [                15:0]                la_frags;
  logic          [                15:0]                la_frags_failed;
  cnt_inc_t                                            cnt;

  // The planner copies our sections a few cycles after each done pulse; late verdicts wait for it
  logic [3:0] taken_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_pipe_q <= '0;
    end else begin
      taken_pipe_q <= {taken_pipe_q[2:0], ack_done};
    end
  end

  assign sec_taken = taken_pipe_q[3];

  bnh_rxchk #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .bst_rxc_linkup       (linkup),
      .bst_rxc_linkdown     (linkdown),
      .bst_rxc_linked       (linked),
      .bst_rxc_epoch        (EPOCH),
      .bst_all_harq         (harq),
      .bst_rxc_sec_taken    (sec_taken),
      .hrx_rxc_hdr_valid    (hdr_valid),
      .hrx_rxc_hdr_ok       (hdr_ok),
      .hrx_rxc_region_valid (region_valid),
      .hrx_rxc_region_hdr   (region_hdr),
      .hrx_rxc_region_cut   (region_cut),
      .hrx_rxc_rx_end       (rx_end),
      .hrx_rxc_rx_region    (rx_region),
      .hrx_rxc_rx_mode      (MODE_RS239),
      .hrx_rxc_rx_bits      (6'd0),
      .dec_rxc_valid        (dec_valid),
      .dec_rxc_data         (dec_data),
      .dec_rxc_fail         (dec_fail),
      .dec_rxc_suspect      (dec_suspect),
      .dec_rxc_kept         (dec_kept),
      .dec_rxc_first        (dec_first),
      .dec_rxc_last         (dec_last),
      .rxc_ror_frag_valid   (frag_valid),
      .rxc_ror_frag         (frag),
      .rxc_ror_data_valid   (data_valid),
      .rxc_ror_data         (data),
      .rxc_ror_data_last    (data_last),
      .rxc_ror_verdict_valid(verdict_valid),
      .rxc_ror_verdict_ok   (verdict_ok),
      .rxc_ror_verdict_hold (verdict_hold),
      .rxc_ror_skip_valid   (skip_valid),
      .rxc_ror_skip         (skip),
      .ror_rxc_free_blks    (free_blks),
      .rxc_ror_late_valid   (late_valid),
      .rxc_ror_late         (late),
      .ror_rxc_late_ready   (late_ready),
      .ror_rxc_hold_ok      (hold_ok),
      .hqr_rxc_hold_room    (hold_room),
      .rxc_hqr_hold_valid   (hold_valid),
      .rxc_hqr_hold         (hold),
      .rxc_hqr_ir_valid     (ir_valid),
      .rxc_hqr_ir_entry     (ir_entry),
      .rxc_hqr_ir_end       (ir_end),
      .rxc_hqr_ack_hdr_ok   (ack_hdr_ok),
      .hqr_rxc_held_rd_en   (held_rd_en),
      .hqr_rxc_held_rd_addr (held_rd_addr),
      .rxc_hqr_held_rd_gnt  (held_rd_gnt),
      .rxc_hqr_held_rd_data (held_rd_data),
      .hqr_rxc_verdict_valid(hqr_verdict_valid),
      .hqr_rxc_verdict      (hqr_verdict),
      .rxc_hqr_verdict_ready(hqr_verdict_ready),
      .ack_rxc_bm_rd_en     (bm_rd_en),
      .ack_rxc_bm_rd_addr   (bm_rd_addr),
      .rxc_ack_bm_rd_gnt    (bm_rd_gnt),
      .rxc_ack_bm_rd_data   (bm_rd_data),
      .rxc_ack_base         (ack_base),
      .rxc_ack_end          (ack_end),
      .rxc_hqr_held_end     (held_end),
      .rxc_ack_done         (ack_done),
      .rxc_la_valid         (la_valid),
      .rxc_la_hdr_ok        (la_hdr_ok),
      .rxc_la_mode          (la_mode),
      .rxc_la_hdr_bits      (la_hdr_bits),
      .rxc_la_frags         (la_frags),
      .rxc_la_frags_failed  (la_frags_failed),
      .rxc_csr_cnt          (cnt)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return rng_q[31:0] % n;
  endfunction

  // REFERENCE MODEL OF THE SEQ STATE
  bit received[int];
  bit held[int];

  function automatic bit is_received(int seq);
    return received.exists(seq) && received[seq];
  endfunction

  function automatic bit is_held(int seq);
    return held.exists(seq) && held[seq];
  endfunction

  // Expected verdicts of accepted fragments in region order, and counter totals. Whether a
  // fragment that the rule holds finds room is decided by the monitor, in the cycle of its hold.
  typedef struct {
    bit        good;
    bit        eligible;
    bit        over_fail;  // held for a failed byte, else for suspect bytes
    bit        shared;     // a failed byte in a beat that also holds bytes of an unkept block
    hold_rec_t rec;
  } exp_verdict_t;

  exp_verdict_t exp_verdicts[$];
  logic [IR_ENTRY_BYTES*8-1:0] exp_ir[$];
  harq_verdict_t exp_late[$];
  longint exp_cnt[NUM_CNT];
  longint got_cnt[NUM_CNT];
  int exp_ir_end;
  int exp_ack_hdr_ok;
  int exp_ir_total;  // IR entries of every region sent so far

  // Each end of the wait for IR in burst order: the IR entries sent up to and including that
  // burst's, and for a burst with a region the cycles between which it must come, counted from
  // the drive of the beat where the region's IR section ends
  typedef struct {
    int          ir_total;
    bit          timed;
    int unsigned earliest;
    int unsigned latest;
  } exp_ir_end_t;

  exp_ir_end_t exp_ir_ends[$];

  // Fragments checked and failed for adaptation, summed over every burst
  longint exp_la_frags;
  longint exp_la_failed;
  longint got_la_frags;
  longint got_la_failed;

  // Cut bursts with FEC off: the class without room in the reorder store, and the cases met
  fec_mode_e region_mode;
  int noroom_cls;
  int cut_in_taken;  // cut inside an accepted fragment
  int cut_in_dup;
  int cut_in_noroom;
  int cut_in_fill;  // cut after a fragment's CRC, inside its slot
  int cut_before_hdr;
  int cut_after_end;
  int cut_marks;  // the next region started while the cut region's last header decoded
  bit store_ready;  // the reorder store takes held fragments
  int store_refused;  // holds left out because it did not
  int exp_skips;
  int rule_a_holds;
  int rule_b_holds;
  int kept_fail_refused;  // over a failed byte, not held for lack of room or an unkept byte
  int shared_holds;  // held with a failed byte in a beat shared with an unkept block
  int suspect_delivered;

  // HELD QUEUE
  // Room is the scenario's level while fewer records than the capacity were taken, and falls in
  // the cycle after the hold that takes the last one, as in the HARQ receiver.
  localparam int unsigned NO_CAP = 32'h7fff_ffff;
  localparam int unsigned HOLD_AHEAD = 1;  // cycles from a hold to its verdict to the reorder store

  bit          room_level;
  int unsigned held_used;
  int unsigned held_cap;
  int          room_lost;  // refused while the held queue had room
  int          full_refused;  // refused because the held queue was full
  int          holds_paired;  // holds in consecutive cycles
  int          filled_refused;  // refused in the cycle after the hold that filled the queue

  // A hold is offered, and taken with room outside a link event
  logic        hold_take;

  assign hold_room = room_level && (held_used < held_cap);
  assign hold_take = hold_valid && hold_room && !linkup && !linkdown;

  always @(posedge clk) begin
    if (rst_n && hold_take) begin
      held_used <= held_used + 1;
    end
  end

  // MONITORS
  logic [IR_ENTRY_BYTES*8-1:0] got_ir[$];
  harq_verdict_t got_late[$];
  int got_ir_end;
  int got_ir_total;
  int got_ack_hdr_ok;
  int got_skips;
  int got_done;
  bit last_hold;

  typedef struct {
    bit        valid;
    bit        room;
    bit        full;
    bit        after_hold;
    hold_rec_t rec;
  } hold_seen_t;

  hold_seen_t hold_hist[HOLD_AHEAD+1];  // this cycle's hold port first

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_CNT; lane++) begin
        got_cnt[lane] += longint'(cnt[lane]);
      end
      if (la_valid) begin
        got_la_frags += longint'(la_frags);
        got_la_failed += longint'(la_frags_failed);
      end
      if (u_dut.u_parse.cut_mark) begin
        cut_marks++;
      end
      for (int i = HOLD_AHEAD; i > 0; i--) begin
        hold_hist[i] = hold_hist[i-1];
      end
      hold_hist[0] = '{
          valid: hold_take,
          room: hold_room,
          full: room_level && !hold_room,
          after_hold: last_hold,
          rec: hold
      };
      if (hold_take && last_hold) begin
        holds_paired++;
      end
      last_hold = hold_take;
      if (hold_hist[HOLD_AHEAD].valid && !(verdict_valid && verdict_hold && !verdict_ok)) begin
        fail("hold record without a held verdict to the reorder store");
      end
      if (verdict_hold && !hold_hist[HOLD_AHEAD].valid) begin
        fail("held verdict without a hold record");
      end
      if (verdict_valid) begin
        check_verdict(hold_hist[HOLD_AHEAD]);
      end
      if (ir_valid) begin
        got_ir.push_back(ir_entry);
        got_ir_total++;
      end
      if (ir_end) begin
        got_ir_end++;
        check_ir_end();
      end
      if (ack_hdr_ok) begin
        got_ack_hdr_ok++;
        if (!ack_done) begin
          fail("header flag of the request builder without a done pulse");
        end
      end
      if (skip_valid) begin
        got_skips++;
      end
      if (late_valid && late_ready) begin
        got_late.push_back(late);
      end
      if (ack_done) begin
        got_done++;
      end
    end
  end

  function automatic void check_ir_end();
    exp_ir_end_t e;
    if (exp_ir_ends.size() == 0) begin
      fail("IR end without a burst that owes one");
      return;
    end
    e = exp_ir_ends.pop_front();
    if (got_ir_total != e.ir_total) begin
      fail($sformatf("IR end after %0d IR entries, expected after %0d", got_ir_total, e.ir_total));
    end
    if (e.timed && (cyc <= e.earliest || cyc > e.latest)) begin
      fail($sformatf("IR end at cycle %0d, expected after %0d and by %0d", cyc, e.earliest, e.latest
           ));
    end
  endfunction

  // The hold port seen in the cycle of the fragment's hold decides its verdict
  function automatic void check_verdict(hold_seen_t h);
    exp_verdict_t e;
    bit expect_hold;
    if (exp_verdicts.size() == 0) begin
      fail("verdict without an accepted fragment");
      return;
    end
    e = exp_verdicts.pop_front();
    expect_hold = e.eligible && h.room;
    if (e.eligible && h.full) begin
      full_refused++;
      if (h.after_hold) begin
        filled_refused++;
      end
    end
    if (verdict_ok != e.good) begin
      fail($sformatf("verdict on seq %0d ok %0b, expected %0b", e.rec.seq, verdict_ok, e.good));
    end
    if (expect_hold && !h.valid) begin
      room_lost++;
      fail($sformatf("seq %0d not held although the held queue had room", e.rec.seq));
    end else if (h.valid != expect_hold) begin
      fail($sformatf("seq %0d held %0b, expected %0b", e.rec.seq, h.valid, expect_hold));
    end else if (expect_hold) begin
      exp_cnt[CNT_FRAG_HELD]++;
      held[e.rec.seq] = 1'b1;
      if (e.over_fail) begin
        rule_a_holds++;
        shared_holds += int'(e.shared);
      end else begin
        rule_b_holds++;
      end
      if (h.rec != e.rec) begin
        fail($sformatf(
             "hold record cls %0d seq %0d cseq %0d off %0d len_m1 %0d trailer %h crc %h, expected cls %0d seq %0d cseq %0d off %0d len_m1 %0d trailer %h crc %h",
             h.rec.cls,
             h.rec.seq,
             h.rec.class_seq,
             h.rec.offset,
             h.rec.len_m1,
             h.rec.trailer,
             h.rec.crc,
             e.rec.cls,
             e.rec.seq,
             e.rec.class_seq,
             e.rec.offset,
             e.rec.len_m1,
             e.rec.trailer,
             e.rec.crc
             ));
      end
    end
    if (e.over_fail && !expect_hold) begin
      kept_fail_refused++;
    end
  endfunction

  // REGION BUILDER
  typedef struct {
    bit          is_skip;
    int unsigned seq;
    int unsigned cls;
    int unsigned class_seq;
    int unsigned len;
    int unsigned scenario;
  } frag_spec_t;

  byte unsigned region        [$];
  bit           region_fail   [$];
  bit           region_suspect[$];
  bit           region_kept   [$];  // from a kept codeword
  bit           region_drop   [$];  // from a block whose failed or suspect codewords were not kept
  int unsigned  next_seq;

  function automatic void put_header(int unsigned off, frag_hdr_t f);
    bit [255:0] blk;
    blk = bnh_codec::hdr_encode(104'(f));
    for (int i = 0; i < CODE_BLOCK_BYTES; i++) begin
      region[off+i] = blk[8*i+:8];
    end
  endfunction

  function automatic void grow(int unsigned bytes);
    while (region.size() < bytes) begin
      region.push_back(8'h00);
      region_fail.push_back(1'b0);
      region_suspect.push_back(1'b0);
      region_kept.push_back(1'b0);
      region_drop.push_back(1'b0);
    end
  endfunction

  function automatic int unsigned slot_len(int unsigned len);
    int unsigned raw;
    raw = CODE_BLOCK_BYTES + ((len + 3) / 4) * 4 + CRC32_BYTES;
    return (raw < SLOT_MIN_BYTES) ? SLOT_MIN_BYTES : raw;
  endfunction

  // Damage of one fragment: scenario 0 none, 1 failed payload byte of a kept codeword, 2 failed
  // payload byte of a block not kept, 3 failed CRC byte of a kept codeword, 4 wrong suspect bytes
  // of a kept codeword, 5 right suspect bytes, 6 wrong suspect bytes of a block not kept, 7 failed
  // payload byte of a kept codeword in a beat shared with a block not kept
  function automatic void damage(int unsigned pay, int unsigned len, int unsigned scenario);
    int unsigned at;
    int unsigned first;
    int unsigned border;
    int unsigned beat_end;
    int unsigned crc_end;
    at = pay + rnd(len);
    case (scenario)
      1, 2, 7: begin
        region[at] ^= 8'(1 + rnd(255));
        region_fail[at] = 1'b1;
        mark_byte(at, scenario != 2);
      end
      3: begin
        at = pay + ((len + 3) / 4) * 4 + rnd(CRC32_BYTES);
        region[at] ^= 8'(1 + rnd(255));
        region_fail[at] = 1'b1;
        mark_byte(at, 1'b1);
      end
      4, 5, 6: begin
        first = (at > pay + 3) ? at - 3 : pay;
        for (int unsigned i = first; i < first + 8 && i < pay + len; i++) begin
          region_suspect[i] = 1'b1;
          mark_byte(i, scenario != 6);
        end
        if (scenario != 5) begin
          region[at] ^= 8'(1 + rnd(255));
        end
      end
      default: ;
    endcase

    // The other block of the shared beat starts after the failed byte, or ends before it when
    // that byte closes the beat. Its bytes inside the payload and CRC field are suspect and not
    // kept, those outside failed and not kept.
    if (scenario == 7) begin
      beat_end = (at / BEAT_BYTES + 1) * BEAT_BYTES;
      crc_end  = pay + ((len + 3) / 4) * 4 + CRC32_BYTES;
      grow(beat_end);
      if (at + 1 < beat_end) begin
        border = at + 1 + rnd(beat_end - at - 1);
        first  = border;
      end else begin
        border = beat_end - BEAT_BYTES + rnd(BEAT_BYTES);
        first = beat_end - BEAT_BYTES;
        beat_end = border;
        border = first;
      end
      for (int unsigned i = border; i < beat_end; i++) begin
        if (i >= pay && i < crc_end) begin
          region_suspect[i] = 1'b1;
        end else begin
          region_fail[i] = 1'b1;
        end
        mark_byte(i, 1'b0);
      end
    end
  endfunction

  // A byte of a kept codeword, or of a block whose flagged codewords were not kept
  function automatic void mark_byte(int unsigned at, bit kept);
    if (kept) begin
      region_kept[at] = 1'b1;
    end else begin
      region_drop[at] = 1'b1;
    end
  endfunction

  // Builds the region, and the expected events from the final flags
  function automatic void build_region(int unsigned ack_len, int unsigned req_len,
                                       int unsigned ir_count, frag_spec_t frags[$], bit with_harq,
                                       bit room, int cut_beat = -1);
    int unsigned off;
    int unsigned limit;
    bit          taken;
    bit          copied;
    int unsigned slots[$];
    frag_hdr_t   f;
    region.delete();
    region_fail.delete();
    region_suspect.delete();
    region_kept.delete();
    region_drop.delete();

    // sections before the slots
    grow(ack_len + req_len);
    for (int unsigned i = 0; i < ack_len + req_len; i++) begin
      region[i] = 8'(rnd(256));
    end
    off = ack_len + req_len;
    for (int unsigned e = 0; e < ir_count; e++) begin
      logic [IR_ENTRY_BYTES*8-1:0] entry;
      grow(off + IR_ENTRY_BYTES);
      for (int unsigned i = 0; i < IR_ENTRY_BYTES; i++) begin
        region[off+i] = 8'(rnd(256));
        entry[8*i+:8] = region[off+i];
      end
      exp_ir.push_back(entry);
      off += IR_ENTRY_BYTES;
    end

    // slots
    foreach (frags[k]) begin
      int unsigned len;
      int unsigned pay;
      byte unsigned payload[$];
      bit [31:0] crc;
      len = frags[k].is_skip ? 1 : frags[k].len;
      slots.push_back(off);
      f = '0;
      f.ftype = frags[k].is_skip ? FRAG_SKIP : FRAG_DATA;
      f.cls = CLASS_W'(frags[k].cls);
      f.seq = SEQ_W'(frags[k].seq);
      f.class_seq = SEQ_W'(frags[k].class_seq);
      f.len_m1 = LEN_W'(len - 1);
      grow(off + (frags[k].is_skip ? SLOT_MIN_BYTES : slot_len(len)));
      put_header(off, f);
      if (!frags[k].is_skip) begin
        pay = off + CODE_BLOCK_BYTES;
        payload.delete();
        for (int unsigned i = 0; i < len; i++) begin
          region[pay+i] = 8'(rnd(256));
          payload.push_back(region[pay+i]);
        end
        crc = bnh_codec::crc32_bytes(payload);
        for (int i = 0; i < CRC32_BYTES; i++) begin
          region[pay+((len+3)/4)*4+i] = crc[8*i+:8];
        end
        damage(pay, len, frags[k].scenario);
        off += slot_len(len);
      end else begin
        off += SLOT_MIN_BYTES;
      end
    end
    f = '0;
    f.ftype = FRAG_END;
    grow(off + CODE_BLOCK_BYTES);
    put_header(off, f);
    grow(((region.size() + BEAT_BYTES - 1) / BEAT_BYTES) * BEAT_BYTES);

    // A cut region brings the bytes before its zero beat, and the rest read as failed
    limit = (cut_beat < 0) ? region.size() : cut_beat * BEAT_BYTES;
    for (int unsigned i = limit; i < region.size(); i++) begin
      region_fail[i] = 1'b1;
    end

    // expected outcome of each fragment, in region order, up to the one failure of a cut
    foreach (frags[k]) begin
      if (slots[k] + CODE_BLOCK_BYTES > limit) begin
        cut_failure(1'b1);
        cut_before_hdr++;
        return;
      end
      taken  = 1'b0;
      copied = is_received(frags[k].seq) || is_held(frags[k].seq);
      if (frags[k].is_skip) begin
        exp_cnt[CNT_SKIP_RCVD]++;
        if (!is_received(frags[k].seq)) begin
          exp_skips++;
          received[frags[k].seq] = 1'b1;
          held[frags[k].seq] = 1'b0;
        end
        continue;
      end else if (copied) begin
        exp_cnt[CNT_DUP_DROP]++;
      end else if (int'(frags[k].cls) == noroom_cls) begin
        exp_cnt[CNT_RX_NOSPACE]++;
      end else begin
        judge(slots[k] + CODE_BLOCK_BYTES, frags[k], with_harq, room);
        taken = 1'b1;
      end
      if (slots[k] + CODE_BLOCK_BYTES + ((frags[k].len + 3) / 4) * 4 + CRC32_BYTES > limit) begin
        // the cut falls inside the fragment: an accepted one fails its own verdict
        if (!taken) begin
          cut_failure(1'b0);
        end
        if (taken) begin
          cut_in_taken++;
        end else if (int'(frags[k].cls) == noroom_cls && !copied) begin
          cut_in_noroom++;
        end else begin
          cut_in_dup++;
        end
        return;
      end
      if (cut_beat >= 0 && slots[k] + slot_len(frags[k].len) > limit) begin
        cut_in_fill++;
      end
    end
    if (off + CODE_BLOCK_BYTES > limit) begin
      cut_failure(1'b1);
      cut_before_hdr++;
    end else if (cut_beat >= 0) begin
      cut_after_end++;
    end
  endfunction

  // The one failure of a cut burst: a failed fragment header, or a failed fragment
  function automatic void cut_failure(bit header);
    if (header) begin
      exp_cnt[CNT_FHDR_FAIL]++;
    end else begin
      exp_cnt[CNT_CRC_FAIL]++;
    end
    exp_la_frags++;
    exp_la_failed++;
  endfunction

  // Hold rule of the specification, byte by byte: a failed or suspect byte counts as kept when its
  // own codeword was kept
  function automatic void judge(int unsigned pay, frag_spec_t fs, bit with_harq, bit room);
    byte unsigned payload[$];
    bit [31:0] trailer;
    bit [31:0] crc;
    bit any_fail;
    bit fail_unkept;
    bit any_suspect;
    bit suspect_unkept;
    bit crc_ok;
    bit hold_it;
    bit shared;
    int unsigned crc_at;
    exp_verdict_t e;
    crc_at = pay + ((fs.len + 3) / 4) * 4;
    any_fail = 0;
    fail_unkept = 0;
    any_suspect = 0;
    suspect_unkept = 0;
    shared = 0;
    for (int unsigned i = pay; i < pay + fs.len; i++) begin
      payload.push_back(region[i]);
    end
    for (int unsigned i = 0; i < fs.len + CRC32_BYTES; i++) begin
      int unsigned at;
      at = (i < fs.len) ? pay + i : crc_at + i - fs.len;
      any_fail |= region_fail[at];
      fail_unkept |= region_fail[at] && !region_kept[at];
      any_suspect |= region_suspect[at];
      suspect_unkept |= region_suspect[at] && !region_kept[at];
      if (region_fail[at] && region_kept[at]) begin
        int unsigned lo;
        lo = at - at % BEAT_BYTES;
        for (int unsigned i = lo; i < lo + BEAT_BYTES; i++) begin
          shared |= region_drop[i];
        end
      end
    end
    for (int i = 0; i < CRC32_BYTES; i++) begin
      trailer[8*i+:8] = region[crc_at+i];
    end
    crc = bnh_codec::crc32_bytes(payload);
    crc_ok = (crc == trailer);
    hold_it = with_harq && room && !fail_unkept &&
              (any_fail || (!crc_ok && any_suspect && !suspect_unkept));
    if (hold_it && !store_ready) begin
      store_refused++;
      hold_it = 1'b0;
    end
    if (crc_ok && !any_fail) begin
      exp_cnt[CNT_FRAG_RCVD]++;
      received[fs.seq] = 1'b1;
      if (any_suspect) begin
        suspect_delivered++;
      end
    end else begin
      exp_cnt[CNT_CRC_FAIL]++;
      exp_la_failed++;
    end
    exp_la_frags++;
    e.good = crc_ok && !any_fail;
    e.eligible = hold_it;
    e.over_fail = any_fail;
    e.shared = shared;
    e.rec = '{
        cls: CLASS_W'(fs.cls),
        seq: SEQ_W'(fs.seq),
        class_seq: SEQ_W'(fs.class_seq),
        offset: BYTE_CNT_W'(pay),
        len_m1: LEN_W'(fs.len - 1),
        trailer: trailer,
        crc: crc
    };
    exp_verdicts.push_back(e);
  endfunction

  // DRIVERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // The IR end of a region comes five cycles after the drive of the beat where its IR section
  // ends, whether the burst's end is queued before the region or after it
  localparam int unsigned IR_END_LATENCY = 5;

  task automatic send_region(int unsigned ack_len, int unsigned req_len, int unsigned ir_count,
                             bit gaps, bit ends_first = 1'b0);
    burst_hdr_t  h;
    int unsigned beats;
    int unsigned done_before;
    int unsigned sec_bytes;
    int unsigned sec_beat;
    int          slot;
    h = region_header(ack_len, req_len, ir_count);
    beats = region.size() / BEAT_BYTES;
    done_before = got_done;
    sec_bytes = ack_len + (harq ? req_len + IR_ENTRY_BYTES * ir_count : 0);
    sec_beat = (sec_bytes == 0) ? 0 : (sec_bytes - 1) / BEAT_BYTES;
    if (sec_beat >= beats) begin
      sec_beat = beats - 1;
    end
    slot = -1;
    if (harq) begin
      exp_ir_total += ir_count;
      exp_ir_ends.push_back('{ir_total: exp_ir_total, timed: 1'b1, earliest: 0, latest: 0});
      slot = exp_ir_ends.size() - 1;
      exp_ir_end++;
      exp_ack_hdr_ok++;
    end
    hdr_valid <= 1'b1;
    hdr_ok    <= 1'b1;
    @(posedge clk);
    hdr_valid <= 1'b0;
    wait_cycles(3);
    // The burst's end, and that of a burst after it with a decoded header and no region, while
    // the region is still to come out of the decoder
    if (ends_first) begin
      rx_end    <= 1'b1;
      rx_region <= 1'b1;
      @(posedge clk);
      rx_end    <= 1'b0;
      rx_region <= 1'b0;
      hdr_valid <= 1'b1;
      hdr_ok    <= 1'b1;
      @(posedge clk);
      hdr_valid <= 1'b0;
      hdr_ok    <= 1'b0;
      wait_cycles(2);
      rx_end <= 1'b1;
      @(posedge clk);
      rx_end <= 1'b0;
      if (harq) begin
        exp_ir_ends.push_back('{ir_total: exp_ir_total, timed: 1'b0, earliest: 0, latest: 0});
        exp_ir_end++;
        exp_ack_hdr_ok++;
      end
      wait_cycles(2);
    end
    for (int unsigned b = 0; b < beats; b++) begin
      while (gaps && rnd(
          6
      ) == 0) begin
        dec_valid <= 1'b0;
        @(posedge clk);
      end
      region_valid <= 1'b1;
      region_hdr   <= h;
      dec_valid    <= 1'b1;
      dec_first    <= b == 0;
      dec_last     <= b == beats - 1;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        dec_data[8*i+:8] <= region[b*BEAT_BYTES+i];
        dec_fail[i]      <= region_fail[b*BEAT_BYTES+i];
        dec_suspect[i]   <= region_suspect[b*BEAT_BYTES+i];
        dec_kept[i]      <= region_kept[b*BEAT_BYTES+i];
      end
      if (b == sec_beat && slot >= 0) begin
        exp_ir_ends[slot].earliest = cyc;
        exp_ir_ends[slot].latest   = cyc + IR_END_LATENCY;
      end
      @(posedge clk);
    end
    dec_valid    <= 1'b0;
    dec_first    <= 1'b0;
    dec_last     <= 1'b0;
    dec_kept     <= '0;
    dec_fail     <= '0;
    dec_suspect  <= '0;
    region_valid <= 1'b0;
    wait_cycles(2);
    if (!ends_first) begin
      rx_end    <= 1'b1;
      rx_region <= 1'b1;
      @(posedge clk);
      rx_end    <= 1'b0;
      rx_region <= 1'b0;
    end
    wait_done(done_before, ends_first ? 2 : 1);
  endtask

  // CUT BURSTS
  function automatic burst_hdr_t region_header(int unsigned ack_len, int unsigned req_len,
                                               int unsigned ir_count);
    burst_hdr_t h;
    h = '0;
    h.btype = BURST_DATA;
    h.epoch = EPOCH;
    h.mode = region_mode;
    h.ack_len = 16'(ack_len);
    h.req_len = 16'(req_len);
    h.ir_count = IR_CNT_W'(ir_count);
    return h;
  endfunction

  // The first beats of the region just built
  function automatic void take_beats(int unsigned beats, output logic [BEAT_W-1:0] data_q[$],
                                     output logic [BEAT_BYTES-1:0] fail_q[$]);
    logic [    BEAT_W-1:0] d;
    logic [BEAT_BYTES-1:0] f;
    data_q.delete();
    fail_q.delete();
    for (int unsigned b = 0; b < beats; b++) begin
      for (int i = 0; i < BEAT_BYTES; i++) begin
        d[8*i+:8] = region[b*BEAT_BYTES+i];
        f[i]      = region_fail[b*BEAT_BYTES+i];
      end
      data_q.push_back(d);
      fail_q.push_back(f);
    end
  endfunction

  task automatic drive_beat(burst_hdr_t h, logic [BEAT_W-1:0] d, logic [BEAT_BYTES-1:0] f,
                            bit first, bit last, bit cut);
    region_valid <= 1'b1;
    region_hdr   <= h;
    region_cut   <= cut;
    dec_valid    <= 1'b1;
    dec_first    <= first;
    dec_last     <= last;
    dec_data     <= d;
    dec_fail     <= f;
    dec_suspect  <= '0;
    dec_kept     <= '0;
    @(posedge clk);
  endtask

  task automatic drive_idle();
    dec_valid    <= 1'b0;
    dec_first    <= 1'b0;
    dec_last     <= 1'b0;
    dec_fail     <= '0;
    region_valid <= 1'b0;
    region_cut   <= 1'b0;
  endtask

  // The decoder's outputs of a burst whose sections and IR entries the model expects
  function automatic void expect_burst_ends(int unsigned ir_count);
    if (harq) begin
      exp_ir_total += ir_count;
      exp_ir_ends.push_back('{ir_total: exp_ir_total, timed: 1'b0, earliest: 0, latest: 0});
      exp_ir_end++;
      exp_ack_hdr_ok++;
    end
  endfunction

  // A burst with FEC off cut off after cut_beat region beats, so that its zero beat is region beat
  // cut_beat. With follow, the next burst's region starts in the cycle after the zero beat, with
  // up to three new fragments.
  task automatic cut_burst(frag_spec_t specs[$], int unsigned ack_len, int unsigned req_len,
                           int unsigned ir_count, int unsigned cut_beat, bit follow);
    burst_hdr_t                   cut_hdr;
    burst_hdr_t                   next_hdr;
    logic        [    BEAT_W-1:0] cut_data    [$];
    logic        [BEAT_BYTES-1:0] cut_fail    [$];
    logic        [    BEAT_W-1:0] next_data   [$];
    logic        [BEAT_BYTES-1:0] next_fail   [$];
    frag_spec_t                   next_specs  [$];
    int unsigned                  next_ack;
    int unsigned                  next_frags;
    int unsigned                  done_before;
    region_mode = MODE_OFF;
    room_level <= 1'b1;
    hold_ok    <= store_ready;
    build_region(ack_len, req_len, ir_count, specs, harq, 1'b1, cut_beat);
    take_beats(cut_beat, cut_data, cut_fail);
    cut_hdr = region_header(ack_len, req_len, ir_count);
    expect_burst_ends(ir_count);
    if (follow) begin
      next_frags = 1 + rnd(3);
      repeat (next_frags) begin
        next_specs.push_back(data_frag(next_seq, 0));
        next_seq++;
      end
      next_ack = 4 * rnd(60);
      build_region(next_ack, harq ? 12 : 0, 0, next_specs, harq, 1'b1);
      take_beats(region.size() / BEAT_BYTES, next_data, next_fail);
      next_hdr = region_header(next_ack, harq ? 12 : 0, 0);
      expect_burst_ends(0);
    end
    done_before = got_done;
    hdr_valid <= 1'b1;
    hdr_ok    <= 1'b1;
    @(posedge clk);
    hdr_valid <= 1'b0;
    wait_cycles(3);
    foreach (cut_data[b]) begin
      drive_beat(cut_hdr, cut_data[b], cut_fail[b], b == 0, 1'b0, 1'b0);
    end
    rx_end    <= 1'b1;
    rx_region <= 1'b1;
    drive_beat(cut_hdr, '0, '0, cut_beat == 0, 1'b1, 1'b1);
    rx_end    <= 1'b0;
    rx_region <= 1'b0;
    if (follow) begin
      hdr_valid <= 1'b1;
      foreach (next_data[b]) begin
        drive_beat(next_hdr, next_data[b], next_fail[b], b == 0, b == next_data.size() - 1, 1'b0);
        hdr_valid <= 1'b0;
      end
      drive_idle();
      wait_cycles(2);
      rx_end    <= 1'b1;
      rx_region <= 1'b1;
      @(posedge clk);
      rx_end    <= 1'b0;
      rx_region <= 1'b0;
    end else begin
      drive_idle();
    end
    wait_done(done_before, follow ? 2 : 1);
    region_mode = MODE_RS239;
  endtask

  // An undamaged fragment of len bytes
  function automatic frag_spec_t sized_frag(int unsigned seq, int unsigned len);
    frag_spec_t fs;
    fs = data_frag(seq, 0);
    fs.len = len;
    return fs;
  endfunction

  // The region beat after the last beat of the header at off
  function automatic int unsigned after_header(int unsigned off);
    return (off + CODE_BLOCK_BYTES - 1) / BEAT_BYTES + 1;
  endfunction

  // Region beats of the slots after sections bytes, with END
  function automatic int unsigned region_beats(frag_spec_t specs[$], int unsigned sections);
    int unsigned off;
    off = sections;
    foreach (specs[k]) begin
      off += specs[k].is_skip ? SLOT_MIN_BYTES : slot_len(specs[k].len);
    end
    return (off + CODE_BLOCK_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // The cuts of one link: inside an accepted fragment, a duplicate and one without room, before a
  // header, in the fill of a short fragment, and each of them again as the next region starts
  // while the header of the fragment at the cut still decodes
  task automatic cut_cases();
    frag_spec_t specs[$];
    int unsigned ack_len;
    int unsigned req_len;
    int unsigned copy_seq;
    int unsigned cls;
    int unsigned cut_beat;
    req_len = harq ? 12 : 0;
    for (int follow = 0; follow < 2; follow++) begin
      // a first fragment received whole, then a copy of it cut inside its payload
      ack_len = 44;
      specs.delete();
      specs.push_back(sized_frag(next_seq, 1024));
      copy_seq = next_seq;
      next_seq++;
      region_mode = MODE_OFF;
      build_region(ack_len, req_len, 0, specs, harq, 1'b1);
      send_region(ack_len, req_len, 0, 1'b0);
      region_mode = MODE_RS239;
      if (!is_received(copy_seq)) begin
        fail($sformatf("seq %0d of the duplicate case not received", copy_seq));
      end
      for (int c = 0; c < 3; c++) begin
        specs.delete();
        specs.push_back(sized_frag((c == 0) ? copy_seq : next_seq, 1024));
        cls = specs[0].cls;
        if (c != 0) begin
          next_seq++;
        end
        for (int k = 0; k < 2; k++) begin
          specs.push_back(sized_frag(next_seq, 1 + rnd(700)));
          next_seq++;
        end
        ack_len = harq ? 4 * rnd(8) : 4 * rnd(60);
        if (c == 2) begin
          noroom_cls = cls;
          free_blks[cls] = '0;
        end
        if (follow == 1) begin
          cut_beat = after_header(ack_len + req_len);
        end else begin
          cut_beat = (ack_len + req_len + CODE_BLOCK_BYTES + 512) / BEAT_BYTES;
        end
        cut_burst(specs, ack_len, req_len, 0, cut_beat, follow == 1);
        noroom_cls = -1;
        free_blks[cls] = BLK_CNT_W'(WINDOW / 2);
      end

      // the first header not whole, after a short ACK section
      specs.delete();
      specs.push_back(sized_frag(next_seq, 200));
      next_seq++;
      cut_burst(specs, 48, req_len, 0, 1, follow == 1);

      // a short fragment whole, the cut in its fill, and a SKIP cut in its fill
      specs.delete();
      specs.push_back(sized_frag(next_seq, 1 + rnd(12)));
      next_seq++;
      specs.push_back(sized_frag(next_seq, 100));
      next_seq++;
      cut_burst(specs, 0, req_len, 0, 1, follow == 1);
      specs.delete();
      specs.push_back(skip_frag(next_seq));
      next_seq++;
      specs.push_back(sized_frag(next_seq, 100));
      next_seq++;
      cut_burst(specs, 0, req_len, 0, 1 + rnd(3), follow == 1);

      // a cut after END
      specs.delete();
      specs.push_back(sized_frag(next_seq, 1 + rnd(300)));
      next_seq++;
      ack_len = 4 * rnd(60);
      cut_burst(specs, ack_len, req_len, 0, region_beats(specs, ack_len + req_len), follow == 1);
    end
  endtask

  // Random cuts: copies of older seqs, a class without room, SKIPs, cuts anywhere or just after a
  // header, and the next region at once or not. With HARQ the cut falls after the IR section.
  task automatic random_cuts(int unsigned bursts);
    frag_spec_t specs[$];
    frag_spec_t fs;
    int unsigned ack_len;
    int unsigned req_len;
    int unsigned ir_count;
    int unsigned sections;
    int unsigned beats;
    int unsigned first_beat;
    int unsigned cut_beat;
    int unsigned pick;
    int unsigned frags;
    for (int unsigned n = 0; n < bursts; n++) begin
      specs.delete();
      frags = 1 + rnd(4);
      repeat (frags) begin
        pick = rnd(6);
        if (pick == 0 && next_seq > 0) begin
          fs = sized_frag(next_seq - 1 - rnd((next_seq < 12) ? next_seq : 12), 1 + rnd(1100));
        end else if (pick == 1) begin
          fs = skip_frag(next_seq);
          next_seq++;
        end else begin
          fs = sized_frag(next_seq, (rnd(3) == 0) ? 1 + rnd(60) : 1 + rnd(1100));
          next_seq++;
        end
        specs.push_back(fs);
      end
      ack_len = 4 * rnd(60);
      req_len = harq ? 12 + 4 * rnd(10) : 0;
      ir_count = harq ? rnd(3) : 0;
      sections = ack_len + req_len + IR_ENTRY_BYTES * ir_count;
      beats = region_beats(specs, sections);
      first_beat = harq ? (sections + BEAT_BYTES - 1) / BEAT_BYTES : 0;
      if (rnd(3) == 0) begin
        cut_beat = after_header(sections) + rnd(3);
      end else begin
        cut_beat = first_beat + rnd(beats + 1 - first_beat);
      end
      if (cut_beat > beats) begin
        cut_beat = beats;
      end
      noroom_cls = (rnd(4) == 0) ? int'(rnd(NUM_CLASSES)) : -1;
      if (noroom_cls >= 0) begin
        free_blks[noroom_cls] = '0;
      end
      cut_burst(specs, ack_len, req_len, ir_count, cut_beat, rnd(2) == 1);
      if (noroom_cls >= 0) begin
        free_blks[noroom_cls] = BLK_CNT_W'(WINDOW / 2);
      end
      noroom_cls = -1;
    end
  endtask

  // A burst whose header is judged and that sends no region
  task automatic send_no_region(bit good);
    int unsigned done_before;
    done_before = got_done;
    hdr_valid <= 1'b1;
    hdr_ok    <= good;
    @(posedge clk);
    hdr_valid <= 1'b0;
    hdr_ok    <= 1'b0;
    wait_cycles(4);
    rx_end <= 1'b1;
    @(posedge clk);
    rx_end <= 1'b0;
    if (harq && good) begin
      exp_ir_ends.push_back('{ir_total: exp_ir_total, timed: 1'b0, earliest: 0, latest: 0});
      exp_ir_end++;
      exp_ack_hdr_ok++;
    end
    wait_done(done_before);
  endtask

  task automatic wait_done(int unsigned done_before, int unsigned bursts = 1);
    int unsigned waited;
    waited = 0;
    while (got_done < done_before + bursts && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (got_done < done_before + bursts) begin
      fail("burst never reported done");
    end
    wait_cycles(2);
  endtask

  task automatic link_event(bit up, bit with_harq);
    if (up) begin
      linkup <= 1'b1;
      harq   <= with_harq;
      linked <= 1'b1;
    end else begin
      linkdown <= 1'b1;
      harq     <= 1'b0;
      linked   <= 1'b0;
    end
    @(posedge clk);
    linkup   <= 1'b0;
    linkdown <= 1'b0;
    received.delete();
    held.delete();
    wait_cycles(4);
  endtask

  // One late verdict through the valid/ready port. Valid stays high for the next one, so end_late
  // drops it after the last.
  task automatic send_late(int unsigned seq, bit deliver);
    harq_verdict_t v;
    int unsigned   waited;
    v = '{
        cls: CLASS_W'(seq % NUM_CLASSES),
        seq: SEQ_W'(seq),
        class_seq: SEQ_W'(seq),
        deliver: deliver
    };
    hqr_verdict_valid <= 1'b1;
    hqr_verdict       <= v;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!hqr_verdict_ready && waited < WAIT_LIMIT);
    if (!hqr_verdict_ready) begin
      fail($sformatf("late verdict on seq %0d never taken", seq));
    end
    @(posedge clk);
    exp_late.push_back(v);
    if (is_held(seq)) begin
      held[seq] = 1'b0;
      if (deliver) begin
        received[seq] = 1'b1;
        exp_cnt[CNT_HELD_RECOVERED]++;
      end else begin
        exp_cnt[CNT_HELD_RELEASED]++;
      end
    end
  endtask

  task automatic end_late();
    hqr_verdict_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Reads one word of the held bitmap or of the receive bitmap, asking again until granted
  task automatic read_word(bit held_map, int unsigned word, output logic [63:0] value);
    int unsigned waited;
    waited = 0;
    if (held_map) begin
      held_rd_en   <= 1'b1;
      held_rd_addr <= 8'(word);
    end else begin
      bm_rd_en   <= 1'b1;
      bm_rd_addr <= 8'(word);
    end
    do begin
      @(negedge clk);
      waited++;
    end while (!(held_map ? held_rd_gnt : bm_rd_gnt) && waited < WAIT_LIMIT);
    if (!(held_map ? held_rd_gnt : bm_rd_gnt)) begin
      fail($sformatf("read of word %0d never granted", word));
    end
    @(posedge clk);
    held_rd_en <= 1'b0;
    bm_rd_en   <= 1'b0;
    @(negedge clk);
    value = held_map ? held_rd_data : bm_rd_data;
    @(posedge clk);
  endtask

  int unsigned held_reads;

  // Every word of seqs up to top against the model: held bits exactly, receive bits of seqs that
  // the model has resolved or held
  task automatic check_bitmaps(int unsigned top, string what);
    logic [63:0] w;
    for (int unsigned word = 0; word <= top / 64; word++) begin
      if (harq) begin
        read_word(1'b1, word, w);
        held_reads++;
        for (int unsigned b = 0; b < 64; b++) begin
          if (w[b] != is_held(word * 64 + b)) begin
            fail($sformatf("%s: held bit of seq %0d reads %0b", what, word * 64 + b, w[b]));
          end
        end
      end
      read_word(1'b0, word, w);
      for (int unsigned b = 0; b < 64; b++) begin
        int unsigned seq;
        seq = word * 64 + b;
        if (seq <= top && w[b] != is_received(seq) && !(w[b] && seq < 32'(ack_base))) begin
          fail($sformatf("%s: receive bit of seq %0d reads %0b", what, seq, w[b]));
        end
      end
    end
  endtask

  // Compares the collected events with the expected ones
  task automatic check_events(string what);
    if (exp_verdicts.size() != 0) begin
      fail($sformatf("%s: %0d verdicts missing", what, exp_verdicts.size()));
    end
    exp_verdicts.delete();
    if (got_ir.size() != exp_ir.size()) begin
      fail($sformatf("%s: %0d IR entries, expected %0d", what, got_ir.size(), exp_ir.size()));
    end
    while (got_ir.size() != 0 && exp_ir.size() != 0) begin
      if (got_ir.pop_front() != exp_ir.pop_front()) begin
        fail($sformatf("%s: IR entry differs", what));
      end
    end
    exp_ir.delete();
    got_ir.delete();
    if (got_late.size() != exp_late.size()) begin
      fail($sformatf(
           "%s: %0d late verdicts passed on, expected %0d", what, got_late.size(), exp_late.size()
           ));
    end
    while (got_late.size() != 0 && exp_late.size() != 0) begin
      if (got_late.pop_front() != exp_late.pop_front()) begin
        fail($sformatf("%s: late verdict passed on differs", what));
      end
    end
    exp_late.delete();
    got_late.delete();
    if (got_ir_end != exp_ir_end) begin
      fail($sformatf("%s: %0d IR ends, expected %0d", what, got_ir_end, exp_ir_end));
    end
    if (exp_ir_ends.size() != 0) begin
      fail($sformatf("%s: %0d IR ends missing", what, exp_ir_ends.size()));
    end
    exp_ir_ends.delete();
    if (got_ack_hdr_ok != exp_ack_hdr_ok) begin
      fail($sformatf(
           "%s: %0d done pulses with the header flag, expected %0d",
           what,
           got_ack_hdr_ok,
           exp_ack_hdr_ok
           ));
    end
    if (got_skips != exp_skips) begin
      fail($sformatf("%s: %0d SKIPs passed on, expected %0d", what, got_skips, exp_skips));
    end
    foreach (exp_cnt[i]) begin
      if (got_cnt[i] != exp_cnt[i]) begin
        fail($sformatf("%s: counter %0d is %0d, expected %0d", what, i, got_cnt[i], exp_cnt[i]));
      end
    end
    if (got_la_frags != exp_la_frags || got_la_failed != exp_la_failed) begin
      fail($sformatf(
           "%s: %0d fragments checked and %0d failed for adaptation, expected %0d and %0d",
           what,
           got_la_frags,
           got_la_failed,
           exp_la_frags,
           exp_la_failed
           ));
    end
  endtask

  // SCENARIOS
  int unsigned held_seqs[$];

  function automatic frag_spec_t data_frag(int unsigned seq, int unsigned scenario);
    frag_spec_t fs;
    fs.is_skip = 1'b0;
    fs.seq = seq;
    fs.cls = seq % NUM_CLASSES;
    fs.class_seq = seq;
    fs.len = (rnd(4) == 0) ? 1 + rnd(64) : 1 + rnd(700);
    fs.scenario = scenario;
    return fs;
  endfunction

  function automatic frag_spec_t skip_frag(int unsigned seq);
    frag_spec_t fs;
    fs.is_skip = 1'b1;
    fs.seq = seq;
    fs.cls = seq % NUM_CLASSES;
    fs.class_seq = seq;
    fs.len = 1;
    fs.scenario = 0;
    return fs;
  endfunction

  // A burst of new fragments with random damage, at odd section offsets
  task automatic random_burst(int unsigned frags, bit room, bit gaps, bit ends_first = 1'b0,
                              int scenario = -1);
    frag_spec_t specs[$];
    int unsigned ack_len;
    int unsigned req_len;
    int unsigned ir_count;
    for (int unsigned k = 0; k < frags; k++) begin
      specs.push_back(data_frag(next_seq, (scenario < 0) ? rnd(8) : scenario));
      next_seq++;
    end
    ack_len  = 4 * rnd(60);
    req_len  = harq ? 12 + 4 * rnd(40) : 0;
    ir_count = harq ? rnd(6) : 0;
    // Every few bursts the IR section starts on a beat
    if (harq && rnd(3) == 0) begin
      req_len = 64 - ack_len % 64;
      req_len += (req_len < 12) ? 64 : 0;
      ir_count = 1 + rnd(5);
    end
    // A long ACK section puts the end of the IR section well after the early burst ends
    if (ends_first) begin
      ack_len = 512 + 4 * rnd(128);
    end
    room_level <= room;
    hold_ok    <= store_ready;
    build_region(ack_len, req_len, ir_count, specs, harq, room);
    send_region(ack_len, req_len, ir_count, gaps, ends_first);
  endtask

  // Long and short fragments in turn, each with a failed byte in a kept beat, so that holds
  // can come in consecutive cycles
  task automatic paired_burst(int unsigned frags, bit gaps);
    frag_spec_t specs[$];
    frag_spec_t fs;
    int unsigned ack_len;
    for (int unsigned k = 0; k < frags; k++) begin
      fs = data_frag(next_seq, 1);
      fs.len = (k % 2 == 0) ? 129 + rnd(500) : 1 + rnd(60);
      specs.push_back(fs);
      next_seq++;
    end
    ack_len = 4 * rnd(60);
    room_level <= 1'b1;
    hold_ok    <= store_ready;
    build_region(ack_len, 12, 0, specs, harq, 1'b1);
    send_region(ack_len, 12, 0, gaps);
  endtask

  // The seqs the model holds now
  function automatic void collect_held();
    held_seqs.delete();
    foreach (held[s]) begin
      if (held[s]) begin
        held_seqs.push_back(s);
      end
    end
  endfunction

  // MAIN
  initial begin
    frag_spec_t specs[$];
    int unsigned ack_len;
    if (!$value$plusargs("SEED=%d", rng_q)) begin
      rng_q = 64'd1;
    end
    rng_q = rng_q * 64'h9E3779B97F4A7C15 + 64'h1234567;
    bnh_codec::build();
    cfg               = '0;
    rst_n             = 1'b0;
    linkup            = 1'b0;
    linkdown          = 1'b0;
    linked            = 1'b0;
    harq              = 1'b0;
    hdr_valid         = 1'b0;
    hdr_ok            = 1'b0;
    region_valid      = 1'b0;
    region_cut        = 1'b0;
    region_mode       = MODE_RS239;
    noroom_cls        = -1;
    region_hdr        = '0;
    rx_end            = 1'b0;
    rx_region         = 1'b0;
    dec_valid         = 1'b0;
    dec_data          = '0;
    dec_fail          = '0;
    dec_suspect       = '0;
    dec_kept          = '0;
    dec_first         = 1'b0;
    dec_last          = 1'b0;
    late_ready        = 1'b1;
    hold_ok           = 1'b1;
    store_ready       = 1'b1;
    room_level        = 1'b1;
    held_used         = 0;
    held_cap          = NO_CAP;
    held_rd_en        = 1'b0;
    held_rd_addr      = '0;
    hqr_verdict_valid = 1'b0;
    hqr_verdict       = '0;
    bm_rd_en          = 1'b0;
    bm_rd_addr        = '0;
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      free_blks[c] = BLK_CNT_W'(WINDOW / 2);
    end
    foreach (exp_cnt[i]) begin
      exp_cnt[i] = 0;
      got_cnt[i] = 0;
    end
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);

    // HARQ inactive: kept and suspect marks change nothing
    link_event(1'b1, 1'b0);
    next_seq = 0;
    for (int b = 0; b < 2; b++) begin
      random_burst(6, 1'b1, b == 1);
    end
    check_events("without HARQ");
    check_bitmaps(next_seq, "without HARQ");

    // HARQ active: holds at odd section offsets, with gaps in the stream
    link_event(1'b0, 1'b0);
    link_event(1'b1, 1'b1);
    next_seq = 0;
    for (int b = 0; b < 6; b++) begin
      random_burst(5 + rnd(5), 1'b1, b % 2 == 1);
    end
    check_events("holds");
    check_bitmaps(next_seq, "holds");

    // Failed bytes of a kept block in a beat shared with a block not kept are held
    for (int b = 0; b < 3; b++) begin
      random_burst(4 + rnd(4), 1'b1, b == 1, 1'b0, 7);
    end
    check_events("beat shared with a block not kept");
    check_bitmaps(next_seq, "beat shared with a block not kept");

    // A held queue that fills within a burst, the last record taken by either hold of a pair
    for (int b = 0; b < 8; b++) begin
      held_cap = held_used + 1 + rnd(5);
      paired_burst(10 + rnd(8), b % 2 == 1);
      held_cap = NO_CAP;
    end
    check_events("held queue fills");
    check_bitmaps(next_seq, "held queue fills");

    // A held queue without room holds nothing
    random_burst(8, 1'b0, 1'b0);
    check_events("no room");

    // A reorder store that cannot take a held fragment yet holds nothing either
    store_ready = 1'b0;
    random_burst(8, 1'b1, 1'b0);
    store_ready = 1'b1;
    check_events("store not ready");

    // Bursts without a region end the wait for IR only with a decoded header
    send_no_region(1'b1);
    send_no_region(1'b0);
    check_events("no region");

    // A burst's end, and the end of a burst after it without a region, both queued before its
    // region leaves the decoder: the IR ends still come in burst order
    for (int b = 0; b < 3; b++) begin
      random_burst(4, 1'b1, b == 1, 1'b1);
    end
    check_events("ends before the region");

    // A copy of a held seq is a duplicate, and a SKIP resolves a held seq
    collect_held();
    if (held_seqs.size() < 4) begin
      fail($sformatf("only %0d seqs held, too few for the late verdict cases", held_seqs.size()));
    end else begin
      specs.delete();
      specs.push_back(data_frag(held_seqs[0], 0));
      specs.push_back(skip_frag(held_seqs[1]));
      specs.push_back(data_frag(next_seq, 0));
      next_seq++;
      ack_len = 4 * rnd(20);
      build_region(ack_len, 12, 1, specs, 1'b1, 1'b1);
      send_region(ack_len, 12, 1, 1'b0);
    end
    check_events("duplicate and SKIP");
    check_bitmaps(next_seq, "duplicate and SKIP");

    // Late verdicts: deliver, release, and one on a seq a SKIP resolved, with the reorder store
    // slow to take them
    collect_held();
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          late_ready <= rnd(3) != 0;
          @(posedge clk);
        end
        late_ready <= 1'b1;
      end
      begin
        foreach (held_seqs[i]) begin
          send_late(held_seqs[i], i % 2 == 0);
        end
        send_late(specs.size() > 1 ? specs[1].seq : 0, 1'b1);
        end_late();
      end
    join
    wait_cycles(10);
    check_events("late verdicts");
    check_bitmaps(next_seq, "late verdicts");

    // Late verdicts beside a burst: the bitmap's port is shared
    random_burst(6, 1'b1, 1'b0);
    collect_held();
    fork
      random_burst(6, 1'b1, 1'b1);
      begin
        foreach (held_seqs[i]) begin
          send_late(held_seqs[i], rnd(2) == 0);
        end
        end_late();
      end
    join
    wait_cycles(10);
    check_events("late verdicts beside a burst");
    check_bitmaps(next_seq, "late verdicts beside a burst");

    // Link-down clears the held bitmap
    random_burst(6, 1'b1, 1'b0);
    check_events("before link-down");
    link_event(1'b0, 1'b0);
    link_event(1'b1, 1'b1);
    check_bitmaps(next_seq, "after link-down");
    next_seq = 0;
    random_burst(6, 1'b1, 1'b0);
    check_events("after link-down");
    check_bitmaps(next_seq, "after link-down");

    // Cut bursts with FEC off count one failure each, with HARQ active and without
    cut_cases();
    random_cuts(40);
    check_events("cut bursts with HARQ");
    check_bitmaps(next_seq, "cut bursts with HARQ");
    link_event(1'b0, 1'b0);
    link_event(1'b1, 1'b0);
    next_seq = 0;
    cut_cases();
    random_cuts(40);
    check_events("cut bursts");
    check_bitmaps(next_seq, "cut bursts");

    // The run must have met every case it is meant to check
    if (rule_a_holds == 0 || rule_b_holds == 0 || shared_holds == 0 || kept_fail_refused == 0 ||
        store_refused == 0 ||
        full_refused == 0 || filled_refused == 0 || holds_paired == 0 ||
        suspect_delivered == 0 || got_cnt[CNT_DUP_DROP] == 0 || got_cnt[CNT_HELD_RECOVERED] == 0 ||
        got_cnt[CNT_HELD_RELEASED] == 0 || held_reads == 0) begin
      fail($sformatf(
           "cases not met: %0d held over failed bytes, %0d of them in a beat shared with a block not kept, %0d over suspect bytes, %0d failed and not held, %0d not held for the reorder store, %0d not held for a full queue, %0d of them after the filling hold, %0d holds in consecutive cycles, %0d suspect delivered, %0d duplicates, %0d recovered, %0d released",
           rule_a_holds,
           shared_holds,
           rule_b_holds,
           kept_fail_refused,
           store_refused,
           full_refused,
           filled_refused,
           holds_paired,
           suspect_delivered,
           got_cnt[CNT_DUP_DROP],
           got_cnt[CNT_HELD_RECOVERED],
           got_cnt[CNT_HELD_RELEASED]
           ));
    end
    if (cut_in_taken == 0 || cut_in_dup == 0 || cut_in_noroom == 0 || cut_in_fill == 0 ||
        cut_before_hdr == 0 || cut_after_end == 0 || cut_marks == 0) begin
      fail("cut cases not met");
    end
    $display(
        "tb_rxchk_harq: cuts inside %0d accepted fragments, %0d duplicates and %0d without room, %0d in a fill, %0d before a header, %0d after END, %0d while the header at the cut decoded",
        cut_in_taken, cut_in_dup, cut_in_noroom, cut_in_fill, cut_before_hdr, cut_after_end,
        cut_marks);
    $display(
        "tb_rxchk_harq: %0d held over failed bytes (%0d in a beat shared with a block not kept), %0d over suspect bytes, %0d failed and not held (%0d for a full held queue, %0d of them in the cycle after the filling hold, %0d for the reorder store), %0d lost with room, %0d holds in consecutive cycles, %0d suspect delivered, %0d duplicates, %0d recovered, %0d released, %0d IR ends",
        rule_a_holds, shared_holds, rule_b_holds, kept_fail_refused, full_refused, filled_refused,
        store_refused, room_lost, holds_paired, suspect_delivered, got_cnt[CNT_DUP_DROP],
        got_cnt[CNT_HELD_RECOVERED], got_cnt[CNT_HELD_RELEASED], got_ir_end);
    if (errors == 0) begin
      $display("PASS tb_rxchk_harq in %0d cycles", cyc);
    end else begin
      $display("FAIL tb_rxchk_harq with %0d errors", errors);
    end
    $finish;
  end

endmodule
