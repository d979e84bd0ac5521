// HARQ kept store of the receive side: two banks of kept codewords, IR combine and replay feed.
module bnh_harq_kept
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES = BUF_BYTES_MAX,
    parameter  int unsigned IRS_DEPTH = IRS_DEPTH_MAX,
    localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES
) (
    input logic clk,
    input logic rst_n,

    // Link
    input logic ctl_hqr_en,       // HARQ active on the link
    input logic ctl_hqr_linkdown,

    // Bursts heard with a decoded header
    input  logic                        hdr_hqr_start,
    input  logic                        hdr_hqr_data,       // DATA burst
    input  logic      [BURST_NUM_W-1:0] hdr_hqr_burst_num,
    input  fec_mode_e                   hdr_hqr_mode,
    output logic      [ KEEP_CNT_W-1:0] hqr_dec_limit,

    // Every burst heard: header decisions and ends
    input logic hdr_hqr_hdr_valid,
    input logic hdr_hqr_hdr_ok,
    input logic hdr_hqr_end,
    input logic hdr_hqr_end_region, // with end: the burst sent a region to the decoder

    // Failed and suspect codewords offered by the decoder
    input  logic     dec_hqr_valid,
    input  keep_cw_t dec_hqr_cw,
    output logic     hqr_cnt_cw_kept,

    // Held fragments, by the bank of their burst
    input logic                  hld_hqr_span_valid,
    input logic                  hld_hqr_span_bank,
    input logic [BYTE_CNT_W-1:0] hld_hqr_span_offset,
    /* verilator lint_off UNUSEDSIGNAL */
    // The CRC field follows the payload padded to four bytes
    input logic [     LEN_W-1:0] hld_hqr_span_len_m1,
    /* verilator lint_on UNUSEDSIGNAL */

    // IR section of the burst heard, one entry a beat
    input  logic                        rxc_hqr_ir_valid,
    input  logic [IR_ENTRY_BYTES*8-1:0] rxc_hqr_ir_entry,
    input  logic                        rxc_hqr_ir_end,
    output logic                        hqr_cnt_ir_accept,
    output logic                        hqr_cnt_ir_reject,

    // Replay results in kept order
    output logic                        hqr_ptc_valid,
    input  logic                        ptc_hqr_ready,
    output logic                        hqr_ptc_done,
    output logic                        hqr_ptc_failed,           // done record: failed again
    output logic      [  IRS_BLK_W-1:0] hqr_ptc_block,
    output logic      [ LANE_IDX_W-1:0] hqr_ptc_lane,
    output logic      [            7:0] hqr_ptc_slot,
    output logic      [            7:0] hqr_ptc_value,
    output fec_mode_e                   hqr_ptc_mode,
    output logic                        hqr_ptc_replay_end,
    output logic      [BURST_NUM_W-1:0] hqr_ptc_replay_burst_num,

    // Bank events for the held queue
    output logic hqr_hld_alloc_valid,  // a bank is given to the burst starting
    output logic hqr_hld_alloc_bank,
    output logic hqr_hld_feed_start,   // the replay of a bank starts
    output logic hqr_hld_feed_bank,
    output logic hqr_hld_feed_none,    // with feed_start: the bank got no IR entry
    input  logic hld_hqr_feed_hold     // the held queue still resolves the last replay
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned KEEP_W = (HARQ_KEEP > 1) ? $clog2(HARQ_KEEP) : 1;
  localparam int unsigned COUNT_W = $clog2(HARQ_KEEP + 1);
  localparam int unsigned BLOCKS = 1 << IRS_BLK_W;
  localparam int unsigned CW_W = $bits(keep_cw_t);
  localparam int unsigned VALUES_W = IR_VALUES * 8;
  localparam int unsigned OWED_W = 6;  // codewords inside the replay decoder
  localparam int unsigned RPL_COUNT_W = 6;
  localparam int unsigned PULSE_W = 3;  // end pulses owed by bursts heard

  typedef enum logic [2:0] {
    BANK_FREE  = 3'd0,
    BANK_FILL  = 3'd1,  // its burst is being received
    BANK_WAIT  = 3'd2,  // waiting for the IR section of the next burst heard
    BANK_QUEUE = 3'd3,  // IR section over, waiting for the replay decoder
    BANK_FEED  = 3'd4
  } bank_state_e;

  // Per-bank block map: first kept index of a block and its kept lanes
  typedef struct packed {
    logic [KEEP_W-1:0]    first;
    logic [IRS_DEPTH-1:0] lanes;
  } map_entry_t;

  localparam int unsigned MAP_W = $bits(map_entry_t);

  // BANK STATE
  bank_state_e [ BANKS-1:0]                  bank_state_q;
  logic        [ BANKS-1:0][BURST_NUM_W-1:0] bank_num_q;
  logic        [ BANKS-1:0][    COUNT_W-1:0] bank_count_q;
  logic        [ BANKS-1:0][  HARQ_KEEP-1:0] bank_got_q;  // entry received
  logic        [ BANKS-1:0][     BLOCKS-1:0] bank_seen_q;  // block has a kept codeword
  logic        [ BANKS-1:0][     BLOCKS-1:0] bank_held_q;  // block lies under a held fragment
  logic        [ BANKS-1:0]                  bank_any_q;  // an entry was accepted
  fec_mode_e   [ BANKS-1:0]                  bank_mode_q;

  logic        [ BANKS-1:0]                  bank_avail;
  logic                                      alloc_take;
  logic                                      alloc_ok;
  logic                                      alloc_bank;
  logic                                      entry_any;  // a bank waits for the entry at stage D
  logic                                      entry_bank;
  logic                                      queue_any;
  logic                                      queue_bank;
  logic                                      feed_any;
  logic                                      feed_bank;
  logic                                      feed_start;
  logic                                      feed_finish;
  logic                                      ir_end_f;
  logic                                      accept_f;
  logic        [KEEP_W-1:0]                  index_f;
  logic                                      bank_f;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_avail[b] = (bank_state_q[b] == BANK_FREE) ||
          ((bank_state_q[b] == BANK_FILL) && (bank_count_q[b] == '0));
    end
  end

  assign alloc_take = hdr_hqr_start && hdr_hqr_data && ctl_hqr_en && !ctl_hqr_linkdown;
  assign alloc_ok   = alloc_take && (|bank_avail);
  assign alloc_bank = !bank_avail[0];

  assign queue_any  = (bank_state_q[0] == BANK_QUEUE) || (bank_state_q[1] == BANK_QUEUE);
  // Both banks can wait at once, so the one whose wait ended first is replayed first
  logic queue_first_q;

  assign queue_bank = ((bank_state_q[0] == BANK_QUEUE) && (bank_state_q[1] == BANK_QUEUE)) ?
      queue_first_q : (bank_state_q[0] != BANK_QUEUE);
  assign feed_any = (bank_state_q[0] == BANK_FEED) || (bank_state_q[1] == BANK_FEED);
  assign feed_bank = bank_state_q[0] != BANK_FEED;

  // BURSTS HEARD
  // The receive check gives one end pulse for every burst heard with a decoded header, in the
  // order heard. A burst with a region is counted at its start and one without at its end, and a
  // filling bank waits from the next burst heard for that burst's pulse, which comes after every
  // pulse still owed then. A burst cut off before its own section has passed therefore does not
  // take the pulse of the burst that cut it.
  logic                            open_ok_q;  // the header decision of the burst being heard
  logic                            plain_end;  // a burst with a decoded header and no region ended
  logic                            heard;
  logic                            pulse_take;
  logic [PULSE_W-1:0]              owed_pulses_q;
  logic [  BANKS-1:0][PULSE_W-1:0] bank_skip_q;  // pulses before the one that ends the wait

  assign plain_end  = hdr_hqr_end && !hdr_hqr_end_region &&
      (hdr_hqr_hdr_valid ? hdr_hqr_hdr_ok : open_ok_q);
  assign heard = (hdr_hqr_start || plain_end) && ctl_hqr_en && !ctl_hqr_linkdown;
  assign pulse_take = ir_end_f && (owed_pulses_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_ok_q <= 1'b0;
    end else if (hdr_hqr_end) begin
      open_ok_q <= 1'b0;
    end else if (hdr_hqr_hdr_valid) begin
      open_ok_q <= hdr_hqr_hdr_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_pulses_q <= '0;
    end else if (ctl_hqr_linkdown || !ctl_hqr_en) begin
      owed_pulses_q <= '0;
    end else begin
      owed_pulses_q <= owed_pulses_q + PULSE_W'(hdr_hqr_start) + PULSE_W'(plain_end) -
          PULSE_W'(pulse_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_skip_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (heard && (bank_state_q[b] == BANK_FILL)) begin
          bank_skip_q[b] <= owed_pulses_q - PULSE_W'(pulse_take);
        end else if (ir_end_f && (bank_skip_q[b] != '0)) begin
          bank_skip_q[b] <= bank_skip_q[b] - PULSE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_state_q[b] <= BANK_FREE;
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (ctl_hqr_linkdown) begin
          bank_state_q[b] <= BANK_FREE;
        end else if (hdr_hqr_start && alloc_ok && (alloc_bank == 1'(b))) begin
          bank_state_q[b] <= BANK_FILL;
        end else if (heard && (bank_state_q[b] == BANK_FILL)) begin
          bank_state_q[b] <= (bank_count_q[b] == '0) ? BANK_FREE : BANK_WAIT;
        end else if (ir_end_f && (bank_state_q[b] == BANK_WAIT) && (bank_skip_q[b] == '0)) begin
          bank_state_q[b] <= BANK_QUEUE;
        end else if (feed_start && (queue_bank == 1'(b))) begin
          bank_state_q[b] <= BANK_FEED;
        end else if (feed_finish && (feed_bank == 1'(b))) begin
          bank_state_q[b] <= BANK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_first_q <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (ir_end_f && (bank_state_q[b] == BANK_WAIT) && (bank_skip_q[b] == '0) &&
            (bank_state_q[1-b] != BANK_QUEUE)) begin
          queue_first_q <= 1'(b);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (alloc_ok && (alloc_bank == 1'(b))) begin
        bank_num_q[b]  <= hdr_hqr_burst_num;
        bank_mode_q[b] <= hdr_hqr_mode;
      end
    end
  end

  // HELD BLOCKS
  // A held fragment covers the blocks from its first payload byte to the last byte of its CRC
  // field, as in the request section, so exactly the codewords asked for are replayed. The
  // block is offset / (IRS_DEPTH * k) by a reciprocal rounded up, exact for every offset below
  // 2^SPAN_OFF_W at the three modes and both depths.
  localparam int unsigned SPAN_OFF_W = BYTE_CNT_W + 1;
  localparam int unsigned RECIP_SHIFT = SPAN_OFF_W + IRS_BLK_W;
  localparam int unsigned RECIP_W = 25;
  localparam int unsigned RECIP_LO_W = 9;  // the reciprocal in three parts, for shorter products
  localparam int unsigned RECIP_MID_W = 8;
  localparam int unsigned RECIP_HI_W = RECIP_W - RECIP_LO_W - RECIP_MID_W;
  localparam int unsigned SPAN_BYTES = (1 << LEN_W) + 4;  // longest payload, padding and CRC
  localparam int unsigned SPAN_BLOCKS = (SPAN_BYTES + IRS_DEPTH * 223 - 2) / (IRS_DEPTH * 223) + 1;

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

  logic                                   div_valid_q;
  logic                                   div_bank_q;
  logic      [            SPAN_OFF_W-1:0] div_first_q;
  logic      [            SPAN_OFF_W-1:0] div_last_q;
  fec_mode_e                              div_mode_q;
  logic      [               RECIP_W-1:0] div_recip;
  logic                                   mul_valid_q;
  logic                                   mul_bank_q;
  logic      [ SPAN_OFF_W+RECIP_LO_W-1:0] mul_first_lo_q;
  logic      [ SPAN_OFF_W+RECIP_LO_W-1:0] mul_last_lo_q;
  logic      [SPAN_OFF_W+RECIP_MID_W-1:0] mul_first_mid_q;
  logic      [SPAN_OFF_W+RECIP_MID_W-1:0] mul_last_mid_q;
  logic      [ SPAN_OFF_W+RECIP_HI_W-1:0] mul_first_hi_q;
  logic      [ SPAN_OFF_W+RECIP_HI_W-1:0] mul_last_hi_q;
  logic                                   span_valid_q;
  logic                                   span_bank_q;
  logic      [             IRS_BLK_W-1:0] span_first_q;
  logic      [             IRS_BLK_W-1:0] span_last_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below RECIP_SHIFT are the fraction
  logic      [    SPAN_OFF_W+RECIP_W-1:0] first_prod;
  logic      [    SPAN_OFF_W+RECIP_W-1:0] last_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  // The mode is taken with the span, so that the multipliers start from its flops. It is the
  // bank's mode of the next cycle, which a burst given the bank in this cycle sets.
  fec_mode_e                              span_mode;

  assign span_mode = (alloc_ok && (alloc_bank == hld_hqr_span_bank)) ? hdr_hqr_mode :
      bank_mode_q[hld_hqr_span_bank];

  always_comb begin
    case (div_mode_q)
      MODE_RS249: div_recip = RECIP_249;
      MODE_RS239: div_recip = RECIP_239;
      default:    div_recip = RECIP_223;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_q  <= 1'b0;
      mul_valid_q  <= 1'b0;
      span_valid_q <= 1'b0;
    end else begin
      div_valid_q  <= hld_hqr_span_valid && !ctl_hqr_linkdown;
      mul_valid_q  <= div_valid_q && !ctl_hqr_linkdown;
      span_valid_q <= mul_valid_q && !ctl_hqr_linkdown;
    end
  end

  always_ff @(posedge clk) begin
    if (hld_hqr_span_valid) begin
      div_bank_q <= hld_hqr_span_bank;
      div_mode_q <= span_mode;
      div_first_q <= SPAN_OFF_W'(hld_hqr_span_offset);
      div_last_q  <= SPAN_OFF_W'(hld_hqr_span_offset) +
                     SPAN_OFF_W'({hld_hqr_span_len_m1[LEN_W-1:2], 2'b00}) + SPAN_OFF_W'(7);
    end
    if (div_valid_q) begin
      mul_bank_q      <= div_bank_q;
      mul_first_lo_q  <= div_first_q * div_recip[RECIP_LO_W-1:0];
      mul_last_lo_q   <= div_last_q * div_recip[RECIP_LO_W-1:0];
      mul_first_mid_q <= div_first_q * div_recip[RECIP_LO_W+:RECIP_MID_W];
      mul_last_mid_q  <= div_last_q * div_recip[RECIP_LO_W+:RECIP_MID_W];
      mul_first_hi_q  <= div_first_q * div_recip[RECIP_W-1-:RECIP_HI_W];
      mul_last_hi_q   <= div_last_q * div_recip[RECIP_W-1-:RECIP_HI_W];
    end
    if (mul_valid_q) begin
      span_bank_q  <= mul_bank_q;
      span_first_q <= first_prod[RECIP_SHIFT+:IRS_BLK_W];
      span_last_q  <= last_prod[RECIP_SHIFT+:IRS_BLK_W];
    end
  end

  assign first_prod = ((SPAN_OFF_W + RECIP_W)'(mul_first_hi_q) << (RECIP_LO_W + RECIP_MID_W)) +
      ((SPAN_OFF_W + RECIP_W)'(mul_first_mid_q) << RECIP_LO_W) +
      (SPAN_OFF_W + RECIP_W)'(mul_first_lo_q);
  assign last_prod = ((SPAN_OFF_W + RECIP_W)'(mul_last_hi_q) << (RECIP_LO_W + RECIP_MID_W)) +
      ((SPAN_OFF_W + RECIP_W)'(mul_last_mid_q) << RECIP_LO_W) +
      (SPAN_OFF_W + RECIP_W)'(mul_last_lo_q);

  // Counts and flags are cleared when the bank is given to a burst, and at link-down so that the
  // checker sees an empty store. The block flags are flops because the map RAM is never cleared:
  // a block without them set this burst is not looked up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count_q <= '0;
      bank_got_q   <= '0;
      bank_seen_q  <= '0;
      bank_held_q  <= '0;
      bank_any_q   <= '0;
    end else if (ctl_hqr_linkdown) begin
      bank_count_q <= '0;
      bank_got_q   <= '0;
      bank_seen_q  <= '0;
      bank_held_q  <= '0;
      bank_any_q   <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (alloc_ok && (alloc_bank == 1'(b))) begin
          bank_count_q[b] <= '0;
          bank_got_q[b]   <= '0;
          bank_seen_q[b]  <= '0;
          bank_held_q[b]  <= '0;
          bank_any_q[b]   <= 1'b0;
        end else begin
          if (dec_hqr_valid && (bank_state_q[b] == BANK_FILL)) begin
            bank_count_q[b] <= bank_count_q[b] + COUNT_W'(1);
            bank_seen_q[b][dec_hqr_cw.block] <= 1'b1;
          end
          if (accept_f && (bank_f == 1'(b))) begin
            bank_got_q[b][index_f] <= 1'b1;
            bank_any_q[b] <= 1'b1;
          end
          if (span_valid_q && (span_bank_q == 1'(b))) begin
            for (int unsigned k = 0; k < SPAN_BLOCKS; k++) begin
              if ((span_first_q + IRS_BLK_W'(k)) <= span_last_q) begin
                bank_held_q[b][span_first_q+IRS_BLK_W'(k)] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // LIMIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hqr_dec_limit <= '0;
    end else if (ctl_hqr_linkdown) begin
      hqr_dec_limit <= '0;
    end else if (hdr_hqr_start) begin
      hqr_dec_limit <= alloc_ok ? KEEP_CNT_W'(HARQ_KEEP) : '0;
    end
  end

  // OFFERS AND BLOCK MAP
  logic                       fill_bank;
  logic                       fill_open_q;  // an offer of this burst has been written
  logic       [IRS_BLK_W-1:0] fill_block_q;
  logic       [   KEEP_W-1:0] fill_first_q;
  logic       [IRS_DEPTH-1:0] fill_lanes_q;
  logic       [   KEEP_W-1:0] fill_index;
  logic                       fill_new_block;
  map_entry_t                 fill_map;

  assign fill_bank      = bank_state_q[0] != BANK_FILL;
  assign fill_index     = KEEP_W'(bank_count_q[fill_bank]);
  assign fill_new_block = !fill_open_q || (dec_hqr_cw.block != fill_block_q);

  always_comb begin
    fill_map.first = fill_new_block ? fill_index : fill_first_q;
    fill_map.lanes = fill_new_block ? '0 : fill_lanes_q;
    fill_map.lanes[dec_hqr_cw.lane[$clog2(IRS_DEPTH)-1:0]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= 1'b0;
    end else if (ctl_hqr_linkdown || hdr_hqr_start) begin
      fill_open_q <= 1'b0;
    end else if (dec_hqr_valid) begin
      fill_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_hqr_valid) begin
      fill_block_q <= dec_hqr_cw.block;
      fill_first_q <= fill_map.first;
      fill_lanes_q <= fill_map.lanes;
    end
  end

  // An offer counts as kept only where the filling bank counts it
  assign hqr_cnt_cw_kept = dec_hqr_valid && !ctl_hqr_linkdown &&
      (bank_state_q[fill_bank] == BANK_FILL) && !(alloc_ok && (alloc_bank == fill_bank));

  // IR ENTRY DECODE
  localparam int unsigned BLOCK_W = CODE_BLOCK_BYTES * 8;

  logic      [            1:0]                  half_valid;
  logic      [            1:0][HDR_FIELD_W-1:0] half_bits;
  logic      [            1:0]                  half_ok;
  ir_field_t [            1:0]                  half_field;
  logic      [HDR_DEC_LAT-1:0]                  end_pipe_q;
  logic      [HDR_DEC_LAT-1:0]                  kill_pipe_q;  // entries decoding at link-down

  for (genvar h = 0; h < 2; h++) begin : g_half
    /* verilator lint_off PINCONNECTEMPTY */
    bnh_hdr_dec u_hdr_dec (
        .clk               (clk),
        .rst_n             (rst_n),
        .in_valid          (rxc_hqr_ir_valid),
        .in_block          (rxc_hqr_ir_entry[h*BLOCK_W+:BLOCK_W]),
        .out_valid         (half_valid[h]),
        .out_fields        (half_bits[h]),
        .out_ok            (half_ok[h]),
        .out_bits_corrected()
    );
    /* verilator lint_on PINCONNECTEMPTY */
    assign half_field[h] = ir_field_t'(half_bits[h]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_pipe_q  <= '0;
      kill_pipe_q <= '0;
    end else begin
      end_pipe_q  <= {end_pipe_q[HDR_DEC_LAT-2:0], rxc_hqr_ir_end && !ctl_hqr_linkdown};
      kill_pipe_q <= {kill_pipe_q[HDR_DEC_LAT-2:0], ctl_hqr_linkdown};
    end
  end

  // STAGE D: ACCEPT RULES ON THE FIELDS, MAP READ
  logic valid_d;
  logic end_d;
  logic fields_ok_d;
  logic lane_ok_d;

  assign valid_d = (&half_valid) && !(|kill_pipe_q) && !ctl_hqr_linkdown;
  assign end_d = end_pipe_q[HDR_DEC_LAT-1] && !(|kill_pipe_q) && !ctl_hqr_linkdown;
  assign lane_ok_d = 32'(half_field[0].lane) < IRS_DEPTH;

  assign fields_ok_d = half_ok[0] && half_ok[1] &&
      (half_field[0].spare == '0) && (half_field[1].spare == '0) &&
      !half_field[0].half && half_field[1].half &&
      (half_field[0].burst_num == half_field[1].burst_num) &&
      (half_field[0].block == half_field[1].block) &&
      (half_field[0].lane == half_field[1].lane) &&
      (half_field[0].mode == half_field[1].mode) &&
      entry_any && (half_field[0].burst_num == bank_num_q[entry_bank]) && lane_ok_d &&
      bank_seen_q[entry_bank][half_field[0].block];

  // STAGE E: KEPT INDEX FROM THE MAP, KEPT CODEWORD READ
  logic                             valid_e_q;
  logic                             end_e_q;
  logic                             ok_e_q;
  logic                             bank_e_q;
  fec_mode_e                        mode_e_q;
  logic       [ IRS_BLK_W-1:0]      block_e_q;
  logic       [LANE_IDX_W-1:0]      lane_e_q;
  logic       [ IR_VALUES-1:0][7:0] values_e_q;
  map_entry_t                       map_e;
  logic       [ IRS_DEPTH-1:0]      below_e;
  logic       [      KEEP_W:0]      rank_e;
  logic       [      KEEP_W:0]      index_e;
  logic                             hit_e;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e_q <= 1'b0;
      end_e_q   <= 1'b0;
    end else begin
      valid_e_q <= valid_d;
      end_e_q   <= end_d;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d) begin
      ok_e_q     <= fields_ok_d;
      bank_e_q   <= entry_bank;
      mode_e_q   <= half_field[0].mode;
      block_e_q  <= half_field[0].block;
      lane_e_q   <= half_field[0].lane;
      values_e_q <= {half_field[1].values, half_field[0].values};
    end
  end

  always_comb begin
    below_e = map_e.lanes & ((IRS_DEPTH'(1) << lane_e_q[$clog2(IRS_DEPTH)-1:0]) - IRS_DEPTH'(1));
    rank_e  = '0;
    for (int l = 0; l < IRS_DEPTH; l++) begin
      rank_e = rank_e + (KEEP_W + 1)'(below_e[l]);
    end
    index_e = (KEEP_W + 1)'(map_e.first) + rank_e;
    hit_e = ok_e_q && map_e.lanes[lane_e_q[$clog2(IRS_DEPTH)-1:0]] &&
        (index_e < (KEEP_W + 1)'(bank_count_q[bank_e_q]));
  end

  // STAGE F: CHECK AGAINST THE KEPT CODEWORD, RECORD THE VALUES
  logic                            valid_f_q;
  logic                            end_f_q;
  logic                            ok_f_q;
  logic                            bank_f_q;
  fec_mode_e                       mode_f_q;
  logic      [ IRS_BLK_W-1:0]      block_f_q;
  logic      [LANE_IDX_W-1:0]      lane_f_q;
  logic      [    KEEP_W-1:0]      index_f_q;
  logic      [ IR_VALUES-1:0][7:0] values_f_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag of the kept codeword is compared
  keep_cw_t                        kept_f;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f_q <= 1'b0;
      end_f_q   <= 1'b0;
    end else if (ctl_hqr_linkdown) begin
      valid_f_q <= 1'b0;
      end_f_q   <= 1'b0;
    end else begin
      valid_f_q <= valid_e_q;
      end_f_q   <= end_e_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e_q) begin
      ok_f_q     <= hit_e;
      bank_f_q   <= bank_e_q;
      mode_f_q   <= mode_e_q;
      block_f_q  <= block_e_q;
      lane_f_q   <= lane_e_q;
      index_f_q  <= KEEP_W'(index_e);
      values_f_q <= values_e_q;
    end
  end

  // The entry flag is read and set in this one stage, so a duplicate right behind needs no
  // forwarding
  assign bank_f = bank_f_q;
  assign index_f = index_f_q;
  assign accept_f = valid_f_q && ok_f_q && (bank_state_q[bank_f_q] == BANK_WAIT) &&
      (kept_f.block == block_f_q) && (kept_f.lane == lane_f_q) && (kept_f.mode == mode_f_q) &&
      !bank_got_q[bank_f_q][index_f_q];
  assign ir_end_f = end_f_q;

  // The entry belongs to the section of the first pulse behind it, so the bank it serves is the
  // waiting one that skips exactly the pulses ahead of it in this pipeline
  logic [PULSE_W-1:0] ahead_d;

  assign ahead_d = PULSE_W'(end_d) + PULSE_W'(end_e_q) + PULSE_W'(end_f_q);

  always_comb begin
    entry_any  = 1'b0;
    entry_bank = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if ((bank_state_q[b] == BANK_WAIT) && (bank_skip_q[b] == ahead_d)) begin
        entry_any  = 1'b1;
        entry_bank = 1'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hqr_cnt_ir_accept <= 1'b0;
      hqr_cnt_ir_reject <= 1'b0;
    end else begin
      hqr_cnt_ir_accept <= valid_f_q && accept_f;
      hqr_cnt_ir_reject <= valid_f_q && !accept_f;
    end
  end

  // REPLAY FEED
  logic feed_rd_en;
  logic [KEEP_W-1:0] feed_rd_index;
  logic [COUNT_W-1:0] feed_next_q;  // next kept index to read
  logic feed_rd_pending_q;
  logic feed_rd_got_q;
  logic feed_valid_q;
  logic feed_got_q;
  keep_cw_t feed_cw_q;
  keep_cw_t feed_cw;
  keep_cw_t feed_kept;
  logic [IR_VALUES-1:0][7:0] feed_values;
  logic rpl_ready;
  logic feed_to_rpl;
  logic feed_fail_load;
  logic feed_keep;  // the codeword lies under a held fragment
  logic feed_skip;
  logic [OWED_W-1:0] owed_q;  // codewords sent to the replay decoder, done record not yet out
  logic drop_q;  // replay results from before a link-down are dropped
  logic rpl_valid;
  logic rpl_done;
  logic rpl_failed;
  logic [7:0] rpl_slot;
  logic [7:0] rpl_value;
  /* verilator lint_off UNUSEDSIGNAL */
  // The output does not carry the correction count
  logic [RPL_COUNT_W-1:0] rpl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  fec_mode_e rpl_mode;
  logic [IRS_BLK_W-1:0] rpl_block;
  logic [LANE_IDX_W-1:0] rpl_lane;
  logic rpl_out_ready;
  logic rpl_done_taken;
  logic out_free;

  // ORDER OF RESULTS
  // Each codeword leaves a tag in kept order as it goes to the decoder or fails for want of an
  // entry. A fail is reported when its tag reaches the head, behind the decodes before it, so it
  // never has to wait for the decoder to drain.
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    logic                  fail;
    fec_mode_e             mode;
    logic [IRS_BLK_W-1:0]  block;
    logic [LANE_IDX_W-1:0] lane;
  } order_t;

  order_t                   order_push_tag;
  order_t                   order_head;
  logic                     order_push;
  logic                     order_pop;
  logic                     order_any;
  logic   [ORDER_CNT_W-1:0] order_count;
  logic                     head_fail;
  logic                     fail_out;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                     order_room;  // reads are gated on the count
  /* verilator lint_on UNUSEDSIGNAL */

  assign feed_start = queue_any && !feed_any && !drop_q && (owed_q == '0) && !order_any &&
      !hld_hqr_feed_hold && !ctl_hqr_linkdown;
  assign feed_rd_en = feed_any && bank_any_q[feed_bank] &&
      (feed_next_q != bank_count_q[feed_bank]) && !feed_rd_pending_q && !feed_valid_q &&
      (order_count < ORDER_CNT_W'(ORDER_DEPTH)) && !ctl_hqr_linkdown;
  assign feed_rd_index = KEEP_W'(feed_next_q);

  assign out_free = !hqr_ptc_valid || ptc_hqr_ready;
  // A codeword that no held fragment lies over was not asked for, and leaves without a decode or
  // a done record. One already offered when the link went down stays offered.
  assign feed_keep = bank_held_q[feed_bank][feed_cw_q.block] || drop_q;
  assign feed_to_rpl = feed_valid_q && feed_got_q && feed_keep;
  assign feed_fail_load = feed_valid_q && !feed_got_q && feed_keep && !drop_q && !ctl_hqr_linkdown;
  assign feed_skip = feed_valid_q && !feed_keep && !ctl_hqr_linkdown;
  // A bank that got no entry at all is not read: the held queue releases all its records
  assign feed_finish = feed_any &&
      ((feed_next_q == bank_count_q[feed_bank]) || !bank_any_q[feed_bank]) &&
      !feed_rd_pending_q && !feed_valid_q && (owed_q == '0) && !order_any && !hqr_ptc_valid;

  assign order_push = ((feed_to_rpl && rpl_ready) || feed_fail_load) && !drop_q;
  assign order_push_tag = '{
          fail: !feed_got_q,
          mode: feed_cw_q.mode,
          block: feed_cw_q.block,
          lane: feed_cw_q.lane
      };
  assign head_fail = order_any && order_head.fail;
  assign fail_out = head_fail && out_free && !drop_q && !ctl_hqr_linkdown;
  assign order_pop = fail_out || (rpl_done_taken && !drop_q);

  bnh_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (ctl_hqr_linkdown),
      .push      (order_push),
      .push_data (order_push_tag),
      .push_ready(order_room),
      .pop       (order_pop),
      .pop_data  (order_head),
      .pop_valid (order_any),
      .count     (order_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_next_q <= '0;
    end else if (feed_start || ctl_hqr_linkdown) begin
      feed_next_q <= '0;
    end else if (feed_rd_en) begin
      feed_next_q <= feed_next_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_rd_pending_q <= 1'b0;
    end else begin
      feed_rd_pending_q <= feed_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_rd_en) begin
      feed_rd_got_q <= bank_got_q[feed_bank][feed_rd_index];
    end
  end

  // Combine: the IR values are added into S_2t to S_2t+15 as the codeword leaves the store
  always_comb begin
    feed_cw = feed_kept;
    case (feed_kept.mode)
      MODE_RS249: feed_cw.syn[6+:IR_VALUES] = feed_kept.syn[6+:IR_VALUES] ^ feed_values;
      MODE_RS239: feed_cw.syn[16+:IR_VALUES] = feed_kept.syn[16+:IR_VALUES] ^ feed_values;
      default: feed_cw.syn[32+:IR_VALUES] = feed_kept.syn[32+:IR_VALUES] ^ feed_values;
    endcase
  end

  // A codeword already offered to the replay decoder stays offered across a link-down, because
  // valid must hold until ready; its results are then dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q <= 1'b0;
    end else if (ctl_hqr_linkdown) begin
      feed_valid_q <= feed_to_rpl && !rpl_ready;
    end else if (feed_rd_pending_q) begin
      feed_valid_q <= 1'b1;
    end else if ((feed_to_rpl && rpl_ready) || feed_fail_load || feed_skip) begin
      feed_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_rd_pending_q) begin
      feed_cw_q  <= feed_cw;
      feed_got_q <= feed_rd_got_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(feed_to_rpl && rpl_ready) - OWED_W'(rpl_done_taken);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (ctl_hqr_linkdown) begin
      drop_q <= 1'b1;
    end else if ((owed_q == '0) && !feed_valid_q) begin
      drop_q <= 1'b0;
    end
  end

  // REPLAY DECODER
  assign rpl_out_ready  = drop_q || (out_free && !head_fail);
  assign rpl_done_taken = rpl_valid && rpl_out_ready && rpl_done;

  bnh_harq_replay u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .kept_rpl_valid  (feed_to_rpl),
      .rpl_kept_ready  (rpl_ready),
      .kept_rpl_cw     (feed_cw_q),
      .rpl_patch_valid (rpl_valid),
      .patch_rpl_ready (rpl_out_ready),
      .rpl_patch_done  (rpl_done),
      .rpl_patch_failed(rpl_failed),
      .rpl_patch_count (rpl_count),
      .rpl_patch_slot  (rpl_slot),
      .rpl_patch_value (rpl_value),
      .rpl_patch_mode  (rpl_mode),
      .rpl_patch_block (rpl_block),
      .rpl_patch_lane  (rpl_lane)
  );

  // OUTPUT REGISTER
  // Replay results and no-entry fails never compete: the decoder waits while a fail heads the order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hqr_ptc_valid <= 1'b0;
    end else if (ctl_hqr_linkdown) begin
      hqr_ptc_valid <= 1'b0;
    end else if (out_free) begin
      hqr_ptc_valid <= (rpl_valid && !drop_q && !head_fail) || fail_out;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_out) begin
      hqr_ptc_done   <= 1'b1;
      hqr_ptc_failed <= 1'b1;
      hqr_ptc_block  <= order_head.block;
      hqr_ptc_lane   <= order_head.lane;
      hqr_ptc_slot   <= '0;
      hqr_ptc_value  <= '0;
      hqr_ptc_mode   <= order_head.mode;
    end else if (out_free && rpl_valid) begin
      hqr_ptc_done   <= rpl_done;
      hqr_ptc_failed <= rpl_failed;
      hqr_ptc_block  <= rpl_block;
      hqr_ptc_lane   <= rpl_lane;
      hqr_ptc_slot   <= rpl_done ? '0 : rpl_slot;
      hqr_ptc_value  <= rpl_done ? '0 : rpl_value;
      hqr_ptc_mode   <= rpl_mode;
    end
  end

  // END OF REPLAY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hqr_ptc_replay_end <= 1'b0;
    end else begin
      hqr_ptc_replay_end <= feed_finish && !ctl_hqr_linkdown;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_finish) begin
      hqr_ptc_replay_burst_num <= bank_num_q[feed_bank];
    end
  end

  // BANK EVENTS
  assign hqr_hld_alloc_valid = alloc_ok;
  assign hqr_hld_alloc_bank  = alloc_bank;
  assign hqr_hld_feed_start  = feed_start;
  assign hqr_hld_feed_bank   = queue_bank;
  assign hqr_hld_feed_none   = !bank_any_q[queue_bank];

  // BANK MEMORIES
  logic [BANKS-1:0][    CW_W-1:0] kept_rd_data;
  logic [BANKS-1:0][VALUES_W-1:0] values_rd_data;
  logic [BANKS-1:0][   MAP_W-1:0] map_rd_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic              offer_wr;
    logic              ir_rd;
    logic              feed_rd;
    logic [KEEP_W-1:0] kept_rd_index;

    assign offer_wr      = dec_hqr_valid && (bank_state_q[b] == BANK_FILL);
    assign ir_rd         = valid_e_q && hit_e && (bank_e_q == 1'(b));
    assign feed_rd       = feed_rd_en && (feed_bank == 1'(b));
    assign kept_rd_index = feed_rd ? feed_rd_index : KEEP_W'(index_e);

    bnh_ram_1r1w #(
        .DEPTH(HARQ_KEEP),
        .WIDTH(CW_W)
    ) u_kept (
        .clk    (clk),
        .wr_en  (offer_wr),
        .wr_addr(fill_index),
        .wr_data(dec_hqr_cw),
        .rd_en  (ir_rd || feed_rd),
        .rd_addr(kept_rd_index),
        .rd_data(kept_rd_data[b])
    );

    bnh_ram_1r1w #(
        .DEPTH(HARQ_KEEP),
        .WIDTH(VALUES_W)
    ) u_values (
        .clk    (clk),
        .wr_en  (accept_f && (bank_f_q == 1'(b))),
        .wr_addr(index_f_q),
        .wr_data(values_f_q),
        .rd_en  (feed_rd),
        .rd_addr(feed_rd_index),
        .rd_data(values_rd_data[b])
    );

    bnh_ram_1r1w #(
        .DEPTH(BLOCKS),
        .WIDTH(MAP_W)
    ) u_map (
        .clk    (clk),
        .wr_en  (offer_wr),
        .wr_addr(dec_hqr_cw.block),
        .wr_data(fill_map),
        .rd_en  (valid_d && (entry_bank == 1'(b))),
        .rd_addr(half_field[0].block),
        .rd_data(map_rd_data[b])
    );
  end

  assign map_e       = map_entry_t'(map_rd_data[bank_e_q]);
  assign kept_f      = keep_cw_t'(kept_rd_data[bank_f_q]);
  assign feed_kept   = keep_cw_t'(kept_rd_data[feed_bank]);
  assign feed_values = values_rd_data[feed_bank];

endmodule
