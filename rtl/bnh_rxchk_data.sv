// Payload path of the receive check: beat window, realignment, CRC-32 and verdict.
module bnh_rxchk_data
  import bnh_pkg::*;
#(
    parameter int unsigned ABS_W      = 16,
    parameter int unsigned WIN_DEPTH  = 128,
    parameter int unsigned DESC_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic harq,

    // Decoded region
    input logic                  in_valid,
    input logic [    BEAT_W-1:0] in_data,
    input logic [BEAT_BYTES-1:0] in_fail,
    input logic [BEAT_BYTES-1:0] in_suspect,
    input logic [BEAT_BYTES-1:0] in_kept,
    input logic                  in_first,
    input logic                  in_last,
    input logic [     ABS_W-1:0] in_abs,

    // Accepted fragments
    input logic                      desc_valid,
    input logic     [     ABS_W-1:0] desc_stream,  // running beat number of region byte 0
    input logic     [   ABS_W+6-1:0] desc_pay,     // running byte number of payload byte 0
    input logic     [     LEN_W-1:0] desc_len_m1,
    input rx_frag_t                  desc_frag,
    input logic     [     SEQ_W-1:0] desc_seq,
    input logic     [BYTE_CNT_W-1:0] desc_offset,  // region offset of payload byte 0

    // To bnh_reorder
    output logic                  frag_valid,
    output rx_frag_t              frag,
    output logic                  frag_void,      // accepted before a link event, already dropped
    output logic                  data_valid,
    output logic     [BEAT_W-1:0] data,
    output logic                  data_last,
    output logic                  verdict_valid,
    output logic                  verdict_ok,
    output logic                  verdict_hold,

    // Held fragments, offered and taken by the held queue while it has room
    input  logic      hold_ok,     // the reorder store takes held fragments
    input  logic      hold_room,
    output logic      hold_valid,
    output hold_rec_t hold,

    // Verdict for the bitmap
    output logic             vop_valid,
    output logic             vop_ok,
    output logic             vop_hold,
    output logic [SEQ_W-1:0] vop_seq,

    output logic busy
);

  localparam int unsigned WIN_AW = $clog2(WIN_DEPTH);
  localparam int unsigned CELL_W = ABS_W + 3 * BEAT_BYTES + BEAT_W;
  localparam int unsigned DESC_AW = $clog2(DESC_DEPTH);
  localparam int unsigned PAY_W = ABS_W + 6;

  typedef struct packed {
    logic [ABS_W-1:0]      stream;
    logic [PAY_W-1:0]      pay;
    logic [LEN_W-1:0]      len_m1;
    rx_frag_t              frag;
    logic [SEQ_W-1:0]      seq;
    logic [BYTE_CNT_W-1:0] offset;
  } desc_t;

  function automatic logic abs_before(logic [ABS_W-1:0] a, logic [ABS_W-1:0] b);
    logic [ABS_W-1:0] diff;
    diff = a - b;
    return diff[ABS_W-1];
  endfunction

  // STREAM BOUNDS
  logic [ABS_W-1:0] wr_next;
  logic [ABS_W-1:0] cur_start;
  logic             cur_ended;
  logic [ABS_W-1:0] in_start;

  assign in_start = in_first ? in_abs : cur_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_next   <= '0;
      cur_start <= '0;
      cur_ended <= 1'b1;
    end else if (in_valid) begin
      wr_next   <= in_abs + ABS_W'(1);
      cur_start <= in_start;
      cur_ended <= in_last;
    end
  end

  // BEAT WINDOW, TWO READ COPIES
  // Cell fields from the top: region start, kept bytes, suspect bytes, failed bytes, data
  localparam int unsigned FAIL_LSB = BEAT_W;
  localparam int unsigned SUSPECT_LSB = FAIL_LSB + BEAT_BYTES;
  localparam int unsigned KEPT_LSB = SUSPECT_LSB + BEAT_BYTES;

  logic [    CELL_W-1:0] wr_cell;
  logic [BEAT_BYTES-1:0] in_suspect_harq;
  logic [BEAT_BYTES-1:0] in_kept_harq;

  assign in_suspect_harq = harq ? in_suspect : '0;
  assign in_kept_harq = harq ? in_kept : '0;
  assign wr_cell = {in_start, in_kept_harq, in_suspect_harq, in_fail, in_data};

  logic [CELL_W-1:0] rd_cell0;
  logic [CELL_W-1:0] rd_cell1;
  logic              step;
  logic [ ABS_W-1:0] beat0_abs;
  logic [ ABS_W-1:0] beat1_abs;

  bnh_ram_1r1w #(
      .DEPTH(WIN_DEPTH),
      .WIDTH(CELL_W)
  ) u_window0 (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(in_abs[WIN_AW-1:0]),
      .wr_data(wr_cell),
      .rd_en  (step),
      .rd_addr(beat0_abs[WIN_AW-1:0]),
      .rd_data(rd_cell0)
  );

  bnh_ram_1r1w #(
      .DEPTH(WIN_DEPTH),
      .WIDTH(CELL_W)
  ) u_window1 (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(in_abs[WIN_AW-1:0]),
      .wr_data(wr_cell),
      .rd_en  (step),
      .rd_addr(beat1_abs[WIN_AW-1:0]),
      .rd_data(rd_cell1)
  );

  // DESCRIPTOR QUEUE
  desc_t [DESC_DEPTH-1:0] dq_data;
  logic  [   DESC_AW-1:0] dq_head;
  logic  [   DESC_AW-1:0] dq_tail;
  logic  [     DESC_AW:0] dq_count;
  logic                   dq_pop;

  always_ff @(posedge clk) begin
    if (desc_valid) begin
      dq_data[dq_tail] <= '{
          stream: desc_stream,
          pay: desc_pay,
          len_m1: desc_len_m1,
          frag: desc_frag,
          seq: desc_seq,
          offset: desc_offset
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_head  <= '0;
      dq_tail  <= '0;
      dq_count <= '0;
    end else if (clear) begin
      dq_head  <= '0;
      dq_tail  <= '0;
      dq_count <= '0;
    end else begin
      if (desc_valid) begin
        dq_tail <= dq_tail + DESC_AW'(1);
      end
      if (dq_pop) begin
        dq_head <= dq_head + DESC_AW'(1);
      end
      dq_count <= dq_count + (DESC_AW + 1)'(desc_valid) - (DESC_AW + 1)'(dq_pop);
    end
  end

  // PAYLOAD WALK, ONE OUTPUT BEAT PER STEP
  logic        act_valid;
  desc_t       act;
  logic  [5:0] act_beat;
  logic        act_void;
  logic        act_last;
  logic        region_over;
  logic        beat0_virtual;
  logic        beat1_virtual;
  logic        ready;

  assign beat0_abs = act.pay[PAY_W-1:6] + ABS_W'(act_beat);
  assign beat1_abs = beat0_abs + ABS_W'(1);
  assign act_last = (act_beat == act.len_m1[LEN_W-1:6]);

  // Each cell carries the start of its region, so that a beat of a later region
  // reads as past the end of the walk's own region, however many regions came since
  assign region_over = (act.stream != cur_start) || cur_ended;
  assign beat0_virtual = region_over && !abs_before(beat0_abs, wr_next);
  assign beat1_virtual = region_over && !abs_before(beat1_abs, wr_next);

  // A beat the stream may already have overwritten reads as failed, so a walk
  // that falls too far behind loses its fragment instead of corrupting it
  logic [ABS_W-1:0] oldest_abs;
  logic             beat0_stale;
  logic             beat1_stale;

  assign oldest_abs = wr_next - ABS_W'(WIN_DEPTH - 1);
  assign beat0_stale = abs_before(beat0_abs, oldest_abs);
  assign beat1_stale = abs_before(beat1_abs, oldest_abs);
  assign ready = abs_before(beat1_abs, wr_next) || region_over;
  assign step = act_valid && ready;
  assign dq_pop = (dq_count != '0) && (!act_valid || (step && act_last)) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid <= 1'b0;
      act       <= '0;
      act_beat  <= '0;
      act_void  <= 1'b0;
    end else begin
      if (dq_pop) begin
        act_valid <= 1'b1;
        act       <= dq_data[dq_head];
        act_beat  <= '0;
        act_void  <= 1'b0;
      end else if (step) begin
        if (act_last) begin
          act_valid <= 1'b0;
        end
        act_beat <= act_beat + 6'd1;
      end
      if (clear) begin
        act_void <= 1'b1;
      end
    end
  end

  // REALIGN
  logic                      s1_valid;
  logic                      s1_first;
  logic                      s1_last;
  logic                      s1_virtual0;
  logic                      s1_virtual1;
  logic                      s1_stale0;
  logic                      s1_stale1;
  logic     [           5:0] s1_shift;
  logic     [           5:0] s1_len_low;
  rx_frag_t                  s1_frag;
  logic     [     SEQ_W-1:0] s1_seq;
  logic     [     ABS_W-1:0] s1_stream;
  logic                      s1_void;
  logic     [BYTE_CNT_W-1:0] s1_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_void  <= 1'b0;
    end else begin
      s1_valid <= step;
      s1_void  <= act_void || clear;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      s1_first    <= act_beat == '0;
      s1_last     <= act_last;
      s1_virtual0 <= beat0_virtual;
      s1_virtual1 <= beat1_virtual;
      s1_stale0   <= beat0_stale && !beat0_virtual;
      s1_stale1   <= beat1_stale && !beat1_virtual;
      s1_shift    <= act.pay[5:0];
      s1_len_low  <= act.len_m1[5:0];
      s1_frag     <= act.frag;
      s1_seq      <= act.seq;
      s1_stream   <= act.stream;
      s1_offset   <= act.offset;
    end
  end

  logic [    2*BEAT_W-1:0] pair_data;
  logic [2*BEAT_BYTES-1:0] pair_fail;
  logic [      BEAT_W-1:0] s1_data;
  logic [  BEAT_BYTES-1:0] s1_fail;
  logic [             6:0] s1_bytes;
  logic [  BEAT_BYTES-1:0] s1_byte_mask;
  logic [             6:0] s1_trailer_off;
  logic [            31:0] s1_trailer;
  logic [             3:0] s1_trailer_fail;
  logic [  BEAT_BYTES-1:0] s1_kept;
  logic [  BEAT_BYTES-1:0] s1_suspect;
  logic [             3:0] s1_trailer_kept;
  logic [             3:0] s1_trailer_suspect;

  logic                    s1_past0;
  logic                    s1_past1;

  assign s1_past0 = s1_virtual0 || (rd_cell0[CELL_W-1-:ABS_W] != s1_stream);
  assign s1_past1 = s1_virtual1 || (rd_cell1[CELL_W-1-:ABS_W] != s1_stream);
  assign pair_data[BEAT_W-1:0] = s1_past0 ? '0 : rd_cell0[BEAT_W-1:0];
  assign pair_data[2*BEAT_W-1:BEAT_W] = s1_past1 ? '0 : rd_cell1[BEAT_W-1:0];
  assign pair_fail[BEAT_BYTES-1:0] = (s1_past0 || s1_stale0) ? '1 : rd_cell0[BEAT_W+:BEAT_BYTES];
  assign pair_fail[2*BEAT_BYTES-1:BEAT_BYTES] = (s1_past1 || s1_stale1) ? '1 :
                                                rd_cell1[BEAT_W+:BEAT_BYTES];

  // Kept and suspect marks, none on a beat read as failed
  logic [2*BEAT_BYTES-1:0] pair_kept;
  logic [2*BEAT_BYTES-1:0] pair_suspect;
  logic                    s1_gone0;
  logic                    s1_gone1;

  assign s1_gone0 = s1_past0 || s1_stale0;
  assign s1_gone1 = s1_past1 || s1_stale1;
  assign pair_kept[BEAT_BYTES-1:0] = s1_gone0 ? '0 : rd_cell0[KEPT_LSB+:BEAT_BYTES];
  assign pair_kept[2*BEAT_BYTES-1:BEAT_BYTES] = s1_gone1 ? '0 : rd_cell1[KEPT_LSB+:BEAT_BYTES];
  assign pair_suspect[BEAT_BYTES-1:0] = s1_gone0 ? '0 : rd_cell0[SUSPECT_LSB+:BEAT_BYTES];
  assign pair_suspect[2*BEAT_BYTES-1:BEAT_BYTES] = s1_gone1 ? '0 :
                                                   rd_cell1[SUSPECT_LSB+:BEAT_BYTES];

  assign s1_data = BEAT_W'(pair_data >> {s1_shift, 3'b000});
  assign s1_fail = BEAT_BYTES'(pair_fail >> s1_shift);
  assign s1_bytes = s1_last ? ({1'b0, s1_len_low} + 7'd1) : 7'd64;
  assign s1_byte_mask = s1_bytes[6] ? '1 : ((BEAT_BYTES'(1) << s1_bytes[5:0]) - BEAT_BYTES'(1));

  // The trailer follows the padded payload, inside the same two beats as the last step
  assign s1_trailer_off = {1'b0, s1_shift} + {1'b0, s1_len_low | 6'd3} + 7'd1;
  assign s1_trailer = 32'(pair_data >> {s1_trailer_off, 3'b000});
  assign s1_trailer_fail = 4'(pair_fail >> s1_trailer_off);

  assign s1_kept = BEAT_BYTES'(pair_kept >> s1_shift);
  assign s1_suspect = BEAT_BYTES'(pair_suspect >> s1_shift);
  assign s1_trailer_kept = 4'(pair_kept >> s1_trailer_off);
  assign s1_trailer_suspect = 4'(pair_suspect >> s1_trailer_off);

  // CRC AND FAIL FLAGS
  logic                      s2_valid;
  logic                      s2_first;
  logic                      s2_last;
  logic     [    BEAT_W-1:0] s2_data;
  logic     [           6:0] s2_bytes;
  logic                      s2_step_fail;
  logic     [          31:0] s2_trailer;
  logic                      s2_trailer_fail;
  rx_frag_t                  s2_frag;
  logic     [     SEQ_W-1:0] s2_seq;
  logic                      s2_void;
  logic                      fail_acc;
  logic                      s2_fail_total;
  logic     [BYTE_CNT_W-1:0] s2_offset;

  // HARQ marks of the step and of the CRC field: a failed byte not kept, a suspect byte, and a
  // suspect byte not kept
  typedef struct packed {
    logic unkept;
    logic suspect;
    logic suspect_unkept;
  } marks_t;

  marks_t s2_step_marks;
  marks_t s2_trailer_marks;
  marks_t marks_acc;
  marks_t s2_marks_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_void  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_void  <= s1_void || clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_first <= s1_first;
      s2_last <= s1_last;
      s2_data <= s1_data;
      s2_bytes <= s1_bytes;
      s2_step_fail <= |(s1_fail & s1_byte_mask);
      s2_trailer <= s1_trailer;
      s2_trailer_fail <= |s1_trailer_fail;
      s2_frag <= s1_frag;
      s2_seq <= s1_seq;
      s2_offset <= s1_offset;
      s2_step_marks <= '{
          unkept: |(s1_fail & ~s1_kept & s1_byte_mask),
          suspect: |(s1_suspect & s1_byte_mask),
          suspect_unkept: |(s1_suspect & ~s1_kept & s1_byte_mask)
      };
      s2_trailer_marks <= '{
          unkept: |(s1_trailer_fail & ~s1_trailer_kept),
          suspect: |s1_trailer_suspect,
          suspect_unkept: |(s1_trailer_suspect & ~s1_trailer_kept)
      };
    end
  end

  assign s2_fail_total  = (!s2_first && fail_acc) || s2_step_fail || s2_trailer_fail;

  assign s2_marks_total = (s2_first ? '0 : marks_acc) | s2_step_marks | s2_trailer_marks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_acc  <= 1'b0;
      marks_acc <= '0;
    end else if (s2_valid) begin
      fail_acc  <= (!s2_first && fail_acc) || s2_step_fail;
      marks_acc <= (s2_first ? '0 : marks_acc) | s2_step_marks;
    end
  end

  logic        crc_valid;
  logic [31:0] crc_value;

  bnh_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid),
      .in_first (s2_first),
      .in_last  (s2_last),
      .in_data  (s2_data),
      .in_bytes (s2_bytes),
      .out_valid(crc_valid),
      .out_crc  (crc_value)
  );

  // OUTPUT BEATS
  logic                    s3_last_step;
  logic                    s3_fail;
  logic   [          31:0] s3_trailer;
  logic   [     SEQ_W-1:0] s3_seq;
  logic                    s3_void;
  marks_t                  s3_marks;
  logic   [   CLASS_W-1:0] s3_cls;
  logic   [     SEQ_W-1:0] s3_class_seq;
  logic   [     LEN_W-1:0] s3_len_m1;
  logic   [BYTE_CNT_W-1:0] s3_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_valid   <= 1'b0;
      frag_void    <= 1'b0;
      data_valid   <= 1'b0;
      data_last    <= 1'b0;
      s3_last_step <= 1'b0;
      s3_void      <= 1'b0;
    end else begin
      frag_valid   <= s2_valid && s2_first;
      frag_void    <= s2_void || clear;
      data_valid   <= s2_valid;
      data_last    <= s2_valid && s2_last;
      s3_last_step <= s2_valid && s2_last;
      s3_void      <= s2_void || clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      data         <= s2_data;
      frag         <= s2_frag;
      s3_fail      <= s2_fail_total;
      s3_trailer   <= s2_trailer;
      s3_seq       <= s2_seq;
      s3_marks     <= s2_marks_total;
      s3_cls       <= s2_frag.cls;
      s3_class_seq <= s2_frag.class_seq;
      s3_len_m1    <= s2_frag.len_m1;
      s3_offset    <= s2_offset;
    end
  end

  // HOLD RULE
  logic crc_good;
  logic hold_want;

  assign crc_good = crc_valid && (crc_value == s3_trailer);
  assign hold_want = s3_last_step && harq && !s3_void && !clear && !s3_marks.unkept &&
                     (s3_fail || (!crc_good && s3_marks.suspect && !s3_marks.suspect_unkept));

  // HOLD
  // The hold is offered from registers, and the held queue takes it with the room of its own
  // cycle, which already counts a hold of the cycle before, so holds can come in consecutive
  // cycles. A fragment is held only when taken, and its verdicts follow a cycle later.
  logic             h_valid;
  logic             h_want;
  logic             h_ok;
  logic             h_void;
  logic [SEQ_W-1:0] h_seq;
  logic             hold_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
      h_want  <= 1'b0;
      h_void  <= 1'b0;
    end else begin
      h_valid <= s3_last_step;
      h_want  <= hold_want;
      h_void  <= s3_void || clear;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_last_step) begin
      h_ok  <= crc_good && !s3_fail;
      h_seq <= s3_seq;
    end
  end

  assign hold_valid = h_want && hold_ok;
  assign hold_take  = hold_valid && hold_room && !clear;

  // VERDICT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
      verdict_ok    <= 1'b0;
      verdict_hold  <= 1'b0;
      vop_valid     <= 1'b0;
      vop_ok        <= 1'b0;
      vop_hold      <= 1'b0;
      vop_seq       <= '0;
    end else begin
      verdict_valid <= h_valid;
      verdict_ok    <= h_ok && !h_void && !clear;
      verdict_hold  <= hold_take;
      vop_valid     <= h_valid && !h_void && !clear;
      if (h_valid) begin
        vop_ok   <= h_ok;
        vop_hold <= hold_take;
        vop_seq  <= h_seq;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
    end else if (hold_want) begin
      hold <= '{
          cls: s3_cls,
          seq: s3_seq,
          class_seq: s3_class_seq,
          offset: s3_offset,
          len_m1: s3_len_m1,
          trailer: s3_trailer,
          crc: crc_value
      };
    end
  end

  assign busy = act_valid || (dq_count != '0) || s1_valid || s2_valid || s3_last_step || h_valid ||
                verdict_valid;

endmodule
