// Fragment header walk over the decoded region: extraction, decode and checks.
module bnh_rxchk_parse
  import bnh_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned ABS_W       = 16
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic harq,   // HARQ active: request and IR sections precede the slots

    // Burst context, and the header of the region now arriving
    input logic                     linked,
    input logic       [EPOCH_W-1:0] epoch,
    input logic                     region_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_hdr_t               region_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decoded region
    input logic              in_valid,
    input logic [BEAT_W-1:0] in_data,
    input logic              in_first,
    input logic              in_last,
    input logic              in_cut,    // with in_last: the zero beat that closes a cut burst
    input logic [ ABS_W-1:0] in_abs,    // running beat number of this beat

    // Decoded fragment headers
    output logic                       fh_valid,
    output logic                       fh_good,
    output frag_hdr_t                  fh,
    output logic      [BYTE_CNT_W-1:0] fh_off,    // header offset in the region
    output logic      [     ABS_W-1:0] fh_stream, // running beat number of region byte 0

    // Failures of a cut burst that no header event carries
    output logic cut_valid,
    output logic cut_data,   // the cut fell inside the last DATA fragment reported, else a header

    // IR entries, byte 0 of the entry in bits 7:0
    output logic                        ir_valid,
    output logic [IR_ENTRY_BYTES*8-1:0] ir_entry,
    output logic                        ir_done,   // the region's IR section has passed

    output logic busy
);

  localparam int unsigned IDX_W = BYTE_CNT_W - 6;  // beat index in the region
  localparam int unsigned WIN_WORDS = 2 * BEAT_BYTES / 4;
  localparam int unsigned BLK_WORDS = CODE_BLOCK_BYTES / 4;
  localparam logic [BYTE_CNT_W-1:0] SKIP_SLOT = BYTE_CNT_W'(SLOT_MIN_BYTES);
  localparam int unsigned IR_WORDS = IR_ENTRY_BYTES / 4;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_SEEK = 2'd1,
    ST_DEC  = 2'd2
  } state_e;

  // BEAT WINDOW
  logic [BEAT_W-1:0] w0_data;
  logic [BEAT_W-1:0] w1_data;
  logic [ IDX_W-1:0] w0_idx;
  logic              w0_valid;
  logic              w0_last;
  logic              w0_cut;
  logic [ IDX_W-1:0] in_idx;

  assign in_idx = in_first ? '0 : w0_idx + IDX_W'(1);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      w0_data <= in_data;
      w1_data <= w0_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_idx   <= '0;
      w0_valid <= 1'b0;
      w0_last  <= 1'b0;
      w0_cut   <= 1'b0;
    end else if (in_valid) begin
      w0_idx   <= in_idx;
      w0_valid <= 1'b1;
      w0_last  <= in_last;
      w0_cut   <= in_last && in_cut;
    end
  end

  // DECODE TAGS
  // A decode keeps its own offset and stream, so one still in flight when the
  // next region starts is reported for its own region without moving the walk
  typedef struct packed {
    logic                  live;
    logic                  orphan;  // its region has ended and a new one started
    logic                  lost;    // never decoded, reported as a failed header
    logic                  cut;     // its region was cut while it decoded, then a new one started
    logic [BYTE_CNT_W-1:0] off;
    logic [ABS_W-1:0]      stream;
  } dec_tag_t;

  dec_tag_t  [HDR_DEC_LAT-1:0] dec_tag;
  logic                        new_region;
  logic                        dec_own;

  // WALK STATE
  state_e                      state;
  logic      [ BYTE_CNT_W-1:0] hdr_off;
  logic      [      ABS_W-1:0] stream_abs;
  logic                        start_parse;
  logic      [      IDX_W-1:0] end_idx;
  logic                        hdr_spans;
  logic                        at_end_beat;
  logic                        extract;
  logic                        cut_off;
  logic                        end_lost;
  logic                        lost_fail;
  logic                        slot_cut;
  logic                        cut_mark;
  logic                        tag_cut;
  logic                        late_cut;
  logic                        in_data_slot;  // the last header decoded was a DATA fragment's
  logic      [ BYTE_CNT_W-1:0] data_end;  // and its CRC ends before this offset
  logic                        data_whole;
  logic                        dec_done;
  frag_hdr_t                   dec_fields;
  logic                        dec_ok;
  logic                        fields_good;
  logic      [ BYTE_CNT_W-1:0] frag_bytes;  // header, padded payload and CRC
  logic      [ BYTE_CNT_W-1:0] slot;
  logic      [ BYTE_CNT_W-1:0] next_off;

  // Header bytes off to off+31 end in beat end_idx; off is a multiple of four
  assign hdr_spans = (hdr_off[5:0] >= 6'd36);
  assign end_idx = hdr_off[BYTE_CNT_W-1:6] + IDX_W'(hdr_spans);
  assign at_end_beat = w0_valid && (w0_idx == end_idx);
  assign end_lost = w0_last && w0_cut;
  assign extract = (state == ST_SEEK) && at_end_beat && !end_lost;
  assign cut_off = (state == ST_SEEK) && w0_valid && w0_last && ((w0_idx < end_idx) || w0_cut);

  // A cut burst counts one failure. A header that the cut leaves incomplete is reported failed
  // without a decode, unless the cut fell earlier inside the DATA fragment before it, before the
  // end of its CRC, and then the cut in that fragment is reported. A cut in the fill after the CRC
  // loses the next header. The zero beat is beat w0_idx, so bytes below w0_idx * 64 were received.
  assign data_whole = (data_end[BYTE_CNT_W-1:6] < w0_idx) ||
                      ((data_end[BYTE_CNT_W-1:6] == w0_idx) && (data_end[5:0] == 6'd0));
  assign lost_fail = cut_off && w0_cut && (!in_data_slot || data_whole);
  assign slot_cut = cut_off && w0_cut && in_data_slot && !data_whole;

  assign start_parse = region_valid && linked && (region_hdr.epoch == epoch) &&
                       ((region_hdr.btype == BURST_DATA) || (region_hdr.btype == BURST_ACK_REQ)) &&
                       (region_hdr.ack_len[1:0] == 2'b00) &&
                       (!harq || (region_hdr.req_len[1:0] == 2'b00));

  // SECTION OFFSETS
  logic [BYTE_CNT_W-1:0] ir_start;
  logic [BYTE_CNT_W-1:0] slots_start;

  assign ir_start = BYTE_CNT_W'(region_hdr.ack_len) + (harq ? BYTE_CNT_W'(region_hdr.req_len) : '0);
  assign slots_start = ir_start + (harq ? {(BYTE_CNT_W - 6)'(region_hdr.ir_count), 6'b0} : '0);

  // EXTRACTION
  logic [WIN_WORDS-1:0][31:0] win_words;
  logic [$clog2(WIN_WORDS)-1:0] word_sel;
  logic [CODE_BLOCK_W-1:0] block;

  assign win_words = {w0_data, w1_data};
  assign word_sel  = {!hdr_spans, hdr_off[5:2]};

  always_comb begin
    for (int i = 0; i < BLK_WORDS; i++) begin
      block[32*i+:32] = win_words[(32'(word_sel)+i)%WIN_WORDS];
    end
  end

  logic                   dec_out_valid;
  logic [HDR_FIELD_W-1:0] dec_out_fields;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            5:0] dec_out_bits;
  /* verilator lint_on UNUSEDSIGNAL */


  bnh_hdr_dec u_hdr_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (extract),
      .in_block          (block),
      .out_valid         (dec_out_valid),
      .out_fields        (dec_out_fields),
      .out_ok            (dec_ok),
      .out_bits_corrected(dec_out_bits)
  );

  // CHECKS AND NEXT SLOT
  assign dec_fields = frag_hdr_t'(dec_out_fields);
  assign fields_good = dec_ok && (dec_fields.ftype != FRAG_RSVD) &&
                       (dec_fields.spare == '0) && (32'(dec_fields.cls) < NUM_CLASSES) &&
                       (!dec_fields.ffo_valid || (dec_fields.ffo <= dec_fields.len_m1));

  assign frag_bytes = BYTE_CNT_W'(dec_fields.len_m1 | LEN_W'(3)) +
                      BYTE_CNT_W'(CODE_BLOCK_BYTES + CRC32_BYTES + 1);

  always_comb begin
    if (dec_fields.ftype == FRAG_SKIP) begin
      slot = SKIP_SLOT;
    end else if (dec_fields.len_m1 >= LEN_W'(SLOT_MIN_BYTES - CODE_BLOCK_BYTES - CRC32_BYTES - 4)) begin
      slot = frag_bytes;
    end else begin
      slot = SKIP_SLOT;
    end
  end

  assign next_off = hdr_off + slot;

  // DECODES IN FLIGHT
  assign new_region = in_valid && in_first;
  assign dec_done   = dec_tag[HDR_DEC_LAT-1].live && (dec_out_valid || dec_tag[HDR_DEC_LAT-1].lost);
  assign dec_own    = dec_done && !dec_tag[HDR_DEC_LAT-1].orphan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_tag <= '0;
    end else if (abort) begin
      dec_tag <= '0;
    end else begin
      dec_tag[0] <= '{
          live: extract || lost_fail,
          orphan: new_region,
          lost: lost_fail,
          cut: 1'b0,
          off: hdr_off,
          stream: stream_abs
      };
      for (int i = 1; i < HDR_DEC_LAT; i++) begin
        dec_tag[i]        <= dec_tag[i-1];
        dec_tag[i].orphan <= dec_tag[i-1].orphan || new_region;
        dec_tag[i].cut    <= dec_tag[i-1].cut || (cut_mark && !dec_tag[i-1].orphan);
      end
    end
  end

  // WALK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      hdr_off      <= '0;
      stream_abs   <= '0;
      in_data_slot <= 1'b0;
      data_end     <= '0;
    end else if (abort) begin
      state <= ST_IDLE;
    end else if (new_region) begin
      state        <= start_parse ? ST_SEEK : ST_IDLE;
      hdr_off      <= slots_start;
      stream_abs   <= in_abs;
      in_data_slot <= 1'b0;
    end else begin
      case (state)
        ST_SEEK: begin
          if (extract) begin
            state <= ST_DEC;
          end else if (cut_off) begin
            state <= ST_IDLE;
          end
        end
        ST_DEC: begin
          if (dec_own) begin
            if (!fields_good || (dec_fields.ftype == FRAG_END)) begin
              state <= ST_IDLE;
            end else begin
              state        <= ST_SEEK;
              hdr_off      <= next_off;
              in_data_slot <= dec_fields.ftype == FRAG_DATA;
              data_end     <= hdr_off + frag_bytes;
            end
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // HEADER EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fh_valid <= 1'b0;
    end else begin
      fh_valid <= dec_done && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_done) begin
      fh_good   <= fields_good && !dec_tag[HDR_DEC_LAT-1].lost;
      fh        <= dec_fields;
      fh_off    <= dec_tag[HDR_DEC_LAT-1].off;
      fh_stream <= dec_tag[HDR_DEC_LAT-1].stream;
    end
  end

  // CUT DURING A DECODE
  // A region that is cut while its last header still decodes, and followed at once by the next
  // region, leaves the walk before the cut is seen. That decode is marked instead, with the bytes
  // received from its header on, and its fields decide the failure when it comes out. Its slot
  // cannot be whole: a cut after a slot of 288 bytes or more falls at least five beats after the
  // header's last beat, and the decode is done three cycles after that beat. A marked decode comes
  // out at the latest in the cycle of the next mark, because the next region's first decode starts
  // after this mark, so one register holds the bytes received.
  logic [BYTE_CNT_W-1:0] mark_gap;
  logic [BYTE_CNT_W-1:0] mark_gap_q;
  logic                  late_whole;  // the marked DATA fragment arrived up to its CRC

  assign cut_mark = new_region && (state == ST_DEC) && w0_cut;
  assign mark_gap = {w0_idx, 6'b0} - hdr_off;
  assign tag_cut = dec_tag[HDR_DEC_LAT-1].cut || (cut_mark && !dec_tag[HDR_DEC_LAT-1].orphan);
  assign late_cut = dec_done && tag_cut && !dec_tag[HDR_DEC_LAT-1].lost && fields_good &&
                    ((dec_fields.ftype == FRAG_DATA) || (dec_fields.ftype == FRAG_SKIP));
  assign late_whole = frag_bytes <= (dec_tag[HDR_DEC_LAT-1].cut ? mark_gap_q : mark_gap);

  always_ff @(posedge clk) begin
    if (cut_mark) begin
      mark_gap_q <= mark_gap;
    end
  end

  // CUT EVENT
  // A cut inside a DATA fragment is reported with its header event or later, and counts only if
  // the fragment gets no verdict of its own. A cut in the fill of a slot loses the next header.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid <= 1'b0;
      cut_data  <= 1'b0;
    end else begin
      cut_valid <= (slot_cut || late_cut) && !abort;
      cut_data  <= slot_cut || (late_cut && (dec_fields.ftype == FRAG_DATA) && !late_whole);
    end
  end

  // IR SECTION WALK
  // Entries are back to back, so each beat of the section completes at most one
  logic                         ir_active;
  logic [       BYTE_CNT_W-1:0] ir_off;
  logic [         IR_CNT_W-1:0] ir_left;
  logic                         ir_spans;
  logic [            IDX_W-1:0] ir_end_idx;
  logic                         ir_extract;
  logic                         ir_cut;
  logic [$clog2(WIN_WORDS)-1:0] ir_sel;
  logic [ IR_ENTRY_BYTES*8-1:0] ir_words;

  assign ir_spans   = ir_off[5:0] != 6'd0;
  assign ir_end_idx = ir_off[BYTE_CNT_W-1:6] + IDX_W'(ir_spans);
  assign ir_extract = ir_active && w0_valid && (w0_idx == ir_end_idx) && !end_lost;
  assign ir_cut     = ir_active && w0_valid && w0_last && ((w0_idx < ir_end_idx) || w0_cut);
  assign ir_sel     = {!ir_spans, ir_off[5:2]};

  always_comb begin
    for (int i = 0; i < IR_WORDS; i++) begin
      ir_words[32*i+:32] = win_words[(32'(ir_sel)+i)%WIN_WORDS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_active <= 1'b0;
      ir_off    <= '0;
      ir_left   <= '0;
    end else if (abort) begin
      ir_active <= 1'b0;
    end else if (new_region) begin
      ir_active <= start_parse && harq && (region_hdr.ir_count != '0);
      ir_off    <= ir_start;
      ir_left   <= region_hdr.ir_count;
    end else if (ir_extract) begin
      ir_active <= ir_left != IR_CNT_W'(1);
      ir_off    <= ir_off + BYTE_CNT_W'(IR_ENTRY_BYTES);
      ir_left   <= ir_left - IR_CNT_W'(1);
    end else if (ir_cut) begin
      ir_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_valid <= 1'b0;
    end else begin
      ir_valid <= ir_extract && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (ir_extract) begin
      ir_entry <= ir_words;
    end
  end

  // END OF THE IR SECTION
  // Every region reports it once, parsed or not, where its IR section ends or would start when it
  // has no entries, or at its last beat when it ends before that. The link events do not stop it,
  // so the count of reports follows the count of regions.
  logic             sec_active;
  logic [IDX_W-1:0] sec_end_idx;
  logic [IDX_W-1:0] sec_last_idx;  // beat of the byte before the slots
  logic             sec_pass;

  assign sec_last_idx = (slots_start == '0) ? '0 :
                        slots_start[BYTE_CNT_W-1:6] - IDX_W'(slots_start[5:0] == 6'd0);
  assign sec_pass = sec_active && w0_valid && ((w0_idx == sec_end_idx) || w0_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_active  <= 1'b0;
      sec_end_idx <= '0;
    end else if (new_region) begin
      sec_active  <= 1'b1;
      sec_end_idx <= sec_last_idx;
    end else if (sec_pass) begin
      sec_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_done <= 1'b0;
    end else begin
      ir_done <= sec_pass;
    end
  end

  always_comb begin
    busy = (state != ST_IDLE) || fh_valid || cut_valid || ir_active || ir_valid;
    for (int i = 0; i < HDR_DEC_LAT; i++) begin
      busy = busy || dec_tag[i].live;
    end
  end

endmodule
