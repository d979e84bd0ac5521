module tb_harq_kept;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 65536;
  parameter int unsigned IRS_DEPTH = 8;

  localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned WATCHDOG = 3000000;
  localparam int unsigned DRAIN_LIMIT = 200000;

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
      $fatal(1, "tb_harq_kept: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                             ctl_hqr_en;
  logic                             ctl_hqr_linkdown;
  logic                             hdr_hqr_start;
  logic                             hdr_hqr_data;
  logic      [     BURST_NUM_W-1:0] hdr_hqr_burst_num;
  fec_mode_e                        hdr_hqr_mode;
  logic                             hld_hqr_span_valid;
  logic      [      BYTE_CNT_W-1:0] hld_hqr_span_offset;
  logic      [           LEN_W-1:0] hld_hqr_span_len_m1;
  logic                             hdr_hqr_hdr_valid;
  logic                             hdr_hqr_hdr_ok;
  logic                             hdr_hqr_end;
  logic                             hdr_hqr_end_region;
  logic      [      KEEP_CNT_W-1:0] hqr_dec_limit;
  logic                             dec_hqr_valid;
  keep_cw_t                         dec_hqr_cw;
  logic                             rxc_hqr_ir_valid;
  logic      [IR_ENTRY_BYTES*8-1:0] rxc_hqr_ir_entry;
  logic                             rxc_hqr_ir_end;
  logic                             hqr_cnt_ir_accept;
  logic                             hqr_cnt_cw_kept;
  logic                             hqr_cnt_ir_reject;
  logic                             hqr_ptc_valid;
  logic                             ptc_hqr_ready;
  logic                             hqr_ptc_done;
  logic                             hqr_ptc_failed;
  logic      [       IRS_BLK_W-1:0] hqr_ptc_block;
  logic      [      LANE_IDX_W-1:0] hqr_ptc_lane;
  logic      [                 7:0] hqr_ptc_slot;
  logic      [                 7:0] hqr_ptc_value;
  logic                             hqr_ptc_replay_end;
  logic      [     BURST_NUM_W-1:0] hqr_ptc_replay_burst_num;

  bnh_harq_kept #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_hqr_en              (ctl_hqr_en),
      .ctl_hqr_linkdown        (ctl_hqr_linkdown),
      .hdr_hqr_start           (hdr_hqr_start),
      .hdr_hqr_data            (hdr_hqr_data),
      .hdr_hqr_burst_num       (hdr_hqr_burst_num),
      .hdr_hqr_mode            (hdr_hqr_mode),
      .hdr_hqr_hdr_valid       (hdr_hqr_hdr_valid),
      .hdr_hqr_hdr_ok          (hdr_hqr_hdr_ok),
      .hdr_hqr_end             (hdr_hqr_end),
      .hdr_hqr_end_region      (hdr_hqr_end_region),
      .hqr_dec_limit           (hqr_dec_limit),
      .dec_hqr_valid           (dec_hqr_valid),
      .dec_hqr_cw              (dec_hqr_cw),
      .hqr_cnt_cw_kept         (hqr_cnt_cw_kept),
      .hld_hqr_span_valid      (hld_hqr_span_valid),
      .hld_hqr_span_bank       (u_dut.fill_bank),
      .hld_hqr_span_offset     (hld_hqr_span_offset),
      .hld_hqr_span_len_m1     (hld_hqr_span_len_m1),
      .rxc_hqr_ir_valid        (rxc_hqr_ir_valid),
      .rxc_hqr_ir_entry        (rxc_hqr_ir_entry),
      .rxc_hqr_ir_end          (rxc_hqr_ir_end),
      .hqr_cnt_ir_accept       (hqr_cnt_ir_accept),
      .hqr_cnt_ir_reject       (hqr_cnt_ir_reject),
      .hqr_ptc_valid           (hqr_ptc_valid),
      .ptc_hqr_ready           (ptc_hqr_ready),
      .hqr_ptc_done            (hqr_ptc_done),
      .hqr_ptc_failed          (hqr_ptc_failed),
      .hqr_ptc_block           (hqr_ptc_block),
      .hqr_ptc_lane            (hqr_ptc_lane),
      .hqr_ptc_slot            (hqr_ptc_slot),
      .hqr_ptc_value           (hqr_ptc_value),
      .hqr_ptc_mode            (),
      .hqr_ptc_replay_end      (hqr_ptc_replay_end),
      .hqr_ptc_replay_burst_num(hqr_ptc_replay_burst_num),
      .hqr_hld_alloc_valid     (),
      .hqr_hld_alloc_bank      (),
      .hqr_hld_feed_start      (),
      .hqr_hld_feed_bank       (),
      .hqr_hld_feed_none       (),
      .hld_hqr_feed_hold       (1'b0)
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

  task automatic encode(input ir_field_t field, output logic [CODE_BLOCK_W-1:0] block);
    enc_fields = HDR_FIELD_W'(field);
    enc_valid  = 1'b1;
    @(negedge clk);
    enc_valid = 1'b0;
    if (!enc_out_valid) begin
      $fatal(1, "tb_harq_kept: encoder gave no block");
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

  // VECTORS
  typedef struct {
    string                        kind;
    int                           mode;
    int                           suspect;
    int                           failed;
    int                           nfix;
    int                           fix_off;
    logic [HARQ_SYN_MAX-1:0][7:0] syn;
    logic [SUSPECT_T-1:0][7:0]    fix_pos;
    logic [SUSPECT_T-1:0][7:0]    fix_val;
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
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_harq_kept: cannot open %s", path);
    end
    got = $fgets(word, fd);
    got = $fscanf(fd, "%s %d", word, count);
    if (got != 2 || word != "codewords") begin
      $fatal(1, "tb_harq_kept: bad vector file header in %s", path);
    end
    for (int n = 0; n < count; n++) begin
      vec_t v;
      int p0, p1, p2, x0, x1, x2;
      got = $fscanf(
          fd,
          "%s %s %d %d %d %d %d %d",
          word,
          v.kind,
          v.mode,
          block,
          lane,
          v.suspect,
          v.failed,
          v.nfix
      );
      if (got != 8 || word != "cw") begin
        $fatal(1, "tb_harq_kept: bad codeword line %0d in %s", n, path);
      end
      got = $fscanf(fd, "%s %h", word, v.syn);
      if (got != 2 || word != "syn") begin
        $fatal(1, "tb_harq_kept: bad syndrome line of codeword %0d", n);
      end
      got = $fscanf(fd, "%s %h %h %h %h %h %h", word, p0, x0, p1, x1, p2, x2);
      if (got != 7 || word != "fix") begin
        $fatal(1, "tb_harq_kept: bad first correction of codeword %0d", n);
      end
      v.fix_pos = {8'(p2), 8'(p1), 8'(p0)};
      v.fix_val = {8'(x2), 8'(x1), 8'(x0)};
      v.fix_off = v_slot.size();
      for (int i = 0; i < v.nfix; i++) begin
        int s, x;
        if ($fscanf(fd, "%h %h", s, x) != 2) begin
          $fatal(1, "tb_harq_kept: short correction list of codeword %0d", n);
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

  function automatic int block_bytes(int mode);
    return IRS_DEPTH * ((mode == 1) ? 249 : (mode == 2) ? 239 : 223);
  endfunction

  // BURST MODEL
  // A kept codeword of a burst, with the IR values split off its syndromes
  typedef struct {
    int                        block;
    int                        lane;
    int                        vec;
    logic [IR_VALUES-1:0][7:0] values;
    bit                        accepted;
  } kept_t;

  // A held fragment as the held queue passes it on: payload offset and length
  typedef struct {
    int offset;
    int len_m1;
  } span_t;

  typedef struct {
    int    num;
    int    mode;
    bit    banked;  // given a bank at its start
    kept_t kept[$];
    span_t spans[$];
  } burst_t;

  burst_t last_burst;
  bit     last_valid;

  // EXPECTED OUTPUT AND MONITOR
  typedef struct {
    bit done;
    bit failed;
    int slot;
    int value;
    int block;
    int lane;
    int vec;
  } exp_t;

  exp_t exp_q[$];
  int exp_end_q[$];
  int owner_q[$];  // bursts that hold a bank, oldest first
  int limit_exp;
  int unsigned accepts_seen;
  int unsigned offers_sent;  // offers to a filling bank outside a link-down
  int unsigned kept_seen;
  int unsigned linkdown_offers;
  int unsigned rejects_seen;
  int unsigned accepts_exp;
  int unsigned rejects_exp;
  int unsigned fixes_checked;
  int unsigned dones_checked;
  int unsigned noentry_checked;
  int unsigned replays_seen;
  int unsigned limit_zero_seen;
  int unsigned dup_sent;
  int unsigned corrupt_sent;
  int unsigned skips_exp;  // kept codewords under no held fragment
  int unsigned none_banks;  // banks that got no entry

  // A codeword is replayed when a held fragment lies over its block, from the first payload byte
  // to the last byte of the CRC field. A bank that got no entry at all replays nothing.
  function automatic bit under_hold(burst_t b, int block);
    foreach (b.spans[i]) begin
      int first;
      int last;
      first = b.spans[i].offset;
      last  = first + 4 * (b.spans[i].len_m1 / 4) + 7;
      if (first / block_bytes(b.mode) <= block && block <= last / block_bytes(b.mode)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic expect_burst(burst_t b);
    bit any_accepted;
    any_accepted = 1'b0;
    foreach (b.kept[k]) any_accepted |= b.kept[k].accepted;
    if (!any_accepted) begin
      none_banks++;
      exp_end_q.push_back(b.num);
      return;
    end
    foreach (b.kept[k]) begin
      exp_t e;
      vec_t v;
      if (!under_hold(b, b.kept[k].block)) begin
        skips_exp++;
        continue;
      end
      v = vecs[b.kept[k].vec];
      e.block = b.kept[k].block;
      e.lane = b.kept[k].lane;
      e.vec = b.kept[k].vec;
      if (b.kept[k].accepted) begin
        e.done   = 1'b0;
        e.failed = 1'b0;
        for (int i = 0; i < v.nfix; i++) begin
          e.slot  = v_slot[v.fix_off+i];
          e.value = v_val[v.fix_off+i];
          exp_q.push_back(e);
        end
        e.failed = v.failed != 0;
      end else begin
        e.failed = 1'b1;
        e.vec = -1;
      end
      e.done  = 1'b1;
      e.slot  = 0;
      e.value = 0;
      exp_q.push_back(e);
    end
    exp_end_q.push_back(b.num);
  endtask

  always @(posedge clk) begin
    if (rst_n && $isunknown(
            {hqr_cnt_ir_accept, hqr_cnt_ir_reject, hqr_ptc_valid, hqr_ptc_replay_end, hqr_dec_limit}
        )) begin
      $error("tb_harq_kept: unknown value on a control output at cycle %0d", cyc);
      errors++;
    end
    if (rst_n) begin
      kept_seen += hqr_cnt_cw_kept ? 1 : 0;
    end
    if (rst_n && !ctl_hqr_linkdown) begin
      accepts_seen += hqr_cnt_ir_accept ? 1 : 0;
      rejects_seen += hqr_cnt_ir_reject ? 1 : 0;
    end
    if (rst_n && hqr_ptc_valid && ptc_hqr_ready) begin
      if (exp_q.size() == 0) begin
        $error("tb_harq_kept: unexpected output at cycle %0d", cyc);
        errors++;
      end else begin
        exp_t e;
        bit   bad;
        e = exp_q.pop_front();
        bad = hqr_ptc_done !== e.done || hqr_ptc_block !== IRS_BLK_W'(e.block) ||
            hqr_ptc_lane !== LANE_IDX_W'(e.lane);
        if (e.done) begin
          bad = bad || hqr_ptc_failed !== e.failed;
        end else begin
          bad = bad || hqr_ptc_slot !== 8'(e.slot) || hqr_ptc_value !== 8'(e.value);
        end
        if (bad) begin
          $error(
              "tb_harq_kept: codeword %0d: got done %0b failed %0b slot %0d value %02h block %0d lane %0d, expected done %0b failed %0b slot %0d value %02h block %0d lane %0d",
              e.vec, hqr_ptc_done, hqr_ptc_failed, hqr_ptc_slot, hqr_ptc_value, hqr_ptc_block,
              hqr_ptc_lane, e.done, e.failed, e.slot, e.value, e.block, e.lane);
          errors++;
        end
        if (e.done) begin
          dones_checked++;
          noentry_checked += (e.vec < 0) ? 1 : 0;
        end else begin
          fixes_checked++;
        end
      end
    end
    // Bank ownership: an end frees a bank before a start in the same edge can see it
    if (rst_n && hqr_ptc_replay_end) begin
      if (exp_end_q.size() == 0 || exp_end_q[0] != int'(hqr_ptc_replay_burst_num)) begin
        $error("tb_harq_kept: replay end of burst %0d unexpected at cycle %0d",
               hqr_ptc_replay_burst_num, cyc);
        errors++;
      end else begin
        void'(exp_end_q.pop_front());
      end
      replays_seen++;
      foreach (owner_q[i]) begin
        if (owner_q[i] == int'(hqr_ptc_replay_burst_num)) begin
          owner_q.delete(i);
          break;
        end
      end
    end
    if (rst_n && hdr_hqr_start) begin
      limit_exp = (hdr_hqr_data && ctl_hqr_en && owner_q.size() < 2) ? HARQ_KEEP : 0;
    end
  end

  // OUTPUT READY
  int unsigned ready_pct;

  always @(negedge clk) begin
    ptc_hqr_ready <= (ready_pct >= 100) || (rnd(100) < ready_pct);
  end

  // DRIVERS
  task automatic start_burst(int num, int mode, bit data, output int limit);
    // The previous burst gives up an empty bank at this start
    if (last_valid && last_burst.banked && last_burst.kept.size() == 0) begin
      foreach (owner_q[i]) begin
        if (owner_q[i] == last_burst.num) begin
          owner_q.delete(i);
          break;
        end
      end
    end
    hdr_hqr_start = 1'b1;
    hdr_hqr_data = data;
    hdr_hqr_burst_num = BURST_NUM_W'(num);
    hdr_hqr_mode = fec_mode_e'(mode);
    @(negedge clk);
    hdr_hqr_start = 1'b0;
    limit = int'(hqr_dec_limit);
    if (limit != limit_exp) begin
      $error("tb_harq_kept: burst %0d limit %0d, expected %0d (%0d banks held)", num, limit,
             limit_exp, owner_q.size());
      errors++;
      limit = 0;
    end
    if (limit != 0) begin
      owner_q.push_back(num);
    end else begin
      limit_zero_seen += data ? 1 : 0;
    end
  endtask

  // Kept codewords of a burst: whole blocks of lanes, in block order, up to the limit
  bit force_keep;  // keep at least one block

  task automatic plan_burst(ref burst_t b, input int limit);
    int block;
    b.kept.delete();
    block = rnd(40);
    while (limit != 0 && ((force_keep && b.kept.size() == 0) || rnd(
        8
    ) != 0)) begin
      int lanes[$];
      for (int l = 0; l < IRS_DEPTH; l++) begin
        if (rnd(3) == 0) lanes.push_back(l);
      end
      if (lanes.size() == 0) lanes.push_back(rnd(IRS_DEPTH));
      if (b.kept.size() + lanes.size() > limit) break;
      foreach (lanes[i]) begin
        kept_t k;
        k.block = block;
        k.lane  = lanes[i];
        k.vec   = mode_vecs[b.mode][rnd(mode_vecs[b.mode].size())];
        for (int j = 0; j < IR_VALUES; j++) k.values[j] = 8'(rnd(256));
        k.accepted = 1'b0;
        b.kept.push_back(k);
      end
      block += 1 + rnd(200);
      if (block >= (1 << IRS_BLK_W)) break;
    end
  endtask

  // Held fragments of a burst in region order: most kept blocks get one inside the block, some a
  // fragment that straddles into the next block, and some none
  task automatic plan_spans(ref burst_t b);
    int size;
    int done_to;
    size = block_bytes(b.mode);
    b.spans.delete();
    done_to = -1;
    foreach (b.kept[k]) begin
      int    r;
      span_t sp;
      if (k != 0 && b.kept[k].block == b.kept[k-1].block) continue;
      r = rnd(8);
      if (r < 2) continue;
      sp.len_m1 = rnd(200);
      if (r == 2) begin
        sp.offset = (b.kept[k].block + 1) * size - 8 - rnd(100);
        sp.len_m1 = 150 + rnd(1000);
      end else begin
        sp.offset = b.kept[k].block * size + rnd(size - 220);
      end
      // a region holds at most 2^BYTE_CNT_W bytes, fewer than the block numbers drawn here
      if (sp.offset <= done_to || sp.offset + sp.len_m1 + 8 >= (1 << BYTE_CNT_W)) continue;
      done_to = sp.offset + 4 * (sp.len_m1 / 4) + 7;
      b.spans.push_back(sp);
    end
  endtask

  task automatic send_spans(burst_t b);
    foreach (b.spans[i]) begin
      hld_hqr_span_valid  = (u_dut.bank_state_q[0] == 3'd1) || (u_dut.bank_state_q[1] == 3'd1);
      hld_hqr_span_offset = BYTE_CNT_W'(b.spans[i].offset);
      hld_hqr_span_len_m1 = LEN_W'(b.spans[i].len_m1);
      @(negedge clk);
      hld_hqr_span_valid = 1'b0;
      repeat (1 + rnd(3)) @(negedge clk);
    end
  endtask

  task automatic offer_burst(burst_t b);
    foreach (b.kept[k]) begin
      keep_cw_t cw;
      vec_t     v;
      v = vecs[b.kept[k].vec];
      cw.syn = v.syn;
      for (int j = 0; j < IR_VALUES; j++) begin
        cw.syn[two_t(v.mode)+j] = cw.syn[two_t(v.mode)+j] ^ b.kept[k].values[j];
      end
      cw.fix_pos = v.fix_pos;
      cw.fix_val = v.fix_val;
      cw.suspect = v.suspect != 0;
      cw.mode = fec_mode_e'(v.mode);
      cw.block = IRS_BLK_W'(b.kept[k].block);
      cw.lane = LANE_IDX_W'(b.kept[k].lane);
      dec_hqr_valid = 1'b1;
      dec_hqr_cw = cw;
      offers_sent++;
      @(negedge clk);
      dec_hqr_valid = 1'b0;
      if (rnd(4) == 0) repeat (rnd(5)) @(negedge clk);
    end
  endtask

  // One IR entry: both code blocks, with the faults of its kind
  typedef enum {
    IR_GOOD,
    IR_LIGHT,  // three bit errors in one Golay word, corrected
    IR_CORRUPT,  // four bit errors in one Golay word
    IR_WRONG_BURST,
    IR_SWAPPED,
    IR_WRONG_MODE,
    IR_NOT_KEPT
  } ir_kind_e;

  logic [IR_ENTRY_BYTES*8-1:0] ir_beats[$];

  task automatic build_entry(int num, int mode, int block, int lane,
                             logic [IR_VALUES-1:0][7:0] values, ir_kind_e kind);
    ir_field_t                    f [2];
    logic      [CODE_BLOCK_W-1:0] cb[2];
    int                           w;
    for (int h = 0; h < 2; h++) begin
      f[h].spare = '0;
      for (int i = 0; i < IR_HALF_VALUES; i++) f[h].values[i] = values[8*h+i];
      f[h].mode = fec_mode_e'(mode);
      f[h].lane = LANE_IDX_W'(lane);
      f[h].block = IRS_BLK_W'(block);
      f[h].burst_num = BURST_NUM_W'(num);
      f[h].half = 1'(h);
    end
    if (kind == IR_WRONG_BURST) begin
      f[0].burst_num = BURST_NUM_W'(num + 1 + rnd(3));
      f[1].burst_num = f[0].burst_num;
    end
    if (kind == IR_WRONG_MODE) begin
      f[0].mode = fec_mode_e'((mode % 3) + 1);
      f[1].mode = f[0].mode;
    end
    encode(f[0], cb[0]);
    encode(f[1], cb[1]);
    if (kind == IR_SWAPPED) begin
      logic [CODE_BLOCK_W-1:0] t;
      t = cb[0];
      cb[0] = cb[1];
      cb[1] = t;
    end
    w = rnd(GOLAY_WORDS);
    if (kind == IR_LIGHT) begin
      for (int j = 0; j < 3; j++) cb[j%2][GOLAY_WORDS*(3*j+1)+w] ^= 1'b1;
      cb[1][GOLAY_WORDS*7+w] ^= 1'b1;
    end
    if (kind == IR_CORRUPT) begin
      int h;
      h = rnd(2);
      for (int j = 0; j < 4; j++) cb[h][GOLAY_WORDS*(5*j+2)+w] ^= 1'b1;
      corrupt_sent++;
    end
    ir_beats.push_back({cb[1], cb[0]});
  endtask

  // IR section for burst p, in request order; the model marks what must be accepted
  task automatic build_section(ref burst_t p, input bit waiting);
    ir_beats.delete();
    foreach (p.kept[k]) begin
      int       r;
      ir_kind_e kind;
      r = rnd(100);
      kind = (r < 55) ? IR_GOOD : (r < 65) ? IR_LIGHT : (r < 75) ? IR_CORRUPT :
          (r < 80) ? IR_WRONG_BURST : (r < 85) ? IR_SWAPPED : (r < 90) ? IR_WRONG_MODE :
          IR_NOT_KEPT;
      if (kind == IR_NOT_KEPT) begin
        // a lane of the block that was not kept, or a block that was not
        int lane;
        lane = rnd(IRS_DEPTH);
        for (int q = 0; q < p.kept.size(); q++) begin
          if (p.kept[q].block == p.kept[k].block && p.kept[q].lane == lane) lane = -1;
        end
        if (lane < 0) begin
          build_entry(p.num, p.mode, 4000 + rnd(96), 0, p.kept[k].values, kind);
        end else begin
          build_entry(p.num, p.mode, p.kept[k].block, lane, p.kept[k].values, kind);
        end
        rejects_exp++;
        continue;  // and the codeword itself gets no entry
      end
      build_entry(p.num, p.mode, p.kept[k].block, p.kept[k].lane, p.kept[k].values, kind);
      if ((kind == IR_GOOD || kind == IR_LIGHT) && waiting && !p.kept[k].accepted) begin
        p.kept[k].accepted = 1'b1;
        accepts_exp++;
      end else begin
        rejects_exp++;
      end
      // duplicates, right behind or one later
      if ((kind == IR_GOOD || kind == IR_LIGHT) && rnd(8) == 0) begin
        build_entry(p.num, p.mode, p.kept[k].block, p.kept[k].lane, p.kept[k].values, IR_GOOD);
        rejects_exp++;
        dup_sent++;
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
    rxc_hqr_ir_end = 1'b1;
    @(negedge clk);
    rxc_hqr_ir_end = 1'b0;
  endtask

  // One burst heard: its start, the IR section for the burst before, and its own offers
  // A burst cut off by the next header before its IR section reached the kept store: its section
  // and end pulse come only after the next burst's start, right before that burst's own
  logic        [IR_ENTRY_BYTES*8-1:0] late_beats       [$];
  bit                                 late_section;
  int unsigned                        cut_runs;
  int unsigned                        both_wait_cycles;

  always @(posedge clk) begin
    if (rst_n && (u_dut.bank_state_q[0] == 3'd2) && (u_dut.bank_state_q[1] == 3'd2)) begin
      both_wait_cycles++;
    end
  end

  task automatic send_late_then_own();
    logic [IR_ENTRY_BYTES*8-1:0] own[$];
    if (late_section) begin
      own = ir_beats;
      ir_beats = late_beats;
      send_section();
      ir_beats = own;
      late_section = 1'b0;
    end
    send_section();
  endtask

  task automatic run_burst(int num, bit data, int ir_pct, bit cut = 1'b0);
    burst_t b;
    int     limit;
    bit     waiting;
    b.num  = num;
    b.mode = 1 + rnd(3);
    start_burst(num, b.mode, data, limit);
    b.banked = limit != 0;
    if (data && limit != 0) begin
      plan_burst(b, limit);
      plan_spans(b);
    end
    // the burst before waits for this section when it kept something
    waiting = last_valid && last_burst.banked && last_burst.kept.size() != 0;
    if (last_valid && rnd(100) < ir_pct) begin
      build_section(last_burst, waiting);
    end else begin
      ir_beats.delete();
    end
    if (waiting) begin
      expect_burst(last_burst);
    end
    if (cut) begin
      late_beats   = ir_beats;
      late_section = 1'b1;
      cut_runs++;
      offer_burst(b);
      send_spans(b);
    end else begin
      fork
        send_late_then_own();
        begin
          offer_burst(b);
          send_spans(b);
        end
      join
    end
    last_burst = b;
    last_valid = 1'b1;
    // the end of the IR section reaches the banks through the entry pipeline
    repeat (12) @(negedge clk);
  endtask

  task automatic wait_drained(string phase);
    int unsigned start;
    start = cyc;
    while ((exp_q.size() != 0 || exp_end_q.size() != 0) && (cyc - start < DRAIN_LIMIT)) begin
      @(negedge clk);
    end
    repeat (100) @(negedge clk);
    if (exp_q.size() != 0 || exp_end_q.size() != 0) begin
      $error("tb_harq_kept: %s left %0d outputs and %0d replay ends unseen", phase, exp_q.size(),
             exp_end_q.size());
      errors++;
      exp_q.delete();
      exp_end_q.delete();
    end
  endtask

  // An offer in the link-down cycle is dropped and not counted as kept
  task automatic link_down();
    ctl_hqr_linkdown = 1'b1;
    if (rnd(2) == 0) begin
      dec_hqr_valid = 1'b1;
      linkdown_offers++;
    end
    @(negedge clk);
    ctl_hqr_linkdown = 1'b0;
    dec_hqr_valid = 1'b0;
    exp_q.delete();
    exp_end_q.delete();
    owner_q.delete();
    last_valid = 1'b0;
  endtask

  // TEST SEQUENCE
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
    rng_q = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    void'(rnd(2));

    errors = 0;
    cyc = 0;
    accepts_seen = 0;
    offers_sent = 0;
    kept_seen = 0;
    linkdown_offers = 0;
    rejects_seen = 0;
    accepts_exp = 0;
    rejects_exp = 0;
    fixes_checked = 0;
    dones_checked = 0;
    noentry_checked = 0;
    replays_seen = 0;
    limit_zero_seen = 0;
    dup_sent = 0;
    corrupt_sent = 0;
    ready_pct = 100;
    last_valid = 1'b0;
    rst_n = 1'b0;
    ctl_hqr_en = 1'b1;
    ctl_hqr_linkdown = 1'b0;
    hdr_hqr_start = 1'b0;
    hdr_hqr_data = 1'b0;
    hdr_hqr_burst_num = '0;
    hdr_hqr_mode = MODE_RS223;
    hld_hqr_span_valid = 1'b0;
    hdr_hqr_hdr_valid = 1'b0;
    hdr_hqr_hdr_ok = 1'b0;
    hdr_hqr_end = 1'b0;
    hdr_hqr_end_region = 1'b0;
    hld_hqr_span_offset = '0;
    hld_hqr_span_len_m1 = '0;
    skips_exp = 0;
    none_banks = 0;
    late_section = 1'b0;
    force_keep = 1'b0;
    cut_runs = 0;
    both_wait_cycles = 0;
    dec_hqr_valid = 1'b0;
    dec_hqr_cw = '0;
    rxc_hqr_ir_valid = 1'b0;
    rxc_hqr_ir_entry = '0;
    rxc_hqr_ir_end = 1'b0;
    enc_valid = 1'b0;
    enc_fields = '0;

    load_vectors(path);
    $display("tb_harq_kept: %0d codewords from %s, HARQ_KEEP %0d, IRS_DEPTH %0d, seed %0d",
             vecs.size(), path, HARQ_KEEP, IRS_DEPTH, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    num = 100;

    // PHASE 1: SPACED BURSTS, EVERY REPLAY DONE BEFORE THE NEXT START
    ready_pct = 70;
    for (int i = 0; i < 12; i++) begin
      run_burst(num++, 1'b1, 85);
      wait_drained("spaced bursts");
    end

    // PHASE 2: BURSTS BACK TO BACK, BOTH BANKS BUSY AT TIMES, OUTPUT STALLS
    ready_pct = 40;
    for (int i = 0; i < 30; i++) begin
      run_burst(num++, rnd(6) != 0, 85);
      if (rnd(3) == 0) repeat (rnd(1500)) @(negedge clk);
    end
    run_burst(num++, 1'b0, 100);
    wait_drained("back to back");

    // PHASE 2B: BURSTS CUT OFF BEFORE THEIR IR SECTION WAS IN, SO BOTH BANKS WAIT
    ready_pct  = 70;
    force_keep = 1'b1;
    for (int i = 0; i < 10; i++) begin
      run_burst(num++, 1'b1, 85);
      run_burst(num++, 1'b1, 85, 1'b1);
      run_burst(num++, 1'b1, 85);
      run_burst(num++, 1'b0, 100);
      wait_drained("cut bursts");
    end
    force_keep = 1'b0;

    // PHASE 3: LINK-DOWN DURING A REPLAY, THEN HARQ INACTIVE, THEN ACTIVE AGAIN
    ready_pct  = 30;
    for (int r = 0; r < 3; r++) begin
      run_burst(num++, 1'b1, 100);
      run_burst(num++, 1'b1, 100);
      repeat (50 + rnd(400)) @(negedge clk);
      link_down();
      repeat (5) @(negedge clk);
      if (hqr_ptc_valid !== 1'b0 || hqr_dec_limit !== '0) begin
        $error("tb_harq_kept: output or limit left after link-down");
        errors++;
      end
      repeat (3000) @(negedge clk);
    end
    ctl_hqr_en = 1'b0;
    for (int i = 0; i < 3; i++) begin
      run_burst(num++, 1'b1, 50);
    end
    ctl_hqr_en = 1'b1;
    ready_pct  = 100;
    for (int i = 0; i < 8; i++) begin
      run_burst(num++, 1'b1, 85);
    end
    run_burst(num++, 1'b0, 100);
    wait_drained("after link-down");

    $display(
        "tb_harq_kept: checked %0d corrections and %0d done records (%0d without an entry), %0d replays, %0d codewords under no held fragment left out, %0d banks without an entry",
        fixes_checked, dones_checked, noentry_checked, replays_seen, skips_exp, none_banks);
    $display(
        "tb_harq_kept: %0d bursts cut before their IR section, both banks waiting for %0d cycles",
        cut_runs, both_wait_cycles);
    $display(
        "tb_harq_kept: entries accepted %0d (expected %0d), rejected %0d (expected %0d), %0d duplicates, %0d corrupted, %0d bursts refused a bank",
        accepts_seen, accepts_exp, rejects_seen, rejects_exp, dup_sent, corrupt_sent,
        limit_zero_seen);
    if (accepts_seen != accepts_exp || rejects_seen != rejects_exp) begin
      $error("tb_harq_kept: entry counts differ from the model");
      errors++;
    end
    $display("tb_harq_kept: %0d codewords counted kept of %0d offered, %0d offers at a link-down",
             kept_seen, offers_sent, linkdown_offers);
    if (kept_seen != offers_sent || offers_sent == 0 || linkdown_offers == 0) begin
      $error("tb_harq_kept: kept count differs from the offers taken");
      errors++;
    end
    if (fixes_checked == 0 || noentry_checked == 0 || dup_sent == 0 || corrupt_sent == 0 ||
        limit_zero_seen == 0 || skips_exp == 0 || none_banks == 0 || both_wait_cycles == 0) begin
      $error("tb_harq_kept: a case was never exercised");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_harq_kept: FAILED with %0d errors", errors);
    end
    $display("tb_harq_kept: PASSED (seed %0d, %0d cycles)", seed, cyc);
    $finish;
  end

endmodule
