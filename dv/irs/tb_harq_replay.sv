module tb_harq_replay;
  import bnh_pkg::*;

  localparam int unsigned RATE_SHORT = 36;  // cycles per kept codeword, sustained, t = 3 and 8
  localparam int unsigned RATE_LONG = 52;  // the same at t = 16
  localparam int unsigned RATE_MIN_CW = 16;  // decodable codewords a mode needs for its rate
  localparam int unsigned RATE_READY_PCT = 50;  // patch side ready while the receive stream runs
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned COUNT_W = 6;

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
      $fatal(1, "tb_harq_replay: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                       kept_rpl_valid;
  logic                       rpl_kept_ready;
  keep_cw_t                   kept_rpl_cw;
  logic                       rpl_patch_valid;
  logic                       patch_rpl_ready;
  logic                       rpl_patch_done;
  logic                       rpl_patch_failed;
  logic      [   COUNT_W-1:0] rpl_patch_count;
  logic      [           7:0] rpl_patch_slot;
  logic      [           7:0] rpl_patch_value;
  fec_mode_e                  rpl_patch_mode;
  logic      [ IRS_BLK_W-1:0] rpl_patch_block;
  logic      [LANE_IDX_W-1:0] rpl_patch_lane;

  bnh_harq_replay u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .kept_rpl_valid  (kept_rpl_valid),
      .rpl_kept_ready  (rpl_kept_ready),
      .kept_rpl_cw     (kept_rpl_cw),
      .rpl_patch_valid (rpl_patch_valid),
      .patch_rpl_ready (patch_rpl_ready),
      .rpl_patch_done  (rpl_patch_done),
      .rpl_patch_failed(rpl_patch_failed),
      .rpl_patch_count (rpl_patch_count),
      .rpl_patch_slot  (rpl_patch_slot),
      .rpl_patch_value (rpl_patch_value),
      .rpl_patch_mode  (rpl_patch_mode),
      .rpl_patch_block (rpl_patch_block),
      .rpl_patch_lane  (rpl_patch_lane)
  );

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
    int                           block;
    int                           lane;
    int                           suspect;
    int                           failed;
    int                           nfix;
    int                           fix_off;
    logic [HARQ_SYN_MAX-1:0][7:0] syn;
    logic [SUSPECT_T-1:0][7:0]    fix_pos;
    logic [SUSPECT_T-1:0][7:0]    fix_val;
  } vec_t;

  vec_t vecs  [$];
  int   v_slot[$];
  int   v_val [$];

  task automatic load_vectors(string path);
    int    fd;
    int    count;
    int    got;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_harq_replay: cannot open %s", path);
    end
    // generator note on the first line
    got = $fgets(word, fd);
    got = $fscanf(fd, "%s %d", word, count);
    if (got != 2 || word != "codewords") begin
      $fatal(1, "tb_harq_replay: bad vector file header in %s", path);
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
          v.block,
          v.lane,
          v.suspect,
          v.failed,
          v.nfix
      );
      if (got != 8 || word != "cw") begin
        $fatal(1, "tb_harq_replay: bad codeword line %0d in %s", n, path);
      end
      got = $fscanf(fd, "%s %h", word, v.syn);
      if (got != 2 || word != "syn") begin
        $fatal(1, "tb_harq_replay: bad syndrome line of codeword %0d", n);
      end
      got = $fscanf(fd, "%s %h %h %h %h %h %h", word, p0, x0, p1, x1, p2, x2);
      if (got != 7 || word != "fix") begin
        $fatal(1, "tb_harq_replay: bad first correction of codeword %0d", n);
      end
      v.fix_pos = {8'(p2), 8'(p1), 8'(p0)};
      v.fix_val = {8'(x2), 8'(x1), 8'(x0)};
      v.fix_off = v_slot.size();
      for (int i = 0; i < v.nfix; i++) begin
        int s, x;
        if ($fscanf(fd, "%h %h", s, x) != 2) begin
          $fatal(1, "tb_harq_replay: short correction list of codeword %0d", n);
        end
        v_slot.push_back(s);
        v_val.push_back(x);
      end
      vecs.push_back(v);
    end
    $fclose(fd);
  endtask

  // EXPECTED OUTPUT AND MONITOR
  typedef struct {
    logic done;
    logic failed;
    int   count;
    int   slot;
    int   value;
    int   mode;
    int   block;
    int   lane;
    int   vec;
  } exp_t;

  exp_t        exp_q              [$];
  int unsigned done_cyc           [$];  // cycle of each done record taken in the phase
  int unsigned fixes_checked;
  int unsigned dones_checked;
  int unsigned failed_seen;
  int unsigned suspects_checked;
  int unsigned ready_stall_cycles;
  int unsigned rate_worst         [4];  // worst rate phase of each mode, in hundredths

  task automatic expect_vector(int idx);
    vec_t v;
    exp_t e;
    v = vecs[idx];
    e.mode = v.mode;
    e.block = v.block;
    e.lane = v.lane;
    e.vec = idx;
    e.failed = 1'b0;
    e.count = 0;
    e.done = 1'b0;
    for (int i = 0; i < v.nfix; i++) begin
      e.slot  = v_slot[v.fix_off+i];
      e.value = v_val[v.fix_off+i];
      exp_q.push_back(e);
    end
    e.done   = 1'b1;
    e.failed = v.failed != 0;
    e.count  = v.nfix;
    e.slot   = 0;
    e.value  = 0;
    exp_q.push_back(e);
  endtask

  always @(posedge clk) begin
    if (rst_n && rpl_patch_valid && !patch_rpl_ready) begin
      ready_stall_cycles++;
    end
    if (rst_n && rpl_patch_valid && patch_rpl_ready) begin
      if (exp_q.size() == 0) begin
        $error("tb_harq_replay: unexpected output at cycle %0d", cyc);
        errors++;
      end else begin
        exp_t e;
        logic bad;
        e = exp_q.pop_front();
        bad = rpl_patch_done !== e.done || rpl_patch_mode !== fec_mode_e'(e.mode) ||
            rpl_patch_block !== IRS_BLK_W'(e.block) || rpl_patch_lane !== LANE_IDX_W'(e.lane);
        if (e.done) begin
          bad = bad || rpl_patch_failed !== e.failed || rpl_patch_count !== COUNT_W'(e.count);
        end else begin
          bad = bad || rpl_patch_slot !== 8'(e.slot) || rpl_patch_value !== 8'(e.value);
        end
        if (bad) begin
          $error(
              "tb_harq_replay: codeword %0d (%s): got done %0b failed %0b count %0d slot %0d value %02h block %0d lane %0d, expected done %0b failed %0b count %0d slot %0d value %02h block %0d lane %0d",
              e.vec, vecs[e.vec].kind, rpl_patch_done, rpl_patch_failed, rpl_patch_count,
              rpl_patch_slot, rpl_patch_value, rpl_patch_block, rpl_patch_lane, e.done, e.failed,
              e.count, e.slot, e.value, e.block, e.lane);
          errors++;
        end
        if (e.done) begin
          dones_checked++;
          failed_seen += rpl_patch_failed ? 1 : 0;
          suspects_checked += vecs[e.vec].suspect != 0 ? 1 : 0;
          done_cyc.push_back(cyc);
        end else begin
          fixes_checked++;
        end
      end
    end
  end

  // PATCH SIDE READY
  int unsigned ready_pct;  // chance of ready in a cycle, percent

  always @(negedge clk) begin
    patch_rpl_ready <= (ready_pct >= 100) || (rnd(100) < ready_pct);
  end

  // With the patch side always ready the output queue must never hold up the Chien search
  always @(posedge clk) begin
    if (rst_n && ready_pct >= 100 && u_dut.chien_busy_q && !u_dut.issue_room) begin
      $error("tb_harq_replay: Chien search held by the output queue at cycle %0d", cyc);
      errors++;
    end
  end

  // DRIVER
  // Inputs change at the falling edge; ready is a function of flops and stable until the rising edge
  int unsigned accept_cyc[$];
  logic        drv_abort;

  task automatic send(int idx);
    vec_t     v;
    keep_cw_t cw;
    v              = vecs[idx];
    cw.syn         = v.syn;
    cw.fix_pos     = v.fix_pos;
    cw.fix_val     = v.fix_val;
    cw.suspect     = v.suspect != 0;
    cw.mode        = fec_mode_e'(v.mode);
    cw.block       = IRS_BLK_W'(v.block);
    cw.lane        = LANE_IDX_W'(v.lane);
    kept_rpl_valid = 1'b1;
    kept_rpl_cw    = cw;
    while (!(rpl_kept_ready && rst_n) && !drv_abort) begin
      @(negedge clk);
    end
    if (!drv_abort) begin
      accept_cyc.push_back(cyc);
    end
    @(negedge clk);
    kept_rpl_valid = 1'b0;
    kept_rpl_cw = '0;
  endtask

  // Sends the decodable codewords of one mode back to back
  task automatic run_mode(int mode);
    foreach (vecs[i]) begin
      if (vecs[i].mode != mode || vecs[i].failed != 0) continue;
      expect_vector(i);
      send(i);
    end
  endtask

  // Sends the codewords whose kind matches (all for an empty kind), gaps in percent of codewords
  task automatic run_vectors(string kind, int unsigned gap_pct);
    foreach (vecs[i]) begin
      if (drv_abort) break;
      if (kind != "" && vecs[i].kind != kind) continue;
      expect_vector(i);
      send(i);
      if (gap_pct != 0 && rnd(100) < gap_pct) begin
        repeat (1 + rnd(80)) @(negedge clk);
      end
    end
  endtask

  task automatic wait_drained(string phase);
    int unsigned start;
    start = cyc;
    while (exp_q.size() != 0 && (cyc - start < DRAIN_LIMIT)) begin
      @(negedge clk);
    end
    repeat (200) @(negedge clk);
    if (exp_q.size() != 0) begin
      $error("tb_harq_replay: %s left %0d expected outputs unseen", phase, exp_q.size());
      errors++;
      exp_q.delete();
    end
  endtask

  // Sustained cycles per codeword over a phase, in hundredths, from the spacing of done records
  function automatic int unsigned rate_x100();
    if (done_cyc.size() < 2) begin
      return 0;
    end
    return (done_cyc[done_cyc.size()-1] - done_cyc[0]) * 100 / (done_cyc.size() - 1);
  endfunction

  function automatic string fixed2(int unsigned x100);
    return $sformatf("%0d.%02d", x100 / 100, x100 % 100);
  endfunction

  task automatic start_phase();
    done_cyc.delete();
    accept_cyc.delete();
    ready_stall_cycles = 0;
  endtask

  function automatic int unsigned rate_limit(int mode);
    return (mode == 3) ? RATE_LONG : RATE_SHORT;
  endfunction

  function automatic string mode_name(int mode);
    return (mode == 1) ? "RS(255,249)" : (mode == 2) ? "RS(255,239)" : "RS(255,223)";
  endfunction

  // Rate of one mode's decodable codewords back to back, with the patch side ready ready_in %
  task automatic rate_phase(int mode, int unsigned ready_in, int count);
    string       phase;
    int unsigned x100;
    phase = $sformatf("rate %s, ready %0d %%", mode_name(mode), ready_in);
    start_phase();
    ready_pct = ready_in;
    run_mode(mode);
    wait_drained(phase);
    report_phase(phase, x100);
    if (done_cyc.size() != count || x100 == 0 || x100 > rate_limit(mode) * 100) begin
      $error("tb_harq_replay: %s: %s cycles per codeword over %0d codewords, limit %0d", phase,
             fixed2(x100), done_cyc.size(), rate_limit(mode));
      errors++;
    end
    if (x100 > rate_worst[mode]) rate_worst[mode] = x100;
  endtask

  task automatic report_phase(string phase, output int unsigned x100);
    int unsigned in_x100;
    x100 = rate_x100();
    in_x100 = (accept_cyc.size() < 2) ? 0 :
        (accept_cyc[accept_cyc.size()-1] - accept_cyc[0]) * 100 / (accept_cyc.size() - 1);
    $display(
        "tb_harq_replay: %s: %0d codewords, %s cycles per codeword out, %s in, %0d patch stall cycles",
        phase, done_cyc.size(), fixed2(x100), fixed2(in_x100), ready_stall_cycles);
  endtask

  // TEST SEQUENCE
  initial begin
    string       path;
    int unsigned seed;
    int unsigned x100;
    int          nmode[4];

    if (!$value$plusargs("VEC=%s", path)) begin
      path = "dv/tests/cases/harq/replay_s1.vec";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    rng_q = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd(2));

    errors = 0;
    cyc = 0;
    fixes_checked = 0;
    dones_checked = 0;
    failed_seen = 0;
    suspects_checked = 0;
    ready_pct = 100;
    drv_abort = 1'b0;
    rst_n = 1'b0;
    kept_rpl_valid = 1'b0;
    kept_rpl_cw = '0;

    load_vectors(path);
    nmode = '{0, 0, 0, 0};
    foreach (vecs[i]) begin
      if (vecs[i].failed == 0 && vecs[i].mode >= 1 && vecs[i].mode <= 3) nmode[vecs[i].mode]++;
    end
    $display("tb_harq_replay: %0d codewords (%0d, %0d and %0d decodable by mode) from %s, seed %0d",
             vecs.size(), nmode[1], nmode[2], nmode[3], path, seed);
    for (int mode = 1; mode <= 3; mode++) begin
      if (nmode[mode] < RATE_MIN_CW) begin
        $fatal(1, "tb_harq_replay: too few %s codewords to measure the rate", mode_name(mode));
      end
    end
    rate_worst = '{0, 0, 0, 0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // PHASE 1: EVERY CODEWORD, GAPS AT THE INPUT AND STALLS AT THE PATCH SIDE
    start_phase();
    ready_pct = 60;
    run_vectors("", 20);
    wait_drained("gaps and stalls");
    report_phase("gaps and stalls", x100);

    // PHASE 2: EVERY CODEWORD BACK TO BACK, PATCH SIDE ALWAYS READY
    start_phase();
    ready_pct = 100;
    run_vectors("", 0);
    wait_drained("back to back");
    report_phase("back to back, mixed", x100);

    // PHASE 3: RATE OF EACH MODE, DECODABLE WORDS BACK TO BACK, ALWAYS READY
    for (int mode = 1; mode <= 3; mode++) begin
      rate_phase(mode, 100, nmode[mode]);
    end

    // PHASE 4: RATE OF EACH MODE WITH RANDOM PATCH STALLS
    for (int mode = 1; mode <= 3; mode++) begin
      rate_phase(mode, RATE_READY_PCT, nmode[mode]);
    end

    // PHASE 5: SLOW PATCH SIDE, QUEUE FULL
    start_phase();
    ready_pct = 15;
    run_vectors("cluster", 0);
    run_vectors("suspect_crafted", 0);
    wait_drained("slow patch side");
    report_phase("slow patch side, ready 15 %", x100);

    // PHASE 6: RESET IN FLIGHT, THEN A CLEAN RESTART
    for (int r = 0; r < 2; r++) begin
      start_phase();
      ready_pct = 70;
      fork
        run_vectors("combined", 0);
        begin
          repeat (150 + 97 * r) @(negedge clk);
          rst_n = 1'b0;
          drv_abort = 1'b1;
        end
      join
      exp_q.delete();
      kept_rpl_valid = 1'b0;
      repeat (3) @(negedge clk);
      drv_abort = 1'b0;
      rst_n = 1'b1;
      if (rpl_patch_valid !== 1'b0) begin
        $error("tb_harq_replay: output valid after reset");
        errors++;
      end
      start_phase();
      run_vectors("suspect_wrong", 0);
      run_vectors("fail", 0);
      wait_drained("after reset");
    end
    $display("tb_harq_replay: reset phase done");

    $display(
        "tb_harq_replay: checked %0d corrections and %0d done records (%0d failed, %0d suspect)",
        fixes_checked, dones_checked, failed_seen, suspects_checked);
    if (fixes_checked == 0 || failed_seen == 0 || suspects_checked == 0) begin
      $error("tb_harq_replay: a class of output was never seen");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_harq_replay: FAILED with %0d errors", errors);
    end
    $display(
        "tb_harq_replay: PASSED (seed %0d, worst cycles per codeword %s, %s and %s by mode, limits %0d, %0d and %0d)",
        seed, fixed2(rate_worst[1]), fixed2(rate_worst[2]), fixed2(rate_worst[3]), rate_limit(1),
        rate_limit(2), rate_limit(3));
    $finish;
  end

endmodule
