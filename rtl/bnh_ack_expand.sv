// Peer ACK section expansion into the peer bitmap, in the order the sections were judged.
module bnh_ack_expand
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW = 8192,
    parameter int unsigned SEC_AW = 5
) (
    input logic clk,
    input logic rst_n,

    // Section judged whole, and the start of the next capture
    input logic      sec_valid,
    input peer_sec_t sec,
    input logic      recapture,
    input logic      recapture_bank,

    // Section store read port
    output logic              buf_rd_en,
    output logic [  SEC_AW:0] buf_rd_addr,
    input  logic [BEAT_W-1:0] buf_rd_data,

    // Peer ACK
    output logic      peer_valid,
    output peer_ack_t peer,

    // Peer bitmap read port
    input  logic        pbm_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 6:0] pbm_rd_addr,  // upper bits zero in smaller builds
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [63:0] pbm_rd_data,
    input  logic        scan_busy     // the transmit store still reads the last peer ACK
);

  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned Q_W = 18;  // seq offsets from the base word

  typedef enum logic [1:0] {
    EX_IDLE   = 2'd0,
    EX_LOAD   = 2'd1,  // section beat being read
    EX_BITMAP = 2'd2,
    EX_RANGES = 2'd3
  } expand_e;

  expand_e                 ex_state;
  logic                    ex_bank;
  logic                    ex_ranges;
  logic      [  SEQ_W-1:0] ex_base;
  logic      [  SEQ_W-1:0] ex_end;
  logic      [        5:0] ex_off;
  logic      [    Q_W-1:0] ex_span_end;  // base offset plus span
  logic      [  WIN_W-6:0] ex_words;
  logic      [  WIN_W-6:0] ex_word;
  logic      [       15:0] ex_ranges_total;
  logic      [ SEC_AW-1:0] ex_loaded_beat;
  logic                    ex_loaded;
  logic                    ex_ready;
  logic      [ BEAT_W-1:0] ex_beat;
  logic      [       63:0] ex_prev_chunk;
  logic      [ SEC_AW-1:0] ex_need_beat;
  logic      [    Q_W-1:0] word_lo;
  logic      [       63:0] span_bits;
  logic      [        2:0] chunk_pos;
  logic      [       63:0] chunk;
  logic      [       63:0] chunk_word;
  logic                    beat_here;
  logic                    pbm_wr_en;
  logic      [WORD_AW-1:0] pbm_wr_addr;
  logic      [       63:0] pbm_wr_data;
  logic                    ex_finish;
  logic                    ex_start;
  logic                    ex_abandon;

  // NEXT SECTION
  // One judged section waits here while the previous one expands. Each keeps its
  // own bank of the section store, so a capture into the bank of a section not
  // yet applied means three sections overlapped, and the older one is dropped
  // rather than expanded from overwritten beats. A section also waits while the
  // transmit store scans the last peer ACK, because its expansion would overwrite
  // words the scan has not yet read.
  peer_sec_t               pend;
  logic                    pend_valid;
  logic                    pend_drop;
  peer_sec_t               next;
  logic      [  SEQ_W-1:0] next_span;
  logic                    next_go;
  logic                    next_all;
  logic                    next_lost;
  logic                    all_go;
  logic                    sec_direct;
  logic                    hold;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    sec_lost;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign hold = scan_busy || peer_valid;
  assign next = pend_valid ? pend : sec;
  assign next_span = next.end_seq - next.base;
  assign next_all = next.form == ACK_ALL;
  assign next_lost = recapture && !next_all && (next.bank == recapture_bank);
  assign next_go = (ex_state == EX_IDLE) && !hold && (pend_valid || sec_valid);
  assign sec_direct = next_go && !pend_valid;
  assign all_go = next_go && next_all;
  assign ex_start = next_go && !next_all && !next_lost;
  assign ex_abandon = recapture && (ex_state != EX_IDLE) && !ex_finish && (ex_bank == recapture_bank);
  assign pend_drop = recapture && pend_valid && !next_go && (pend.form != ACK_ALL) &&
      (pend.bank == recapture_bank);
  assign sec_lost = ex_abandon || pend_drop || (next_go && next_lost) ||
      (sec_valid && pend_valid && !next_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend       <= '0;
    end else if (sec_valid && !sec_direct) begin
      pend_valid <= 1'b1;
      pend       <= sec;
    end else if ((next_go && pend_valid) || pend_drop) begin
      pend_valid <= 1'b0;
    end
  end

  // EXPANSION
  function automatic logic [63:0] upto(logic [Q_W-1:0] value, logic [Q_W-1:0] low);
    logic [Q_W-1:0] rel;
    if (value <= low) begin
      return '0;
    end
    rel = value - low;
    return (rel >= Q_W'(64)) ? '1 : ((64'd1 << rel[5:0]) - 64'd1);
  endfunction

  // Bits of word ex_word below a bound, by comparing word indices only
  function automatic logic [63:0] below_in_word(logic [Q_W-1:0] value, logic [WIN_W-6:0] word);
    if (value[Q_W-1:6] > (Q_W - 6)'(word)) begin
      return '1;
    end else if (value[Q_W-1:6] == (Q_W - 6)'(word)) begin
      return (64'd1 << value[5:0]) - 64'd1;
    end else begin
      return '0;
    end
  endfunction

  assign word_lo = Q_W'({ex_word, 6'b000000});
  assign beat_here = ex_loaded && (ex_loaded_beat == ex_need_beat);
  assign ex_beat = buf_rd_data;
  assign span_bits = upto(ex_span_end, word_lo) & ~upto(Q_W'(ex_off), word_lo);

  // Bitmap body chunk k sits at section byte 40 + 8k
  assign chunk_pos = 3'(ex_word) + 3'(ACK_HEAD_BYTES / 8);
  assign chunk = ex_beat[64*chunk_pos+:64];
  assign chunk_word = (ex_off == '0) ? chunk :
                      ((chunk << ex_off) | (ex_prev_chunk >> (7'd64 - 7'(ex_off))));
  assign ex_need_beat = SEC_AW'((32'(ex_word) + ACK_HEAD_BYTES / 8) >> 3);
  assign ex_ready = (ex_state == EX_BITMAP) && beat_here;

  // RANGES PREFETCH
  // Range r sits at section byte 40 + 4r. Each beat's ranges are turned into
  // bounds from the base word and checked for order as the beat is read, and two
  // beats are kept ready so that the expansion takes one beat or one word a cycle.
  localparam int unsigned LANES = BEAT_BYTES / ACK_RANGE_BYTES;
  localparam int unsigned HEAD_LANES = ACK_HEAD_BYTES / ACK_RANGE_BYTES;

  typedef struct packed {
    logic [LANES-1:0]          valid;
    logic [LANES-1:0][Q_W-1:0] lo;
    logic [LANES-1:0][Q_W-1:0] hi;
    logic [Q_W-1:0]            last_hi;  // end of the beat's last range
    logic                      bad;      // a range empty, out of order or past end
  } range_beat_t;

  range_beat_t [       1:0] rq_data;
  logic                     rq_head;
  logic                     rq_tail;
  logic        [       1:0] rq_count;
  logic                     rq_push;
  logic                     rq_pop;
  range_beat_t              rq_in;
  range_beat_t              rq_cur;
  logic        [SEC_AW-1:0] rg_rd_beat;  // next beat to read
  logic        [SEC_AW-1:0] rg_last_beat;
  logic        [SEC_AW-1:0] rg_in_beat;
  logic        [SEC_AW-1:0] rg_popped;  // beats taken
  logic                     rg_issue;
  logic                     rg_inflight;
  logic        [   Q_W-1:0] rg_prev_hi;  // end of the last range pushed
  logic                     rg_more;  // beats not yet taken
  logic                     rg_take;
  logic                     rg_write;
  logic        [      63:0] rg_missing;
  logic        [      63:0] rg_acc;
  logic                     rg_bad;

  assign rg_more = rg_popped <= rg_last_beat;
  assign rg_issue = (ex_state == EX_RANGES) && (rg_rd_beat <= rg_last_beat) &&
                    ((3'(rq_count) + 3'(rg_inflight) - 3'(rq_pop)) < 3'd2);

  always_comb begin
    logic [Q_W-1:0] prev;
    logic [15:0]    index;
    rq_in = '0;
    prev  = rg_prev_hi;
    for (int i = 0; i < LANES; i++) begin
      index = 16'({rg_in_beat, 4'b0000}) + 16'(i) - 16'(HEAD_LANES);
      rq_in.valid[i] = ((32'(rg_in_beat) > 0) || (i >= HEAD_LANES)) && (index < ex_ranges_total);
      rq_in.lo[i] = Q_W'(ex_beat[32*i+:16]) + Q_W'(ex_off);
      rq_in.hi[i] = rq_in.lo[i] + Q_W'(ex_beat[32*i+16+:16]);
      if (rq_in.valid[i]) begin
        rq_in.bad = rq_in.bad || (rq_in.lo[i] < prev) || (ex_beat[32*i+16+:16] == '0) ||
                    (rq_in.hi[i] > ex_span_end);
        prev = rq_in.hi[i];
      end
    end
    rq_in.last_hi = prev;
  end

  assign rq_push = rg_inflight;
  assign rq_cur  = rq_data[rq_head];

  always_comb begin
    rg_missing = '0;
    for (int i = 0; i < LANES; i++) begin
      if (rq_cur.valid[i]) begin
        rg_missing = rg_missing |
            (below_in_word(rq_cur.hi[i], ex_word) & ~below_in_word(rq_cur.lo[i], ex_word));
      end
    end
  end

  // Take the head beat while its ranges end in this word, else write the word
  assign rg_take  = (ex_state == EX_RANGES) && (rq_count != '0) &&
                    (rq_cur.last_hi <= (word_lo + Q_W'(64)));
  assign rg_write = (ex_state == EX_RANGES) && !rg_take && ((rq_count != '0) || !rg_more);
  assign rq_pop = rg_take;

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_data[rq_tail] <= rq_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head      <= 1'b0;
      rq_tail      <= 1'b0;
      rq_count     <= '0;
      rg_rd_beat   <= '0;
      rg_last_beat <= '0;
      rg_in_beat   <= '0;
      rg_popped    <= '0;
      rg_inflight  <= 1'b0;
      rg_prev_hi   <= '0;
      rg_acc       <= '0;
      rg_bad       <= 1'b0;
    end else if (ex_start) begin
      rq_head      <= 1'b0;
      rq_tail      <= 1'b0;
      rq_count     <= '0;
      rg_rd_beat   <= '0;
      rg_last_beat <= SEC_AW'((16'(ACK_HEAD_BYTES) + next.body - 16'd1) >> 6);
      rg_popped    <= '0;
      rg_inflight  <= 1'b0;
      rg_prev_hi   <= Q_W'(next.base[5:0]);
      rg_acc       <= '0;
      rg_bad       <= 1'b0;
    end else begin
      rg_inflight <= rg_issue;
      if (rg_issue) begin
        rg_rd_beat <= rg_rd_beat + SEC_AW'(1);
        rg_in_beat <= rg_rd_beat;
      end
      if (rq_push) begin
        rq_tail    <= !rq_tail;
        rg_prev_hi <= rq_in.last_hi;
      end
      if (rq_pop) begin
        rq_head   <= !rq_head;
        rg_popped <= rg_popped + SEC_AW'(1);
        rg_acc    <= rg_acc | rg_missing;
        rg_bad    <= rg_bad || rq_cur.bad;
      end else if (rg_write) begin
        rg_acc <= '0;
      end
      rq_count <= rq_count + 2'(rq_push) - 2'(rq_pop);
    end
  end

  // A full window from an unaligned base ends in its first word again, so that
  // write keeps the bits the first one set
  logic [63:0] ex_first_data;
  logic        ex_wraps;

  assign ex_wraps = 32'(ex_word) == WORDS;

  always_ff @(posedge clk) begin
    if (pbm_wr_en && (ex_word == '0)) begin
      ex_first_data <= pbm_wr_data;
    end
  end

  always_comb begin
    pbm_wr_en   = 1'b0;
    pbm_wr_data = '0;
    if (ex_ready) begin
      pbm_wr_en   = 1'b1;
      pbm_wr_data = chunk_word & span_bits;
    end else if (rg_write) begin
      pbm_wr_en   = 1'b1;
      pbm_wr_data = span_bits & ~(rg_acc | ((rq_count != '0) ? rg_missing : '0));
    end
    if (ex_wraps) begin
      pbm_wr_data = pbm_wr_data | ex_first_data;
    end
  end

  assign pbm_wr_addr = WORD_AW'(ex_base[WIN_W-1:6]) + WORD_AW'(ex_word);
  assign ex_finish = pbm_wr_en && (ex_word == ex_words - 1'b1);
  assign buf_rd_en = (((ex_state == EX_LOAD) || (ex_state == EX_BITMAP)) && !ex_ranges && !beat_here) ||
                     rg_issue;
  assign buf_rd_addr = {ex_bank, ex_ranges ? rg_rd_beat : ex_need_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_state        <= EX_IDLE;
      ex_bank         <= 1'b0;
      ex_ranges       <= 1'b0;
      ex_base         <= '0;
      ex_end          <= '0;
      ex_off          <= '0;
      ex_span_end     <= '0;
      ex_words        <= '0;
      ex_word         <= '0;
      ex_ranges_total <= '0;
      ex_loaded_beat  <= '0;
      ex_loaded       <= 1'b0;
      ex_prev_chunk   <= '0;
      peer_valid      <= 1'b0;
      peer            <= '0;
    end else begin
      peer_valid <= 1'b0;
      if (ex_abandon) begin
        ex_state <= EX_IDLE;
      end else if (all_go) begin
        peer_valid <= 1'b1;
        peer       <= '{base: next.base, end_seq: next.end_seq};
      end else if (ex_start) begin
        ex_state        <= EX_LOAD;
        ex_bank         <= next.bank;
        ex_ranges       <= next.form == ACK_RANGES;
        ex_base         <= next.base;
        ex_end          <= next.end_seq;
        ex_off          <= next.base[5:0];
        ex_span_end     <= Q_W'(next.base[5:0]) + Q_W'(next_span);
        ex_words        <= (WIN_W - 5)'((32'(next_span) + 32'(next.base[5:0]) + 63) >> 6);
        ex_word         <= '0;
        ex_ranges_total <= (next.body >> 2);
        ex_loaded       <= 1'b0;
        ex_prev_chunk   <= '0;
      end else begin
        if (buf_rd_en && !ex_ranges) begin
          ex_loaded      <= 1'b1;
          ex_loaded_beat <= buf_rd_addr[SEC_AW-1:0];
        end
        case (ex_state)
          EX_LOAD: begin
            ex_state <= ex_ranges ? EX_RANGES : EX_BITMAP;
          end
          EX_BITMAP: begin
            if (pbm_wr_en) begin
              ex_prev_chunk <= chunk;
              ex_word       <= ex_word + 1'b1;
            end
          end
          EX_RANGES: begin
            if (pbm_wr_en) begin
              ex_word <= ex_word + 1'b1;
            end
          end
          default: begin
          end
        endcase
        // A RANGES body out of order, or with ranges left over, is not applied
        if (ex_finish) begin
          ex_state   <= EX_IDLE;
          peer_valid <= !(ex_ranges && (rg_bad || rg_more));
          peer       <= '{base: ex_base, end_seq: ex_end};
        end
      end
    end
  end

  // PEER BITMAP
  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
  ) u_peer_bitmap (
      .clk    (clk),
      .wr_en  (pbm_wr_en),
      .wr_addr(pbm_wr_addr),
      .wr_data(pbm_wr_data),
      .rd_en  (pbm_rd_en),
      .rd_addr(pbm_rd_addr[WORD_AW-1:0]),
      .rd_data(pbm_rd_data)
  );

endmodule
