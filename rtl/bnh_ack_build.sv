// Our ACK section: bitmap scan into BITMAP and RANGES bodies, form choice and CRC-32.
module bnh_ack_build
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW      = 8192,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic restart,  // link-up or link-down: base = end = 0
    input logic burst_end,  // a burst heard has ended, its start follows
    input logic start,
    input logic hold,  // the section is being sent

    input logic [          SEQ_W-1:0]                base,
    input logic [          SEQ_W-1:0]                end_seq,
    input logic [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] freed,
    input logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] caps,

    // Receive bitmap, a read held until granted
    output logic        bm_rd_en,
    output logic [ 7:0] bm_rd_addr,  // receive bitmap ring of two windows
    input  logic        bm_rd_gnt,
    input  logic [63:0] bm_rd_data,

    // Section buffer
    output logic              sec_valid,
    output logic              sec_current,  // built after the last burst end
    output logic [      15:0] sec_len,
    input  logic              sec_rd_en,
    input  logic [       4:0] sec_rd_addr,
    output logic [BEAT_W-1:0] sec_rd_data,

    output logic built
);

  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned CHUNK_W = WIN_W - 5;  // chunk index, 0 to WORDS
  localparam int unsigned HEAD_W = ACK_HEAD_BYTES * 8;
  localparam int unsigned BODY0_W = BEAT_W - HEAD_W;  // body part of beat 0
  localparam int unsigned SEC_AW = 5;
  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned CQ_AW = $clog2(CQ_DEPTH);
  localparam int unsigned HEAD_LANES = ACK_HEAD_BYTES / 8;

  typedef enum logic [2:0] {
    PH_READY = 3'd0,
    PH_SCAN  = 3'd1,
    PH_HEAD  = 3'd2,
    PH_CRC   = 3'd3,
    PH_FRESH = 3'd4
  } phase_e;

  function automatic logic [HEAD_W-1:0] make_head(
      logic [SEQ_W-1:0] head_base, logic [SEQ_W-1:0] head_end, ack_form_e head_form,
      logic [15:0] body_len, logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] head_freed,
      logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] head_caps);
    logic [HEAD_W-1:0] head;
    head = '0;
    head[15:0] = head_base;
    head[31:16] = head_end;
    head[39:32] = head_form;
    head[63:48] = body_len;
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      if (c < NUM_CLASSES) begin
        head[64+32*c+:32]  = 32'(head_freed[c]);
        head[192+32*c+:32] = 32'(head_caps[c]);
      end
    end
    return head;
  endfunction

  // SNAPSHOT
  phase_e                                         phase;
  logic                                           start_pend;
  logic                                           by_start;  // build asked for, not a restart
  logic      [          SEQ_W-1:0]                snap_base;
  logic      [          SEQ_W-1:0]                snap_end;
  logic      [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] snap_freed;
  logic      [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] snap_caps;
  logic      [                5:0]                span_tail;  // seqs in the last chunk, 0 for 64
  logic      [        CHUNK_W-1:0]                chunks;  // 64-seq chunks of the span
  logic      [        CHUNK_W-1:0]                words_used;  // bitmap words touched
  logic      [          CHUNK_W:0]                limit;  // BITMAP body in four-byte words
  logic      [          SEQ_W-1:0]                span;
  ack_form_e                                      form;
  logic      [               15:0]                body_len;
  logic                                           begin_build;
  logic                                           scan_done;
  logic                                           use_ranges;
  logic      [               15:0]                ranges_bytes;

  assign span = end_seq - base;

  // A section on offer is kept until the burst reading it has taken it
  assign begin_build = (start || start_pend) &&
                       (((phase == PH_READY) && !hold) || (phase == PH_FRESH)) && !restart;

  // ENDS WAITING FOR THEIR START
  // Every burst end is followed by exactly one start, in order, so the section is current only
  // once no end waits and no start is pending
  logic [2:0] ends_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_open <= '0;
    end else begin
      ends_open <= ends_open + 3'(burst_end) - 3'(start);
    end
  end

  // SCAN READS
  // A read that loses the bitmap port to the receive side is asked again in
  // the next cycle, and the scan steps only once it is granted.
  logic [CHUNK_W-1:0] rd_step;
  logic               rd_want;
  logic               rd_issue;
  logic [  WORD_AW:0] rd_word;  // word of the two-window ring
  logic               q_valid;
  logic               q_read;
  logic [CHUNK_W-1:0] q_step;
  logic [    CQ_AW:0] cq_count;
  logic               cq_pop;

  assign rd_want = (phase == PH_SCAN) && (rd_step <= chunks) &&
                   ((cq_count + (CQ_AW + 1)'(q_valid)) < (CQ_AW + 1)'(CQ_DEPTH));
  assign bm_rd_en = rd_want && (rd_step < words_used);
  assign rd_issue = rd_want && (!bm_rd_en || bm_rd_gnt);
  assign rd_word = snap_base[WIN_W:6] + (WORD_AW + 1)'(rd_step);
  assign bm_rd_addr = 8'(rd_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_step <= '0;
      q_valid <= 1'b0;
      q_read  <= 1'b0;
      q_step  <= '0;
    end else begin
      if (begin_build) begin
        rd_step <= '0;
      end else if (rd_issue) begin
        rd_step <= rd_step + CHUNK_W'(1);
      end
      q_valid <= rd_issue && !restart;
      q_read  <= bm_rd_en && bm_rd_gnt;
      q_step  <= rd_step;
    end
  end

  // CHUNKS RELATIVE TO BASE
  logic [       63:0] q_word;
  logic [       63:0] prev_word;
  logic [      127:0] pair;
  logic [       63:0] chunk_bits;
  logic [CHUNK_W-1:0] chunk_index;
  logic               chunk_last;
  logic [       63:0] tail_mask;
  logic [        5:0] final_bit;

  assign q_word = q_read ? bm_rd_data : '0;
  assign pair = {q_word, prev_word};
  assign chunk_index = q_step - CHUNK_W'(1);
  assign chunk_last = (chunk_index == chunks - CHUNK_W'(1));
  assign final_bit = span_tail - 6'd1;
  assign tail_mask = (span_tail != 6'd0) ? ((64'd1 << span_tail) - 64'd1) : '1;

  // The last seq before end is resolved by definition, which also closes the last run
  always_comb begin
    chunk_bits = 64'(pair >> snap_base[5:0]) & (chunk_last ? tail_mask : '1);
    if (chunk_last) begin
      chunk_bits[final_bit] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (q_valid) begin
      prev_word <= q_word;
    end
  end

  // CHUNK QUEUE
  logic [CQ_DEPTH-1:0][64:0] cq_data;
  logic [   CQ_AW-1:0]       cq_head;
  logic [   CQ_AW-1:0]       cq_tail;
  logic                      cq_push;

  assign cq_push = q_valid && (q_step != '0) && (phase == PH_SCAN);

  always_ff @(posedge clk) begin
    if (cq_push) begin
      cq_data[cq_tail] <= {chunk_last, chunk_bits};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_head  <= '0;
      cq_tail  <= '0;
      cq_count <= '0;
    end else if (begin_build || restart) begin
      cq_head  <= '0;
      cq_tail  <= '0;
      cq_count <= '0;
    end else begin
      if (cq_push) begin
        cq_tail <= cq_tail + CQ_AW'(1);
      end
      if (cq_pop) begin
        cq_head <= cq_head + CQ_AW'(1);
      end
      cq_count <= cq_count + (CQ_AW + 1)'(cq_push) - (CQ_AW + 1)'(cq_pop);
    end
  end

  // BITMAP BODY, EIGHT BYTES A CHUNK FROM SECTION BYTE 40
  logic                     ranges_ready;
  logic [       63:0]       x_bits;
  logic                     x_last;
  logic [CHUNK_W-1:0]       x_index;
  logic [CHUNK_W+2:0]       x_slot;
  logic [ SEC_AW-1:0]       x_beat;
  logic                     x_beat_end;
  logic [        7:0][63:0] bm_acc;
  logic [        7:0][63:0] bm_beat;
  logic [BODY0_W-1:0]       bm_beat0;
  logic                     bm_wr_en;

  assign cq_pop = (cq_count != '0) && ranges_ready && (phase == PH_SCAN);
  assign {x_last, x_bits} = cq_data[cq_head];
  assign x_slot = (CHUNK_W + 3)'(x_index) + (CHUNK_W + 3)'(HEAD_LANES);
  assign x_beat = SEC_AW'(x_slot[CHUNK_W+2:3]);
  assign x_beat_end = (x_slot[2:0] == 3'd7) || x_last;

  always_comb begin
    bm_beat = bm_acc;
    bm_beat[x_slot[2:0]] = x_bits;
  end

  assign bm_wr_en = cq_pop && x_beat_end && (x_beat != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_index  <= '0;
      bm_acc   <= '0;
      bm_beat0 <= '0;
    end else if (begin_build) begin
      x_index  <= '0;
      bm_acc   <= '0;
      bm_beat0 <= '0;
    end else if (cq_pop) begin
      x_index <= x_index + CHUNK_W'(1);
      if (x_beat_end) begin
        bm_acc <= '0;
        if (x_beat == '0) begin
          bm_beat0 <= bm_beat[7:HEAD_LANES];
        end
      end else begin
        bm_acc <= bm_beat;
      end
    end
  end

  // BITMAP CRC, KEPT IN STEP WITH THE BODY
  logic [HEAD_W-1:0] bitmap_head;
  logic [      15:0] bitmap_bytes;
  logic [      31:0] bitmap_crc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              bitmap_crc_valid;  // the last beat is in long before the scan ends
  /* verilator lint_on UNUSEDSIGNAL */

  assign bitmap_head = make_head(
      snap_base, snap_end, ACK_BITMAP, 16'(limit) << 2, snap_freed, snap_caps
  );
  assign bitmap_bytes = 16'(ACK_HEAD_BYTES) + (16'(limit) << 2);

  bnh_crc32 u_crc_bitmap (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cq_pop && x_beat_end),
      .in_first (x_beat == '0),
      .in_last  (x_last),
      .in_data  ((x_beat == '0) ? {bm_beat[7:HEAD_LANES], bitmap_head} : BEAT_W'(bm_beat)),
      .in_bytes (x_last ? 7'(bitmap_bytes - {5'b0, x_beat, 6'b000000}) : 7'd64),
      .out_valid(bitmap_crc_valid),
      .out_crc  (bitmap_crc)
  );

  // RANGES BODY
  logic               rg_wr_en;
  logic [ SEC_AW-1:0] rg_wr_addr;
  logic [ BEAT_W-1:0] rg_wr_data;
  logic [BODY0_W-1:0] rg_beat0;

  bnh_ack_ranges #(
      .CHUNK_W(CHUNK_W)
  ) u_ranges (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (begin_build || restart),
      .in_valid  (cq_pop),
      .in_ready  (ranges_ready),
      .in_bits   (x_bits),
      .in_span   (x_last ? tail_mask : '1),
      .in_last   (x_last),
      .in_index  (x_index),
      .limit     (limit),
      .wr_en     (rg_wr_en),
      .wr_addr   (rg_wr_addr),
      .wr_data   (rg_wr_data),
      .beat0     (rg_beat0),
      .done      (scan_done),
      .shorter   (use_ranges),
      .body_bytes(ranges_bytes)
  );

  // SECTION BUFFERS
  logic              sec_ram_rd_en;
  logic [SEC_AW-1:0] sec_ram_rd_addr;
  logic [BEAT_W-1:0] bm_rd_beat;
  logic [BEAT_W-1:0] rg_rd_beat;

  bnh_ram_1r1w #(
      .DEPTH(ACK_SEC_BEATS_MAX),
      .WIDTH(BEAT_W)
  ) u_bitmap_body (
      .clk    (clk),
      .wr_en  (bm_wr_en),
      .wr_addr(x_beat),
      .wr_data(BEAT_W'(bm_beat)),
      .rd_en  (sec_ram_rd_en),
      .rd_addr(sec_ram_rd_addr),
      .rd_data(bm_rd_beat)
  );

  bnh_ram_1r1w #(
      .DEPTH(ACK_SEC_BEATS_MAX),
      .WIDTH(BEAT_W)
  ) u_ranges_body (
      .clk    (clk),
      .wr_en  (rg_wr_en),
      .wr_addr(rg_wr_addr),
      .wr_data(rg_wr_data),
      .rd_en  (sec_ram_rd_en),
      .rd_addr(sec_ram_rd_addr),
      .rd_data(rg_rd_beat)
  );

  // HEAD AND CRC OF ALL AND RANGES SECTIONS
  logic [ HEAD_W-1:0] head_next;
  logic [ HEAD_W-1:0] head_hold;
  logic [ HEAD_W-1:0] head_q;
  logic [       31:0] crc_q;
  logic [       15:0] sec_bytes;  // head and body, where the CRC goes
  logic [BODY0_W-1:0] body0;
  logic [ BEAT_W-1:0] beat0;
  logic [ SEC_AW-1:0] crc_step;
  logic [ SEC_AW-1:0] crc_beats;
  logic               crc_in_valid;
  logic               crc_in_first;
  logic               crc_in_last;
  logic [ BEAT_W-1:0] crc_in_data;
  logic [        6:0] crc_in_bytes;
  logic               crc_out_valid;
  logic [       31:0] crc_out;
  logic               fresh_valid;
  logic               all_live;

  // ALL sections follow the freed counts and capacities as they change
  assign all_live = ((phase == PH_READY) || (phase == PH_FRESH)) && (form == ACK_ALL);
  assign head_next = (form == ACK_ALL) ? make_head(
      snap_base, snap_end, ACK_ALL, 16'd0, freed, caps
  ) : make_head(
      snap_base, snap_end, form, body_len, snap_freed, snap_caps
  );
  assign sec_bytes = 16'(ACK_HEAD_BYTES) + body_len;
  assign crc_beats = SEC_AW'((sec_bytes + 16'd63) >> 6);
  assign body0 = (form == ACK_RANGES) ? rg_beat0 : ((form == ACK_BITMAP) ? bm_beat0 : '0);
  assign beat0 = {body0, head_q};

  always_comb begin
    crc_in_valid = 1'b0;
    crc_in_first = 1'b0;
    crc_in_last  = 1'b0;
    crc_in_data  = '0;
    crc_in_bytes = 7'd64;
    if (all_live) begin
      crc_in_valid = 1'b1;
      crc_in_first = 1'b1;
      crc_in_last  = 1'b1;
      crc_in_data  = BEAT_W'(head_next);
      crc_in_bytes = 7'(ACK_HEAD_BYTES);
    end else if ((phase == PH_CRC) && (crc_step < crc_beats)) begin
      crc_in_valid = 1'b1;
      crc_in_first = crc_step == '0;
      crc_in_last  = crc_step == (crc_beats - SEC_AW'(1));
      crc_in_data  = (crc_step == '0) ? beat0 : rg_rd_beat;
      if (crc_in_last) begin
        crc_in_bytes = 7'(sec_bytes - {5'b0, crc_step, 6'b000000});
      end
    end
  end

  bnh_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_first (crc_in_first),
      .in_last  (crc_in_last),
      .in_data  (crc_in_data),
      .in_bytes (crc_in_bytes),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // PHASES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= PH_FRESH;
      start_pend  <= 1'b0;
      by_start    <= 1'b0;
      snap_base   <= '0;
      snap_end    <= '0;
      snap_freed  <= '0;
      snap_caps   <= '0;
      span_tail   <= '0;
      chunks      <= '0;
      words_used  <= '0;
      limit       <= '0;
      form        <= ACK_ALL;
      body_len    <= '0;
      crc_step    <= '0;
      head_hold   <= '0;
      head_q      <= '0;
      crc_q       <= '0;
      fresh_valid <= 1'b0;
      built       <= 1'b0;
    end else begin
      built <= 1'b0;
      if (start && !begin_build) begin
        start_pend <= 1'b1;
      end else if (begin_build) begin
        start_pend <= 1'b0;
      end
      if (restart) begin
        phase       <= PH_FRESH;
        start_pend  <= 1'b0;
        by_start    <= 1'b0;
        snap_base   <= '0;
        snap_end    <= '0;
        form        <= ACK_ALL;
        body_len    <= '0;
        fresh_valid <= 1'b0;
      end else if (begin_build) begin
        by_start    <= 1'b1;
        snap_base   <= base;
        snap_end    <= end_seq;
        snap_freed  <= freed;
        snap_caps   <= caps;
        span_tail   <= span[5:0];
        chunks      <= CHUNK_W'((span + 16'd63) >> 6);
        words_used  <= CHUNK_W'((span + 16'(base[5:0]) + 16'd63) >> 6);
        limit       <= (CHUNK_W + 1)'((span + 16'd31) >> 5);
        form        <= (span == '0) ? ACK_ALL : ACK_BITMAP;
        body_len    <= '0;
        fresh_valid <= 1'b0;
        phase       <= (span == '0) ? PH_FRESH : PH_SCAN;
      end else begin
        case (phase)
          PH_FRESH: begin
            // ALL head and its CRC settle in two cycles
            fresh_valid <= 1'b1;
            if (fresh_valid) begin
              phase <= PH_READY;
              built <= by_start;
            end
          end
          PH_SCAN: begin
            if (scan_done) begin
              phase    <= PH_HEAD;
              form     <= use_ranges ? ACK_RANGES : ACK_BITMAP;
              body_len <= use_ranges ? ranges_bytes : (16'(limit) << 2);
            end
          end
          PH_HEAD: begin
            head_q   <= head_next;
            crc_step <= '0;
            if (form == ACK_BITMAP) begin
              crc_q <= bitmap_crc;
              phase <= PH_READY;
              built <= 1'b1;
            end else begin
              phase <= PH_CRC;
            end
          end
          PH_CRC: begin
            if (crc_step < crc_beats) begin
              crc_step <= crc_step + SEC_AW'(1);
            end
            if (crc_out_valid) begin
              crc_q <= crc_out;
              phase <= PH_READY;
              built <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
      if (all_live) begin
        head_hold <= head_next;
        head_q    <= head_hold;
        crc_q     <= crc_out;
      end
    end
  end

  // SECTION READS
  logic              rd_q;
  logic [SEC_AW-1:0] rd_addr_q;
  logic [BEAT_W-1:0] rd_beat;
  logic [       3:0] crc_word;

  assign sec_ram_rd_en   = (phase == PH_CRC) || sec_rd_en;
  assign sec_ram_rd_addr = (phase == PH_CRC) ? (crc_step + SEC_AW'(1)) : sec_rd_addr;
  assign crc_word        = sec_bytes[5:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q      <= 1'b0;
      rd_addr_q <= '0;
    end else begin
      rd_q      <= sec_rd_en;
      rd_addr_q <= sec_rd_addr;
    end
  end

  always_comb begin
    if (rd_addr_q == '0) begin
      rd_beat = beat0;
    end else begin
      rd_beat = (form == ACK_RANGES) ? rg_rd_beat : bm_rd_beat;
    end
    if (!rd_q || (rd_addr_q > SEC_AW'(sec_bytes[15:6]))) begin
      rd_beat = '0;
    end else if (rd_addr_q == SEC_AW'(sec_bytes[15:6])) begin
      for (int w = 0; w < BEAT_BYTES / 4; w++) begin
        if (w == 32'(crc_word)) begin
          rd_beat[32*w+:32] = crc_q;
        end else if (w > 32'(crc_word)) begin
          rd_beat[32*w+:32] = '0;
        end
      end
    end
  end

  assign sec_rd_data = rd_beat;
  assign sec_valid   = (phase == PH_READY);
  assign sec_current = (phase == PH_READY) && !start_pend && (ends_open == '0);
  assign sec_len     = sec_bytes + 16'(CRC32_BYTES);

endmodule
