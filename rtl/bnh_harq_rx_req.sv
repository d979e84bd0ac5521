// Request section of the HARQ receiver: kept blocks under held fragments and held seq ranges.
module bnh_harq_rx_req
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = BUF_BYTES_MAX,
    parameter int unsigned IRS_DEPTH = IRS_DEPTH_MAX
) (
    input logic clk,
    input logic rst_n,

    // Link
    input logic bst_all_harq,
    input logic bst_all_linkdown,

    // Bursts heard, kept codewords and held fragments
    input logic       hrx_hqr_start,
    input logic       hrx_hqr_hdr_valid,   // header decision of every burst, a cycle after start
    input logic       hrx_hqr_hdr_ok,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_hdr_t hrx_hqr_hdr,         // burst_num and mode only
    input logic       dec_hqr_valid,
    input keep_cw_t   dec_hqr_cw,          // block and lane only
    input logic       rxc_hqr_hold_valid,
    input hold_rec_t  rxc_hqr_hold,        // offset and length only
    /* verilator lint_on UNUSEDSIGNAL */

    // Burst verdicts final, and whether that burst's header decoded, so it had its start
    input logic             rxc_hqr_ack_done,
    input logic             rxc_hqr_ack_hdr_ok,
    input logic [SEQ_W-1:0] rxc_hqr_ack_base,
    input logic [SEQ_W-1:0] rxc_hqr_ack_end,

    // Held bitmap
    output logic        hqr_rxc_held_rd_en,
    output logic [ 7:0] hqr_rxc_held_rd_addr,
    input  logic        rxc_hqr_held_rd_gnt,
    input  logic [63:0] rxc_hqr_held_rd_data,

    // Our request section
    output logic              hqr_bst_req_valid,
    output logic [      15:0] hqr_bst_req_len,
    input  logic              bst_hqr_req_rd_en,
    input  logic [       6:0] bst_hqr_req_rd_addr,
    output logic [BEAT_W-1:0] hqr_bst_req_rd_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              bst_hqr_req_taken,    // watched by the checker
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              bst_hqr_req_hold      // from the decision until taken
);

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned HARQ_HELD = 2 * HARQ_KEEP;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4;
  localparam int unsigned HEAD_WORDS = REQ_HEAD_BYTES / 4;
  localparam int unsigned SEC_WORDS = HEAD_WORDS + HARQ_KEEP + HARQ_HELD + 1;
  localparam int unsigned SEC_BEATS = (SEC_WORDS + BEAT_WORDS - 1) / BEAT_WORDS;
  localparam int unsigned SEC_AW = (SEC_BEATS > 1) ? $clog2(SEC_BEATS) : 1;
  localparam int unsigned WORD_W = $clog2(SEC_BEATS * BEAT_WORDS + 1);
  localparam int unsigned RANGE_CNT_W = $clog2(HARQ_HELD + 1);
  localparam int unsigned ENTRIES_MAX = (REQ_LEN_MAX - REQ_HEAD_BYTES - CRC32_BYTES) / REQ_ENTRY_BYTES;
  localparam int unsigned ENTRY_CNT_W = $clog2(ENTRIES_MAX + 1);
  localparam int unsigned BANKS = 2;
  localparam int unsigned OFF_W = BYTE_CNT_W + 1;
  localparam int unsigned RECIP_SHIFT = OFF_W + IRS_BLK_W;
  localparam int unsigned RECIP_W = 25;
  localparam int unsigned RECIP_LO_W = 9;  // the reciprocal in three parts, for shorter products
  localparam int unsigned RECIP_MID_W = 8;
  localparam int unsigned RECIP_HI_W = RECIP_W - RECIP_LO_W - RECIP_MID_W;

  // BLOCK DIVISION
  // block = offset / (IRS_DEPTH * k) by a reciprocal rounded up, exact for every offset below
  // 2^OFF_W at the three modes and both depths
  function automatic logic [RECIP_W-1:0] recip(int unsigned k);
    logic [63:0] num;
    logic [63:0] den;
    num = 64'd1 << RECIP_SHIFT;
    den = 64'(IRS_DEPTH * k);
    return RECIP_W'((num + den - 64'd1) / den);
  endfunction

  localparam logic [RECIP_W-1:0] RECIP_249 = recip(249);
  localparam logic [RECIP_W-1:0] RECIP_239 = recip(239);
  localparam logic [RECIP_W-1:0] RECIP_223 = recip(223);

  // ORDER OF BURSTS
  // Each burst heard with a region takes a bank, unless both are waiting for their build; the
  // codewords kept go to the newest burst, held fragments and the next ack_done to the oldest
  typedef struct packed {
    logic                   has_bank;
    logic                   bank;
    fec_mode_e              mode;
    logic [BURST_NUM_W-1:0] burst_num;
  } order_t;

  typedef struct packed {
    logic                   harq;
    logic                   has_bank;
    logic                   bank;
    logic [BURST_NUM_W-1:0] burst_num;
    logic [SEQ_W-1:0]       base;
    logic [SEQ_W-1:0]       end_seq;
  } build_req_t;

  logic   [BANKS-1:0] bank_open_q;  // started, ack_done not yet
  logic   [BANKS-1:0] bank_queued_q;  // ack_done seen, section not yet built
  logic   [BANKS-1:0] bank_free;
  logic   [BANKS-1:0] bank_clear;
  logic   [BANKS-1:0] bank_done;
  logic               alloc_ok;
  logic               alloc_bank;
  logic               fill_valid_q;
  logic               fill_bank_q;
  logic               sec_valid_q;
  logic               sec_bank_q;
  logic               linkdown;
  order_t             order_push;
  order_t             order_head;
  logic               order_valid;
  logic               order_pop;
  logic               build_end;
  logic               begin_build;
  logic               build_ok;
  logic               build_bank;
  logic               build_has_bank_q;
  logic               build_claim_q;  // the build holds a bank of its own or a spare
  logic               build_bank_q;
  logic               ack_own;  // the done pulse belongs to a burst in the order queue
  logic               order_match;
  logic               hold;
  logic   [BANKS-1:0] bank_spare;  // free, and not the bank being sent

  assign linkdown = bst_all_linkdown;
  assign hold = bst_hqr_req_hold;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_free[b]  = !bank_open_q[b] && !bank_queued_q[b];
      bank_spare[b] = bank_free[b] && !(hold && sec_valid_q && (sec_bank_q == 1'(b)));
    end
  end

  // A free bank without the section on offer is taken first, and the bank being sent never
  assign alloc_ok = hrx_hqr_start && bst_all_harq && !linkdown && (|bank_spare);
  always_comb begin
    if (bank_spare[0] && bank_spare[1]) begin
      alloc_bank = sec_valid_q && !sec_bank_q;
    end else begin
      alloc_bank = !bank_spare[0];
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_clear[b] = linkdown || (alloc_ok && (alloc_bank == 1'(b)));
    end
  end

  // A burst whose header decoded without a region has no start, but its done pulse comes with the
  // header flag, so it queues an entry without a bank to keep the queue in burst order
  logic start_q;
  logic hdr_alone;
  logic order_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= hrx_hqr_start;
    end
  end

  assign hdr_alone            = hrx_hqr_hdr_valid && hrx_hqr_hdr_ok && !start_q;
  assign order_in             = hrx_hqr_start || hdr_alone;

  assign order_push.has_bank  = alloc_ok;
  assign order_push.bank      = alloc_bank;
  assign order_push.mode      = hrx_hqr_hdr.mode;
  assign order_push.burst_num = hrx_hqr_hdr.burst_num;
  // A burst whose header failed has no start, so its done pulse leaves the order queue alone.
  // With HARQ inactive every done pulse pops, as the header flag may then be held low.
  assign ack_own              = rxc_hqr_ack_hdr_ok || !bst_all_harq;
  assign order_match          = order_valid && ack_own;
  assign order_pop            = rxc_hqr_ack_done && order_match;

  /* verilator lint_off UNUSEDSIGNAL */
  logic       order_ready;  // four bursts never wait at once
  logic [2:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(4)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (linkdown),
      .push      (order_in),
      .push_data (order_push),
      .push_ready(order_ready),
      .pop       (order_pop),
      .pop_data  (order_head),
      .pop_valid (order_valid),
      .count     (order_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q   <= '0;
      bank_queued_q <= '0;
      fill_valid_q  <= 1'b0;
      fill_bank_q   <= 1'b0;
    end else if (linkdown) begin
      bank_open_q   <= '0;
      bank_queued_q <= '0;
      fill_valid_q  <= 1'b0;
      fill_bank_q   <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (alloc_ok && (alloc_bank == 1'(b))) begin
          bank_open_q[b] <= 1'b1;
        end else if (order_pop && order_head.has_bank && (order_head.bank == 1'(b))) begin
          bank_open_q[b] <= 1'b0;
        end
        if (order_pop && order_head.has_bank && (order_head.bank == 1'(b))) begin
          bank_queued_q[b] <= 1'b1;
        end else if (begin_build && build_ok && (build_bank == 1'(b))) begin
          bank_queued_q[b] <= 1'b1;
        end else if (build_end && build_claim_q && (build_bank_q == 1'(b))) begin
          bank_queued_q[b] <= 1'b0;
        end
      end
      if (hrx_hqr_start) begin
        fill_valid_q <= alloc_ok;
        fill_bank_q  <= alloc_bank;
      end
    end
  end

  // HELD SPANS
  // A held fragment covers its payload, the padding and the CRC field after it
  logic                              d0_valid_q;
  logic                              d0_bank_q;
  fec_mode_e                         d0_mode_q;
  logic      [            OFF_W-1:0] d0_first_q;
  logic      [            OFF_W-1:0] d0_last_q;
  logic                              d1_valid_q;
  logic                              d1_bank_q;
  logic      [ OFF_W+RECIP_LO_W-1:0] d1_first_lo_q;
  logic      [ OFF_W+RECIP_LO_W-1:0] d1_last_lo_q;
  logic      [OFF_W+RECIP_MID_W-1:0] d1_first_mid_q;
  logic      [OFF_W+RECIP_MID_W-1:0] d1_last_mid_q;
  logic      [ OFF_W+RECIP_HI_W-1:0] d1_first_hi_q;
  logic      [ OFF_W+RECIP_HI_W-1:0] d1_last_hi_q;
  logic      [          RECIP_W-1:0] d0_recip;
  logic                              d2_valid_q;
  logic                              d2_bank_q;
  logic      [        IRS_BLK_W-1:0] d2_first_q;
  logic      [        IRS_BLK_W-1:0] d2_last_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below RECIP_SHIFT are the fraction
  logic      [    OFF_W+RECIP_W-1:0] first_prod;
  logic      [    OFF_W+RECIP_W-1:0] last_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    case (d0_mode_q)
      MODE_RS249: d0_recip = RECIP_249;
      MODE_RS239: d0_recip = RECIP_239;
      default:    d0_recip = RECIP_223;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid_q <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      d0_valid_q <= rxc_hqr_hold_valid && bst_all_harq && !linkdown && order_valid &&
                    order_head.has_bank && (order_head.mode != MODE_OFF);
      d1_valid_q <= d0_valid_q && !linkdown;
      d2_valid_q <= d1_valid_q && !linkdown;
    end
  end

  always_ff @(posedge clk) begin
    if (rxc_hqr_hold_valid) begin
      d0_bank_q <= order_head.bank;
      d0_mode_q <= order_head.mode;
      d0_first_q <= OFF_W'(rxc_hqr_hold.offset);
      d0_last_q  <= OFF_W'(rxc_hqr_hold.offset) +
                    OFF_W'({rxc_hqr_hold.len_m1[LEN_W-1:2], 2'b00}) + OFF_W'(7);
    end
    if (d0_valid_q) begin
      d1_bank_q      <= d0_bank_q;
      d1_first_lo_q  <= d0_first_q * d0_recip[RECIP_LO_W-1:0];
      d1_last_lo_q   <= d0_last_q * d0_recip[RECIP_LO_W-1:0];
      d1_first_mid_q <= d0_first_q * d0_recip[RECIP_LO_W+:RECIP_MID_W];
      d1_last_mid_q  <= d0_last_q * d0_recip[RECIP_LO_W+:RECIP_MID_W];
      d1_first_hi_q  <= d0_first_q * d0_recip[RECIP_W-1-:RECIP_HI_W];
      d1_last_hi_q   <= d0_last_q * d0_recip[RECIP_W-1-:RECIP_HI_W];
    end
    if (d1_valid_q) begin
      d2_bank_q  <= d1_bank_q;
      d2_first_q <= first_prod[RECIP_SHIFT+:IRS_BLK_W];
      d2_last_q  <= last_prod[RECIP_SHIFT+:IRS_BLK_W];
    end
  end

  assign first_prod = ((OFF_W + RECIP_W)'(d1_first_hi_q) << (RECIP_LO_W + RECIP_MID_W)) +
      ((OFF_W + RECIP_W)'(d1_first_mid_q) << RECIP_LO_W) +
      (OFF_W + RECIP_W)'(d1_first_lo_q);
  assign last_prod = ((OFF_W + RECIP_W)'(d1_last_hi_q) << (RECIP_LO_W + RECIP_MID_W)) +
      ((OFF_W + RECIP_W)'(d1_last_mid_q) << RECIP_LO_W) +
      (OFF_W + RECIP_W)'(d1_last_lo_q);

  // BANKS
  logic [BANKS-1:0][KEEP_CNT_W-1:0]       bank_blocks;
  logic [BANKS-1:0][BEAT_WORDS-1:0][31:0] bank_acc;
  logic [BANKS-1:0][    WORD_W-1:0]       bank_word_pos;
  logic [BANKS-1:0]                       bank_wr_en;
  logic [BANKS-1:0][    SEC_AW-1:0]       bank_wr_addr;
  logic [BANKS-1:0][    BEAT_W-1:0]       bank_wr_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bnh_harq_rx_req_bank #(
        .IRS_DEPTH(IRS_DEPTH),
        .HARQ_KEEP(HARQ_KEEP),
        .WORD_W   (WORD_W),
        .SEC_AW   (SEC_AW)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .clear(bank_clear[b]),
        .offer_valid(dec_hqr_valid && bst_all_harq && fill_valid_q && (fill_bank_q == 1'(b)) &&
                     !linkdown),
        .offer_block(dec_hqr_cw.block),
        .offer_lane(dec_hqr_cw.lane),
        .span_valid(d2_valid_q && (d2_bank_q == 1'(b)) && !linkdown),
        .span_first(d2_first_q),
        .span_last(d2_last_q),
        .finish(order_pop && order_head.has_bank && (order_head.bank == 1'(b))),
        .done(bank_done[b]),
        .blocks(bank_blocks[b]),
        .acc(bank_acc[b]),
        .word_pos(bank_word_pos[b]),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b])
    );
  end

  // BUILD REQUESTS
  build_req_t req_push;
  build_req_t req_head;
  logic       req_valid;
  logic       req_pop;

  assign req_push.harq      = bst_all_harq;
  assign req_push.has_bank  = order_match && order_head.has_bank;
  assign req_push.bank      = order_head.bank;
  assign req_push.burst_num = order_match ? order_head.burst_num : '0;
  assign req_push.base      = rxc_hqr_ack_base;
  assign req_push.end_seq   = rxc_hqr_ack_end;

  /* verilator lint_off UNUSEDSIGNAL */
  logic       req_ready;  // a build outlasting two bursts is a wrong stream
  logic [1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_fifo #(
      .WIDTH($bits(build_req_t)),
      .DEPTH(2)
  ) u_requests (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (linkdown),
      .push      (rxc_hqr_ack_done),
      .push_data (req_push),
      .push_ready(req_ready),
      .pop       (req_pop),
      .pop_data  (req_head),
      .pop_valid (req_valid),
      .count     (req_count)
  );

  // BUILD PHASES
  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,
    PH_SCAN  = 3'd1,
    PH_FLUSH = 3'd2,
    PH_CRC   = 3'd3,
    PH_EMPTY = 3'd4
  } phase_e;

  phase_e                         phase_q;
  logic                           bank_ready;
  logic                           crc_rd_en;
  logic   [     SEC_AW-1:0]       crc_rd_addr;
  logic   [           31:0]       crc_value;
  logic                           crc_done;
  logic                           spare_ok;
  logic                           spare_bank;
  logic                           scan_valid;
  logic   [            4:0]       scan_count;
  logic   [ BEAT_WORDS-1:0][31:0] scan_words;
  logic                           scan_last;
  logic   [     WORD_W-1:0]       pos_q;  // next free word
  logic   [ BEAT_WORDS-1:0][31:0] acc_q;
  logic   [RANGE_CNT_W-1:0]       ranges_q;
  logic   [ KEEP_CNT_W-1:0]       blocks_q;
  logic   [BURST_NUM_W-1:0]       burst_num_q;
  logic                           final_q;  // every word is in the RAM
  logic                           build_wr_en;
  logic   [     SEC_AW-1:0]       build_wr_addr;
  logic   [     BEAT_W-1:0]       build_wr_data;

  // A burst without a bank of its own is built in a free one, or sent empty when none is free.
  // No build starts while the section on offer is being sent, because its end would replace it.
  assign bank_ready = !req_head.has_bank || bank_done[req_head.bank];
  assign begin_build = req_valid && (phase_q == PH_IDLE) && !linkdown && !hold &&
                       (!req_head.harq || bank_ready);
  assign spare_ok = |bank_free;
  assign spare_bank = !bank_free[0];
  assign build_ok = req_head.harq && (req_head.has_bank || spare_ok);
  assign build_bank = req_head.has_bank ? req_head.bank : spare_bank;
  assign req_pop = begin_build;
  assign build_end = ((phase_q == PH_CRC) && crc_done) || (phase_q == PH_EMPTY);

  bnh_harq_rx_req_scan #(
      .WINDOW(WINDOW)
  ) u_scan (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (linkdown),
      .start       (begin_build && build_ok),
      .base        (req_head.base),
      .end_seq     (req_head.end_seq),
      .held_rd_en  (hqr_rxc_held_rd_en),
      .held_rd_addr(hqr_rxc_held_rd_addr),
      .held_rd_gnt (rxc_hqr_held_rd_gnt),
      .held_rd_data(rxc_hqr_held_rd_data),
      .out_valid   (scan_valid),
      .out_count   (scan_count),
      .out_words   (scan_words),
      .out_last    (scan_last)
  );

  // RANGE ENTRIES AFTER THE BLOCK ENTRIES
  // Ranges stop where the section reaches REQ_LEN_MAX bytes, which only the 2 MiB build can do.
  // No more than HARQ_HELD runs can be held, and the bound checker fails any other cut.
  logic [ ENTRY_CNT_W-1:0]       start_blocks;
  logic [ ENTRY_CNT_W-1:0]       start_room;
  logic [ RANGE_CNT_W-1:0]       range_limit;
  logic [ RANGE_CNT_W-1:0]       room_q;  // range entries still allowed
  logic [             4:0]       take;
  logic [2*BEAT_WORDS-1:0][31:0] win;
  logic                          win_full;
  logic [             4:0]       fill_end;

  assign start_blocks = req_head.has_bank ? ENTRY_CNT_W'(bank_blocks[req_head.bank]) : '0;
  assign start_room = ENTRY_CNT_W'(ENTRIES_MAX) - start_blocks;
  assign range_limit = (32'(start_room) < HARQ_HELD) ? RANGE_CNT_W'(start_room) :
      RANGE_CNT_W'(HARQ_HELD);
  assign take = ((RANGE_CNT_W + 1)'(scan_count) > (RANGE_CNT_W + 1)'(room_q)) ? 5'(room_q) :
      scan_count;
  assign fill_end = 5'(pos_q[3:0]) + take;
  assign win_full = (phase_q == PH_SCAN) && scan_valid && (fill_end >= 5'(BEAT_WORDS));

  always_comb begin
    win = {{BEAT_WORDS{32'd0}}, acc_q};
    for (int i = 0; i < BEAT_WORDS; i++) begin
      if (32'(i) < 32'(take)) begin
        win[5'(pos_q[3:0])+5'(i)] = scan_words[i];
      end
    end
  end

  always_comb begin
    build_wr_en   = 1'b0;
    build_wr_addr = SEC_AW'(pos_q[WORD_W-1:4]);
    build_wr_data = BEAT_W'(win[BEAT_WORDS-1:0]);
    if (win_full) begin
      build_wr_en = 1'b1;
    end else if ((phase_q == PH_FLUSH) && (pos_q[3:0] != '0)) begin
      build_wr_en   = 1'b1;
      build_wr_data = BEAT_W'(acc_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q          <= PH_IDLE;
      pos_q            <= WORD_W'(HEAD_WORDS);
      acc_q            <= '0;
      ranges_q         <= '0;
      room_q           <= '0;
      blocks_q         <= '0;
      burst_num_q      <= '0;
      final_q          <= 1'b0;
      build_has_bank_q <= 1'b0;
      build_claim_q    <= 1'b0;
      build_bank_q     <= 1'b0;
    end else if (linkdown) begin
      phase_q          <= PH_IDLE;
      pos_q            <= WORD_W'(HEAD_WORDS);
      acc_q            <= '0;
      ranges_q         <= '0;
      room_q           <= '0;
      blocks_q         <= '0;
      final_q          <= 1'b0;
      build_has_bank_q <= 1'b0;
      build_claim_q    <= 1'b0;
    end else begin
      if (begin_build) begin
        phase_q          <= build_ok ? PH_SCAN : PH_EMPTY;
        build_has_bank_q <= build_ok;
        build_claim_q    <= build_ok || req_head.has_bank;
        build_bank_q     <= build_bank;
        burst_num_q      <= req_head.burst_num;
        ranges_q         <= '0;
        room_q           <= range_limit;
        final_q          <= 1'b0;
        if (req_head.has_bank) begin
          pos_q    <= bank_word_pos[req_head.bank];
          acc_q    <= bank_acc[req_head.bank];
          blocks_q <= bank_blocks[req_head.bank];
        end else begin
          pos_q    <= WORD_W'(HEAD_WORDS);
          acc_q    <= '0;
          blocks_q <= '0;
        end
      end else begin
        case (phase_q)
          PH_SCAN: begin
            if (scan_valid) begin
              pos_q    <= pos_q + WORD_W'(take);
              ranges_q <= ranges_q + RANGE_CNT_W'(take);
              room_q   <= room_q - RANGE_CNT_W'(take);
              acc_q    <= win_full ? win[2*BEAT_WORDS-1:BEAT_WORDS] : win[BEAT_WORDS-1:0];
              if (scan_last) begin
                phase_q <= PH_FLUSH;
              end
            end
          end
          PH_FLUSH: begin
            final_q <= 1'b1;
            phase_q <= PH_CRC;
          end
          PH_CRC, PH_EMPTY: begin
            if (build_end) begin
              phase_q <= PH_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // SECTION RAMS, ONE A BANK
  logic [BANKS-1:0]             ram_wr_en;
  logic [BANKS-1:0][SEC_AW-1:0] ram_wr_addr;
  logic [BANKS-1:0][BEAT_W-1:0] ram_wr_data;
  logic [BANKS-1:0]             ram_rd_en;
  logic [BANKS-1:0][SEC_AW-1:0] ram_rd_addr;
  logic [BANKS-1:0][BEAT_W-1:0] ram_rd_data;
  logic                         sec_rd_en;

  assign sec_rd_en = bst_hqr_req_rd_en && sec_valid_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_sec
    logic build_here;

    assign build_here = build_has_bank_q && (build_bank_q == 1'(b)) && (phase_q != PH_IDLE);

    always_comb begin
      if (build_here) begin
        ram_wr_en[b]   = build_wr_en;
        ram_wr_addr[b] = build_wr_addr;
        ram_wr_data[b] = build_wr_data;
      end else begin
        ram_wr_en[b]   = bank_wr_en[b];
        ram_wr_addr[b] = bank_wr_addr[b];
        ram_wr_data[b] = bank_wr_data[b];
      end
      if (build_here && crc_rd_en) begin
        ram_rd_en[b]   = 1'b1;
        ram_rd_addr[b] = crc_rd_addr;
      end else begin
        ram_rd_en[b]   = sec_rd_en && (sec_bank_q == 1'(b));
        ram_rd_addr[b] = SEC_AW'(bst_hqr_req_rd_addr);
      end
    end

    bnh_ram_1r1w #(
        .DEPTH(SEC_BEATS),
        .WIDTH(BEAT_W)
    ) u_sec (
        .clk    (clk),
        .wr_en  (ram_wr_en[b]),
        .wr_addr(ram_wr_addr[b]),
        .wr_data(ram_wr_data[b]),
        .rd_en  (ram_rd_en[b]),
        .rd_addr(ram_rd_addr[b]),
        .rd_data(ram_rd_data[b])
    );
  end

  // CRC
  logic crc_reading;
  logic crc_closing;

  assign crc_reading = build_has_bank_q && ((phase_q == PH_SCAN) || (phase_q == PH_FLUSH));
  assign crc_closing = build_has_bank_q && (phase_q == PH_CRC);

  bnh_harq_rx_req_crc #(
      .SEC_AW     (SEC_AW),
      .WORD_W     (WORD_W),
      .RANGE_CNT_W(RANGE_CNT_W)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (linkdown || begin_build),
      .reading  (crc_reading),
      .closing  (crc_closing),
      .fix_start(phase_q == PH_FLUSH),
      .final_pos(final_q),
      .pos      (pos_q),
      .burst_num(burst_num_q),
      .blocks   (blocks_q),
      .ranges   (ranges_q),
      .rd_en    (crc_rd_en),
      .rd_addr  (crc_rd_addr),
      .rd_data  (ram_rd_data[build_bank_q]),
      .done     (crc_done),
      .crc      (crc_value)
  );

  // SECTION ON OFFER
  logic      [      31:0] crc_q;
  req_head_t              sec_head_q;
  logic      [      15:0] sec_len_q;
  logic      [WORD_W-1:0] sec_pos_q;  // word of the CRC field

  always_ff @(posedge clk or negedge rst_n) begin
    // An empty section is on offer after reset and link-down, as the ACK builder offers its own
    if (!rst_n) begin
      sec_valid_q <= 1'b1;
      sec_bank_q  <= 1'b0;
      sec_head_q  <= '0;
      sec_len_q   <= '0;
      sec_pos_q   <= '0;
      crc_q       <= '0;
    end else if (linkdown) begin
      sec_valid_q <= 1'b1;
      sec_len_q   <= '0;
    end else begin
      // A build that ends behind a newer done pulse is not offered, because that pulse's own
      // section replaces it and the planner must not copy the older one in between. The
      // section being sent stays on offer until it is taken, and a done pulse seen meanwhile
      // withdraws it then through its queued build.
      if (((rxc_hqr_ack_done || req_valid) && !hold) || (alloc_ok && (alloc_bank == sec_bank_q))) begin
        sec_valid_q <= 1'b0;
      end else if (build_end && !req_valid) begin
        sec_valid_q <= 1'b1;
        sec_bank_q  <= build_bank_q;
        sec_head_q  <= '0;
        sec_pos_q   <= pos_q;
        crc_q       <= crc_value;
        if ((phase_q == PH_EMPTY) || ((blocks_q == '0) && (ranges_q == '0))) begin
          sec_len_q <= '0;
        end else begin
          sec_head_q.burst_num <= burst_num_q;
          sec_head_q.blocks    <= 16'(blocks_q);
          sec_head_q.ranges    <= 16'(ranges_q);
          sec_len_q            <= 16'({pos_q, 2'b00}) + 16'(CRC32_BYTES);
        end
      end
    end
  end

  assign hqr_bst_req_valid = sec_valid_q;
  assign hqr_bst_req_len   = sec_len_q;

  // READS
  logic              rd_q;
  logic [       6:0] rd_addr_q;
  logic [BEAT_W-1:0] rd_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q      <= 1'b0;
      rd_addr_q <= '0;
    end else begin
      rd_q      <= sec_rd_en && (sec_len_q != '0);
      rd_addr_q <= bst_hqr_req_rd_addr;
    end
  end

  always_comb begin
    rd_beat = ram_rd_data[sec_bank_q];
    if (rd_addr_q == '0) begin
      rd_beat[63:0] = sec_head_q;
    end
    if (!rd_q || (32'(rd_addr_q) > 32'(sec_pos_q[WORD_W-1:4]))) begin
      rd_beat = '0;
    end else if (32'(rd_addr_q) == 32'(sec_pos_q[WORD_W-1:4])) begin
      for (int w = 0; w < BEAT_WORDS; w++) begin
        if (w == 32'(sec_pos_q[3:0])) begin
          rd_beat[32*w+:32] = crc_q;
        end else if (w > 32'(sec_pos_q[3:0])) begin
          rd_beat[32*w+:32] = '0;
        end
      end
    end
  end

  assign hqr_bst_req_rd_data = rd_beat;

endmodule
