// One bank of the request section: kept blocks of a burst, held block spans and the entries they select.
module bnh_harq_rx_req_bank
  import bnh_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16,
    parameter int unsigned HARQ_KEEP = 512,
    parameter int unsigned WORD_W    = 11,
    parameter int unsigned SEC_AW    = 7
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // bank given to a new burst, or link-down

    // Kept codewords, block order with lanes rising
    input logic                  offer_valid,
    input logic [ IRS_BLK_W-1:0] offer_block,
    input logic [LANE_IDX_W-1:0] offer_lane,

    // Blocks under one held fragment, region order
    input logic                 span_valid,
    input logic [IRS_BLK_W-1:0] span_first,
    input logic [IRS_BLK_W-1:0] span_last,

    input logic finish,  // every hold of the burst has been sent

    output logic                          done,      // every block entry is in the section
    output logic [  KEEP_CNT_W-1:0]       blocks,
    output logic [BEAT_BYTES/4-1:0][31:0] acc,       // words of the beat being filled
    output logic [      WORD_W-1:0]       word_pos,  // next free word of the section
    output logic                          wr_en,
    output logic [      SEC_AW-1:0]       wr_addr,
    output logic [      BEAT_W-1:0]       wr_data
);

  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4;
  localparam int unsigned KEEP_W = (HARQ_KEEP > 1) ? $clog2(HARQ_KEEP) : 1;
  localparam int unsigned KPTR_W = $clog2(HARQ_KEEP + 1);
  localparam int unsigned KENT_W = IRS_BLK_W + IRS_DEPTH;
  localparam int unsigned LANE_AW = $clog2(IRS_DEPTH);
  localparam int unsigned SPAN_W = 2 * IRS_BLK_W;
  localparam int unsigned SPAN_DEPTH = 16;
  localparam int unsigned GUARD = IRS_DEPTH + 2;  // lanes of one block are offered in one round
  localparam int unsigned GUARD_W = $clog2(GUARD + 1);
  localparam int unsigned SETTLE = IRS_DEPTH + 2;  // cycles after the last verdict
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // SEAL
  // The decoder starts the offer round of the region's last block no later than the finish, but
  // the round's lane L comes L + 3 cycles after its start, so lane IRS_DEPTH - 1 can follow the
  // finish by IRS_DEPTH + 2 cycles. A held fragment's span leaves the divider three cycles after
  // its hold. The bank is sealed SETTLE cycles after the finish and the last span, and once no
  // offer has come for GUARD cycles.
  logic                finish_q;
  logic                sealed_q;
  logic                seal;
  logic [ GUARD_W-1:0] quiet_q;
  logic [SETTLE_W-1:0] settle_q;

  assign seal = finish_q && !sealed_q && (quiet_q == GUARD_W'(GUARD)) &&
                (settle_q == SETTLE_W'(SETTLE)) && !offer_valid && !span_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= 1'b0;
      sealed_q <= 1'b0;
      quiet_q  <= '0;
      settle_q <= '0;
    end else if (clear) begin
      finish_q <= 1'b0;
      sealed_q <= 1'b0;
      quiet_q  <= '0;
      settle_q <= '0;
    end else begin
      if (finish) begin
        finish_q <= 1'b1;
      end
      if (seal) begin
        sealed_q <= 1'b1;
      end
      if (offer_valid) begin
        quiet_q <= '0;
      end else if (quiet_q != GUARD_W'(GUARD)) begin
        quiet_q <= quiet_q + GUARD_W'(1);
      end
      if (finish || span_valid) begin
        settle_q <= '0;
      end else if (finish_q && (settle_q != SETTLE_W'(SETTLE))) begin
        settle_q <= settle_q + SETTLE_W'(1);
      end
    end
  end

  // KEPT BLOCKS
  logic                 cur_open_q;
  logic [IRS_BLK_W-1:0] cur_block_q;
  logic [IRS_DEPTH-1:0] cur_lanes_q;
  logic                 kept_push;
  logic [   KENT_W-1:0] kept_entry;
  logic [   KPTR_W-1:0] kept_wr_q;
  logic [   KPTR_W-1:0] kept_rd_q;

  assign kept_push  = (offer_valid && cur_open_q && (offer_block != cur_block_q)) ||
                      (seal && cur_open_q);
  assign kept_entry = {cur_lanes_q, cur_block_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_open_q  <= 1'b0;
      cur_block_q <= '0;
      cur_lanes_q <= '0;
    end else if (clear) begin
      cur_open_q  <= 1'b0;
      cur_block_q <= '0;
      cur_lanes_q <= '0;
    end else if (offer_valid) begin
      cur_open_q <= 1'b1;
      if (cur_open_q && (offer_block == cur_block_q)) begin
        cur_lanes_q[LANE_AW'(offer_lane)] <= 1'b1;
      end else begin
        cur_block_q <= offer_block;
        cur_lanes_q <= IRS_DEPTH'(1) << offer_lane;
      end
    end else if (seal) begin
      cur_open_q <= 1'b0;
    end
  end

  // The list never wraps: a burst keeps at most HARQ_KEEP codewords
  logic              list_rd_en;
  logic [KENT_W-1:0] list_rd_data;
  logic              list_rd_q;
  logic              kq_pop;
  logic              kq_valid;
  logic [KENT_W-1:0] kq_data;
  logic [       1:0] kq_count;

  assign list_rd_en = (kept_rd_q != kept_wr_q) &&
                      ((32'(kq_count) + 32'(list_rd_q) - 32'(kq_pop)) < 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_wr_q <= '0;
      kept_rd_q <= '0;
      list_rd_q <= 1'b0;
    end else if (clear) begin
      kept_wr_q <= '0;
      kept_rd_q <= '0;
      list_rd_q <= 1'b0;
    end else begin
      if (kept_push && (kept_wr_q != KPTR_W'(HARQ_KEEP))) begin
        kept_wr_q <= kept_wr_q + KPTR_W'(1);
      end
      if (list_rd_en) begin
        kept_rd_q <= kept_rd_q + KPTR_W'(1);
      end
      list_rd_q <= list_rd_en;
    end
  end

  bnh_ram_1r1w #(
      .DEPTH(HARQ_KEEP),
      .WIDTH(KENT_W)
  ) u_list (
      .clk    (clk),
      .wr_en  (kept_push && (kept_wr_q != KPTR_W'(HARQ_KEEP))),
      .wr_addr(KEEP_W'(kept_wr_q)),
      .wr_data(kept_entry),
      .rd_en  (list_rd_en),
      .rd_addr(KEEP_W'(kept_rd_q)),
      .rd_data(list_rd_data)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic kq_ready;  // never full: reads are issued only with room
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_fifo #(
      .WIDTH(KENT_W),
      .DEPTH(2)
  ) u_kept_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clear),
      .push      (list_rd_q),
      .push_data (list_rd_data),
      .push_ready(kq_ready),
      .pop       (kq_pop),
      .pop_data  (kq_data),
      .pop_valid (kq_valid),
      .count     (kq_count)
  );

  // HELD SPANS
  // Spans that touch or overlap are merged; they arrive in region order
  logic                            span_open_q;
  logic [           IRS_BLK_W-1:0] span_first_q;
  logic [           IRS_BLK_W-1:0] span_last_q;
  logic                            span_join;
  logic                            span_push;
  logic                            sq_ready;
  logic                            sq_pop;
  logic                            sq_valid;
  logic [              SPAN_W-1:0] sq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SPAN_DEPTH+1)-1:0] sq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign span_join = span_open_q && ({1'b0, span_first} <= ({1'b0, span_last_q} + 1'b1));
  assign span_push = (span_valid && span_open_q && !span_join) || (seal && span_open_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_open_q  <= 1'b0;
      span_first_q <= '0;
      span_last_q  <= '0;
    end else if (clear) begin
      span_open_q  <= 1'b0;
      span_first_q <= '0;
      span_last_q  <= '0;
    end else if (span_valid) begin
      span_open_q <= 1'b1;
      if (span_join) begin
        if (span_last > span_last_q) begin
          span_last_q <= span_last;
        end
      end else begin
        span_first_q <= span_first;
        span_last_q  <= span_last;
      end
    end else if (seal) begin
      span_open_q <= 1'b0;
    end
  end

  bnh_fifo #(
      .WIDTH(SPAN_W),
      .DEPTH(SPAN_DEPTH)
  ) u_spans (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clear),
      .push      (span_push),
      .push_data ({span_last_q, span_first_q}),
      .push_ready(sq_ready),
      .pop       (sq_pop),
      .pop_data  (sq_data),
      .pop_valid (sq_valid),
      .count     (sq_count)
  );

  // JOIN
  // A kept block below the oldest span is never held over, because later spans start higher
  logic [IRS_BLK_W-1:0] k_block;
  logic [IRS_DEPTH-1:0] k_lanes;
  logic [IRS_BLK_W-1:0] s_first;
  logic [IRS_BLK_W-1:0] s_last;
  logic                 both;
  logic                 emit;
  logic                 kept_empty;

  // The span still growing is used too, so that a long run of held fragments does not hold
  // back its blocks until the seal; a block past its end waits, because the end can still move
  assign {k_lanes, k_block} = kq_data;
  assign {s_last, s_first} = sq_valid ? sq_data : {span_last_q, span_first_q};
  assign both = kq_valid && (sq_valid || span_open_q) && !done;
  assign kq_pop = both && (s_last >= k_block);
  assign emit = kq_pop && (k_block >= s_first);
  assign sq_pop = both && sq_valid && (k_block > s_last);
  assign kept_empty = (kept_rd_q == kept_wr_q) && !list_rd_q && !kq_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (clear) begin
      done <= 1'b0;
    end else if (sealed_q && !seal && (!sq_valid || kept_empty)) begin
      done <= 1'b1;
    end
  end

  // ENTRIES INTO THE SECTION, ONE A CYCLE FROM WORD 2
  req_block_t entry;
  logic       beat_full;

  always_comb begin
    entry       = '0;
    entry.block = k_block;
    entry.lanes = IRS_DEPTH_MAX'(k_lanes);
  end

  assign beat_full = emit && (word_pos[3:0] == 4'd15);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc      <= '0;
      word_pos <= WORD_W'(REQ_HEAD_BYTES / 4);
      blocks   <= '0;
    end else if (clear) begin
      acc      <= '0;
      word_pos <= WORD_W'(REQ_HEAD_BYTES / 4);
      blocks   <= '0;
    end else if (emit) begin
      word_pos <= word_pos + WORD_W'(1);
      blocks   <= blocks + KEEP_CNT_W'(1);
      if (beat_full) begin
        acc <= '0;
      end else begin
        acc[word_pos[3:0]] <= entry;
      end
    end
  end

  always_comb begin
    wr_data = acc;
    wr_data[32*(BEAT_WORDS-1)+:32] = entry;
  end

  assign wr_en   = beat_full;
  assign wr_addr = SEC_AW'(word_pos[WORD_W-1:4]);

  // Reached only by a wrong stream; the bound checker reports it
  /* verilator lint_off UNUSEDSIGNAL */
  logic span_overflow;
  logic offer_late;
  /* verilator lint_on UNUSEDSIGNAL */
  assign span_overflow = span_push && !sq_ready;
  assign offer_late    = offer_valid && sealed_q;

endmodule
