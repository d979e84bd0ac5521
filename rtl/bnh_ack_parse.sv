// Peer ACK section: capture, CRC and form check, expansion into the peer bitmap.
module bnh_ack_parse
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW      = 8192,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    // Burst context, and the header of the region now arriving
    input logic                     linked,
    input logic       [EPOCH_W-1:0] epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_hdr_t               region_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decoded region
    input logic                  in_valid,
    input logic [    BEAT_W-1:0] in_data,
    input logic [BEAT_BYTES-1:0] in_fail,
    input logic                  in_first,
    input logic                  in_last,

    // Section result
    output logic                                             peer_done,
    output logic                                             peer_ok,
    output burst_type_e                                      peer_type,
    output logic        [        EPOCH_W-1:0]                peer_epoch,
    output logic        [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] peer_freed,
    output logic        [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] peer_caps,
    output logic                                             peer_valid,
    output peer_ack_t                                        peer,

    // Peer bitmap read port
    input  logic                  pbm_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    PBM_AW-1:0] pbm_rd_addr,  // upper bits zero in smaller builds
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [PBM_WORD_W-1:0] pbm_rd_data,
    input  logic                  scan_busy
);

  localparam int unsigned SEC_AW = $clog2(ACK_SEC_BEATS_MAX);
  localparam int unsigned SEC_MAX = ACK_HEAD_BYTES + WINDOW / 8 + CRC32_BYTES;
  localparam int unsigned HEAD_W = ACK_HEAD_BYTES * 8;
  localparam int unsigned BEAT_LOG = $clog2(BEAT_BYTES);
  localparam int unsigned BYTES_W = BEAT_LOG + 1;  // 0 to BEAT_BYTES bytes of one beat
  localparam int unsigned WORD_LOG = $clog2(CRC32_BYTES);
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / CRC32_BYTES;
  localparam int unsigned WORD_SEL_W = BEAT_LOG - WORD_LOG;
  localparam int unsigned BODY_WORD_W = 32;  // BITMAP bodies come in whole 32-bit words
  localparam int unsigned BODY_WORD_LOG = $clog2(BODY_WORD_W);
  localparam int unsigned BODY_BYTES_LOG = $clog2(BODY_WORD_W / 8);

  // Section head, base in bits 15:0
  typedef struct packed {
    logic [NUM_CLASSES_MAX-1:0][ACK_COUNT_W-1:0] caps;
    logic [NUM_CLASSES_MAX-1:0][ACK_COUNT_W-1:0] freed;
    logic [ACK_LEN_W-1:0]                        body;
    logic [7:0]                                  zero;
    ack_form_e                                   form;
    logic [SEQ_W-1:0]                            end_seq;
    logic [SEQ_W-1:0]                            base;
  } ack_head_t;

  // CAPTURE
  logic                 cap_active_q;
  logic                 cap_bank_q;  // section store bank of the region now arriving
  logic [ACK_LEN_W-1:0] cap_len_q;
  logic                 cap_len_ok_q;
  logic [   SEC_AW-1:0] cap_beat_q;
  logic [   SEC_AW-1:0] cap_last_beat_q;
  logic [   SEC_AW-1:0] cap_crc_beat_q;
  logic [   SEC_AW-1:0] cap_trailer_beat_q;
  logic                 cap_start;
  logic                 cap_take;
  logic                 cap_cut;
  logic [   SEC_AW-1:0] take_beat;
  logic [ACK_LEN_W-1:0] start_len;
  logic                 cap_len_ok_now;
  logic [   SEC_AW-1:0] last_beat_now;
  logic [ACK_LEN_W-1:0] len_now;

  assign start_len = region_hdr.ack_len;
  assign cap_start = in_valid && in_first;
  assign take_beat = in_first ? '0 : cap_beat_q;
  assign cap_take = in_valid && (cap_start || cap_active_q) && cap_len_ok_now &&
                    (take_beat <= last_beat_now);
  assign cap_cut = in_valid && in_last && (take_beat < last_beat_now);

  assign len_now = in_first ? start_len : cap_len_q;
  assign cap_len_ok_now = in_first ?
      ((start_len >= ACK_LEN_W'(ACK_HEAD_BYTES + CRC32_BYTES)) &&
       (start_len[WORD_LOG-1:0] == '0) && (start_len <= ACK_LEN_W'(SEC_MAX))) : cap_len_ok_q;
  assign last_beat_now = SEC_AW'((len_now - ACK_LEN_W'(1)) >> BEAT_LOG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_active_q       <= 1'b0;
      cap_bank_q         <= 1'b0;
      cap_len_q          <= '0;
      cap_len_ok_q       <= 1'b0;
      cap_beat_q         <= '0;
      cap_last_beat_q    <= '0;
      cap_crc_beat_q     <= '0;
      cap_trailer_beat_q <= '0;
    end else begin
      if (cap_start) begin
        cap_active_q       <= cap_len_ok_now && !in_last && (last_beat_now != '0);
        cap_bank_q         <= !cap_bank_q;
        cap_len_q          <= start_len;
        cap_len_ok_q       <= cap_len_ok_now;
        cap_last_beat_q    <= last_beat_now;
        cap_crc_beat_q     <= SEC_AW'((start_len - ACK_LEN_W'(CRC32_BYTES + 1)) >> BEAT_LOG);
        cap_trailer_beat_q <= SEC_AW'((start_len - ACK_LEN_W'(CRC32_BYTES)) >> BEAT_LOG);
      end else if (cap_active_q && in_valid && ((cap_beat_q == cap_last_beat_q) || in_last)) begin
        cap_active_q <= 1'b0;
      end
      if (in_valid) begin
        cap_beat_q <= take_beat + SEC_AW'(1);
      end
    end
  end

  // BURST OF THE SECTION
  // Type and epoch are taken with the region's first beat, because the check
  // comes after the region has left the header queue. They then travel with
  // the section's beats, so the next region cannot overwrite them before the
  // result is out.
  burst_type_e               sec_type_q;
  logic        [EPOCH_W-1:0] sec_epoch_q;
  burst_type_e               sec_type_now;
  logic        [EPOCH_W-1:0] sec_epoch_now;

  assign sec_type_now  = in_first ? region_hdr.btype : sec_type_q;
  assign sec_epoch_now = in_first ? region_hdr.epoch : sec_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_type_q  <= BURST_DATA;
      sec_epoch_q <= '0;
    end else if (cap_start) begin
      sec_type_q  <= region_hdr.btype;
      sec_epoch_q <= region_hdr.epoch;
    end
  end

  // Stage the beat before the CRC
  logic                         s1_valid_q;
  logic                         s1_first_q;
  logic                         s1_end_q;  // last section beat or cut off
  logic                         s1_cut_q;
  logic        [    SEC_AW-1:0] s1_beat_q;
  logic                         s1_bank_q;
  logic        [    BEAT_W-1:0] s1_data_q;
  logic        [BEAT_BYTES-1:0] s1_fail_q;
  logic                         s1_bad_len_q;
  burst_type_e                  s1_type_q;
  logic        [   EPOCH_W-1:0] s1_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_end_q     <= 1'b0;
      s1_cut_q     <= 1'b0;
      s1_bad_len_q <= 1'b0;
      s1_type_q    <= BURST_DATA;
      s1_epoch_q   <= '0;
    end else begin
      s1_valid_q   <= cap_take;
      s1_end_q     <= cap_take && ((take_beat == last_beat_now) || cap_cut);
      s1_cut_q     <= cap_take && cap_cut;
      s1_bad_len_q <= cap_start && !cap_len_ok_now;
      if (cap_take || cap_start) begin
        s1_type_q  <= sec_type_now;
        s1_epoch_q <= sec_epoch_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cap_take) begin
      s1_first_q <= take_beat == '0;
      s1_beat_q  <= take_beat;
      s1_bank_q  <= in_first ? !cap_bank_q : cap_bank_q;
      s1_data_q  <= in_data;
      s1_fail_q  <= in_fail;
    end
  end

  // SECTION BUFFER
  logic              buf_rd_en;
  logic [  SEC_AW:0] buf_rd_addr;
  logic [BEAT_W-1:0] buf_rd_data;

  bnh_ram_1r1w #(
      .DEPTH(2 << SEC_AW),
      .WIDTH(BEAT_W)
  ) u_section (
      .clk    (clk),
      .wr_en  (s1_valid_q),
      .wr_addr({s1_bank_q, s1_beat_q}),
      .wr_data(s1_data_q),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // CRC, FAILED BYTES AND TRAILER
  logic                  crc_in_valid;
  logic [   BYTES_W-1:0] crc_in_bytes;
  // The check waits for the last section beat instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  crc_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   CRC32_W-1:0] crc_out;
  logic [ ACK_LEN_W-1:0] beat_start;
  logic [   BYTES_W-1:0] crc_bytes_left;
  logic [ ACK_LEN_W-1:0] sec_bytes_left;
  logic [BEAT_BYTES-1:0] sec_mask;

  assign beat_start = ACK_LEN_W'(s1_beat_q) << BEAT_LOG;
  assign crc_bytes_left = BYTES_W'(cap_len_q - ACK_LEN_W'(CRC32_BYTES) - beat_start);
  assign sec_bytes_left = cap_len_q - beat_start;
  assign crc_in_valid = s1_valid_q && (s1_beat_q <= cap_crc_beat_q);
  assign crc_in_bytes = (s1_beat_q == cap_crc_beat_q) ? crc_bytes_left : BYTES_W'(BEAT_BYTES);
  assign sec_mask = (sec_bytes_left >= ACK_LEN_W'(BEAT_BYTES)) ? '1 :
                    ((BEAT_BYTES'(1) << sec_bytes_left[BEAT_LOG-1:0]) - BEAT_BYTES'(1));

  // The trailer is the last word of the section, in the beat of its last byte
  logic [BEAT_WORDS-1:0][CRC32_W-1:0] s1_words;
  logic [WORD_SEL_W-1:0]              trailer_word;

  assign s1_words = s1_data_q;
  assign trailer_word = cap_len_q[BEAT_LOG-1:WORD_LOG] - WORD_SEL_W'(1);

  bnh_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_first (s1_first_q),
      .in_last  (s1_beat_q == cap_crc_beat_q),
      .in_data  (s1_data_q),
      .in_bytes (crc_in_bytes),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  logic                    s2_any_fail_q;
  logic      [CRC32_W-1:0] s2_trailer_q;
  ack_head_t               s2_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_any_fail_q <= 1'b0;
      s2_trailer_q  <= '0;
      s2_head_q     <= '0;
    end else if (s1_valid_q) begin
      s2_any_fail_q <= (!s1_first_q && s2_any_fail_q) || |(s1_fail_q & sec_mask);
      if (s1_beat_q == cap_trailer_beat_q) begin
        s2_trailer_q <= s1_words[trailer_word];
      end
      if (s1_first_q) begin
        s2_head_q <= s1_data_q[HEAD_W-1:0];
      end
    end
  end

  // CHECK
  logic                        s2_valid_q;
  logic                        s2_cut_q;
  logic                        s2_bad_len_q;
  logic                        s2_bank_q;
  logic        [ACK_LEN_W-1:0] s2_len_q;
  burst_type_e                 s2_type_q;
  logic        [  EPOCH_W-1:0] s2_epoch_q;
  logic        [    SEQ_W-1:0] head_span;
  logic        [ACK_LEN_W-1:0] bitmap_body;
  logic                        form_ok;
  logic                        section_ok;
  logic                        want_update;

  assign head_span   = s2_head_q.end_seq - s2_head_q.base;
  assign bitmap_body = ((head_span + SEQ_W'(BODY_WORD_W - 1)) >> BODY_WORD_LOG) << BODY_BYTES_LOG;

  always_comb begin
    case (s2_head_q.form)
      ACK_ALL: form_ok = (s2_head_q.body == '0) && (head_span == '0);
      ACK_BITMAP:
      form_ok = (head_span != '0) && (head_span <= SEQ_W'(WINDOW)) &&
          (s2_head_q.body == bitmap_body);
      ACK_RANGES:
      form_ok = (head_span != '0) && (head_span <= SEQ_W'(WINDOW)) && (s2_head_q.body != '0);
      default: form_ok = 1'b0;
    endcase
  end

  assign section_ok = !s2_cut_q && !s2_any_fail_q && (crc_out == s2_trailer_q) &&
                      (s2_head_q.zero == '0) &&
                      (s2_head_q.body == s2_len_q - ACK_LEN_W'(ACK_HEAD_BYTES + CRC32_BYTES)) &&
                      form_ok;
  assign want_update = section_ok && linked && (s2_epoch_q == epoch) &&
                       ((s2_type_q == BURST_DATA) || (s2_type_q == BURST_ACK_REQ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q   <= 1'b0;
      s2_cut_q     <= 1'b0;
      s2_bad_len_q <= 1'b0;
      s2_bank_q    <= 1'b0;
      s2_len_q     <= '0;
      s2_type_q    <= BURST_DATA;
      s2_epoch_q   <= '0;
    end else begin
      s2_valid_q   <= s1_valid_q && s1_end_q;
      s2_cut_q     <= s1_cut_q;
      s2_bad_len_q <= s1_bad_len_q;
      if (s1_valid_q && s1_end_q) begin
        s2_bank_q <= s1_bank_q;
        s2_len_q  <= cap_len_q;
      end
      if ((s1_valid_q && s1_end_q) || s1_bad_len_q) begin
        s2_type_q  <= s1_type_q;
        s2_epoch_q <= s1_epoch_q;
      end
    end
  end

  // RESULT
  logic                                             s3_done_q;
  logic                                             s3_ok_q;
  burst_type_e                                      s3_type_q;
  logic        [        EPOCH_W-1:0]                s3_epoch_q;
  logic        [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] s3_freed_q;
  logic        [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] s3_caps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_done_q  <= 1'b0;
      s3_ok_q    <= 1'b0;
      s3_type_q  <= BURST_DATA;
      s3_epoch_q <= '0;
      s3_freed_q <= '0;
      s3_caps_q  <= '0;
    end else begin
      s3_done_q <= s2_valid_q || s2_bad_len_q;
      if (s2_valid_q || s2_bad_len_q) begin
        s3_ok_q    <= s2_valid_q && section_ok;
        s3_type_q  <= s2_type_q;
        s3_epoch_q <= s2_epoch_q;
        for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
          s3_freed_q[c] <= (c < NUM_CLASSES) ? s2_head_q.freed[c][CREDIT_W-1:0] : '0;
          s3_caps_q[c]  <= (c < NUM_CLASSES) ? s2_head_q.caps[c][BLK_CNT_W-1:0] : '0;
        end
      end
    end
  end

  assign peer_done  = s3_done_q;
  assign peer_ok    = s3_ok_q;
  assign peer_type  = s3_type_q;
  assign peer_epoch = s3_epoch_q;
  assign peer_freed = s3_freed_q;
  assign peer_caps  = s3_caps_q;

  // EXPANSION
  peer_sec_t sec;

  assign sec = '{
          body: s2_head_q.body,
          form: s2_head_q.form,
          end_seq: s2_head_q.end_seq,
          base: s2_head_q.base,
          bank: s2_bank_q
      };

  bnh_ack_expand #(
      .WINDOW(WINDOW),
      .SEC_AW(SEC_AW)
  ) u_expand (
      .clk           (clk),
      .rst_n         (rst_n),
      .sec_valid     (s2_valid_q && want_update),
      .sec           (sec),
      .recapture     (cap_start),
      .recapture_bank(!cap_bank_q),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_addr   (buf_rd_addr),
      .buf_rd_data   (buf_rd_data),
      .peer_valid    (peer_valid),
      .peer          (peer),
      .pbm_rd_en     (pbm_rd_en),
      .pbm_rd_addr   (pbm_rd_addr),
      .pbm_rd_data   (pbm_rd_data),
      .scan_busy     (scan_busy)
  );

endmodule
