// Held queue of the HARQ receiver: held records by bank, patch addressing and late verdicts.
module bnh_harq_rx_held
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES  = BUF_BYTES_MAX,
    localparam int unsigned HARQ_KEEP  = BUF_BYTES / HARQ_KEEP_BYTES,
    localparam int unsigned PAY_BEAT_W = LEN_W - BEAT_W_LOG
) (
    input logic clk,
    input logic rst_n,
    input logic link_flush, // link-down: every record, patch and verdict is dropped

    // Bank events of the kept store
    input  logic kept_held_alloc_valid,
    input  logic kept_held_alloc_bank,
    input  logic kept_held_feed_start,
    input  logic kept_held_feed_bank,
    input  logic kept_held_feed_none,    // the bank got no IR entry: release every record
    input  logic kept_held_replay_end,
    input  logic kept_held_done_taken,   // a done record entered the patch mapper
    output logic held_kept_feed_hold,

    // Bursts heard, and the receive check's done pulse for each, in the same order
    input logic hrx_held_start,       // a burst with a region starts
    input logic hrx_held_end,
    input logic hrx_held_end_region,  // with end: the burst sent a region to the decoder
    input logic rxc_held_done,

    // Holds from the receive check
    input  logic      rxc_hqr_hold_valid,
    input  hold_rec_t rxc_hqr_hold,
    output logic      hqr_rxc_hold_room,

    // Blocks under each held fragment, for the kept store
    output logic                  held_kept_span_valid,
    output logic                  held_kept_span_bank,
    output logic [BYTE_CNT_W-1:0] held_kept_span_offset,
    output logic [     LEN_W-1:0] held_kept_span_len_m1,

    // Record loads and table control of the patch mapper
    output logic                  hold_patch_valid,
    output logic                  hold_patch_bank,
    output logic [HELD_IDX_W-1:0] hold_patch_idx,
    output logic [BYTE_CNT_W-1:0] hold_patch_offset,
    output logic [     LEN_W-1:0] hold_patch_len_m1,
    output logic                  clear_patch_valid,
    output logic                  clear_patch_bank,
    output logic                  start_patch_valid,
    output logic                  start_patch_bank,

    // Payload patches by record, and done records, from the patch mapper
    input  logic                  patch_ro_valid,
    output logic                  ro_patch_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Indices stay below 2 * HARQ_KEEP
    input  logic [HELD_IDX_W-1:0] patch_ro_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [PAY_BEAT_W-1:0] patch_ro_beat,
    input  logic [BEAT_BYTES-1:0] patch_ro_mask,
    input  logic [    BEAT_W-1:0] patch_ro_xor,
    input  logic                  patch_done_valid,
    output logic                  done_patch_ready,
    input  logic                  patch_done_failed,
    input  logic                  patch_done_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bank bits name the bank being replayed
    input  logic [HELD_IDX_W-1:0] patch_done_first,
    input  logic [HELD_IDX_W-1:0] patch_done_last,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record loads and verdict queries of the CRC table
    output logic                  hold_crc_valid,
    output logic [HELD_IDX_W-1:0] hold_crc_idx,
    output logic [          31:0] hold_crc_crc,
    output logic [          31:0] hold_crc_trailer,
    output logic                  query_crc_valid,
    input  logic                  crc_query_ready,
    output logic [HELD_IDX_W-1:0] query_crc_idx,
    input  logic                  crc_verdict_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [HELD_IDX_W-1:0] crc_verdict_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  crc_verdict_match,

    // Payload patches to the reorder store
    output logic                         hqr_ror_patch_valid,
    output patch_addr_t                  hqr_ror_patch_addr,
    output logic        [BEAT_BYTES-1:0] hqr_ror_patch_mask,
    output logic        [    BEAT_W-1:0] hqr_ror_patch_xor,
    input  logic                         ror_hqr_patch_ready,

    // Late verdicts to the receive check
    output logic          hqr_rxc_verdict_valid,
    output harq_verdict_t hqr_rxc_verdict,
    input  logic          rxc_hqr_verdict_ready
);

  // SIZES
  localparam int unsigned HELD = 2 * HARQ_KEEP;
  localparam int unsigned KEEP_W = $clog2(HARQ_KEEP);
  localparam int unsigned COUNT_W = KEEP_W + 1;
  localparam int unsigned SPAN_DEPTH = 4;  // failed spans not yet passed by the verdict pointer
  localparam int unsigned SPAN_CNT_W = $clog2(SPAN_DEPTH + 1);
  localparam int unsigned VERDICT_DEPTH = 8;
  localparam int unsigned VERDICT_CNT_W = $clog2(VERDICT_DEPTH + 1);
  localparam int unsigned CRC_LAT = 5;  // query taken to verdict of the CRC table
  localparam int unsigned OWED_W = 4;  // done records inside the patch mapper
  localparam int unsigned HEARD_DEPTH = 8;  // bursts heard and not yet finished by the receive check
  localparam int unsigned HEARD_W = $clog2(HEARD_DEPTH);

  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   seq;
    logic [SEQ_W-1:0]   class_seq;
  } held_rec_t;

  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   class_seq;
  } patch_rec_t;

  typedef struct packed {
    logic [KEEP_W-1:0] first;
    logic [KEEP_W-1:0] last;
  } span_t;

  typedef struct packed {
    logic valid;
    logic failed;
  } query_t;

  function automatic logic [HELD_IDX_W-1:0] held_idx(logic bank, logic [KEEP_W-1:0] local_idx);
    return HELD_IDX_W'({bank, local_idx});
  endfunction

  // BURSTS IN THE RECEIVE CHECK
  // The receive check finishes the bursts heard in order with one done pulse each, and its holds
  // are fragments of the oldest burst it has not finished. A burst with a region enters this
  // queue at its start and any other at its end, which is the order of the done pulses. While two
  // bursts with a region are unfinished, a hold can belong to either, so none is taken. A bank is
  // not replayed while its burst is unfinished, because that burst's holds can still come.
  typedef struct packed {
    logic valid;
    logic region;
    logic has_bank;
    logic bank;
  } heard_t;

  heard_t [HEARD_DEPTH-1:0] heard_q;
  logic   [    HEARD_W-1:0] heard_head_q;
  logic   [    HEARD_W-1:0] heard_tail_q;
  logic   [      HEARD_W:0] regions_q;  // unfinished bursts with a region
  logic                     hold_has_bank_q;  // the newest burst with a region has a bank
  logic                     hold_bank_q;
  logic                     plain_push;
  logic                     heard_pop;
  heard_t                   start_entry;
  logic   [            1:0] bank_open;

  assign plain_push = hrx_held_end && !hrx_held_end_region;
  assign heard_pop = rxc_held_done && heard_q[heard_head_q].valid;
  assign start_entry = '{
          valid: 1'b1,
          region: 1'b1,
          has_bank: kept_held_alloc_valid,
          bank: kept_held_alloc_bank
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_q         <= '0;
      heard_head_q    <= '0;
      heard_tail_q    <= '0;
      regions_q       <= '0;
      hold_has_bank_q <= 1'b0;
      hold_bank_q     <= 1'b0;
    end else begin
      // A burst without a region that ends in the cycle of a start was heard first
      if (plain_push) begin
        heard_q[heard_tail_q] <= '{valid: 1'b1, region: 1'b0, has_bank: 1'b0, bank: 1'b0};
      end
      if (hrx_held_start) begin
        heard_q[heard_tail_q+HEARD_W'(plain_push)] <= start_entry;
      end
      if (heard_pop) begin
        heard_q[heard_head_q].valid <= 1'b0;
      end
      // The banks are emptied at link-down, but the done pulses of earlier bursts still come
      if (link_flush) begin
        for (int i = 0; i < HEARD_DEPTH; i++) begin
          heard_q[i].has_bank <= 1'b0;
        end
      end
      heard_tail_q <= heard_tail_q + HEARD_W'(plain_push) + HEARD_W'(hrx_held_start);
      heard_head_q <= heard_head_q + HEARD_W'(heard_pop);
      regions_q <= regions_q + (HEARD_W + 1)'(hrx_held_start) -
          (HEARD_W + 1)'(heard_pop && heard_q[heard_head_q].region);
      if (link_flush) begin
        hold_has_bank_q <= 1'b0;
      end else if (hrx_held_start) begin
        hold_has_bank_q <= kept_held_alloc_valid;
        hold_bank_q     <= kept_held_alloc_bank;
      end
    end
  end

  always_comb begin
    bank_open = '0;
    for (int i = 0; i < HEARD_DEPTH; i++) begin
      if (heard_q[i].valid && heard_q[i].has_bank) begin
        bank_open[heard_q[i].bank] = 1'b1;
      end
    end
  end

  // BANKS
  // Records of a bank sit at indices bank * HARQ_KEEP upward in arrival order
  logic [1:0][COUNT_W-1:0] rec_count_q;
  logic                    hold_take;
  logic                    replay_active_q;
  logic                    replay_bank_q;
  logic                    release_all_q;  // the bank got no IR entry
  logic                    replay_finish;
  logic                    hold_blocked;
  logic [1:0]              clear_want;
  logic [1:0]              clear_pend_q;

  assign hold_blocked = replay_active_q && (replay_bank_q == hold_bank_q);

  // Room comes from registers. It does not wait for a kept codeword, because a fragment can end
  // before its block's offers arrive. It does not look at a bank given away in its cycle either:
  // a held fragment lies over kept codewords, which the decoder offers before the next burst is
  // heard, so the hold bank is not free then. A hold in a link-down cycle is dropped.
  assign hqr_rxc_hold_room = (regions_q == (HEARD_W + 1)'(1)) && hold_has_bank_q &&
      (rec_count_q[hold_bank_q] != COUNT_W'(HARQ_KEEP)) && !hold_blocked &&
      !clear_pend_q[hold_bank_q];
  assign hold_take = rxc_hqr_hold_valid && hqr_rxc_hold_room && !link_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count_q <= '0;
    end else if (link_flush) begin
      rec_count_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (kept_held_alloc_valid && (kept_held_alloc_bank == 1'(bank))) begin
          rec_count_q[bank] <= '0;
        end else if (hold_take && (hold_bank_q == 1'(bank))) begin
          rec_count_q[bank] <= rec_count_q[bank] + COUNT_W'(1);
        end
      end
    end
  end

  // HOLD INTAKE
  logic [HELD_IDX_W-1:0] hold_idx;

  assign hold_idx = held_idx(hold_bank_q, KEEP_W'(rec_count_q[hold_bank_q]));

  assign hold_patch_valid = hold_take;
  assign hold_patch_bank = hold_bank_q;
  assign hold_patch_idx = hold_idx;
  assign hold_patch_offset = rxc_hqr_hold.offset;
  assign hold_patch_len_m1 = rxc_hqr_hold.len_m1;

  assign held_kept_span_valid = hold_take;
  assign held_kept_span_bank = hold_bank_q;
  assign held_kept_span_offset = rxc_hqr_hold.offset;
  assign held_kept_span_len_m1 = rxc_hqr_hold.len_m1;

  assign hold_crc_valid = hold_take;
  assign hold_crc_idx = hold_idx;
  assign hold_crc_crc = rxc_hqr_hold.crc;
  assign hold_crc_trailer = rxc_hqr_hold.trailer;

  // A patch table is emptied when its bank is given to a new burst, or when the held queue has
  // resolved the bank's replay if that ends later. The port takes one bank a cycle, so a second
  // request waits a cycle, and holds into that bank wait with it.
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      clear_want[bank] = clear_pend_q[bank] ||
          (kept_held_alloc_valid && (kept_held_alloc_bank == 1'(bank)) &&
           !(replay_active_q && (replay_bank_q == 1'(bank)))) ||
          (replay_finish && (replay_bank_q == 1'(bank)));
    end
  end

  assign clear_patch_valid = |clear_want;
  assign clear_patch_bank  = !clear_want[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pend_q <= '0;
    end else if (link_flush) begin
      clear_pend_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        clear_pend_q[bank] <= clear_want[bank] && (clear_patch_bank != 1'(bank));
      end
    end
  end

  // RECORD TABLES
  // One copy answers patch lookups and the other verdicts, so neither waits
  held_rec_t  verdict_rd_rec;
  patch_rec_t patch_rd_rec;
  logic       verdict_rd_en;
  logic       patch_rd_en;

  bnh_ram_1r1w #(
      .DEPTH(HELD),
      .WIDTH($bits(held_rec_t))
  ) u_verdict_recs (
      .clk    (clk),
      .wr_en  (hold_take),
      .wr_addr($clog2(HELD)'(hold_idx)),
      .wr_data({rxc_hqr_hold.cls, rxc_hqr_hold.seq, rxc_hqr_hold.class_seq}),
      .rd_en  (verdict_rd_en),
      .rd_addr($clog2(HELD)'(crc_verdict_idx)),
      .rd_data(verdict_rd_rec)
  );

  bnh_ram_1r1w #(
      .DEPTH(HELD),
      .WIDTH($bits(patch_rec_t))
  ) u_patch_recs (
      .clk    (clk),
      .wr_en  (hold_take),
      .wr_addr($clog2(HELD)'(hold_idx)),
      .wr_data({rxc_hqr_hold.cls, rxc_hqr_hold.class_seq}),
      .rd_en  (patch_rd_en),
      .rd_addr($clog2(HELD)'(patch_ro_idx)),
      .rd_data(patch_rd_rec)
  );

  // PATCH ADDRESSING
  // A patch reads its record's class and class_seq, then waits in the output register
  logic                  lookup_valid_q;
  logic [PAY_BEAT_W-1:0] lookup_beat_q;
  logic [BEAT_BYTES-1:0] lookup_mask_q;
  logic [    BEAT_W-1:0] lookup_xor_q;
  logic                  ror_free;
  logic                  lookup_free;
  logic                  patch_busy;

  assign ror_free = !hqr_ror_patch_valid || ror_hqr_patch_ready;
  assign lookup_free = !lookup_valid_q || ror_free;
  assign ro_patch_ready = lookup_free && !link_flush;
  assign patch_rd_en = patch_ro_valid && ro_patch_ready;
  assign patch_busy = lookup_valid_q || hqr_ror_patch_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q      <= 1'b0;
      hqr_ror_patch_valid <= 1'b0;
    end else if (link_flush) begin
      lookup_valid_q      <= 1'b0;
      hqr_ror_patch_valid <= 1'b0;
    end else begin
      if (lookup_free) begin
        lookup_valid_q <= patch_ro_valid;
      end
      if (ror_free) begin
        hqr_ror_patch_valid <= lookup_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (patch_rd_en) begin
      lookup_beat_q <= patch_ro_beat;
      lookup_mask_q <= patch_ro_mask;
      lookup_xor_q  <= patch_ro_xor;
    end
    if (ror_free && lookup_valid_q) begin
      hqr_ror_patch_addr <= '{
          cls: patch_rd_rec.cls,
          class_seq: patch_rd_rec.class_seq,
          beat: lookup_beat_q
      };
      hqr_ror_patch_mask <= lookup_mask_q;
      hqr_ror_patch_xor <= lookup_xor_q;
    end
  end

  // REPLAY TRACKING
  // Done records arrive in kept order, and the first and last records a codeword spans never
  // fall, so every record below the latest first index is complete. A done record is taken only
  // once the patches before it have been accepted by the reorder store.
  logic [      COUNT_W-1:0] limit_q;  // records of the bank being replayed
  logic [      COUNT_W-1:0] complete_q;  // records below this index are complete
  logic [      COUNT_W-1:0] next_q;  // next record to query
  logic                     end_seen_q;
  logic [       OWED_W-1:0] owed_q;
  logic                     done_take;
  logic [       KEEP_W-1:0] done_first;
  logic [       KEEP_W-1:0] done_last;
  logic                     all_done;
  logic [      COUNT_W-1:0] bound;
  logic [VERDICT_CNT_W-1:0] credit_q;  // queried and not yet sent verdicts

  assign done_first = patch_done_first[KEEP_W-1:0];
  assign done_last = patch_done_last[KEEP_W-1:0];
  assign all_done = end_seen_q && (owed_q == '0);
  assign bound = all_done ? limit_q : complete_q;
  assign replay_finish = replay_active_q && all_done && (next_q == limit_q) && (credit_q == '0) &&
      !link_flush;
  assign held_kept_feed_hold = replay_active_q || bank_open[kept_held_feed_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      replay_bank_q   <= 1'b0;
      release_all_q   <= 1'b0;
      limit_q         <= '0;
      complete_q      <= '0;
      end_seen_q      <= 1'b0;
    end else if (link_flush) begin
      replay_active_q <= 1'b0;
      end_seen_q      <= 1'b0;
    end else if (kept_held_feed_start) begin
      replay_active_q <= 1'b1;
      replay_bank_q   <= kept_held_feed_bank;
      release_all_q   <= kept_held_feed_none;
      limit_q         <= rec_count_q[kept_held_feed_bank];
      complete_q      <= '0;
      end_seen_q      <= 1'b0;
    end else begin
      if (replay_finish) begin
        replay_active_q <= 1'b0;
      end
      if (kept_held_replay_end && replay_active_q) begin
        end_seen_q <= 1'b1;
      end
      if (done_take && patch_done_hit && (COUNT_W'(done_first) > complete_q)) begin
        complete_q <= COUNT_W'(done_first);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (link_flush) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(kept_held_done_taken) - OWED_W'(done_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_patch_valid <= 1'b0;
      start_patch_bank  <= 1'b0;
    end else begin
      start_patch_valid <= kept_held_feed_start && !link_flush;
      if (kept_held_feed_start) begin
        start_patch_bank <= kept_held_feed_bank;
      end
    end
  end

  // FAILED SPANS
  // Records under a codeword that failed again, merged when they touch, oldest first
  span_t                  span_q         [SPAN_DEPTH];
  logic  [SPAN_CNT_W-1:0] span_count_q;
  logic                   span_pop;
  logic                   span_push;
  logic                   span_merge;
  logic                   span_room;
  logic                   query_failed;
  logic  [    KEEP_W-1:0] span_tail_last;
  logic  [SPAN_CNT_W-1:0] span_at;

  assign span_tail_last = span_q[$clog2(SPAN_DEPTH)'(span_count_q-SPAN_CNT_W'(1))].last;
  assign span_room = span_count_q < SPAN_CNT_W'(SPAN_DEPTH);
  assign span_pop = (span_count_q != '0) && (COUNT_W'(span_q[0].last) < next_q);
  assign span_merge = (span_count_q != '0) && !(span_pop && (span_count_q == SPAN_CNT_W'(1))) &&
      (COUNT_W'(done_first) <= COUNT_W'(span_tail_last) + COUNT_W'(1));
  assign span_push = done_take && patch_done_hit && patch_done_failed && !span_merge;
  assign span_at = span_count_q - SPAN_CNT_W'(span_pop);
  assign query_failed = release_all_q ||
      ((span_count_q != '0) && (COUNT_W'(span_q[0].first) <= next_q));
  assign done_patch_ready = replay_active_q && !patch_busy && span_room && !link_flush;
  assign done_take = patch_done_valid && done_patch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_count_q <= '0;
    end else if (link_flush || kept_held_feed_start) begin
      span_count_q <= '0;
    end else begin
      span_count_q <= span_count_q - SPAN_CNT_W'(span_pop) + SPAN_CNT_W'(span_push);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < SPAN_DEPTH; entry++) begin
      if (span_push && (span_at == SPAN_CNT_W'(entry))) begin
        span_q[entry] <= '{first: done_first, last: done_last};
      end else if (span_pop && (entry < SPAN_DEPTH - 1)) begin
        span_q[entry] <= span_q[entry+1];
      end
    end
    // A merge extends the tail, which a pop in the same cycle has moved down by one
    if (done_take && patch_done_hit && patch_done_failed && span_merge &&
        (done_last > span_tail_last)) begin
      span_q[$clog2(SPAN_DEPTH)'(span_count_q-SPAN_CNT_W'(1)-SPAN_CNT_W'(span_pop))].last <=
          done_last;
    end
  end

  // VERDICT QUERIES
  // Every complete record is queried in index order, one a cycle. The CRC table answers after a
  // fixed latency and never stalls, so the failed flag travels in a shift register beside it.
  query_t [CRC_LAT-1:0] query_pipe_q;
  logic                 query_take;

  assign query_crc_valid = replay_active_q && (next_q < bound) && !span_pop &&
      (credit_q < VERDICT_CNT_W'(VERDICT_DEPTH)) && !link_flush;
  assign query_crc_idx = held_idx(replay_bank_q, KEEP_W'(next_q));
  assign query_take = query_crc_valid && crc_query_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q       <= '0;
      query_pipe_q <= '0;
    end else if (link_flush) begin
      next_q       <= '0;
      query_pipe_q <= '0;
    end else begin
      if (kept_held_feed_start) begin
        next_q <= '0;
      end else if (query_take) begin
        next_q <= next_q + COUNT_W'(1);
      end
      query_pipe_q <= {
        query_pipe_q[CRC_LAT-2:0], query_t'{valid: query_take, failed: query_failed}
      };
    end
  end

  // VERDICT QUEUE
  logic                              answer;
  logic                              answer_valid_q;
  logic                              answer_deliver_q;
  harq_verdict_t                     verdict_push;
  logic                              verdict_pop;
  logic                              verdict_any;

  // The credit count keeps the queue from overflowing, so its room and count are for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              verdict_push_ready;
  logic          [VERDICT_CNT_W-1:0] verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign answer = crc_verdict_valid && query_pipe_q[CRC_LAT-1].valid && !link_flush;
  assign verdict_rd_en = answer;

  // A verdict taken in a link-down cycle is void, because the queue's clear wins over a pop and the
  // receive check drops it too, so no flushed record gets a verdict
  assign hqr_rxc_verdict_valid = verdict_any;
  assign verdict_pop = hqr_rxc_verdict_valid && rxc_hqr_verdict_ready;


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else if (link_flush) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer;
    end
  end

  always_ff @(posedge clk) begin
    if (answer) begin
      answer_deliver_q <= crc_verdict_match && !query_pipe_q[CRC_LAT-1].failed;
    end
  end

  assign verdict_push = '{
          cls: verdict_rd_rec.cls,
          seq: verdict_rd_rec.seq,
          class_seq: verdict_rd_rec.class_seq,
          deliver: answer_deliver_q
      };

  bnh_fifo #(
      .WIDTH($bits(harq_verdict_t)),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdicts (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (link_flush),
      .push      (answer_valid_q),
      .push_data (verdict_push),
      .push_ready(verdict_push_ready),
      .pop       (verdict_pop),
      .pop_data  (hqr_rxc_verdict),
      .pop_valid (verdict_any),
      .count     (verdict_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (link_flush) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + VERDICT_CNT_W'(query_take) - VERDICT_CNT_W'(verdict_pop);
    end
  end



endmodule
