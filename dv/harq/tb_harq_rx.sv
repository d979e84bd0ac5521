module tb_harq_rx;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 65536;
  parameter int unsigned IRS_DEPTH = 8;

  localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned LANE_BYTES = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned BLOCK_BEATS = 256 / LANE_BYTES;
  localparam int unsigned SLOT_GAP = 8;  // fragment header before each payload
  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned DRAIN_LIMIT = 200000;
  localparam int unsigned RATE_SHORT = 36;  // cycles per kept codeword, t = 3 and 8
  localparam int unsigned RATE_LONG = 52;  // the same at t = 16
  localparam int unsigned RATE_RUNS = 2;  // rate runs of each mode
  localparam int unsigned RATE_PATCH_PCT = 50;  // patch port ready while the receive stream runs
  localparam int unsigned RELEASE_SLACK = 64;  // planner copy, CRC table and verdict queue
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;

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
      $fatal(1, "tb_harq_rx: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                                 bst_all_harq;
  logic                                 bst_all_linkdown;
  logic                                 hrx_hqr_start;
  burst_hdr_t                           hrx_hqr_hdr;
  logic                                 hrx_hqr_hdr_valid;
  logic                                 hrx_hqr_hdr_ok;
  logic                                 hrx_hqr_end;
  logic                                 hrx_hqr_end_region;
  logic          [      KEEP_CNT_W-1:0] hqr_dec_limit;
  logic                                 dec_hqr_valid;
  keep_cw_t                             dec_hqr_cw;
  logic          [    BLK_CW_CNT_W-1:0] dec_hqr_kept_inc;
  logic          [    BLK_CW_CNT_W-1:0] dec_hqr_notkept_inc;
  logic                                 rxc_hqr_hold_valid;
  hold_rec_t                            rxc_hqr_hold;
  logic                                 hqr_rxc_hold_room;
  logic                                 rxc_hqr_ir_valid;
  logic          [IR_ENTRY_BYTES*8-1:0] rxc_hqr_ir_entry;
  logic                                 rxc_hqr_ir_end;
  logic                                 rxc_hqr_ack_done;
  logic                                 rxc_hqr_ack_hdr_ok;
  logic          [           SEQ_W-1:0] rxc_hqr_ack_base;
  logic          [           SEQ_W-1:0] rxc_hqr_ack_end;
  logic                                 hqr_rxc_held_rd_en;
  logic          [                 7:0] hqr_rxc_held_rd_addr;
  logic                                 rxc_hqr_held_rd_gnt;
  logic          [                63:0] rxc_hqr_held_rd_data;
  logic                                 hqr_bst_req_valid;
  logic          [                15:0] hqr_bst_req_len;
  logic                                 bst_hqr_req_rd_en;
  logic          [                 6:0] bst_hqr_req_rd_addr;
  logic          [          BEAT_W-1:0] hqr_bst_req_rd_data;
  logic                                 bst_hqr_req_taken;
  logic                                 hqr_rxc_verdict_valid;
  harq_verdict_t                        hqr_rxc_verdict;
  logic                                 rxc_hqr_verdict_ready;
  logic                                 hqr_ror_patch_valid;
  patch_addr_t                          hqr_ror_patch_addr;
  logic          [      BEAT_BYTES-1:0] hqr_ror_patch_mask;
  logic          [          BEAT_W-1:0] hqr_ror_patch_xor;
  logic                                 ror_hqr_patch_ready;
  cnt_inc_t                             hqr_csr_cnt;

  bnh_harq_rx #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bst_all_harq         (bst_all_harq),
      .bst_all_linkdown     (bst_all_linkdown),
      .hrx_hqr_start        (hrx_hqr_start),
      .hrx_hqr_hdr          (hrx_hqr_hdr),
      .hrx_hqr_hdr_valid    (hrx_hqr_hdr_valid),
      .hrx_hqr_hdr_ok       (hrx_hqr_hdr_ok),
      .hrx_hqr_end          (hrx_hqr_end),
      .hrx_hqr_end_region   (hrx_hqr_end_region),
      .hqr_dec_limit        (hqr_dec_limit),
      .dec_hqr_valid        (dec_hqr_valid),
      .dec_hqr_cw           (dec_hqr_cw),
      .dec_hqr_kept_inc     (dec_hqr_kept_inc),
      .dec_hqr_notkept_inc  (dec_hqr_notkept_inc),
      .rxc_hqr_hold_valid   (rxc_hqr_hold_valid),
      .rxc_hqr_hold         (rxc_hqr_hold),
      .hqr_rxc_hold_room    (hqr_rxc_hold_room),
      .rxc_hqr_ir_valid     (rxc_hqr_ir_valid),
      .rxc_hqr_ir_entry     (rxc_hqr_ir_entry),
      .rxc_hqr_ir_end       (rxc_hqr_ir_end),
      .rxc_hqr_ack_done     (rxc_hqr_ack_done),
      .rxc_hqr_ack_hdr_ok   (rxc_hqr_ack_hdr_ok),
      .rxc_hqr_ack_base     (rxc_hqr_ack_base),
      .rxc_hqr_ack_end      (rxc_hqr_ack_end),
      .hqr_rxc_held_rd_en   (hqr_rxc_held_rd_en),
      .hqr_rxc_held_rd_addr (hqr_rxc_held_rd_addr),
      .rxc_hqr_held_rd_gnt  (rxc_hqr_held_rd_gnt),
      .rxc_hqr_held_rd_data (rxc_hqr_held_rd_data),
      .hqr_bst_req_valid    (hqr_bst_req_valid),
      .hqr_bst_req_len      (hqr_bst_req_len),
      .bst_hqr_req_rd_en    (bst_hqr_req_rd_en),
      .bst_hqr_req_rd_addr  (bst_hqr_req_rd_addr),
      .hqr_bst_req_rd_data  (hqr_bst_req_rd_data),
      .bst_hqr_req_taken    (bst_hqr_req_taken),
      .bst_hqr_req_hold     (1'b0),
      .hqr_rxc_verdict_valid(hqr_rxc_verdict_valid),
      .hqr_rxc_verdict      (hqr_rxc_verdict),
      .rxc_hqr_verdict_ready(rxc_hqr_verdict_ready),
      .hqr_ror_patch_valid  (hqr_ror_patch_valid),
      .hqr_ror_patch_addr   (hqr_ror_patch_addr),
      .hqr_ror_patch_mask   (hqr_ror_patch_mask),
      .hqr_ror_patch_xor    (hqr_ror_patch_xor),
      .ror_hqr_patch_ready  (ror_hqr_patch_ready),
      .hqr_csr_cnt          (hqr_csr_cnt)
  );

  // IR CODE BLOCK ENCODER
  logic                    enc_valid;
  logic [ HDR_FIELD_W-1:0] enc_fields;
  logic                    enc_out_valid;
  logic [CODE_BLOCK_W-1:0] enc_block;

  bnh_hdr_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_valid),
      .in_fields(enc_fields),
      .out_valid(enc_out_valid),
      .out_block(enc_block)
  );

  // The encoder is used between bursts, while no other input changes
  task automatic encode(input ir_field_t field, output logic [CODE_BLOCK_W-1:0] block);
    enc_fields = HDR_FIELD_W'(field);
    enc_valid  = 1'b1;
    @(negedge clk);
    enc_valid = 1'b0;
    if (!enc_out_valid) begin
      $fatal(1, "tb_harq_rx: encoder gave no block");
    end
    block = enc_block;
  endtask

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return rng_q[31:0] % n;
  endfunction

  // REFERENCE CRC
  logic [31:0] crc_table[256];

  function automatic void make_crc_table();
    logic [31:0] value;
    for (int b = 0; b < 256; b++) begin
      value = 32'(b);
      for (int k = 0; k < 8; k++) begin
        value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
      end
      crc_table[b] = value;
    end
  endfunction

  // VECTORS
  typedef struct {
    int                           mode;
    int                           failed;
    int                           nfix;
    int                           fix_off;
    logic [HARQ_SYN_MAX-1:0][7:0] syn;
    logic [SUSPECT_T-1:0][7:0]    fix_pos;
    logic [SUSPECT_T-1:0][7:0]    fix_val;
    int                           suspect;
  } vec_t;

  vec_t vecs     [$];
  int   v_slot   [$];
  int   v_val    [$];
  int   mode_vecs[4] [$];

  task automatic load_vectors(string path);
    int    fd;
    int    count;
    int    got;
    int    block;
    int    lane;
    string word;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_harq_rx: cannot open %s", path);
    end
    got = $fgets(word, fd);
    got = $fscanf(fd, "%s %d", word, count);
    if (got != 2 || word != "codewords") begin
      $fatal(1, "tb_harq_rx: bad vector file header in %s", path);
    end
    for (int n = 0; n < count; n++) begin
      vec_t v;
      int p0, p1, p2, x0, x1, x2;
      got = $fscanf(
          fd,
          "%s %s %d %d %d %d %d %d",
          word,
          kind,
          v.mode,
          block,
          lane,
          v.suspect,
          v.failed,
          v.nfix
      );
      if (got != 8 || word != "cw") begin
        $fatal(1, "tb_harq_rx: bad codeword line %0d in %s", n, path);
      end
      got = $fscanf(fd, "%s %h", word, v.syn);
      if (got != 2 || word != "syn") begin
        $fatal(1, "tb_harq_rx: bad syndrome line of codeword %0d", n);
      end
      got = $fscanf(fd, "%s %h %h %h %h %h %h", word, p0, x0, p1, x1, p2, x2);
      if (got != 7 || word != "fix") begin
        $fatal(1, "tb_harq_rx: bad first correction of codeword %0d", n);
      end
      v.fix_pos = {8'(p2), 8'(p1), 8'(p0)};
      v.fix_val = {8'(x2), 8'(x1), 8'(x0)};
      v.fix_off = v_slot.size();
      for (int i = 0; i < v.nfix; i++) begin
        int s, x;
        if ($fscanf(fd, "%h %h", s, x) != 2) begin
          $fatal(1, "tb_harq_rx: short correction list of codeword %0d", n);
        end
        v_slot.push_back(s);
        v_val.push_back(x);
      end
      mode_vecs[v.mode].push_back(vecs.size());
      vecs.push_back(v);
    end
    $fclose(fd);
  endtask

  function automatic int two_t(int mode);
    return (mode == 1) ? 6 : (mode == 2) ? 16 : 32;
  endfunction

  function automatic int mode_k(int mode);
    return (mode == 1) ? 249 : (mode == 2) ? 239 : 223;
  endfunction

  // REGION MAP
  // Data byte of each lane slot within its block, by walking the block's beats in order
  int dmap[4][IRS_DEPTH][256];

  function automatic void build_maps();
    for (int mode = 1; mode <= 3; mode++) begin
      int count;
      count = 0;
      for (int lane = 0; lane < IRS_DEPTH; lane++) begin
        for (int s = 0; s < 256; s++) dmap[mode][lane][s] = -1;
      end
      for (int beat = 0; beat < BLOCK_BEATS; beat++) begin
        for (int pos = 0; pos < BEAT_BYTES; pos++) begin
          int slot;
          slot = beat * LANE_BYTES + pos % LANE_BYTES;
          if (slot >= 1 && slot <= mode_k(mode)) begin
            dmap[mode][pos/LANE_BYTES][slot] = count;
            count++;
          end
        end
      end
      if (count != IRS_DEPTH * mode_k(mode)) begin
        $fatal(1, "tb_harq_rx: data map of mode %0d holds %0d bytes", mode, count);
      end
    end
  endfunction

  // BURST MODEL
  typedef struct {
    int                        block;
    int                        lane;
    int                        vec;
    logic [IR_VALUES-1:0][7:0] values;
    bit                        accepted;
    bit                        sent_good;  // a good entry is sent, accepted or not
  } kept_t;

  typedef struct {
    int         seq;
    int         cls;
    int         class_seq;
    int         offset;
    int         len;
    bit         held;
    logic [7:0] sent[];
  } frag_t;

  typedef struct {
    int    num;
    int    mode;
    bit    banked;
    bit    wait_cut;  // a burst without a region ended the wait before the IR section came
    kept_t kept[$];
    frag_t frags[$];
  } burst_t;

  // Live records by seq, as the reorder store and the receive check would see them
  typedef struct {
    int         cls;
    int         class_seq;
    bit         deliver;
    logic [7:0] sent[];
    logic [7:0] store[];
  } live_t;

  live_t live[int];
  int seq_of[int];  // cls * 65536 + class_seq to seq
  int next_seq;
  int class_next[4];
  int unsigned patches_seen;
  int unsigned delivers_seen;
  int unsigned releases_seen;
  int unsigned holds_sent;
  int unsigned holds_refused;
  int unsigned holds_paired;  // holds in consecutive cycles
  int unsigned last_hold_cyc;
  int unsigned flushed_records;
  int unsigned failed_again_exp;
  int unsigned failed_again_seen;
  int unsigned accepts_exp;
  int unsigned accepts_seen;
  int unsigned rejects_exp;
  int unsigned rejects_seen;
  int unsigned kept_inc_sum;
  int unsigned kept_cnt_seen;
  int unsigned notkept_inc_sum;
  int unsigned notkept_cnt_seen;
  int unsigned noentry_sent;
  int unsigned corrupt_sent;
  int unsigned unasked_kept;  // kept codewords under no held fragment
  int unsigned pending_done;  // bursts ended and not yet given their done pulse
  bit open_burst;  // a burst with a region started and not yet ended
  bit late_holds;  // the holds of the next burst trail the start after it
  bit held_back;  // the holds of the last burst are still to come
  bit expect_refuse;
  int unsigned late_refused;
  int unsigned plain_runs;
  int unsigned noir_banks;  // banks whose IR section brought no accepted entry
  int unsigned noir_runs;
  int unsigned noir_worst;  // IR end to last verdict, beyond one cycle per record
  int unsigned limit_zero_seen;
  int unsigned last_verdict_cyc;
  int unsigned ir_end_cyc;

  burst_t last_burst;
  bit last_valid;
  bit dense;  // keep every lane of every block, up to the limit
  real rate_worst[4];  // by mode
  int unsigned tail_worst;  // last done record to last verdict
  int unsigned rate_runs[4];
  int rate_mode;  // mode of every burst, or 0 for a random one
  int unsigned rate_patch_pct;  // RATE_PATCH_PCT, or +RATE_PATCH_PCT=n for a probe
  bit rate_sparse;  // +RATE_SPARSE for a probe: rate runs hold a quarter of their fragments
  bit every_entry;  // accept an IR entry for every kept codeword

  // CRC of a payload
  function automatic logic [31:0] crc_of(logic [7:0] bytes[]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = (crc >> 8) ^ crc_table[(crc[7:0]^bytes[i])];
    end
    return ~crc;
  endfunction

  // Region of a burst: fragments over its blocks, with kept codewords in some blocks
  task automatic plan_burst(ref burst_t b, input int limit);
    int k;
    int blocks;
    int region;
    int pos;
    int block;
    k = mode_k(b.mode);
    b.kept.delete();
    b.frags.delete();
    blocks = 2 + rnd(4);
    region = blocks * IRS_DEPTH * k;
    for (block = 0; block < blocks; block++) begin
      int lanes[$];
      if (!dense && rnd(3) == 0) continue;
      for (int l = 0; l < IRS_DEPTH; l++) begin
        if (dense || rnd(3) == 0) lanes.push_back(l);
      end
      if (lanes.size() == 0) lanes.push_back(rnd(IRS_DEPTH));
      if (b.kept.size() + lanes.size() > limit) break;
      foreach (lanes[i]) begin
        kept_t kc;
        kc.block = block;
        kc.lane  = lanes[i];
        kc.vec   = mode_vecs[b.mode][rnd(mode_vecs[b.mode].size())];
        for (int j = 0; j < IR_VALUES; j++) kc.values[j] = 8'(rnd(256));
        kc.accepted = 1'b0;
        b.kept.push_back(kc);
      end
    end
    pos = rnd(300);
    while (1) begin
      frag_t f;
      int    len;
      len = 100 + rnd(1100);
      if (pos + SLOT_GAP + ((len + 3) / 4) * 4 + 4 > region) break;
      f.len = len;
      f.offset = pos + SLOT_GAP;
      f.cls = rnd(4);
      f.class_seq = class_next[f.cls];
      class_next[f.cls] = (class_next[f.cls] + 1) % 65536;
      f.seq = next_seq;
      next_seq = (next_seq + 1) % 65536;
      f.held = 1'b0;
      f.sent = new[len];
      foreach (f.sent[i]) f.sent[i] = 8'(rnd(256));
      b.frags.push_back(f);
      pos = f.offset + ((len + 3) / 4) * 4 + 4;
    end
  endtask

  // Offsets of kept bytes, errors as received, and the held records of a burst
  task automatic hold_burst(ref burst_t b);
    int         k;
    int         region;
    logic [7:0] sent   [];
    logic [7:0] recv   [];
    int         owner  [];  // kept codeword of each region byte, or -1
    bit         sparse;
    k = mode_k(b.mode);
    region = 8 * IRS_DEPTH * k;
    sent = new[region];
    recv = new[region];
    owner = new[region];
    foreach (owner[i]) owner[i] = -1;
    foreach (sent[i]) sent[i] = 8'(rnd(256));
    foreach (b.frags[n]) begin
      logic [31:0] crc;
      int          crc_at;
      foreach (b.frags[n].sent[i]) sent[b.frags[n].offset+i] = b.frags[n].sent[i];
      crc = crc_of(b.frags[n].sent);
      crc_at = b.frags[n].offset + ((b.frags[n].len + 3) / 4) * 4;
      for (int i = 0; i < 4; i++) sent[crc_at+i] = crc[8*i+:8];
    end
    foreach (sent[i]) recv[i] = sent[i];
    foreach (b.kept[c]) begin
      vec_t v;
      int   base;
      v = vecs[b.kept[c].vec];
      base = b.kept[c].block * IRS_DEPTH * k;
      for (int s = 1; s <= k; s++) owner[base+dmap[b.mode][b.kept[c].lane][s]] = c;
      if (v.failed != 0) begin
        // errors beyond the replay: two data bytes damaged
        for (int e = 0; e < 2; e++) begin
          int s;
          s = 1 + rnd(k);
          recv[base+dmap[b.mode][b.kept[c].lane][s]] ^= 8'(1 + rnd(255));
        end
      end else begin
        for (int i = 0; i < v.nfix; i++) begin
          int s;
          s = v_slot[v.fix_off+i];
          if (s >= 1 && s <= k) begin
            recv[base+dmap[b.mode][b.kept[c].lane][s]] ^= 8'(v_val[v.fix_off+i]);
          end
        end
      end
    end

    // Holds in region order, some in consecutive cycles, while the held queue has room. In some
    // bursts the receive check drops fragments over kept codewords (a failed fragment header),
    // which leaves blocks that no held fragment lies over.
    sparse = (rate_sparse && rate_mode != 0) || (!dense && (rnd(3) == 0));
    foreach (b.frags[n]) begin
      int              first;
      int              last;
      bit              over;
      bit              recover;
      hold_rec_t       rec;
      logic      [7:0] payload [];
      first = b.frags[n].offset;
      last = first + ((b.frags[n].len + 3) / 4) * 4 + 4;
      over = 1'b0;
      recover = 1'b1;
      for (int i = first; i < last; i++) begin
        if (owner[i] >= 0) begin
          over = 1'b1;
          if (!b.kept[owner[i]].accepted || vecs[b.kept[owner[i]].vec].failed != 0) begin
            recover = 1'b0;
          end
        end
      end
      if (!over) continue;
      if (sparse && rnd(4) != 0) continue;
      repeat (rnd(3)) @(negedge clk);
      // A hold that comes after the next burst's start and before the receive check has finished
      // its own burst cannot be told from a hold of the next burst, so it must be refused
      if (expect_refuse) begin
        if (hqr_rxc_hold_room) begin
          $error("tb_harq_rx: room for a hold of burst %0d after burst %0d started, at cycle %0d",
                 b.num, b.num + 1, cyc);
          errors++;
        end
        late_refused++;
        @(negedge clk);
        continue;
      end
      if (!hqr_rxc_hold_room) begin
        holds_refused++;
        continue;
      end
      payload = new[b.frags[n].len];
      foreach (payload[i]) payload[i] = recv[first+i];
      rec.cls = CLASS_W'(b.frags[n].cls);
      rec.seq = SEQ_W'(b.frags[n].seq);
      rec.class_seq = SEQ_W'(b.frags[n].class_seq);
      rec.offset = BYTE_CNT_W'(first);
      rec.len_m1 = LEN_W'(b.frags[n].len - 1);
      rec.crc = crc_of(payload);
      for (int i = 0; i < 4; i++) rec.trailer[8*i+:8] = recv[last-4+i];
      begin
        live_t l;
        l.cls = b.frags[n].cls;
        l.class_seq = b.frags[n].class_seq;
        l.deliver = recover;
        l.sent = b.frags[n].sent;
        l.store = payload;
        live[b.frags[n].seq] = l;
        seq_of[b.frags[n].cls*65536+b.frags[n].class_seq] = b.frags[n].seq;
      end
      b.frags[n].held = 1'b1;
      if (holds_sent != 0 && cyc == last_hold_cyc + 1) holds_paired++;
      last_hold_cyc = cyc;
      rxc_hqr_hold_valid = 1'b1;
      rxc_hqr_hold = rec;
      holds_sent++;
      @(negedge clk);
      rxc_hqr_hold_valid = 1'b0;
      if (rnd(2) == 0) @(negedge clk);
    end
  endtask

  // The acceptance of each kept codeword's entry is decided before its burst's holds, because a
  // held record's expected verdict depends on it
  task automatic decide_entries(ref burst_t b, input int ir_pct);
    bit section;
    section = rnd(100) < ir_pct;
    foreach (b.kept[c]) begin
      b.kept[c].accepted  = section && ((rnd(100) < 85) || every_entry);
      b.kept[c].sent_good = b.kept[c].accepted;
      if (b.wait_cut) b.kept[c].accepted = 1'b0;
    end
  endtask

  // DRIVERS
  // The end of the burst being received, with its region
  task automatic end_burst();
    if (!open_burst) return;
    hrx_hqr_end = 1'b1;
    hrx_hqr_end_region = 1'b1;
    @(negedge clk);
    hrx_hqr_end = 1'b0;
    hrx_hqr_end_region = 1'b0;
    open_burst = 1'b0;
    pending_done++;
  endtask

  task automatic start_burst(int num, int mode, bit data, output int limit);
    burst_hdr_t hdr;
    end_burst();
    open_burst = 1'b1;
    hdr = '0;
    hdr.btype = data ? BURST_DATA : BURST_ACK_REQ;
    hdr.burst_num = BURST_NUM_W'(num);
    hdr.mode = fec_mode_e'(mode);
    hrx_hqr_start = 1'b1;
    hrx_hqr_hdr = hdr;
    @(negedge clk);
    hrx_hqr_start = 1'b0;
    limit = int'(hqr_dec_limit);
    if (data && limit == 0) begin
      limit_zero_seen++;
    end
  endtask

  task automatic offer_burst(burst_t b);
    foreach (b.kept[c]) begin
      keep_cw_t cw;
      vec_t     v;
      v = vecs[b.kept[c].vec];
      cw.syn = v.syn;
      for (int j = 0; j < IR_VALUES; j++) begin
        cw.syn[two_t(v.mode)+j] = cw.syn[two_t(v.mode)+j] ^ b.kept[c].values[j];
      end
      cw.fix_pos = v.fix_pos;
      cw.fix_val = v.fix_val;
      cw.suspect = v.suspect != 0;
      cw.mode = fec_mode_e'(v.mode);
      cw.block = IRS_BLK_W'(b.kept[c].block);
      cw.lane = LANE_IDX_W'(b.kept[c].lane);
      dec_hqr_valid = 1'b1;
      dec_hqr_cw = cw;
      @(negedge clk);
      dec_hqr_valid = 1'b0;
      if (rnd(4) == 0) repeat (rnd(4)) @(negedge clk);
    end
  endtask

  logic [IR_ENTRY_BYTES*8-1:0] ir_beats[$];

  task automatic build_entry(int num, int mode, int block, int lane,
                             logic [IR_VALUES-1:0][7:0] values, bit corrupt);
    ir_field_t                    f [2];
    logic      [CODE_BLOCK_W-1:0] cb[2];
    for (int h = 0; h < 2; h++) begin
      f[h].spare = '0;
      for (int i = 0; i < IR_HALF_VALUES; i++) f[h].values[i] = values[8*h+i];
      f[h].mode = fec_mode_e'(mode);
      f[h].lane = LANE_IDX_W'(lane);
      f[h].block = IRS_BLK_W'(block);
      f[h].burst_num = BURST_NUM_W'(num);
      f[h].half = 1'(h);
    end
    encode(f[0], cb[0]);
    encode(f[1], cb[1]);
    if (corrupt) begin
      int w;
      int h;
      w = rnd(GOLAY_WORDS);
      h = rnd(2);
      for (int j = 0; j < 4; j++) cb[h][GOLAY_WORDS*(5*j+2)+w] ^= 1'b1;
    end
    ir_beats.push_back({cb[1], cb[0]});
  endtask

  // A kept codeword is asked for when its block lies under a held fragment, from the fragment's
  // first payload byte to the last byte of its CRC field
  function automatic bit asked_for(burst_t p, int block);
    int size;
    size = IRS_DEPTH * mode_k(p.mode);
    foreach (p.frags[n]) begin
      int first;
      int last;
      if (!p.frags[n].held) continue;
      first = p.frags[n].offset;
      last  = first + 4 * ((p.frags[n].len - 1) / 4) + 7;
      if (first / size <= block && block <= last / size) return 1'b1;
    end
    return 1'b0;
  endfunction

  // IR section for burst p: good entries for accepted codewords, a corrupt entry or none for the
  // rest. A codeword fails again when it was asked for and got no entry or cannot be corrected,
  // and nothing fails again in a bank that got no entry at all.
  task automatic build_section(burst_t p);
    bit any_accepted;
    any_accepted = 1'b0;
    foreach (p.kept[c]) any_accepted |= p.kept[c].accepted;
    if (!any_accepted) noir_banks++;
    ir_beats.delete();
    foreach (p.kept[c]) begin
      if (p.kept[c].accepted) begin
        build_entry(p.num, p.mode, p.kept[c].block, p.kept[c].lane, p.kept[c].values, 1'b0);
        accepts_exp++;
      end else if (p.wait_cut && p.kept[c].sent_good) begin
        // good, but the bank no longer waits
        build_entry(p.num, p.mode, p.kept[c].block, p.kept[c].lane, p.kept[c].values, 1'b0);
        rejects_exp++;
      end else if (rnd(2) == 0) begin
        build_entry(p.num, p.mode, p.kept[c].block, p.kept[c].lane, p.kept[c].values, 1'b1);
        rejects_exp++;
        corrupt_sent++;
      end else begin
        noentry_sent++;
      end
      if (!asked_for(p, p.kept[c].block)) begin
        unasked_kept++;
      end else if (any_accepted && (!p.kept[c].accepted || vecs[p.kept[c].vec].failed != 0)) begin
        failed_again_exp++;
      end
    end
  endtask

  task automatic send_section();
    foreach (ir_beats[i]) begin
      rxc_hqr_ir_valid = 1'b1;
      rxc_hqr_ir_entry = ir_beats[i];
      @(negedge clk);
      rxc_hqr_ir_valid = 1'b0;
      if (rnd(5) == 0) repeat (1 + rnd(3)) @(negedge clk);
    end
    // A burst heard carries at least one IRS block, so its done pulse comes at least a block after
    // the last one
    while (cyc - ir_end_cyc < BLOCK_BEATS) @(negedge clk);
    rxc_hqr_ir_end     = 1'b1;
    rxc_hqr_ack_done   = pending_done != 0;
    rxc_hqr_ack_hdr_ok = pending_done != 0;
    if (pending_done != 0) pending_done--;
    ir_end_cyc = cyc;
    @(negedge clk);
    rxc_hqr_ir_end     = 1'b0;
    rxc_hqr_ack_done   = 1'b0;
    rxc_hqr_ack_hdr_ok = 1'b0;
  endtask

  // The planner copies the sections that answer the newest burst some time after they are offered,
  // and late verdicts wait until then. A done pulse that comes before the copy restarts the wait,
  // and a section withdrawn before the copy is waited for again.
  bit          done_q;
  bit          take_owed;
  int unsigned take_count;

  always @(posedge clk) begin
    done_q <= rst_n && rxc_hqr_ack_done;
  end

  always @(negedge clk) begin
    bst_hqr_req_taken = 1'b0;
    if (!rst_n || bst_all_linkdown) begin
      take_owed = 1'b0;
    end else if (done_q) begin
      take_owed  = 1'b1;
      take_count = rnd(40);
    end else if (take_owed && hqr_bst_req_valid) begin
      if (take_count == 0) begin
        bst_hqr_req_taken = 1'b1;
        take_owed = 1'b0;
      end else begin
        take_count--;
      end
    end
  end

  // MONITORS
  int unsigned patch_pct;
  int unsigned verdict_pct;
  bit          linkdown_q;

  always @(negedge clk) begin
    ror_hqr_patch_ready   <= (patch_pct >= 100) || (rnd(100) < patch_pct);
    rxc_hqr_verdict_ready <= (verdict_pct >= 100) || (rnd(100) < verdict_pct);
  end

  always @(posedge clk) begin
    if (rst_n && $isunknown(
            {hqr_rxc_hold_room, hqr_rxc_verdict_valid, hqr_ror_patch_valid, hqr_dec_limit}
        )) begin
      $error("tb_harq_rx: unknown value on a control output at cycle %0d", cyc);
      errors++;
    end
    if (rst_n) begin
      kept_cnt_seen += int'(hqr_csr_cnt[CNT_CW_KEPT]);
      notkept_cnt_seen += int'(hqr_csr_cnt[CNT_CW_NOT_KEPT]);
      accepts_seen += int'(hqr_csr_cnt[CNT_IR_ACCEPTED]);
      rejects_seen += int'(hqr_csr_cnt[CNT_IR_REJECTED]);
      failed_again_seen += int'(hqr_csr_cnt[CNT_CW_FAILED_AGAIN]);
    end

    // Reorder store: XOR the patch into the held payload
    if (rst_n && hqr_ror_patch_valid && ror_hqr_patch_ready) begin
      int key;
      int seq;
      key = int'(hqr_ror_patch_addr.cls) * 65536 + int'(hqr_ror_patch_addr.class_seq);
      if (!seq_of.exists(key) || !live.exists(seq_of[key])) begin
        $error("tb_harq_rx: patch for class %0d class_seq %0d, which is not held, at cycle %0d",
               hqr_ror_patch_addr.cls, hqr_ror_patch_addr.class_seq, cyc);
        errors++;
      end else begin
        seq = seq_of[key];
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (hqr_ror_patch_mask[b]) begin
            int at;
            at = int'(hqr_ror_patch_addr.beat) * BEAT_BYTES + b;
            if (at >= live[seq].store.size()) begin
              $error("tb_harq_rx: patch past the payload of seq %0d at byte %0d", seq, at);
              errors++;
            end else begin
              live[seq].store[at] ^= hqr_ror_patch_xor[8*b+:8];
            end
          end
        end
      end
      patches_seen++;
    end

    // A verdict can be on offer in a link-down cycle, where a take counts for nothing, but the
    // queue is empty in the next cycle
    if (rst_n && linkdown_q && hqr_rxc_verdict_valid) begin
      $error("tb_harq_rx: verdict offered in the cycle after a link-down at cycle %0d", cyc);
      errors++;
    end
    linkdown_q <= rst_n && bst_all_linkdown;

    // Receive check: one verdict per held record
    if (rst_n && hqr_rxc_verdict_valid && rxc_hqr_verdict_ready && !bst_all_linkdown) begin
      int seq;
      seq = int'(hqr_rxc_verdict.seq);
      last_verdict_cyc = cyc;
      if (!live.exists(seq)) begin
        $error("tb_harq_rx: verdict for seq %0d, which is not held, at cycle %0d", seq, cyc);
        errors++;
      end else begin
        live_t l;
        l = live[seq];
        if (int'(hqr_rxc_verdict.cls) != l.cls ||
            int'(hqr_rxc_verdict.class_seq) != l.class_seq) begin
          $error("tb_harq_rx: verdict for seq %0d names class %0d class_seq %0d, expected %0d %0d",
                 seq, hqr_rxc_verdict.cls, hqr_rxc_verdict.class_seq, l.cls, l.class_seq);
          errors++;
        end
        if (hqr_rxc_verdict.deliver != l.deliver) begin
          $error("tb_harq_rx: seq %0d %s, expected %s", seq,
                 hqr_rxc_verdict.deliver ? "recovered" : "released",
                 l.deliver ? "recovered" : "released");
          errors++;
        end
        if (hqr_rxc_verdict.deliver) begin
          foreach (l.sent[i]) begin
            if (l.store[i] !== l.sent[i]) begin
              $error("tb_harq_rx: recovered seq %0d byte %0d is %02h, sent %02h", seq, i,
                     l.store[i], l.sent[i]);
              errors++;
              break;
            end
          end
          delivers_seen++;
        end else begin
          releases_seen++;
        end
        live.delete(seq);
        seq_of.delete(l.cls * 65536 + l.class_seq);
      end
    end
  end

  // HARQ INACTIVE
  // Every output idle and no bank given while the link runs without HARQ
  bit          inactive;
  int unsigned inactive_cycles;

  always @(posedge clk) begin
    if (rst_n && inactive) begin
      inactive_cycles++;
      if (hqr_dec_limit != '0 || hqr_rxc_hold_room || hqr_rxc_verdict_valid ||
          hqr_ror_patch_valid || hqr_csr_cnt != '0) begin
        $error("tb_harq_rx: output active with HARQ inactive at cycle %0d", cyc);
        errors++;
      end
    end
  end

  // RATE AND TRACE
  // The rate is the interval between the first and the last done record of a decoded codeword
  // that the held queue takes, each taken only after its patches reached the reorder model, over
  // the done records taken after the first. A failed decode skips the Chien search, so its done
  // record comes early and is counted only between the two. The first codeword's decode latency
  // and the verdict tail after the last done record are latency, reported apart.
  bit          trace;
  int unsigned first_done_cyc;
  int unsigned last_done_cyc;
  int unsigned dones_taken;
  int unsigned first_done_num;
  int unsigned last_done_num;

  always @(posedge clk) begin
    if (rxc_hqr_ir_end) begin
      first_done_cyc = 0;
      dones_taken = 0;
    end else if (u_dut.u_held.done_take) begin
      dones_taken++;
      if (!u_dut.patch_done_failed) begin
        if (first_done_cyc == 0) begin
          first_done_cyc = cyc;
          first_done_num = dones_taken;
        end
        last_done_cyc = cyc;
        last_done_num = dones_taken;
      end
    end
    if (trace) begin
      if (u_dut.kept_held_feed_start)
        $display("%0d feed start kept=%0d", cyc, last_burst.kept.size());
      if (u_dut.kept_patch_valid && u_dut.patch_kept_ready && u_dut.kept_patch_done)
        $display("%0d kept done failed=%0b", cyc, u_dut.kept_patch_failed);
      if (u_dut.kept_replay_end) $display("%0d replay end", cyc);
      if (u_dut.patch_done_valid && u_dut.done_patch_ready) $display("%0d held done", cyc);
      if (hqr_rxc_verdict_valid && rxc_hqr_verdict_ready) $display("%0d verdict", cyc);
      if (rxc_hqr_ir_end) $display("%0d ir end", cyc);
    end
  end

  // SEQUENCE
  // One burst heard: its start, the IR section for the burst before, its offers and holds
  task automatic run_burst(int num, bit data, int ir_pct, bit cut_wait = 1'b0);
    burst_t b;
    int     limit;
    bit     waiting;
    b.num  = num;
    b.mode = 1 + rnd(3);
    if (rate_mode != 0) b.mode = rate_mode;
    b.wait_cut = cut_wait;
    start_burst(num, b.mode, data, limit);
    if (held_back) begin
      expect_refuse = 1'b1;
      hold_burst(last_burst);
      expect_refuse = 1'b0;
      held_back = 1'b0;
    end
    b.banked = limit != 0;
    if (data && limit != 0) begin
      plan_burst(b, limit);
    end
    waiting = last_valid && last_burst.banked && last_burst.kept.size() != 0;
    if (waiting) begin
      build_section(last_burst);
    end else begin
      ir_beats.delete();
    end
    send_section();
    repeat (12) @(negedge clk);
    if (b.banked) begin
      decide_entries(b, ir_pct);
      fork
        begin
          offer_burst(b);
          dec_hqr_kept_inc = BLK_CW_CNT_W'(b.kept.size() % (1 << BLK_CW_CNT_W));
          dec_hqr_notkept_inc = BLK_CW_CNT_W'(rnd(3));
          kept_inc_sum += b.kept.size();
          notkept_inc_sum += int'(dec_hqr_notkept_inc);
          @(negedge clk);
          dec_hqr_kept_inc = '0;
          dec_hqr_notkept_inc = '0;
        end
      join
      if (late_holds) held_back = 1'b1;
      else hold_burst(b);
    end
    last_burst = b;
    last_valid = 1'b1;
  endtask

  // After the last burst, a burst heard as its header alone: its end pulse ends the last burst's
  // wait for IR, so the IR section of the burst after it serves nothing
  task automatic plain_run();
    end_burst();
    hrx_hqr_hdr_valid = 1'b1;
    hrx_hqr_hdr_ok = 1'b1;
    @(negedge clk);
    hrx_hqr_hdr_valid = 1'b0;
    hrx_hqr_hdr_ok = 1'b0;
    repeat (2) @(negedge clk);
    hrx_hqr_end = 1'b1;
    @(negedge clk);
    hrx_hqr_end = 1'b0;
    pending_done++;
    repeat (2) @(negedge clk);
    ir_beats.delete();
    send_section();
    plain_runs++;
    repeat (12) @(negedge clk);
  endtask

  task automatic wait_drained(string phase);
    int unsigned start;
    start = cyc;
    while (live.size() != 0 && (cyc - start < DRAIN_LIMIT)) begin
      @(negedge clk);
    end
    repeat (50) @(negedge clk);
    if (live.size() != 0) begin
      $error("tb_harq_rx: %s left %0d held records without a verdict", phase, live.size());
      errors++;
      live.delete();
      seq_of.delete();
    end
  endtask

  // A bank with no held record can still be replaying once every record has its verdict, and
  // its replay starts only after the planner took the sections answering the last burst. Wait
  // for the failed-again count to reach the model's, then for a quiet spell in which a count too
  // many would show.
  task automatic wait_replays();
    int unsigned start;
    start = cyc;
    while (failed_again_seen < failed_again_exp && (cyc - start < DRAIN_LIMIT)) begin
      @(negedge clk);
    end
    repeat (500) @(negedge clk);
  endtask

  // The burst open at the link-down still ends, and the receive check gives the done pulses of the
  // bursts ended before it soon after, with the header flag low because HARQ is then inactive
  task automatic link_down();
    end_burst();
    bst_all_linkdown = 1'b1;
    @(negedge clk);
    bst_all_linkdown = 1'b0;
    repeat (2) @(negedge clk);
    while (pending_done != 0) begin
      rxc_hqr_ack_done   = 1'b1;
      rxc_hqr_ack_hdr_ok = 1'b0;
      pending_done--;
      @(negedge clk);
      rxc_hqr_ack_done = 1'b0;
      repeat (2) @(negedge clk);
    end
    flushed_records += live.size();
    live.delete();
    seq_of.delete();
    last_valid = 1'b0;
  endtask

  function automatic int unsigned rate_limit(int mode);
    return (mode == 3) ? RATE_LONG : RATE_SHORT;
  endfunction

  function automatic string mode_name(int mode);
    return (mode == 1) ? "RS(255,249)" : (mode == 2) ? "RS(255,239)" : "RS(255,223)";
  endfunction

  // A burst of whole kept banks in one mode, each codeword with an IR entry so that every one is
  // decoded, then the burst that carries its IR section
  task automatic rate_run(int num, int mode);
    int unsigned kept;
    int unsigned unasked;
    real         per_cw;
    rate_mode   = mode;
    every_entry = 1'b1;
    run_burst(num, 1'b1, 100);
    kept = last_burst.kept.size();
    unasked = 0;
    foreach (last_burst.kept[c]) begin
      if (!asked_for(last_burst, last_burst.kept[c].block)) unasked++;
    end
    run_burst(num + 1, 1'b0, 100);
    rate_mode   = 0;
    every_entry = 1'b0;
    wait_drained("rate run");
    if (first_done_cyc != 0 && last_done_num >= first_done_num + 3) begin
      per_cw = real'(last_done_cyc - first_done_cyc) / real'(last_done_num - first_done_num);
      $display(
          "tb_harq_rx: rate run %s, %0d kept codewords (%0d not asked for), %0.2f cycles per kept codeword over %0d",
          mode_name(mode), kept, unasked, per_cw, last_done_num - first_done_num);
      rate_runs[mode]++;
      if (per_cw > rate_worst[mode]) rate_worst[mode] = per_cw;
      if (last_verdict_cyc - last_done_cyc > tail_worst)
        tail_worst = last_verdict_cyc - last_done_cyc;
    end else begin
      $error("tb_harq_rx: rate run %s not measured (%0d kept codewords)", mode_name(mode), kept);
      errors++;
    end
  endtask

  // A dense bank whose IR section brings no accepted entry, every port ready: its records are
  // released at about one a cycle, however many codewords it kept
  task automatic release_run(int num);
    int unsigned holds;
    int unsigned spent;
    holds = holds_sent;
    run_burst(num, 1'b1, 0);
    holds = holds_sent - holds;
    run_burst(num + 1, 1'b0, 100);
    wait_drained("release run");
    if (holds != 0 && last_verdict_cyc > ir_end_cyc) begin
      spent = last_verdict_cyc - ir_end_cyc;
      noir_runs++;
      if (spent > holds && spent - holds > noir_worst) noir_worst = spent - holds;
    end
  endtask

  initial begin
    string       path;
    int unsigned seed;
    int          num;

    if (!$value$plusargs("VEC=%s", path)) begin
      path = "dv/tests/cases/harq/replay_s1.vec";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("RATE_PATCH_PCT=%d", rate_patch_pct)) begin
      rate_patch_pct = RATE_PATCH_PCT;
    end
    rate_sparse = $test$plusargs("RATE_SPARSE");
    rng_q = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd(2));

    errors = 0;
    cyc = 0;
    next_seq = 1000;
    class_next = '{0, 0, 0, 0};
    patches_seen = 0;
    delivers_seen = 0;
    releases_seen = 0;
    holds_sent = 0;
    holds_refused = 0;
    holds_paired = 0;
    last_hold_cyc = 0;
    flushed_records = 0;
    failed_again_exp = 0;
    failed_again_seen = 0;
    accepts_exp = 0;
    accepts_seen = 0;
    rejects_exp = 0;
    rejects_seen = 0;
    kept_inc_sum = 0;
    kept_cnt_seen = 0;
    notkept_inc_sum = 0;
    notkept_cnt_seen = 0;
    noentry_sent = 0;
    corrupt_sent = 0;
    unasked_kept = 0;
    pending_done = 0;
    open_burst = 1'b0;
    late_holds = 1'b0;
    held_back = 1'b0;
    expect_refuse = 1'b0;
    late_refused = 0;
    plain_runs = 0;
    hrx_hqr_hdr_valid = 1'b0;
    hrx_hqr_hdr_ok = 1'b0;
    hrx_hqr_end = 1'b0;
    hrx_hqr_end_region = 1'b0;
    noir_banks = 0;
    noir_runs = 0;
    noir_worst = 0;
    limit_zero_seen = 0;
    last_verdict_cyc = 0;
    rate_worst = '{0.0, 0.0, 0.0, 0.0};
    tail_worst = 0;
    rate_runs = '{0, 0, 0, 0};
    rate_mode = 0;
    every_entry = 1'b0;
    patch_pct = 100;
    verdict_pct = 100;
    last_valid = 1'b0;
    dense = 1'b0;
    inactive = 1'b0;
    inactive_cycles = 0;
    trace = 1'b0;
    rst_n = 1'b0;
    bst_all_harq = 1'b1;
    bst_all_linkdown = 1'b0;
    hrx_hqr_start = 1'b0;
    hrx_hqr_hdr = '0;
    dec_hqr_valid = 1'b0;
    dec_hqr_cw = '0;
    dec_hqr_kept_inc = '0;
    dec_hqr_notkept_inc = '0;
    rxc_hqr_hold_valid = 1'b0;
    rxc_hqr_hold = '0;
    rxc_hqr_ir_valid = 1'b0;
    rxc_hqr_ir_entry = '0;
    rxc_hqr_ir_end = 1'b0;
    rxc_hqr_ack_done = 1'b0;
    rxc_hqr_ack_hdr_ok = 1'b0;
    rxc_hqr_ack_base = '0;
    rxc_hqr_ack_end = '0;
    rxc_hqr_held_rd_gnt = 1'b0;
    rxc_hqr_held_rd_data = '0;
    bst_hqr_req_rd_en = 1'b0;
    bst_hqr_req_rd_addr = '0;
    enc_valid = 1'b0;
    enc_fields = '0;

    make_crc_table();
    build_maps();
    load_vectors(path);
    $display("tb_harq_rx: %0d codewords from %s, HARQ_KEEP %0d, IRS_DEPTH %0d, seed %0d",
             vecs.size(), path, HARQ_KEEP, IRS_DEPTH, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    num = 200;

    // PHASE 1: SPACED BURSTS, EACH REPLAY RESOLVED BEFORE THE NEXT BURST
    patch_pct = 70;
    verdict_pct = 70;
    for (int i = 0; i < 12; i++) begin
      run_burst(num++, 1'b1, 85);
      run_burst(num++, 1'b0, 85);
      wait_drained("spaced bursts");
    end

    // PHASE 2: BURSTS BACK TO BACK, A FILL BESIDE A REPLAY, STALLS ON BOTH OUTPUTS
    patch_pct   = 40;
    verdict_pct = 40;
    for (int i = 0; i < 30; i++) begin
      run_burst(num++, rnd(6) != 0, 75);
      if (rnd(3) == 0) repeat (rnd(1500)) @(negedge clk);
    end
    run_burst(num++, 1'b0, 100);
    wait_drained("back to back");
    wait_replays();

    // PHASE 2B: BURSTS HEARD AS THEIR HEADER ALONE, AND HOLDS THAT TRAIL THE NEXT START
    patch_pct   = 70;
    verdict_pct = 70;
    for (int i = 0; i < 4; i++) begin
      run_burst(num++, 1'b1, 100, 1'b1);
      plain_run();
      run_burst(num++, 1'b1, 85);
      run_burst(num++, 1'b0, 100);
      wait_drained("header-only bursts");
    end
    for (int i = 0; i < 4; i++) begin
      late_holds = 1'b1;
      run_burst(num++, 1'b1, 85);
      late_holds = 1'b0;
      run_burst(num++, 1'b1, 85);
      run_burst(num++, 1'b0, 100);
      wait_drained("late holds");
    end
    wait_replays();

    if (failed_again_seen != failed_again_exp) begin
      $error("tb_harq_rx: %0d codewords failed again, expected %0d", failed_again_seen,
             failed_again_exp);
      errors++;
    end

    // PHASE 3: LINK-DOWN DURING A REPLAY
    patch_pct   = 30;
    verdict_pct = 30;
    for (int r = 0; r < 3; r++) begin
      run_burst(num++, 1'b1, 100);
      run_burst(num++, 1'b1, 100);
      repeat (20 + rnd(200)) @(negedge clk);
      link_down();
      repeat (3000) @(negedge clk);
      if (hqr_rxc_verdict_valid !== 1'b0 || hqr_ror_patch_valid !== 1'b0 ||
          hqr_dec_limit !== '0) begin
        $error("tb_harq_rx: verdict, patch or limit left after link-down");
        errors++;
      end
    end
    // Replays cut by a link-down count only their codewords done before it
    failed_again_exp = failed_again_seen;
    patch_pct = 100;
    verdict_pct = 100;
    for (int i = 0; i < 6; i++) begin
      run_burst(num++, 1'b1, 85);
    end
    run_burst(num++, 1'b0, 100);
    wait_drained("after link-down");

    // PHASE 4: RATE OF EACH MODE, THE PATCH PORT SHARED WITH THE RECEIVE STREAM
    dense = 1'b1;
    trace = $test$plusargs("TRACE");
    patch_pct = rate_patch_pct;
    for (int i = 0; i < RATE_RUNS; i++) begin
      for (int mode = 1; mode <= 3; mode++) begin
        rate_run(num, mode);
        num += 2;
      end
    end
    patch_pct = 100;

    // PHASE 4B: BANKS WITHOUT IR, EVERY PORT READY
    for (int i = 0; i < 4; i++) begin
      release_run(num);
      num += 2;
    end
    wait_replays();

    // PHASE 5: HARQ INACTIVE, THEN ACTIVE AGAIN
    dense = 1'b0;
    bst_all_harq = 1'b0;
    repeat (2) @(negedge clk);
    inactive = 1'b1;
    for (int i = 0; i < 4; i++) begin
      run_burst(num++, 1'b1, 100);
      repeat (100) @(negedge clk);
    end
    inactive = 1'b0;
    bst_all_harq = 1'b1;
    for (int i = 0; i < 4; i++) begin
      run_burst(num++, 1'b1, 85);
    end
    run_burst(num++, 1'b0, 100);
    wait_drained("after HARQ inactive");

    $display(
        "tb_harq_rx: %0d holds (%0d in consecutive cycles, %0d refused for room), %0d recovered, %0d released, %0d flushed, %0d patches",
        holds_sent, holds_paired, holds_refused, delivers_seen, releases_seen, flushed_records,
        patches_seen);
    $display(
        "tb_harq_rx: IR entries accepted %0d (expected %0d), rejected %0d (expected %0d), %0d codewords without an entry",
        accepts_seen, accepts_exp, rejects_seen, rejects_exp, noentry_sent);
    $display("tb_harq_rx: failed again %0d (expected %0d), kept %0d of %0d, not kept %0d of %0d",
             failed_again_seen, failed_again_exp, kept_cnt_seen, kept_inc_sum, notkept_cnt_seen,
             notkept_inc_sum);
    for (int mode = 1; mode <= 3; mode++) begin
      $display(
          "tb_harq_rx: worst replay %s %0.2f cycles per kept codeword over %0d rate runs (limit %0d, patch port ready %0d %%)",
          mode_name(mode), rate_worst[mode], rate_runs[mode], rate_limit(mode), rate_patch_pct);
    end
    $display("tb_harq_rx: verdict tail up to %0d cycles", tail_worst);
    $display("tb_harq_rx: %0d bursts heard as their header alone, %0d late holds refused",
             plain_runs, late_refused);
    $display(
        "tb_harq_rx: %0d kept codewords under no held fragment, %0d banks without an accepted entry, release of such a bank at most %0d cycles over one a record (limit %0d, %0d runs)",
        unasked_kept, noir_banks, noir_worst, RELEASE_SLACK, noir_runs);
    if (noir_runs == 0 || noir_worst > RELEASE_SLACK) begin
      $error("tb_harq_rx: bank without IR not released at one record a cycle");
      errors++;
    end
    if (failed_again_seen != failed_again_exp) begin
      $error("tb_harq_rx: failed-again counter differs from the model");
      errors++;
    end
    if (accepts_seen != accepts_exp || rejects_seen != rejects_exp) begin
      $error("tb_harq_rx: IR entry counters differ from the model");
      errors++;
    end
    if (kept_cnt_seen != kept_inc_sum || notkept_cnt_seen != notkept_inc_sum) begin
      $error("tb_harq_rx: kept counters differ from the offers and the decoder's increments");
      errors++;
    end
    for (int mode = 1; mode <= 3; mode++) begin
      if (rate_runs[mode] != RATE_RUNS || rate_worst[mode] > real'(rate_limit(mode))) begin
        $error("tb_harq_rx: replay rate of %s not met or not measured", mode_name(mode));
        errors++;
      end
    end
    if (inactive_cycles == 0) begin
      $error("tb_harq_rx: HARQ inactive never run");
      errors++;
    end
    if (delivers_seen == 0 || releases_seen == 0 || patches_seen == 0 || flushed_records == 0 ||
        noentry_sent == 0 || corrupt_sent == 0 || unasked_kept == 0 || noir_banks == 0 ||
        plain_runs == 0 || late_refused == 0 || holds_paired == 0) begin
      $error("tb_harq_rx: a case was never exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_harq_rx: FAILED with %0d errors", errors);
    end
    $display("tb_harq_rx: PASSED (seed %0d, %0d cycles)", seed, cyc);
    $finish;
  end

endmodule
