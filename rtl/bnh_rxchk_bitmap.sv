// Receive bitmap: duplicate check, verdict and SKIP marks, base and end tracking.
module bnh_rxchk_bitmap
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW     = 8192,
    parameter int unsigned PEND_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic harq,

    // Header check, answered two cycles later
    input  logic             hop_valid,
    input  logic             hop_skip,
    input  logic             hop_room,
    input  logic [SEQ_W-1:0] hop_seq,
    output logic             hres_valid,
    output logic             hres_skip,
    output logic             hres_accept,
    output logic             hres_nospace,

    // Verdicts of accepted fragments, in order
    input logic             vop_valid,
    input logic             vop_ok,
    input logic             vop_hold,   // held: set its held bit
    input logic [SEQ_W-1:0] vop_seq,

    // Late verdicts on held seqs, taken only while late_slot is high
    output logic             late_slot,
    input  logic             lop_ready,    // a late verdict can be taken now, so the reads wait
    input  logic             lop_valid,
    input  logic [SEQ_W-1:0] lop_seq,
    input  logic             lop_deliver,
    output logic             lres_valid,
    output logic             lres_held,    // the seq was still held
    output logic             lres_deliver,

    // Read port for the ACK builder, asked again until granted
    input  logic        ack_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 7:0] ack_rd_addr,  // upper bits zero in smaller builds
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        ack_rd_gnt,
    output logic [63:0] ack_rd_data,

    // Read port of the held bitmap, with the same rules
    input  logic        held_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 7:0] held_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        held_rd_gnt,
    output logic [63:0] held_rd_data,

    output logic [SEQ_W-1:0] base,
    output logic [SEQ_W-1:0] end_seq,
    output logic [SEQ_W-1:0] held_end,  // end_seq, or past the highest held seq above it
    output logic             busy
);

  // Two windows of words, so that no word ever holds seqs of two laps
  localparam int unsigned WORDS = 2 * WINDOW / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned VQ_DEPTH = PEND_DEPTH;  // every queued verdict is still pending
  localparam int unsigned VQ_AW = $clog2(VQ_DEPTH);
  localparam int unsigned PEND_AW = $clog2(PEND_DEPTH);
  localparam int unsigned CHUNK = (WORDS < 64) ? WORDS : 64;

  typedef enum logic [2:0] {
    OP_CHK  = 3'd0,
    OP_SKP  = 3'd1,
    OP_VER  = 3'd2,
    OP_BASE = 3'd3,
    OP_LATE = 3'd4
  } op_e;

  typedef logic [WORD_AW-1:0] word_t;
  typedef logic [WORDS-1:0] words_t;

  // HELPERS
  function automatic logic [6:0] first_one64(logic [63:0] value);
    logic [6:0] result;
    result = 7'd64;
    for (int i = 63; i >= 0; i--) begin
      if (value[i]) begin
        result = 7'(i);
      end
    end
    return result;
  endfunction

  // Lowest set bit, searched in chunks of at most 64
  function automatic logic [WORD_AW:0] first_one_words(words_t value);
    logic [WORD_AW:0] result;
    logic [CHUNK-1:0] part;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [6:0] pos;
    /* verilator lint_on UNUSEDSIGNAL */
    result = (WORD_AW + 1)'(WORDS);
    for (int c = WORDS / CHUNK - 1; c >= 0; c--) begin
      part = value[c*CHUNK+:CHUNK];
      pos  = first_one64(64'(part));
      if (part != '0) begin
        result = (WORD_AW + 1)'(c * CHUNK) + (WORD_AW + 1)'(pos);
      end
    end
    return result;
  endfunction

  function automatic words_t below_mask(word_t index);
    return (words_t'(1) << index) - words_t'(1);
  endfunction

  // Words from first up to last, circularly, last excluded
  function automatic words_t span_mask(word_t first, word_t last);
    if (first < last) begin
      return ~below_mask(first) & below_mask(last);
    end else if (first > last) begin
      return ~below_mask(first) | below_mask(last);
    end else begin
      return '0;
    end
  endfunction

  // STATE
  logic   [SEQ_W-1:0] base_q;
  logic   [SEQ_W-1:0] end_q;
  logic   [SEQ_W-1:0] held_end_q;
  words_t             live;  // RAM word holds data of the current lap
  words_t             full;  // word all ones
  word_t              base_word;
  logic   [      5:0] base_off;

  assign base_word = base_q[WIN_W:6];
  assign base_off  = base_q[5:0];

  // VERDICT QUEUE
  logic [VQ_DEPTH-1:0][SEQ_W+1:0] vq_data;
  logic [   VQ_AW-1:0]            vq_head;
  logic [   VQ_AW-1:0]            vq_tail;
  logic [     VQ_AW:0]            vq_count;
  logic                           vq_pop;

  always_ff @(posedge clk) begin
    if (vop_valid) begin
      vq_data[vq_tail] <= {vop_hold, vop_ok, vop_seq};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vq_head  <= '0;
      vq_tail  <= '0;
      vq_count <= '0;
    end else if (clear) begin
      vq_head  <= '0;
      vq_tail  <= '0;
      vq_count <= '0;
    end else begin
      if (vop_valid) begin
        vq_tail <= vq_tail + VQ_AW'(1);
      end
      if (vq_pop) begin
        vq_head <= vq_head + VQ_AW'(1);
      end
      vq_count <= vq_count + (VQ_AW + 1)'(vop_valid) - (VQ_AW + 1)'(vq_pop);
    end
  end

  // READ STAGE
  logic              base_req;
  word_t             base_req_word;
  logic              base_take;
  logic              r_valid;
  op_e               r_kind;
  logic  [SEQ_W-1:0] r_seq;
  logic              r_ok;
  logic              r_hold;
  word_t             r_addr;

  assign late_slot = !hop_valid && (vq_count == '0);
  assign vq_pop    = !hop_valid && (vq_count != '0);
  assign base_take = late_slot && !lop_valid && base_req;
  assign r_valid   = hop_valid || (vq_count != '0) || lop_valid || base_req;

  always_comb begin
    r_ok   = vq_data[vq_head][SEQ_W];
    r_hold = vq_data[vq_head][SEQ_W+1];
    if (hop_valid) begin
      r_kind = hop_skip ? OP_SKP : OP_CHK;
      r_seq  = hop_seq;
    end else if (vq_count != '0) begin
      r_kind = OP_VER;
      r_seq  = vq_data[vq_head][SEQ_W-1:0];
    end else if (lop_valid) begin
      r_kind = OP_LATE;
      r_seq  = lop_seq;
      r_ok   = lop_deliver;
      r_hold = 1'b0;
    end else begin
      r_kind = OP_BASE;
      r_seq  = '0;
    end
    r_addr = (r_kind == OP_BASE) ? base_req_word : r_seq[WIN_W:6];
  end

  // The read ports are granted from registers only. A cycle offered to a late verdict goes to
  // none of them, even when no verdict is taken in it.
  logic port_free;

  assign port_free = !hop_valid && (vq_count == '0) && !base_req && !lop_ready;

  // BITMAP RAM
  logic         ram_wr_en;
  word_t        ram_wr_addr;
  logic  [63:0] ram_wr_data;
  logic  [63:0] ram_rd_data;
  word_t        ack_addr;

  assign ack_addr   = ack_rd_addr[WORD_AW-1:0];
  assign ack_rd_gnt = port_free;

  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
  ) u_bitmap (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (r_valid || ack_rd_en),
      .rd_addr(r_valid ? r_addr : ack_addr),
      .rd_data(ram_rd_data)
  );

  // HELD BITMAP RAM
  // Held bits are cleared by their own verdicts and SKIPs, so a word is empty by the time base
  // passes it, and its live flag is cleared only at link events
  logic          held_wr_en;
  word_t         held_wr_addr;
  logic   [63:0] held_wr_data;
  logic   [63:0] held_ram_rd_data;
  word_t         held_addr;
  words_t        held_live;
  logic          held_rd_take;

  assign held_addr    = held_rd_addr[WORD_AW-1:0];
  assign held_rd_gnt  = harq && port_free;
  assign held_rd_take = harq && held_rd_en;

  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
  ) u_held (
      .clk    (clk),
      .wr_en  (held_wr_en),
      .wr_addr(held_wr_addr),
      .wr_data(held_wr_data),
      .rd_en  (r_valid || held_rd_take),
      .rd_addr(r_valid ? r_addr : held_addr),
      .rd_data(held_ram_rd_data)
  );

  // BUILDER READ
  // The RAM returns the old word when the write of the same cycle hits it, so
  // that write is forwarded. A word that base has passed since the builder
  // took its snapshot has lost its live flag but holds only resolved seqs,
  // so it reads as all ones.
  logic  ack_live_q;
  logic  ack_byp_q;
  logic  ack_behind_q;
  word_t ack_dist;

  assign ack_dist = ack_addr - base_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_live_q   <= 1'b0;
      ack_byp_q    <= 1'b0;
      ack_behind_q <= 1'b0;
    end else if (ack_rd_en) begin
      ack_live_q   <= live[ack_addr];
      ack_byp_q    <= ram_wr_en && (ram_wr_addr == ack_addr);
      ack_behind_q <= ack_dist > word_t'(WORDS / 2);
    end
  end

  // MODIFY STAGE
  logic                              m_valid;
  op_e                               m_kind;
  logic  [     SEQ_W-1:0]            m_seq;
  logic                              m_ok;
  logic                              m_room;
  word_t                             m_addr;
  logic                              fwd_valid;
  word_t                             fwd_addr;
  logic  [          63:0]            fwd_data;
  logic  [          63:0]            m_word;
  logic                              m_bit;
  logic                              m_hold;
  logic                              hfwd_valid;
  word_t                             hfwd_addr;
  logic  [          63:0]            hfwd_data;
  logic  [          63:0]            m_held_word;
  logic                              m_held;
  logic                              m_open;
  logic                              ver_hold;
  logic                              late_held;
  logic                              m_in_window;
  logic                              m_pending;
  logic                              m_fresh;
  logic                              chk_accept;
  logic                              chk_nospace;
  logic                              skp_accept;

  // Pending verdicts
  logic  [PEND_DEPTH-1:0][SEQ_W-1:0] pend_seq;
  logic  [PEND_DEPTH-1:0]            pend_valid;
  logic  [   PEND_AW-1:0]            pend_head;
  logic  [   PEND_AW-1:0]            pend_tail;
  logic                              pend_push;
  logic                              pend_pop;
  logic                              pend_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_kind  <= OP_CHK;
      m_seq   <= '0;
      m_ok    <= 1'b0;
      m_room  <= 1'b0;
      m_hold  <= 1'b0;
      m_addr  <= '0;
    end else begin
      m_valid <= r_valid && !clear;
      if (r_valid) begin
        m_kind <= r_kind;
        m_seq  <= r_seq;
        m_ok   <= r_ok;
        m_room <= hop_room;
        m_hold <= r_hold;
        m_addr <= r_addr;
      end
    end
  end

  assign m_word = (fwd_valid && (fwd_addr == m_addr)) ? fwd_data :
                  (live[m_addr] ? ram_rd_data : '0);
  assign m_bit = m_word[m_seq[5:0]];
  assign m_held_word = (hfwd_valid && (hfwd_addr == m_addr)) ? hfwd_data :
                       (held_live[m_addr] ? held_ram_rd_data : '0);
  assign m_held = m_held_word[m_seq[5:0]];

  assign m_in_window = SEQ_W'(m_seq - base_q) < SEQ_W'(WINDOW);

  always_comb begin
    m_pending = 1'b0;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      m_pending = m_pending || (pend_valid[i] && (pend_seq[i] == m_seq));
    end
  end

  // A full pending table refuses like a full store, so nothing is overwritten
  // A held seq counts as pending for a fragment, but a SKIP resolves it
  assign pend_full = &pend_valid;
  assign m_open = m_in_window && !m_bit && !m_pending;
  assign m_fresh = m_open && !m_held;
  assign chk_accept = m_valid && (m_kind == OP_CHK) && m_fresh && m_room && !pend_full;
  assign chk_nospace = m_valid && (m_kind == OP_CHK) && m_fresh && (!m_room || pend_full);
  assign skp_accept = m_valid && (m_kind == OP_SKP) && m_open;
  assign ver_hold = m_valid && (m_kind == OP_VER) && m_hold;
  assign late_held = m_valid && (m_kind == OP_LATE) && m_held;
  assign ram_wr_en   = !clear && (skp_accept || (m_valid && (m_kind == OP_VER) && m_ok) ||
                                  (late_held && m_ok));
  assign ram_wr_addr = m_addr;
  assign ram_wr_data = m_word | (64'd1 << m_seq[5:0]);
  assign held_wr_en = !clear && (ver_hold || late_held || (skp_accept && m_held));
  assign held_wr_addr = m_addr;
  assign held_wr_data = ver_hold ? (m_held_word | (64'd1 << m_seq[5:0])) :
                                   (m_held_word & ~(64'd1 << m_seq[5:0]));
  assign pend_push = chk_accept && !clear;
  assign pend_pop = m_valid && (m_kind == OP_VER) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
      fwd_addr  <= '0;
      fwd_data  <= '0;
    end else begin
      fwd_valid <= ram_wr_en;
      fwd_addr  <= ram_wr_addr;
      fwd_data  <= ram_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hfwd_valid <= 1'b0;
      hfwd_addr  <= '0;
      hfwd_data  <= '0;
    end else begin
      hfwd_valid <= held_wr_en;
      hfwd_addr  <= held_wr_addr;
      hfwd_data  <= held_wr_data;
    end
  end

  // HELD BITMAP READ
  logic held_live_q;
  logic held_byp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_live_q <= 1'b0;
      held_byp_q  <= 1'b0;
    end else if (held_rd_take) begin
      held_live_q <= held_live[held_addr];
      held_byp_q  <= held_wr_en && (held_wr_addr == held_addr);
    end
  end

  always_comb begin
    if (held_byp_q) begin
      held_rd_data = hfwd_data;
    end else if (held_live_q) begin
      held_rd_data = held_ram_rd_data;
    end else begin
      held_rd_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_live <= '0;
    end else if (clear) begin
      held_live <= '0;
    end else begin
      for (int w = 0; w < WORDS; w++) begin
        if (held_wr_en && (held_wr_addr == word_t'(w))) begin
          held_live[w] <= 1'b1;
        end
      end
    end
  end

  // LATE VERDICT RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lres_valid   <= 1'b0;
      lres_held    <= 1'b0;
      lres_deliver <= 1'b0;
    end else begin
      lres_valid   <= m_valid && (m_kind == OP_LATE) && !clear;
      lres_held    <= m_held;
      lres_deliver <= m_ok;
    end
  end

  always_comb begin
    if (ack_byp_q) begin
      ack_rd_data = fwd_data;
    end else if (ack_live_q) begin
      ack_rd_data = ram_rd_data;
    end else begin
      ack_rd_data = ack_behind_q ? '1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_push) begin
      pend_seq[pend_tail] <= m_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
      pend_head  <= '0;
      pend_tail  <= '0;
    end else if (clear) begin
      pend_valid <= '0;
      pend_head  <= '0;
      pend_tail  <= '0;
    end else begin
      if (pend_push) begin
        pend_valid[pend_tail] <= 1'b1;
        pend_tail             <= pend_tail + PEND_AW'(1);
      end
      if (pend_pop) begin
        pend_valid[pend_head] <= 1'b0;
        pend_head             <= pend_head + PEND_AW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hres_valid   <= 1'b0;
      hres_skip    <= 1'b0;
      hres_accept  <= 1'b0;
      hres_nospace <= 1'b0;
    end else begin
      hres_valid   <= m_valid && ((m_kind == OP_CHK) || (m_kind == OP_SKP)) && !clear;
      hres_skip    <= m_kind == OP_SKP;
      hres_accept  <= chk_accept || skp_accept;
      hres_nospace <= chk_nospace;
    end
  end

  // BASE STAGE
  logic          b_valid;
  logic          b_from_read;  // word loaded for a base move, else a write to the base word
  logic   [63:0] b_word;
  word_t         b_addr;
  logic   [63:0] b_word_now;
  logic   [63:0] b_holes;
  logic   [ 6:0] b_zero;
  logic          b_found;
  word_t         b_dist;
  logic          b_move;
  logic          b_search;
  word_t         b_search_from;
  words_t        b_span;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid     <= 1'b0;
      b_from_read <= 1'b0;
      b_word      <= '0;
      b_addr      <= '0;
    end else begin
      b_valid     <= !clear && ((ram_wr_en && (ram_wr_addr == base_word)) ||
                                (m_valid && (m_kind == OP_BASE)));
      b_from_read <= m_kind == OP_BASE;
      b_word <= ram_wr_en ? ram_wr_data : m_word;
      b_addr <= m_addr;
    end
  end

  assign b_word_now = (ram_wr_en && (ram_wr_addr == b_addr)) ? ram_wr_data : b_word;
  assign b_holes = b_from_read ? ~b_word_now : ~(b_word_now | ((64'd1 << base_off) - 64'd1));
  assign b_zero = first_one64(b_holes);
  assign b_found = !b_zero[6];
  assign b_dist = b_addr - base_word;
  assign b_move = b_valid && b_found && (b_from_read || (b_addr == base_word));
  assign b_search = b_valid && !b_found && (b_from_read || (b_addr == base_word));
  assign b_search_from = b_addr + word_t'(1);
  assign b_span = span_mask(base_word, b_addr);

  // SEARCH FOR THE NEXT WORD WITH A HOLE
  // Words more than a window past base are never written, so a search always finds one
  logic               s1_valid;
  words_t             s1_upper;
  words_t             s1_lower;
  logic   [WORD_AW:0] s1_first_upper;
  logic   [WORD_AW:0] s1_first_lower;
  logic               s1_found;
  word_t              s1_pick;
  logic               search_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_upper <= '0;
      s1_lower <= '0;
    end else begin
      s1_valid <= b_search && !clear;
      s1_upper <= ~full & span_mask(b_search_from, base_word) & ~below_mask(b_search_from);
      s1_lower <= ~full & span_mask(b_search_from, base_word) & below_mask(b_search_from);
    end
  end

  assign s1_first_upper = first_one_words(s1_upper);
  assign s1_first_lower = first_one_words(s1_lower);
  assign s1_found = !s1_first_upper[WORD_AW] || !s1_first_lower[WORD_AW];
  assign s1_pick = !s1_first_upper[WORD_AW] ? s1_first_upper[WORD_AW-1:0] :
                   s1_first_lower[WORD_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_req      <= 1'b0;
      base_req_word <= '0;
      search_busy   <= 1'b0;
    end else if (clear) begin
      base_req    <= 1'b0;
      search_busy <= 1'b0;
    end else begin
      if (b_search) begin
        search_busy <= 1'b1;
      end else if (b_move) begin
        search_busy <= 1'b0;
      end
      if (s1_valid && s1_found) begin
        base_req      <= 1'b1;
        base_req_word <= s1_pick;
      end else if (base_take) begin
        base_req <= 1'b0;
      end
    end
  end

  // BASE, END AND WORD FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q     <= '0;
      end_q      <= '0;
      held_end_q <= '0;
      live       <= '0;
      full       <= '0;
    end else if (clear) begin
      base_q     <= '0;
      end_q      <= '0;
      held_end_q <= '0;
      live       <= '0;
      full       <= '0;
    end else begin
      // The ACK section takes seq end - 1 as received, so only a received seq moves end. A held
      // seq moves the request section's end alone, so that the section can name it.
      if (ram_wr_en && !seq_lt(m_seq, end_q)) begin
        end_q <= m_seq + SEQ_W'(1);
      end
      if ((ram_wr_en || ver_hold) && !seq_lt(m_seq, held_end_q)) begin
        held_end_q <= m_seq + SEQ_W'(1);
      end
      if (b_move) begin
        if (b_from_read) begin
          base_q <= {base_q[SEQ_W-1:6] + (SEQ_W - 6)'(b_dist), b_zero[5:0]};
        end else begin
          base_q <= {base_q[SEQ_W-1:6], b_zero[5:0]};
        end
      end
      for (int w = 0; w < WORDS; w++) begin
        if (ram_wr_en && (ram_wr_addr == word_t'(w))) begin
          live[w] <= 1'b1;
          full[w] <= &ram_wr_data;
        end else if (b_move && b_from_read && b_span[w]) begin
          live[w] <= 1'b0;
          full[w] <= 1'b0;
        end
      end
    end
  end

  assign base = base_q;
  assign end_seq = end_q;
  assign held_end = held_end_q;
  assign busy = hop_valid || m_valid || hres_valid || b_valid || s1_valid || search_busy ||
                base_req || (vq_count != '0);

endmodule
