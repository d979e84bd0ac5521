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
    input  logic        pbm_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 6:0] pbm_rd_addr,  // upper bits zero in smaller builds
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [63:0] pbm_rd_data
);

  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned SEC_AW = 5;
  localparam int unsigned SEC_MAX = ACK_HEAD_BYTES + WINDOW / 8 + CRC32_BYTES;
  localparam int unsigned HEAD_W = ACK_HEAD_BYTES * 8;
  localparam int unsigned Q_W = 18;  // seq offsets from the base word

  typedef enum logic [1:0] {
    EX_IDLE   = 2'd0,
    EX_LOAD   = 2'd1,  // section beat being read
    EX_BITMAP = 2'd2,
    EX_RANGES = 2'd3
  } expand_e;

  // CAPTURE
  logic              cap_active;
  logic [      15:0] cap_len;
  logic              cap_len_ok;
  logic [SEC_AW-1:0] cap_beat;
  logic [SEC_AW-1:0] cap_last_beat;
  logic [SEC_AW-1:0] cap_crc_beat;
  logic [SEC_AW-1:0] cap_trailer_beat;
  logic              cap_start;
  logic              cap_take;
  logic              cap_cut;
  logic [SEC_AW-1:0] take_beat;
  logic [      15:0] start_len;
  logic              cap_len_ok_now;
  logic [SEC_AW-1:0] last_beat_now;
  logic [      15:0] len_now;

  assign start_len = region_hdr.ack_len;
  assign cap_start = in_valid && in_first;
  assign take_beat = in_first ? '0 : cap_beat;
  assign cap_take = in_valid && (cap_start || cap_active) && cap_len_ok_now &&
                    (take_beat <= last_beat_now);
  assign cap_cut = in_valid && in_last && (take_beat < last_beat_now);

  assign len_now = in_first ? start_len : cap_len;
  assign cap_len_ok_now = in_first ?
      ((start_len >= 16'(ACK_HEAD_BYTES + CRC32_BYTES)) && (start_len[1:0] == 2'b00) &&
       (start_len <= 16'(SEC_MAX))) : cap_len_ok;
  assign last_beat_now = SEC_AW'((len_now - 16'd1) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_active       <= 1'b0;
      cap_len          <= '0;
      cap_len_ok       <= 1'b0;
      cap_beat         <= '0;
      cap_last_beat    <= '0;
      cap_crc_beat     <= '0;
      cap_trailer_beat <= '0;
    end else begin
      if (cap_start) begin
        cap_active       <= cap_len_ok_now && !in_last && (last_beat_now != '0);
        cap_len          <= start_len;
        cap_len_ok       <= cap_len_ok_now;
        cap_last_beat    <= last_beat_now;
        cap_crc_beat     <= SEC_AW'((start_len - 16'd5) >> 6);
        cap_trailer_beat <= SEC_AW'((start_len - 16'd4) >> 6);
      end else if (cap_active && in_valid && ((cap_beat == cap_last_beat) || in_last)) begin
        cap_active <= 1'b0;
      end
      if (in_valid) begin
        cap_beat <= take_beat + SEC_AW'(1);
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
  logic                         st_valid;
  logic                         st_first;
  logic                         st_end;  // last section beat or cut off
  logic                         st_cut;
  logic        [    SEC_AW-1:0] st_beat;
  logic        [    BEAT_W-1:0] st_data;
  logic        [BEAT_BYTES-1:0] st_fail;
  logic                         st_bad_len;
  burst_type_e                  st_type;
  logic        [   EPOCH_W-1:0] st_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid   <= 1'b0;
      st_end     <= 1'b0;
      st_cut     <= 1'b0;
      st_bad_len <= 1'b0;
      st_type    <= BURST_DATA;
      st_epoch   <= '0;
    end else begin
      st_valid   <= cap_take;
      st_end     <= cap_take && ((take_beat == last_beat_now) || cap_cut);
      st_cut     <= cap_take && cap_cut;
      st_bad_len <= cap_start && !cap_len_ok_now;
      if (cap_take || cap_start) begin
        st_type  <= sec_type_now;
        st_epoch <= sec_epoch_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cap_take) begin
      st_first <= take_beat == '0;
      st_beat  <= take_beat;
      st_data  <= in_data;
      st_fail  <= in_fail;
    end
  end

  // SECTION BUFFER
  logic              buf_rd_en;
  logic [SEC_AW-1:0] buf_rd_addr;
  logic [BEAT_W-1:0] buf_rd_data;

  bnh_ram_1r1w #(
      .DEPTH(ACK_SEC_BEATS_MAX),
      .WIDTH(BEAT_W)
  ) u_section (
      .clk    (clk),
      .wr_en  (st_valid),
      .wr_addr(st_beat),
      .wr_data(st_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // CRC, FAILED BYTES AND TRAILER
  logic                  crc_in_valid;
  logic [           6:0] crc_in_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  crc_out_valid;  // the check waits for the last section beat instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          31:0] crc_out;
  logic [          15:0] beat_start;
  logic [           6:0] crc_bytes_left;
  logic [          15:0] sec_bytes_left;
  logic [BEAT_BYTES-1:0] sec_mask;
  logic                  any_fail;
  logic [          31:0] trailer;
  logic [    HEAD_W-1:0] head;

  assign beat_start = {5'b0, st_beat, 6'b000000};
  assign crc_bytes_left = 7'(cap_len - 16'(CRC32_BYTES) - beat_start);
  assign sec_bytes_left = cap_len - beat_start;
  assign crc_in_valid = st_valid && (st_beat <= cap_crc_beat);
  assign crc_in_bytes = (st_beat == cap_crc_beat) ? crc_bytes_left : 7'd64;
  assign sec_mask = (sec_bytes_left >= 16'd64) ? '1 :
                    ((BEAT_BYTES'(1) << sec_bytes_left[5:0]) - BEAT_BYTES'(1));

  bnh_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_first (st_first),
      .in_last  (st_beat == cap_crc_beat),
      .in_data  (st_data),
      .in_bytes (crc_in_bytes),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_fail <= 1'b0;
      trailer  <= '0;
      head     <= '0;
    end else if (st_valid) begin
      any_fail <= (!st_first && any_fail) || |(st_fail & sec_mask);
      if (st_beat == cap_trailer_beat) begin
        trailer <= 32'(st_data >> {cap_len[5:2] - 4'd1, 5'b00000});
      end
      if (st_first) begin
        head <= st_data[HEAD_W-1:0];
      end
    end
  end

  // CHECK
  logic                      fin_valid;
  logic                      fin_cut;
  logic                      fin_bad_len;
  burst_type_e               fin_type;
  logic        [EPOCH_W-1:0] fin_epoch;
  logic        [  SEQ_W-1:0] head_base;
  logic        [  SEQ_W-1:0] head_end;
  logic        [        7:0] head_form;
  logic        [        7:0] head_zero;
  logic        [       15:0] head_body;
  logic        [  SEQ_W-1:0] head_span;
  logic                      form_ok;
  logic                      section_ok;
  logic                      want_update;
  logic                      want_all;
  logic                      want_expand;

  assign head_base = head[15:0];
  assign head_end  = head[31:16];
  assign head_form = head[39:32];
  assign head_zero = head[47:40];
  assign head_body = head[63:48];
  assign head_span = head_end - head_base;

  always_comb begin
    case (head_form)
      ACK_ALL: form_ok = (head_body == '0) && (head_span == '0);
      ACK_BITMAP:
      form_ok = (head_span != '0) && (head_span <= SEQ_W'(WINDOW)) &&
                            (head_body == (((head_span + 16'd31) >> 5) << 2));
      ACK_RANGES: form_ok = (head_span != '0) && (head_span <= SEQ_W'(WINDOW)) && (head_body != '0);
      default: form_ok = 1'b0;
    endcase
  end

  assign section_ok = !fin_cut && !any_fail && (crc_out == trailer) && (head_zero == '0) &&
                      (head_body == cap_len - 16'(ACK_HEAD_BYTES + CRC32_BYTES)) && form_ok;
  assign want_update = section_ok && linked && (fin_epoch == epoch) &&
                       ((fin_type == BURST_DATA) || (fin_type == BURST_ACK_REQ));
  assign want_all = want_update && (head_form == ACK_ALL);
  assign want_expand = want_update && (head_form != ACK_ALL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid   <= 1'b0;
      fin_cut     <= 1'b0;
      fin_bad_len <= 1'b0;
      fin_type    <= BURST_DATA;
      fin_epoch   <= '0;
    end else begin
      fin_valid   <= st_valid && st_end;
      fin_cut     <= st_cut;
      fin_bad_len <= st_bad_len;
      if ((st_valid && st_end) || st_bad_len) begin
        fin_type  <= st_type;
        fin_epoch <= st_epoch;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_done  <= 1'b0;
      peer_ok    <= 1'b0;
      peer_type  <= BURST_DATA;
      peer_epoch <= '0;
      peer_freed <= '0;
      peer_caps  <= '0;
    end else begin
      peer_done <= fin_valid || fin_bad_len;
      if (fin_valid || fin_bad_len) begin
        peer_ok    <= fin_valid && section_ok;
        peer_type  <= fin_type;
        peer_epoch <= fin_epoch;
        for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
          peer_freed[c] <= (c < NUM_CLASSES) ? head[64+32*c+:CREDIT_W] : '0;
          peer_caps[c]  <= (c < NUM_CLASSES) ? head[192+32*c+:BLK_CNT_W] : '0;
        end
      end
    end
  end

  // EXPANSION
  expand_e               ex_state;
  logic                  ex_ranges;
  logic    [  SEQ_W-1:0] ex_base;
  logic    [  SEQ_W-1:0] ex_end;
  logic    [        5:0] ex_off;
  logic    [    Q_W-1:0] ex_span_end;  // base offset plus span
  logic    [  WIN_W-6:0] ex_words;
  logic    [  WIN_W-6:0] ex_word;
  logic    [       15:0] ex_ranges_total;
  logic    [ SEC_AW-1:0] ex_loaded_beat;
  logic                  ex_loaded;
  logic                  ex_ready;
  logic    [ BEAT_W-1:0] ex_beat;
  logic    [       63:0] ex_prev_chunk;
  logic    [ SEC_AW-1:0] ex_need_beat;
  logic    [    Q_W-1:0] word_lo;
  logic    [       63:0] span_bits;
  logic    [        2:0] chunk_pos;
  logic    [       63:0] chunk;
  logic    [       63:0] chunk_word;
  logic                  beat_here;
  logic                  pbm_wr_en;
  logic    [WORD_AW-1:0] pbm_wr_addr;
  logic    [       63:0] pbm_wr_data;
  logic                  ex_finish;
  logic                  ex_start;

  function automatic logic [63:0] upto(logic [Q_W-1:0] value, logic [Q_W-1:0] low);
    logic [Q_W-1:0] rel;
    if (value <= low) begin
      return '0;
    end
    rel = value - low;
    return (rel >= Q_W'(64)) ? '1 : ((64'd1 << rel[5:0]) - 64'd1);
  endfunction

  // Bits of word ex_word below a bound, by comparing word indices only
  function automatic logic [63:0] below_in_word(logic [Q_W-1:0] value, logic [WIN_W-6:0] word);
    if (value[Q_W-1:6] > (Q_W - 6)'(word)) begin
      return '1;
    end else if (value[Q_W-1:6] == (Q_W - 6)'(word)) begin
      return (64'd1 << value[5:0]) - 64'd1;
    end else begin
      return '0;
    end
  endfunction

  assign ex_start = fin_valid && want_expand && !cap_start;
  assign word_lo = Q_W'({ex_word, 6'b000000});
  assign beat_here = ex_loaded && (ex_loaded_beat == ex_need_beat);
  assign ex_beat = buf_rd_data;
  assign span_bits = upto(ex_span_end, word_lo) & ~upto(Q_W'(ex_off), word_lo);

  // Bitmap body chunk k sits at section byte 40 + 8k
  assign chunk_pos = 3'(ex_word) + 3'(ACK_HEAD_BYTES / 8);
  assign chunk = ex_beat[64*chunk_pos+:64];
  assign chunk_word = (ex_off == '0) ? chunk :
                      ((chunk << ex_off) | (ex_prev_chunk >> (7'd64 - 7'(ex_off))));
  assign ex_need_beat = SEC_AW'((32'(ex_word) + ACK_HEAD_BYTES / 8) >> 3);
  assign ex_ready = (ex_state == EX_BITMAP) && beat_here;

  // RANGES PREFETCH
  // Range r sits at section byte 40 + 4r. Each beat's ranges are turned into
  // bounds from the base word and checked for order as the beat is read, and two
  // beats are kept ready so that the expansion takes one beat or one word a cycle.
  localparam int unsigned LANES = BEAT_BYTES / ACK_RANGE_BYTES;
  localparam int unsigned HEAD_LANES = ACK_HEAD_BYTES / ACK_RANGE_BYTES;

  typedef struct packed {
    logic [LANES-1:0]          valid;
    logic [LANES-1:0][Q_W-1:0] lo;
    logic [LANES-1:0][Q_W-1:0] hi;
    logic [Q_W-1:0]            last_hi;  // end of the beat's last range
    logic                      bad;      // a range empty, out of order or past end
  } range_beat_t;

  range_beat_t [       1:0] rq_data;
  logic                     rq_head;
  logic                     rq_tail;
  logic        [       1:0] rq_count;
  logic                     rq_push;
  logic                     rq_pop;
  range_beat_t              rq_in;
  range_beat_t              rq_cur;
  logic        [SEC_AW-1:0] rg_rd_beat;  // next beat to read
  logic        [SEC_AW-1:0] rg_last_beat;
  logic        [SEC_AW-1:0] rg_in_beat;
  logic        [SEC_AW-1:0] rg_popped;  // beats taken
  logic                     rg_issue;
  logic                     rg_inflight;
  logic        [   Q_W-1:0] rg_prev_hi;  // end of the last range pushed
  logic                     rg_more;  // beats not yet taken
  logic                     rg_take;
  logic                     rg_write;
  logic        [      63:0] rg_missing;
  logic        [      63:0] rg_acc;
  logic                     rg_bad;

  assign rg_more = rg_popped <= rg_last_beat;
  assign rg_issue = (ex_state == EX_RANGES) && (rg_rd_beat <= rg_last_beat) &&
                    ((3'(rq_count) + 3'(rg_inflight) - 3'(rq_pop)) < 3'd2);

  always_comb begin
    logic [Q_W-1:0] prev;
    logic [15:0]    index;
    rq_in = '0;
    prev  = rg_prev_hi;
    for (int i = 0; i < LANES; i++) begin
      index = 16'({rg_in_beat, 4'b0000}) + 16'(i) - 16'(HEAD_LANES);
      rq_in.valid[i] = ((32'(rg_in_beat) > 0) || (i >= HEAD_LANES)) && (index < ex_ranges_total);
      rq_in.lo[i] = Q_W'(ex_beat[32*i+:16]) + Q_W'(ex_off);
      rq_in.hi[i] = rq_in.lo[i] + Q_W'(ex_beat[32*i+16+:16]);
      if (rq_in.valid[i]) begin
        rq_in.bad = rq_in.bad || (rq_in.lo[i] < prev) || (ex_beat[32*i+16+:16] == '0) ||
                    (rq_in.hi[i] > ex_span_end);
        prev = rq_in.hi[i];
      end
    end
    rq_in.last_hi = prev;
  end

  assign rq_push = rg_inflight;
  assign rq_cur  = rq_data[rq_head];

  always_comb begin
    rg_missing = '0;
    for (int i = 0; i < LANES; i++) begin
      if (rq_cur.valid[i]) begin
        rg_missing = rg_missing |
            (below_in_word(rq_cur.hi[i], ex_word) & ~below_in_word(rq_cur.lo[i], ex_word));
      end
    end
  end

  // Take the head beat while its ranges end in this word, else write the word
  assign rg_take  = (ex_state == EX_RANGES) && (rq_count != '0) &&
                    (rq_cur.last_hi <= (word_lo + Q_W'(64)));
  assign rg_write = (ex_state == EX_RANGES) && !rg_take && ((rq_count != '0) || !rg_more);
  assign rq_pop = rg_take;

  always_ff @(posedge clk) begin
    if (rq_push) begin
      rq_data[rq_tail] <= rq_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head      <= 1'b0;
      rq_tail      <= 1'b0;
      rq_count     <= '0;
      rg_rd_beat   <= '0;
      rg_last_beat <= '0;
      rg_in_beat   <= '0;
      rg_popped    <= '0;
      rg_inflight  <= 1'b0;
      rg_prev_hi   <= '0;
      rg_acc       <= '0;
      rg_bad       <= 1'b0;
    end else if (ex_start || cap_start) begin
      rq_head      <= 1'b0;
      rq_tail      <= 1'b0;
      rq_count     <= '0;
      rg_rd_beat   <= '0;
      rg_last_beat <= SEC_AW'((16'(ACK_HEAD_BYTES) + head_body - 16'd1) >> 6);
      rg_popped    <= '0;
      rg_inflight  <= 1'b0;
      rg_prev_hi   <= Q_W'(head_base[5:0]);
      rg_acc       <= '0;
      rg_bad       <= 1'b0;
    end else begin
      rg_inflight <= rg_issue;
      if (rg_issue) begin
        rg_rd_beat <= rg_rd_beat + SEC_AW'(1);
        rg_in_beat <= rg_rd_beat;
      end
      if (rq_push) begin
        rq_tail    <= !rq_tail;
        rg_prev_hi <= rq_in.last_hi;
      end
      if (rq_pop) begin
        rq_head   <= !rq_head;
        rg_popped <= rg_popped + SEC_AW'(1);
        rg_acc    <= rg_acc | rg_missing;
        rg_bad    <= rg_bad || rq_cur.bad;
      end else if (rg_write) begin
        rg_acc <= '0;
      end
      rq_count <= rq_count + 2'(rq_push) - 2'(rq_pop);
    end
  end

  // A full window from an unaligned base ends in its first word again, so that
  // write keeps the bits the first one set
  logic [63:0] ex_first_data;
  logic        ex_wraps;

  assign ex_wraps = 32'(ex_word) == WORDS;

  always_ff @(posedge clk) begin
    if (pbm_wr_en && (ex_word == '0)) begin
      ex_first_data <= pbm_wr_data;
    end
  end

  always_comb begin
    pbm_wr_en   = 1'b0;
    pbm_wr_data = '0;
    if (ex_ready) begin
      pbm_wr_en   = 1'b1;
      pbm_wr_data = chunk_word & span_bits;
    end else if (rg_write) begin
      pbm_wr_en   = 1'b1;
      pbm_wr_data = span_bits & ~(rg_acc | ((rq_count != '0) ? rg_missing : '0));
    end
    if (ex_wraps) begin
      pbm_wr_data = pbm_wr_data | ex_first_data;
    end
  end

  assign pbm_wr_addr = WORD_AW'(ex_base[WIN_W-1:6]) + WORD_AW'(ex_word);
  assign ex_finish = pbm_wr_en && (ex_word == ex_words - 1'b1);
  assign buf_rd_en = (((ex_state == EX_LOAD) || (ex_state == EX_BITMAP)) && !ex_ranges && !beat_here) ||
                     rg_issue;
  assign buf_rd_addr = ex_ranges ? rg_rd_beat : ex_need_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_state        <= EX_IDLE;
      ex_ranges       <= 1'b0;
      ex_base         <= '0;
      ex_end          <= '0;
      ex_off          <= '0;
      ex_span_end     <= '0;
      ex_words        <= '0;
      ex_word         <= '0;
      ex_ranges_total <= '0;
      ex_loaded_beat  <= '0;
      ex_loaded       <= 1'b0;
      ex_prev_chunk   <= '0;
      peer_valid      <= 1'b0;
      peer            <= '0;
    end else begin
      peer_valid <= 1'b0;
      if (cap_start) begin
        ex_state <= EX_IDLE;
      end else if (fin_valid && want_all) begin
        peer_valid <= 1'b1;
        peer       <= '{base: head_base, end_seq: head_end};
      end else if (ex_start) begin
        ex_state        <= EX_LOAD;
        ex_ranges       <= head_form == ACK_RANGES;
        ex_base         <= head_base;
        ex_end          <= head_end;
        ex_off          <= head_base[5:0];
        ex_span_end     <= Q_W'(head_base[5:0]) + Q_W'(head_span);
        ex_words        <= (WIN_W - 5)'((32'(head_span) + 32'(head_base[5:0]) + 63) >> 6);
        ex_word         <= '0;
        ex_ranges_total <= (head_body >> 2);
        ex_loaded       <= 1'b0;
        ex_prev_chunk   <= '0;
      end else begin
        if (buf_rd_en && !ex_ranges) begin
          ex_loaded      <= 1'b1;
          ex_loaded_beat <= buf_rd_addr;
        end
        case (ex_state)
          EX_LOAD: begin
            ex_state <= ex_ranges ? EX_RANGES : EX_BITMAP;
          end
          EX_BITMAP: begin
            if (pbm_wr_en) begin
              ex_prev_chunk <= chunk;
              ex_word       <= ex_word + 1'b1;
            end
          end
          EX_RANGES: begin
            if (pbm_wr_en) begin
              ex_word <= ex_word + 1'b1;
            end
          end
          default: begin
          end
        endcase
        // A RANGES body out of order, or with ranges left over, is not applied
        if (ex_finish) begin
          ex_state   <= EX_IDLE;
          peer_valid <= !(ex_ranges && (rg_bad || rg_more));
          peer       <= '{base: ex_base, end_seq: ex_end};
        end
      end
    end
  end

  // PEER BITMAP
  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
  ) u_peer_bitmap (
      .clk    (clk),
      .wr_en  (pbm_wr_en),
      .wr_addr(pbm_wr_addr),
      .wr_data(pbm_wr_data),
      .rd_en  (pbm_rd_en),
      .rd_addr(pbm_rd_addr[WORD_AW-1:0]),
      .rd_data(pbm_rd_data)
  );

endmodule
