// Peer ACK scan at 64 seqs a cycle, link-down walk, and the oldest seq.
module bnh_txbuf_scan
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW  = 8192,
    localparam int unsigned SLOT_W  = $clog2(WINDOW),
    localparam int unsigned WORDS   = WINDOW / 64,
    localparam int unsigned WORD_AW = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic                  ack_valid,
    input peer_ack_t             ack,
    input logic                  list_ready,    // the same burst's peer-held list is in place
    input logic      [SEQ_W-1:0] next_seq,
    input logic                  linkdown,
    input logic                  bind_empty,
    input logic      [SEQ_W-1:0] bind_head_seq,

    // State word operations
    output logic               scan_valid,
    output logic               scan_linkdown,
    output logic [WORD_AW-1:0] scan_word,
    output logic [       63:0] scan_range,
    output logic [       63:0] scan_below_base,
    output logic [       63:0] scan_below_end,
    input  logic               scan_grant,

    // Peer bitmap read
    output logic       pbm_rd_en,
    output logic [6:0] pbm_rd_addr,

    // Release walker
    input logic [SEQ_W-1:0] walk_pos,        // every resolved seq below is released
    input logic             walk_drain_done,

    output logic             scan_start,      // a new ACK restarted the scan
    output logic             scan_wait,       // an ACK waits for its peer-held list
    output logic             scan_busy,
    output logic [SEQ_W-1:0] scan_issue_seq,  // first block not yet issued
    output logic             scan_done,
    output logic [SEQ_W-1:0] floor_seq,       // no live seq below
    output logic [SEQ_W-1:0] limit_seq,       // no live seq at or above, as of the last scan
    output logic             linkdown_busy,
    output logic [WORD_AW:0] linkdown_words,  // words the link-down walk has issued
    output logic             drain,
    output logic [SEQ_W-1:0] oldest_seq
);

  localparam logic [SEQ_W-1:0] BLOCK_STEP = SEQ_W'(64);

  // Bits b of the 64-seq block at v whose seq v + b precedes x
  function automatic logic [63:0] below_mask(logic [SEQ_W-1:0] x, logic [SEQ_W-1:0] v);
    logic [SEQ_W-1:0] distance;
    logic [63:0] mask;
    distance = x - v;
    for (int b = 0; b < 64; b++) begin
      mask[b] = (distance[SEQ_W-1:6] != '0) || (6'(b) < distance[5:0]);
    end
    return distance[SEQ_W-1] ? '0 : mask;
  endfunction

  // SCAN CONTROL
  logic             start_pend;
  logic             active;
  logic [SEQ_W-1:0] raw_base;
  logic [SEQ_W-1:0] raw_end;
  logic [SEQ_W-1:0] limit;
  logic [SEQ_W-1:0] base_eff;
  logic [SEQ_W-1:0] end_eff;
  logic [SEQ_W-1:0] base_clamp;
  logic [SEQ_W-1:0] end_clamp;
  logic [SEQ_W-1:0] block_seq;
  logic             ack_take;
  logic             ack_arrive;
  logic             wait_q;
  logic             scan_issue;
  logic             scan_last;
  logic             ldn_issue;
  logic [WORD_AW:0] ldn_word;
  logic             ldn_active;

  // An ACK latches its base, end and limit when it arrives and starts the scan
  // once the peer-held list of its burst is in place
  assign ack_arrive = ack_valid && !drain && !linkdown;
  assign ack_take   = (ack_arrive || wait_q) && list_ready && !linkdown;

  // A stale base is held at the floor; base and end never pass the limit
  always_comb begin
    base_clamp = raw_base;
    if (seq_lt(limit, raw_base)) begin
      base_clamp = limit;
    end else if (seq_lt(raw_base, floor_seq)) begin
      base_clamp = floor_seq;
    end
    end_clamp = raw_end;
    if (seq_lt(limit, raw_end)) begin
      end_clamp = limit;
    end else if (seq_lt(raw_end, base_clamp)) begin
      end_clamp = base_clamp;
    end
  end

  assign scan_issue = active && seq_lt(block_seq, limit) && scan_grant && !scan_linkdown;
  assign scan_last  = !seq_lt(block_seq + BLOCK_STEP, limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pend <= 1'b0;
      active     <= 1'b0;
      wait_q     <= 1'b0;
      scan_done  <= 1'b0;
      floor_seq  <= '0;
      limit_seq  <= '0;
      block_seq  <= '0;
      limit      <= '0;
      raw_base   <= '0;
      raw_end    <= '0;
      base_eff   <= '0;
      end_eff    <= '0;
    end else begin
      scan_done <= 1'b0;
      if (linkdown) begin
        start_pend <= 1'b0;
        active     <= 1'b0;
        wait_q     <= 1'b0;
        floor_seq  <= '0;
        limit_seq  <= '0;
        block_seq  <= '0;
      end else if (ack_arrive || ack_take) begin
        start_pend <= ack_take;
        active     <= 1'b0;
        wait_q     <= !ack_take;
        if (ack_arrive) begin
          block_seq <= floor_seq & ~(BLOCK_STEP - SEQ_W'(1));
          raw_base  <= ack.base;
          raw_end   <= ack.end_seq;
          limit     <= bind_empty ? next_seq : bind_head_seq;
        end
      end else if (start_pend) begin
        start_pend <= 1'b0;
        active     <= 1'b1;
        base_eff   <= base_clamp;
        end_eff    <= end_clamp;
      end else if (active) begin
        if (!seq_lt(block_seq, limit) || (scan_issue && scan_last)) begin
          active    <= 1'b0;
          scan_done <= 1'b1;
          floor_seq <= base_eff;
          limit_seq <= limit;
        end
        if (scan_issue) begin
          block_seq <= block_seq + BLOCK_STEP;
        end
      end
    end
  end

  assign scan_start     = ack_take;
  assign scan_wait      = wait_q;
  assign scan_busy      = start_pend || active;
  assign scan_issue_seq = block_seq;

  // LINK-DOWN WALK
  // Every live seq becomes a release; the walker then returns the chains
  // while the window stays closed.
  assign ldn_issue      = ldn_active && bind_empty && scan_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldn_active <= 1'b0;
      ldn_word   <= '0;
      drain      <= 1'b0;
    end else begin
      if (linkdown) begin
        ldn_active <= 1'b1;
        ldn_word   <= '0;
        drain      <= 1'b1;
      end else begin
        if (ldn_issue) begin
          ldn_word <= ldn_word + (WORD_AW + 1)'(1);
          if (ldn_word == (WORD_AW + 1)'(WORDS - 1)) begin
            ldn_active <= 1'b0;
          end
        end
        if (walk_drain_done) begin
          drain <= 1'b0;
        end
      end
    end
  end

  assign linkdown_busy  = ldn_active;
  assign linkdown_words = ldn_word;

  // WORD OPERATION
  always_comb begin
    scan_linkdown   = ldn_active;
    scan_valid      = ldn_active ? bind_empty : (active && seq_lt(block_seq, limit));
    scan_word       = ldn_active ? ldn_word[WORD_AW-1:0] : block_seq[SLOT_W-1:6];
    scan_range      = below_mask(limit, block_seq) & ~below_mask(floor_seq, block_seq);
    scan_below_base = below_mask(base_eff, block_seq);
    scan_below_end  = below_mask(end_eff, block_seq);
  end

  assign pbm_rd_en   = scan_issue;
  assign pbm_rd_addr = 7'(block_seq[SLOT_W-1:6]);

  // OLDEST SEQ
  // Held below every slot whose chain is not yet back, so a bind never
  // overwrites a slot the walker still has to read. After a link-down it
  // stays at 0 while drain keeps the window shut.
  logic [SEQ_W-1:0] oldest_q;
  logic [SEQ_W-1:0] oldest_cand;

  assign oldest_cand = seq_lt(walk_pos, floor_seq) ? walk_pos : floor_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= '0;
    end else if (linkdown) begin
      oldest_q <= '0;
    end else if (!drain && seq_lt(oldest_q, oldest_cand)) begin
      oldest_q <= oldest_cand;
    end
  end

  assign oldest_seq = oldest_q;

endmodule
