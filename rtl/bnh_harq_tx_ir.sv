// IR section source: the served codewords in request order, each as two header code blocks.
module bnh_harq_tx_ir
  import bnh_pkg::*;
#(
    parameter  int unsigned IRS_DEPTH  = 16,
    parameter  int unsigned BLK_IDX_W  = 9,
    parameter  int unsigned LIST_WORDS = 20,
    localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4,
    localparam int unsigned LANE_W     = $clog2(IRS_DEPTH),
    localparam int unsigned STORE_AW   = BLK_IDX_W + LANE_W - 1,
    localparam int unsigned LIST_AW    = $clog2(LIST_WORDS),
    localparam int unsigned ENTRY_W    = BLK_IDX_W + IRS_DEPTH,
    localparam int unsigned CW_CNT_W   = $clog2(BEAT_WORDS * IRS_DEPTH + 1),
    localparam int unsigned LIST_W     = CW_CNT_W + BEAT_WORDS * ENTRY_W,
    localparam int unsigned VALUES_W   = IR_VALUES * 8
) (
    input logic clk,
    input logic rst_n,
    input logic clr,

    // A served request taken for the burst being built
    input  logic                        take,
    input  logic      [   IR_CNT_W-1:0] take_count,  // entries to send, at least one
    input  logic      [      LIST_AW:0] take_words,  // block list words
    input  logic      [BURST_NUM_W-1:0] take_num,
    input  fec_mode_e                   take_mode,
    output logic                        busy,

    // Block list of the request
    output logic               list_rd_en,
    output logic [LIST_AW-1:0] list_rd_word,
    input  logic [ LIST_W-1:0] list_rd_data,

    // Redundancy store bank of the burst, two codewords a word
    output logic                  store_rd_en,
    output logic [  STORE_AW-1:0] store_rd_addr,
    input  logic [2*VALUES_W-1:0] store_rd_data,

    // IR entries
    output logic              ir_valid,
    output logic [BEAT_W-1:0] ir_data,
    output logic              ir_last,
    input  logic              ir_ready
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [IRS_DEPTH-1:0] lanes;
    logic [BLK_IDX_W-1:0] block;
  } list_entry_t;

  typedef struct packed {
    logic [CW_CNT_W-1:0]          codewords;
    list_entry_t [BEAT_WORDS-1:0] entries;
  } list_word_t;

  typedef struct packed {
    logic                 last;
    logic [BLK_IDX_W-1:0] block;
    logic [LANE_W-1:0]    lane;
    logic [VALUES_W-1:0]  values;
  } entry_t;

  // WALK
  logic                         walking;
  logic       [   IR_CNT_W-1:0] left;  // entries still to pick
  logic       [      LIST_AW:0] fetch_left;  // list words still to read
  logic       [    LIST_AW-1:0] fetch_word;
  logic       [BURST_NUM_W-1:0] num_q;
  fec_mode_e                    mode_q;

  list_word_t                   cur;
  logic                         cur_valid;
  list_word_t                   nxt;
  logic                         nxt_valid;
  logic                         rd_pend;
  list_word_t                   rd_word;
  logic                         emit;
  logic                         finishing;
  logic                         load;
  logic                         nxt_used;
  logic                         rd_to_cur;
  logic                         rd_to_nxt;
  logic       [  OUT_CNT_W-1:0] out_count;
  logic                         e1_valid;

  assign rd_word = list_rd_data;

  // Room for the entry in the output FIFO, counting the one in the store read
  assign emit = walking && cur_valid && (left != '0) &&
                ((32'(out_count) + 32'(e1_valid)) < OUT_DEPTH) && !clr;
  assign finishing = cur.codewords == CW_CNT_W'(1);
  assign load = !cur_valid || (emit && finishing);
  assign nxt_used = load && nxt_valid;
  assign rd_to_cur = load && !nxt_valid && rd_pend;
  assign rd_to_nxt = rd_pend && !rd_to_cur;
  assign list_rd_en = walking && !clr && (fetch_left != '0) &&
                      !((nxt_valid && !nxt_used) || rd_to_nxt);
  assign list_rd_word = fetch_word;

  // Not reached while the count is that of the list; stops a walk that would hang
  logic walk_dry;

  assign walk_dry = walking && !cur_valid && !nxt_valid && !rd_pend && (fetch_left == '0);

  // Lowest requested lane of the first entry that has one
  logic       [BEAT_WORDS-1:0] entry_any;
  logic       [BEAT_WORDS-1:0] entry_pick;
  logic       [ IRS_DEPTH-1:0] lanes_pick;
  logic       [ IRS_DEPTH-1:0] lane_pick;
  logic       [ BLK_IDX_W-1:0] block_pick;
  logic       [    LANE_W-1:0] lane_index;
  list_word_t                  cur_after;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int e = 0; e < BEAT_WORDS; e++) begin
      entry_any[e]  = cur.entries[e].lanes != '0;
      entry_pick[e] = entry_any[e] && !seen;
      seen          = seen || entry_any[e];
    end
    lanes_pick = '0;
    block_pick = '0;
    for (int e = 0; e < BEAT_WORDS; e++) begin
      lanes_pick |= cur.entries[e].lanes & {IRS_DEPTH{entry_pick[e]}};
      block_pick |= cur.entries[e].block & {BLK_IDX_W{entry_pick[e]}};
    end
    seen = 1'b0;
    lane_index = '0;
    for (int l = 0; l < IRS_DEPTH; l++) begin
      lane_pick[l] = lanes_pick[l] && !seen;
      seen         = seen || lanes_pick[l];
      if (lane_pick[l]) begin
        lane_index = LANE_W'(l);
      end
    end
    cur_after = cur;
    for (int e = 0; e < BEAT_WORDS; e++) begin
      cur_after.entries[e].lanes = cur.entries[e].lanes & ~(lane_pick &{IRS_DEPTH{entry_pick[e]}});
    end
    cur_after.codewords = cur.codewords - CW_CNT_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking    <= 1'b0;
      left       <= '0;
      fetch_left <= '0;
      fetch_word <= '0;
      cur_valid  <= 1'b0;
      nxt_valid  <= 1'b0;
      rd_pend    <= 1'b0;
      num_q      <= '0;
      mode_q     <= MODE_OFF;
    end else if (clr) begin
      walking   <= 1'b0;
      cur_valid <= 1'b0;
      nxt_valid <= 1'b0;
      rd_pend   <= 1'b0;
    end else if (take && !busy) begin
      walking    <= take_count != '0;
      left       <= take_count;
      fetch_left <= take_words;
      fetch_word <= '0;
      cur_valid  <= 1'b0;
      nxt_valid  <= 1'b0;
      rd_pend    <= 1'b0;
      num_q      <= take_num;
      mode_q     <= take_mode;
    end else begin
      rd_pend <= list_rd_en;
      if (list_rd_en) begin
        fetch_left <= fetch_left - (LIST_AW + 1)'(1);
        fetch_word <= fetch_word + LIST_AW'(1);
      end
      if (emit) begin
        left <= left - IR_CNT_W'(1);
        if (left == IR_CNT_W'(1)) begin
          walking <= 1'b0;
        end
      end
      if (walk_dry) begin
        walking <= 1'b0;
      end
      if (load) begin
        cur_valid <= nxt_valid || rd_pend;
      end
      if (rd_to_nxt) begin
        nxt_valid <= 1'b1;
      end else if (nxt_used) begin
        nxt_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load && nxt_valid) begin
      cur <= nxt;
    end else if (rd_to_cur) begin
      cur <= rd_word;
    end else if (emit) begin
      cur <= cur_after;
    end
    if (rd_to_nxt) begin
      nxt <= rd_word;
    end
  end

  // STORE READ
  logic                   e1_last;
  logic   [BLK_IDX_W-1:0] e1_block;
  logic   [   LANE_W-1:0] e1_lane;
  entry_t                 e1_entry;

  assign store_rd_en   = emit;
  assign store_rd_addr = {block_pick, lane_index[LANE_W-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
    end else begin
      e1_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      e1_last  <= left == IR_CNT_W'(1);
      e1_block <= block_pick;
      e1_lane  <= lane_index;
    end
  end

  assign e1_entry.last = e1_last;
  assign e1_entry.block = e1_block;
  assign e1_entry.lane = e1_lane;
  assign e1_entry.values = e1_lane[0] ? store_rd_data[VALUES_W+:VALUES_W] :
                                        store_rd_data[VALUES_W-1:0];

  // OUTPUT
  entry_t out_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_room;  // the emit credit keeps a place for every entry in flight
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_head_valid;
  logic out_pop;
  logic out_full;
  ir_field_t half0;
  ir_field_t half1;
  logic [CODE_BLOCK_W-1:0] block0;
  logic [CODE_BLOCK_W-1:0] block1;

  bnh_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr),
      .push      (e1_valid && !clr),
      .push_data (e1_entry),
      .push_ready(out_room),
      .pop       (out_pop),
      .pop_data  (out_head),
      .pop_valid (out_head_valid),
      .count     (out_count)
  );

  assign out_pop = out_head_valid && (!out_full || ir_ready) && !clr;

  always_comb begin
    half0           = '0;
    half0.half      = 1'b0;
    half0.burst_num = num_q;
    half0.block     = IRS_BLK_W'(out_head.block);
    half0.lane      = LANE_IDX_W'(out_head.lane);
    half0.mode      = mode_q;
    half0.values    = out_head.values[VALUES_W/2-1:0];
    half1           = half0;
    half1.half      = 1'b1;
    half1.values    = out_head.values[VALUES_W-1:VALUES_W/2];
  end

  // The encoders' output registers are the output stage: they load only on a
  // pop, so an entry stays put while the assembler stalls
  /* verilator lint_off UNUSEDSIGNAL */
  logic enc0_valid;
  logic enc1_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_hdr_enc u_enc0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_pop),
      .in_fields(half0),
      .out_valid(enc0_valid),
      .out_block(block0)
  );

  bnh_hdr_enc u_enc1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_pop),
      .in_fields(half1),
      .out_valid(enc1_valid),
      .out_block(block1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_full <= 1'b0;
      ir_last  <= 1'b0;
    end else if (clr) begin
      out_full <= 1'b0;
      ir_last  <= 1'b0;
    end else if (out_pop) begin
      out_full <= 1'b1;
      ir_last  <= out_head.last;
    end else if (ir_ready) begin
      out_full <= 1'b0;
    end
  end

  assign ir_valid = out_full;
  assign ir_data  = {block1, block0};
  assign busy     = walking || e1_valid || out_head_valid || out_full;

endmodule
