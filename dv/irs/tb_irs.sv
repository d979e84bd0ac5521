module tb_irs;
  import bnh_pkg::*;

  parameter int unsigned IRS_DEPTH = 16;

  localparam int unsigned P = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned BLOCK_BEATS = 256 / P;
  localparam int unsigned LATENCY_MAX = 128;
  localparam int unsigned WATCHDOG = 400000;

  typedef logic [BEAT_W-1:0] beat_t;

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
      $fatal(1, "tb_irs: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                       bst_enc_valid;
  logic                       enc_bst_ready;
  beat_t                      bst_enc_data;
  logic                       bst_enc_first;
  logic                       bst_enc_last;
  fec_mode_e                  bst_enc_mode;
  logic                       bb_tx_valid;
  logic                       bb_tx_ready;
  beat_t                      bb_tx_data;
  logic                       bb_tx_first;
  logic                       bb_tx_last;

  logic                       hrx_dec_valid;
  beat_t                      hrx_dec_data;
  logic                       hrx_dec_first;
  logic                       hrx_dec_last;
  logic                       hrx_dec_trunc;
  fec_mode_e                  hrx_dec_mode;
  logic                       dec_rxc_valid;
  beat_t                      dec_rxc_data;
  logic      [          63:0] dec_rxc_fail;
  logic                       dec_rxc_first;
  logic                       dec_rxc_last;
  logic                       dec_la_stat_valid;
  dec_stat_t                  dec_la_stat;
  cnt_inc_t                   dec_csr_cnt;
  logic                       hqr_dec_en;
  logic      [KEEP_CNT_W-1:0] hqr_dec_limit;
  logic      [          63:0] dec_rxc_suspect;
  logic      [          63:0] dec_rxc_kept;
  logic                       dec_hqr_valid;
  keep_cw_t                   dec_hqr_cw;
  logic      [           4:0] dec_hqr_kept_inc;
  logic      [           4:0] dec_hqr_notkept_inc;

  bnh_irs_enc #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_enc (
      .clk               (clk),
      .rst_n             (rst_n),
      .bst_enc_valid     (bst_enc_valid),
      .enc_bst_ready     (enc_bst_ready),
      .bst_enc_data      (bst_enc_data),
      .bst_enc_first     (bst_enc_first),
      .bst_enc_last      (bst_enc_last),
      .bst_enc_last_bytes(7'(BEAT_BYTES)),
      .bst_enc_mode      (bst_enc_mode),
      .bb_tx_valid       (bb_tx_valid),
      .bb_tx_ready       (bb_tx_ready),
      .bb_tx_data        (bb_tx_data),
      .bb_tx_first       (bb_tx_first),
      .bb_tx_last        (bb_tx_last),
      .hqt_enc_en        (1'b0),
      .enc_hqt_valid     (),
      .enc_hqt_values    ()
  );

  bnh_irs_dec #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_dec (
      .clk                (clk),
      .rst_n              (rst_n),
      .hrx_dec_valid      (hrx_dec_valid),
      .hrx_dec_data       (hrx_dec_data),
      .hrx_dec_first      (hrx_dec_first),
      .hrx_dec_last       (hrx_dec_last),
      .hrx_dec_trunc      (hrx_dec_trunc),
      .hrx_dec_mode       (hrx_dec_mode),
      .hqr_dec_en         (hqr_dec_en),
      .hqr_dec_limit      (hqr_dec_limit),
      .dec_rxc_valid      (dec_rxc_valid),
      .dec_rxc_data       (dec_rxc_data),
      .dec_rxc_fail       (dec_rxc_fail),
      .dec_rxc_suspect    (dec_rxc_suspect),
      .dec_rxc_kept       (dec_rxc_kept),
      .dec_rxc_first      (dec_rxc_first),
      .dec_rxc_last       (dec_rxc_last),
      .dec_la_stat_valid  (dec_la_stat_valid),
      .dec_la_stat        (dec_la_stat),
      .dec_csr_cnt        (dec_csr_cnt),
      .dec_hqr_valid      (dec_hqr_valid),
      .dec_hqr_cw         (dec_hqr_cw),
      .dec_hqr_kept_inc   (dec_hqr_kept_inc),
      .dec_hqr_notkept_inc(dec_hqr_notkept_inc)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return rng_q[31:0] % n;
  endfunction

  function automatic beat_t rnd_beat();
    beat_t beat;
    for (int i = 0; i < BEAT_W / 32; i++) begin
      beat[32*i+:32] = rnd(32'hFFFF_FFFF);
    end
    return beat;
  endfunction

  // VECTORS
  typedef struct {
    int mode;
    int nin;
    int ncod;
    int nrx;
    int trunc;
    int nerr;
    int nout;
    int nstat;
    int fullrate;
    int miscorrected;
    int harq;
    int limit;
    int noffer;
    int in_off;
    int cod_off;
    int err_off;
    int out_off;
    int stat_off;
    int offer_off;
  } burst_t;

  // Kept-store offer, with the syndromes unchecked where the testbench has none
  typedef struct {
    keep_cw_t cw;
    logic     syn_known;
  } offer_exp_t;

  burst_t           bursts        [$];
  beat_t            v_in          [$];
  beat_t            v_cod         [$];
  beat_t            v_out         [$];
  logic      [63:0] v_fail        [$];
  int               v_err_beat    [$];
  int               v_err_byte    [$];
  int               v_err_val     [$];
  dec_stat_t        v_stat        [$];
  int               v_stat_cw_corr[$];
  logic      [63:0] v_suspect     [$];
  logic      [63:0] v_kept        [$];
  int               v_kept_inc    [$];
  int               v_notkept_inc [$];
  keep_cw_t         v_offer       [$];

  task automatic load_vectors(string path);
    int    fd;
    int    count;
    int    got;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_irs: cannot open %s", path);
    end
    // generator note on the first line
    got = $fgets(word, fd);
    got = $fscanf(fd, "%s %d", word, count);
    if (got != 2 || word != "bursts") begin
      $fatal(1, "tb_irs: bad vector file header in %s", path);
    end
    for (int b = 0; b < count; b++) begin
      burst_t bu;
      beat_t beat;
      logic [63:0] mask;
      int a0, a1, a2, a3, a4, a5;
      got = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
          word,
          bu.mode,
          bu.nin,
          bu.ncod,
          bu.nrx,
          bu.trunc,
          bu.nerr,
          bu.nout,
          bu.nstat,
          bu.fullrate,
          bu.miscorrected,
          bu.harq,
          bu.limit,
          bu.noffer
      );
      if (got != 14 || word != "burst") begin
        $fatal(1, "tb_irs: bad burst line %0d in %s", b, path);
      end
      bu.in_off = v_in.size();
      bu.cod_off = v_cod.size();
      bu.err_off = v_err_beat.size();
      bu.out_off = v_out.size();
      bu.stat_off = v_stat.size();
      bu.offer_off = v_offer.size();
      for (int i = 0; i < bu.nin; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "tb_irs: short input beats");
        v_in.push_back(beat);
      end
      for (int i = 0; i < bu.ncod; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "tb_irs: short coded beats");
        v_cod.push_back(beat);
      end
      for (int i = 0; i < bu.nerr; i++) begin
        if ($fscanf(fd, "%d %d %h", a0, a1, a2) != 3) $fatal(1, "tb_irs: short error list");
        v_err_beat.push_back(a0);
        v_err_byte.push_back(a1);
        v_err_val.push_back(a2);
      end
      for (int i = 0; i < bu.nout; i++) begin
        logic [63:0] smask;
        logic [63:0] kmask;
        if ($fscanf(fd, "%h %h %h %h", beat, mask, smask, kmask) != 4) begin
          $fatal(1, "tb_irs: short output beats");
        end
        v_out.push_back(beat);
        v_fail.push_back(mask);
        v_suspect.push_back(smask);
        v_kept.push_back(kmask);
      end
      for (int i = 0; i < bu.nstat; i++) begin
        dec_stat_t st;
        if ($fscanf(fd, "%d %d %d %d %d %d", a0, a1, a2, a3, a4, a5) != 6) begin
          $fatal(1, "tb_irs: short stats");
        end
        st.codewords = 5'(a0);
        st.corrected = 9'(a1);
        st.failed = 5'(a2);
        v_stat.push_back(st);
        v_stat_cw_corr.push_back(a3);
        v_kept_inc.push_back(a4);
        v_notkept_inc.push_back(a5);
      end
      for (int i = 0; i < bu.noffer; i++) begin
        keep_cw_t cw;
        logic [HARQ_SYN_MAX*8-1:0] syn;
        logic [7:0] p0, p1, p2, f0, f1, f2;
        if ($fscanf(
                fd, "%d %d %d %d %d %d %h %h %h %h", a0, a1, a2, p0, p1, p2, f0, f1, f2, syn
            ) != 10) begin
          $fatal(1, "tb_irs: short offers");
        end
        cw = '0;
        cw.block = IRS_BLK_W'(a0);
        cw.lane = LANE_IDX_W'(a1);
        cw.suspect = a2 != 0;
        cw.mode = fec_mode_e'(bu.mode);
        cw.fix_pos = {p2, p1, p0};
        cw.fix_val = {f2, f1, f0};
        cw.syn = syn;
        v_offer.push_back(cw);
      end
      bursts.push_back(bu);
    end
    $fclose(fd);
  endtask

  // EXPECTATIONS AND MONITORS
  typedef struct {
    beat_t data;
    logic  first;
    logic  last;
  } enc_exp_t;

  typedef struct {
    beat_t       data;
    logic [63:0] fail;
    logic [63:0] suspect;
    logic [63:0] kept;
    logic        marks;    // suspect and kept flags known
    logic        first;
    logic        last;
    int          lat_id;   // block whose last data byte is in this beat, or -1
  } dec_exp_t;

  typedef struct {
    int   kept;
    int   notkept;
    logic loose;    // burst whose HARQ enable drops: nothing kept or counted after the drop
  } keep_inc_t;

  enc_exp_t   enc_exp         [$];
  dec_exp_t   dec_exp         [$];
  dec_stat_t  stat_exp        [$];
  int         stat_cw_corr_exp[$];
  keep_inc_t  keep_inc_exp    [$];
  offer_exp_t offer_exp       [$];
  logic       enc_check;
  int         lat_in_cyc      [int];
  int         lat_out_cyc     [int];
  int         lat_next;

  typedef struct {
    int base;
    int blocks;
    int harq;
  } lat_burst_t;

  lat_burst_t  lat_bursts                                                                 [$];
  int unsigned enc_beats_checked;
  int unsigned dec_beats_checked;
  int unsigned stats_checked;
  int unsigned cw_failed_seen;
  int unsigned sym_corrected_seen;
  int unsigned offers_checked;
  int unsigned suspects_checked;
  int unsigned kept_bytes_seen;
  int unsigned suspect_bytes_seen;
  int unsigned kept_inc_seen;
  int unsigned notkept_inc_seen;

  // HARQ enable dropped in mid-burst, as at a link-down or restart
  logic        en_drop;
  logic        offer_loose;  // offers of the dropped burst are not matched to the vectors
  int unsigned drop_cyc;  // first rising edge that sees the enable low
  int unsigned loose_offers;

  always @(posedge clk) begin
    if (rst_n && bb_tx_valid && bb_tx_ready && enc_check) begin
      if (enc_exp.size() == 0) begin
        $error("tb_irs: unexpected encoder beat");
        errors++;
      end else begin
        enc_exp_t e;
        e = enc_exp.pop_front();
        enc_beats_checked++;
        if (bb_tx_data !== e.data || bb_tx_first !== e.first || bb_tx_last !== e.last) begin
          $error("tb_irs: encoder beat %0d mismatch first %0b/%0b last %0b/%0b\n got %h\n exp %h",
                 enc_beats_checked - 1, bb_tx_first, e.first, bb_tx_last, e.last, bb_tx_data,
                 e.data);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_rxc_valid) begin
      if (dec_exp.size() == 0) begin
        $error("tb_irs: unexpected decoder beat");
        errors++;
      end else begin
        dec_exp_t e;
        e = dec_exp.pop_front();
        dec_beats_checked++;
        if (dec_rxc_data !== e.data || dec_rxc_fail !== e.fail || dec_rxc_first !== e.first ||
            dec_rxc_last !== e.last) begin
          $error(
              "tb_irs: decoder beat %0d mismatch at cycle %0d: first %0b/%0b last %0b/%0b fail %h/%h\n diff %h",
              dec_beats_checked - 1, cyc, dec_rxc_first, e.first, dec_rxc_last, e.last,
              dec_rxc_fail, e.fail, dec_rxc_data ^ e.data);
          errors++;
        end
        if (e.marks && (dec_rxc_suspect !== e.suspect || dec_rxc_kept !== e.kept)) begin
          $error("tb_irs: decoder beat %0d marks at cycle %0d: suspect %h/%h kept %h/%h",
                 dec_beats_checked - 1, cyc, dec_rxc_suspect, e.suspect, dec_rxc_kept, e.kept);
          errors++;
        end
        kept_bytes_seen += $countones(dec_rxc_kept);
        suspect_bytes_seen += $countones(dec_rxc_suspect);
        if (e.lat_id >= 0) begin
          lat_out_cyc[e.lat_id] = cyc;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cnt_inc_t other;
      other = dec_csr_cnt;
      other[CNT_CW_CORRECTED] = '0;
      other[CNT_CW_FAILED] = '0;
      other[CNT_SYM_CORRECTED] = '0;
      if (other != '0) begin
        $error("tb_irs: decoder drives a counter it does not own");
        errors++;
      end
      if (!dec_la_stat_valid && (dec_csr_cnt != '0 || dec_hqr_kept_inc != '0 ||
                                 dec_hqr_notkept_inc != '0)) begin
        $error("tb_irs: counter increment outside a block statistic");
        errors++;
      end
      if (dec_la_stat_valid) begin
        if (keep_inc_exp.size() == 0) begin
          $error("tb_irs: unexpected kept counts");
          errors++;
        end else begin
          keep_inc_t k;
          k = keep_inc_exp.pop_front();
          kept_inc_seen += dec_hqr_kept_inc;
          notkept_inc_seen += dec_hqr_notkept_inc;
          if (k.loose) begin
            if (cyc > drop_cyc && (dec_hqr_kept_inc != '0 || dec_hqr_notkept_inc != '0)) begin
              $error("tb_irs: kept count %0d, not kept %0d at cycle %0d after the enable dropped",
                     dec_hqr_kept_inc, dec_hqr_notkept_inc, cyc);
              errors++;
            end
          end else if (dec_hqr_kept_inc !== 5'(k.kept) || dec_hqr_notkept_inc !== 5'(k.notkept)) begin
            $error("tb_irs: kept count %0d/%0d, not kept %0d/%0d at cycle %0d", dec_hqr_kept_inc,
                   k.kept, dec_hqr_notkept_inc, k.notkept, cyc);
            errors++;
          end
        end
      end
      if (dec_la_stat_valid) begin
        if (stat_exp.size() == 0) begin
          $error("tb_irs: unexpected block statistic");
          errors++;
        end else begin
          dec_stat_t e;
          int        cw_corr;
          e = stat_exp.pop_front();
          cw_corr = stat_cw_corr_exp.pop_front();
          stats_checked++;
          cw_failed_seen += dec_csr_cnt[CNT_CW_FAILED];
          sym_corrected_seen += dec_csr_cnt[CNT_SYM_CORRECTED];
          if (dec_la_stat !== e || dec_csr_cnt[CNT_CW_FAILED] != 16'(e.failed) ||
              dec_csr_cnt[CNT_SYM_CORRECTED] != 16'(e.corrected) ||
              dec_csr_cnt[CNT_CW_CORRECTED] != 16'(cw_corr)) begin
            $error(
                "tb_irs: block statistic %0d/%0d/%0d expected %0d/%0d/%0d (corrected codewords %0d/%0d)",
                dec_la_stat.codewords, dec_la_stat.corrected, dec_la_stat.failed, e.codewords,
                e.corrected, e.failed, dec_csr_cnt[CNT_CW_CORRECTED], cw_corr);
            errors++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_hqr_valid && offer_loose) begin
      if (cyc > drop_cyc) begin
        $error("tb_irs: kept-store offer, block %0d lane %0d at cycle %0d after the enable dropped",
               dec_hqr_cw.block, dec_hqr_cw.lane, cyc);
        errors++;
      end
      loose_offers++;
    end else if (rst_n && dec_hqr_valid) begin
      if (offer_exp.size() == 0) begin
        $error("tb_irs: unexpected kept-store offer, block %0d lane %0d at cycle %0d",
               dec_hqr_cw.block, dec_hqr_cw.lane, cyc);
        errors++;
      end else begin
        offer_exp_t e;
        keep_cw_t   got;
        e   = offer_exp.pop_front();
        got = dec_hqr_cw;
        if (!e.syn_known) begin
          got.syn = e.cw.syn;
        end
        offers_checked++;
        suspects_checked += 32'(e.cw.suspect);
        if (got !== e.cw) begin
          $error(
              "tb_irs: offer %0d at cycle %0d: block %0d/%0d lane %0d/%0d mode %0d/%0d suspect %0b/%0b fix %h %h / %h %h\n syn diff %h",
              offers_checked - 1, cyc, got.block, e.cw.block, got.lane, e.cw.lane, got.mode,
              e.cw.mode, got.suspect, e.cw.suspect, got.fix_pos, got.fix_val, e.cw.fix_pos,
              e.cw.fix_val, got.syn ^ e.cw.syn);
          errors++;
        end
      end
    end
  end

  // Expected decoder beats of a vector burst, with latency marks on full-rate RS223 bursts
  task automatic expect_vector_burst(burst_t bu, output int lat_base, input logic loose = 1'b0);
    int per_block;
    lat_base  = -1;
    per_block = IRS_DEPTH * int'(mode_k(fec_mode_e'(bu.mode)));
    if (bu.fullrate != 0 && bu.mode == int'(MODE_RS223)) begin
      lat_base = lat_next;
      lat_next += bu.nstat;
      lat_bursts.push_back('{base: lat_base, blocks: bu.nstat, harq: bu.harq});
    end
    for (int i = 0; i < bu.nout; i++) begin
      dec_exp_t e;
      e.data    = v_out[bu.out_off+i];
      e.fail    = v_fail[bu.out_off+i];
      e.suspect = v_suspect[bu.out_off+i];
      e.kept    = v_kept[bu.out_off+i];
      e.marks   = !loose;
      e.first   = i == 0;
      e.last   = i == bu.nout - 1;
      e.lat_id = -1;
      if (lat_base >= 0) begin
        for (int blk = 0; blk < bu.nstat; blk++) begin
          if (((blk + 1) * per_block - 1) / BEAT_BYTES == i) begin
            e.lat_id = lat_base + blk;
          end
        end
      end
      dec_exp.push_back(e);
    end
    for (int i = 0; i < bu.nstat; i++) begin
      keep_inc_t k;
      k.kept = v_kept_inc[bu.stat_off+i];
      k.notkept = v_notkept_inc[bu.stat_off+i];
      k.loose = loose;
      stat_exp.push_back(v_stat[bu.stat_off+i]);
      stat_cw_corr_exp.push_back(v_stat_cw_corr[bu.stat_off+i]);
      keep_inc_exp.push_back(k);
    end
    for (int i = 0; i < bu.noffer && !loose; i++) begin
      offer_exp_t o;
      o.cw = v_offer[bu.offer_off+i];
      o.syn_known = 1'b1;
      offer_exp.push_back(o);
    end
  endtask

  // ENCODER DRIVER
  logic enc_abort;
  logic ready_full;

  always @(posedge clk) begin
    bb_tx_ready <= ready_full || (rnd(100) < 82);
  end

  // Drivers change inputs at the falling edge; ready is then stable up to the rising edge
  task automatic enc_send(beat_t data, logic first, logic last, fec_mode_e mode);
    bst_enc_valid = 1'b1;
    bst_enc_data  = data;
    bst_enc_first = first;
    bst_enc_last  = last;
    bst_enc_mode  = mode;
    while (!(enc_bst_ready && rst_n) && !enc_abort) begin
      @(negedge clk);
    end
    @(negedge clk);
    bst_enc_valid = 1'b0;
  endtask

  task automatic enc_region(fec_mode_e mode, beat_t region[$], logic gaps);
    enc_send(rnd_beat(), 1'b1, 1'b0, mode);
    for (int i = 0; i < region.size() && !enc_abort; i++) begin
      enc_send(region[i], 1'b0, i == region.size() - 1, mode);
      if (gaps && rnd(4) == 0) begin
        repeat (1 + rnd(3)) @(negedge clk);
      end
    end
  endtask

  task automatic enc_vector_burst(burst_t bu);
    beat_t    region[$];
    beat_t    hdr;
    enc_exp_t e;
    for (int i = 0; i < bu.nin; i++) begin
      region.push_back(v_in[bu.in_off+i]);
    end
    hdr = rnd_beat();
    e.data = hdr;
    e.first = 1'b1;
    e.last = 1'b0;
    enc_exp.push_back(e);
    for (int i = 0; i < bu.ncod; i++) begin
      e.data  = v_cod[bu.cod_off+i];
      e.first = 1'b0;
      e.last  = i == bu.ncod - 1;
      enc_exp.push_back(e);
    end
    enc_send(hdr, 1'b1, 1'b0, fec_mode_e'(bu.mode));
    for (int i = 0; i < region.size() && !enc_abort; i++) begin
      enc_send(region[i], 1'b0, i == region.size() - 1, fec_mode_e'(bu.mode));
      if (bu.fullrate == 0 && rnd(4) == 0) begin
        repeat (1 + rnd(3)) @(negedge clk);
      end
    end
  endtask

  // DECODER DRIVER (VECTORS)
  logic                       vec_valid;
  beat_t                      vec_data;
  logic                       vec_first;
  logic                       vec_last;
  logic                       vec_trunc;
  fec_mode_e                  vec_mode;
  logic                       vec_harq;
  logic      [KEEP_CNT_W-1:0] vec_limit;
  logic                       dec_abort;

  task automatic dec_vector_burst(burst_t bu, int lat_base);
    int e;
    e = bu.err_off;
    for (int j = 0; j < bu.nrx && !dec_abort; j++) begin
      beat_t beat;
      beat = v_cod[bu.cod_off+j];
      while (e < bu.err_off + bu.nerr && v_err_beat[e] == j) begin
        beat[8*v_err_byte[e]+:8] ^= 8'(v_err_val[e]);
        e++;
      end
      vec_valid = 1'b1;
      vec_data  = beat;
      vec_first = j == 0;
      vec_last  = j == bu.nrx - 1;
      vec_trunc = (j == bu.nrx - 1) && (bu.trunc != 0);
      vec_mode  = fec_mode_e'(bu.mode);
      // HARQ settings change only with a burst's first beat, and are held over the burst
      if (j == 0) begin
        vec_harq  = bu.harq != 0;
        vec_limit = KEEP_CNT_W'(bu.limit);
      end
      @(negedge clk);
      // cyc has already counted the rising edge that took the beat
      if (lat_base >= 0 && (((j + 1) % BLOCK_BEATS) == 0 || j == bu.nrx - 1)) begin
        lat_in_cyc[lat_base+j/BLOCK_BEATS] = cyc - 1;
      end
      if (bu.fullrate == 0 && rnd(4) == 0) begin
        vec_valid = 1'b0;
        repeat (1 + rnd(3)) @(negedge clk);
      end
    end
    vec_valid = 1'b0;
    // the burst header keeps at least one idle cycle between regions
    repeat (1 + rnd(3)) @(negedge clk);
  endtask

  // ROUND TRIP: ENCODER OUTPUT, ERRORS, DECODER INPUT
  logic                               rt_sel;
  logic                               rt_valid;
  beat_t                              rt_data;
  logic                               rt_first;
  logic                               rt_last;
  fec_mode_e                          rt_mode;
  fec_mode_e                          rt_mode_q                                  [$];
  fec_mode_e                          rt_cur_mode;
  int                                 rt_beat;  // coded beat index in the region
  logic                               rt_in_region;
  logic        [IRS_DEPTH-1:0][255:0] rt_err_mask;
  int unsigned                        rt_injected;

  // HARQ settings of the round-trip bursts, and the kept decision of the running block
  typedef struct {
    logic harq;
    int   limit;
  } rt_harq_t;

  rt_harq_t                     rt_harq_q     [$];
  rt_harq_t                     rt_cur_harq;
  logic                         rt_harq;
  logic        [KEEP_CNT_W-1:0] rt_limit;
  int                           rt_kept_total;
  int                           rt_blk_index;
  logic                         rt_blk_keep;
  logic        [ IRS_DEPTH-1:0] rt_suspect;
  keep_cw_t    [ IRS_DEPTH-1:0] rt_fix;
  int unsigned                  rt_suspects;

  assign hrx_dec_valid = rt_sel ? rt_valid : vec_valid;
  assign hrx_dec_data  = rt_sel ? rt_data : vec_data;
  assign hrx_dec_first = rt_sel ? rt_first : vec_first;
  assign hrx_dec_last  = rt_sel ? rt_last : vec_last;
  assign hrx_dec_trunc = rt_sel ? 1'b0 : vec_trunc;
  assign hrx_dec_mode  = rt_sel ? rt_mode : vec_mode;
  assign hqr_dec_en    = (rt_sel ? rt_harq : vec_harq) && !en_drop;
  assign hqr_dec_limit = rt_sel ? rt_limit : vec_limit;

  // Up to t errors in every lane codeword, slot 0 sometimes hit as well. Every codeword decodes, so
  // with HARQ on the kept codewords are the RS(255,249) ones corrected in exactly three symbols.
  task automatic rt_new_block(fec_mode_e mode);
    int t;
    int total;
    int cw_corr;
    int flagged;
    dec_stat_t st;
    keep_inc_t k;
    t = int'(mode_t(mode));
    rt_err_mask = '0;
    total = 0;
    cw_corr = 0;
    flagged = 0;
    rt_suspect = '0;
    rt_fix = '0;
    for (int lane = 0; lane < IRS_DEPTH; lane++) begin
      int n;
      n = (rnd(4) == 0) ? t : int'(rnd(t + 1));
      total += n;
      cw_corr += (n > 0) ? 1 : 0;
      if (rt_cur_harq.harq && mode == MODE_RS249 && n == SUSPECT_T) begin
        rt_suspect[lane] = 1'b1;
        flagged++;
      end
      for (int placed = 0; placed < n;) begin
        int s;
        s = 1 + int'(rnd(255));
        if (!rt_err_mask[lane][s]) begin
          rt_err_mask[lane][s] = 1'b1;
          placed++;
        end
      end
      if (rnd(8) == 0) begin
        rt_err_mask[lane][0] = 1'b1;
      end
    end
    rt_injected += total;
    st.codewords = 5'(IRS_DEPTH);
    st.corrected = 9'(total);
    st.failed = '0;
    stat_exp.push_back(st);
    stat_cw_corr_exp.push_back(cw_corr);
    rt_blk_keep = flagged > 0 && rt_kept_total + flagged <= rt_cur_harq.limit;
    if (rt_blk_keep) begin
      rt_kept_total += flagged;
    end
    k.kept = rt_blk_keep ? flagged : 0;
    k.notkept = 0;
    k.loose = 1'b0;
    keep_inc_exp.push_back(k);
  endtask

  // Offers of the block whose last beat has just been injected: its suspects, with the injected
  // errors as their corrections
  task automatic rt_end_block(fec_mode_e mode);
    if (rt_blk_keep) begin
      for (int lane = 0; lane < IRS_DEPTH; lane++) begin
        if (rt_suspect[lane]) begin
          offer_exp_t o;
          o.cw = rt_fix[lane];
          o.cw.block = IRS_BLK_W'(rt_blk_index);
          o.cw.lane = LANE_IDX_W'(lane);
          o.cw.mode = mode;
          o.cw.suspect = 1'b1;
          o.syn_known = 1'b0;
          offer_exp.push_back(o);
          rt_suspects++;
        end
      end
    end
    rt_blk_index++;
  endtask

  always @(posedge clk) begin
    rt_valid <= 1'b0;
    if (rst_n && rt_sel && bb_tx_valid && bb_tx_ready) begin
      if (bb_tx_first) begin
        rt_cur_mode <= rt_mode_q.pop_front();
        rt_cur_harq = rt_harq_q.pop_front();
        rt_beat      <= 0;
        rt_in_region <= 1'b1;
        rt_kept_total = 0;
        rt_blk_index  = 0;
      end else begin
        beat_t beat;
        int    bidx;
        beat = bb_tx_data;
        bidx = rt_beat % BLOCK_BEATS;
        if (rt_cur_mode != MODE_OFF) begin
          if (bidx == 0) begin
            rt_new_block(rt_cur_mode);
          end
          for (int i = 0; i < BEAT_BYTES; i++) begin
            if (rt_err_mask[i/P][bidx*P+i%P]) begin
              logic [7:0] value;
              int slot;
              int lane;
              value = 8'(1 + rnd(255));
              beat[8*i+:8] ^= value;
              lane = i / P;
              slot = bidx * P + i % P;
              if (slot != 0 && rt_suspect[lane]) begin
                int n;
                n = 0;
                while (n < SUSPECT_T && rt_fix[lane].fix_pos[n] != '0) n++;
                rt_fix[lane].fix_pos[n] = 8'(slot);
                rt_fix[lane].fix_val[n] = value;
              end
            end
          end
          if (bidx == BLOCK_BEATS - 1) begin
            rt_end_block(rt_cur_mode);
          end
        end
        rt_valid <= 1'b1;
        rt_data  <= beat;
        rt_first <= rt_beat == 0;
        rt_last  <= bb_tx_last;
        rt_mode  <= rt_cur_mode;
        rt_harq  <= rt_cur_harq.harq;
        rt_limit <= KEEP_CNT_W'(rt_cur_harq.limit);
        rt_beat  <= rt_beat + 1;
      end
    end
  end

  task automatic rt_burst(fec_mode_e mode, int beats, logic gaps, rt_harq_t harq);
    beat_t region[$];
    int    total;
    int    out_beats;
    for (int i = 0; i < beats; i++) begin
      region.push_back(rnd_beat());
    end
    if (mode == MODE_OFF) begin
      out_beats = beats;
    end else begin
      int per_block;
      per_block = IRS_DEPTH * int'(mode_k(mode));
      total = ((beats * BEAT_BYTES + per_block - 1) / per_block) * per_block;
      out_beats = (total + BEAT_BYTES - 1) / BEAT_BYTES;
    end
    for (int i = 0; i < out_beats; i++) begin
      dec_exp_t e;
      e.data    = (i < beats) ? region[i] : '0;
      e.fail    = '0;
      e.suspect = '0;
      e.kept    = '0;
      e.marks   = !harq.harq;
      e.first   = i == 0;
      e.last   = i == out_beats - 1;
      e.lat_id = -1;
      dec_exp.push_back(e);
    end
    rt_mode_q.push_back(mode);
    rt_harq_q.push_back(harq);
    enc_region(mode, region, gaps);
  endtask

  // RESET
  task automatic clear_expectations();
    enc_exp.delete();
    dec_exp.delete();
    stat_exp.delete();
    stat_cw_corr_exp.delete();
    keep_inc_exp.delete();
    offer_exp.delete();
    rt_mode_q.delete();
    rt_harq_q.delete();
  endtask

  task automatic wait_drained(string phase);
    int unsigned start;
    start = cyc;
    while ((enc_exp.size() != 0 || dec_exp.size() != 0 || stat_exp.size() != 0 ||
            offer_exp.size() != 0) && (cyc - start < 20000)) begin
      @(negedge clk);
    end
    repeat (300) @(negedge clk);
    if (enc_exp.size() != 0 || dec_exp.size() != 0 || stat_exp.size() != 0 ||
        offer_exp.size() != 0) begin
      $error("tb_irs: %s left %0d encoder, %0d decoder beats, %0d statistics and %0d offers unseen",
             phase, enc_exp.size(), dec_exp.size(), stat_exp.size(), offer_exp.size());
      errors++;
    end
  endtask

  // HARQ goes from on to off only at a link-down, which drops the keeps still in the decoder, so a
  // burst with HARQ off waits until everything of the bursts before it has come out
  task automatic wait_keeps_out();
    int unsigned start;
    start = cyc;
    while ((dec_exp.size() != 0 || offer_exp.size() != 0 || keep_inc_exp.size() != 0) &&
           (cyc - start < 20000)) begin
      @(negedge clk);
    end
  endtask

  // TEST SEQUENCE
  initial begin
    string       path;
    int unsigned seed;
    int          lat_max;
    int          lat_min;
    int          lat_base;
    int          lat_blocks;
    int          misc;
    logic        rt_prev_harq;

    if (!$value$plusargs("VEC=%s", path)) begin
      path = $sformatf("dv/tests/cases/irs/d%0d.vec", IRS_DEPTH);
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    rng_q = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd(2));

    errors = 0;
    cyc = 0;
    lat_next = 0;
    rst_n = 1'b0;
    bst_enc_valid = 1'b0;
    bst_enc_data = '0;
    bst_enc_first = 1'b0;
    bst_enc_last = 1'b0;
    bst_enc_mode = MODE_OFF;
    vec_valid = 1'b0;
    vec_data = '0;
    vec_first = 1'b0;
    vec_last = 1'b0;
    vec_trunc = 1'b0;
    vec_mode = MODE_OFF;
    vec_harq = 1'b0;
    vec_limit = '0;
    rt_sel = 1'b0;
    rt_harq = 1'b0;
    rt_limit = '0;
    rt_cur_harq = '{harq: 1'b0, limit: 0};
    rt_kept_total = 0;
    rt_blk_index = 0;
    rt_blk_keep = 1'b0;
    rt_suspect = '0;
    rt_fix = '0;
    rt_suspects = 0;
    offers_checked = 0;
    suspects_checked = 0;
    kept_bytes_seen = 0;
    suspect_bytes_seen = 0;
    kept_inc_seen = 0;
    notkept_inc_seen = 0;
    rt_in_region = 1'b0;
    rt_beat = 0;
    rt_injected = 0;
    ready_full = 1'b0;
    enc_abort = 1'b0;
    dec_abort = 1'b0;
    enc_check = 1'b1;
    enc_beats_checked = 0;
    dec_beats_checked = 0;
    stats_checked = 0;
    cw_failed_seen = 0;
    sym_corrected_seen = 0;
    en_drop = 1'b0;
    offer_loose = 1'b0;
    drop_cyc = '1;
    loose_offers = 0;

    load_vectors(path);
    $display("tb_irs: depth %0d, %0d vector bursts from %s, seed %0d", IRS_DEPTH, bursts.size(),
             path, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // PHASE 1: VECTORS, ENCODER AND DECODER SIDE BY SIDE
    misc  = 0;
    fork
      begin
        foreach (bursts[b]) begin
          ready_full = bursts[b].fullrate != 0;
          enc_vector_burst(bursts[b]);
        end
        ready_full = 1'b0;
      end
      begin
        foreach (bursts[b]) begin
          if (vec_harq && bursts[b].harq == 0) begin
            wait_keeps_out();
          end
          expect_vector_burst(bursts[b], lat_base);
          misc += bursts[b].miscorrected;
          dec_vector_burst(bursts[b], lat_base);
        end
      end
    join
    wait_drained("vector phase");

    // Latency and throughput of each full-rate t = 16 burst, with HARQ off and on
    lat_blocks = 0;
    foreach (lat_bursts[n]) begin
      lat_burst_t lb;
      int         got;
      lb = lat_bursts[n];
      lat_max = 0;
      lat_min = 1 << 30;
      got = 0;
      for (int id = lb.base; id < lb.base + lb.blocks; id++) begin
        int lat;
        if (!lat_in_cyc.exists(id) || !lat_out_cyc.exists(id)) begin
          $error("tb_irs: block %0d of a latency burst never came out", id);
          errors++;
          continue;
        end
        lat = lat_out_cyc[id] - lat_in_cyc[id];
        got++;
        if (lat > lat_max) lat_max = lat;
        if (lat < lat_min) lat_min = lat;
        if (lat > LATENCY_MAX) begin
          $error("tb_irs: block latency %0d cycles over %0d", lat, LATENCY_MAX);
          errors++;
        end
      end
      lat_blocks += got;
      $display(
          "tb_irs: t=16 latency, HARQ %0s, over %0d blocks with 16 errors per codeword: min %0d max %0d cycles",
          (lb.harq != 0) ? "on" : "off", got, lat_min, lat_max);
      // Throughput: a full-rate burst leaves at one block per block period
      if (got == lb.blocks && got > 1) begin
        int span_in;
        int span_out;
        span_in  = lat_in_cyc[lb.base+got-1] - lat_in_cyc[lb.base];
        span_out = lat_out_cyc[lb.base+got-1] - lat_out_cyc[lb.base];
        $display(
            "tb_irs: throughput: %0d blocks in over %0d cycles, out over %0d cycles (block period %0d)",
            got, span_in, span_out, BLOCK_BEATS);
        if (span_in != (got - 1) * BLOCK_BEATS || span_out > span_in + (lat_max - lat_min)) begin
          $error("tb_irs: blocks do not leave at one per block period");
          errors++;
        end
      end
    end
    if (lat_blocks == 0) begin
      $error("tb_irs: no latency measured");
      errors++;
    end
    $display(
        "tb_irs: vector phase: %0d encoder beats, %0d decoder beats, %0d block statistics, %0d miscorrected codewords in the vectors",
        enc_beats_checked, dec_beats_checked, stats_checked, misc);
    $display(
        "tb_irs: vector phase: %0d kept-store offers (%0d suspect), %0d kept bytes, %0d suspect bytes, %0d codewords counted kept, %0d not kept",
        offers_checked, suspects_checked, kept_bytes_seen, suspect_bytes_seen, kept_inc_seen,
        notkept_inc_seen);
    if (offers_checked == 0 || suspects_checked == 0 || kept_bytes_seen == 0 ||
        suspect_bytes_seen == 0 || notkept_inc_seen == 0) begin
      $error("tb_irs: the vectors exercised no offer, suspect, kept byte or not-kept count");
      errors++;
    end

    // PHASE 2: ROUND TRIP WITH UP TO t ERRORS
    enc_check = 1'b0;
    rt_sel = 1'b1;
    rt_prev_harq = 1'b0;
    for (int n = 0; n < 24; n++) begin
      fec_mode_e mode;
      int        beats;
      rt_harq_t  harq;
      mode = fec_mode_e'(rnd(4));
      beats = 1 + int'(rnd(3 * BLOCK_BEATS));
      ready_full = (n % 4) == 3;
      harq.harq = rnd(2) == 0;
      harq.limit = (rnd(3) == 0) ? int'(rnd(4)) : int'(HARQ_KEEP_MAX);
      if (rt_prev_harq && !harq.harq) begin
        wait_keeps_out();
      end
      rt_prev_harq = harq.harq;
      rt_burst(mode, beats, n % 4 != 3, harq);
      repeat (int'(rnd(3))) @(negedge clk);
    end
    ready_full = 1'b0;
    wait_drained("round trip phase");
    $display(
        "tb_irs: round trip phase: %0d decoder beats, %0d statistics, %0d symbol errors injected, %0d suspects offered",
        dec_beats_checked, stats_checked, rt_injected, rt_suspects);

    // PHASE 3: RESET IN MID-BLOCK, BEAT IN THE FIRST CYCLE AFTER RESET
    rt_sel = 1'b0;
    for (int r = 0; r < 2; r++) begin
      burst_t bu;
      int     dummy;
      bu = bursts[0];
      foreach (bursts[b]) begin
        if (bursts[b].fullrate != 0 && bursts[b].mode == int'(MODE_RS223)) bu = bursts[b];
      end
      enc_check = 1'b0;
      fork
        begin
          expect_vector_burst(bu, dummy);
          dec_vector_burst(bu, -1);
        end
        begin
          enc_vector_burst(bursts[1]);
        end
        begin
          repeat (BLOCK_BEATS + BLOCK_BEATS / 2 + r * 7) @(negedge clk);
          rst_n = 1'b0;
          enc_abort = 1'b1;
          dec_abort = 1'b1;
        end
      join
      clear_expectations();
      vec_valid = 1'b0;
      bst_enc_valid = 1'b0;
      repeat (3) @(negedge clk);
      enc_abort = 1'b0;
      dec_abort = 1'b0;
      enc_check = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
      fork
        begin
          expect_vector_burst(bursts[r], dummy);
          dec_vector_burst(bursts[r], -1);
        end
        begin
          enc_vector_burst(bursts[r+2]);
        end
      join
      wait_drained("reset phase");
    end
    $display("tb_irs: reset phase done, %0d decoder beats and %0d kept-store offers checked in all",
             dec_beats_checked, offers_checked);

    // PHASE 4: HARQ ENABLE DROPPED IN MID-BURST
    // The enable falls at a link-down and, at a restart, rises again a cycle later. The burst in
    // progress then offers nothing and counts nothing kept or not kept, whatever it decided before;
    // its data and failure marks are unchanged. A burst checked against its vectors follows each
    // trial, to show that the decoder's keep state recovered.
    begin
      burst_t      bu;
      int          dummy;
      int unsigned cut_trials;
      int unsigned offers_before;
      bu = bursts[0];
      foreach (bursts[b]) begin
        if (bursts[b].harq != 0 && bursts[b].noffer > bu.noffer) bu = bursts[b];
      end
      cut_trials = 0;
      offers_before = 0;
      for (int trial = 0; trial < 8; trial++) begin
        int   delay;
        logic restart;
        restart = trial % 2 == 1;
        delay = BLOCK_BEATS / 2 + trial * (bu.nrx + LATENCY_MAX) / 8;
        loose_offers = 0;
        offer_loose = 1'b1;
        drop_cyc = '1;
        fork
          begin
            expect_vector_burst(bu, dummy, 1'b1);
            dec_vector_burst(bu, -1);
          end
          begin
            repeat (delay) @(negedge clk);
            en_drop  = 1'b1;
            drop_cyc = cyc;
            if (restart) begin
              @(negedge clk);
              en_drop = 1'b0;
            end
          end
        join
        wait_drained("enable drop phase");
        $display(
            "tb_irs: enable dropped %0d cycles into a burst (%0s): %0d of %0d offers before it",
            delay, restart ? "restart" : "link-down", loose_offers, bu.noffer);
        offers_before += loose_offers;
        cut_trials += 32'(loose_offers < bu.noffer);
        en_drop = 1'b0;
        offer_loose = 1'b0;
        drop_cyc = '1;
        expect_vector_burst(bu, dummy);
        dec_vector_burst(bu, -1);
        wait_drained("burst after an enable drop");
      end
      if (cut_trials == 0 || offers_before == 0) begin
        $error("tb_irs: the enable drops cut no burst's offers (%0d cut, %0d offers before a drop)",
               cut_trials, offers_before);
        errors++;
      end
      $display(
          "tb_irs: enable drop phase: %0d of 8 trials cut the offers, %0d offers checked in all",
          cut_trials, offers_checked);
    end

    if (errors != 0) begin
      $fatal(1, "tb_irs: FAILED with %0d errors", errors);
    end
    $display("tb_irs: PASSED (depth %0d, seed %0d)", IRS_DEPTH, seed);
    $finish;
  end

endmodule
