// Held queue of the HARQ receiver under a kept store, patch mapper and CRC table that act at random.
module bnh_harq_rx_held_fv
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 8192,
    localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES,
    localparam int unsigned HELD = 2 * HARQ_KEEP,
    localparam int unsigned KEEP_W = $clog2(HARQ_KEEP),
    localparam int unsigned PAY_BEAT_W = LEN_W - BEAT_W_LOG,
    localparam int unsigned TAG_W = 2  // record fields told apart by the proof
) (
    input logic clk,
    input logic rst_n,

    // Environment choices
    input logic                  any_flush,
    input logic                  any_start,           // a burst with a region starts
    input logic                  any_data,            // it is a DATA burst, and asks for a bank
    input logic                  any_plain_end,       // a burst without a region ends
    input logic                  any_rxc_done,        // the receive check finishes a burst
    input logic                  any_feed_none,
    input logic                  any_offer,
    input logic                  any_ir_end,
    input logic                  any_feed_go,
    input logic                  any_done_in,
    input logic                  any_replay_end,
    input logic                  any_hold_valid,
    input logic [     TAG_W-1:0] any_hold_cls,
    input logic [     TAG_W-1:0] any_hold_seq,
    input logic [     TAG_W-1:0] any_hold_class_seq,
    input logic                  any_patch_valid,
    input logic [HELD_IDX_W-1:0] any_patch_idx,
    input logic [PAY_BEAT_W-1:0] any_patch_beat,
    input logic                  any_patch_ready,
    input logic                  any_done_valid,
    input logic                  any_done_failed,
    input logic                  any_done_hit,
    input logic [    KEEP_W-1:0] any_done_first,
    input logic [    KEEP_W-1:0] any_done_last,
    input logic                  any_query_ready,
    input logic                  any_match,
    input logic                  any_verdict_ready
);

  localparam int unsigned CRC_LAT = 5;
  localparam int unsigned COUNT_W = KEEP_W + 1;
  localparam int unsigned OWED_W = 4;
  localparam int unsigned VQ_W = $clog2(HELD + 1);

  typedef enum logic [2:0] {
    BANK_FREE  = 3'd0,
    BANK_FILL  = 3'd1,
    BANK_WAIT  = 3'd2,
    BANK_QUEUE = 3'd3,
    BANK_FEED  = 3'd4
  } bank_state_e;

  typedef enum logic [1:0] {
    REC_IDLE    = 2'd0,
    REC_LIVE    = 2'd1,
    REC_QUERIED = 2'd2
  } rec_state_e;

  // KEPT STORE MODEL
  // Bank states as the kept store keeps them: a bank is given to a DATA burst at its start when
  // free, or when it is filling and has no kept codeword yet; the next burst heard leaves it
  // waiting for IR, or free when nothing was kept; the IR end queues it and the replay frees it.
  // Both banks can be queued, and the one queued first is replayed first.
  bank_state_e [1:0] bank_q;
  logic        [1:0] kept_q;  // the bank has a kept codeword
  logic        [1:0] avail;
  logic              alloc_valid;
  logic              alloc_bank;
  logic              fill_valid;
  logic              fill_bank;
  logic              queue_any;
  logic              queue_bank;
  logic              queue_first_q;
  logic              heard_next;
  logic              feed_any;
  logic              feed_start;
  logic              replay_end;
  logic              done_taken;
  logic              feed_hold;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      avail[b] = (bank_q[b] == BANK_FREE) || ((bank_q[b] == BANK_FILL) && !kept_q[b]);
    end
  end

  assign heard_next = any_start || any_plain_end;
  assign alloc_valid = any_start && any_data && (|avail) && !any_flush;
  assign alloc_bank = !avail[0];
  assign fill_valid = (bank_q[0] == BANK_FILL) || (bank_q[1] == BANK_FILL);
  assign fill_bank = bank_q[0] != BANK_FILL;
  assign queue_any = (bank_q[0] == BANK_QUEUE) || (bank_q[1] == BANK_QUEUE);
  assign queue_bank = ((bank_q[0] == BANK_QUEUE) && (bank_q[1] == BANK_QUEUE)) ? queue_first_q :
      (bank_q[0] != BANK_QUEUE);
  assign feed_any = (bank_q[0] == BANK_FEED) || (bank_q[1] == BANK_FEED);
  assign feed_start = any_feed_go && queue_any && !feed_any && !feed_hold && !any_flush;
  // The replay's end comes after its last done record has gone to the patch mapper
  assign done_taken = any_done_in && feed_any && !any_flush;
  assign replay_end = any_replay_end && feed_any && !done_taken && !any_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q        <= '{BANK_FREE, BANK_FREE};
      kept_q        <= '0;
      queue_first_q <= 1'b0;
    end else if (any_flush) begin
      bank_q <= '{BANK_FREE, BANK_FREE};
      kept_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (alloc_valid && (alloc_bank == 1'(b))) begin
          bank_q[b] <= BANK_FILL;
          kept_q[b] <= 1'b0;
        end else if (heard_next && (bank_q[b] == BANK_FILL)) begin
          bank_q[b] <= (kept_q[b] || any_offer) ? BANK_WAIT : BANK_FREE;
        end else if (any_ir_end && (bank_q[b] == BANK_WAIT)) begin
          bank_q[b] <= BANK_QUEUE;
          if (bank_q[1-b] != BANK_QUEUE) begin
            queue_first_q <= 1'(b);
          end
        end else if (feed_start && (queue_bank == 1'(b))) begin
          bank_q[b] <= BANK_FEED;
        end else if (replay_end && (bank_q[b] == BANK_FEED)) begin
          bank_q[b] <= BANK_FREE;
        end
        if (any_offer && (bank_q[b] == BANK_FILL) && !(alloc_valid && (alloc_bank == 1'(b)))) begin
          kept_q[b] <= 1'b1;
        end
        if (replay_end && (bank_q[b] == BANK_FEED)) begin
          kept_q[b] <= 1'b0;
        end
      end
    end
  end

  // DESIGN UNDER PROOF
  // A hold's class, seq and class_seq take a few values, enough to tell the records apart. Its
  // offset, length and CRC fields pass through to other units and stay zero.
  hold_rec_t any_hold;

  always_comb begin
    any_hold           = '0;
    any_hold.cls       = CLASS_W'(any_hold_cls);
    any_hold.seq       = SEQ_W'(any_hold_seq);
    any_hold.class_seq = SEQ_W'(any_hold_class_seq);
  end

  logic                           hold_room;
  logic                           span_valid;
  logic                           span_bank;
  logic          [BYTE_CNT_W-1:0] span_offset;
  logic          [     LEN_W-1:0] span_len_m1;
  logic                           hold_patch_valid;
  logic                           hold_patch_bank;
  logic          [HELD_IDX_W-1:0] hold_patch_idx;
  logic          [BYTE_CNT_W-1:0] hold_patch_offset;
  logic          [     LEN_W-1:0] hold_patch_len_m1;
  logic                           clear_patch_valid;
  logic                           clear_patch_bank;
  logic                           start_patch_valid;
  logic                           start_patch_bank;
  logic                           ro_patch_ready;
  logic                           done_patch_ready;
  logic                           hold_crc_valid;
  logic          [HELD_IDX_W-1:0] hold_crc_idx;
  logic          [          31:0] hold_crc_crc;
  logic          [          31:0] hold_crc_trailer;
  logic                           query_valid;
  logic          [HELD_IDX_W-1:0] query_idx;
  logic                           patch_valid;
  patch_addr_t                    patch_addr;
  logic          [BEAT_BYTES-1:0] patch_mask;
  logic          [    BEAT_W-1:0] patch_xor;
  logic                           verdict_valid;
  harq_verdict_t                  verdict;
  logic                           crc_valid;
  logic          [HELD_IDX_W-1:0] crc_idx;
  logic          [HELD_IDX_W-1:0] done_first;
  logic          [HELD_IDX_W-1:0] done_last;
  logic                           done_valid;

  bnh_harq_rx_held #(
      .BUF_BYTES(BUF_BYTES)
  ) u_held (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_flush           (any_flush),
      .kept_held_alloc_valid(alloc_valid),
      .kept_held_alloc_bank (alloc_bank),
      .kept_held_feed_start (feed_start),
      .kept_held_feed_bank  (queue_bank),
      .kept_held_feed_none  (any_feed_none),
      .kept_held_replay_end (replay_end),
      .kept_held_done_taken (done_taken),
      .held_kept_feed_hold  (feed_hold),
      .hrx_held_start       (any_start && !any_flush),
      .hrx_held_end         (any_plain_end),
      .hrx_held_end_region  (1'b0),
      .rxc_held_done        (any_rxc_done),
      .rxc_hqr_hold_valid   (any_hold_valid),
      .rxc_hqr_hold         (any_hold),
      .hqr_rxc_hold_room    (hold_room),
      .held_kept_span_valid (span_valid),
      .held_kept_span_bank  (span_bank),
      .held_kept_span_offset(span_offset),
      .held_kept_span_len_m1(span_len_m1),
      .hold_patch_valid     (hold_patch_valid),
      .hold_patch_bank      (hold_patch_bank),
      .hold_patch_idx       (hold_patch_idx),
      .hold_patch_offset    (hold_patch_offset),
      .hold_patch_len_m1    (hold_patch_len_m1),
      .clear_patch_valid    (clear_patch_valid),
      .clear_patch_bank     (clear_patch_bank),
      .start_patch_valid    (start_patch_valid),
      .start_patch_bank     (start_patch_bank),
      .patch_ro_valid       (any_patch_valid),
      .ro_patch_ready       (ro_patch_ready),
      .patch_ro_idx         (any_patch_idx),
      .patch_ro_beat        (any_patch_beat),
      .patch_ro_mask        ('1),
      .patch_ro_xor         ('0),
      .patch_done_valid     (done_valid),
      .done_patch_ready     (done_patch_ready),
      .patch_done_failed    (any_done_failed),
      .patch_done_hit       (any_done_hit),
      .patch_done_first     (done_first),
      .patch_done_last      (done_last),
      .hold_crc_valid       (hold_crc_valid),
      .hold_crc_idx         (hold_crc_idx),
      .hold_crc_crc         (hold_crc_crc),
      .hold_crc_trailer     (hold_crc_trailer),
      .query_crc_valid      (query_valid),
      .crc_query_ready      (any_query_ready),
      .query_crc_idx        (query_idx),
      .crc_verdict_valid    (crc_valid),
      .crc_verdict_idx      (crc_idx),
      .crc_verdict_match    (any_match),
      .hqr_ror_patch_valid  (patch_valid),
      .hqr_ror_patch_addr   (patch_addr),
      .hqr_ror_patch_mask   (patch_mask),
      .hqr_ror_patch_xor    (patch_xor),
      .ror_hqr_patch_ready  (any_patch_ready),
      .hqr_rxc_verdict_valid(verdict_valid),
      .hqr_rxc_verdict      (verdict),
      .rxc_hqr_verdict_ready(any_verdict_ready)
  );

  // PATCH MAPPER MODEL
  // Done records leave in the order they came, with first and last records that never fall and
  // lie below the bank's record count
  logic [ OWED_W-1:0] mapper_owed_q;
  logic               done_go;
  logic [COUNT_W-1:0] bank_holds_q  [2];  // holds since the bank was given
  logic               feed_bank_q;
  logic [ KEEP_W-1:0] first_floor_q;
  logic [ KEEP_W-1:0] last_floor_q;

  assign done_valid = any_done_valid && (mapper_owed_q != '0);
  assign done_first = HELD_IDX_W'({feed_bank_q, any_done_first});
  assign done_last = HELD_IDX_W'({feed_bank_q, any_done_last});
  assign done_go = done_valid && done_patch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mapper_owed_q <= '0;
      feed_bank_q   <= 1'b0;
      first_floor_q <= '0;
      last_floor_q  <= '0;
    end else if (any_flush) begin
      mapper_owed_q <= '0;
    end else begin
      mapper_owed_q <= mapper_owed_q + OWED_W'(done_taken) - OWED_W'(done_go);
      if (feed_start) begin
        feed_bank_q   <= queue_bank;
        first_floor_q <= '0;
        last_floor_q  <= '0;
      end else if (done_go && any_done_hit) begin
        first_floor_q <= any_done_first;
        last_floor_q  <= any_done_last;
      end
    end
  end

  // CRC TABLE MODEL
  // Exactly CRC_LAT cycles from a query taken to its answer
  logic [CRC_LAT-1:0]                 crc_pipe_valid_q;
  logic [CRC_LAT-1:0][HELD_IDX_W-1:0] crc_pipe_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_pipe_valid_q <= '0;
    end else begin
      crc_pipe_valid_q <= {crc_pipe_valid_q[CRC_LAT-2:0], query_valid && any_query_ready};
    end
  end

  always_ff @(posedge clk) begin
    crc_pipe_idx_q <= {crc_pipe_idx_q[CRC_LAT-2:0], query_idx};
  end

  assign crc_valid = crc_pipe_valid_q[CRC_LAT-1];
  assign crc_idx   = crc_pipe_idx_q[CRC_LAT-1];

  // SHADOW RECORDS
  // Each record is idle, live from its hold, or queried until its verdict is sent
  rec_state_e [HELD-1:0]           rec_q;
  hold_rec_t  [HELD-1:0]           rec_hold_q;
  logic       [HELD-1:0][KEEP_W:0] vq_q;  // queried records in verdict order
  logic       [VQ_W-1:0]           vq_count_q;
  logic                            hold_go;
  logic                            query_go;
  logic                            verdict_go;
  logic       [KEEP_W:0]           hold_rec;
  logic       [KEEP_W:0]           query_rec;
  logic       [KEEP_W:0]           verdict_rec;
  logic       [     1:0]           replay_run_q;  // from a replay's start until its records end
  logic       [     1:0]           end_seen_q;
  logic       [     1:0]           bank_idle;
  logic                            feed_hold_q;
  logic       [     1:0]           nokept_hold_q;  // a hold came before the bank's first offer

  assign hold_go = hold_patch_valid;
  assign query_go = query_valid && any_query_ready;
  assign verdict_go = verdict_valid && any_verdict_ready;
  assign hold_rec = (KEEP_W + 1)'(hold_patch_idx);
  assign query_rec = (KEEP_W + 1)'(query_idx);
  assign verdict_rec = vq_q[0];

  always_comb begin
    bank_idle = '1;
    for (int r = 0; r < HELD; r++) begin
      if (rec_q[r] != REC_IDLE) begin
        bank_idle[r/HARQ_KEEP] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q         <= '0;
      vq_count_q    <= '0;
      replay_run_q  <= '0;
      end_seen_q    <= '0;
      feed_hold_q   <= 1'b0;
      nokept_hold_q <= '0;
      bank_holds_q  <= '{default: '0};
    end else if (any_flush) begin
      rec_q         <= '0;
      vq_count_q    <= '0;
      replay_run_q  <= '0;
      end_seen_q    <= '0;
      feed_hold_q   <= 1'b0;
      nokept_hold_q <= '0;
      bank_holds_q  <= '{default: '0};
    end else begin
      feed_hold_q <= feed_hold;
      if (hold_go) begin
        rec_q[hold_rec] <= REC_LIVE;
      end
      if (query_go) begin
        rec_q[query_rec] <= REC_QUERIED;
      end
      if (verdict_go) begin
        rec_q[verdict_rec] <= REC_IDLE;
        for (int i = 0; i < HELD - 1; i++) begin
          vq_q[i] <= vq_q[i+1];
        end
      end
      if (query_go) begin
        vq_q[VQ_W'(vq_count_q-VQ_W'(verdict_go))] <= query_rec;
      end
      vq_count_q <= vq_count_q + VQ_W'(query_go) - VQ_W'(verdict_go);

      for (int b = 0; b < 2; b++) begin
        if (feed_start && (queue_bank == 1'(b))) begin
          replay_run_q[b] <= 1'b1;
          end_seen_q[b]   <= 1'b0;
        end else if (replay_run_q[b] && end_seen_q[b] && (mapper_owed_q == '0) && bank_idle[b]) begin
          replay_run_q[b] <= 1'b0;
        end
        if (replay_end && (feed_bank_q == 1'(b))) begin
          end_seen_q[b] <= 1'b1;
        end
        if (alloc_valid && (alloc_bank == 1'(b))) begin
          bank_holds_q[b]  <= '0;
          nokept_hold_q[b] <= 1'b0;
        end else if (hold_go && (hold_patch_bank == 1'(b))) begin
          bank_holds_q[b] <= bank_holds_q[b] + COUNT_W'(1);
          if (!kept_q[b] && !any_offer) begin
            nokept_hold_q[b] <= 1'b1;
          end
        end else if (any_offer && (bank_q[b] == BANK_FILL)) begin
          nokept_hold_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_go) begin
      rec_hold_q[hold_rec] <= any_hold;
    end
  end

  logic flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= any_flush;
    end
  end

  // Bursts heard and not yet finished by the receive check
  logic [2:0] heard_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_count_q <= '0;
    end else begin
      heard_count_q <= heard_count_q + 3'(any_start && !any_flush) + 3'(any_plain_end) -
          3'(any_rxc_done);
    end
  end

  // ASSUMPTIONS
  // Only the proof's first cycle has a known value
  logic init_q = 1'b0;

  always_ff @(posedge clk) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  always_comb begin
    if (init_q && rst_n) begin
      // The receive check holds only with room
      assume (!any_hold_valid || hold_room);
      // A held fragment lies over a kept codeword of its burst, which the decoder offers before the
      // next burst is heard
      assume (!(any_hold_valid && hold_room && (bank_q[hold_patch_bank] == BANK_FREE)));
      assume (!(any_hold_valid && hold_room && !kept_q[hold_patch_bank] &&
                ((bank_q[hold_patch_bank] != BANK_FILL) || heard_next)));
      assume (!(heard_next && fill_valid && nokept_hold_q[fill_bank]));
      // The receive check finishes the bursts heard in order, one done pulse each
      assume (!(any_rxc_done && (heard_count_q == '0)));
      assume (!(heard_next && (heard_count_q >= 3'd6)));
      // Done records name records of the bank replayed, never falling
      if (any_done_valid && any_done_hit) begin
        assume (any_done_first <= any_done_last);
        assume (COUNT_W'(any_done_last) < bank_holds_q[feed_bank_q]);
        assume (any_done_first >= first_floor_q);
        assume (any_done_last >= last_floor_q);
      end
      // Payload patches name a record of the bank replayed
      assume (!any_patch_valid || (any_patch_idx[HELD_IDX_W-1:KEEP_W] == (HELD_IDX_W - KEEP_W)'(feed_bank_q)));
    end
  end

  // PROPERTIES
  always_comb begin
    if (init_q && rst_n) begin
      // Holds take an idle record of the filling bank, never one of a bank being resolved
      if (hold_go) begin
        assert (hold_patch_idx < HELD_IDX_W'(HELD));
        assert (hold_patch_idx[KEEP_W] == hold_patch_bank);
        assert (rec_q[hold_rec] == REC_IDLE);
        assert (!replay_run_q[hold_patch_bank]);
      end
      // Each record is queried once, while live
      if (query_go) begin
        assert (query_idx < HELD_IDX_W'(HELD));
        assert (rec_q[query_rec] == REC_LIVE);
      end
      // Each verdict ends the oldest queried record and carries its fields
      if (verdict_go) begin
        assert (vq_count_q != '0);
        assert (verdict.cls == rec_hold_q[verdict_rec].cls);
        assert (verdict.seq == rec_hold_q[verdict_rec].seq);
        assert (verdict.class_seq == rec_hold_q[verdict_rec].class_seq);
      end
      // A flush ends every record as flushed. A verdict taken in its cycle is void, and none is
      // offered after it.
      if (flush_q) begin
        assert (!verdict_valid);
      end
      // The next replay may start only once every record of the last one has ended
      if (feed_start) begin
        assert (replay_run_q == '0);
      end
      // A bank is given to a new burst only with its records ended, or under its own replay
      if (alloc_valid) begin
        assert (bank_idle[alloc_bank] || replay_run_q[alloc_bank]);
      end
    end
  end

`ifdef COVER
  logic reuse_q;  // a bank resolved and given again

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_q <= 1'b0;
    end else if (replay_run_q[0] && end_seen_q[0] && (mapper_owed_q == '0) && bank_idle[0] &&
                 !any_flush) begin
      reuse_q <= 1'b1;
    end
  end

  always_comb begin
    if (init_q && rst_n) begin
      cover (verdict_go && verdict.deliver);
      cover (verdict_go && !verdict.deliver && (vq_count_q == VQ_W'(2)));
      cover (any_flush && (bank_idle != '1));
      cover (reuse_q && hold_go && (hold_patch_bank == 1'b0) && (rec_q[1] == REC_IDLE));
      cover (hold_go && (hold_patch_bank == 1'b1) && replay_run_q[1'b0] && !bank_idle[0]);
    end
  end
`endif

endmodule
