module tb_harq_rx_req;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 65536;
  parameter int unsigned IRS_DEPTH = 8;

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned HARQ_HELD = 2 * HARQ_KEEP;
  localparam int unsigned RING_WORDS = 2 * WINDOW / 64;
  // Block and range entries of the longest section, 4,132 bytes
  localparam int unsigned ENTRIES_MAX = (REQ_LEN_MAX - REQ_HEAD_BYTES - CRC32_BYTES) / REQ_ENTRY_BYTES;
  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned WAIT_LIMIT = 20000;

  // The ACK section is due 384 cycles after the burst's last beat, and its done pulse comes up to
  // 143 cycles after that beat (header 4, decode 128, verdicts about 11)
  localparam int unsigned BUILD_BUDGET = 384 - 143;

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
      $fatal(1, "tb_harq_rx_req: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                    bst_all_harq;
  logic                    bst_all_linkdown;
  logic                    hrx_hqr_start;
  burst_hdr_t              hrx_hqr_hdr;
  logic                    dec_hqr_valid;
  keep_cw_t                dec_hqr_cw;
  logic                    rxc_hqr_hold_valid;
  hold_rec_t               rxc_hqr_hold;
  logic                    rxc_hqr_ack_done;
  logic                    rxc_hqr_ack_hdr_ok;
  logic       [ SEQ_W-1:0] rxc_hqr_ack_base;
  logic       [ SEQ_W-1:0] rxc_hqr_ack_end;
  logic                    hqr_rxc_held_rd_en;
  logic       [       7:0] hqr_rxc_held_rd_addr;
  logic                    rxc_hqr_held_rd_gnt;
  logic       [      63:0] rxc_hqr_held_rd_data;
  logic                    hqr_bst_req_valid;
  logic       [      15:0] hqr_bst_req_len;
  logic                    bst_hqr_req_rd_en;
  logic       [       6:0] bst_hqr_req_rd_addr;
  logic       [BEAT_W-1:0] hqr_bst_req_rd_data;
  logic                    bst_hqr_req_taken;

  // Every burst of this bench has a region, so its header decision follows its start
  logic hdr_valid_q;

  always @(posedge clk) begin
    hdr_valid_q <= hrx_hqr_start;
  end

  bnh_harq_rx_req #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bst_all_harq        (bst_all_harq),
      .bst_all_linkdown    (bst_all_linkdown),
      .hrx_hqr_start       (hrx_hqr_start),
      .hrx_hqr_hdr_valid   (hdr_valid_q),
      .hrx_hqr_hdr_ok      (1'b1),
      .hrx_hqr_hdr         (hrx_hqr_hdr),
      .dec_hqr_valid       (dec_hqr_valid),
      .dec_hqr_cw          (dec_hqr_cw),
      .rxc_hqr_hold_valid  (rxc_hqr_hold_valid),
      .rxc_hqr_hold        (rxc_hqr_hold),
      .rxc_hqr_ack_done    (rxc_hqr_ack_done),
      .rxc_hqr_ack_hdr_ok  (rxc_hqr_ack_hdr_ok),
      .rxc_hqr_ack_base    (rxc_hqr_ack_base),
      .rxc_hqr_ack_end     (rxc_hqr_ack_end),
      .hqr_rxc_held_rd_en  (hqr_rxc_held_rd_en),
      .hqr_rxc_held_rd_addr(hqr_rxc_held_rd_addr),
      .rxc_hqr_held_rd_gnt (rxc_hqr_held_rd_gnt),
      .rxc_hqr_held_rd_data(rxc_hqr_held_rd_data),
      .hqr_bst_req_valid   (hqr_bst_req_valid),
      .hqr_bst_req_len     (hqr_bst_req_len),
      .bst_hqr_req_rd_en   (bst_hqr_req_rd_en),
      .bst_hqr_req_rd_addr (bst_hqr_req_rd_addr),
      .hqr_bst_req_rd_data (hqr_bst_req_rd_data),
      .bst_hqr_req_taken   (bst_hqr_req_taken),
      .bst_hqr_req_hold    (1'b0)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return (n == 0) ? 0 : (rng_q[31:0] % n);
  endfunction

  // HELD BITMAP
  logic [63:0] bitmap[RING_WORDS];

  // The receive check is idle at its done pulse and holds late verdicts from then until the
  // request section is taken, and no burst arrives before our answer has gone out. Its reads
  // therefore leave the port free from the done pulse until the section is taken, which is how
  // SHARE_LEGAL grants. SHARE_STRESS refuses reads at random in every cycle, as a burst that
  // cuts the last one off or comes after a timeout could, so that the retry is exercised.
  typedef enum int unsigned {
    SHARE_FREE,
    SHARE_LEGAL,
    SHARE_STRESS
  } share_e;

  share_e            share;
  int unsigned       gnt_pct;  // SHARE_STRESS, and SHARE_LEGAL outside the hold
  logic              late_hold;  // from the done pulse until the section is taken
  int unsigned       refused;  // reads refused since the done pulse
  logic              refused_q;
  logic        [7:0] refused_addr_q;

  always @(negedge clk) begin
    logic draw;
    draw = rnd(100) < gnt_pct;
    case (share)
      SHARE_FREE:  rxc_hqr_held_rd_gnt <= 1'b1;
      SHARE_LEGAL: rxc_hqr_held_rd_gnt <= late_hold || draw;
      default:     rxc_hqr_held_rd_gnt <= draw;
    endcase
  end

  always @(posedge clk) begin
    if (bst_all_linkdown || bst_hqr_req_taken) begin
      late_hold <= 1'b0;
    end else if (rxc_hqr_ack_done) begin
      late_hold <= 1'b1;
    end
    if (rxc_hqr_ack_done) begin
      refused <= 0;
    end else if (hqr_rxc_held_rd_en && !rxc_hqr_held_rd_gnt) begin
      refused <= refused + 1;
    end
  end

  always @(posedge clk) begin
    rxc_hqr_held_rd_data <= (hqr_rxc_held_rd_en && rxc_hqr_held_rd_gnt) ?
        bitmap[hqr_rxc_held_rd_addr % RING_WORDS] : 64'hdead_beef_dead_beef;
    if (refused_q && !bst_all_linkdown &&
        !(hqr_rxc_held_rd_en && (hqr_rxc_held_rd_addr == refused_addr_q))) begin
      $error("tb_harq_rx_req: refused read of word %0d not asked again", refused_addr_q);
      errors++;
    end
    refused_q      <= hqr_rxc_held_rd_en && !rxc_hqr_held_rd_gnt && !bst_all_linkdown;
    refused_addr_q <= hqr_rxc_held_rd_addr;
  end

  function automatic void bitmap_set(int unsigned seq);
    int unsigned s;
    s = seq % (2 * WINDOW);
    bitmap[s/64][s%64] = 1'b1;
  endfunction

  // BURSTS
  class burst_c;
    int unsigned mode;
    int unsigned burst_num;
    int unsigned kept_block [$];
    int unsigned kept_lanes [$];
    int unsigned frag_off   [$];
    int unsigned frag_len_m1[$];
    int unsigned ev_kind    [$];  // 0 offer, 1 hold
    int unsigned ev_a       [$];  // block, or fragment index
    int unsigned ev_b       [$];  // lane
  endclass

  function automatic int unsigned mode_k(int unsigned mode);
    return (mode == 1) ? 249 : (mode == 2) ? 239 : 223;
  endfunction

  function automatic int unsigned block_bytes(burst_c b);
    return IRS_DEPTH * mode_k(b.mode);
  endfunction

  // The CRC field sits after the payload padded to four bytes
  function automatic int unsigned frag_last_byte(burst_c b, int unsigned i);
    return b.frag_off[i] + 4 * (b.frag_len_m1[i] / 4) + 7;
  endfunction

  // A fragment is held only over a kept codeword
  function automatic bit over_kept(burst_c b, int unsigned off, int unsigned len_m1);
    int unsigned first;
    int unsigned last;
    first = off / block_bytes(b);
    last  = (off + 4 * (len_m1 / 4) + 7) / block_bytes(b);
    foreach (b.kept_block[i]) begin
      if ((b.kept_block[i] >= first) && (b.kept_block[i] <= last)) return 1;
    end
    return 0;
  endfunction

  // Kept blocks and held fragments; shape 0 random, 1 the largest section, 2 nothing kept
  function automatic burst_c make_burst(int unsigned num, int unsigned shape);
    burst_c      b;
    int unsigned nblocks;
    int unsigned cws;
    int unsigned pos;
    int unsigned region;
    int unsigned held_pct;
    int unsigned keep_pct;
    int unsigned okeys    [$];
    int unsigned hkeys    [$];
    int unsigned oi;
    int unsigned hi;
    int unsigned key;
    int unsigned s;
    b           = new();
    b.mode      = 1 + rnd(3);
    b.burst_num = num % 65536;
    s           = block_bytes(b);
    if (shape == 1) begin
      nblocks = HARQ_KEEP;
    end else begin
      nblocks = 1 + rnd((rnd(4) == 0) ? 4 * HARQ_KEEP : HARQ_KEEP + 4);
    end
    // Region offsets are BYTE_CNT_W bits wide
    if (nblocks * s > (1 << BYTE_CNT_W) - 2 * FRAG_BYTES_MAX) begin
      nblocks = ((1 << BYTE_CNT_W) - 2 * FRAG_BYTES_MAX) / s;
    end
    region   = nblocks * s;
    keep_pct = (shape == 1) ? 100 : (shape == 2) ? 0 : 5 + rnd(80);
    held_pct = (shape == 1) ? 100 : 10 + rnd(90);

    // Fragments at block edges: the last byte of the CRC field on a block's first byte, or the
    // first payload byte on a block's last byte, each over one kept block with a kept block just
    // after it that nothing covers
    if (shape == 3) begin
      for (
          int unsigned j = 2 + (FRAG_BYTES_MAX + 64) / s;
          (j + 2 < nblocks) && (2 * b.kept_block.size() + 2 <= HARQ_KEEP);
          j += 4 + (FRAG_BYTES_MAX + 64) / s
      ) begin
        int unsigned len_m1;
        len_m1 = rnd(FRAG_BYTES_MAX);
        if (rnd(2) == 0) begin
          b.frag_off.push_back(j * s - (4 * (len_m1 / 4) + 7));
          b.kept_block.push_back(j);
        end else begin
          b.frag_off.push_back(j * s - 1);
          b.kept_block.push_back(j - 1);
          if (len_m1 + 8 >= s) len_m1 = s - 9;
        end
        b.frag_len_m1.push_back(len_m1);
        b.kept_lanes.push_back(1 << rnd(IRS_DEPTH));
        b.kept_block.push_back(j + 1 + ((len_m1 + 8 >= s) ? 1 : 0));
        b.kept_lanes.push_back(1 << rnd(IRS_DEPTH));
      end
      keep_pct = 0;
      held_pct = 0;
    end

    // Kept blocks and their lanes, at most HARQ_KEEP codewords
    cws = 0;
    for (int unsigned k = 0; (k < nblocks) && (shape != 3); k++) begin
      if ((rnd(100) < keep_pct) && (cws < HARQ_KEEP)) begin
        int unsigned lanes;
        lanes = 0;
        if (shape == 1) begin
          lanes = 1 << rnd(IRS_DEPTH);
        end else begin
          while (lanes == 0) begin
            for (int unsigned l = 0; l < IRS_DEPTH; l++) begin
              if ((rnd(100) < 30) && (cws + $countones(lanes) < HARQ_KEEP)) lanes |= 1 << l;
            end
            if (cws + 1 > HARQ_KEEP) break;
          end
        end
        if (lanes != 0) begin
          b.kept_block.push_back(k);
          b.kept_lanes.push_back(lanes);
          cws += $countones(lanes);
        end
      end
    end

    // Fragment slots from after an ACK section; only held ones are reported
    pos = 40 + 4 * rnd(60);
    while ((b.frag_off.size() < HARQ_HELD) && (shape != 3)) begin
      int unsigned len;
      int unsigned slot;
      len  = (shape == 1) ? 4096 : (rnd(3) == 0) ? 1 + rnd(300) : 1 + rnd(4096);
      slot = 32 + 4 * ((len + 3) / 4) + 4;
      if (slot < SLOT_MIN_BYTES) slot = SLOT_MIN_BYTES;
      if (pos + slot > region) break;
      if ((rnd(100) < held_pct) && over_kept(b, pos + 32, len - 1)) begin
        b.frag_off.push_back(pos + 32);
        b.frag_len_m1.push_back(len - 1);
      end
      pos += slot;
    end

    // Offers near the end of their block, holds near the end of their fragment, merged by key
    for (int unsigned i = 0; i < b.kept_block.size(); i++) begin
      key = (b.kept_block[i] + 1) * s - rnd(s / 2);
      if ((okeys.size() != 0) && (key < okeys[$])) key = okeys[$];
      okeys.push_back(key);
    end
    for (int unsigned i = 0; i < b.frag_off.size(); i++) begin
      key = frag_last_byte(b, i) + rnd(s / 4);
      if ((hkeys.size() != 0) && (key < hkeys[$])) key = hkeys[$];
      hkeys.push_back(key);
    end
    oi = 0;
    hi = 0;
    while ((oi < okeys.size()) || (hi < hkeys.size())) begin
      if ((hi >= hkeys.size()) || ((oi < okeys.size()) && (okeys[oi] <= hkeys[hi]))) begin
        for (int unsigned l = 0; l < IRS_DEPTH; l++) begin
          if (b.kept_lanes[oi][l]) begin
            b.ev_kind.push_back(0);
            b.ev_a.push_back(b.kept_block[oi]);
            b.ev_b.push_back(l);
          end
        end
        oi++;
      end else begin
        b.ev_kind.push_back(1);
        b.ev_a.push_back(hi);
        b.ev_b.push_back(0);
        hi++;
      end
    end
    return b;
  endfunction

  // Offers one a cycle at most, holds one in two cycles at most
  task automatic drive_events(burst_c b, bit offers, bit holds, int unsigned idle_pct,
                              int unsigned from = 0, int unsigned upto = 1 << 30,
                              int skip_block = -1);
    bit last_hold;
    last_hold = 0;
    for (int unsigned e = from; (e < b.ev_kind.size()) && (e < upto); e++) begin
      if ((b.ev_kind[e] == 0) && !offers) continue;
      if ((b.ev_kind[e] == 0) && (int'(b.ev_a[e]) == skip_block)) continue;
      if ((b.ev_kind[e] == 1) && !holds) continue;
      while (rnd(100) < idle_pct) @(negedge clk);
      if (b.ev_kind[e] == 0) begin
        dec_hqr_valid      = 1'b1;
        dec_hqr_cw         = '0;
        dec_hqr_cw.block   = IRS_BLK_W'(b.ev_a[e]);
        dec_hqr_cw.lane    = LANE_IDX_W'(b.ev_b[e]);
        dec_hqr_cw.mode    = fec_mode_e'(b.mode);
        dec_hqr_cw.syn     = {HARQ_SYN_MAX{8'(rnd(256))}};
        dec_hqr_cw.suspect = rnd(2) == 0;
        last_hold          = 0;
      end else begin
        if (last_hold) @(negedge clk);
        rxc_hqr_hold_valid = 1'b1;
        rxc_hqr_hold = '0;
        rxc_hqr_hold.offset = BYTE_CNT_W'(b.frag_off[b.ev_a[e]]);
        rxc_hqr_hold.len_m1 = LEN_W'(b.frag_len_m1[b.ev_a[e]]);
        rxc_hqr_hold.seq = SEQ_W'(rnd(65536));
        rxc_hqr_hold.crc = 32'(rnd(1 << 30));
        last_hold = 1;
      end
      @(negedge clk);
      if (b.ev_kind[e] == 0) begin
        dec_hqr_valid = 1'b0;
      end else begin
        rxc_hqr_hold_valid = 1'b0;
      end
    end
  endtask

  task automatic start_burst(burst_c b);
    hrx_hqr_start         = 1'b1;
    hrx_hqr_hdr           = '0;
    hrx_hqr_hdr.btype     = BURST_DATA;
    hrx_hqr_hdr.mode      = fec_mode_e'(b.mode);
    hrx_hqr_hdr.burst_num = BURST_NUM_W'(b.burst_num);
    hrx_hqr_hdr.req_mode  = fec_mode_e'(rnd(4));
    @(negedge clk);
    hrx_hqr_start = 1'b0;
    hrx_hqr_hdr   = '0;
  endtask

  // REFERENCE MODEL
  function automatic logic [31:0] crc32(byte unsigned data[$]);
    logic [31:0] c;
    c = 32'hffff_ffff;
    foreach (data[i]) begin
      c = c ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        c = c[0] ? ((c >> 1) ^ 32'hedb8_8320) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  function automatic void put16(ref byte unsigned data[$], input int unsigned v);
    data.push_back(8'(v));
    data.push_back(8'(v >> 8));
  endfunction

  // Held runs of the bitmap, as the model keeps them
  int unsigned run_first[$];
  int unsigned run_count[$];

  int unsigned cuts;

  // A burst without a bank of its own has no block entries; without a burst, burst_num is zero.
  // Runs past the section's length limit are left out.
  function automatic void expected(burst_c b, bit harq, bit has_burst, ref byte unsigned sec[$],
                                   input bit has_bank = 1);
    int unsigned blocks [$];
    int unsigned lanes  [$];
    int unsigned listed;
    sec.delete();
    if (has_burst && has_bank && (b.mode != 0)) begin
      for (int unsigned i = 0; i < b.kept_block.size(); i++) begin
        bit marked;
        marked = 0;
        for (int unsigned f = 0; f < b.frag_off.size(); f++) begin
          int unsigned first;
          int unsigned last;
          first = b.frag_off[f] / block_bytes(b);
          last  = frag_last_byte(b, f) / block_bytes(b);
          if ((b.kept_block[i] >= first) && (b.kept_block[i] <= last)) marked = 1;
        end
        if (marked) begin
          blocks.push_back(b.kept_block[i]);
          lanes.push_back(b.kept_lanes[i]);
        end
      end
    end
    if (!harq || ((blocks.size() == 0) && (run_first.size() == 0))) return;
    listed = run_first.size();
    if (blocks.size() + listed > ENTRIES_MAX) begin
      listed = ENTRIES_MAX - blocks.size();
      cuts++;
    end
    put16(sec, has_burst ? b.burst_num : 0);
    put16(sec, blocks.size());
    put16(sec, listed);
    put16(sec, 0);
    foreach (blocks[i]) begin
      put16(sec, blocks[i] % 4096);
      put16(sec, lanes[i]);
    end
    for (int unsigned i = 0; i < listed; i++) begin
      put16(sec, run_first[i]);
      put16(sec, run_count[i]);
    end
    begin
      logic [31:0] c;
      c = crc32(sec);
      put16(sec, c[15:0]);
      put16(sec, c[31:16]);
    end
  endfunction

  // Runs in [base, base + span), shape 0 random, 1 the most runs over the whole window, 2 none,
  // 3 the most runs in chunks of 17, each of which takes a second pass of the scan; bits outside
  // the span are set at random and must be left out
  function automatic void make_bitmap(int unsigned base, int unsigned span, int unsigned shape);
    int unsigned off;
    int unsigned gap_max;
    int unsigned len_max;
    run_first.delete();
    run_count.delete();
    for (int unsigned w = 0; w < RING_WORDS; w++) bitmap[w] = '0;
    for (int unsigned o = span; o < 2 * WINDOW; o++) begin
      if (rnd(3) == 0) bitmap_set(base + o);
    end
    if (shape == 2) return;
    if (shape == 1) begin
      for (int unsigned r = 0; r < HARQ_HELD; r++) begin
        off = (r == HARQ_HELD - 1) ? span - 1 : 2 * r + 1;
        run_first.push_back((base + off) % 65536);
        run_count.push_back(1);
        bitmap_set(base + off);
      end
      return;
    end
    if (shape == 3) begin
      for (int unsigned r = 0; r < HARQ_HELD; r++) begin
        off = 64 * (r / 17) + 2 * (r % 17) + 1;
        if (off >= span) break;
        run_first.push_back((base + off) % 65536);
        run_count.push_back(1);
        bitmap_set(base + off);
      end
      return;
    end
    gap_max = 1 + rnd(3) * rnd(90);
    len_max = 1 + rnd(3) * rnd(100);
    off     = rnd(3);
    while (run_first.size() < HARQ_HELD) begin
      int unsigned len;
      len = 1 + rnd(len_max);
      if (off + len > span) break;
      run_first.push_back((base + off) % 65536);
      run_count.push_back(len);
      for (int unsigned i = 0; i < len; i++) bitmap_set(base + off + i);
      off += len + 1 + rnd(gap_max);
    end
  endfunction

  // SECTION CHECK
  int unsigned build_max;
  int unsigned build_largest;
  int unsigned build_shared;
  int unsigned sections;
  int unsigned empties;
  int unsigned bytes_checked;

  task automatic check_section(byte unsigned exp[$], string what, output int unsigned cycles);
    int unsigned waited;
    int unsigned beats;
    int unsigned start;
    waited = 0;
    start  = cyc;
    while (!hqr_bst_req_valid) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $error("tb_harq_rx_req: %s: no section after %0d cycles", what, waited);
        errors++;
        cycles = 0;
        return;
      end
    end
    cycles = cyc - start + 1;
    if (cycles > build_max) build_max = cycles;
    sections++;
    if (32'(hqr_bst_req_len) > REQ_LEN_MAX) begin
      $error("tb_harq_rx_req: %s: length %0d, over the limit of %0d", what, hqr_bst_req_len,
             REQ_LEN_MAX);
      errors++;
    end
    if (32'(hqr_bst_req_len) != exp.size()) begin
      $error("tb_harq_rx_req: %s: length %0d, expected %0d", what, hqr_bst_req_len, exp.size());
      errors++;
    end
    if (exp.size() == 0) empties++;
    beats = (exp.size() + 63) / 64;
    for (int unsigned bt = 0; bt < beats; bt++) begin
      while (rnd(4) == 0) @(negedge clk);
      bst_hqr_req_rd_en   = 1'b1;
      bst_hqr_req_rd_addr = 7'(bt);
      @(negedge clk);
      bst_hqr_req_rd_en = 1'b0;
      for (int unsigned i = 0; i < 64; i++) begin
        int unsigned  n;
        byte unsigned want;
        n    = 64 * bt + i;
        want = (n < exp.size()) ? exp[n] : 8'h00;
        if (hqr_bst_req_rd_data[8*i+:8] !== want) begin
          $error("tb_harq_rx_req: %s: byte %0d is %02h, expected %02h", what, n,
                 hqr_bst_req_rd_data[8*i+:8], want);
          errors++;
          break;
        end
        bytes_checked++;
      end
    end
    bst_hqr_req_taken = 1'b1;
    @(negedge clk);
    bst_hqr_req_taken = 1'b0;
  endtask

  // hdr_ok low is a burst whose header failed, which had no start
  task automatic ack_done(int unsigned base, int unsigned span, bit hdr_ok = 1'b1);
    rxc_hqr_ack_done   = 1'b1;
    rxc_hqr_ack_hdr_ok = hdr_ok;
    rxc_hqr_ack_base   = SEQ_W'(base);
    rxc_hqr_ack_end    = SEQ_W'(base + span);
    @(negedge clk);
    rxc_hqr_ack_done = 1'b0;
    rxc_hqr_ack_hdr_ok = 1'b0;
    rxc_hqr_ack_base = SEQ_W'(rnd(65536));
    rxc_hqr_ack_end = SEQ_W'(rnd(65536));
  endtask

  // One burst heard and answered; the largest burst takes bitmap shape 1 unless told otherwise
  task automatic one_burst(int unsigned num, int unsigned shape, bit harq, string what,
                           int unsigned bitmap_shape = 1);
    burst_c       b;
    byte unsigned exp    [$];
    int unsigned  base;
    int unsigned  span;
    int unsigned  cycles;
    b = make_burst(num, shape);
    if ((shape == 0) && (rnd(8) == 0)) begin
      b.mode = 0;
    end
    bst_all_harq = harq;
    start_burst(b);
    repeat (1 + rnd(3)) @(negedge clk);
    drive_events(b, 1, 1, (shape == 1) ? 0 : rnd(60));
    repeat (rnd(20)) @(negedge clk);
    base = (rnd(4) == 0) ? 65536 - rnd(2 * WINDOW) : rnd(65536);
    span = (shape == 1) ? WINDOW : (rnd(6) == 0) ? 0 : rnd(WINDOW + 1);
    if (shape != 1) bitmap_shape = (shape == 2) ? 2 : (rnd(10) == 0) ? 2 : 0;
    make_bitmap(base, span, bitmap_shape);
    expected(b, harq, 1, exp);
    ack_done(base, span);
    check_section(exp, what, cycles);
    if (shape == 1) begin
      $display("tb_harq_rx_req: %s: built in %0d cycles, %0d bitmap reads refused", what, cycles,
               refused);
      if ((share != SHARE_STRESS) && (cycles > build_largest)) build_largest = cycles;
      if ((share == SHARE_STRESS) && (cycles > build_shared)) build_shared = cycles;
    end
  endtask

  // The most runs the held queue allows beside a random set of kept blocks, so that at 2 MiB the
  // ranges are cut at every block count
  task automatic many_runs(int unsigned num);
    burst_c       b;
    byte unsigned exp    [$];
    int unsigned  base;
    int unsigned  cycles;
    b = make_burst(num, 0);
    bst_all_harq = 1'b1;
    start_burst(b);
    repeat (1 + rnd(3)) @(negedge clk);
    drive_events(b, 1, 1, rnd(30));
    base = rnd(65536);
    make_bitmap(base, WINDOW, 1);
    expected(b, 1, 1, exp);
    ack_done(base, WINDOW);
    check_section(exp, "many runs", cycles);
  endtask

  // The last kept block lies under a held fragment
  function automatic bit last_block_held(burst_c b);
    int unsigned first;
    int unsigned last;
    if (b.kept_block.size() == 0) return 0;
    foreach (b.frag_off[f]) begin
      first = b.frag_off[f] / block_bytes(b);
      last  = frag_last_byte(b, f) / block_bytes(b);
      if ((first <= b.kept_block[$]) && (last >= b.kept_block[$])) return 1;
    end
    return 0;
  endfunction

  // The decoder starts the offer round of the region's last block up to a few cycles before the
  // done pulse, and offers lane L three cycles after the round start plus L, so the high lanes
  // come after the pulse
  task automatic late_round(int unsigned num);
    burst_c       b;
    byte unsigned exp    [$];
    int unsigned  base;
    int unsigned  span;
    int unsigned  cycles;
    int unsigned  lanes;
    int unsigned  ahead;
    b = make_burst(num, 0);
    while (!last_block_held(b)) b = make_burst(num, 0);
    lanes = 1 << (IRS_DEPTH - 1 - rnd(IRS_DEPTH / 4));
    if (rnd(2) == 0) lanes |= 1 << rnd(IRS_DEPTH);
    b.kept_lanes[$] = lanes;
    bst_all_harq = 1'b1;
    start_burst(b);
    repeat (1 + rnd(3)) @(negedge clk);
    drive_events(b, 1, 1, rnd(30), 0, 1 << 30, int'(b.kept_block[$]));
    ahead = rnd(5);
    base  = rnd(65536);
    span  = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(b, 1, 1, exp);
    fork
      begin
        repeat (3) @(negedge clk);
        for (int unsigned l = 0; l < IRS_DEPTH; l++) begin
          if (lanes[l]) begin
            dec_hqr_valid    = 1'b1;
            dec_hqr_cw       = '0;
            dec_hqr_cw.block = IRS_BLK_W'(b.kept_block[$]);
            dec_hqr_cw.lane  = LANE_IDX_W'(l);
            dec_hqr_cw.mode  = fec_mode_e'(b.mode);
          end
          @(negedge clk);
          dec_hqr_valid = 1'b0;
        end
      end
      begin
        repeat (ahead) @(negedge clk);
        ack_done(base, span);
      end
    join
    check_section(exp, "last block offered after the done pulse", cycles);
  endtask

  // Burst N + 1 starts and keeps codewords before N's verdicts are final
  task automatic overlapping(int unsigned num);
    burst_c       first;
    burst_c       second;
    byte unsigned exp    [$];
    int unsigned  base;
    int unsigned  span;
    int unsigned  cycles;
    int unsigned  cut;
    first = make_burst(num, 0);
    second = make_burst(num + 1, 0);
    bst_all_harq = 1'b1;
    // The first burst's last verdicts come after the second burst's header
    cut = first.ev_kind.size() - rnd(first.ev_kind.size() / 4 + 1);
    for (int unsigned e = cut; e < first.ev_kind.size(); e++) begin
      if (first.ev_kind[e] == 0) cut = e + 1;
    end
    start_burst(first);
    drive_events(first, 1, 1, 10, 0, cut);
    start_burst(second);
    fork
      drive_events(second, 1, 0, 30);
      drive_events(first, 0, 1, 30, cut);
    join
    base = rnd(65536);
    span = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(first, 1, 1, exp);
    ack_done(base, span);
    check_section(exp, "overlapping, first", cycles);
    drive_events(second, 0, 1, 30);
    base = rnd(65536);
    span = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(second, 1, 1, exp);
    ack_done(base, span);
    check_section(exp, "overlapping, second", cycles);
  endtask

  task automatic link_down();
    bst_all_linkdown = 1'b1;
    @(negedge clk);
    bst_all_linkdown = 1'b0;
    bst_all_harq     = 1'b0;
    if (hqr_bst_req_valid !== 1'b1 || hqr_bst_req_len !== '0) begin
      $error("tb_harq_rx_req: the empty section is not offered after link-down");
      errors++;
    end
    repeat (2 + rnd(10)) @(negedge clk);
    bst_all_harq = 1'b1;
  endtask

  // A third burst starts while both banks wait for their build, then a done pulse comes without
  // any burst started, as for a burst whose header failed
  task automatic three_started(int unsigned num);
    burst_c       bursts [3];
    byte unsigned exp    [$];
    int unsigned  base;
    int unsigned  span;
    int unsigned  cycles;
    for (int i = 0; i < 3; i++) bursts[i] = make_burst(num + i, 0);
    bst_all_harq = 1'b1;
    start_burst(bursts[0]);
    drive_events(bursts[0], 1, 1, 10);
    start_burst(bursts[1]);
    drive_events(bursts[1], 1, 0, 10);
    start_burst(bursts[2]);
    drive_events(bursts[2], 1, 0, 10);
    for (int i = 0; i < 3; i++) begin
      if (i != 0) drive_events(bursts[i], 0, 1, 10);
      base = rnd(65536);
      span = rnd(WINDOW + 1);
      make_bitmap(base, span, 0);
      expected(bursts[i], 1, 1, exp, i != 2);
      ack_done(base, span);
      check_section(exp, (i == 2) ? "third burst, no bank" : "three started", cycles);
    end
    base = rnd(65536);
    span = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(bursts[0], 1, 0, exp);
    ack_done(base, span, 1'b0);
    check_section(exp, "done pulse without a burst", cycles);
  endtask

  // A burst whose header failed ends after the next burst has started and kept codewords, so its
  // done pulse comes while that burst waits in the order queue and must leave it there
  task automatic failed_header(int unsigned num);
    burst_c       first;
    burst_c       next;
    byte unsigned exp    [$];
    int unsigned  base;
    int unsigned  span;
    int unsigned  cycles;
    first = make_burst(num, 0);
    next = make_burst(num + 2, 0);
    bst_all_harq = 1'b1;
    start_burst(first);
    drive_events(first, 1, 1, 10);
    base = rnd(65536);
    span = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(first, 1, 1, exp);
    ack_done(base, span);
    check_section(exp, "before a failed header", cycles);
    start_burst(next);
    drive_events(next, 1, 1, 10);
    base = rnd(65536);
    span = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(next, 1, 0, exp);
    ack_done(base, span, 1'b0);
    check_section(exp, "failed header, next burst started", cycles);
    base = rnd(65536);
    span = rnd(WINDOW + 1);
    make_bitmap(base, span, 0);
    expected(next, 1, 1, exp);
    ack_done(base, span);
    check_section(exp, "after a failed header", cycles);
  endtask

  // Link-down while a burst arrives, and while its section is built
  task automatic cut_by_link_down(int unsigned num);
    burst_c      b;
    int unsigned base;
    b = make_burst(num, 0);
    bst_all_harq = 1'b1;
    start_burst(b);
    fork
      drive_events(b, 1, 1, 20);
      begin
        repeat (rnd(200)) @(negedge clk);
        link_down();
      end
    join
    start_burst(b);
    drive_events(b, 1, 1, 0);
    base = rnd(65536);
    make_bitmap(base, WINDOW, 1);
    ack_done(base, WINDOW);
    repeat (1 + rnd(60)) @(negedge clk);
    link_down();
    repeat (100) @(negedge clk);
    if (hqr_bst_req_valid !== 1'b1 || hqr_bst_req_len !== '0) begin
      $error("tb_harq_rx_req: a section cut by link-down was offered");
      errors++;
    end
  endtask

  // MAIN
  int unsigned seed;
  int unsigned bursts;

  initial begin
    int unsigned num;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BURSTS=%d", bursts)) bursts = (HARQ_KEEP > 64) ? 40 : 200;
    rng_q               = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    rst_n               = 1'b0;
    bst_all_harq        = 1'b0;
    bst_all_linkdown    = 1'b0;
    hrx_hqr_start       = 1'b0;
    hrx_hqr_hdr         = '0;
    dec_hqr_valid       = 1'b0;
    dec_hqr_cw          = '0;
    rxc_hqr_hold_valid  = 1'b0;
    rxc_hqr_hold        = '0;
    rxc_hqr_ack_done    = 1'b0;
    rxc_hqr_ack_hdr_ok  = 1'b0;
    rxc_hqr_ack_base    = '0;
    rxc_hqr_ack_end     = '0;
    bst_hqr_req_rd_en   = 1'b0;
    bst_hqr_req_rd_addr = '0;
    bst_hqr_req_taken   = 1'b0;
    share               = SHARE_FREE;
    late_hold           = 1'b0;
    refused             = 0;
    gnt_pct             = 100;
    errors              = 0;
    build_max           = 0;
    build_largest       = 0;
    build_shared        = 0;
    sections            = 0;
    empties             = 0;
    cuts                = 0;
    bytes_checked       = 0;
    num                 = rnd(65536);
    cyc                 = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // LARGEST SECTIONS
    // Port free, then shared as the receive check shares it, taken on every cycle outside the
    // late-verdict hold, then with reads refused at random during the build
    share = SHARE_FREE;
    one_burst(num++, 1, 1, "largest, port free");
    one_burst(num++, 1, 1, "largest, most second passes, port free", 3);
    share   = SHARE_LEGAL;
    gnt_pct = 0;
    one_burst(num++, 1, 1, "largest, port shared");
    one_burst(num++, 1, 1, "largest, most second passes, port shared", 3);
    share   = SHARE_STRESS;
    gnt_pct = 70;
    one_burst(num++, 1, 1, "largest, 30 % of reads refused");
    one_burst(num++, 1, 1, "largest, most second passes, 30 % of reads refused", 3);

    // RANDOM BURSTS
    for (int unsigned i = 0; i < bursts; i++) begin
      gnt_pct = 40 + rnd(61);
      one_burst(num++, (rnd(10) == 0) ? 2 : (rnd(10) == 0) ? 3 : 0, 1, "random");
    end

    // FRAGMENTS AT BLOCK EDGES
    for (int unsigned i = 0; i < 12; i++) begin
      one_burst(num++, 3, 1, "block edges");
    end

    // LAST BLOCK OFFERED AFTER THE DONE PULSE
    for (int unsigned i = 0; i < 12; i++) begin
      gnt_pct = 40 + rnd(61);
      late_round(num++);
    end

    // MOST RUNS, RANDOM BLOCK ENTRIES
    for (int unsigned i = 0; i < 12; i++) begin
      gnt_pct = 40 + rnd(61);
      many_runs(num++);
    end

    // HARQ INACTIVE AND EMPTY SECTIONS
    for (int unsigned i = 0; i < 4; i++) begin
      one_burst(num++, 0, 0, "HARQ inactive");
      one_burst(num++, 2, 1, "nothing held");
    end

    // TWO BANKS IN USE
    for (int unsigned i = 0; i < 8; i++) begin
      overlapping(num);
      num += 2;
    end

    // THIRD BURST WITHOUT A BANK, DONE PULSE WITHOUT A BURST
    for (int unsigned i = 0; i < 6; i++) begin
      three_started(num);
      num += 3;
    end

    // DONE PULSE OF A FAILED HEADER BEHIND A STARTED BURST
    for (int unsigned i = 0; i < 6; i++) begin
      failed_header(num);
      num += 3;
    end

    // LINK-DOWN
    for (int unsigned i = 0; i < 4; i++) begin
      cut_by_link_down(num++);
      one_burst(num++, 0, 1, "after link-down");
    end

    $display(
        "tb_harq_rx_req: %0d sections (%0d empty, %0d with ranges left out), %0d bytes checked, build at most %0d cycles",
        sections, empties, cuts, bytes_checked, build_max);
    // Only a build whose longest section passes the limit can cut
    if ((REQ_HEAD_BYTES + CRC32_BYTES + REQ_ENTRY_BYTES * (HARQ_KEEP + HARQ_HELD) > REQ_LEN_MAX) &&
        (cuts == 0)) begin
      $error("tb_harq_rx_req: no section reached the length limit");
      errors++;
    end
    $display(
        "tb_harq_rx_req: largest section built in %0d cycles with the port free or shared (budget %0d), %0d with 30 %% of reads refused",
        build_largest, BUILD_BUDGET, build_shared);
    if (build_largest > BUILD_BUDGET) begin
      $error("tb_harq_rx_req: the largest section took %0d cycles, over the budget of %0d",
             build_largest, BUILD_BUDGET);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_harq_rx_req: FAILED with %0d errors", errors);
    end
    $display("tb_harq_rx_req: PASSED (seed %0d, %0d cycles)", seed, cyc);
    $finish;
  end

endmodule
