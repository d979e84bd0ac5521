// Unit testbench of the IRS encoder's redundancy values, against vectors and a recomputation.
module tb_irs_enc;
  import bnh_pkg::*;

  parameter int unsigned IRS_DEPTH = 16;

  localparam int unsigned P = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned BLOCK_BEATS = 256 / P;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int DEPTH = IRS_DEPTH;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [IR_VALUES-1:0][7:0] values_t;
  typedef logic [7:0] gf_t;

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
      $fatal(1, "tb_irs_enc: watchdog at cycle %0d", cyc);
    end
  end

  // DUTS
  // u_enc has HARQ driven by the test; u_ref has it off and must match u_enc on every other output
  logic                              bst_enc_valid;
  beat_t                             bst_enc_data;
  logic                              bst_enc_first;
  logic                              bst_enc_last;
  logic       [$clog2(BEAT_BYTES):0] bst_enc_last_bytes;
  fec_mode_e                         bst_enc_mode;
  logic                              bb_tx_ready;
  logic                              hqt_enc_en;

  logic                              enc_bst_ready;
  logic                              bb_tx_valid;
  beat_t                             bb_tx_data;
  logic                              bb_tx_first;
  logic                              bb_tx_last;
  logic                              enc_hqt_valid;
  ir_values_t                        enc_hqt_values;

  logic                              ref_bst_ready;
  logic                              ref_tx_valid;
  beat_t                             ref_tx_data;
  logic                              ref_tx_first;
  logic                              ref_tx_last;
  logic                              ref_hqt_valid;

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
      .bst_enc_last_bytes(bst_enc_last_bytes),
      .bst_enc_mode      (bst_enc_mode),
      .bb_tx_valid       (bb_tx_valid),
      .bb_tx_ready       (bb_tx_ready),
      .bb_tx_data        (bb_tx_data),
      .bb_tx_first       (bb_tx_first),
      .bb_tx_last        (bb_tx_last),
      .hqt_enc_en        (hqt_enc_en),
      .enc_hqt_valid     (enc_hqt_valid),
      .enc_hqt_values    (enc_hqt_values)
  );

  bnh_irs_enc #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_ref (
      .clk               (clk),
      .rst_n             (rst_n),
      .bst_enc_valid     (bst_enc_valid),
      .enc_bst_ready     (ref_bst_ready),
      .bst_enc_data      (bst_enc_data),
      .bst_enc_first     (bst_enc_first),
      .bst_enc_last      (bst_enc_last),
      .bst_enc_last_bytes(bst_enc_last_bytes),
      .bst_enc_mode      (bst_enc_mode),
      .bb_tx_valid       (ref_tx_valid),
      .bb_tx_ready       (bb_tx_ready),
      .bb_tx_data        (ref_tx_data),
      .bb_tx_first       (ref_tx_first),
      .bb_tx_last        (ref_tx_last),
      .hqt_enc_en        (1'b0),
      .enc_hqt_valid     (ref_hqt_valid),
      .enc_hqt_values    ()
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

  // FIELD ARITHMETIC, TABLES OF OUR OWN
  gf_t gf_exp[510];
  int  gf_log[256];

  task automatic gf_tables();
    int x;
    x = 1;
    for (int e = 0; e < 255; e++) begin
      gf_exp[e] = gf_t'(x);
      gf_exp[e+255] = gf_t'(x);
      gf_log[x] = e;
      x = x << 1;
      if (x >= 256) begin
        x = x ^ 'h11D;
      end
    end
  endtask

  function automatic gf_t gf_times(gf_t a, gf_t b);
    if (a == 0 || b == 0) begin
      return '0;
    end
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  // VECTORS
  typedef struct {
    int mode;
    int nin;
    int last_bytes;
    int ncod;
    int nblk;
    int in_off;
    int cod_off;
    int val_off;
  } burst_t;

  burst_t  bursts[$];
  beat_t   v_in  [$];
  beat_t   v_cod [$];
  values_t v_val [$];

  task automatic load_vectors(string path);
    int    fd;
    int    count;
    int    got;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_irs_enc: cannot open %s", path);
    end
    // generator note on the first line
    got = $fgets(word, fd);
    got = $fscanf(fd, "%s %d", word, count);
    if (got != 2 || word != "bursts") begin
      $fatal(1, "tb_irs_enc: bad vector file header in %s", path);
    end
    for (int b = 0; b < count; b++) begin
      burst_t  bu;
      beat_t   beat;
      values_t values;
      got =
          $fscanf(fd, "%s %d %d %d %d %d", word, bu.mode, bu.nin, bu.last_bytes, bu.ncod, bu.nblk);
      if (got != 6 || word != "burst") begin
        $fatal(1, "tb_irs_enc: bad burst line %0d in %s", b, path);
      end
      bu.in_off  = v_in.size();
      bu.cod_off = v_cod.size();
      bu.val_off = v_val.size();
      for (int i = 0; i < bu.nin; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "tb_irs_enc: short input beats");
        v_in.push_back(beat);
      end
      for (int i = 0; i < bu.ncod; i++) begin
        if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "tb_irs_enc: short coded beats");
        v_cod.push_back(beat);
      end
      for (int i = 0; i < bu.nblk * DEPTH; i++) begin
        if ($fscanf(fd, "%h", values) != 1) $fatal(1, "tb_irs_enc: short value lines");
        v_val.push_back(values);
      end
      if (bu.ncod != bu.nblk * int'(BLOCK_BEATS) && bu.mode != int'(MODE_OFF)) begin
        $fatal(1, "tb_irs_enc: burst %0d has %0d coded beats for %0d blocks", b, bu.ncod, bu.nblk);
      end
      bursts.push_back(bu);
    end
    $fclose(fd);
  endtask

  // EXPECTED BEATS
  typedef struct {
    beat_t data;
    logic  first;
    logic  last;
    int    burst;
  } tx_exp_t;

  tx_exp_t tx_exp[$];

  task automatic expect_burst(int b, beat_t hdr);
    tx_exp_t e;
    burst_t  bu;
    bu = bursts[b];
    e.burst = b;
    e.data = hdr;
    e.first = 1'b1;
    e.last = bu.ncod == 0;
    tx_exp.push_back(e);
    for (int i = 0; i < bu.ncod; i++) begin
      e.data  = v_cod[bu.cod_off+i];
      e.first = 1'b0;
      e.last  = i == bu.ncod - 1;
      tx_exp.push_back(e);
    end
  endtask

  // MONITOR
  // Model of the port: a block taken whole with HARQ on is drained one lane a cycle from the
  // cycle after its last beat, for as long as HARQ stays on.
  int          mon_burst;
  int          mon_beat;
  int          mon_block;
  logic        mon_whole;
  logic        mon_fresh;
  gf_t         mon_syms       [IRS_DEPTH] [256];

  logic        drn_active;
  int          drn_lane;
  int          drn_burst;
  int          drn_block;
  logic        drn_first;
  values_t     drn_calc       [IRS_DEPTH];

  int unsigned beats_checked;
  int unsigned values_checked;
  int unsigned blocks_seen;
  int unsigned blocks_skipped;
  int unsigned drains_cut;
  int unsigned ref_cycles;

  // Values of the captured block, symbol by symbol from slot 0
  task automatic recompute(fec_mode_e mode);
    int t;
    t = int'(mode_t(mode));
    for (int lane = 0; lane < IRS_DEPTH; lane++) begin
      for (int j = 0; j < IR_VALUES; j++) begin
        gf_t root;
        gf_t sum;
        root = gf_exp[(2*t+j)%255];
        sum  = '0;
        for (int s = 0; s < 256; s++) begin
          sum = gf_times(sum, root) ^ mon_syms[lane][s];
        end
        drn_calc[lane][j] = sum;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      drn_active = 1'b0;
      mon_beat   = 0;
    end else begin
      // Other outputs of the two encoders, every cycle
      ref_cycles++;
      if (enc_bst_ready !== ref_bst_ready || bb_tx_valid !== ref_tx_valid ||
          (bb_tx_valid && bb_tx_data !== ref_tx_data) || bb_tx_first !== ref_tx_first ||
          bb_tx_last !== ref_tx_last) begin
        $error("tb_irs_enc: cycle %0d: outputs differ from the encoder with HARQ off", cyc);
        errors++;
      end
      if (ref_hqt_valid !== 1'b0) begin
        $error("tb_irs_enc: values from the encoder with HARQ off");
        errors++;
      end

      // Port against the model
      // A drain gives its lane in the first cycle with HARQ off too, and stops after it
      if (enc_hqt_valid !== drn_active) begin
        $error("tb_irs_enc: cycle %0d: valid %0b, expected %0b (HARQ %0b)", cyc, enc_hqt_valid,
               drn_active, hqt_enc_en);
        errors++;
      end else if (enc_hqt_valid) begin
        burst_t  bu;
        values_t exp_values;
        bu = bursts[drn_burst];
        exp_values = v_val[bu.val_off+drn_block*DEPTH+drn_lane];
        values_checked++;
        if (enc_hqt_values.lane != LANE_IDX_W'(drn_lane) ||
            enc_hqt_values.block != IRS_BLK_W'(drn_block) ||
            enc_hqt_values.mode != fec_mode_e'(bu.mode) || enc_hqt_values.first != drn_first) begin
          $error(
              "tb_irs_enc: cycle %0d: lane %0d block %0d mode %0d first %0b, expected %0d %0d %0d %0b",
              cyc, enc_hqt_values.lane, enc_hqt_values.block, enc_hqt_values.mode,
              enc_hqt_values.first, drn_lane, drn_block, bu.mode, drn_first);
          errors++;
        end
        if (enc_hqt_values.values !== exp_values) begin
          $error("tb_irs_enc: burst %0d block %0d lane %0d values\n got %h\n exp %h", drn_burst,
                 drn_block, drn_lane, enc_hqt_values.values, exp_values);
          errors++;
        end
        if (drn_calc[drn_lane] !== exp_values) begin
          $error("tb_irs_enc: burst %0d block %0d lane %0d: sent beats give %h, vectors %h",
                 drn_burst, drn_block, drn_lane, drn_calc[drn_lane], exp_values);
          errors++;
        end
      end
      if (drn_active) begin
        if (!hqt_enc_en && drn_lane != IRS_DEPTH - 1) begin
          drains_cut++;
        end
        drn_active = hqt_enc_en && (drn_lane != IRS_DEPTH - 1);
        drn_lane++;
        drn_first = 1'b0;
      end

      // Beats against the vectors, and the block model
      if (bb_tx_valid && bb_tx_ready) begin
        if (tx_exp.size() == 0) begin
          $error("tb_irs_enc: unexpected encoder beat");
          errors++;
        end else begin
          tx_exp_t e;
          e = tx_exp.pop_front();
          beats_checked++;
          if (bb_tx_data !== e.data || bb_tx_first !== e.first || bb_tx_last !== e.last) begin
            $error(
                "tb_irs_enc: beat %0d of burst %0d: first %0b/%0b last %0b/%0b\n got %h\n exp %h",
                beats_checked - 1, e.burst, bb_tx_first, e.first, bb_tx_last, e.last, bb_tx_data,
                e.data);
            errors++;
          end
          if (e.first) begin
            mon_burst = e.burst;
            mon_beat  = 0;
            mon_block = 0;
            mon_fresh = 1'b1;
          end else if (bursts[mon_burst].mode != int'(MODE_OFF)) begin
            int bidx;
            bidx = mon_beat % BLOCK_BEATS;
            mon_whole = hqt_enc_en && (bidx == 0 || mon_whole);
            for (int i = 0; i < BEAT_BYTES; i++) begin
              mon_syms[i/P][bidx*P+i%P] = bb_tx_data[8*i+:8];
            end
            if (bidx == BLOCK_BEATS - 1) begin
              blocks_seen++;
              if (mon_whole) begin
                recompute(fec_mode_e'(bursts[mon_burst].mode));
                drn_active = 1'b1;
                drn_lane   = 0;
                drn_burst  = mon_burst;
                drn_block  = mon_block;
                drn_first  = mon_fresh;
                mon_fresh  = 1'b0;
              end else begin
                blocks_skipped++;
              end
              mon_block++;
            end
            mon_beat++;
          end
        end
      end
    end
  end

  // DRIVERS
  logic ready_full;
  logic en_mode_random;
  logic drv_abort;

  always @(posedge clk) begin
    bb_tx_ready <= ready_full || (rnd(100) < 82);
  end

  // Inputs change at the falling edge. In the random phase HARQ turns on or off there, more often
  // during a drain, so that drains are cut as well as blocks.
  always @(negedge clk) begin
    if (en_mode_random && rnd(drn_active ? 8 : 60) == 0) begin
      hqt_enc_en = !hqt_enc_en;
    end
  end

  task automatic send(beat_t data, logic first, logic last, logic [6:0] last_bytes,
                      fec_mode_e mode);
    bst_enc_valid      = 1'b1;
    bst_enc_data       = data;
    bst_enc_first      = first;
    bst_enc_last       = last;
    bst_enc_last_bytes = last_bytes;
    bst_enc_mode       = mode;
    while (!(enc_bst_ready && rst_n) && !drv_abort) begin
      @(negedge clk);
    end
    @(negedge clk);
    bst_enc_valid = 1'b0;
  endtask

  task automatic drive_burst(int b, logic gaps);
    burst_t bu;
    beat_t  hdr;
    bu  = bursts[b];
    hdr = rnd_beat();
    expect_burst(b, hdr);
    send(hdr, 1'b1, bu.nin == 0, 7'(BEAT_BYTES), fec_mode_e'(bu.mode));
    for (int i = 0; i < bu.nin && !drv_abort; i++) begin
      send(v_in[bu.in_off+i], 1'b0, i == bu.nin - 1,
           7'((i == bu.nin - 1) ? bu.last_bytes : BEAT_BYTES), fec_mode_e'(bu.mode));
      if (gaps && rnd(4) == 0) begin
        repeat (1 + rnd(3)) @(negedge clk);
      end
    end
  endtask

  task automatic wait_drained(string phase);
    int unsigned start;
    start = cyc;
    while (tx_exp.size() != 0 && (cyc - start < 50000)) begin
      @(negedge clk);
    end
    repeat (2 * IRS_DEPTH) @(negedge clk);
    if (tx_exp.size() != 0 || drn_active) begin
      $error("tb_irs_enc: %s left %0d beats unseen, drain %0b", phase, tx_exp.size(), drn_active);
      errors++;
    end
  endtask

  // One pass over every vector burst; full rate on every fourth
  task automatic run_all(string phase);
    for (int b = 0; b < bursts.size(); b++) begin
      ready_full = (b % 4) == 3;
      drive_burst(b, (b % 4) != 3);
      repeat (int'(rnd(3))) @(negedge clk);
    end
    ready_full = 1'b0;
    wait_drained(phase);
  endtask

  // TEST SEQUENCE
  initial begin
    string       path;
    int unsigned seed;
    int unsigned values_on;
    int unsigned values_off;
    int unsigned values_random;

    if (!$value$plusargs("VEC=%s", path)) begin
      path = $sformatf("dv/tests/cases/irs/ir_d%0d.vec", IRS_DEPTH);
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    rng_q = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    void'(rnd(2));
    gf_tables();

    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    bst_enc_valid = 1'b0;
    bst_enc_data = '0;
    bst_enc_first = 1'b0;
    bst_enc_last = 1'b0;
    bst_enc_last_bytes = 7'(BEAT_BYTES);
    bst_enc_mode = MODE_OFF;
    hqt_enc_en = 1'b1;
    en_mode_random = 1'b0;
    ready_full = 1'b0;
    drv_abort = 1'b0;
    drn_active = 1'b0;
    drn_lane = 0;
    drn_first = 1'b0;
    mon_whole = 1'b0;
    mon_fresh = 1'b0;
    beats_checked = 0;
    values_checked = 0;
    blocks_seen = 0;
    blocks_skipped = 0;
    drains_cut = 0;
    ref_cycles = 0;

    load_vectors(path);
    $display("tb_irs_enc: depth %0d, %0d vector bursts from %s, seed %0d", IRS_DEPTH,
             bursts.size(), path, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // PHASE 1: HARQ ON
    run_all("HARQ on phase");
    values_on = values_checked;
    $display("tb_irs_enc: HARQ on: %0d beats, %0d blocks, %0d codeword values checked",
             beats_checked, blocks_seen, values_on);
    if (values_on != v_val.size()) begin
      $error("tb_irs_enc: %0d codewords in the vectors but %0d checked", v_val.size(), values_on);
      errors++;
    end

    // PHASE 2: HARQ OFF
    hqt_enc_en = 1'b0;
    run_all("HARQ off phase");
    values_off = values_checked - values_on;
    $display("tb_irs_enc: HARQ off: %0d beats in all, %0d codeword values", beats_checked,
             values_off);
    if (values_off != 0) begin
      $error("tb_irs_enc: values sent with HARQ off");
      errors++;
    end

    // PHASE 3: HARQ SWITCHED AT RANDOM
    en_mode_random = 1'b1;
    run_all("random HARQ phase");
    en_mode_random = 1'b0;
    hqt_enc_en = 1'b1;
    values_random = values_checked - values_on - values_off;
    $display(
        "tb_irs_enc: HARQ switched: %0d codeword values, %0d of %0d blocks not whole, %0d drains cut",
        values_random, blocks_skipped, blocks_seen, drains_cut);
    if (values_random == 0 || blocks_skipped == 0 || drains_cut == 0) begin
      $error("tb_irs_enc: the random HARQ phase missed a case");
      errors++;
    end

    // PHASE 4: RESET IN MID-BLOCK, THEN WHOLE BURSTS
    for (int r = 0; r < 2; r++) begin
      int victim;
      victim = 22;
      fork
        drive_burst(victim, 1'b1);
        begin
          repeat (BLOCK_BEATS + BLOCK_BEATS / 2 + r * 7) @(negedge clk);
          rst_n = 1'b0;
          drv_abort = 1'b1;
        end
      join
      tx_exp.delete();
      bst_enc_valid = 1'b0;
      repeat (3) @(negedge clk);
      drv_abort = 1'b0;
      rst_n = 1'b1;
      for (int b = 0; b < 3; b++) begin
        drive_burst(r * 3 + b, 1'b1);
      end
      wait_drained("reset phase");
    end
    $display("tb_irs_enc: reset phase done: %0d codeword values, %0d beats in all", values_checked,
             beats_checked);
    $display("tb_irs_enc: %0d cycles compared with the encoder with HARQ off", ref_cycles);

    if (errors != 0) begin
      $fatal(1, "tb_irs_enc: FAILED with %0d errors", errors);
    end
    $display("tb_irs_enc: PASSED (depth %0d, seed %0d)", IRS_DEPTH, seed);
    $finish;
  end

endmodule
