// Receive check: fragment parse, duplicate drop, CRC verdict and the receive bitmap.
module bnh_rxchk
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Link events
    input logic               bst_rxc_linkup,
    input logic               bst_rxc_linkdown,
    input logic               bst_rxc_linked,
    input logic [EPOCH_W-1:0] bst_rxc_epoch,
    input logic               bst_all_harq,
    input logic               bst_rxc_sec_taken, // our ACK and request sections copied

    // Burst ends and the header of the region leaving the decoder
    input logic             hrx_rxc_hdr_valid,     // every burst header decision
    input logic             hrx_rxc_hdr_ok,        // with hdr_valid: the header decoded
    input logic             hrx_rxc_region_valid,
    input burst_hdr_t       hrx_rxc_region_hdr,
    input logic             hrx_rxc_region_cut,    // with its last beat: a cut burst's zero beat
    input logic             hrx_rxc_rx_end,
    input logic             hrx_rxc_rx_region,     // with rx_end: a decoded region follows
    input fec_mode_e        hrx_rxc_rx_mode,       // with rx_region: the burst's mode
    input logic       [5:0] hrx_rxc_rx_bits,       // and the bits corrected in its header

    // Decoded region
    input logic                  dec_rxc_valid,
    input logic [    BEAT_W-1:0] dec_rxc_data,
    input logic [BEAT_BYTES-1:0] dec_rxc_fail,
    input logic [BEAT_BYTES-1:0] dec_rxc_suspect,
    input logic [BEAT_BYTES-1:0] dec_rxc_kept,
    input logic                  dec_rxc_first,
    input logic                  dec_rxc_last,

    // To bnh_reorder
    output logic                                               rxc_ror_frag_valid,
    output rx_frag_t                                           rxc_ror_frag,
    output logic                                               rxc_ror_data_valid,
    output logic          [         BEAT_W-1:0]                rxc_ror_data,
    output logic                                               rxc_ror_data_last,
    output logic                                               rxc_ror_verdict_valid,
    output logic                                               rxc_ror_verdict_ok,
    output logic                                               rxc_ror_verdict_hold,
    output logic                                               rxc_ror_skip_valid,
    output rx_skip_t                                           rxc_ror_skip,
    input  logic          [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ror_rxc_free_blks,
    output logic                                               rxc_ror_late_valid,
    output harq_verdict_t                                      rxc_ror_late,
    input  logic                                               ror_rxc_late_ready,
    input  logic                                               ror_rxc_hold_ok,

    // To bnh_harq_rx
    input  logic                                 hqr_rxc_hold_room,
    output logic                                 rxc_hqr_hold_valid,
    output hold_rec_t                            rxc_hqr_hold,
    output logic                                 rxc_hqr_ir_valid,
    output logic          [IR_ENTRY_BYTES*8-1:0] rxc_hqr_ir_entry,
    output logic                                 rxc_hqr_ir_end,
    output logic                                 rxc_hqr_ack_hdr_ok,
    input  logic                                 hqr_rxc_held_rd_en,
    input  logic          [                 7:0] hqr_rxc_held_rd_addr,
    output logic                                 rxc_hqr_held_rd_gnt,
    output logic          [                63:0] rxc_hqr_held_rd_data,
    input  logic                                 hqr_rxc_verdict_valid,
    input  harq_verdict_t                        hqr_rxc_verdict,
    output logic                                 rxc_hqr_verdict_ready,

    // Bitmap and ACK
    input  logic             ack_rxc_bm_rd_en,
    input  logic [      7:0] ack_rxc_bm_rd_addr,
    output logic             rxc_ack_bm_rd_gnt,
    output logic [     63:0] rxc_ack_bm_rd_data,
    output logic [SEQ_W-1:0] rxc_ack_base,
    output logic [SEQ_W-1:0] rxc_ack_end,
    output logic [SEQ_W-1:0] rxc_hqr_held_end,    // rxc_ack_end, or past the highest held seq
    output logic             rxc_ack_done,

    // Adaptation and counters
    output logic             rxc_la_valid,
    output logic             rxc_la_hdr_ok,        // region sent, header after link-up
    output fec_mode_e        rxc_la_mode,
    output logic      [ 5:0] rxc_la_hdr_bits,
    output logic      [15:0] rxc_la_frags,
    output logic      [15:0] rxc_la_frags_failed,
    output cnt_inc_t         rxc_csr_cnt
);

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned ABS_W = 16;
  localparam int unsigned PAY_W = ABS_W + 6;
  localparam int unsigned PEND_DEPTH = 16;  // fragments between header check and verdict
  localparam int unsigned WIN_DEPTH = 128;  // decoded beats held for the payload walk
  localparam int unsigned END_DEPTH = 4;
  localparam int unsigned END_AW = $clog2(END_DEPTH);

  logic clear;

  assign clear = bst_rxc_linkup || bst_rxc_linkdown;

  // LEVELS OF THE LAST CYCLE
  // The ports to the HARQ receiver are driven from registers, so they take the HARQ level one cycle
  // late. The level moves only in the cycle of a link event, in which the receiver drops its reads
  // and verdicts and this unit drops every hold and verdict. The reorder store's readiness for
  // holds rises once after reset and never falls, so its copy is never ahead of it.
  logic harq_q;
  logic hold_ok_q;
  logic verdict_offered;  // a late verdict was on offer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harq_q          <= 1'b0;
      hold_ok_q       <= 1'b0;
      verdict_offered <= 1'b0;
    end else begin
      harq_q          <= bst_all_harq;
      hold_ok_q       <= ror_rxc_hold_ok;
      verdict_offered <= hqr_rxc_verdict_valid;
    end
  end

  // RUNNING BEAT NUMBER
  logic [ABS_W-1:0] abs_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_beat <= '0;
    end else if (dec_rxc_valid) begin
      abs_beat <= abs_beat + ABS_W'(1);
    end
  end

  // ZERO BEAT OF A CUT BURST
  // With FEC off the beat that closes a cut burst carries no received byte, so it reads as failed
  // bytes and holds no fragment header. A coded region's unfinished block is failed already.
  logic                  zero_beat;
  logic [BEAT_BYTES-1:0] beat_fail;

  assign zero_beat = dec_rxc_valid && dec_rxc_last && hrx_rxc_region_cut &&
                     (hrx_rxc_region_hdr.mode == MODE_OFF);
  assign beat_fail = zero_beat ? '1 : dec_rxc_fail;

  // HEADER WALK
  logic                       fh_valid;
  logic                       fh_good;
  /* verilator lint_off UNUSEDSIGNAL */
  frag_hdr_t                  fh;  // spare bits checked in the parser
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [BYTE_CNT_W-1:0] fh_off;
  logic      [     ABS_W-1:0] fh_stream;
  logic                       parse_busy;
  logic                       ir_section_done;
  logic                       cut_valid;
  logic                       cut_data;

  bnh_rxchk_parse #(
      .NUM_CLASSES(NUM_CLASSES),
      .ABS_W      (ABS_W)
  ) u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (clear),
      .harq        (bst_all_harq),
      .linked      (bst_rxc_linked),
      .epoch       (bst_rxc_epoch),
      .region_valid(hrx_rxc_region_valid),
      .region_hdr  (hrx_rxc_region_hdr),
      .in_valid    (dec_rxc_valid),
      .in_data     (dec_rxc_data),
      .in_first    (dec_rxc_first),
      .in_last     (dec_rxc_last),
      .in_cut      (zero_beat),
      .in_abs      (abs_beat),
      .fh_valid    (fh_valid),
      .fh_good     (fh_good),
      .fh          (fh),
      .fh_off      (fh_off),
      .fh_stream   (fh_stream),
      .cut_valid   (cut_valid),
      .cut_data    (cut_data),
      .ir_valid    (rxc_hqr_ir_valid),
      .ir_entry    (rxc_hqr_ir_entry),
      .ir_done     (ir_section_done),
      .busy        (parse_busy)
  );

  // ROOM CHECK
  logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] inflight;  // accepted, frag event not yet sent
  logic                                      fh_data;
  logic                                      fh_skip;
  logic                                      fh_fail;
  logic [    FRAG_BLKS_W-1:0]                fh_blocks;
  logic                                      fh_room;

  assign fh_data = fh_valid && fh_good && (fh.ftype == FRAG_DATA);
  assign fh_skip = fh_valid && fh_good && (fh.ftype == FRAG_SKIP);
  assign fh_fail = fh_valid && !fh_good;
  assign fh_blocks = len_blocks(fh.len_m1);
  assign fh_room = {1'b0, ror_rxc_free_blks[fh.cls]} >=
                   ({1'b0, inflight[fh.cls]} + (BLK_CNT_W + 1)'(fh_blocks));

  // BITMAP
  // A header check in the cycle of a link event still holds the port, and the bitmap drops it
  logic             hres_valid;
  logic             hres_skip;
  logic             hres_accept;
  logic             hres_nospace;
  logic             vop_valid;
  logic             vop_ok;
  logic             vop_hold;
  logic [SEQ_W-1:0] vop_seq;
  logic             bitmap_busy;
  logic             late_slot;
  logic             lop_valid;
  logic             lres_valid;
  logic             lres_held;
  logic             lres_deliver;

  bnh_rxchk_bitmap #(
      .WINDOW    (WINDOW),
      .PEND_DEPTH(PEND_DEPTH)
  ) u_bitmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .harq        (harq_q),
      .hop_valid   (fh_data || fh_skip),
      .hop_skip    (fh_skip),
      .hop_room    (fh_room),
      .hop_seq     (fh.seq),
      .hres_valid  (hres_valid),
      .hres_skip   (hres_skip),
      .hres_accept (hres_accept),
      .hres_nospace(hres_nospace),
      .vop_valid   (vop_valid),
      .vop_ok      (vop_ok),
      .vop_hold    (vop_hold),
      .vop_seq     (vop_seq),
      .late_slot   (late_slot),
      .lop_ready   (rxc_hqr_verdict_ready),
      .lop_valid   (lop_valid),
      .lop_seq     (hqr_rxc_verdict.seq),
      .lop_deliver (hqr_rxc_verdict.deliver),
      .lres_valid  (lres_valid),
      .lres_held   (lres_held),
      .lres_deliver(lres_deliver),
      .ack_rd_en   (ack_rxc_bm_rd_en),
      .ack_rd_addr (ack_rxc_bm_rd_addr),
      .ack_rd_gnt  (rxc_ack_bm_rd_gnt),
      .ack_rd_data (rxc_ack_bm_rd_data),
      .held_rd_en  (hqr_rxc_held_rd_en),
      .held_rd_addr(hqr_rxc_held_rd_addr),
      .held_rd_gnt (rxc_hqr_held_rd_gnt),
      .held_rd_data(rxc_hqr_held_rd_data),
      .base        (rxc_ack_base),
      .end_seq     (rxc_ack_end),
      .held_end    (rxc_hqr_held_end),
      .busy        (bitmap_busy)
  );

  // HEADER DETAILS WAITING FOR THE CHECK
  logic                      p1_valid;
  logic                      p2_valid;
  rx_frag_t                  p1_frag;
  rx_frag_t                  p2_frag;
  logic     [     SEQ_W-1:0] p1_seq;
  logic     [     SEQ_W-1:0] p2_seq;
  logic     [     PAY_W-1:0] p1_pay;
  logic     [     PAY_W-1:0] p2_pay;
  logic     [     ABS_W-1:0] p1_stream;
  logic     [     ABS_W-1:0] p2_stream;
  logic     [BYTE_CNT_W-1:0] p1_off;  // region offset of payload byte 0
  logic     [BYTE_CNT_W-1:0] p2_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p1_valid <= (fh_data || fh_skip) && !clear;
      p2_valid <= p1_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (fh_valid) begin
      p1_frag <= '{
          cls: fh.cls,
          class_seq: fh.class_seq,
          len_m1: fh.len_m1,
          ffo_valid: fh.ffo_valid,
          ffo: fh.ffo,
          brk: fh.brk
      };
      p1_seq <= fh.seq;
      p1_pay <= {fh_stream, 6'b0} + PAY_W'(fh_off) + PAY_W'(CODE_BLOCK_BYTES);
      p1_stream <= fh_stream;
      p1_off <= fh_off + BYTE_CNT_W'(CODE_BLOCK_BYTES);
    end
    if (p1_valid) begin
      p2_frag   <= p1_frag;
      p2_seq    <= p1_seq;
      p2_pay    <= p1_pay;
      p2_stream <= p1_stream;
      p2_off    <= p1_off;
    end
  end

  // ACCEPTED FRAGMENTS AND SKIPS
  logic desc_valid;
  logic skip_accept;

  assign desc_valid  = hres_valid && !hres_skip && hres_accept && !clear;
  assign skip_accept = hres_valid && hres_skip && hres_accept && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_ror_skip_valid <= 1'b0;
      rxc_ror_skip       <= '0;
    end else begin
      rxc_ror_skip_valid <= skip_accept;
      if (skip_accept) begin
        rxc_ror_skip.cls       <= p2_frag.cls;
        rxc_ror_skip.class_seq <= p2_frag.class_seq;
        rxc_ror_skip.len_m1    <= p2_frag.len_m1;
      end
    end
  end

  // PAYLOAD PATH
  logic data_busy;
  logic frag_void;

  bnh_rxchk_data #(
      .ABS_W     (ABS_W),
      .WIN_DEPTH (WIN_DEPTH),
      .DESC_DEPTH(PEND_DEPTH)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .harq         (bst_all_harq),
      .in_valid     (dec_rxc_valid),
      .in_data      (dec_rxc_data),
      .in_fail      (beat_fail),
      .in_suspect   (dec_rxc_suspect),
      .in_kept      (dec_rxc_kept),
      .in_first     (dec_rxc_first),
      .in_last      (dec_rxc_last),
      .in_abs       (abs_beat),
      .desc_valid   (desc_valid),
      .desc_stream  (p2_stream),
      .desc_pay     (p2_pay),
      .desc_len_m1  (p2_frag.len_m1),
      .desc_frag    (p2_frag),
      .desc_seq     (p2_seq),
      .desc_offset  (p2_off),
      .frag_valid   (rxc_ror_frag_valid),
      .frag         (rxc_ror_frag),
      .frag_void    (frag_void),
      .data_valid   (rxc_ror_data_valid),
      .data         (rxc_ror_data),
      .data_last    (rxc_ror_data_last),
      .verdict_valid(rxc_ror_verdict_valid),
      .verdict_ok   (rxc_ror_verdict_ok),
      .verdict_hold (rxc_ror_verdict_hold),
      .hold_ok      (hold_ok_q),
      .hold_room    (hqr_rxc_hold_room),
      .hold_valid   (rxc_hqr_hold_valid),
      .hold         (rxc_hqr_hold),
      .vop_valid    (vop_valid),
      .vop_ok       (vop_ok),
      .vop_hold     (vop_hold),
      .vop_seq      (vop_seq),
      .busy         (data_busy)
  );

  // FRAGMENT AT A CUT
  // The header check of the fragment at a cut can answer two cycles after the cut is reported,
  // so the report waits three cycles and then reads the answer of the last DATA check. Only a
  // fragment that was not accepted counts here, because an accepted one fails its own verdict.
  logic [2:0] cut_wait;
  logic       data_taken;  // the last DATA fragment checked was accepted
  logic       cut_hdr_fail;
  logic       cut_frag_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_wait   <= '0;
      data_taken <= 1'b0;
    end else if (clear) begin
      cut_wait   <= '0;
      data_taken <= 1'b0;
    end else begin
      cut_wait <= {cut_wait[1:0], cut_valid && cut_data};
      if (hres_valid && !hres_skip) begin
        data_taken <= hres_accept;
      end
    end
  end

  assign cut_hdr_fail  = cut_valid && !cut_data && !clear;
  assign cut_frag_fail = cut_wait[2] && !data_taken && !clear;

  // LATE VERDICTS
  // A verdict is taken when the bitmap's port is free for it and the one before it has left for
  // the reorder store. Verdicts also wait from each burst's done pulse until the planner has copied
  // the ACK and request sections that answer it, so that both are built from one state of the two
  // bitmaps. Otherwise a seq recovered between the two builds reads as neither received nor held,
  // and the peer sends it again.
  // The ready is built from registers, so a verdict is taken from the cycle after it is first
  // offered, and the read grants leave every cycle of that ready to it. A verdict taken in the
  // cycle of a link event is dropped here, as the HARQ receiver drops its queue then.
  logic done_fire;
  logic late_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_hold_q <= 1'b0;
    end else if (clear || !bst_all_harq) begin
      late_hold_q <= 1'b0;
    end else if (done_fire) begin
      late_hold_q <= 1'b1;
    end else if (bst_rxc_sec_taken) begin
      late_hold_q <= 1'b0;
    end
  end

  assign rxc_hqr_verdict_ready = harq_q && verdict_offered && late_slot && !late_hold_q &&
                                 !done_fire && !rxc_ror_late_valid;
  assign lop_valid = hqr_rxc_verdict_valid && rxc_hqr_verdict_ready && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_ror_late_valid <= 1'b0;
      rxc_ror_late       <= '0;
    end else if (clear) begin
      rxc_ror_late_valid <= 1'b0;
    end else if (lop_valid) begin
      rxc_ror_late_valid <= 1'b1;
      rxc_ror_late       <= hqr_rxc_verdict;
    end else if (ror_rxc_late_ready) begin
      rxc_ror_late_valid <= 1'b0;
    end
  end

  // BLOCKS IN FLIGHT TO THE REORDER STORE
  // The store's free count shows a fragment two cycles after its frag event, so
  // the fragment stays counted here until then.
  logic                   sent_valid;
  logic [    CLASS_W-1:0] sent_cls;
  logic [FRAG_BLKS_W-1:0] sent_blocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid  <= 1'b0;
      sent_cls    <= '0;
      sent_blocks <= '0;
    end else begin
      sent_valid <= rxc_ror_frag_valid && !frag_void && !clear;
      if (rxc_ror_frag_valid) begin
        sent_cls    <= rxc_ror_frag.cls;
        sent_blocks <= len_blocks(rxc_ror_frag.len_m1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (clear) begin
      inflight <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        inflight[c] <= inflight[c] +
            ((desc_valid && (32'(p2_frag.cls) == c)) ? BLK_CNT_W'(len_blocks(p2_frag.len_m1)) :
            '0) - ((sent_valid && (32'(sent_cls) == c)) ? BLK_CNT_W'(sent_blocks) : '0);
      end
    end
  end

  // BURST END BOOKKEEPING
  // Each entry also carries the burst's mode and header bits corrected for
  // adaptation, and whether the burst's header was heard before the last
  // link-up, in which case adaptation drops it.
  logic [END_DEPTH-1:0] end_needs;  // a decoded region follows
  logic [END_DEPTH-1:0] end_stale;
  logic [END_DEPTH-1:0] end_decoded;  // the burst header decoded
  logic                 open_ok;  // the last header decided decoded
  logic                 hdr_open;  // a header decided, its end not yet queued
  logic                 open_stale;  // and that header came before the last link-up
  logic [   END_AW-1:0] end_head;
  logic [   END_AW-1:0] end_tail;
  logic [     END_AW:0] end_count;
  logic [          2:0] regions_ended;
  logic                 idle;
  logic                 head_needs;
  logic                 region_end;
  logic [         15:0] burst_frags;
  logic [         15:0] burst_failed;

  assign region_end = dec_rxc_valid && dec_rxc_last;
  assign idle = !parse_busy && !bitmap_busy && !data_busy && !p1_valid && !p2_valid &&
                !rxc_ror_skip_valid && (cut_wait == '0);
  assign head_needs = end_needs[end_head];
  assign done_fire = (end_count != '0) && idle && !rxc_ack_done &&
                     (!head_needs || (regions_ended != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_open   <= 1'b0;
      open_stale <= 1'b0;
      open_ok    <= 1'b0;
    end else begin
      if (hrx_rxc_rx_end) begin
        open_ok <= 1'b0;
      end else if (hrx_rxc_hdr_valid) begin
        open_ok <= hrx_rxc_hdr_ok;
      end
      if (hrx_rxc_rx_end) begin
        hdr_open <= 1'b0;
      end else if (hrx_rxc_hdr_valid) begin
        hdr_open <= 1'b1;
      end
      if (bst_rxc_linkup) begin
        open_stale <= (hdr_open || hrx_rxc_hdr_valid) && !hrx_rxc_rx_end;
      end else if (hrx_rxc_rx_end) begin
        open_stale <= 1'b0;
      end
    end
  end

  fec_mode_e       end_mode[END_DEPTH];
  logic      [5:0] end_bits[END_DEPTH];

  always_ff @(posedge clk) begin
    if (hrx_rxc_rx_end) begin
      end_mode[end_tail] <= hrx_rxc_rx_mode;
      end_bits[end_tail] <= hrx_rxc_rx_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_needs     <= '0;
      end_stale     <= '0;
      end_decoded   <= '0;
      end_head      <= '0;
      end_tail      <= '0;
      end_count     <= '0;
      regions_ended <= '0;
    end else begin
      if (bst_rxc_linkup) begin
        end_stale <= '1;
      end
      if (hrx_rxc_rx_end) begin
        end_needs[end_tail] <= hrx_rxc_rx_region;
        end_stale[end_tail] <= open_stale || bst_rxc_linkup;
        // A header decided in the cycle of the end is that burst's own
        end_decoded[end_tail] <= hrx_rxc_rx_region ||
                                 (hrx_rxc_hdr_valid ? hrx_rxc_hdr_ok : open_ok);
        end_tail <= end_tail + END_AW'(1);
      end
      if (done_fire) begin
        end_head <= end_head + END_AW'(1);
      end
      end_count <= end_count + (END_AW + 1)'(hrx_rxc_rx_end) - (END_AW + 1)'(done_fire);
      regions_ended <= regions_ended + 3'(region_end) -
                       3'(done_fire && head_needs && (regions_ended != '0));
    end
  end

  // END OF THE WAIT FOR IR
  // One pulse for every burst with a decoded header, in burst order. A burst with a region ends
  // the wait when its IR section has passed, which can be before its own end is queued, and
  // then the pulse goes out at once and is set against that end later (ir_paid). A burst without
  // a region ends it once every region before it has.
  logic [END_DEPTH-1:0] irq_region;  // the burst sent a region
  logic [   END_AW-1:0] irq_head;
  logic [   END_AW-1:0] irq_tail;
  logic [     END_AW:0] irq_count;
  logic [          1:0] ir_owed;  // IR sections passed and not yet pulsed
  logic [          1:0] ir_paid;  // pulsed ahead of their burst's end
  logic                 irq_push;
  logic                 irq_pop;
  logic                 ir_pulse;
  logic                 ir_owed_take;
  logic                 ir_paid_take;
  logic                 ir_prepay;

  assign irq_push = hrx_rxc_rx_end &&
                    (hrx_rxc_rx_region || (hrx_rxc_hdr_valid ? hrx_rxc_hdr_ok : open_ok));

  always_comb begin
    irq_pop      = 1'b0;
    ir_pulse     = 1'b0;
    ir_owed_take = 1'b0;
    ir_paid_take = 1'b0;
    ir_prepay    = 1'b0;
    if (irq_count != '0) begin
      if (!irq_region[irq_head]) begin
        irq_pop  = 1'b1;
        ir_pulse = 1'b1;
      end else if (ir_paid != '0) begin
        irq_pop      = 1'b1;
        ir_paid_take = 1'b1;
      end else if (ir_owed != '0) begin
        irq_pop      = 1'b1;
        ir_pulse     = 1'b1;
        ir_owed_take = 1'b1;
      end
    end else if (ir_owed != '0) begin
      ir_pulse     = 1'b1;
      ir_owed_take = 1'b1;
      ir_prepay    = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (irq_push) begin
      irq_region[irq_tail] <= hrx_rxc_rx_region;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_head       <= '0;
      irq_tail       <= '0;
      irq_count      <= '0;
      ir_owed        <= '0;
      ir_paid        <= '0;
      rxc_hqr_ir_end <= 1'b0;
    end else begin
      if (irq_push) begin
        irq_tail <= irq_tail + END_AW'(1);
      end
      if (irq_pop) begin
        irq_head <= irq_head + END_AW'(1);
      end
      irq_count      <= irq_count + (END_AW + 1)'(irq_push) - (END_AW + 1)'(irq_pop);
      ir_owed        <= ir_owed + 2'(ir_section_done) - 2'(ir_owed_take);
      ir_paid        <= ir_paid + 2'(ir_prepay) - 2'(ir_paid_take);
      rxc_hqr_ir_end <= ir_pulse && bst_all_harq;
    end
  end

  // BURST STATISTICS
  logic [2:0] frag_checked;
  logic [2:0] frag_failed;

  assign frag_checked = 3'(vop_valid) + 3'(fh_fail) + 3'(cut_hdr_fail) + 3'(cut_frag_fail);
  assign frag_failed  = 3'(vop_valid && !vop_ok) + 3'(fh_fail) + 3'(cut_hdr_fail) +
                        3'(cut_frag_fail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_frags         <= '0;
      burst_failed        <= '0;
      rxc_ack_done        <= 1'b0;
      rxc_hqr_ack_hdr_ok  <= 1'b0;
      rxc_la_valid        <= 1'b0;
      rxc_la_hdr_ok       <= 1'b0;
      rxc_la_mode         <= MODE_RS223;
      rxc_la_hdr_bits     <= '0;
      rxc_la_frags        <= '0;
      rxc_la_frags_failed <= '0;
    end else begin
      rxc_ack_done <= done_fire;
      rxc_hqr_ack_hdr_ok <= done_fire && end_decoded[end_head] && bst_all_harq;
      rxc_la_valid <= done_fire;
      if (done_fire) begin
        rxc_la_hdr_ok       <= head_needs && !end_stale[end_head] && !bst_rxc_linkup;
        rxc_la_mode         <= end_mode[end_head];
        rxc_la_hdr_bits     <= end_bits[end_head];
        rxc_la_frags        <= head_needs ? burst_frags : '0;
        rxc_la_frags_failed <= head_needs ? burst_failed : '0;
      end
      if (done_fire && head_needs) begin
        burst_frags  <= '0;
        burst_failed <= '0;
      end else begin
        burst_frags  <= burst_frags + 16'(frag_checked);
        burst_failed <= burst_failed + 16'(frag_failed);
      end
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_csr_cnt <= '0;
    end else begin
      rxc_csr_cnt <= '0;
      rxc_csr_cnt[CNT_FHDR_FAIL] <= CNT_INC_W'(fh_fail) + CNT_INC_W'(cut_hdr_fail);
      rxc_csr_cnt[CNT_CRC_FAIL] <= CNT_INC_W'(vop_valid && !vop_ok) + CNT_INC_W'(cut_frag_fail);
      rxc_csr_cnt[CNT_FRAG_RCVD] <= CNT_INC_W'(vop_valid && vop_ok);
      rxc_csr_cnt[CNT_DUP_DROP]   <= CNT_INC_W'(hres_valid && !hres_skip && !hres_accept &&
                                                !hres_nospace);
      rxc_csr_cnt[CNT_RX_NOSPACE] <= CNT_INC_W'(hres_valid && !hres_skip && hres_nospace);
      rxc_csr_cnt[CNT_SKIP_RCVD] <= CNT_INC_W'(hres_valid && hres_skip);
      rxc_csr_cnt[CNT_FRAG_HELD] <= CNT_INC_W'(rxc_ror_verdict_hold);
      rxc_csr_cnt[CNT_HELD_RECOVERED] <= CNT_INC_W'(lres_valid && lres_held && lres_deliver);
      rxc_csr_cnt[CNT_HELD_RELEASED] <= CNT_INC_W'(lres_valid && lres_held && !lres_deliver);
    end
  end

endmodule
