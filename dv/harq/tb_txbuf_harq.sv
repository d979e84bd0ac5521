module tb_txbuf_harq;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 65536;

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned FIRST = 200;  // seqs of burst 0
  localparam int unsigned FRAGS = 240;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned SCAN_BUDGET = 160;
  localparam int unsigned LIFETIME = 500;
  localparam int unsigned NOW = 1000;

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
      $fatal(1, "tb_txbuf_harq: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  cfg_t                         cfg;
  logic                         buf_ing_free_valid;
  logic       [      BLK_W-1:0] buf_ing_free_blk;
  logic                         ing_buf_free_pop;
  logic                         ing_buf_desc_valid;
  frag_desc_t                   ing_buf_desc;
  logic                         buf_ing_freed_valid;
  logic       [    CLASS_W-1:0] buf_ing_freed_cls;
  logic                         ing_buf_wr_valid;
  logic       [BEAT_ADDR_W-1:0] ing_buf_wr_addr;
  logic       [     BEAT_W-1:0] ing_buf_wr_data;
  logic                         buf_ing_wr_ready;
  logic                         bst_buf_fetch_valid;
  fetch_t                       bst_buf_fetch;
  logic                         buf_bst_fetch_ready;
  logic                         buf_bst_data_valid;
  logic       [     BEAT_W-1:0] buf_bst_data;
  logic                         ing_buf_drop_valid;
  logic       [      BLK_W-1:0] ing_buf_drop_handle;
  logic                         buf_ing_drop_ready;
  logic                         bst_buf_bind_valid;
  bind_t                        bst_buf_bind;
  logic                         buf_bst_rtx_valid;
  logic                         buf_bst_rtx_idle;
  logic                         buf_bst_scan_start;
  rtx_frag_t                    buf_bst_rtx;
  logic                         bst_buf_rtx_take;
  logic                         bst_buf_burst_start;
  logic       [      SEQ_W-1:0] buf_bst_oldest_seq;
  logic       [      SEQ_W-1:0] bst_buf_next_seq;
  logic                         ack_buf_peer_valid;
  peer_ack_t                    ack_buf_peer;
  logic                         buf_ack_pbm_rd_en;
  logic       [            6:0] buf_ack_pbm_rd_addr;
  logic       [           63:0] ack_buf_pbm_rd_data;
  logic                         buf_ack_scan_busy;
  logic                         hqt_buf_list_ready;
  logic                         buf_hqt_held_rd_en;
  logic       [            6:0] buf_hqt_held_rd_addr;
  logic       [           63:0] hqt_buf_held_rd_data;
  cnt_inc_t                     buf_csr_cnt;

  /* verilator lint_off PINCONNECTEMPTY */
  bnh_txbuf #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(1)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .now_us              (TIME_US_W'(NOW)),
      .buf_ing_free_valid  (buf_ing_free_valid),
      .buf_ing_free_blk    (buf_ing_free_blk),
      .ing_buf_free_pop    (ing_buf_free_pop),
      .ing_buf_wr_valid    (ing_buf_wr_valid),
      .ing_buf_wr_addr     (ing_buf_wr_addr),
      .ing_buf_wr_data     (ing_buf_wr_data),
      .buf_ing_wr_ready    (buf_ing_wr_ready),
      .ing_buf_link_valid  (1'b0),
      .ing_buf_link_from   ('0),
      .ing_buf_link_to     ('0),
      .buf_ing_link_ready  (),
      .ing_buf_desc_valid  (ing_buf_desc_valid),
      .ing_buf_desc        (ing_buf_desc),
      .buf_ing_desc_ready  (),
      .ing_buf_drop_valid  (ing_buf_drop_valid),
      .ing_buf_drop_handle (ing_buf_drop_handle),
      .buf_ing_drop_ready  (buf_ing_drop_ready),
      .buf_ing_freed_valid (buf_ing_freed_valid),
      .buf_ing_freed_cls   (buf_ing_freed_cls),
      .buf_ing_freed_nblk  (),
      .bst_buf_bind_valid  (bst_buf_bind_valid),
      .bst_buf_bind        (bst_buf_bind),
      .buf_bst_rtx_valid   (buf_bst_rtx_valid),
      .buf_bst_rtx_idle    (buf_bst_rtx_idle),
      .buf_bst_scan_start  (buf_bst_scan_start),
      .buf_bst_rtx         (buf_bst_rtx),
      .bst_buf_rtx_take    (bst_buf_rtx_take),
      .bst_buf_burst_start (bst_buf_burst_start),
      .bst_buf_fetch_valid (bst_buf_fetch_valid),
      .bst_buf_fetch       (bst_buf_fetch),
      .buf_bst_fetch_ready (buf_bst_fetch_ready),
      .buf_bst_data_valid  (buf_bst_data_valid),
      .buf_bst_data        (buf_bst_data),
      .buf_bst_data_last   (),
      .bst_buf_data_ready  (1'b1),
      .buf_bst_oldest_seq  (buf_bst_oldest_seq),
      .buf_bst_drain       (),
      .bst_buf_next_seq    (bst_buf_next_seq),
      .bst_buf_linkdown    (1'b0),
      .ack_buf_peer_valid  (ack_buf_peer_valid),
      .ack_buf_peer        (ack_buf_peer),
      .buf_ack_pbm_rd_en   (buf_ack_pbm_rd_en),
      .buf_ack_pbm_rd_addr (buf_ack_pbm_rd_addr),
      .ack_buf_pbm_rd_data (ack_buf_pbm_rd_data),
      .buf_ack_scan_busy   (buf_ack_scan_busy),
      .hqt_buf_list_ready  (hqt_buf_list_ready),
      .buf_hqt_held_rd_en  (buf_hqt_held_rd_en),
      .buf_hqt_held_rd_addr(buf_hqt_held_rd_addr),
      .hqt_buf_held_rd_data(hqt_buf_held_rd_data),
      .buf_csr_cnt         (buf_csr_cnt)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PEER BITMAP AND HELD LIST MODELS
  // Both answer one cycle after the read; the held list answers zero without one
  logic [63:0] peer_words[WORDS];
  logic [63:0] held_words[WORDS];

  always_ff @(posedge clk) begin
    if (buf_ack_pbm_rd_en) begin
      ack_buf_pbm_rd_data <= peer_words[buf_ack_pbm_rd_addr];
    end
    hqt_buf_held_rd_data <= buf_hqt_held_rd_en ? held_words[buf_hqt_held_rd_addr] : '0;
  end

  // Every peer bitmap read comes with the held read of the same word
  always @(posedge clk) begin
    if (rst_n && ((buf_hqt_held_rd_en !== buf_ack_pbm_rd_en) ||
                  (buf_ack_pbm_rd_en && (buf_hqt_held_rd_addr !== buf_ack_pbm_rd_addr)))) begin
      $error("cycle %0d: held read %0b at %0d, peer bitmap read %0b at %0d", cyc,
             buf_hqt_held_rd_en, buf_hqt_held_rd_addr, buf_ack_pbm_rd_en, buf_ack_pbm_rd_addr);
      errors++;
    end
  end

  // REFERENCE MODEL
  // Per seq: bound and not yet freed, expired at creation, SKIP sent, and
  // queued for a resend by a scan that did not list it
  bit                        live                                                 [FRAGS];
  bit                        expired                                              [FRAGS];
  bit                        skip                                                 [FRAGS];
  bit                        queued                                               [FRAGS];
  bit                        acked                                                [FRAGS];
  bit                        listed                                               [FRAGS];
  bit                        want_send                                            [FRAGS];
  bit                        want_skip                                            [FRAGS];
  bit                        got_send                                             [FRAGS];
  bit                        got_skip                                             [FRAGS];
  int unsigned               want_frees;
  int unsigned               want_expiries;
  int unsigned               lowest_open;  // lowest seq not resolved by the model

  // PLANNER MODEL
  // Takes a shown candidate at most every other cycle, as the planner does
  bit                        take_en;
  bit                        take_gap;
  int unsigned               frees;
  logic        [CLASS_W-1:0] freed_cls_last;
  int unsigned               expiries;
  int unsigned               takes_wrong;

  assign bst_buf_rtx_take = take_en && buf_bst_rtx_valid && !take_gap;

  int unsigned start_cyc;  // last scan start
  int unsigned read_cyc;  // last peer bitmap read
  int unsigned starts;

  always @(posedge clk) begin
    take_gap <= bst_buf_rtx_take;
    if (buf_bst_scan_start) begin
      start_cyc = cyc;
      starts++;
    end
    if (buf_ack_pbm_rd_en) begin
      read_cyc = cyc;
    end
    if (buf_ing_freed_valid) begin
      frees++;
      freed_cls_last = buf_ing_freed_cls;
    end
    if (buf_csr_cnt[CNT_FRAG_EXPIRED] != '0) begin
      expiries++;
    end
    if (bst_buf_rtx_take) begin
      if (buf_bst_rtx.seq >= SEQ_W'(FRAGS)) begin
        takes_wrong++;
      end else if (buf_bst_rtx.expired) begin
        got_skip[buf_bst_rtx.seq] = 1'b1;
      end else begin
        got_send[buf_bst_rtx.seq] = 1'b1;
      end
    end
  end

  // The oldest seq never passes a seq still unresolved
  always @(posedge clk) begin
    if (rst_n && seq_lt(SEQ_W'(lowest_open), buf_bst_oldest_seq)) begin
      $error("cycle %0d: oldest seq %0d passed unresolved seq %0d", cyc, buf_bst_oldest_seq,
             lowest_open);
      errors++;
    end
  end

  // STIMULUS
  // Inputs change at the falling edge, and outputs are read there
  task automatic step();
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    cfg                 = '0;
    cfg.lifetime_us     = TIME_US_W'(LIFETIME);
    ing_buf_free_pop    = 1'b0;
    ing_buf_desc_valid  = 1'b0;
    ing_buf_desc        = '0;
    ing_buf_wr_valid    = 1'b0;
    ing_buf_wr_addr     = '0;
    ing_buf_wr_data     = '0;
    bst_buf_fetch_valid = 1'b0;
    bst_buf_fetch       = '0;
    ing_buf_drop_valid  = 1'b0;
    ing_buf_drop_handle = '0;
    bst_buf_bind_valid  = 1'b0;
    bst_buf_bind        = '0;
    bst_buf_burst_start = 1'b0;
    bst_buf_next_seq    = '0;
    ack_buf_peer_valid  = 1'b0;
    ack_buf_peer        = '0;
    hqt_buf_list_ready  = 1'b1;
    take_en             = 1'b0;
    for (int w = 0; w < WORDS; w++) begin
      peer_words[w] = '0;
      held_words[w] = '0;
    end
  endtask

  task automatic pulse_burst_start();
    step();
    bst_buf_burst_start = 1'b1;
    step();
    bst_buf_burst_start = 1'b0;
  endtask

  // One single-block fragment: pop a block, write its descriptor, bind its seq
  task automatic send_frag(int unsigned seq, bit old);
    logic [BLK_W-1:0] blk;
    step();
    while (!buf_ing_free_valid) begin
      step();
    end
    blk = buf_ing_free_blk;
    ing_buf_free_pop = 1'b1;
    step();
    ing_buf_free_pop        = 1'b0;
    ing_buf_desc_valid      = 1'b1;
    ing_buf_desc            = '0;
    ing_buf_desc.len_m1     = LEN_W'(BLOCK_BYTES - 1);
    ing_buf_desc.nblk       = FRAG_BLKS_W'(1);
    ing_buf_desc.first_blk  = blk;
    ing_buf_desc.last_blk   = blk;
    ing_buf_desc.created_us = TIME_US_W'(old ? NOW - LIFETIME - 100 : NOW - 10);
    step();
    ing_buf_desc_valid = 1'b0;
    bst_buf_bind_valid = 1'b1;
    bst_buf_bind       = '{handle: blk, seq: SEQ_W'(seq), class_seq: SEQ_W'(seq), brk: 1'b0};
    step();
    bst_buf_bind_valid = 1'b0;
    bst_buf_next_seq   = SEQ_W'(seq + 1);
    live[seq]          = 1'b1;
    expired[seq]       = old;
  endtask

  // An unsent fragment of class 1 dropped in the cycle that a class 0 fragment
  // is bound: the drop is taken at once and frees its own chain after the bind
  task automatic drop_with_bind(int unsigned seq);
    logic        [BLK_W-1:0] blk         [2];
    int unsigned             frees_at;
    int unsigned             waited;
    int unsigned             drop_errors;
    drop_errors = errors;
    for (int i = 0; i < 2; i++) begin
      step();
      while (!buf_ing_free_valid) begin
        step();
      end
      blk[i] = buf_ing_free_blk;
      ing_buf_free_pop = 1'b1;
      step();
      ing_buf_free_pop        = 1'b0;
      ing_buf_desc_valid      = 1'b1;
      ing_buf_desc            = '0;
      ing_buf_desc.cls        = CLASS_W'(1 - i);
      ing_buf_desc.len_m1     = LEN_W'(BLOCK_BYTES - 1);
      ing_buf_desc.nblk       = FRAG_BLKS_W'(1);
      ing_buf_desc.first_blk  = blk[i];
      ing_buf_desc.last_blk   = blk[i];
      ing_buf_desc.created_us = TIME_US_W'(NOW - 10);
      step();
      ing_buf_desc_valid = 1'b0;
    end
    step();
    frees_at            = frees;
    ing_buf_drop_valid  = 1'b1;
    ing_buf_drop_handle = blk[0];
    bst_buf_bind_valid  = 1'b1;
    bst_buf_bind        = '{handle: blk[1], seq: SEQ_W'(seq), class_seq: SEQ_W'(seq), brk: 1'b0};
    if (!buf_ing_drop_ready) begin
      $error("drop with bind: drop not ready in the cycle of the bind");
      errors++;
    end
    step();
    // The handle port moves on, so a late read of it would free the bound chain
    ing_buf_drop_valid  = 1'b0;
    ing_buf_drop_handle = blk[1];
    bst_buf_bind_valid  = 1'b0;
    bst_buf_next_seq    = SEQ_W'(seq + 1);
    waited              = 0;
    while ((frees == frees_at) && (waited < 64)) begin
      step();
      waited++;
    end
    if ((frees != frees_at + 1) || (freed_cls_last != CLASS_W'(1))) begin
      $error("drop with bind: %0d chains freed, the last of class %0d, expected one of class 1",
             frees - frees_at, freed_cls_last);
      errors++;
    end
    repeat (8) step();
    if (frees != frees_at + 1) begin
      $error("drop with bind: %0d chains freed, expected 1", frees - frees_at);
      errors++;
    end
    $display("drop with bind: chain freed %0d cycles after the drop, %0s", waited,
             (errors == drop_errors) ? "ok" : "FAILED");
  endtask

  // A beat written in the cycle that a fetch of it is taken: the fetch reads it
  // while it still waits in the store's write stage, behind the bank conflict
  // with that very read
  task automatic read_staged_beat();
    logic        [ BLK_W-1:0] blk;
    logic        [BEAT_W-1:0] beat;
    int unsigned              waited;
    step();
    while (!buf_ing_free_valid) begin
      step();
    end
    blk = buf_ing_free_blk;
    ing_buf_free_pop = 1'b1;
    step();
    ing_buf_free_pop = 1'b0;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      beat[32*w+:32] = 32'h5a00_0000 + w;
    end
    ing_buf_wr_valid     = 1'b1;
    ing_buf_wr_addr      = BEAT_ADDR_W'({blk, 2'b00});
    ing_buf_wr_data      = beat;
    bst_buf_fetch_valid  = 1'b1;
    bst_buf_fetch.handle = blk;
    bst_buf_fetch.len_m1 = LEN_W'(BEAT_BYTES - 1);
    if (!buf_ing_wr_ready || !buf_bst_fetch_ready) begin
      $error("read of a staged beat: write ready %0b, fetch ready %0b", buf_ing_wr_ready,
             buf_bst_fetch_ready);
      errors++;
    end
    step();
    ing_buf_wr_valid    = 1'b0;
    bst_buf_fetch_valid = 1'b0;
    waited              = 0;
    while (!buf_bst_data_valid && (waited < 16)) begin
      step();
      waited++;
    end
    if (!buf_bst_data_valid || (buf_bst_data !== beat)) begin
      $error("read of a staged beat: valid %0b, data %0h, expected %0h", buf_bst_data_valid,
             buf_bst_data[31:0], beat[31:0]);
      errors++;
    end
    $display("read of a staged beat: beat back %0d cycles after the fetch, %0s", waited + 1,
             (buf_bst_data_valid && (buf_bst_data === beat)) ? "ok" : "FAILED");
  endtask

  function automatic bit in_list(int unsigned seq, int unsigned ranges[$]);
    for (int i = 0; i + 1 < ranges.size(); i += 2) begin
      if ((seq >= ranges[i]) && (seq < ranges[i+1])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One peer ACK: base and end, the seqs acknowledged in [base, end) as
  // [from, to) pairs, the peer-held list as pairs, the cycles the list stays
  // not ready after the ACK, and whether the planner takes the candidates
  task automatic ack_round(string name, int unsigned base, int unsigned end_seq,
                           int unsigned acks[$], int unsigned held[$], int unsigned late, bit take);
    int unsigned frees_at;
    int unsigned expiries_at;
    int unsigned starts_at;
    int unsigned begin_cyc;
    int unsigned quiet;
    int unsigned round_errors;

    round_errors = errors;

    // Expected outcome, from the model's state before the ACK
    want_frees    = 0;
    want_expiries = 0;
    lowest_open   = FRAGS;
    for (int w = 0; w < WORDS; w++) begin
      peer_words[w] = '0;
      held_words[w] = '0;
    end
    for (int unsigned s = 0; s < FRAGS; s++) begin
      acked[s]     = (s < base) || ((s < end_seq) && in_list(s, acks));
      listed[s]    = in_list(s, held);
      want_send[s] = 1'b0;
      want_skip[s] = 1'b0;
      got_send[s]  = 1'b0;
      got_skip[s]  = 1'b0;
      if ((s >= base) && (s < end_seq) && acked[s]) begin
        peer_words[s/64][s%64] = 1'b1;
      end
      if (listed[s]) begin
        held_words[s/64][s%64] = 1'b1;
      end
      if (!live[s]) begin
        continue;
      end
      if (!acked[s] && (lowest_open == FRAGS)) begin
        lowest_open = s;
      end
      if (acked[s]) begin
        want_frees += skip[s] ? 0 : 1;
      end else if (skip[s] || expired[s]) begin
        want_skip[s] = 1'b1;
      end else if (!listed[s] || queued[s]) begin
        want_send[s] = 1'b1;
      end
    end

    // ACK, with the list late when asked
    while (buf_ack_scan_busy) begin
      step();
    end
    frees_at           = frees;
    expiries_at        = expiries;
    starts_at          = starts;
    hqt_buf_list_ready = (late == 0);
    ack_buf_peer_valid = 1'b1;
    ack_buf_peer       = '{base: SEQ_W'(base), end_seq: SEQ_W'(end_seq)};
    begin_cyc          = cyc;
    step();
    ack_buf_peer_valid = 1'b0;
    for (int unsigned c = 0; c < late; c++) begin
      if ((starts != starts_at) || (read_cyc >= begin_cyc) || !buf_ack_scan_busy ||
          buf_bst_rtx_idle) begin
        $error("%s: scan began or the store went idle before the list was ready", name);
        errors++;
        break;
      end
      step();
    end
    if (late != 0) begin
      hqt_buf_list_ready = 1'b1;
      begin_cyc          = cyc;
    end
    step();

    // Scan to the end, then a burst that takes the candidates
    while (buf_ack_scan_busy) begin
      step();
    end
    // The store shows the start a cycle after the scan starts, which is the
    // cycle of the ACK or, when the list comes late, the cycle it turns ready
    if ((starts != starts_at + 1) || (start_cyc != begin_cyc + 1)) begin
      $error("%s: %0d scan starts, the last shown %0d cycles after the list was ready, not 1",
             name, starts - starts_at, start_cyc - begin_cyc);
      errors++;
    end
    if (read_cyc - begin_cyc > SCAN_BUDGET) begin
      $error("%s: scan ended %0d cycles after the list was ready, budget %0d", name,
             read_cyc - begin_cyc, SCAN_BUDGET);
      errors++;
    end
    pulse_burst_start();
    take_en = take;
    quiet   = 0;
    for (int c = 0; (c < 3000) && (quiet < 16); c++) begin
      step();
      quiet = (buf_bst_rtx_idle || !take) ? quiet + 1 : 0;
    end
    take_en = 1'b0;
    repeat (64) step();

    // Compare and move the model on
    for (int unsigned s = 0; s < FRAGS; s++) begin
      if (take && (got_send[s] != want_send[s])) begin
        $error("%s: seq %0d resent %0b, expected %0b (listed %0b)", name, s, got_send[s],
               want_send[s], listed[s]);
        errors++;
      end
      if (take && (got_skip[s] != want_skip[s])) begin
        $error("%s: seq %0d sent as SKIP %0b, expected %0b (listed %0b)", name, s, got_skip[s],
               want_skip[s], listed[s]);
        errors++;
      end
      if (!take && got_send[s]) begin
        $error("%s: seq %0d taken without a take", name, s);
        errors++;
      end
      if (!live[s]) begin
        continue;
      end
      if (acked[s]) begin
        live[s]   = 1'b0;
        queued[s] = 1'b0;
      end else if (want_skip[s]) begin
        want_expiries += (expired[s] && !skip[s]) ? 1 : 0;
        skip[s] = 1'b1;
      end else if (want_send[s]) begin
        queued[s] = !take;
      end
    end
    if (frees - frees_at != want_frees + want_expiries) begin
      $error("%s: %0d chains freed, expected %0d acknowledged and %0d expired", name,
             frees - frees_at, want_frees, want_expiries);
      errors++;
    end
    if (expiries - expiries_at != want_expiries) begin
      $error("%s: %0d expiries, expected %0d", name, expiries - expiries_at, want_expiries);
      errors++;
    end
    if (takes_wrong != 0) begin
      $error("%s: %0d candidates with a seq never sent", name, takes_wrong);
      errors++;
    end
    $display("%s: %0d resent, %0d SKIP, %0d freed, list ready %0d cycles late, %0s", name, count(
             want_send), count(want_skip), frees - frees_at, late,
             (errors == round_errors) ? "ok" : "FAILED");
  endtask

  function automatic int unsigned count(bit flags[FRAGS]);
    int unsigned n;
    n = 0;
    for (int unsigned s = 0; s < FRAGS; s++) begin
      n += flags[s];
    end
    return n;
  endfunction

  // ROUNDS
  int unsigned evens[$];
  int unsigned none [$];

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    errors      = 0;
    takes_wrong = 0;
    lowest_open = 0;
    frees       = 0;
    expiries    = 0;
    starts      = 0;
    start_cyc   = 0;
    read_cyc    = 0;
    take_gap    = 1'b0;
    for (int unsigned s = 0; s < FRAGS; s++) begin
      live[s]    = 1'b0;
      expired[s] = 1'b0;
      skip[s]    = 1'b0;
      queued[s]  = 1'b0;
    end
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    repeat (4) step();

    // Burst 0: every seq new; seqs 61, 129 and 151 have outlived their lifetime
    pulse_burst_start();
    for (int unsigned s = 0; s < FIRST; s++) begin
      send_frag(s, (s == 61) || (s == 129) || (s == 151));
    end
    repeat (8) step();

    // The even seqs from 10 up are acknowledged. The list crosses the word
    // edges at 64 and 128, and holds acknowledged seqs (60, 64, 66, 128, 130,
    // 190) and expired ones (61, 129).
    for (int unsigned s = 10; s < FIRST; s += 2) begin
      evens.push_back(s);
      evens.push_back(s + 1);
    end
    ack_round("list late, held across word edges", 10, FIRST, evens, {60, 69, 126, 131, 190, 191},
              300 + (seed % 7), 1'b1);

    // The list empties: the held seqs go again, the expired ones as SKIP
    ack_round("list emptied", 10, FIRST, evens, none, 0, 1'b1);

    // Seqs 11 to 39 listed, 13 and 15 acknowledged; nothing taken, so the
    // unlisted missing seqs stay queued
    evens.push_back(13);
    evens.push_back(14);
    evens.push_back(15);
    evens.push_back(16);
    ack_round("listed, not taken", 10, FIRST, evens, {11, 40, 61, 62}, 0, 1'b0);

    // Every seq listed: those queued before stay queued and go, the newly
    // listed do not, and the SKIP pending go as SKIP
    ack_round("queued before listed", 10, FIRST, evens, {11, 200}, 17, 1'b1);

    // Base past 100 frees every seq below it, listed or not
    ack_round("base moved, list empty", 100, FIRST, evens, none, 0, 1'b1);

    // Burst 1: seqs 200 to 239, seq 233 past its lifetime. The peer received up to 214, so
    // its end is 215, and holds 217 and the tail from 222 on, above that end. Only the tail's
    // listed seqs stay back; the expired one goes as SKIP.
    pulse_burst_start();
    for (int unsigned s = FIRST; s < FRAGS; s++) begin
      send_frag(s, s == 233);
    end
    repeat (8) step();
    evens.push_back(FIRST);
    evens.push_back(215);
    ack_round("burst tail held above the end", 100, 215, evens, {217, 218, 222, FRAGS}, 0, 1'b1);

    // The same list with the end moved past the tail by an acknowledgment of 225
    evens.push_back(225);
    evens.push_back(226);
    ack_round("held tail below a later end", 100, 226, evens, {217, 218, 222, FRAGS}, 23, 1'b1);

    // The list empties: the tail not acknowledged goes again
    ack_round("tail list emptied", 100, 226, evens, none, 0, 1'b1);

    drop_with_bind(FRAGS);
    read_staged_beat();

    if (errors == 0) begin
      $display("PASS tb_txbuf_harq BUF_BYTES=%0d seed %0d", BUF_BYTES, seed);
    end else begin
      $display("FAIL tb_txbuf_harq BUF_BYTES=%0d seed %0d: %0d errors", BUF_BYTES, seed, errors);
    end
    $finish;
  end

endmodule
