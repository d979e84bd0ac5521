module tb_harq_patch;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = BUF_BYTES_MAX;
  parameter int unsigned IRS_DEPTH = IRS_DEPTH_MAX;

  localparam int unsigned HELD = 2 * BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned LANE_BYTES = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned BLOCK_BEATS = 256 / LANE_BYTES;
  localparam int unsigned PAY_BEAT_W = LEN_W - BEAT_W_LOG;
  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned SLOT_HEADER = 32;
  localparam int unsigned SKIP_SLOT = 288;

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
      $fatal(1, "tb_harq_patch: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                       hold_patch_valid;
  logic                       patch_hold_ready;
  logic                       hold_patch_bank;
  logic      [HELD_IDX_W-1:0] hold_patch_idx;
  logic      [BYTE_CNT_W-1:0] hold_patch_offset;
  logic      [     LEN_W-1:0] hold_patch_len_m1;
  logic                       clear_patch_valid;
  logic                       clear_patch_bank;
  logic                       start_patch_valid;
  logic                       start_patch_bank;
  logic                       link_flush;
  logic                       rpl_patch_valid;
  logic                       patch_rpl_ready;
  logic                       rpl_patch_done;
  logic                       rpl_patch_failed;
  logic      [           7:0] rpl_patch_slot;
  logic      [           7:0] rpl_patch_value;
  fec_mode_e                  rpl_patch_mode;
  logic      [ IRS_BLK_W-1:0] rpl_patch_block;
  logic      [LANE_IDX_W-1:0] rpl_patch_lane;
  logic                       patch_crc_valid;
  logic                       crc_patch_ready;
  logic      [HELD_IDX_W-1:0] patch_crc_idx;
  logic      [     LEN_W-1:0] patch_crc_len_m1;
  logic                       patch_crc_trailer;
  logic      [     LEN_W-1:0] patch_crc_offset;
  logic      [           7:0] patch_crc_value;
  logic                       patch_ro_valid;
  logic                       ro_patch_ready;
  logic      [HELD_IDX_W-1:0] patch_ro_idx;
  logic      [PAY_BEAT_W-1:0] patch_ro_beat;
  logic      [BEAT_BYTES-1:0] patch_ro_mask;
  logic      [    BEAT_W-1:0] patch_ro_xor;
  logic                       patch_done_valid;
  logic                       done_patch_ready;
  logic                       patch_done_failed;
  fec_mode_e                  patch_done_mode;
  logic      [ IRS_BLK_W-1:0] patch_done_block;
  logic      [LANE_IDX_W-1:0] patch_done_lane;
  logic                       patch_done_hit;
  logic      [HELD_IDX_W-1:0] patch_done_first;
  logic      [HELD_IDX_W-1:0] patch_done_last;

  bnh_harq_patch #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold_patch_valid (hold_patch_valid),
      .patch_hold_ready (patch_hold_ready),
      .hold_patch_bank  (hold_patch_bank),
      .hold_patch_idx   (hold_patch_idx),
      .hold_patch_offset(hold_patch_offset),
      .hold_patch_len_m1(hold_patch_len_m1),
      .clear_patch_valid(clear_patch_valid),
      .clear_patch_bank (clear_patch_bank),
      .start_patch_valid(start_patch_valid),
      .start_patch_bank (start_patch_bank),
      .link_flush       (link_flush),
      .rpl_patch_valid  (rpl_patch_valid),
      .patch_rpl_ready  (patch_rpl_ready),
      .rpl_patch_done   (rpl_patch_done),
      .rpl_patch_failed (rpl_patch_failed),
      .rpl_patch_slot   (rpl_patch_slot),
      .rpl_patch_value  (rpl_patch_value),
      .rpl_patch_mode   (rpl_patch_mode),
      .rpl_patch_block  (rpl_patch_block),
      .rpl_patch_lane   (rpl_patch_lane),
      .patch_crc_valid  (patch_crc_valid),
      .crc_patch_ready  (crc_patch_ready),
      .patch_crc_idx    (patch_crc_idx),
      .patch_crc_len_m1 (patch_crc_len_m1),
      .patch_crc_trailer(patch_crc_trailer),
      .patch_crc_offset (patch_crc_offset),
      .patch_crc_value  (patch_crc_value),
      .patch_ro_valid   (patch_ro_valid),
      .ro_patch_ready   (ro_patch_ready),
      .patch_ro_idx     (patch_ro_idx),
      .patch_ro_beat    (patch_ro_beat),
      .patch_ro_mask    (patch_ro_mask),
      .patch_ro_xor     (patch_ro_xor),
      .patch_done_valid (patch_done_valid),
      .done_patch_ready (done_patch_ready),
      .patch_done_failed(patch_done_failed),
      .patch_done_mode  (patch_done_mode),
      .patch_done_block (patch_done_block),
      .patch_done_lane  (patch_done_lane),
      .patch_done_hit   (patch_done_hit),
      .patch_done_first (patch_done_first),
      .patch_done_last  (patch_done_last)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return rng_q[31:0] % n;
  endfunction

  // BURST LAYOUT
  typedef struct {
    int unsigned idx;
    int unsigned offset;
    int unsigned len;
  } rec_t;

  typedef struct {
    fec_mode_e   mode;
    int unsigned blocks;
    rec_t        recs[$];
  } burst_t;

  burst_t bursts[2];

  function automatic int unsigned mode_k_of(fec_mode_e mode);
    return (mode == MODE_RS249) ? 249 : (mode == MODE_RS239) ? 239 : 223;
  endfunction

  function automatic int unsigned mode_t_of(fec_mode_e mode);
    return (mode == MODE_RS249) ? 3 : (mode == MODE_RS239) ? 8 : 16;
  endfunction

  function automatic int unsigned round4(int unsigned n);
    return (n + 3) / 4 * 4;
  endfunction

  // The ACK, request and IR sections, then fragment and SKIP slots, then END
  function automatic void build_burst(bit bank);
    int unsigned pos;
    int unsigned limit;
    int unsigned len;
    int unsigned slot;
    int unsigned idx_base;
    int unsigned k;
    bursts[bank].recs.delete();
    unique case (rnd(
        3
    ))
      0: bursts[bank].mode = MODE_RS249;
      1: bursts[bank].mode = MODE_RS239;
      default: bursts[bank].mode = MODE_RS223;
    endcase
    k = mode_k_of(bursts[bank].mode);
    limit = 2000 + rnd(12 * IRS_DEPTH * k);
    idx_base = rnd(HARQ_HELD_MAX);
    pos = rnd(900);
    while (pos < limit) begin
      if (rnd(10) == 0) begin
        pos += SKIP_SLOT;
      end else begin
        len = (rnd(4) == 0) ? 1 + rnd(FRAG_BYTES_MAX) : (rnd(3) == 0) ? 1 + rnd(64) : 1 + rnd(1100);
        slot = SLOT_HEADER + round4(len) + CRC32_BYTES;
        if (slot < SLOT_MIN_BYTES) begin
          slot = SLOT_MIN_BYTES;
        end
        if ((rnd(5) < 3) && (bursts[bank].recs.size() < HELD)) begin
          bursts[bank].recs.push_back('{idx: (idx_base + bursts[bank].recs.size()) % HARQ_HELD_MAX,
                                      offset: pos + SLOT_HEADER, len: len});
        end
        pos += slot;
      end
    end
    pos += SLOT_HEADER;
    bursts[bank].blocks = (pos + IRS_DEPTH * k - 1) / (IRS_DEPTH * k);
  endfunction

  // REFERENCE MODEL
  // Offsets by walking every beat of a block; records by a scan of the burst's list
  int dmap[IRS_DEPTH][256];

  function automatic void build_map(fec_mode_e mode);
    int count;
    int unsigned k;
    int unsigned slot;
    k = mode_k_of(mode);
    count = 0;
    for (int unsigned lane_i = 0; lane_i < IRS_DEPTH; lane_i++) begin
      for (int unsigned s = 0; s < 256; s++) begin
        dmap[lane_i][s] = -1;
      end
    end
    for (int unsigned beat = 0; beat < BLOCK_BEATS; beat++) begin
      for (int unsigned pos = 0; pos < BEAT_BYTES; pos++) begin
        slot = beat * LANE_BYTES + pos % LANE_BYTES;
        if ((slot >= 1) && (slot <= k)) begin
          dmap[pos/LANE_BYTES][slot] = count;
          count++;
        end
      end
    end
    if (count != IRS_DEPTH * k) begin
      $fatal(1, "tb_harq_patch: data map holds %0d bytes", count);
    end
  endfunction

  typedef struct packed {
    logic [HELD_IDX_W-1:0] idx;
    logic [LEN_W-1:0]      len_m1;
    logic                  trailer;
    logic [LEN_W-1:0]      offset;
    logic [7:0]            value;
  } exp_crc_t;

  typedef struct packed {
    logic [HELD_IDX_W-1:0] idx;
    logic [PAY_BEAT_W-1:0] beat;
    logic [BEAT_BYTES-1:0] mask;
    logic [BEAT_W-1:0]     xor_value;
  } exp_ro_t;

  typedef struct packed {
    logic                  failed;
    fec_mode_e             mode;
    logic [IRS_BLK_W-1:0]  block;
    logic [LANE_IDX_W-1:0] lane;
    logic                  hit;
    logic [HELD_IDX_W-1:0] first;
    logic [HELD_IDX_W-1:0] last;
  } exp_done_t;

  typedef struct packed {
    logic                  done;
    logic                  failed;
    logic [7:0]            slot;
    logic [7:0]            value;
    fec_mode_e             mode;
    logic [IRS_BLK_W-1:0]  block;
    logic [LANE_IDX_W-1:0] lane;
  } corr_t;

  exp_crc_t    exp_crc      [$];
  exp_ro_t     exp_ro       [$];
  exp_done_t   exp_done     [$];
  corr_t       drive_q      [$];
  int unsigned done_need_crc[$];  // requests modelled before each done record
  int unsigned done_need_ro [$];
  int unsigned pushed_crc;
  int unsigned pushed_ro;
  int unsigned taken_crc;
  int unsigned taken_ro;
  exp_ro_t     open_ro;
  bit          open_valid;

  int unsigned n_corr;
  int unsigned n_payload;
  int unsigned n_trailer;
  int unsigned n_dropped;
  int unsigned n_merged;
  int unsigned n_ro;
  int unsigned n_done;
  int unsigned n_done_hit;
  int unsigned n_flush;
  int unsigned n_mode       [4];

  function automatic void model_corr(bit bank, corr_t corr);
    int unsigned k;
    int unsigned base;
    int unsigned o;
    int unsigned first;
    int unsigned last;
    int unsigned rel;
    int unsigned crc_start;
    bit hit;
    exp_done_t done;
    rec_t rec;
    k = mode_k_of(bursts[bank].mode);
    base = corr.block * IRS_DEPTH * k;
    if (corr.done) begin
      if (open_valid) begin
        begin
          exp_ro.push_back(open_ro);
          pushed_ro++;
        end
        open_valid = 0;
      end
      first = base + dmap[int'(corr.lane)][1];
      last = base + dmap[int'(corr.lane)][k];
      done = '{
          failed: corr.failed,
          mode: corr.mode,
          block: corr.block,
          lane: corr.lane,
          hit: 0,
          first: 0,
          last: 0
      };
      foreach (bursts[bank].recs[r]) begin
        if ((bursts[bank].recs[r].offset <= last) && (bursts[bank].recs[r].offset + round4(
                bursts[bank].recs[r].len
            ) + CRC32_BYTES > first)) begin
          if (!done.hit) begin
            done.first = HELD_IDX_W'(bursts[bank].recs[r].idx);
          end
          done.hit  = 1;
          done.last = HELD_IDX_W'(bursts[bank].recs[r].idx);
        end
      end
      exp_done.push_back(done);
      done_need_crc.push_back(pushed_crc);
      done_need_ro.push_back(pushed_ro);
      return;
    end
    n_corr++;
    if ((corr.slot == 0) || (corr.slot > k)) begin
      n_dropped++;
      return;
    end
    o   = base + dmap[int'(corr.lane)][corr.slot];
    hit = 0;
    foreach (bursts[bank].recs[r]) begin
      crc_start = bursts[bank].recs[r].offset + round4(bursts[bank].recs[r].len);
      rec = bursts[bank].recs[r];
      if ((o >= rec.offset) && (o < rec.offset + rec.len)) begin
        hit = 1;
        rel = o - bursts[bank].recs[r].offset;
        n_payload++;
        pushed_crc++;
        exp_crc.push_back('{idx: HELD_IDX_W'(bursts[bank].recs[r].idx),
                          len_m1: LEN_W'(bursts[bank].recs[r].len - 1), trailer: 0,
                          offset: LEN_W'(rel), value: corr.value});
        if (open_valid && (open_ro.idx == HELD_IDX_W'(rec.idx)) &&
            (open_ro.beat == PAY_BEAT_W'(rel / BEAT_BYTES))) begin
          open_ro.mask[rel%BEAT_BYTES] = 1'b1;
          open_ro.xor_value[(rel%BEAT_BYTES)*8+:8] ^= corr.value;
          n_merged++;
        end else begin
          if (open_valid) begin
            begin
              exp_ro.push_back(open_ro);
              pushed_ro++;
            end
          end
          open_valid = 1;
          open_ro = '{
              idx: HELD_IDX_W'(bursts[bank].recs[r].idx),
              beat: PAY_BEAT_W'(rel / BEAT_BYTES),
              mask: '0,
              xor_value: '0
          };
          open_ro.mask[rel%BEAT_BYTES] = 1'b1;
          open_ro.xor_value[(rel%BEAT_BYTES)*8+:8] = corr.value;
        end
      end else if ((o >= crc_start) && (o < crc_start + CRC32_BYTES)) begin
        hit = 1;
        n_trailer++;
        pushed_crc++;
        exp_crc.push_back('{idx: HELD_IDX_W'(bursts[bank].recs[r].idx),
                          len_m1: LEN_W'(bursts[bank].recs[r].len - 1), trailer: 1,
                          offset: LEN_W'(o - crc_start), value: corr.value});
      end
    end
    if (!hit) begin
      n_dropped++;
    end
  endfunction

  // Kept codewords in block and lane order, each with its corrections in slot order
  function automatic void make_corrections(bit bank);
    int unsigned t;
    int unsigned count;
    int unsigned slot;
    int unsigned keep_pct;
    corr_t corr;
    build_map(bursts[bank].mode);
    n_mode[bursts[bank].mode]++;
    t = mode_t_of(bursts[bank].mode);
    keep_pct = 10 + rnd(60);
    for (int unsigned block = 0; block < bursts[bank].blocks; block++) begin
      if (rnd(100) >= keep_pct) begin
        continue;
      end
      for (int unsigned lane = 0; lane < IRS_DEPTH; lane++) begin
        if (rnd(3) != 0) begin
          continue;
        end
        corr = '{
            done: 0,
            failed: 0,
            slot: 0,
            value: 0,
            mode: bursts[bank].mode,
            block: IRS_BLK_W'(block),
            lane: LANE_IDX_W'(lane)
        };
        if (rnd(10) == 0) begin
          corr.failed = 1;
        end else begin
          count = rnd(t + 8 + 1);
          slot  = 0;
          for (int unsigned c = 0; c < count; c++) begin
            slot = (rnd(3) == 0) ? slot + 1 :
                slot + 1 + rnd(2 * (255 - slot) / (count - c + 1) + 1);
            if (slot > 255) begin
              break;
            end
            corr.slot  = 8'(slot);
            corr.value = 8'(1 + rnd(255));
            drive_q.push_back(corr);
            model_corr(bank, corr);
          end
        end
        corr.done  = 1;
        corr.slot  = 0;
        corr.value = 0;
        drive_q.push_back(corr);
        model_corr(bank, corr);
      end
    end
  endfunction

  // DRIVERS
  int unsigned gap_pct;
  int unsigned crc_busy_pct;
  int unsigned ro_busy_pct;
  int unsigned done_busy_pct;

  always @(posedge clk) begin
    crc_patch_ready  <= rnd(100) >= crc_busy_pct;
    ro_patch_ready   <= rnd(100) >= ro_busy_pct;
    done_patch_ready <= rnd(100) >= done_busy_pct;
  end

  // Drivers change inputs at the falling edge and see a transfer when ready is high there
  task automatic load_table(bit bank);
    @(negedge clk);
    clear_patch_valid = 1'b1;
    clear_patch_bank  = bank;
    @(negedge clk);
    clear_patch_valid = 1'b0;
    foreach (bursts[bank].recs[r]) begin
      while (rnd(
          4
      ) == 0) begin
        @(negedge clk);
      end
      hold_patch_valid  = 1'b1;
      hold_patch_bank   = bank;
      hold_patch_idx    = HELD_IDX_W'(bursts[bank].recs[r].idx);
      hold_patch_offset = BYTE_CNT_W'(bursts[bank].recs[r].offset);
      hold_patch_len_m1 = LEN_W'(bursts[bank].recs[r].len - 1);
      while (!patch_hold_ready) begin
        @(negedge clk);
      end
      @(negedge clk);
      hold_patch_valid = 1'b0;
    end
  endtask

  task automatic drive_corrections();
    corr_t corr;
    @(negedge clk);
    while (drive_q.size() != 0) begin
      corr = drive_q.pop_front();
      while (rnd(
          100
      ) < gap_pct) begin
        @(negedge clk);
      end
      rpl_patch_valid  = 1'b1;
      rpl_patch_done   = corr.done;
      rpl_patch_failed = corr.failed;
      rpl_patch_slot   = corr.slot;
      rpl_patch_value  = corr.value;
      rpl_patch_mode   = corr.mode;
      rpl_patch_block  = corr.block;
      rpl_patch_lane   = corr.lane;
      while (!patch_rpl_ready) begin
        @(negedge clk);
      end
      @(negedge clk);
      rpl_patch_valid = 1'b0;
    end
  endtask

  // MONITORS
  bit trace;
  initial trace = $test$plusargs("TRACE");
  always @(negedge clk) begin
    if (trace && rpl_patch_valid && patch_rpl_ready) begin
      $display("%0d in done %0d slot %0d block %0d lane %0d", cyc, rpl_patch_done, rpl_patch_slot,
               rpl_patch_block, rpl_patch_lane);
    end
    if (trace && patch_done_valid && done_patch_ready) begin
      $display("%0d out done block %0d lane %0d", cyc, patch_done_block, patch_done_lane);
    end
  end

  always @(negedge clk) begin
    exp_crc_t  want_crc;
    exp_ro_t   want_ro;
    exp_done_t want_done;
    // A done record is shown only once every request modelled before it has been taken
    if (rst_n && patch_done_valid && (done_need_crc.size() != 0) &&
        ((taken_crc < done_need_crc[0]) || (taken_ro < done_need_ro[0]))) begin
      $error(
          "tb_harq_patch: done record shown with %0d CRC requests and %0d beat patches not taken",
          done_need_crc[0] - taken_crc, done_need_ro[0] - taken_ro);
      errors++;
    end
    if (rst_n && patch_crc_valid && crc_patch_ready) begin
      if (exp_crc.size() == 0) begin
        $error("tb_harq_patch: unexpected CRC request for record %0d", patch_crc_idx);
        errors++;
      end else begin
        want_crc = exp_crc.pop_front();
        taken_crc++;
        if (want_crc != {patch_crc_idx, patch_crc_len_m1, patch_crc_trailer, patch_crc_offset,
                         patch_crc_value}) begin
          $error(
              "tb_harq_patch: CRC request idx %0d len_m1 %0d trailer %0d offset %0d value %02x, want %0d %0d %0d %0d %02x",
              patch_crc_idx, patch_crc_len_m1, patch_crc_trailer, patch_crc_offset, patch_crc_value,
              want_crc.idx, want_crc.len_m1, want_crc.trailer, want_crc.offset, want_crc.value);
          errors++;
        end
      end
    end
    if (rst_n && patch_ro_valid && ro_patch_ready) begin
      n_ro++;
      if (exp_ro.size() == 0) begin
        $error("tb_harq_patch: unexpected beat patch for record %0d", patch_ro_idx);
        errors++;
      end else begin
        want_ro = exp_ro.pop_front();
        taken_ro++;
        if (want_ro != {patch_ro_idx, patch_ro_beat, patch_ro_mask, patch_ro_xor}) begin
          $error("tb_harq_patch: beat patch idx %0d beat %0d mask %016x, want %0d %0d %016x",
                 patch_ro_idx, patch_ro_beat, patch_ro_mask, want_ro.idx, want_ro.beat,
                 want_ro.mask);
          errors++;
        end
      end
    end
    if (rst_n && patch_done_valid && done_patch_ready) begin
      n_done++;
      if (patch_done_hit) begin
        n_done_hit++;
      end
      if (exp_done.size() == 0) begin
        $error("tb_harq_patch: unexpected done record");
        errors++;
      end else begin
        want_done = exp_done.pop_front();
        void'(done_need_crc.pop_front());
        void'(done_need_ro.pop_front());
        if (want_done != {patch_done_failed, patch_done_mode, patch_done_block, patch_done_lane,
                          patch_done_hit, patch_done_first, patch_done_last}) begin
          $error(
              "tb_harq_patch: done block %0d lane %0d hit %0d first %0d last %0d, want %0d %0d %0d %0d %0d",
              patch_done_block, patch_done_lane, patch_done_hit, patch_done_first, patch_done_last,
              want_done.block, want_done.lane, want_done.hit, want_done.first, want_done.last);
          errors++;
        end
      end
    end
  end

  task automatic drain();
    int unsigned wait_cycles;
    wait_cycles = 0;
    while ((exp_crc.size() != 0) || (exp_ro.size() != 0) || (exp_done.size() != 0)) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > DRAIN_LIMIT) begin
        $error(
            "tb_harq_patch: outputs stalled with %0d CRC requests, %0d beat patches, %0d done records left",
            exp_crc.size(), exp_ro.size(), exp_done.size());
        errors++;
        break;
      end
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    int unsigned total;
    bit bank;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("BURSTS=%d", total)) begin
      total = 40;
    end
    rng_q = {32'hC2B2_AE35, seed} ^ 64'h27D4_EB2F_1656_67C5;
    for (int i = 0; i < 8; i++) begin
      void'(rnd(2));
    end

    hold_patch_valid  = 1'b0;
    hold_patch_bank   = 1'b0;
    hold_patch_idx    = '0;
    hold_patch_offset = '0;
    hold_patch_len_m1 = '0;
    clear_patch_valid = 1'b0;
    clear_patch_bank  = 1'b0;
    start_patch_valid = 1'b0;
    start_patch_bank  = 1'b0;
    link_flush        = 1'b0;
    rpl_patch_valid   = 1'b0;
    rpl_patch_done    = 1'b0;
    rpl_patch_failed  = 1'b0;
    rpl_patch_slot    = '0;
    rpl_patch_value   = '0;
    rpl_patch_mode    = MODE_RS223;
    rpl_patch_block   = '0;
    rpl_patch_lane    = '0;
    gap_pct           = 0;
    crc_busy_pct      = 0;
    ro_busy_pct       = 0;
    done_busy_pct     = 0;
    open_valid        = 0;
    errors            = 0;
    cyc               = 0;
    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    build_burst(0);
    load_table(0);
    for (int unsigned burst = 0; burst < total; burst++) begin
      bank          = 1'(burst % 2);
      gap_pct       = (rnd(3) == 0) ? 0 : rnd(60);
      crc_busy_pct  = (rnd(3) == 0) ? 0 : rnd(70);
      ro_busy_pct   = (rnd(3) == 0) ? 0 : rnd(70);
      done_busy_pct = (rnd(3) == 0) ? 0 : rnd(70);
      @(negedge clk);
      start_patch_valid = 1'b1;
      start_patch_bank  = bank;
      @(negedge clk);
      start_patch_valid = 1'b0;
      make_corrections(bank);

      // The next burst's table loads into the other bank during this replay
      build_burst(!bank);
      fork
        drive_corrections();
        load_table(!bank);
      join
      drain();
      repeat (rnd(8)) @(posedge clk);

      // A link-down empties both tables, so the next table is loaded again
      if (rnd(8) == 0) begin
        n_flush++;
        @(negedge clk);
        link_flush = 1'b1;
        @(negedge clk);
        link_flush = 1'b0;
        load_table(!bank);
      end
    end
    repeat (20) @(posedge clk);

    $display(
        "tb_harq_patch: BUF_BYTES %0d IRS_DEPTH %0d seed %0d: %0d bursts (%0d RS249, %0d RS239, %0d RS223), %0d flushes",
        BUF_BYTES, IRS_DEPTH, seed, total, n_mode[MODE_RS249], n_mode[MODE_RS239],
        n_mode[MODE_RS223], n_flush);
    $display(
        "tb_harq_patch: %0d corrections, %0d payload, %0d CRC field, %0d dropped, %0d merged into %0d beat patches, %0d done (%0d over held records)",
        n_corr, n_payload, n_trailer, n_dropped, n_merged, n_ro, n_done, n_done_hit);
    if ((n_payload == 0) || (n_trailer == 0) || (n_dropped == 0) || (n_merged == 0) ||
        (n_done_hit == 0) ||
        (n_done_hit == n_done)) begin
      $error("tb_harq_patch: a class of correction or done record was never seen");
      errors++;
    end
    if ((exp_crc.size() != 0) || (exp_ro.size() != 0) || (exp_done.size() != 0)) begin
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_harq_patch in %0d cycles", cyc);
    end else begin
      $display("FAIL tb_harq_patch with %0d errors", errors);
    end
    $finish;
  end

endmodule
