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
    input fec_mode_e                      req_mode,
    input logic        [FRAG_UNITS_W-1:0] req_frag,
    input logic        [            15:0] ack_len,

    // Slots from the planner
    input  logic      slot_valid,
    input  frag_hdr_t slot_hdr,
    output logic      slot_ready,

    // ACK section
    output logic              ack_rd_en,
    output logic [       4:0] ack_rd_addr,
    input  logic [BEAT_W-1:0] ack_rd_data,
    output logic              ack_taken,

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
  localparam logic [LEVEL_W-1:0] ISSUE_LEVEL = LEVEL_W'(FIFO_DEPTH - 3);  // two chunks in flight
  localparam logic [6:0] SKIP_FILL_WORDS = 7'((SLOT_MIN_BYTES - CODE_BLOCK_BYTES) / 4);
  localparam logic [6:0] SLOT_MIN_BODY_WORDS = 7'((SLOT_MIN_BYTES - CODE_BLOCK_BYTES - CRC32_BYTES) / 4);
  localparam logic [4:0] HDR_WORDS = 5'(CODE_BLOCK_BYTES / 4);

  typedef enum logic [2:0] {
    T_IDLE = 3'd0,
    T_FILL = 3'd1,
    T_ENC  = 3'd2,
    T_HDR  = 3'd3,
    T_BODY = 3'd4
  } tx_state_e;

  typedef enum logic [2:0] {
    Q_IDLE = 3'd0,
    Q_ACK  = 3'd1,
    Q_HDR  = 3'd2,
    Q_PAY  = 3'd3,
    Q_CRC  = 3'd4,
    Q_FILL = 3'd5,
    Q_PAD  = 3'd6,
    Q_DONE = 3'd7
  } seq_state_e;

  typedef enum logic [1:0] {
    K_ACK  = 2'd0,
    K_PAY  = 2'd1,
    K_HDR  = 2'd2,
    K_ZERO = 2'd3
  } chunk_kind_e;

  // Chunk: up to one beat of words appended to the region
  typedef struct packed {
    chunk_kind_e kind;
    logic [4:0]  words;     // 0 to 16
    logic [3:0]  lead;      // words ahead of a header: fill, or CRC and fill
    logic        crc_ins;   // chunk carries the payload CRC at crc_pos
    logic [3:0]  crc_pos;
    logic [6:0]  bytes;     // payload bytes
    logic        last;      // closes the region
    logic        ack_last;
  } chunk_t;

  // OUTPUT SIDE STATE
  tx_state_e                      tx_state_q;
  burst_type_e                    type_q;
  fec_mode_e                      mode_q;
  logic        [            15:0] ack_len_q;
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

  // SEQUENCER STATE
  seq_state_e                     seq_q;
  logic        [             4:0] ack_index_q;
  logic        [             4:0] ack_beats_q;
  logic        [             4:0] ack_last_words_q;
  logic        [             3:0] word_offset_q;  // region words modulo one beat
  logic        [             3:0] lead_q;
  logic        [             6:0] fill_q;  // zero words still owed to the slot
  logic        [             6:0] beats_left_q;
  logic                           first_beat_q;
  logic        [             4:0] last_words_q;
  logic        [             6:0] last_bytes_q;
  logic        [             3:0] end_words;
  logic        [             6:0] end_bytes_q;  // region bytes in the beat holding END

  // STAGES
  logic                           space_ok;
  logic                           a_issue;
  chunk_t                         a_chunk;
  seq_state_e                     seq_next;
  logic        [             6:0] fill_next;
  logic        [             3:0] lead_next;
  logic                           b_valid_q;
  chunk_t                         b_chunk_q;
  logic        [      BEAT_W-1:0] b_data_q;
  logic        [      BEAT_W-1:0] b_content;
  logic                           c_valid_q;
  logic        [      BEAT_W-1:0] c_data_q;
  logic        [             4:0] c_words_q;
  logic                           c_last_q;
  logic        [      BEAT_W-1:0] pack_residue_q;
  logic        [             3:0] pack_offset_q;
  logic        [    2*BEAT_W-1:0] pack_window;
  logic        [             5:0] pack_total;
  logic                           fifo_wr;

  // Helpers
  // Both answer in a fixed cycle after their input, so their valid is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           frag_enc_valid;
  logic                           crc_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           slot_hdr_en;
  logic        [CODE_BLOCK_W-1:0] frag_block;
  logic                           crc_in_valid;
  logic                           crc_in_last;
  logic        [             6:0] crc_in_bytes;
  logic        [            31:0] crc_value;
  logic                           pay_last;
  logic        [            10:0] slot_pay_words;
  logic        [             6:0] after_fill;
  logic        [             4:0] fill_take;
  logic                           header_now;
  logic        [             3:0] header_lead;
  logic                           header_crc;

  assign space_ok = (fifo_level <= ISSUE_LEVEL);

  // SEQUENCER
  // Fill owed to a slot is emitted in whole-beat chunks until at most eight
  // words are left, which then ride ahead of the next header.
  function automatic logic [4:0] min_words(logic [6:0] fill, logic [4:0] room);
    return ({2'b00, room} < fill) ? room : fill[4:0];
  endfunction

  assign pay_last       = (beats_left_q == 7'd1);
  assign slot_pay_words = 11'(slot_hdr.len_m1[LEN_W-1:2]) + 11'd1;

  always_comb begin
    a_issue      = 1'b0;
    a_chunk      = '0;
    a_chunk.kind = K_ZERO;
    seq_next     = seq_q;
    fill_next    = fill_q;
    lead_next    = lead_q;
    slot_ready   = 1'b0;
    slot_hdr_en  = 1'b0;
    ack_rd_en    = 1'b0;
    data_ready   = 1'b0;
    crc_in_valid = 1'b0;
    crc_in_last  = 1'b0;
    crc_in_bytes = 7'd64;
    fill_take    = '0;
    after_fill   = fill_q;
    header_now   = 1'b0;
    header_lead  = lead_q;
    header_crc   = 1'b0;

    case (seq_q)
      Q_ACK: begin
        if (space_ok) begin
          a_issue          = 1'b1;
          ack_rd_en        = 1'b1;
          a_chunk.kind     = K_ACK;
          a_chunk.ack_last = (ack_index_q == ack_beats_q - 1'b1);
          a_chunk.words    = a_chunk.ack_last ? ack_last_words_q : 5'(WORDS);
          if (a_chunk.ack_last) begin
            seq_next  = Q_HDR;
            lead_next = '0;
          end
        end
      end

      Q_HDR: begin
        if (space_ok && slot_valid) begin
          header_now  = 1'b1;
          header_lead = lead_q;
        end
      end

      Q_PAY: begin
        if (space_ok && data_valid) begin
          a_issue       = 1'b1;
          data_ready    = 1'b1;
          crc_in_valid  = 1'b1;
          crc_in_last   = pay_last;
          crc_in_bytes  = pay_last ? last_bytes_q : 7'd64;
          a_chunk.kind  = K_PAY;
          a_chunk.bytes = crc_in_bytes;
          a_chunk.words = 5'(WORDS);
          if (pay_last) begin
            if (last_words_q != 5'(WORDS)) begin
              fill_take       = min_words(fill_q, 5'(WORDS) - 5'd1 - last_words_q);
              a_chunk.crc_ins = 1'b1;
              a_chunk.crc_pos = last_words_q[3:0];
              a_chunk.words   = last_words_q + 5'd1 + fill_take;
              after_fill      = fill_q - {2'b00, fill_take};
              fill_next       = after_fill;
              if (after_fill > 7'd8) begin
                seq_next = Q_FILL;
              end else begin
                lead_next = after_fill[3:0];
                seq_next  = Q_HDR;
              end
            end else begin
              seq_next = Q_CRC;
            end
          end
        end
      end

      // The next header shares the CRC chunk when the fill left allows it
      Q_CRC: begin
        if (space_ok && slot_valid && (fill_q <= 7'd7)) begin
          header_now  = 1'b1;
          header_lead = 4'd1 + fill_q[3:0];
          header_crc  = 1'b1;
        end else if (space_ok) begin
          a_issue         = 1'b1;
          fill_take       = min_words(fill_q, 5'(WORDS) - 5'd1);
          a_chunk.kind    = K_ZERO;
          a_chunk.crc_ins = 1'b1;
          a_chunk.words   = 5'd1 + fill_take;
          after_fill      = fill_q - {2'b00, fill_take};
          fill_next       = after_fill;
          if (after_fill > 7'd8) begin
            seq_next = Q_FILL;
          end else begin
            lead_next = after_fill[3:0];
            seq_next  = Q_HDR;
          end
        end
      end

      Q_FILL: begin
        if (space_ok) begin
          a_issue       = 1'b1;
          fill_take     = min_words(fill_q, 5'(WORDS));
          a_chunk.kind  = K_ZERO;
          a_chunk.words = fill_take;
          after_fill    = fill_q - {2'b00, fill_take};
          fill_next     = after_fill;
          if (after_fill <= 7'd8) begin
            lead_next = after_fill[3:0];
            seq_next  = Q_HDR;
          end
        end
      end

      Q_PAD: begin
        if (space_ok) begin
          a_issue       = 1'b1;
          a_chunk.kind  = K_ZERO;
          a_chunk.words = 5'(WORDS) - {1'b0, word_offset_q};
          a_chunk.last  = 1'b1;
          seq_next      = Q_DONE;
        end
      end

      default: begin
        a_issue = 1'b0;
      end
    endcase

    // Fragment header, after zero fill or the previous CRC
    if (header_now) begin
      a_issue         = 1'b1;
      slot_ready      = 1'b1;
      slot_hdr_en     = 1'b1;
      a_chunk.kind    = K_HDR;
      a_chunk.lead    = header_lead;
      a_chunk.crc_ins = header_crc;
      a_chunk.crc_pos = '0;
      a_chunk.words   = {1'b0, header_lead} + HDR_WORDS;
      lead_next       = '0;
      fill_next       = '0;
      case (slot_hdr.ftype)
        FRAG_END: begin
          a_chunk.last = (word_offset_q + a_chunk.words[3:0]) == 4'd0;
          seq_next     = a_chunk.last ? Q_DONE : Q_PAD;
        end
        FRAG_SKIP: begin
          fill_next = SKIP_FILL_WORDS;
          seq_next  = Q_FILL;
        end
        default: begin
          fill_next = (slot_pay_words < 11'(SLOT_MIN_BODY_WORDS)) ?
              (SLOT_MIN_BODY_WORDS - slot_pay_words[6:0]) : '0;
          seq_next = Q_PAY;
        end
      endcase
    end
  end

  assign end_words = word_offset_q + a_chunk.words[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_bytes_q <= 7'(BEAT_BYTES);
    end else if (header_now && (slot_hdr.ftype == FRAG_END)) begin
      end_bytes_q <= (end_words == '0) ? 7'(BEAT_BYTES) : {1'b0, end_words, 2'b00};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q            <= Q_IDLE;
      ack_index_q      <= '0;
      ack_beats_q      <= '0;
      ack_last_words_q <= '0;
      word_offset_q    <= '0;
      lead_q           <= '0;
      fill_q           <= '0;
      beats_left_q     <= '0;
      first_beat_q     <= 1'b0;
      last_words_q     <= '0;
      last_bytes_q     <= '0;
    end else begin
      if (tx_start) begin
        seq_q            <= (ack_len != '0) ? Q_ACK : Q_HDR;
        ack_index_q      <= '0;
        ack_beats_q      <= 5'((ack_len + 16'd63) >> 6);
        ack_last_words_q <= {1'b0, 4'((ack_len - 16'd1) >> 2)} + 5'd1;
        word_offset_q    <= '0;
        lead_q           <= '0;
        fill_q           <= '0;
      end else if (a_issue) begin
        seq_q         <= seq_next;
        fill_q        <= fill_next;
        lead_q        <= lead_next;
        word_offset_q <= word_offset_q + a_chunk.words[3:0];
        if (ack_rd_en) begin
          ack_index_q <= ack_index_q + 1'b1;
        end
        if (slot_hdr_en) begin
          beats_left_q <= 7'(slot_hdr.len_m1[LEN_W-1:6]) + 7'd1;
          first_beat_q <= 1'b1;
          last_words_q <= {1'b0, slot_hdr.len_m1[5:2]} + 5'd1;
          last_bytes_q <= {1'b0, slot_hdr.len_m1[5:0]} + 7'd1;
        end
        if (data_ready) begin
          beats_left_q <= beats_left_q - 1'b1;
          first_beat_q <= 1'b0;
        end
      end
    end
  end

  assign ack_rd_addr = ack_index_q;

  // FRAGMENT HEADER AND PAYLOAD CRC
  bnh_hdr_enc u_hdr_frag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slot_hdr_en),
      .in_fields(HDR_FIELD_W'(slot_hdr)),
      .out_valid(frag_enc_valid),
      .out_block(frag_block)
  );

  bnh_crc32 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_first (first_beat_q),
      .in_last  (crc_in_last),
      .in_data  (data),
      .in_bytes (crc_in_bytes),
      .out_valid(crc_out_valid),
      .out_crc  (crc_value)
  );

  // STAGE B: CHUNK CONTENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_chunk_q <= '0;
    end else begin
      b_valid_q <= a_issue;
      if (a_issue) begin
        b_chunk_q <= a_chunk;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_ready) begin
      b_data_q <= data;
    end
  end

  always_comb begin
    b_content = '0;
    case (b_chunk_q.kind)
      K_ACK: begin
        for (int w = 0; w < WORDS; w++) begin
          if (5'(w) < b_chunk_q.words) begin
            b_content[32*w+:32] = ack_rd_data[32*w+:32];
          end
        end
      end
      K_PAY: begin
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (7'(i) < b_chunk_q.bytes) begin
            b_content[8*i+:8] = b_data_q[8*i+:8];
          end
        end
      end
      K_HDR: begin
        b_content = BEAT_W'(frag_block) << (32 * b_chunk_q.lead);
      end
      default: begin
        b_content = '0;
      end
    endcase
    if (b_chunk_q.crc_ins) begin
      b_content[32*b_chunk_q.crc_pos+:32] = crc_value;
    end
  end

  assign ack_taken = b_valid_q && (b_chunk_q.kind == K_ACK) && b_chunk_q.ack_last;

  // STAGE C: PACKER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_words_q <= '0;
      c_last_q  <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_words_q <= b_chunk_q.words;
        c_last_q  <= b_chunk_q.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      c_data_q <= b_content;
    end
  end

  assign pack_window = {{BEAT_W{1'b0}}, pack_residue_q} |
      ({{BEAT_W{1'b0}}, c_data_q} << (32 * pack_offset_q));
  assign pack_total = {2'b00, pack_offset_q} + {1'b0, c_words_q};
  assign fifo_wr = c_valid_q && (pack_total >= 6'(WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_residue_q <= '0;
      pack_offset_q  <= '0;
      region_done_q  <= 1'b0;
    end else begin
      if (tx_start) begin
        pack_residue_q <= '0;
        pack_offset_q  <= '0;
        region_done_q  <= 1'b0;
      end else if (c_valid_q) begin
        pack_residue_q <= fifo_wr ? pack_window[2*BEAT_W-1:BEAT_W] : pack_window[BEAT_W-1:0];
        pack_offset_q  <= pack_total[3:0];
        if (fifo_wr && c_last_q) begin
          region_done_q <= 1'b1;
        end
      end
    end
  end

  bnh_burst_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (fifo_wr),
      .wr_data  (pack_window[BEAT_W-1:0]),
      .wr_tag   (c_last_q),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out_data),
      .out_tag  (fifo_out_last),
      .level    (fifo_level)
  );

  // BURST HEADER
  // The header goes once the turnaround is over and the FIFO is mostly full or
  // holds the whole region, so that the encoder input does not run dry.
  assign go = (tx_state_q == T_FILL) && tx_turn_ok &&
      ((fifo_level >= PRIME_LEVEL) || region_done_q);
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
    end else begin
      case (tx_state_q)
        T_IDLE: begin
          if (tx_start) begin
            tx_state_q <= T_FILL;
            type_q     <= tx_type;
            ack_len_q  <= ack_len;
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
