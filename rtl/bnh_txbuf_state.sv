// Per-seq state words (live, queued, skip, release, held) with one read-modify-write a cycle.
module bnh_txbuf_state
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW  = 8192,
    localparam int unsigned SLOT_W  = $clog2(WINDOW),
    localparam int unsigned WORDS   = WINDOW / 64,
    localparam int unsigned WORD_AW = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Take of a shown candidate: clears its queued bit
    input logic              take_valid,
    input logic [SLOT_W-1:0] take_slot,

    // Bound seqs, held back while the scan runs
    input  logic             bind_push,
    input  logic [SEQ_W-1:0] bind_seq,
    output logic             bind_empty,
    output logic [SEQ_W-1:0] bind_head_seq,

    // ACK scan and link-down word operations
    input  logic               scan_valid,
    input  logic               scan_linkdown,
    input  logic [WORD_AW-1:0] scan_word,
    input  logic [       63:0] scan_range,       // seqs in [floor, limit)
    input  logic [       63:0] scan_below_base,
    input  logic [       63:0] scan_below_end,
    input  logic [       63:0] scan_peer_word,   // peer bitmap, one cycle after the grant
    input  logic [       63:0] scan_held_word,   // peer-held list, one cycle after the grant
    output logic               scan_grant,

    // Candidate re-check
    input  logic              claim_valid,
    input  logic [SLOT_W-1:0] claim_slot,
    input  logic              claim_expired,
    output logic              claim_grant,
    output logic              claim_ret,
    output logic              claim_ok,          // still live and queued
    output logic              claim_skip,        // already skip pending
    output logic              claim_new_expired, // marked skip pending now

    // Queued word read
    input  logic               peek_valid,
    input  logic [WORD_AW-1:0] peek_word,
    output logic               peek_grant,
    output logic               peek_ret,
    output logic [       63:0] peek_bits,

    // Release word read and clear
    input  logic               release_valid,
    input  logic [WORD_AW-1:0] release_word,
    output logic               release_grant,
    output logic               release_ret,
    output logic [       63:0] release_bits,
    output logic [       63:0] release_dropped  // of release_bits, dropped at a link-down
);

  localparam int unsigned BIND_DEPTH = 16;
  localparam int unsigned BIND_CNT_W = $clog2(BIND_DEPTH + 1);

  typedef enum logic [2:0] {
    OP_NONE     = 3'd0,
    OP_TAKE     = 3'd1,
    OP_BIND     = 3'd2,
    OP_SCAN     = 3'd3,
    OP_LINKDOWN = 3'd4,
    OP_CLAIM    = 3'd5,
    OP_PEEK     = 3'd6,
    OP_RELEASE  = 3'd7
  } op_e;

  // A link-down leaves live set on the seqs it drops until the walker
  // releases them, so live with release_bits marks a dropped seq. Outside
  // the drain no seq is both live and due for release.
  // A held seq is queued only so that the candidate walk checks its
  // lifetime. The claim drops it unless it expired or is SKIP pending.
  typedef struct packed {
    logic [63:0] held;  // of queued, listed by the peer: SKIP only
    logic [63:0] release_bits;  // resolved or dropped, chain still held
    logic [63:0] skip;
    logic [63:0] queued;
    logic [63:0] live;
  } state_word_t;

  // BIND QUEUE
  // Binds wait here while the scan owns the port, so the scan keeps its
  // cycle budget; past half full they win.
  logic [BIND_CNT_W-1:0] bind_count;
  logic                  bind_pending;
  logic                  bind_force;
  logic                  bind_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue cannot fill: binds win the port past half full
  logic                  bind_room;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(BIND_DEPTH)
  ) u_bind (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (bind_push),
      .push_data (bind_seq),
      .push_ready(bind_room),
      .pop       (bind_pop),
      .pop_data  (bind_head_seq),
      .pop_valid (bind_pending),
      .count     (bind_count)
  );

  assign bind_empty = !bind_pending;
  assign bind_force = (bind_count >= BIND_CNT_W'(BIND_DEPTH / 2));

  // ARBITRATION
  op_e                op_e0;
  logic [WORD_AW-1:0] word_e0;
  logic [ SLOT_W-1:0] slot_e0;

  always_comb begin
    op_e0   = OP_NONE;
    word_e0 = scan_word;
    slot_e0 = take_slot;
    if (take_valid) begin
      op_e0 = OP_TAKE;
    end else if (bind_pending && (bind_force || !scan_valid)) begin
      op_e0   = OP_BIND;
      slot_e0 = SLOT_W'(bind_head_seq);
    end else if (scan_valid) begin
      op_e0 = scan_linkdown ? OP_LINKDOWN : OP_SCAN;
    end else if (claim_valid) begin
      op_e0   = OP_CLAIM;
      slot_e0 = claim_slot;
    end else if (peek_valid) begin
      op_e0   = OP_PEEK;
      word_e0 = peek_word;
    end else if (release_valid) begin
      op_e0   = OP_RELEASE;
      word_e0 = release_word;
    end
    if ((op_e0 == OP_TAKE) || (op_e0 == OP_BIND) || (op_e0 == OP_CLAIM)) begin
      word_e0 = slot_e0[SLOT_W-1:6];
    end
  end

  assign bind_pop      = (op_e0 == OP_BIND);
  assign scan_grant    = (op_e0 == OP_SCAN) || (op_e0 == OP_LINKDOWN);
  assign claim_grant   = (op_e0 == OP_CLAIM);
  assign peek_grant    = (op_e0 == OP_PEEK);
  assign release_grant = (op_e0 == OP_RELEASE);

  // E1 REGISTERS
  op_e                op_e1;
  logic [WORD_AW-1:0] word_e1;
  logic [       63:0] onehot_e1;
  logic               expired_e1;
  logic [       63:0] range_e1;
  logic [       63:0] below_base_e1;
  logic [       63:0] below_end_e1;
  logic               seen_e1;
  logic [  WORDS-1:0] word_seen;  // word written since reset; unwritten words read as zero

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_e1 <= OP_NONE;
    end else begin
      op_e1 <= op_e0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_e0 != OP_NONE) begin
      word_e1       <= word_e0;
      onehot_e1     <= 64'(1) << slot_e0[5:0];
      expired_e1    <= claim_expired;
      range_e1      <= scan_range;
      below_base_e1 <= scan_below_base;
      below_end_e1  <= scan_below_end;
      seen_e1       <= word_seen[word_e0];
    end
  end

  // STATE RAM
  state_word_t               ram_rd_data;
  state_word_t               cur_e1;
  state_word_t               new_e1;
  logic                      wr_e1;
  logic                      fwd_valid;
  logic        [WORD_AW-1:0] fwd_word;
  state_word_t               fwd_data;

  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH($bits(state_word_t))
  ) u_state (
      .clk    (clk),
      .wr_en  (wr_e1),
      .wr_addr(word_e1),
      .wr_data(new_e1),
      .rd_en  (op_e0 != OP_NONE),
      .rd_addr(word_e0),
      .rd_data(ram_rd_data)
  );

  // A read in the cycle of a write to the same word returns old data
  always_comb begin
    if (fwd_valid && (fwd_word == word_e1)) begin
      cur_e1 = fwd_data;
    end else if (seen_e1) begin
      cur_e1 = ram_rd_data;
    end else begin
      cur_e1 = '0;
    end
  end

  // WORD UPDATE
  logic [63:0] resolved_e1;
  logic [63:0] missing_e1;
  logic [63:0] held_e1;
  logic        hit_queued_e1;
  logic        hit_drop_e1;
  logic        hit_ok_e1;
  logic        hit_skip_e1;
  logic        new_expired_e1;

  // A missing seq in the list is marked held, unless it is SKIP pending or
  // was queued for a resend before the list named it
  assign resolved_e1 = cur_e1.live & range_e1 & (below_base_e1 | (below_end_e1 & scan_peer_word));
  assign missing_e1 = cur_e1.live & range_e1 & ~(below_base_e1 | (below_end_e1 & scan_peer_word));
  assign held_e1 = missing_e1 & scan_held_word & ~cur_e1.skip & (~cur_e1.queued | cur_e1.held);

  // A held candidate that has not expired leaves the queue without a resend
  assign hit_queued_e1 = |(cur_e1.live & cur_e1.queued & onehot_e1);
  assign hit_skip_e1 = |(cur_e1.skip & onehot_e1);
  assign hit_drop_e1 = hit_queued_e1 && |(cur_e1.held & onehot_e1) && !hit_skip_e1 && !expired_e1;
  assign hit_ok_e1 = hit_queued_e1 && !hit_drop_e1;
  assign new_expired_e1 = hit_ok_e1 && !hit_skip_e1 && expired_e1;

  always_comb begin
    new_e1 = cur_e1;
    wr_e1  = 1'b1;
    case (op_e1)
      OP_TAKE: begin
        new_e1.queued = cur_e1.queued & ~onehot_e1;
        new_e1.held   = cur_e1.held & ~onehot_e1;
      end
      OP_BIND: begin
        new_e1.live = cur_e1.live | onehot_e1;
      end
      OP_SCAN: begin
        new_e1.live         = cur_e1.live & ~resolved_e1;
        new_e1.queued       = (cur_e1.queued | missing_e1) & ~resolved_e1;
        new_e1.skip         = cur_e1.skip & ~resolved_e1;
        new_e1.release_bits = cur_e1.release_bits | (resolved_e1 & ~cur_e1.skip);
        new_e1.held         = (cur_e1.held & ~(cur_e1.live & range_e1)) | held_e1;
      end
      OP_LINKDOWN: begin
        new_e1.live         = cur_e1.live & ~cur_e1.skip;
        new_e1.queued       = '0;
        new_e1.skip         = '0;
        new_e1.held         = '0;
        new_e1.release_bits = cur_e1.release_bits | (cur_e1.live & ~cur_e1.skip);
      end
      OP_CLAIM: begin
        new_e1.skip = cur_e1.skip | (new_expired_e1 ? onehot_e1 : '0);
        if (hit_drop_e1) begin
          new_e1.queued = cur_e1.queued & ~onehot_e1;
          new_e1.held   = cur_e1.held & ~onehot_e1;
        end
      end
      OP_RELEASE: begin
        new_e1.live         = cur_e1.live & ~cur_e1.release_bits;
        new_e1.release_bits = '0;
      end
      default: begin
        wr_e1 = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
      word_seen <= '0;
    end else begin
      fwd_valid <= wr_e1;
      if (wr_e1) begin
        word_seen[word_e1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_e1) begin
      fwd_word <= word_e1;
      fwd_data <= new_e1;
    end
  end

  // E2 RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_ret   <= 1'b0;
      peek_ret    <= 1'b0;
      release_ret <= 1'b0;
    end else begin
      claim_ret   <= (op_e1 == OP_CLAIM);
      peek_ret    <= (op_e1 == OP_PEEK);
      release_ret <= (op_e1 == OP_RELEASE);
    end
  end

  always_ff @(posedge clk) begin
    if (op_e1 == OP_CLAIM) begin
      claim_ok          <= hit_ok_e1;
      claim_skip        <= hit_skip_e1;
      claim_new_expired <= new_expired_e1;
    end
    if (op_e1 == OP_PEEK) begin
      peek_bits <= cur_e1.queued & cur_e1.live;
    end
    if (op_e1 == OP_RELEASE) begin
      release_bits    <= cur_e1.release_bits;
      release_dropped <= cur_e1.release_bits & cur_e1.live;
    end
  end

endmodule
