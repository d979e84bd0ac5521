// Held bitmap scan of the request section: maximal runs of held seqs in [base, end), 16 a cycle.
module bnh_harq_rx_req_scan
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW = 8192
) (
    input logic clk,
    input logic rst_n,
    input logic abort,  // link-down
    input logic start,

    input logic [SEQ_W-1:0] base,
    input logic [SEQ_W-1:0] end_seq,

    // Held bitmap, a read held until granted
    output logic        held_rd_en,
    output logic [ 7:0] held_rd_addr,
    input  logic        held_rd_gnt,
    input  logic [63:0] held_rd_data,

    // Range entries in ascending order, up to 16 a cycle
    output logic                          out_valid,
    output logic [             4:0]       out_count,
    output logic [BEAT_BYTES/4-1:0][31:0] out_words,
    output logic                          out_last
);

  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned CHUNK_W = WIN_W - 5;  // chunk index, 0 to WORDS
  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned CQ_CNT_W = $clog2(CQ_DEPTH + 1);
  localparam int unsigned SLOTS = BEAT_BYTES / 4;
  localparam int unsigned RANK_W = 7;
  localparam int unsigned GROUPS = 8;  // of eight bits, for the ranks

  function automatic logic [3:0] ones(logic [7:0] bits);
    logic [3:0][1:0] pairs;
    logic [1:0][2:0] quads;
    for (int i = 0; i < 4; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    return 4'(quads[0]) + 4'(quads[1]);
  endfunction

  // Inclusive sums of the groups, in log2(GROUPS) levels
  function automatic logic [GROUPS-1:0][RANK_W-1:0] prefix(logic [GROUPS-1:0][RANK_W-1:0] lead);
    logic [GROUPS-1:0][RANK_W-1:0] sums;
    logic [GROUPS-1:0][RANK_W-1:0] prev;
    sums = lead;
    for (int step = 1; step < GROUPS; step = step * 2) begin
      prev = sums;
      for (int g = step; g < GROUPS; g++) begin
        sums[g] = prev[g] + prev[g-step];
      end
    end
    return sums;
  endfunction

  // SNAPSHOT
  logic               run_q;
  logic [  SEQ_W-1:0] base_q;
  logic [        5:0] tail_q;  // seqs in the last chunk, 0 for 64
  logic [CHUNK_W-1:0] chunks_q;
  logic [CHUNK_W-1:0] words_q;
  logic [  SEQ_W-1:0] span;
  logic               empty_q;

  assign span = end_seq - base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      base_q   <= '0;
      tail_q   <= '0;
      chunks_q <= '0;
      words_q  <= '0;
      empty_q  <= 1'b0;
    end else begin
      empty_q <= start && !abort && (span == '0);
      if (abort) begin
        run_q <= 1'b0;
      end else if (start) begin
        run_q    <= span != '0;
        base_q   <= base;
        tail_q   <= span[5:0];
        chunks_q <= CHUNK_W'((span + 16'd63) >> 6);
        words_q  <= CHUNK_W'((span + 16'(base[5:0]) + 16'd63) >> 6);
      end else if (out_valid && out_last) begin
        run_q <= 1'b0;
      end
    end
  end

  // READS
  // A read that loses the bitmap port to the receive side is asked again in the next cycle
  logic [ CHUNK_W-1:0] rd_step_q;
  logic                rd_want;
  logic                rd_issue;
  logic [   WORD_AW:0] rd_word;
  logic                q_valid_q;
  logic                q_read_q;
  logic [ CHUNK_W-1:0] q_step_q;
  logic [CQ_CNT_W-1:0] cq_count;
  logic                cq_push;
  logic                cq_pop;
  logic                cq_ready;

  assign rd_want = run_q && (rd_step_q <= chunks_q) &&
                   ((32'(cq_count) + 32'(q_valid_q)) < CQ_DEPTH);
  assign held_rd_en = rd_want && (rd_step_q < words_q);
  assign rd_issue = rd_want && (!held_rd_en || held_rd_gnt);
  assign rd_word = base_q[WIN_W:6] + (WORD_AW + 1)'(rd_step_q);
  assign held_rd_addr = 8'(rd_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_step_q <= '0;
      q_valid_q <= 1'b0;
      q_read_q  <= 1'b0;
      q_step_q  <= '0;
    end else begin
      if (start || abort) begin
        rd_step_q <= '0;
      end else if (rd_issue) begin
        rd_step_q <= rd_step_q + CHUNK_W'(1);
      end
      q_valid_q <= rd_issue && !abort && !start;
      q_read_q  <= held_rd_en && held_rd_gnt;
      q_step_q  <= rd_step_q;
    end
  end

  // CHUNKS RELATIVE TO BASE
  logic [       63:0] q_word;
  logic [       63:0] prev_word_q;
  logic [      127:0] pair;
  logic [       63:0] chunk_bits;
  logic [CHUNK_W-1:0] chunk_index;
  logic               chunk_last;
  logic [       63:0] tail_mask;

  assign q_word      = q_read_q ? held_rd_data : '0;
  assign pair        = {q_word, prev_word_q};
  assign chunk_index = q_step_q - CHUNK_W'(1);
  assign chunk_last  = chunk_index == (chunks_q - CHUNK_W'(1));
  assign tail_mask   = (tail_q != 6'd0) ? ((64'd1 << tail_q) - 64'd1) : '1;
  assign chunk_bits  = 64'(pair >> base_q[5:0]) & (chunk_last ? tail_mask : '1);
  assign cq_push     = q_valid_q && (q_step_q != '0) && run_q;

  always_ff @(posedge clk) begin
    if (q_valid_q) begin
      prev_word_q <= q_word;
    end
  end

  logic [CHUNK_W+64:0] cq_data;
  logic                cq_valid;

  bnh_fifo #(
      .WIDTH(CHUNK_W + 65),
      .DEPTH(CQ_DEPTH)
  ) u_chunks (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (start || abort),
      .push      (cq_push),
      .push_data ({chunk_index, chunk_last, chunk_bits}),
      .push_ready(cq_ready),
      .pop       (cq_pop),
      .pop_data  (cq_data),
      .pop_valid (cq_valid),
      .count     (cq_count)
  );

  // STAGE 1: RUN EDGES
  // An end edge at i closes a run whose last seq is i - 1; a run still open at the end of the
  // last chunk closes at 64
  logic                    s1_valid_q;
  logic                    s1_last_q;
  logic [  SEQ_W-1:0]      s1_seq_q;
  logic                    s1_open_q;
  logic [       63:0]      s1_starts_q;
  logic [       64:0]      s1_ends_q;
  logic [ GROUPS-2:0][3:0] s1_start_groups_q;  // starts in each group of eight bits but the last
  logic [ GROUPS-1:0][3:0] s1_end_groups_q;
  logic [        3:0]      s1_end_top_q;  // ends in bits 56 to 64
  logic                    carry_q;
  logic                    s1_load;
  logic                    s1_free;
  logic [CHUNK_W-1:0]      c_index;
  logic                    c_last;
  logic [       63:0]      c_bits;
  logic [       63:0]      c_prev;
  logic [       63:0]      c_starts;
  logic [       64:0]      c_ends;

  assign {c_index, c_last, c_bits} = cq_data;
  assign c_prev = {c_bits[62:0], carry_q};
  assign c_starts = c_bits & ~c_prev;
  assign c_ends = {c_last && c_bits[63], ~c_bits & c_prev};
  assign s1_load = cq_valid && s1_free;
  assign cq_pop = s1_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      carry_q    <= 1'b0;
    end else if (start || abort) begin
      s1_valid_q <= 1'b0;
      carry_q    <= 1'b0;
    end else begin
      if (s1_load) begin
        s1_valid_q <= 1'b1;
        carry_q    <= c_bits[63];
      end else if (s1_free) begin
        s1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_load) begin
      s1_last_q   <= c_last;
      s1_seq_q    <= base_q + SEQ_W'({c_index, 6'b000000});
      s1_open_q   <= carry_q;
      s1_starts_q <= c_starts;
      s1_ends_q   <= c_ends;
      for (int g = 0; g < GROUPS - 1; g++) begin
        s1_start_groups_q[g] <= ones(c_starts[8*g+:8]);
      end
      for (int g = 0; g < GROUPS; g++) begin
        s1_end_groups_q[g] <= ones(c_ends[8*g+:8]);
      end
      s1_end_top_q <= ones(c_ends[63:56]) + 4'(c_ends[64]);
    end
  end

  // STAGE 2: RANKS, TWO CHUNKS IN A WINDOW
  // Entries are taken 16 a cycle across the boundary of the current chunk and the next, so a chunk
  // of 17 to 32 runs costs no extra cycle unless the entries themselves pass 16 a cycle
  typedef struct packed {
    logic                    last;
    logic [SEQ_W-1:0]        seq;
    logic                    open;
    logic [63:0]             starts;
    logic [64:0]             ends;
    logic [63:0][RANK_W-1:0] start_rank;
    logic [64:0][RANK_W-1:0] end_rank;
    logic [RANK_W-1:0]       count;
    logic                    has_start;
    logic [SEQ_W-1:0]        top_first;   // first seq of the run still open at its end
  } ranked_t;

  ranked_t                          ranked;
  ranked_t                          nxt_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ranked_t                          cur_q;  // its count goes on in rem_q
  /* verilator lint_on UNUSEDSIGNAL */

  logic                             cur_valid_q;
  logic                             nxt_valid_q;
  logic    [RANK_W-1:0]             used_q;  // entries of the current chunk already sent
  logic    [RANK_W-1:0]             rem_q;  // and those left
  logic                             cur_done;
  logic                             s2_take;
  logic    [RANK_W-1:0]             from_next;  // entries of the next chunk sent now
  logic    [RANK_W-1:0]             nxt_avail;
  logic    [       4:0]             sent;
  logic    [RANK_W-1:0]             end_count;
  logic    [      63:0][RANK_W-1:0] start_rank;
  logic    [      64:0][RANK_W-1:0] end_rank;
  logic    [       5:0]             top_start;
  logic    [ SEQ_W-1:0]             open_first_q;
  logic    [ SEQ_W-1:0]             nxt_open_first;

  // A rank is the offset of its group, a prefix over the group counts of stage 1, plus the edges
  // before it in its group
  always_comb begin
    logic [GROUPS-1:0][RANK_W-1:0] start_lead;
    logic [GROUPS-1:0][RANK_W-1:0] end_lead;
    logic [GROUPS-1:0][RANK_W-1:0] start_base;
    logic [GROUPS-1:0][RANK_W-1:0] end_base;
    start_lead[0] = RANK_W'(s1_open_q);
    end_lead[0]   = '0;
    for (int g = 1; g < GROUPS; g++) begin
      start_lead[g] = RANK_W'(s1_start_groups_q[g-1]);
      end_lead[g]   = RANK_W'(s1_end_groups_q[g-1]);
    end
    start_base = prefix(start_lead);
    end_base   = prefix(end_lead);
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < 8; j++) begin
        start_rank[8*g+j] = start_base[g] +
            RANK_W'(ones(s1_starts_q[8*g+:8] & 8'((9'd1 << j) - 9'd1)));
        end_rank[8*g+j] = end_base[g] + RANK_W'(ones(s1_ends_q[8*g+:8] & 8'((9'd1 << j) - 9'd1)));
      end
    end
    end_rank[64] = end_base[GROUPS-1] + RANK_W'(s1_end_groups_q[GROUPS-1]);
    end_count    = end_base[GROUPS-1] + RANK_W'(s1_end_top_q);
    top_start    = '0;
    for (int i = 0; i < 64; i++) begin
      if (s1_starts_q[i]) begin
        top_start = 6'(i);
      end
    end
  end

  assign ranked.last = s1_last_q;
  assign ranked.seq = s1_seq_q;
  assign ranked.open = s1_open_q;
  assign ranked.starts = s1_starts_q;
  assign ranked.ends = s1_ends_q;
  assign ranked.start_rank = start_rank;
  assign ranked.end_rank = end_rank;
  assign ranked.count = end_count;
  assign ranked.has_start = |s1_starts_q;
  assign ranked.top_first = s1_seq_q + SEQ_W'(top_start);

  assign cur_done = cur_valid_q && (rem_q <= RANK_W'(SLOTS));
  assign nxt_avail = nxt_valid_q ? nxt_q.count : '0;
  assign from_next = !cur_done ? '0 :
      ((nxt_avail < (RANK_W'(SLOTS) - rem_q)) ? nxt_avail : (RANK_W'(SLOTS) - rem_q));
  assign sent = !cur_valid_q ? '0 : !cur_done ? 5'(SLOTS) : 5'(rem_q + from_next);
  assign s2_take = !cur_valid_q || cur_done || !nxt_valid_q;
  assign s1_free = !s1_valid_q || s2_take;
  assign nxt_open_first = cur_q.has_start ? cur_q.top_first : open_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      nxt_valid_q  <= 1'b0;
      used_q       <= '0;
      rem_q        <= '0;
      open_first_q <= '0;
    end else if (start || abort) begin
      cur_valid_q  <= 1'b0;
      nxt_valid_q  <= 1'b0;
      used_q       <= '0;
      rem_q        <= '0;
      open_first_q <= '0;
    end else begin
      if (cur_done) begin
        open_first_q <= nxt_open_first;
      end
      if (cur_valid_q && !cur_done) begin
        used_q <= used_q + RANK_W'(SLOTS);
        rem_q  <= rem_q - RANK_W'(SLOTS);
        if (!nxt_valid_q) begin
          nxt_valid_q <= s1_valid_q;
        end
      end else if (cur_done && nxt_valid_q) begin
        used_q      <= from_next;
        rem_q       <= nxt_q.count - from_next;
        nxt_valid_q <= s1_valid_q;
      end else begin
        cur_valid_q <= s1_valid_q;
        used_q      <= '0;
        rem_q       <= end_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cur_valid_q && !cur_done) begin
      if (!nxt_valid_q) begin
        nxt_q <= ranked;
      end
    end else if (cur_done && nxt_valid_q) begin
      cur_q <= nxt_q;
      nxt_q <= ranked;
    end else begin
      cur_q <= ranked;
    end
  end

  // STAGE 3: EDGE PICK
  // Slot r takes entry used + r of the current chunk, or entry r - rem of the next one
  logic                  s3_valid_q;
  logic                  s3_last_q;
  logic [SEQ_W-1:0]      s3_cur_seq_q;
  logic [SEQ_W-1:0]      s3_nxt_seq_q;
  logic [SEQ_W-1:0]      s3_cur_open_q;
  logic [SEQ_W-1:0]      s3_nxt_open_q;
  logic [SLOTS-1:0]      s3_next_q;  // the slot's entry is of the next chunk
  logic [SLOTS-1:0]      s3_use_open_q;  // its run opened in an earlier chunk
  logic [      4:0]      s3_count_q;
  logic [SLOTS-1:0][6:0] s3_first_pos_q;
  logic [SLOTS-1:0][6:0] s3_end_pos_q;
  logic [SLOTS-1:0][6:0] first_pos;
  logic [SLOTS-1:0][6:0] end_pos;
  logic [SLOTS-1:0]      in_next;
  logic [SLOTS-1:0]      use_open;

  always_comb begin
    for (int r = 0; r < SLOTS; r++) begin
      logic [RANK_W-1:0] cur_rank;
      logic [RANK_W-1:0] nxt_rank;
      logic [       6:0] cur_first;
      logic [       6:0] cur_end;
      logic [       6:0] nxt_first;
      logic [       6:0] nxt_end;
      cur_rank  = used_q + RANK_W'(r);
      nxt_rank  = RANK_W'(r) - rem_q;
      cur_first = '0;
      cur_end   = '0;
      nxt_first = '0;
      nxt_end   = '0;
      for (int i = 0; i < 64; i++) begin
        if (cur_q.starts[i] && (cur_q.start_rank[i] == cur_rank)) begin
          cur_first = cur_first | 7'(i);
        end
        if (nxt_q.starts[i] && (nxt_q.start_rank[i] == nxt_rank)) begin
          nxt_first = nxt_first | 7'(i);
        end
      end
      for (int i = 0; i < 65; i++) begin
        if (cur_q.ends[i] && (cur_q.end_rank[i] == cur_rank)) begin
          cur_end = cur_end | 7'(i);
        end
        if (nxt_q.ends[i] && (nxt_q.end_rank[i] == nxt_rank)) begin
          nxt_end = nxt_end | 7'(i);
        end
      end
      in_next[r] = RANK_W'(r) >= rem_q;
      first_pos[r] = in_next[r] ? nxt_first : cur_first;
      end_pos[r] = in_next[r] ? nxt_end : cur_end;
      use_open[r]  = in_next[r] ? (nxt_q.open && (nxt_rank == '0)) :
          (cur_q.open && (cur_rank == '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else begin
      s3_valid_q <= cur_valid_q && !start && !abort;
      s3_last_q  <= cur_done && cur_q.last && !start && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (cur_valid_q) begin
      s3_cur_seq_q   <= cur_q.seq;
      s3_nxt_seq_q   <= nxt_q.seq;
      s3_cur_open_q  <= open_first_q;
      s3_nxt_open_q  <= nxt_open_first;
      s3_next_q      <= in_next;
      s3_use_open_q  <= use_open;
      s3_count_q     <= sent;
      s3_first_pos_q <= first_pos;
      s3_end_pos_q   <= end_pos;
    end
  end

  // STAGE 4: ENTRY WORDS
  req_range_t [SLOTS-1:0] words;

  always_comb begin
    for (int r = 0; r < SLOTS; r++) begin
      logic [SEQ_W-1:0] chunk_seq;
      logic [SEQ_W-1:0] open_first;
      logic [SEQ_W-1:0] first;
      logic [SEQ_W-1:0] last_end;
      chunk_seq = s3_next_q[r] ? s3_nxt_seq_q : s3_cur_seq_q;
      open_first = s3_next_q[r] ? s3_nxt_open_q : s3_cur_open_q;
      first = s3_use_open_q[r] ? open_first : chunk_seq + SEQ_W'(s3_first_pos_q[r]);
      last_end = chunk_seq + SEQ_W'(s3_end_pos_q[r]);
      words[r].first = first;
      words[r].count = (32'(r) < 32'(s3_count_q)) ? (last_end - first) : '0;
      if (32'(r) >= 32'(s3_count_q)) begin
        words[r].first = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      out_count <= '0;
    end else begin
      out_valid <= (s3_valid_q || empty_q) && !start && !abort;
      out_last  <= (s3_last_q || empty_q) && !start && !abort;
      out_count <= empty_q ? '0 : s3_count_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      out_words <= words;
    end
  end

  // Reached only by a wrong stream; the bound checker reports it
  /* verilator lint_off UNUSEDSIGNAL */
  logic cq_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cq_overflow = cq_push && !cq_ready;

endmodule
