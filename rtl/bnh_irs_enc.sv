// IRS block framer and lane encoders between the burst assembler and the baseband.
module bnh_irs_enc
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              bst_enc_valid,
    output logic                              enc_bst_ready,
    input  logic       [          BEAT_W-1:0] bst_enc_data,
    input  logic                              bst_enc_first,
    input  logic                              bst_enc_last,
    input  logic       [$clog2(BEAT_BYTES):0] bst_enc_last_bytes,
    input  fec_mode_e                         bst_enc_mode,
    output logic                              bb_tx_valid,
    input  logic                              bb_tx_ready,
    output logic       [          BEAT_W-1:0] bb_tx_data,
    output logic                              bb_tx_first,
    output logic                              bb_tx_last,
    input  logic                              hqt_enc_en,
    output logic                              enc_hqt_valid,
    output ir_values_t                        enc_hqt_values
);

  localparam int unsigned P = BEAT_BYTES / IRS_DEPTH;  // symbols per lane per beat
  localparam int unsigned P_LOG = $clog2(P);
  localparam int unsigned BLOCK_BEATS = SLOTS / P;
  localparam int unsigned BIDX_W = $clog2(BLOCK_BEATS);
  localparam int unsigned CNT_W = $clog2(BEAT_BYTES) + 1;  // 0 to 64 bytes
  localparam int unsigned FIRST_BYTES = BEAT_BYTES - IRS_DEPTH;
  localparam int unsigned PART_BYTES = 2 * IRS_DEPTH;

  typedef logic [BEAT_BYTES-1:0][SYM_W-1:0] beat_t;
  typedef logic [2*BEAT_BYTES-1:0][SYM_W-1:0] window_t;

  typedef enum logic [2:0] {
    BT_HDR    = 3'd0,
    BT_PLAIN  = 3'd1,
    BT_FIRST  = 3'd2,
    BT_FULL   = 3'd3,
    BT_PART   = 3'd4,
    BT_PARITY = 3'd5
  } beat_type_e;

  // Evaluator view of a beat, carried beside the data to the output register
  typedef struct packed {
    logic      coded;  // lane codeword symbols
    logic      start;  // first beat of a block
    logic      stop;   // last beat of a block
    fec_mode_e mode;
  } ir_tag_t;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_PLAIN = 2'd1,
    ST_CODED = 2'd2
  } state_e;

  // FRAMER STATE
  state_e                  state_q;
  fec_mode_e               mode_q;
  logic       [BIDX_W-1:0] bidx_q;
  beat_t                   prev_q;
  logic       [ CNT_W-1:0] avail_q;  // unread bytes at the top of prev_q
  logic                    ended_q;  // last region beat taken
  logic       [ CNT_W-1:0] pad_q;  // bytes past the region end in the last beat

  // Stage 1 register: compact data bytes and beat type
  logic                    s1_valid_q;
  beat_t                   s1_data_q;
  beat_type_e              s1_type_q;
  logic                    s1_first_q;
  logic                    s1_last_q;
  fec_mode_e               s1_mode_q;
  logic                    s1_stop_q;

  logic                    s2_take;
  logic                    s1_free;
  logic                    in_take;
  logic                    produce;

  // BEAT TYPE OF THE NEXT CODED BEAT
  logic       [BIDX_W-1:0] last_data_beat;
  logic                    last_beat_part;
  beat_type_e              coded_type;
  logic       [ CNT_W-1:0] need_bytes;

  assign last_data_beat = BIDX_W'(mode_k(mode_q) >> P_LOG);
  assign last_beat_part = (mode_k(mode_q) & 8'(P - 1)) != 8'(P - 1);

  always_comb begin
    if (bidx_q == '0) begin
      coded_type = BT_FIRST;
      need_bytes = CNT_W'(FIRST_BYTES);
    end else if (bidx_q < last_data_beat) begin
      coded_type = BT_FULL;
      need_bytes = CNT_W'(BEAT_BYTES);
    end else if (bidx_q == last_data_beat) begin
      coded_type = last_beat_part ? BT_PART : BT_FULL;
      need_bytes = last_beat_part ? CNT_W'(PART_BYTES) : CNT_W'(BEAT_BYTES);
    end else begin
      coded_type = BT_PARITY;
      need_bytes = '0;
    end
  end

  // GEARBOX
  logic    need_input;
  window_t window;
  // Only the low beat of the shifted window is taken
  /* verilator lint_off UNUSEDSIGNAL */
  window_t window_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t   compact;
  logic [CNT_W-1:0] avail_next;
  logic    ended_next;
  logic [CNT_W-1:0] pad_next;
  logic    block_end;
  logic    region_end;

  assign need_input = avail_q < need_bytes;
  assign window = {(ended_q ? '0 : bst_enc_data), prev_q};
  assign window_shifted = window >> {(CNT_W'(BEAT_BYTES) - avail_q), 3'b000};
  assign compact = window_shifted[BEAT_BYTES-1:0];

  assign s1_free = !s1_valid_q || s2_take;

  always_comb begin
    in_take = 1'b0;
    produce = 1'b0;
    case (state_q)
      ST_IDLE, ST_PLAIN: begin
        in_take = s1_free && bst_enc_valid;
        produce = in_take;
      end
      ST_CODED: begin
        in_take = s1_free && need_input && !ended_q && bst_enc_valid;
        produce = s1_free && (!need_input || ended_q || bst_enc_valid);
      end
      default: ;
    endcase
  end

  assign enc_bst_ready = s1_free && ((state_q != ST_CODED) || (need_input && !ended_q));

  // Zero fill is never counted as held bytes
  always_comb begin
    if (!need_input) begin
      avail_next = avail_q - need_bytes;
    end else if (ended_q) begin
      avail_next = '0;
    end else begin
      avail_next = avail_q + CNT_W'(BEAT_BYTES) - need_bytes;
    end
  end
  assign ended_next = ended_q || (in_take && bst_enc_last);
  assign pad_next   = (in_take && bst_enc_last) ? CNT_W'(BEAT_BYTES) - bst_enc_last_bytes : pad_q;
  assign block_end  = bidx_q == BIDX_W'(BLOCK_BEATS - 1);

  // The pad that closes the last beat is not region data, so it never opens another block
  assign region_end = block_end && ended_next && (avail_next <= pad_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      mode_q  <= MODE_OFF;
      bidx_q  <= '0;
      avail_q <= '0;
      ended_q <= 1'b0;
      pad_q   <= '0;
    end else if (produce) begin
      case (state_q)
        ST_IDLE: begin
          mode_q  <= bst_enc_mode;
          bidx_q  <= '0;
          avail_q <= '0;
          ended_q <= 1'b0;
          pad_q   <= '0;
          if (!bst_enc_last) begin
            state_q <= (bst_enc_mode == MODE_OFF) ? ST_PLAIN : ST_CODED;
          end
        end
        ST_PLAIN: begin
          if (bst_enc_last) begin
            state_q <= ST_IDLE;
          end
        end
        ST_CODED: begin
          avail_q <= avail_next;
          ended_q <= ended_next;
          pad_q   <= pad_next;
          bidx_q  <= block_end ? '0 : bidx_q + BIDX_W'(1);
          if (region_end) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      prev_q <= bst_enc_data;
    end
  end

  // STAGE 1 REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_type_q  <= BT_HDR;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_mode_q  <= MODE_OFF;
      s1_stop_q  <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q <= produce;
      if (produce) begin
        s1_mode_q <= mode_q;
        case (state_q)
          ST_IDLE: begin
            s1_type_q  <= BT_HDR;
            s1_first_q <= bst_enc_first;
            s1_last_q  <= bst_enc_last;
            s1_stop_q  <= 1'b0;
          end
          ST_PLAIN: begin
            s1_type_q  <= BT_PLAIN;
            s1_first_q <= 1'b0;
            s1_last_q  <= bst_enc_last;
            s1_stop_q  <= 1'b0;
          end
          default: begin
            s1_type_q  <= coded_type;
            s1_first_q <= 1'b0;
            s1_last_q  <= region_end;
            s1_stop_q  <= block_end;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_free && produce) begin
      s1_data_q <= (state_q == ST_CODED) ? compact : bst_enc_data;
    end
  end

  // STAGE 2: SCATTER AND MESSAGE PRODUCT
  logic       s2_valid_q;
  beat_t      s2_data_q;
  beat_type_e s2_type_q;
  logic       s2_first_q;
  logic       s2_last_q;
  ir_tag_t    s1_tag;
  ir_tag_t    s2_tag_q;
  logic       out_take;
  logic       s2_free;
  logic       out_valid_q;
  logic       out_free;
  beat_t      scattered;
  logic       lane_start;
  logic       lane_feed_all;
  logic       lane_feed_two;

  assign out_free = !out_valid_q || bb_tx_ready;
  assign out_take = s2_valid_q && out_free;
  assign s2_free = !s2_valid_q || out_take;
  assign s2_take = s1_valid_q && s2_free;
  assign lane_start = s1_type_q == BT_FIRST;
  assign lane_feed_all = (s1_type_q == BT_FIRST) || (s1_type_q == BT_FULL);
  assign lane_feed_two = s1_type_q == BT_PART;
  assign s1_tag = '{
          coded: s1_type_q >= BT_FIRST,
          start: lane_start,
          stop: s1_stop_q,
          mode: s1_mode_q
      };

  always_comb begin
    scattered = '0;
    case (s1_type_q)
      BT_FIRST: begin
        for (int unsigned lane = 0; lane < IRS_DEPTH; lane++) begin
          for (int unsigned j = 1; j < P; j++) begin
            scattered[P*lane+j] = s1_data_q[(P-1)*lane+j-1];
          end
        end
      end
      BT_PART: begin
        for (int unsigned lane = 0; lane < IRS_DEPTH; lane++) begin
          for (int unsigned j = 0; j < 2; j++) begin
            scattered[P*lane+j] = s1_data_q[2*lane+j];
          end
        end
      end
      BT_PARITY: ;
      default:   scattered = s1_data_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_type_q  <= BT_HDR;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_tag_q   <= '{coded: 1'b0, start: 1'b0, stop: 1'b0, mode: MODE_OFF};
    end else if (s2_free) begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_type_q  <= s1_type_q;
        s2_first_q <= s1_first_q;
        s2_last_q  <= s1_last_q;
        s2_tag_q   <= s1_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_take) begin
      s2_data_q <= scattered;
    end
  end

  // STAGE 3: PARITY AND OUTPUT REGISTER
  beat_t   parity_beat;
  beat_t   out_beat;
  ir_tag_t out_tag_q;

  for (genvar lane = 0; lane < IRS_DEPTH; lane++) begin : g_lane
    bnh_rs_enc_lane #(
        .P(P)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .load_en    (s2_take && (s1_type_q >= BT_FIRST)),
        .block_start(lane_start),
        .feed_all   (lane_feed_all),
        .feed_two   (lane_feed_two),
        .mode       (s1_mode_q),
        .msg        (scattered[P*lane+:P]),
        .beat_en    (out_take && (s2_type_q >= BT_FIRST)),
        .par        (parity_beat[P*lane+:P])
    );
  end

  always_comb begin
    case (s2_type_q)
      BT_PART, BT_PARITY: out_beat = s2_data_q | parity_beat;
      default: out_beat = s2_data_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      bb_tx_first <= 1'b0;
      bb_tx_last  <= 1'b0;
      out_tag_q   <= '{coded: 1'b0, start: 1'b0, stop: 1'b0, mode: MODE_OFF};
    end else if (out_free) begin
      out_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        bb_tx_first <= s2_first_q;
        bb_tx_last  <= s2_last_q;
        out_tag_q   <= s2_tag_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      bb_tx_data <= out_beat;
    end
  end

  assign bb_tx_valid = out_valid_q;

  // REDUNDANCY EVALUATORS
  // Each lane codeword is evaluated at the 16 roots past the mode's generator, alpha^(2t) to
  // alpha^(2t+15), by Horner's rule over P symbols a beat. The symbols are taken from the output
  // register as the baseband accepts them, so the evaluators stay off the parity path.
  typedef logic [P-1:0][SYM_W-1:0] lane_beat_t;
  typedef logic [IR_VALUES-1:0][SYM_W-1:0] ir_vec_t;
  typedef logic [IR_VALUES-1:0][P:0][SYM_W-1:0] ir_taps_t;

  // Tap k < P weighs symbol k of the beat by root^(P-1-k), tap P carries the sum over the beat
  function automatic ir_taps_t ir_taps(fec_mode_e mode);
    ir_taps_t    taps;
    int unsigned root;
    for (int unsigned j = 0; j < IR_VALUES; j++) begin
      root = 2 * int'(mode_t(mode)) + j;
      for (int unsigned k = 0; k < P; k++) begin
        taps[j][k] = gf_alpha_pow((root * (P - 1 - k)) % RS_N);
      end
      taps[j][P] = gf_alpha_pow((root * P) % RS_N);
    end
    return taps;
  endfunction

  // One Horner step of every root, constant taps only. The pragma keeps it a function in the
  // simulation model, which would otherwise inline it into every lane and mode.
  function automatic ir_vec_t ir_step(ir_taps_t taps, ir_vec_t sum, logic start,
                                      lane_beat_t symbols);
    /*verilator no_inline_task*/
    ir_vec_t result;
    for (int unsigned j = 0; j < IR_VALUES; j++) begin
      result[j] = start ? '0 : gf_mul(sum[j], taps[j][P]);
      for (int unsigned k = 0; k < P; k++) begin
        result[j] ^= gf_mul(symbols[k], taps[j][k]);
      end
    end
    return result;
  endfunction

  localparam ir_taps_t IR_TAPS_RS249 = ir_taps(MODE_RS249);
  localparam ir_taps_t IR_TAPS_RS239 = ir_taps(MODE_RS239);
  localparam ir_taps_t IR_TAPS_RS223 = ir_taps(MODE_RS223);

  logic                    tx_take;
  logic                    ir_take;
  logic                    ir_load;
  logic                    ir_whole_q;  // every beat of the block seen with HARQ on
  logic                    ir_fresh_q;  // no codeword of this burst drained yet
  logic    [IRS_BLK_W-1:0] ir_block_q;
  ir_vec_t [IRS_DEPTH-1:0] ir_final;

  assign tx_take = bb_tx_valid && bb_tx_ready;
  assign ir_take = tx_take && out_tag_q.coded && hqt_enc_en;
  assign ir_load = ir_take && out_tag_q.stop && ir_whole_q;

  // Horner sums
  for (genvar lane = 0; lane < IRS_DEPTH; lane++) begin : g_ir
    ir_vec_t    sum_q;
    ir_vec_t    sum_next;
    lane_beat_t symbols;

    assign symbols = bb_tx_data[P*SYM_W*lane+:P*SYM_W];

    always_comb begin
      sum_next = sum_q;
      if (ir_take) begin
        case (out_tag_q.mode)
          MODE_RS249: sum_next = ir_step(IR_TAPS_RS249, sum_q, out_tag_q.start, symbols);
          MODE_RS239: sum_next = ir_step(IR_TAPS_RS239, sum_q, out_tag_q.start, symbols);
          MODE_RS223: sum_next = ir_step(IR_TAPS_RS223, sum_q, out_tag_q.start, symbols);
          default:    sum_next = sum_q;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (ir_take) begin
        sum_q <= sum_next;
      end
    end

    assign ir_final[lane] = sum_next;
  end

  // Block position within the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_whole_q <= 1'b0;
      ir_fresh_q <= 1'b0;
      ir_block_q <= '0;
    end else if (tx_take) begin
      if (bb_tx_first) begin
        ir_fresh_q <= 1'b1;
        ir_block_q <= '0;
      end else if (out_tag_q.coded) begin
        ir_whole_q <= hqt_enc_en && (out_tag_q.start || ir_whole_q);
        if (ir_load) begin
          ir_fresh_q <= 1'b0;
        end
        if (out_tag_q.stop) begin
          ir_block_q <= ir_block_q + IRS_BLK_W'(1);
        end
      end
    end
  end

  // SNAPSHOT AND DRAIN
  // The block period is 256 / P beats and the drain IRS_DEPTH cycles, so one snapshot suffices
  ir_vec_t   [ IRS_DEPTH-1:0] ir_snap_q;  // lane 0 at the bottom, shifted down a lane a cycle
  logic                       ir_drain_q;
  logic      [LANE_IDX_W-1:0] ir_lane_q;
  logic                       ir_first_q;
  fec_mode_e                  ir_mode_q;
  logic      [ IRS_BLK_W-1:0] ir_snap_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_drain_q      <= 1'b0;
      ir_lane_q       <= '0;
      ir_first_q      <= 1'b0;
      ir_mode_q       <= MODE_OFF;
      ir_snap_block_q <= '0;
    end else if (ir_load) begin
      ir_drain_q      <= 1'b1;
      ir_lane_q       <= '0;
      ir_first_q      <= ir_fresh_q;
      ir_mode_q       <= out_tag_q.mode;
      ir_snap_block_q <= ir_block_q;
    end else if (ir_drain_q) begin
      ir_drain_q <= hqt_enc_en && (ir_lane_q != LANE_IDX_W'(IRS_DEPTH - 1));
      ir_lane_q  <= ir_lane_q + LANE_IDX_W'(1);
      ir_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ir_load) begin
      ir_snap_q <= ir_final;
    end else if (ir_drain_q && hqt_enc_en) begin
      ir_snap_q <= ir_snap_q >> (IR_VALUES * SYM_W);
    end
  end

  // The valid comes from the drain flop alone, so that the enable does not pass this unit. A value
  // can then follow in the first cycle that the enable is low, and the sender drops it.
  assign enc_hqt_valid = ir_drain_q;
  assign enc_hqt_values = '{
          first: ir_first_q,
          mode: ir_mode_q,
          block: ir_snap_block_q,
          lane: ir_lane_q,
          values: ir_snap_q[0]
      };

endmodule
