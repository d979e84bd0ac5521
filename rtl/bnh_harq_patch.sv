// HARQ patch mapper: replay corrections to held-record CRC updates and merged payload beat patches.
module bnh_harq_patch
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES  = BUF_BYTES_MAX,
    parameter  int unsigned IRS_DEPTH  = IRS_DEPTH_MAX,
    localparam int unsigned HELD       = 2 * BUF_BYTES / HARQ_KEEP_BYTES,
    localparam int unsigned PAY_BEAT_W = LEN_W - BEAT_W_LOG,
    localparam int unsigned SYM_W      = 8
) (
    input logic clk,
    input logic rst_n,

    // Held records of a burst in region order, one table per bank
    input  logic                  hold_patch_valid,
    output logic                  patch_hold_ready,
    input  logic                  hold_patch_bank,
    input  logic [HELD_IDX_W-1:0] hold_patch_idx,
    input  logic [BYTE_CNT_W-1:0] hold_patch_offset,  // region offset of the first payload byte
    input  logic [     LEN_W-1:0] hold_patch_len_m1,

    // Table control
    input logic clear_patch_valid,  // empties the table of clear_patch_bank
    input logic clear_patch_bank,
    input logic start_patch_valid,  // the corrections that follow belong to start_patch_bank
    input logic start_patch_bank,
    input logic link_flush,  // link-down or restart: both tables and every pending patch

    // Corrections of a codeword in slot order, then its done record
    input  logic                       rpl_patch_valid,
    output logic                       patch_rpl_ready,
    input  logic                       rpl_patch_done,
    input  logic                       rpl_patch_failed,
    input  logic      [     SYM_W-1:0] rpl_patch_slot,
    input  logic      [     SYM_W-1:0] rpl_patch_value,
    input  fec_mode_e                  rpl_patch_mode,
    input  logic      [ IRS_BLK_W-1:0] rpl_patch_block,
    input  logic      [LANE_IDX_W-1:0] rpl_patch_lane,

    // Byte corrections to the held-record CRC table
    output logic                  patch_crc_valid,
    input  logic                  crc_patch_ready,
    output logic [HELD_IDX_W-1:0] patch_crc_idx,
    output logic [     LEN_W-1:0] patch_crc_len_m1,
    output logic                  patch_crc_trailer,
    output logic [     LEN_W-1:0] patch_crc_offset,
    output logic [           7:0] patch_crc_value,

    // Read-modify-write patches of payload beats in the reorder store
    output logic                  patch_ro_valid,
    input  logic                  ro_patch_ready,
    output logic [HELD_IDX_W-1:0] patch_ro_idx,
    output logic [PAY_BEAT_W-1:0] patch_ro_beat,
    output logic [BEAT_BYTES-1:0] patch_ro_mask,
    output logic [    BEAT_W-1:0] patch_ro_xor,

    // Done records with the held records the codeword spans
    output logic patch_done_valid,
    input logic done_patch_ready,
    output logic patch_done_failed,
    output fec_mode_e patch_done_mode,
    output logic [IRS_BLK_W-1:0] patch_done_block,
    output logic [LANE_IDX_W-1:0] patch_done_lane,
    output logic patch_done_hit,  // the codeword spans at least one held record
    output logic [HELD_IDX_W-1:0] patch_done_first,
    output logic [HELD_IDX_W-1:0] patch_done_last
);

  // SIZES
  localparam int unsigned LANE_BYTES = BEAT_BYTES / IRS_DEPTH;  // P, symbols of a lane per beat
  localparam int unsigned LANE_LOG = $clog2(LANE_BYTES);
  localparam int unsigned OFF_W = IRS_BLK_W + 12;  // block times data bytes per block, exactly
  localparam int unsigned IDX_W = 12;  // data byte within a block
  localparam int unsigned BEAT_IDX_W = SYM_W - LANE_LOG;
  localparam int unsigned WINDOW = 16;  // records that can overlap one block, plus one
  localparam int unsigned WIN_CNT_W = $clog2(WINDOW + 1);
  localparam int unsigned TABLE_DEPTH = 2 * HELD;
  localparam int unsigned TABLE_AW = $clog2(TABLE_DEPTH);
  localparam int unsigned HELD_CNT_W = $clog2(HELD + 1);

  // Per mode: data bytes per block, the last data beat and its data slots per lane
  localparam int unsigned BLK_249 = IRS_DEPTH * 249;
  localparam int unsigned BLK_239 = IRS_DEPTH * 239;
  localparam int unsigned BLK_223 = IRS_DEPTH * 223;
  localparam int unsigned LAST_249 = 249 / LANE_BYTES;
  localparam int unsigned LAST_239 = 239 / LANE_BYTES;
  localparam int unsigned LAST_223 = 223 / LANE_BYTES;
  localparam int unsigned TAIL_249 = 249 % LANE_BYTES + 1;
  localparam int unsigned TAIL_239 = 239 % LANE_BYTES + 1;
  localparam int unsigned TAIL_223 = 223 % LANE_BYTES + 1;

  typedef enum logic [1:0] {
    KIND_DROP    = 2'd0,
    KIND_PAYLOAD = 2'd1,
    KIND_TRAILER = 2'd2,
    KIND_DONE    = 2'd3
  } kind_e;

  typedef struct packed {
    logic [HELD_IDX_W-1:0] idx;
    logic [BYTE_CNT_W-1:0] offset;
    logic [LEN_W-1:0]      len_m1;
  } table_rec_t;

  typedef struct packed {
    logic [HELD_IDX_W-1:0] idx;
    logic [LEN_W-1:0]      len_m1;
    logic [OFF_W-1:0]      pay_start;
    logic [OFF_W-1:0]      pay_end;
    logic [OFF_W-1:0]      crc_start;
    logic [OFF_W-1:0]      crc_end;
  } win_rec_t;

  // Correction or done record as it travels
  typedef struct packed {
    logic                  done;
    logic                  failed;
    logic [SYM_W-1:0]      slot;
    logic [SYM_W-1:0]      value;
    fec_mode_e             mode;
    logic [IRS_BLK_W-1:0]  block;
    logic [LANE_IDX_W-1:0] lane;
  } corr_t;

  // Data byte of a lane symbol among the block's data bytes, in beat order
  function automatic logic [IDX_W-1:0] data_index(logic [SYM_W-1:0] slot,
                                                  logic [LANE_IDX_W-1:0] lane, fec_mode_e mode);
    logic [BEAT_IDX_W-1:0] beat;
    logic [  LANE_LOG-1:0] pos;
    logic [     IDX_W-1:0] beat_base;
    logic [     IDX_W-1:0] lane_base;
    logic                  last;
    beat = slot[SYM_W-1:LANE_LOG];
    pos  = slot[LANE_LOG-1:0];
    unique case (mode)
      MODE_RS249: last = beat == BEAT_IDX_W'(LAST_249);
      MODE_RS239: last = beat == BEAT_IDX_W'(LAST_239);
      default:    last = beat == BEAT_IDX_W'(LAST_223);
    endcase
    beat_base = (IDX_W'(beat) << BEAT_W_LOG) - IDX_W'(IRS_DEPTH);
    if (beat == '0) begin
      return IDX_W'(lane) * IDX_W'(LANE_BYTES - 1) + IDX_W'(pos) - IDX_W'(1);
    end
    if (!last) begin
      lane_base = IDX_W'(lane) << LANE_LOG;
    end else begin
      unique case (mode)
        MODE_RS249: lane_base = IDX_W'(lane) * IDX_W'(TAIL_249);
        MODE_RS239: lane_base = IDX_W'(lane) * IDX_W'(TAIL_239);
        default:    lane_base = IDX_W'(lane) * IDX_W'(TAIL_223);
      endcase
    end
    return beat_base + lane_base + IDX_W'(pos);
  endfunction

  // RECORD TABLE
  logic       [HELD_CNT_W-1:0] load_count_q  [2];
  logic                        load_take;
  logic                        table_wr_en;
  logic       [  TABLE_AW-1:0] table_wr_addr;
  table_rec_t                  table_wr_rec;
  logic                        table_rd_en;
  logic       [  TABLE_AW-1:0] table_rd_addr;
  table_rec_t                  table_rd_rec;

  assign patch_hold_ready = 1'b1;
  assign load_take = hold_patch_valid && (load_count_q[hold_patch_bank] != HELD_CNT_W'(HELD));
  assign table_wr_en = load_take && !link_flush;
  assign table_wr_addr = {hold_patch_bank, load_count_q[hold_patch_bank][HELD_CNT_W-2:0]};
  assign table_wr_rec = '{
          idx: hold_patch_idx,
          offset: hold_patch_offset,
          len_m1: hold_patch_len_m1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_count_q[0] <= '0;
      load_count_q[1] <= '0;
    end else if (link_flush) begin
      load_count_q[0] <= '0;
      load_count_q[1] <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (clear_patch_valid && (clear_patch_bank == bank[0])) begin
          load_count_q[bank] <= '0;
        end else if (load_take && (hold_patch_bank == bank[0])) begin
          load_count_q[bank] <= load_count_q[bank] + HELD_CNT_W'(1);
        end
      end
    end
  end

  bnh_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH($bits(table_rec_t))
  ) u_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_rec),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_rec)
  );

  // TABLE READ AHEAD
  // Records are read in region order into a two-entry queue that feeds the window
  logic                        active_bank_q;
  logic                        started_q;
  logic       [HELD_CNT_W-1:0] rd_ptr_q;
  logic                        rd_pending_q;
  table_rec_t                  ahead_q       [2];
  logic       [           1:0] ahead_count_q;
  logic                        ahead_pop;
  logic                        table_left;
  logic                        exhausted;
  logic                        ahead_at;

  assign ahead_at = 1'(ahead_count_q - 2'(ahead_pop));

  assign table_left = rd_ptr_q != load_count_q[active_bank_q];
  assign table_rd_en   = started_q && table_left && !link_flush && !start_patch_valid &&
      ((2'(ahead_count_q) + 2'(rd_pending_q)) < 2'd2);
  assign table_rd_addr = {active_bank_q, rd_ptr_q[HELD_CNT_W-2:0]};
  // Without a start the table counts as empty, so stray corrections drain as dropped
  assign exhausted = !started_q || (!table_left && !rd_pending_q && (ahead_count_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q <= 1'b0;
      started_q     <= 1'b0;
      rd_ptr_q      <= '0;
      rd_pending_q  <= 1'b0;
      ahead_count_q <= '0;
    end else if (link_flush) begin
      started_q     <= 1'b0;
      rd_ptr_q      <= '0;
      rd_pending_q  <= 1'b0;
      ahead_count_q <= '0;
    end else if (start_patch_valid) begin
      active_bank_q <= start_patch_bank;
      started_q     <= 1'b1;
      rd_ptr_q      <= '0;
      rd_pending_q  <= 1'b0;
      ahead_count_q <= '0;
    end else begin
      if (clear_patch_valid && (clear_patch_bank == active_bank_q)) begin
        started_q <= 1'b0;
      end
      rd_pending_q <= table_rd_en;
      if (table_rd_en) begin
        rd_ptr_q <= rd_ptr_q + HELD_CNT_W'(1);
      end
      ahead_count_q <= ahead_count_q + 2'(rd_pending_q) - 2'(ahead_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_pop) begin
      ahead_q[0] <= ahead_q[1];
    end
    if (rd_pending_q) begin
      ahead_q[ahead_at] <= table_rd_rec;
    end
  end

  // PIPELINE CONTROL
  logic p1_valid_q;
  logic p2_valid_q;
  logic p3_valid_q;
  logic p4_valid_q;
  logic p5_valid_q;
  logic p1_free;
  logic p2_free;
  logic p3_free;
  logic p4_free;
  logic p5_free;
  logic win_ready;
  logic out_take;

  assign p5_free = !p5_valid_q || out_take;
  assign p4_free = !p4_valid_q || p5_free;
  assign p3_free = !p3_valid_q || (p4_free && win_ready);
  assign p2_free = !p2_valid_q || p3_free;
  assign p1_free = !p1_valid_q || p2_free;
  assign patch_rpl_ready = p1_free && !link_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
    end else if (link_flush) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
    end else begin
      if (p1_free) begin
        p1_valid_q <= rpl_patch_valid;
      end
      if (p2_free) begin
        p2_valid_q <= p1_valid_q;
      end
      if (p3_free) begin
        p3_valid_q <= p2_valid_q;
      end
      if (p4_free) begin
        p4_valid_q <= p3_valid_q && win_ready;
      end
      if (p5_free) begin
        p5_valid_q <= p4_valid_q;
      end
    end
  end

  // STAGE 1: INPUT
  corr_t corr_p1;

  always_ff @(posedge clk) begin
    if (p1_free && rpl_patch_valid) begin
      corr_p1 <= '{
          done: rpl_patch_done,
          failed: rpl_patch_failed,
          slot: rpl_patch_slot,
          value: rpl_patch_value,
          mode: rpl_patch_mode,
          block: rpl_patch_block,
          lane: rpl_patch_lane
      };
    end
  end

  // STAGE 2: BYTE IN BLOCK AND BLOCK BASE
  corr_t             corr_p2;
  logic              data_p2;
  logic  [IDX_W-1:0] first_idx_p2;  // correction byte, or first byte of the lane
  logic  [IDX_W-1:0] last_idx_p2;  // last byte of the lane
  logic  [OFF_W-1:0] base_p2;
  logic  [OFF_W-1:0] size_p2;
  logic  [SYM_W-1:0] slot_p1;
  logic              data_p1;
  logic  [OFF_W-1:0] base_p1;
  logic  [OFF_W-1:0] size_p1;

  assign slot_p1 = corr_p1.done ? mode_k(corr_p1.mode) : corr_p1.slot;
  assign data_p1 = corr_p1.done || ((corr_p1.slot != '0) && (corr_p1.slot <= mode_k(corr_p1.mode)));

  always_comb begin
    unique case (corr_p1.mode)
      MODE_RS249: begin
        base_p1 = OFF_W'(corr_p1.block) * OFF_W'(BLK_249);
        size_p1 = OFF_W'(BLK_249);
      end
      MODE_RS239: begin
        base_p1 = OFF_W'(corr_p1.block) * OFF_W'(BLK_239);
        size_p1 = OFF_W'(BLK_239);
      end
      default: begin
        base_p1 = OFF_W'(corr_p1.block) * OFF_W'(BLK_223);
        size_p1 = OFF_W'(BLK_223);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (p2_free && p1_valid_q) begin
      corr_p2 <= corr_p1;
      data_p2 <= data_p1;
      first_idx_p2 <= corr_p1.done ? IDX_W'(corr_p1.lane) * IDX_W'(LANE_BYTES - 1) : data_index(
          slot_p1, corr_p1.lane, corr_p1.mode
      );
      last_idx_p2 <= data_index(slot_p1, corr_p1.lane, corr_p1.mode);
      base_p2 <= base_p1;
      size_p2 <= size_p1;
    end
  end

  // STAGE 3: REGION OFFSETS
  /* verilator lint_off UNUSEDSIGNAL */
  corr_t             corr_p3;  // the slot is spent in stage 2
  /* verilator lint_on UNUSEDSIGNAL */
  logic              data_p3;
  logic  [OFF_W-1:0] first_p3;
  logic  [OFF_W-1:0] last_p3;
  logic  [OFF_W-1:0] block_start_p3;
  logic  [OFF_W-1:0] block_end_p3;

  always_ff @(posedge clk) begin
    if (p3_free && p2_valid_q) begin
      corr_p3        <= corr_p2;
      data_p3        <= data_p2;
      first_p3       <= base_p2 + OFF_W'(first_idx_p2);
      last_p3        <= base_p2 + OFF_W'(last_idx_p2);
      block_start_p3 <= base_p2;
      block_end_p3   <= base_p2 + size_p2;
    end
  end

  // RECORD WINDOW
  // The records that can overlap the block of stage 3, in region order. Blocks only increase
  // within a burst, so records leave at the head once they end before the block and enter at
  // the tail from the read-ahead queue, each record once per burst.
  win_rec_t                        win_q       [WINDOW];
  logic       [     WIN_CNT_W-1:0] win_count_q;
  logic                            win_drop;
  logic                            win_push;
  logic                            win_full;
  logic                            head_ready;
  logic                            tail_ready;
  logic       [     WIN_CNT_W-1:0] push_at;
  win_rec_t                        push_rec;
  table_rec_t                      ahead_head;
  logic       [$clog2(WINDOW)-1:0] tail_at;
  logic       [         OFF_W-1:0] tail_start;

  assign ahead_head = ahead_q[0];
  assign tail_at = $clog2(WINDOW)'(win_count_q - WIN_CNT_W'(1));
  assign tail_start = win_q[tail_at].pay_start;
  assign win_full = win_count_q == WIN_CNT_W'(WINDOW);
  assign head_ready = (win_count_q == '0) || (win_q[0].crc_end > block_start_p3);
  assign tail_ready = win_full || exhausted ||
      ((win_count_q != '0) && (tail_start >= block_end_p3));
  assign win_ready = head_ready && tail_ready;
  assign win_drop = p3_valid_q && !head_ready;
  assign win_push = p3_valid_q && !win_ready && (ahead_count_q != '0) && (!win_full || win_drop);
  assign ahead_pop = win_push && !link_flush && !start_patch_valid;
  assign push_at = win_count_q - WIN_CNT_W'(win_drop);

  logic [LEN_W-3:0] len_words;

  assign len_words = ahead_head.len_m1[LEN_W-1:2];

  // Payload end, then the CRC field after padding to four bytes
  always_comb begin
    push_rec.idx = ahead_head.idx;
    push_rec.len_m1 = ahead_head.len_m1;
    push_rec.pay_start = OFF_W'(ahead_head.offset);
    push_rec.pay_end = OFF_W'(ahead_head.offset) + OFF_W'(ahead_head.len_m1) + OFF_W'(1);
    push_rec.crc_start = OFF_W'(ahead_head.offset) + ((OFF_W'(len_words) + OFF_W'(1)) << 2);
    push_rec.crc_end = OFF_W'(ahead_head.offset) + ((OFF_W'(len_words) + OFF_W'(2)) << 2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= '0;
    end else if (link_flush || start_patch_valid) begin
      win_count_q <= '0;
    end else begin
      win_count_q <= win_count_q - WIN_CNT_W'(win_drop) + WIN_CNT_W'(win_push);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < WINDOW; entry++) begin
      if (win_push && (push_at == WIN_CNT_W'(entry))) begin
        win_q[entry] <= push_rec;
      end else if (win_drop && (entry < WINDOW - 1)) begin
        win_q[entry] <= win_q[entry+1];
      end
    end
  end

  // STAGE 4: PARALLEL COMPARE
  logic     [    WINDOW-1:0] pay_hit;
  logic     [    WINDOW-1:0] crc_hit;
  logic     [    WINDOW-1:0] span_hit;
  logic     [    WINDOW-1:0] rec_hit;
  win_rec_t                  hit_rec;
  logic     [HELD_IDX_W-1:0] span_first;
  logic     [HELD_IDX_W-1:0] span_last;

  always_comb begin
    hit_rec    = '0;
    span_first = '0;
    span_last  = '0;
    for (int unsigned entry = 0; entry < WINDOW; entry++) begin
      if (entry < win_count_q) begin
        pay_hit[entry]  = (first_p3 >= win_q[entry].pay_start) && (first_p3 < win_q[entry].pay_end);
        crc_hit[entry]  = (first_p3 >= win_q[entry].crc_start) && (first_p3 < win_q[entry].crc_end);
        span_hit[entry] = (win_q[entry].pay_start <= last_p3) && (win_q[entry].crc_end > first_p3);
      end else begin
        pay_hit[entry]  = 1'b0;
        crc_hit[entry]  = 1'b0;
        span_hit[entry] = 1'b0;
      end
      rec_hit[entry] = pay_hit[entry] || crc_hit[entry];
      hit_rec = hit_rec | ({$bits(win_rec_t) {rec_hit[entry]}} & win_q[entry]);
    end

    // Spans are contiguous in the window, so the first and last set bits name the range
    for (int entry = WINDOW - 1; entry >= 0; entry--) begin
      if (span_hit[entry]) begin
        span_first = win_q[entry].idx;
      end
    end
    for (int entry = 0; entry < WINDOW; entry++) begin
      if (span_hit[entry]) begin
        span_last = win_q[entry].idx;
      end
    end
  end

  kind_e                      kind_p4;
  logic                       failed_p4;
  logic      [     SYM_W-1:0] value_p4;
  fec_mode_e                  mode_p4;
  logic      [ IRS_BLK_W-1:0] block_p4;
  logic      [LANE_IDX_W-1:0] lane_p4;
  logic      [HELD_IDX_W-1:0] idx_p4;
  logic      [     LEN_W-1:0] len_m1_p4;
  logic      [     LEN_W-1:0] byte_p4;  // low bits of the region offset and of its field start
  logic      [     LEN_W-1:0] field_p4;
  logic                       span_any_p4;
  logic      [HELD_IDX_W-1:0] span_first_p4;
  logic      [HELD_IDX_W-1:0] span_last_p4;

  always_ff @(posedge clk) begin
    if (p4_free && p3_valid_q && win_ready) begin
      if (corr_p3.done) begin
        kind_p4 <= KIND_DONE;
      end else if (data_p3 && (pay_hit != '0)) begin
        kind_p4 <= KIND_PAYLOAD;
      end else if (data_p3 && (crc_hit != '0)) begin
        kind_p4 <= KIND_TRAILER;
      end else begin
        kind_p4 <= KIND_DROP;
      end
      failed_p4 <= corr_p3.failed;
      value_p4 <= corr_p3.value;
      mode_p4 <= corr_p3.mode;
      block_p4 <= corr_p3.block;
      lane_p4 <= corr_p3.lane;
      idx_p4 <= hit_rec.idx;
      len_m1_p4 <= hit_rec.len_m1;
      byte_p4 <= first_p3[LEN_W-1:0];
      field_p4 <= (pay_hit != '0) ? hit_rec.pay_start[LEN_W-1:0] : hit_rec.crc_start[LEN_W-1:0];
      span_any_p4 <= span_hit != '0;
      span_first_p4 <= span_first;
      span_last_p4 <= span_last;
    end
  end

  // STAGE 5: OFFSET WITHIN THE RECORD
  // The offset is below 4096, so the low bits of both operands give it exactly
  kind_e                      kind_p5;
  logic                       failed_p5;
  logic      [     SYM_W-1:0] value_p5;
  fec_mode_e                  mode_p5;
  logic      [ IRS_BLK_W-1:0] block_p5;
  logic      [LANE_IDX_W-1:0] lane_p5;
  logic      [HELD_IDX_W-1:0] idx_p5;
  logic      [     LEN_W-1:0] len_m1_p5;
  logic      [     LEN_W-1:0] rel_p5;  // payload offset, or byte of the CRC field
  logic                       span_any_p5;
  logic      [HELD_IDX_W-1:0] span_first_p5;
  logic      [HELD_IDX_W-1:0] span_last_p5;

  always_ff @(posedge clk) begin
    if (p5_free && p4_valid_q) begin
      kind_p5       <= kind_p4;
      failed_p5     <= failed_p4;
      value_p5      <= value_p4;
      mode_p5       <= mode_p4;
      block_p5      <= block_p4;
      lane_p5       <= lane_p4;
      idx_p5        <= idx_p4;
      len_m1_p5     <= len_m1_p4;
      rel_p5        <= byte_p4 - field_p4;
      span_any_p5   <= span_any_p4;
      span_first_p5 <= span_first_p4;
      span_last_p5  <= span_last_p4;
    end
  end

  // OUTPUTS AND BEAT MERGE
  // A payload correction joins the open beat patch when it falls in the same record and beat,
  // otherwise the open patch goes to the reorder store first. A done record first sends the open
  // patch, then waits until every request before it has been taken, so that the verdict logic
  // never sees a done record ahead of a write into the records it names.
  logic                  crc_free;
  logic                  ro_free;
  logic                  done_free;
  logic                  open_valid_q;
  logic [HELD_IDX_W-1:0] open_idx_q;
  logic [PAY_BEAT_W-1:0] open_beat_q;
  logic [BEAT_BYTES-1:0] open_mask_q;
  logic [    BEAT_W-1:0] open_xor_q;
  logic                  same_beat;
  logic                  flush_open;
  logic                  send_open;
  logic [PAY_BEAT_W-1:0] beat_p5;
  logic [BEAT_W_LOG-1:0] byte_lane_p5;

  assign crc_free = !patch_crc_valid || crc_patch_ready;
  assign ro_free = !patch_ro_valid || ro_patch_ready;
  assign done_free = !patch_done_valid || done_patch_ready;
  assign beat_p5 = rel_p5[LEN_W-1:BEAT_W_LOG];
  assign byte_lane_p5 = rel_p5[BEAT_W_LOG-1:0];
  assign same_beat = open_valid_q && (open_idx_q == idx_p5) && (open_beat_q == beat_p5);
  assign flush_open = open_valid_q &&
      ((kind_p5 == KIND_DONE) || ((kind_p5 == KIND_PAYLOAD) && !same_beat));
  assign send_open = p5_valid_q && flush_open && ro_free && ((kind_p5 == KIND_DONE) || crc_free);

  always_comb begin
    unique case (kind_p5)
      KIND_PAYLOAD: out_take = p5_valid_q && crc_free && (!flush_open || ro_free);
      KIND_TRAILER: out_take = p5_valid_q && crc_free;
      KIND_DONE:    out_take = p5_valid_q && done_free && crc_free && ro_free && !open_valid_q;
      default:      out_take = p5_valid_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_crc_valid  <= 1'b0;
      patch_ro_valid   <= 1'b0;
      patch_done_valid <= 1'b0;
      open_valid_q     <= 1'b0;
    end else if (link_flush) begin
      patch_crc_valid  <= 1'b0;
      patch_ro_valid   <= 1'b0;
      patch_done_valid <= 1'b0;
      open_valid_q     <= 1'b0;
    end else begin
      if (crc_free) begin
        patch_crc_valid <= out_take && ((kind_p5 == KIND_PAYLOAD) || (kind_p5 == KIND_TRAILER));
      end
      if (ro_free) begin
        patch_ro_valid <= send_open;
      end
      if (done_free) begin
        patch_done_valid <= out_take && (kind_p5 == KIND_DONE);
      end
      if (out_take && (kind_p5 == KIND_PAYLOAD)) begin
        open_valid_q <= 1'b1;
      end else if (send_open) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take && ((kind_p5 == KIND_PAYLOAD) || (kind_p5 == KIND_TRAILER))) begin
      patch_crc_idx     <= idx_p5;
      patch_crc_len_m1  <= len_m1_p5;
      patch_crc_trailer <= kind_p5 == KIND_TRAILER;
      patch_crc_offset  <= rel_p5;
      patch_crc_value   <= value_p5;
    end

    if (send_open) begin
      patch_ro_idx  <= open_idx_q;
      patch_ro_beat <= open_beat_q;
      patch_ro_mask <= open_mask_q;
      patch_ro_xor  <= open_xor_q;
    end

    if (out_take && (kind_p5 == KIND_PAYLOAD)) begin
      open_idx_q  <= idx_p5;
      open_beat_q <= beat_p5;
      if (same_beat) begin
        open_mask_q <= open_mask_q | (BEAT_BYTES'(1) << byte_lane_p5);
        open_xor_q  <= open_xor_q ^ (BEAT_W'(value_p5) << {byte_lane_p5, 3'b000});
      end else begin
        open_mask_q <= BEAT_BYTES'(1) << byte_lane_p5;
        open_xor_q  <= BEAT_W'(value_p5) << {byte_lane_p5, 3'b000};
      end
    end

    if (out_take && (kind_p5 == KIND_DONE)) begin
      patch_done_failed <= failed_p5;
      patch_done_mode   <= mode_p5;
      patch_done_block  <= block_p5;
      patch_done_lane   <= lane_p5;
      patch_done_hit    <= span_any_p5;
      patch_done_first  <= span_first_p5;
      patch_done_last   <= span_last_p5;
    end
  end

endmodule
