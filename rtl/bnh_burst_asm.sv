// Burst assembler: header beat, ACK section and fragment slots packed into region beats.
module bnh_burst_asm
  import bnh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Burst control
    input logic                           tx_start,
    input burst_type_e                    tx_type,
    input logic                           tx_turn_ok,
    input logic        [     EPOCH_W-1:0] epoch,
    input logic        [ BURST_NUM_W-1:0] burst_num,
    input fec_mode_e                      data_mode,
    input logic                           has_slot,
    input logic                           slots_open,
    input fec_mode_e                      req_mode,
    input logic        [FRAG_UNITS_W-1:0] req_frag,
    input logic        [            15:0] ack_len,
    input logic        [            15:0] req_len,
    input logic                           hdr_harq,
    input logic                           harq,
    input logic                           ir_decide,
    input logic        [    IR_CNT_W-1:0] ir_count,

    // Slots from the planner
    input  logic      slot_valid,
    input  frag_hdr_t slot_hdr,
    output logic      slot_ready,

    // ACK section
    output logic              ack_rd_en,
    output logic [       4:0] ack_rd_addr,
    input  logic [BEAT_W-1:0] ack_rd_data,
    output logic              ack_taken,

    // Request section
    output logic              req_rd_en,
    output logic [       6:0] req_rd_addr,
    input  logic [BEAT_W-1:0] req_rd_data,
    output logic              req_taken,

    // IR entries, one a beat
    input  logic              ir_valid,
    input  logic [BEAT_W-1:0] ir_data,
    output logic              ir_ready,
    output logic              ir_placed,

    // Payload from the transmit store
    input  logic              data_valid,
    input  logic [BEAT_W-1:0] data,
    output logic              data_ready,

    // Encoder
    output logic                             enc_valid,
    input  logic                             enc_ready,
    output logic      [          BEAT_W-1:0] enc_data,
    output logic                             enc_first,
    output logic                             enc_last,
    output logic      [$clog2(BEAT_BYTES):0] enc_last_bytes,
    output fec_mode_e                        enc_mode,

    output logic hdr_go
);

  localparam int unsigned WORDS = BEAT_BYTES / 4;
  localparam int unsigned FIFO_DEPTH = 128;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [LEVEL_W-1:0] PRIME_LEVEL = LEVEL_W'(96);  // beats before the header goes
  localparam logic [LEVEL_W-1:0] ISSUE_LEVEL = LEVEL_W'(FIFO_DEPTH - 3);  // two beats in flight
  localparam int unsigned POS_W = 19;  // signed word positions from the start of the beat built
  localparam int unsigned REQ_BEATS_W = 11;  // request beats, up to 1024
  localparam int unsigned IR_WORDS_LOG = $clog2(IR_ENTRY_BYTES / 4);
  localparam int unsigned SLOT_W = 11;  // slot and payload words, up to 1033
  localparam int unsigned HDR_WORDS = CODE_BLOCK_BYTES / 4;
  localparam int unsigned SLOT_MIN_WORDS = SLOT_MIN_BYTES / 4;
  localparam int unsigned PAY_BEATS_W = LEN_W - 5;  // 1 to 64 store beats

  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic [WORDS-1:0] word_mask_t;
  typedef logic [WORDS-1:0][31:0] beat_words_t;

  typedef enum logic [1:0] {
    C_ACK  = 2'd0,
    C_DATA = 2'd1,
    C_SKIP = 2'd2,
    C_END  = 2'd3
  } cur_kind_e;

  typedef enum logic [2:0] {
    T_IDLE = 3'd0,
    T_FILL = 3'd1,
    T_ENC  = 3'd2,
    T_HDR  = 3'd3,
    T_BODY = 3'd4
  } tx_state_e;

  // Next slot, decoded when it leaves the planner's queue
  typedef struct packed {
    frag_hdr_t              hdr;
    cur_kind_e              kind;
    logic [SLOT_W-1:0]      words;      // with fill: 8 for END, at least 72 otherwise
    logic [SLOT_W-1:0]      pay_words;  // 0 without payload
    logic [PAY_BEATS_W-1:0] pay_beats;  // store beats, 0 without payload
  } slot_t;

  // One region beat: the word sources and where the CRCs go
  typedef struct packed {
    logic       last;
    logic       ack_last;
    word_mask_t ack;
    word_mask_t req;
    logic       req_rd;       // a request beat was read for this beat
    logic       req_done;     // the ACK and request sections are copied
    word_mask_t ir;
    logic       ir_rd;        // an IR entry was taken for this beat
    word_mask_t hdr;
    logic       hdr_new;      // header encoded for this beat
    logic [3:0] hdr_rot;
    word_mask_t res;          // payload words carried over from the previous store beat
    word_mask_t cur;          // payload of the slot at the start of the beat
    logic [3:0] cur_rot;
    word_mask_t nxt;          // payload of the slot starting in the beat
    logic [3:0] nxt_rot;
    logic       res_nxt;      // the store beat kept for the next beat is the next slot's
    logic       res_load;
    logic       crc_cur;
    logic [3:0] crc_cur_pos;
    logic       crc_nxt;
    logic [3:0] crc_nxt_pos;
  } compose_t;

  function automatic word_mask_t span(logic [4:0] lo, logic [4:0] hi);
    word_mask_t mask;
    for (int w = 0; w < WORDS; w++) begin
      mask[w] = (5'(w) >= lo) && (5'(w) < hi);
    end
    return mask;
  endfunction

  // Position clamped to the beat, 0 to 16
  function automatic logic [4:0] clamp(pos_t pos);
    if (pos[POS_W-1]) begin
      return '0;
    end else if (pos > pos_t'(WORDS)) begin
      return 5'(WORDS);
    end else begin
      return pos[4:0];
    end
  endfunction

  // Word k lands at word (k + amount) mod 16
  function automatic logic [BEAT_W-1:0] rotate(logic [BEAT_W-1:0] beat, logic [3:0] amount);
    beat_words_t words;
    beat_words_t turned;
    words = beat;
    for (int w = 0; w < WORDS; w++) begin
      turned[w] = words[4'(w)-amount];
    end
    return turned;
  endfunction

  // OUTPUT SIDE STATE
  tx_state_e                      tx_state_q;
  burst_type_e                    type_q;
  fec_mode_e                      mode_q;
  logic        [            15:0] ack_len_q;
  logic        [    IR_CNT_W-1:0] ir_count_q;
  logic                           harq_bit_q;
  logic        [CODE_BLOCK_W-1:0] burst_block_q;
  logic                           region_done_q;
  logic        [     LEVEL_W-1:0] fifo_level;
  logic                           fifo_out_valid;
  logic        [      BEAT_W-1:0] fifo_out_data;
  logic                           fifo_out_last;
  logic                           fifo_pop;
  logic                           go;
  fec_mode_e                      go_mode;
  burst_hdr_t                     burst_fields;
  logic                           burst_enc_valid;
  logic        [CODE_BLOCK_W-1:0] burst_block;

  // LOOKAHEAD
  slot_t                          slot_dec;
  slot_t                          nxt_q;
  logic                           nxt_valid_q;
  logic                           nxt_used;

  always_comb begin
    slot_dec     = '0;
    slot_dec.hdr = slot_hdr;
    case (slot_hdr.ftype)
      FRAG_DATA: begin
        slot_dec.kind = C_DATA;
        slot_dec.pay_words = SLOT_W'(slot_hdr.len_m1[LEN_W-1:2]) + SLOT_W'(1);
        slot_dec.words     = (slot_hdr.len_m1[LEN_W-1:2] < 10'(SLOT_MIN_WORDS - HDR_WORDS - 2)) ?
            SLOT_W'(SLOT_MIN_WORDS) : SLOT_W'(slot_hdr.len_m1[LEN_W-1:2]) + SLOT_W'(HDR_WORDS + 2);
        slot_dec.pay_beats = PAY_BEATS_W'(slot_hdr.len_m1[LEN_W-1:6]) + PAY_BEATS_W'(1);
      end
      FRAG_SKIP: begin
        slot_dec.kind  = C_SKIP;
        slot_dec.words = SLOT_W'(SLOT_MIN_WORDS);
      end
      default: begin
        slot_dec.kind  = C_END;
        slot_dec.words = SLOT_W'(HDR_WORDS);
      end
    endcase
  end

  assign slot_ready = slot_valid && (!nxt_valid_q || nxt_used);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_valid_q <= 1'b0;
    end else if (slot_ready) begin
      nxt_valid_q <= 1'b1;
    end else if (nxt_used) begin
      nxt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_ready) begin
      nxt_q <= slot_dec;
    end
  end

  // PAYLOAD INTAKE
  // Read only by the bound checker, which compares it with the store's last flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic              pay_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              space_ok;
  logic [       2:0] in_count;
  logic [BEAT_W-1:0] in_first;
  logic [BEAT_W-1:0] in_second;
  logic [       1:0] in_pop;
  logic [       1:0] crc_count;
  logic [      31:0] crc_first;
  logic [      31:0] crc_second;
  logic [       1:0] crc_pop;

  bnh_burst_intake u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .len_push   (slot_ready && (slot_hdr.ftype == FRAG_DATA)),
      .len_m1     (slot_hdr.len_m1),
      .data_valid (data_valid),
      .data       (data),
      .data_ready (data_ready),
      .pay_last   (pay_last),
      .beat_count (in_count),
      .beat_first (in_first),
      .beat_second(in_second),
      .beat_pop   (in_pop),
      .crc_count  (crc_count),
      .crc_first  (crc_first),
      .crc_second (crc_second),
      .crc_pop    (crc_pop)
  );

  // COMPOSER STATE
  // The slot that holds word 0 of the beat being built, its positions relative
  // to that word; the ACK section counts as the slot before the first one.
  logic                        run_q;
  cur_kind_e                   cur_kind_q;
  pos_t                        cur_end_q;
  pos_t                        cur_pay_start_q;
  pos_t                        cur_pay_end_q;  // also where the CRC goes
  pos_t                        cur_hdr_end_q;
  logic      [            3:0] cur_rot_q;
  logic      [PAY_BEATS_W-1:0] cur_beats_q;  // store beats not yet taken
  logic                        cur_crc_q;  // CRC not yet placed
  logic      [            4:0] ack_index_q;
  logic                        hold_q;  // the IR count is not known yet
  pos_t                        ack_end_q;
  pos_t                        req_end_q;
  pos_t                        req_pos_q;  // where the next request beat starts
  logic      [REQ_BEATS_W-1:0] req_left_q;
  logic      [            6:0] req_addr_q;
  pos_t                        ir_pos_q;  // where the next IR entry starts
  logic      [   IR_CNT_W-1:0] ir_left_q;
  logic      [            3:0] req_rot_q;
  logic      [            3:0] ir_rot_q;
  logic      [           15:0] req_len_q;
  logic      [            6:0] end_bytes_q;  // region bytes in the beat holding END

  // STAGE A: COMPOSE ONE BEAT
  logic                        cur_ends;
  logic      [            4:0] start;  // where the next slot starts, 16 for the next beat
  logic                        need_nxt;
  logic                        cur_take;
  logic                        cur_crc_here;
  logic                        nxt_take;
  logic                        nxt_crc_here;
  logic                        nxt_end_here;
  logic      [            5:0] nxt_pay_start;
  logic      [           11:0] nxt_pay_end;
  logic      [            1:0] in_need;
  logic      [            1:0] crc_need;
  logic                        issue;
  logic      [            4:0] cur_lo;
  logic      [            4:0] cur_hi;
  compose_t                    a_beat;
  logic      [            6:0] a_end_bytes;
  logic                        req_rd;
  logic                        ir_need;
  logic                        ir_ok;

  // IR ENTRY QUEUE
  // Entries of the HARQ sender wait here, so that its ready and the issue of
  // a beat come from flops. Two places keep the stream at one entry a cycle.
  // Only the entries taken for this burst are streamed, and all of them are
  // placed before the burst ends, so the queue is empty between bursts.
  localparam int unsigned IR_QUEUE_DEPTH = 2;

  logic              ir_held;
  logic [BEAT_W-1:0] ir_head;
  logic              ir_room;
  // The full flag is enough here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       1:0] ir_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(IR_QUEUE_DEPTH)
  ) u_ir_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (ir_valid && ir_room),
      .push_data (ir_data),
      .push_ready(ir_room),
      .pop       (ir_placed),
      .pop_data  (ir_head),
      .pop_valid (ir_held),
      .count     (ir_queue_count)
  );

  assign ir_ready = ir_room;

  // STAGE A
  assign space_ok = (fifo_level <= ISSUE_LEVEL);

  assign cur_ends = (cur_end_q <= pos_t'(WORDS));
  assign start = cur_end_q[4:0];
  assign need_nxt = cur_ends && (cur_kind_q != C_END);
  assign cur_take = (cur_beats_q != '0) && (cur_pay_start_q < pos_t'(WORDS));
  assign cur_crc_here = cur_crc_q && (cur_pay_end_q < pos_t'(WORDS));
  assign nxt_pay_start = {1'b0, start} + 6'(HDR_WORDS);
  assign nxt_pay_end = 12'(nxt_pay_start) + 12'(nxt_q.pay_words);
  assign nxt_take = need_nxt && (nxt_q.kind == C_DATA) && (nxt_pay_start < 6'(WORDS));
  assign nxt_crc_here = need_nxt && (nxt_q.kind == C_DATA) && (nxt_pay_end < 12'(WORDS));
  assign nxt_end_here = need_nxt && (nxt_q.kind == C_END) && (nxt_pay_start <= 6'(WORDS));
  assign in_need = 2'(cur_take) + 2'(nxt_take);
  assign crc_need = 2'(cur_crc_here) + 2'(nxt_crc_here);

  // HARQ cannot fall while a burst is built, because every link-down waits
  // for our burst to end, so the IR stream always delivers every entry taken
  assign req_rd = (req_left_q != '0) && (req_pos_q < pos_t'(WORDS));
  assign ir_need = (ir_left_q != '0) && (ir_pos_q < pos_t'(WORDS));
  assign ir_ok = !ir_need || ir_held;

  assign issue = run_q && space_ok && (!need_nxt || nxt_valid_q) &&
      ({1'b0, in_need} <= in_count) && (crc_need <= crc_count) && !hold_q && ir_ok;
  assign nxt_used = issue && need_nxt;

  assign in_pop = issue ? in_need : '0;
  assign crc_pop = issue ? crc_need : '0;
  assign ack_rd_en = issue && (cur_kind_q == C_ACK) && (ack_end_q > 0);
  assign ack_rd_addr = ack_index_q;
  assign req_rd_en = issue && req_rd;
  assign req_rd_addr = req_addr_q;
  assign ir_placed = issue && ir_need;

  assign cur_lo = clamp(cur_pay_start_q);
  assign cur_hi = clamp(cur_pay_end_q);

  always_comb begin
    a_beat          = '0;
    a_beat.last     = (cur_kind_q == C_END) || nxt_end_here;
    a_beat.ack_last = ack_rd_en && (ack_end_q <= pos_t'(WORDS));
    a_beat.req_rd   = req_rd;
    a_beat.req_done = (req_len_q == '0) ? a_beat.ack_last : (req_rd && (req_left_q == 1));
    a_beat.ir_rd    = ir_need;
    if (cur_kind_q == C_ACK) begin
      a_beat.ack = span('0, clamp(ack_end_q));
      a_beat.req = span(clamp(ack_end_q), clamp(req_end_q));
      a_beat.ir  = span(clamp(req_end_q), clamp(cur_end_q));
    end
    a_beat.hdr_new     = need_nxt;
    a_beat.hdr_rot     = start[3:0];
    a_beat.res         = span(cur_lo, (cur_hi < {1'b0, cur_rot_q}) ? cur_hi : {1'b0, cur_rot_q});
    a_beat.cur_rot     = cur_rot_q;
    a_beat.nxt_rot     = nxt_pay_start[3:0];
    a_beat.res_nxt     = nxt_take;
    a_beat.res_load    = cur_take || nxt_take;
    a_beat.crc_cur     = cur_crc_here;
    a_beat.crc_cur_pos = cur_pay_end_q[3:0];
    a_beat.crc_nxt     = nxt_crc_here;
    a_beat.crc_nxt_pos = nxt_pay_end[3:0];
    if (cur_take) begin
      a_beat.cur = span((cur_lo > {1'b0, cur_rot_q}) ? cur_lo : {1'b0, cur_rot_q}, cur_hi);
    end
    if (need_nxt) begin
      a_beat.hdr = span(start, (start < 5'(WORDS - HDR_WORDS)) ? start + 5'(HDR_WORDS) : 5'(WORDS));
    end else if (cur_kind_q != C_ACK) begin
      a_beat.hdr = span('0, clamp(cur_hdr_end_q));
    end
    if (nxt_take) begin
      a_beat.nxt =
          span(nxt_pay_start[4:0], (nxt_pay_end < 12'(WORDS)) ? nxt_pay_end[4:0] : 5'(WORDS));
    end
    a_end_bytes = (cur_kind_q == C_END) ? {cur_end_q[4:0], 2'b00} : {nxt_pay_start[4:0], 2'b00};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      cur_kind_q      <= C_ACK;
      cur_end_q       <= '0;
      cur_pay_start_q <= '0;
      cur_pay_end_q   <= '0;
      cur_hdr_end_q   <= '0;
      cur_rot_q       <= '0;
      cur_beats_q     <= '0;
      cur_crc_q       <= 1'b0;
      ack_index_q     <= '0;
      end_bytes_q     <= 7'(BEAT_BYTES);
    end else if (tx_start) begin
      run_q           <= 1'b1;
      cur_kind_q      <= C_ACK;
      cur_end_q       <= pos_t'(ack_len[15:2]) + pos_t'(req_len[15:2]);
      cur_pay_start_q <= '0;
      cur_pay_end_q   <= '0;
      cur_hdr_end_q   <= '0;
      cur_rot_q       <= '0;
      cur_beats_q     <= '0;
      cur_crc_q       <= 1'b0;
      ack_index_q     <= '0;
    end else if (ir_decide) begin
      cur_end_q <= cur_end_q + pos_t'({ir_count, IR_WORDS_LOG'(0)});
    end else if (issue) begin
      if (ack_rd_en) begin
        ack_index_q <= ack_index_q + 5'd1;
      end
      if (a_beat.last) begin
        run_q       <= 1'b0;
        end_bytes_q <= a_end_bytes;
      end else if (need_nxt) begin
        cur_kind_q      <= nxt_q.kind;
        cur_end_q       <= pos_t'(start) + pos_t'(nxt_q.words) - pos_t'(WORDS);
        cur_pay_start_q <= pos_t'(nxt_pay_start) - pos_t'(WORDS);
        cur_pay_end_q   <= pos_t'(nxt_pay_end) - pos_t'(WORDS);
        cur_hdr_end_q   <= pos_t'(nxt_pay_start) - pos_t'(WORDS);
        cur_rot_q       <= nxt_pay_start[3:0];
        cur_beats_q     <= nxt_q.pay_beats - PAY_BEATS_W'(nxt_take);
        cur_crc_q       <= (nxt_q.kind == C_DATA) && !nxt_crc_here;
      end else begin
        cur_end_q       <= cur_end_q - pos_t'(WORDS);
        cur_pay_start_q <= cur_pay_start_q - pos_t'(WORDS);
        cur_pay_end_q   <= cur_pay_end_q - pos_t'(WORDS);
        cur_hdr_end_q   <= cur_hdr_end_q - pos_t'(WORDS);
        cur_beats_q     <= cur_beats_q - PAY_BEATS_W'(cur_take);
        cur_crc_q       <= cur_crc_q && !cur_crc_here;
      end
    end
  end

  // SECTIONS
  // The ACK, request and IR sections follow each other from word 0 of the
  // region. Each request beat and IR entry is rotated to its word offset, and
  // the words that spill into the next beat are kept as a residue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q     <= 1'b0;
      ack_end_q  <= '0;
      req_end_q  <= '0;
      req_pos_q  <= '0;
      req_left_q <= '0;
      req_addr_q <= '0;
      ir_pos_q   <= '0;
      ir_left_q  <= '0;
      req_rot_q  <= '0;
      ir_rot_q   <= '0;
      req_len_q  <= '0;
    end else if (tx_start) begin
      hold_q     <= harq && (tx_type == BURST_DATA);
      ack_end_q  <= pos_t'(ack_len[15:2]);
      req_end_q  <= pos_t'(ack_len[15:2]) + pos_t'(req_len[15:2]);
      req_pos_q  <= pos_t'(ack_len[15:2]);
      req_left_q <= REQ_BEATS_W'(req_len[15:6]) + REQ_BEATS_W'(req_len[5:0] != '0);
      req_addr_q <= '0;
      ir_pos_q   <= pos_t'(ack_len[15:2]) + pos_t'(req_len[15:2]);
      ir_left_q  <= '0;
      req_rot_q  <= ack_len[5:2];
      ir_rot_q   <= ack_len[5:2] + req_len[5:2];
      req_len_q  <= req_len;
    end else if (ir_decide) begin
      hold_q    <= 1'b0;
      ir_left_q <= ir_count;
    end else if (issue) begin
      ack_end_q  <= ack_end_q - pos_t'(WORDS);
      req_end_q  <= req_end_q - pos_t'(WORDS);
      req_pos_q  <= req_rd ? req_pos_q : req_pos_q - pos_t'(WORDS);
      req_left_q <= req_left_q - REQ_BEATS_W'(req_rd);
      req_addr_q <= req_addr_q + 7'(req_rd);
      ir_pos_q   <= ir_need ? ir_pos_q : ir_pos_q - pos_t'(WORDS);
      ir_left_q  <= ir_left_q - IR_CNT_W'(ir_need);
    end
  end

  // FRAGMENT HEADER
  // The encoder answers in a fixed cycle, so its valid is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    frag_enc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CODE_BLOCK_W-1:0] frag_block;

  bnh_hdr_enc u_hdr_frag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nxt_used),
      .in_fields(HDR_FIELD_W'(nxt_q.hdr)),
      .out_valid(frag_enc_valid),
      .out_block(frag_block)
  );

  // STAGE B: MERGE THE SOURCES
  logic                     b_valid_q;
  compose_t                 b_beat_q;
  logic        [BEAT_W-1:0] b_in_cur_q;
  logic        [BEAT_W-1:0] b_in_nxt_q;
  logic        [      31:0] b_crc_cur_q;
  logic        [      31:0] b_crc_nxt_q;
  logic        [BEAT_W-1:0] hdr_rot_q;  // header as placed, kept for its second beat
  logic        [BEAT_W-1:0] residue_q;
  logic        [BEAT_W-1:0] hdr_now;
  logic        [BEAT_W-1:0] hdr_words;
  logic        [BEAT_W-1:0] rot_cur;
  logic        [BEAT_W-1:0] rot_nxt;
  logic        [BEAT_W-1:0] b_ir_q;
  logic        [BEAT_W-1:0] req_res_q;
  logic        [BEAT_W-1:0] ir_res_q;
  logic        [BEAT_W-1:0] rot_req;
  logic        [BEAT_W-1:0] rot_ir;
  beat_words_t              req_words;
  beat_words_t              ir_words;
  beat_words_t              merged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_beat_q  <= '0;
    end else begin
      b_valid_q <= issue;
      if (issue) begin
        b_beat_q <= a_beat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      b_in_cur_q  <= in_first;
      b_in_nxt_q  <= cur_take ? in_second : in_first;
      b_crc_cur_q <= crc_first;
      b_crc_nxt_q <= cur_crc_here ? crc_second : crc_first;
      b_ir_q      <= ir_head;
    end
  end

  assign hdr_now   = rotate(BEAT_W'(frag_block), b_beat_q.hdr_rot);
  assign hdr_words = b_beat_q.hdr_new ? hdr_now : hdr_rot_q;
  assign rot_cur   = rotate(b_in_cur_q, b_beat_q.cur_rot);
  assign rot_nxt   = rotate(b_in_nxt_q, b_beat_q.nxt_rot);
  assign rot_req   = rotate(req_rd_data, req_rot_q);
  assign rot_ir    = rotate(b_ir_q, ir_rot_q);

  // Words below the rotation belong to the beat or entry before
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      req_words[w] = (4'(w) >= req_rot_q) ? rot_req[32*w+:32] : req_res_q[32*w+:32];
      ir_words[w]  = (4'(w) >= ir_rot_q) ? rot_ir[32*w+:32] : ir_res_q[32*w+:32];
    end
  end

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      merged[w] = ({32{b_beat_q.ack[w]}} & ack_rd_data[32*w+:32]) |
          ({32{b_beat_q.req[w]}} & req_words[w]) |
          ({32{b_beat_q.ir[w]}} & ir_words[w]) |
          ({32{b_beat_q.hdr[w]}} & hdr_words[32*w+:32]) |
          ({32{b_beat_q.res[w]}} & residue_q[32*w+:32]) |
          ({32{b_beat_q.cur[w]}} & rot_cur[32*w+:32]) |
          ({32{b_beat_q.nxt[w]}} & rot_nxt[32*w+:32]) |
          ({32{b_beat_q.crc_cur && (b_beat_q.crc_cur_pos == 4'(w))}} & b_crc_cur_q) |
          ({32{b_beat_q.crc_nxt && (b_beat_q.crc_nxt_pos == 4'(w))}} & b_crc_nxt_q);
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && b_beat_q.hdr_new) begin
      hdr_rot_q <= hdr_now;
    end
    if (b_valid_q && b_beat_q.res_load) begin
      residue_q <= b_beat_q.res_nxt ? rot_nxt : rot_cur;
    end
    if (b_valid_q && b_beat_q.req_rd) begin
      req_res_q <= rot_req;
    end
    if (b_valid_q && b_beat_q.ir_rd) begin
      ir_res_q <= rot_ir;
    end
  end

  assign ack_taken = b_valid_q && b_beat_q.ack_last;
  assign req_taken = b_valid_q && b_beat_q.req_done;

  // STAGE C: REGION BEAT TO THE PREFETCH FIFO
  logic              c_valid_q;
  logic              c_last_q;
  logic [BEAT_W-1:0] c_data_q;
  logic              fifo_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q     <= 1'b0;
      c_last_q      <= 1'b0;
      region_done_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_last_q <= b_beat_q.last;
      end
      if (tx_start) begin
        region_done_q <= 1'b0;
      end else if (c_valid_q && c_last_q) begin
        region_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      c_data_q <= merged;
    end
  end

  assign fifo_wr = c_valid_q;

  bnh_burst_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (fifo_wr),
      .wr_data  (c_data_q),
      .wr_tag   (c_last_q),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out_data),
      .out_tag  (fifo_out_last),
      .level    (fifo_level)
  );

  // BURST HEADER
  // The header goes once the turnaround is over and the FIFO is mostly full or
  // holds the whole region, so that the encoder input does not run dry. The
  // sections and IR entries alone can fill the FIFO, so a full FIFO also waits
  // until the burst has a slot or can take none, which fixes the mode.
  assign go = (tx_state_q == T_FILL) && tx_turn_ok &&
      (((fifo_level >= PRIME_LEVEL) && (has_slot || !slots_open)) || region_done_q);
  assign go_mode = has_slot ? data_mode : MODE_RS223;

  always_comb begin
    burst_fields           = '0;
    burst_fields.btype     = type_q;
    burst_fields.epoch     = epoch;
    burst_fields.burst_num = burst_num;
    burst_fields.mode      = go_mode;
    burst_fields.req_mode  = req_mode;
    burst_fields.req_frag  = req_frag;
    burst_fields.ack_len   = ack_len_q;
    burst_fields.req_len   = req_len_q;
    burst_fields.ir_count  = ir_count_q;
    burst_fields.harq      = harq_bit_q;
  end

  bnh_hdr_enc u_hdr_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (go),
      .in_fields(HDR_FIELD_W'(burst_fields)),
      .out_valid(burst_enc_valid),
      .out_block(burst_block)
  );

  // OUTPUT SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state_q <= T_IDLE;
      type_q     <= BURST_DATA;
      mode_q     <= MODE_RS223;
      ack_len_q  <= '0;
      ir_count_q <= '0;
      harq_bit_q <= 1'b0;
    end else begin
      if (ir_decide) begin
        ir_count_q <= ir_count;
      end
      case (tx_state_q)
        T_IDLE: begin
          if (tx_start) begin
            tx_state_q <= T_FILL;
            type_q     <= tx_type;
            ack_len_q  <= ack_len;
            ir_count_q <= '0;
            harq_bit_q <= hdr_harq;
          end
        end
        T_FILL: begin
          if (go) begin
            tx_state_q <= T_ENC;
            mode_q     <= go_mode;
          end
        end
        T_ENC: begin
          if (burst_enc_valid) begin
            tx_state_q <= T_HDR;
          end
        end
        T_HDR: begin
          if (enc_ready) begin
            tx_state_q <= T_BODY;
          end
        end
        default: begin
          if (fifo_pop && fifo_out_last) begin
            tx_state_q <= T_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (burst_enc_valid) begin
      burst_block_q <= burst_block;
    end
  end

  assign fifo_pop  = (tx_state_q == T_BODY) && enc_ready && fifo_out_valid;
  assign enc_valid = (tx_state_q == T_HDR) || ((tx_state_q == T_BODY) && fifo_out_valid);
  assign enc_data  = (tx_state_q == T_HDR) ? {burst_block_q, burst_block_q} : fifo_out_data;
  assign enc_first = (tx_state_q == T_HDR);
  assign enc_last  = (tx_state_q == T_BODY) && fifo_out_last;
  assign enc_last_bytes = end_bytes_q;
  assign enc_mode  = mode_q;

  assign hdr_go    = go;

endmodule
