module tb_burst_harq;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 2097152;

  localparam int unsigned NUM_CLASSES = 1;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned ANSWER_WAIT = 20000;
  localparam int unsigned TURNAROUND = 40;
  localparam logic [7:0] FILL_BYTE = 8'hEE;  // section bytes past their length

  // Largest ACK section (a full window's bitmap) and request section of the build, and the
  // smallest BURST_MAX that the burst planning rule allows with them
  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned HARQ_KEEP = BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned ACK_LONGEST = 44 + WINDOW / 8;
  localparam int unsigned REQ_UNCUT = REQ_HEAD_BYTES + CRC32_BYTES + REQ_ENTRY_BYTES * 3 * HARQ_KEEP;
  localparam int unsigned REQ_LONGEST = (REQ_UNCUT < REQ_LEN_MAX) ? REQ_UNCUT : REQ_LEN_MAX;
  localparam int unsigned BURST_MAX_MIN = ACK_LONGEST + CODE_BLOCK_BYTES + FRAG_BYTES_MAX +
      CRC32_BYTES + CODE_BLOCK_BYTES;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [7:0] byte_q_t[$];

  // CLOCK, RESET, COUNTERS
  logic        clk;
  logic        rst_n;
  int unsigned cyc;
  int unsigned errors;
  int unsigned checks;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "tb_burst_harq: watchdog at cycle %0d", cyc);
    end
  end

  task automatic check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cyc, what);
    end
  endtask

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return (n == 0) ? 0 : rng_q[31:0] % n;
  endfunction

  // REFERENCE CODES
  // Written from the interface specification (section "Header code"),
  // independently of the RTL
  function automatic logic [15:0] ref_crc16(logic [HDR_FIELD_W-1:0] fields);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 0; i < HDR_FIELD_W / 8; i++) begin
      crc ^= {fields[8*i+:8], 8'h00};
      for (int b = 0; b < 8; b++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic logic [23:0] ref_golay(logic [11:0] msg);
    logic [22:0] rem;
    logic [23:0] word;
    rem = {msg, 11'b0};
    for (int d = 22; d >= 11; d--) begin
      if (rem[d]) begin
        rem ^= 23'(12'hC75) << (d - 11);
      end
    end
    word = {msg, rem[10:0], 1'b0};
    word[0] = ^word;
    return word;
  endfunction

  function automatic logic [CODE_BLOCK_W-1:0] ref_block(logic [HDR_FIELD_W-1:0] fields);
    logic [HDR_INFO_W-1:0] info;
    logic [CODE_BLOCK_W-1:0] block;
    logic [23:0] word;
    info  = {ref_crc16(fields), fields};
    block = '0;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      word = ref_golay(info[12*w+:12]);
      for (int j = 0; j < 24; j++) begin
        block[10*j+w] = word[j];
      end
    end
    return block;
  endfunction

  // The code is systematic, so an error-free block gives its fields back
  // directly; ok when the words, the CRC and bytes 30 and 31 agree
  function automatic logic block_fields(logic [CODE_BLOCK_W-1:0] block,
                                        output logic [HDR_FIELD_W-1:0] fields);
    logic [HDR_INFO_W-1:0] info;
    for (int w = 0; w < GOLAY_WORDS; w++) begin
      for (int k = 0; k < 12; k++) begin
        info[12*w+k] = block[10*(12+k)+w];
      end
    end
    fields = info[HDR_FIELD_W-1:0];
    return (ref_block(fields) == block) && (info[HDR_INFO_W-1:HDR_FIELD_W] == ref_crc16(fields));
  endfunction

  // SECTION CONTENTS
  // Byte patterns of the ACK section, request section and IR entries, with
  // a salt that changes each burst
  int unsigned salt;

  function automatic logic [7:0] ack_byte(int unsigned k);
    return 8'(k * 7 + 3 + salt);
  endfunction

  function automatic logic [7:0] req_byte(int unsigned k);
    return 8'((k * 13 + 5 + salt * 3) ^ 8'h80);
  endfunction

  function automatic logic [7:0] ir_byte(int unsigned e, int unsigned k);
    return 8'(e * 29 + k * 3 + 8'h41 + salt);
  endfunction

  // DUT: BURST UNIT
  cfg_t                                                cfg;
  link_state_e                                         bst_csr_link_state;
  logic        [         EPOCH_W-1:0]                  bst_csr_epoch;
  fec_mode_e                                           bst_csr_tx_mode;
  logic                                                bst_csr_mode_change;
  logic                                                bst_all_linkup;
  logic                                                bst_all_linkdown;
  logic                                                bst_all_linked;
  logic        [         EPOCH_W-1:0]                  bst_all_epoch;
  logic                                                bst_all_harq;
  logic                                                bst_hrx_harq;
  logic        [ NUM_CLASSES_MAX-1:0]                  bst_ing_class_ok;
  logic                                                bst_ing_new_take;
  logic                                                bst_ing_flush;
  logic        [    FRAG_UNITS_W-1:0]                  bst_ing_frag_units_m1;
  logic                                                bst_buf_bind_valid;
  bind_t                                               bst_buf_bind;
  logic                                                bst_buf_rtx_take;
  logic                                                bst_buf_burst_start;
  logic                                                bst_buf_fetch_valid;
  fetch_t                                              bst_buf_fetch;
  logic                                                bst_buf_data_ready;
  logic        [           SEQ_W-1:0]                  bst_buf_next_seq;
  logic                                                buf_bst_scan_start;
  logic                                                ack_bst_sec_valid;
  logic        [                15:0]                  ack_bst_sec_len;
  logic                                                bst_ack_sec_rd_en;
  logic        [                 4:0]                  bst_ack_sec_rd_addr;
  beat_t                                               ack_bst_sec_rd_data;
  logic                                                bst_ack_sec_taken;
  logic                                                bst_ack_sec_hold;
  logic                                                ack_bst_peer_done;
  logic                                                ack_bst_peer_ok;
  burst_type_e                                         ack_bst_peer_type;
  logic        [         EPOCH_W-1:0]                  ack_bst_peer_epoch;
  logic        [ NUM_CLASSES_MAX-1:0][   CREDIT_W-1:0] ack_bst_peer_freed;
  logic        [ NUM_CLASSES_MAX-1:0][  BLK_CNT_W-1:0] ack_bst_peer_caps;
  logic                                                hqr_bst_req_valid;
  logic        [                15:0]                  hqr_bst_req_len;
  logic                                                bst_hqr_req_rd_en;
  logic        [                 6:0]                  bst_hqr_req_rd_addr;
  beat_t                                               hqr_bst_req_rd_data;
  logic                                                bst_hqr_req_taken;
  logic                                                bst_hqr_req_hold;
  logic                                                bst_hqt_burst_sent;
  logic        [     BURST_NUM_W-1:0]                  bst_hqt_sent_num;
  logic        [         EPOCH_W-1:0]                  bst_hqt_sent_epoch;
  logic                                                hqt_bst_ir_count_valid;
  logic        [        IR_CNT_W-1:0]                  hqt_bst_ir_count;
  logic                                                bst_hqt_ir_take;
  logic        [        IR_CNT_W-1:0]                  bst_hqt_ir_take_count;
  logic                                                hqt_bst_ir_valid;
  beat_t                                               hqt_bst_ir_data;
  logic                                                hqt_bst_ir_last;
  logic                                                bst_hqt_ir_ready;
  logic                                                hrx_bst_hdr_valid;
  logic                                                hrx_bst_hdr_ok;
  burst_hdr_t                                          hrx_bst_hdr;
  logic                                                hrx_bst_rx_active;
  logic                                                hrx_bst_rx_end;
  logic                                                bst_enc_valid;
  logic                                                enc_bst_ready;
  beat_t                                               bst_enc_data;
  logic                                                bst_enc_first;
  logic                                                bst_enc_last;
  logic        [$clog2(BEAT_BYTES):0]                  bst_enc_last_bytes;
  fec_mode_e                                           bst_enc_mode;
  logic                                                enc_bst_tx_end;
  cnt_inc_t                                            bst_csr_cnt;

  // One fragment offered by the ingress and its payload from the store
  logic        [ NUM_CLASSES_MAX-1:0]                  ing_head_valid;
  logic        [ NUM_CLASSES_MAX-1:0][FRAG_BLKS_W-1:0] ing_head_nblk;
  logic                                                ing_new_valid;
  new_frag_t                                           ing_new;
  logic                                                pay_valid;
  beat_t                                               pay_data;
  logic                                                pay_last;

  bnh_burst #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .bst_csr_link_state    (bst_csr_link_state),
      .bst_csr_epoch         (bst_csr_epoch),
      .bst_csr_tx_mode       (bst_csr_tx_mode),
      .bst_csr_mode_change   (bst_csr_mode_change),
      .bst_all_linkup        (bst_all_linkup),
      .bst_all_linkdown      (bst_all_linkdown),
      .bst_all_linked        (bst_all_linked),
      .bst_all_epoch         (bst_all_epoch),
      .bst_all_harq          (bst_all_harq),
      .bst_hrx_harq          (bst_hrx_harq),
      .ing_bst_head_valid    (ing_head_valid),
      .ing_bst_head_nblk     (ing_head_nblk),
      .bst_ing_class_ok      (bst_ing_class_ok),
      .ing_bst_new_valid     (ing_new_valid),
      .ing_bst_new           (ing_new),
      .bst_ing_new_take      (bst_ing_new_take),
      .bst_ing_flush         (bst_ing_flush),
      .bst_ing_frag_units_m1 (bst_ing_frag_units_m1),
      .bst_buf_bind_valid    (bst_buf_bind_valid),
      .bst_buf_bind          (bst_buf_bind),
      .buf_bst_rtx_valid     (1'b0),
      .buf_bst_rtx_idle      (1'b1),
      .buf_bst_scan_start    (buf_bst_scan_start),
      .buf_bst_rtx           ('0),
      .bst_buf_rtx_take      (bst_buf_rtx_take),
      .bst_buf_burst_start   (bst_buf_burst_start),
      .bst_buf_fetch_valid   (bst_buf_fetch_valid),
      .bst_buf_fetch         (bst_buf_fetch),
      .buf_bst_fetch_ready   (1'b1),
      .buf_bst_data_valid    (pay_valid),
      .buf_bst_data          (pay_data),
      .buf_bst_data_last     (pay_last),
      .bst_buf_data_ready    (bst_buf_data_ready),
      .buf_bst_oldest_seq    ('0),
      .buf_bst_drain         (1'b0),
      .bst_buf_next_seq      (bst_buf_next_seq),
      .ack_bst_sec_valid     (ack_bst_sec_valid),
      .ack_bst_sec_current   (ack_bst_sec_valid),
      .ack_bst_sec_len       (ack_bst_sec_len),
      .bst_ack_sec_rd_en     (bst_ack_sec_rd_en),
      .bst_ack_sec_rd_addr   (bst_ack_sec_rd_addr),
      .ack_bst_sec_rd_data   (ack_bst_sec_rd_data),
      .bst_ack_sec_taken     (bst_ack_sec_taken),
      .bst_ack_sec_hold      (bst_ack_sec_hold),
      .ack_bst_peer_done     (ack_bst_peer_done),
      .ack_bst_peer_ok       (ack_bst_peer_ok),
      .ack_bst_peer_type     (ack_bst_peer_type),
      .ack_bst_peer_epoch    (ack_bst_peer_epoch),
      .ack_bst_peer_freed    (ack_bst_peer_freed),
      .ack_bst_peer_caps     (ack_bst_peer_caps),
      .hqr_bst_req_valid     (hqr_bst_req_valid),
      .hqr_bst_req_len       (hqr_bst_req_len),
      .bst_hqr_req_rd_en     (bst_hqr_req_rd_en),
      .bst_hqr_req_rd_addr   (bst_hqr_req_rd_addr),
      .hqr_bst_req_rd_data   (hqr_bst_req_rd_data),
      .bst_hqr_req_taken     (bst_hqr_req_taken),
      .bst_hqr_req_hold      (bst_hqr_req_hold),
      .bst_hqt_burst_sent    (bst_hqt_burst_sent),
      .bst_hqt_sent_num      (bst_hqt_sent_num),
      .bst_hqt_sent_epoch    (bst_hqt_sent_epoch),
      .hqt_bst_ir_count_valid(hqt_bst_ir_count_valid),
      .hqt_bst_ir_count      (hqt_bst_ir_count),
      .bst_hqt_ir_take       (bst_hqt_ir_take),
      .bst_hqt_ir_take_count (bst_hqt_ir_take_count),
      .hqt_bst_ir_valid      (hqt_bst_ir_valid),
      .hqt_bst_ir_data       (hqt_bst_ir_data),
      .hqt_bst_ir_last       (hqt_bst_ir_last),
      .bst_hqt_ir_ready      (bst_hqt_ir_ready),
      .hrx_bst_hdr_valid     (hrx_bst_hdr_valid),
      .hrx_bst_hdr_ok        (hrx_bst_hdr_ok),
      .hrx_bst_hdr           (hrx_bst_hdr),
      .hrx_bst_rx_active     (hrx_bst_rx_active),
      .hrx_bst_rx_end        (hrx_bst_rx_end),
      .la_bst_req_mode       (MODE_RS223),
      .la_bst_req_frag       (FRAG_UNITS_W'(3)),
      .bst_enc_valid         (bst_enc_valid),
      .enc_bst_ready         (enc_bst_ready),
      .bst_enc_data          (bst_enc_data),
      .bst_enc_first         (bst_enc_first),
      .bst_enc_last          (bst_enc_last),
      .bst_enc_last_bytes    (bst_enc_last_bytes),
      .bst_enc_mode          (bst_enc_mode),
      .enc_bst_tx_end        (enc_bst_tx_end),
      .bst_csr_cnt           (bst_csr_cnt)
  );

  // SECTION MODELS
  // Both sections are read by beat with the data a cycle later, like the RAMs
  // behind them
  always @(posedge clk) begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      int unsigned k;
      k = 64 * bst_ack_sec_rd_addr + b;
      ack_bst_sec_rd_data[8*b+:8] <= (k < ack_bst_sec_len) ? ack_byte(k) : FILL_BYTE;
      k = 64 * bst_hqr_req_rd_addr + b;
      hqr_bst_req_rd_data[8*b+:8] <= (k < hqr_bst_req_len) ? req_byte(k) : FILL_BYTE;
    end
  end

  // FRAGMENT SOURCE
  // The ingress pick is held until taken, and the store returns the payload
  // beats of each fetch
  function automatic logic [7:0] pay_byte(int unsigned k);
    return 8'(k * 11 + 17 + salt * 5);
  endfunction

  function automatic logic [31:0] ref_crc32(int unsigned len);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned k = 0; k < len; k++) begin
      crc ^= 32'(pay_byte(k));
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  int unsigned pay_left;
  int unsigned pay_index;
  int unsigned pay_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_new_valid  <= 1'b0;
      ing_head_valid <= '0;
      pay_left       <= 0;
      pay_index      <= 0;
    end else begin
      if (bst_ing_new_take) begin
        ing_new_valid  <= 1'b0;
        ing_head_valid <= '0;
      end
      if (pay_valid && bst_buf_data_ready) begin
        pay_left  <= pay_left - 1;
        pay_index <= pay_index + 1;
      end
      if (bst_buf_fetch_valid) begin
        pay_len   <= bst_buf_fetch.len_m1 + 1;
        pay_left  <= (bst_buf_fetch.len_m1 + 64) / 64;
        pay_index <= 0;
      end
    end
  end

  always_comb begin
    pay_valid = (pay_left != 0);
    pay_last  = (pay_left == 1);
    for (int b = 0; b < BEAT_BYTES; b++) begin
      pay_data[8*b+:8] = (64 * pay_index + b < pay_len) ? pay_byte(64 * pay_index + b) : FILL_BYTE;
    end
  end

  task automatic offer_fragment(int unsigned len);
    new_frag_t frag;
    frag        = '0;
    frag.handle = BLK_W'(7);
    frag.len_m1 = LEN_W'(len - 1);
    frag.nblk   = FRAG_BLKS_W'((len + 255) / 256);
    ing_new        <= frag;
    ing_new_valid  <= 1'b1;
    ing_head_valid <= 4'b0001;
    ing_head_nblk  <= '{default: frag.nblk};
  endtask

  // IR SOURCE
  // The entries of a take, one a beat, with random gaps
  int unsigned ir_left;
  int unsigned ir_sent;
  int unsigned ir_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_left <= 0;
      ir_sent <= 0;
    end else begin
      if (hqt_bst_ir_valid && bst_hqt_ir_ready) begin
        ir_left <= ir_left - 1;
        ir_sent <= ir_sent + 1;
      end
      if (bst_hqt_ir_take) begin
        ir_left <= bst_hqt_ir_take_count;
        ir_sent <= 0;
      end
    end
  end

  always_comb begin
    hqt_bst_ir_valid = (ir_left != 0) && (ir_gap == 0);
    hqt_bst_ir_last  = (ir_left == 1);
    for (int b = 0; b < BEAT_BYTES; b++) begin
      hqt_bst_ir_data[8*b+:8] = hqt_bst_ir_valid ? ir_byte(ir_sent, b) : FILL_BYTE;
    end
  end

  always @(posedge clk) begin
    ir_gap <= (rnd(4) == 0) ? 1 : 0;
  end

  // ENCODER SIDE
  // Collects each burst: its header fields and its region bytes
  logic        [HDR_FIELD_W-1:0] got_fields;
  logic                          got_hdr_ok;
  byte_q_t                       got_region;
  int unsigned                   got_last_bytes;
  int unsigned                   got_bursts;
  int unsigned                   got_hdr_cycle;
  int unsigned                   sent_pulses;
  int unsigned                   sent_cycle;
  logic        [BURST_NUM_W-1:0] sent_num;
  logic        [    EPOCH_W-1:0] sent_epoch;
  int unsigned                   takes;
  int unsigned                   take_count;
  int unsigned                   ir_counted;
  int unsigned                   ack_taken_n;
  int unsigned                   req_taken_n;
  int unsigned                   req_taken_cycle;
  int unsigned                   ack_taken_cycle;
  int unsigned                   tx_end_wait;

  always @(posedge clk) begin
    enc_bst_ready <= (rnd(8) != 0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_bursts     <= 0;
      tx_end_wait    <= 0;
      enc_bst_tx_end <= 1'b0;
    end else begin
      enc_bst_tx_end <= 1'b0;
      if (tx_end_wait != 0) begin
        tx_end_wait <= tx_end_wait - 1;
        if (tx_end_wait == 1) begin
          enc_bst_tx_end <= 1'b1;
          got_bursts     <= got_bursts + 1;
        end
      end
      if (bst_enc_valid && enc_bst_ready) begin
        if (bst_enc_first) begin
          logic [HDR_FIELD_W-1:0] fields;
          got_hdr_ok = block_fields(bst_enc_data[0+:CODE_BLOCK_W], fields) &&
              (bst_enc_data[CODE_BLOCK_W+:CODE_BLOCK_W] == bst_enc_data[0+:CODE_BLOCK_W]);
          got_fields = fields;
          got_hdr_cycle = cyc;
          got_region.delete();
        end else begin
          for (int b = 0; b < BEAT_BYTES; b++) begin
            got_region.push_back(bst_enc_data[8*b+:8]);
          end
          if (bst_enc_last) begin
            got_last_bytes = bst_enc_last_bytes;
            tx_end_wait <= 3;
          end
        end
      end
    end
  end

  // Events of the HARQ ports, counted per burst
  always @(posedge clk) begin
    if (bst_hqt_burst_sent) begin
      sent_pulses++;
      sent_cycle = cyc;
      sent_num   = bst_hqt_sent_num;
      sent_epoch = bst_hqt_sent_epoch;
    end
    if (bst_hqt_ir_take) begin
      takes++;
      take_count = bst_hqt_ir_take_count;
    end
    ir_counted += bst_csr_cnt[CNT_IR_SENT];
    if (bst_ack_sec_taken) begin
      ack_taken_n++;
      ack_taken_cycle = cyc;
    end
    if (bst_hqr_req_taken) begin
      req_taken_n++;
      req_taken_cycle = cyc;
    end
  end

  task automatic clear_events();
    sent_pulses = 0;
    takes       = 0;
    take_count  = 0;
    ir_counted  = 0;
    ack_taken_n = 0;
    req_taken_n = 0;
  endtask

  // PEER
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Sections rebuilt for the burst just heard: valid drops, then comes back
  task automatic rebuild_sections(int unsigned ack_len, int unsigned req_len, int unsigned count,
                                  logic count_valid);
    ack_bst_sec_valid <= 1'b0;
    hqr_bst_req_valid <= 1'b0;
    wait_cycles(6);
    ack_bst_sec_len        <= 16'(ack_len);
    hqr_bst_req_len        <= 16'(req_len);
    hqt_bst_ir_count       <= IR_CNT_W'(count);
    hqt_bst_ir_count_valid <= count_valid;
    wait_cycles(2);
    ack_bst_sec_valid <= 1'b1;
    hqr_bst_req_valid <= 1'b1;
  endtask

  // One burst heard from the peer: header, region time, end and section result
  task automatic hear(burst_type_e btype, logic [EPOCH_W-1:0] epoch, logic harq_bit);
    burst_hdr_t hdr;
    hdr          = '0;
    hdr.btype    = btype;
    hdr.epoch    = epoch;
    hdr.harq     = harq_bit;
    hdr.mode     = MODE_RS223;
    hdr.req_mode = MODE_RS223;
    hdr.req_frag = FRAG_UNITS_W'(3);
    hrx_bst_rx_active <= 1'b1;
    wait_cycles(4);
    hrx_bst_hdr_valid <= 1'b1;
    hrx_bst_hdr_ok    <= 1'b1;
    hrx_bst_hdr       <= hdr;
    @(posedge clk);
    hrx_bst_hdr_valid <= 1'b0;
    wait_cycles(20);
    ack_bst_peer_done  <= 1'b1;
    ack_bst_peer_ok    <= 1'b1;
    ack_bst_peer_type  <= btype;
    ack_bst_peer_epoch <= epoch;
    @(posedge clk);
    ack_bst_peer_done <= 1'b0;
    wait_cycles(3);
    hrx_bst_rx_active <= 1'b0;
    hrx_bst_rx_end    <= 1'b1;
    @(posedge clk);
    hrx_bst_rx_end <= 1'b0;
    // The transmit store's scan of an accepted ACK
    if ((btype == BURST_DATA) || (btype == BURST_ACK_REQ)) begin
      wait_cycles(4);
      buf_bst_scan_start <= 1'b1;
      @(posedge clk);
      buf_bst_scan_start <= 1'b0;
    end
  endtask

  // Wait for the next burst of ours to be sent whole
  task automatic wait_burst(string what);
    int unsigned start_count;
    int unsigned waited;
    start_count = got_bursts;
    waited = 0;
    while ((got_bursts == start_count) && (waited < ANSWER_WAIT)) begin
      @(posedge clk);
      waited++;
    end
    check(got_bursts != start_count, $sformatf("%s: no burst sent", what));
  endtask

  // BURST CHECK
  int unsigned frag_len_now;  // fragment expected in the burst, 0 for none
  int unsigned got_end_bytes;  // region bytes up to the end of END
  int unsigned exp_seq;

  // Header fields and region layout against what the sections hold
  task automatic check_burst(string what, burst_type_e btype, logic harq_bit, int unsigned ack_len,
                             int unsigned req_len, int unsigned ir_expect);
    burst_hdr_t                     hdr;
    int unsigned                    pos;
    int unsigned                    end_pos;
    logic        [ HDR_FIELD_W-1:0] end_fields;
    logic        [CODE_BLOCK_W-1:0] end_block;
    logic                           end_ok;
    int unsigned                    bad;
    hdr = burst_hdr_t'(got_fields);
    if (got_region.size() < ack_len + req_len + IR_ENTRY_BYTES * ir_expect + CODE_BLOCK_BYTES +
        ((frag_len_now != 0) ? SLOT_MIN_BYTES : 0)) begin
      check(1'b0, $sformatf("%s: region of %0d bytes", what, got_region.size()));
      return;
    end
    check(got_hdr_ok, $sformatf("%s: header code block", what));
    check(hdr.btype == btype, $sformatf("%s: btype %0d, expected %0d", what, hdr.btype, btype));
    check(hdr.harq == harq_bit, $sformatf("%s: harq bit %0d, expected %0d", what, hdr.harq, harq_bit
          ));
    check(hdr.ack_len == 16'(ack_len), $sformatf(
          "%s: ack_len %0d, expected %0d", what, hdr.ack_len, ack_len));
    check(hdr.req_len == 16'(req_len), $sformatf(
          "%s: req_len %0d, expected %0d", what, hdr.req_len, req_len));
    check(hdr.ir_count == IR_CNT_W'(ir_expect), $sformatf(
          "%s: ir_count %0d, expected %0d", what, hdr.ir_count, ir_expect));
    check(hdr.spare == '0, $sformatf("%s: spare bits", what));

    // Region bytes: ACK, request, IR entries, END, and zeros in the last beat
    bad = 0;
    pos = 0;
    for (int unsigned k = 0; k < ack_len; k++) begin
      if (got_region[pos] != ack_byte(k)) bad++;
      pos++;
    end
    check(bad == 0, $sformatf("%s: %0d ACK section bytes wrong", what, bad));
    bad = 0;
    for (int unsigned k = 0; k < req_len; k++) begin
      if (got_region[pos] != req_byte(k)) bad++;
      pos++;
    end
    check(bad == 0, $sformatf("%s: %0d request section bytes wrong", what, bad));
    bad = 0;
    for (int unsigned e = 0; e < ir_expect; e++) begin
      for (int unsigned k = 0; k < IR_ENTRY_BYTES; k++) begin
        if (got_region[pos] != ir_byte(e, k)) bad++;
        pos++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d IR entry bytes wrong", what, bad));
    if (frag_len_now != 0) begin
      logic        [ HDR_FIELD_W-1:0] frag_fields;
      logic        [CODE_BLOCK_W-1:0] frag_block;
      frag_hdr_t                      frag_expect;
      logic        [            31:0] crc;
      int unsigned                    padded;
      int unsigned                    slot;
      for (int b = 0; b < CODE_BLOCK_BYTES; b++) begin
        frag_block[8*b+:8] = got_region[pos+b];
      end
      frag_expect           = '0;
      frag_expect.ftype     = FRAG_DATA;
      frag_expect.seq       = SEQ_W'(exp_seq);
      frag_expect.class_seq = SEQ_W'(exp_seq);
      frag_expect.len_m1    = LEN_W'(frag_len_now - 1);
      check(block_fields(frag_block, frag_fields) && (frag_fields == HDR_FIELD_W'(frag_expect)),
            $sformatf("%s: fragment header at byte %0d", what, pos));
      exp_seq++;
      padded = (frag_len_now + 3) / 4 * 4;
      slot   = CODE_BLOCK_BYTES + padded + CRC32_BYTES;
      slot   = (slot < SLOT_MIN_BYTES) ? SLOT_MIN_BYTES : slot;
      crc    = ref_crc32(frag_len_now);
      bad    = 0;
      for (int unsigned k = 0; k < slot - CODE_BLOCK_BYTES; k++) begin
        logic [7:0] want;
        if (k < frag_len_now) want = pay_byte(k);
        else if ((k >= padded) && (k < padded + CRC32_BYTES)) want = crc[8*(k-padded)+:8];
        else want = 8'h00;
        if (got_region[pos+CODE_BLOCK_BYTES+k] != want) bad++;
      end
      check(bad == 0, $sformatf("%s: %0d fragment slot bytes wrong", what, bad));
      pos += slot;
    end
    end_pos = pos;
    for (int b = 0; b < CODE_BLOCK_BYTES; b++) begin
      end_block[8*b+:8] = got_region[end_pos+b];
    end
    end_ok = block_fields(end_block, end_fields);
    check(end_ok && (end_fields == HDR_FIELD_W'(FRAG_END)), $sformatf(
          "%s: END header at byte %0d", what, end_pos));
    pos = end_pos + CODE_BLOCK_BYTES;
    got_end_bytes = pos;
    check(got_region.size() == ((pos + BEAT_BYTES - 1) / BEAT_BYTES) * BEAT_BYTES, $sformatf(
          "%s: region of %0d bytes for %0d", what, got_region.size(), pos));
    check(got_last_bytes == pos - BEAT_BYTES * ((pos - 1) / BEAT_BYTES), $sformatf(
          "%s: last beat bytes %0d", what, got_last_bytes));
    bad = 0;
    for (int unsigned k = pos; k < got_region.size(); k++) begin
      if (got_region[k] != 8'h00) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d bytes after END not zero", what, bad));

    $display("cycle %0d %s: %s ack %0d request %0d IR %0d, END at %0d, %0d region bytes", cyc,
             what, hdr.btype.name(), ack_len, req_len, ir_expect, end_pos, got_region.size());

    // HARQ ports of the burst
    check(sent_pulses == 1, $sformatf("%s: %0d burst-sent pulses", what, sent_pulses));
    check(sent_cycle < got_hdr_cycle, $sformatf("%s: burst-sent after the header beat", what));
    check((sent_num == hdr.burst_num) && (sent_epoch == hdr.epoch), $sformatf(
          "%s: burst-sent names %0d/%0d, header %0d/%0d",
          what,
          sent_epoch,
          sent_num,
          hdr.epoch,
          hdr.burst_num
          ));
    check(ir_counted == ir_expect, $sformatf("%s: IR counter %0d", what, ir_counted));
    check((ack_taken_n == 1) && (req_taken_n == 1) && (req_taken_cycle >= ack_taken_cycle),
          $sformatf("%s: ACK taken %0d, request taken %0d", what, ack_taken_n, req_taken_n));
  endtask

  // SCENARIOS
  task automatic reset_dut(logic responder, logic fec_harq);
    rst_n              = 1'b0;
    cfg                = '0;
    cfg.link_en        = 1'b0;
    cfg.role_responder = responder;
    cfg.burst_max      = BYTE_CNT_W'(32'h0010_0000);
    cfg.frag_units_m1  = FRAG_UNITS_W'(3);
    cfg.fec_fixed      = MODE_RS223;
    cfg.fec_initial    = MODE_RS223;
    cfg.fec_harq       = fec_harq;
    cfg.class_en       = '1;
    cfg.turnaround     = CYCLE_W'(TURNAROUND);
    cfg.timeout_init   = CYCLE_W'(4000);
    cfg.timeout_resp   = CYCLE_W'(8000);
    cfg.rx_hold_max    = CYCLE_W'(100000);
    cfg.tries          = 8'd8;
    hrx_bst_hdr_valid      <= 1'b0;
    hrx_bst_hdr_ok         <= 1'b0;
    hrx_bst_hdr            <= '0;
    hrx_bst_rx_active      <= 1'b0;
    hrx_bst_rx_end         <= 1'b0;
    ack_bst_peer_done      <= 1'b0;
    ack_bst_peer_ok        <= 1'b0;
    ack_bst_peer_type      <= BURST_DATA;
    ack_bst_peer_epoch     <= '0;
    ack_bst_peer_freed     <= '0;
    ack_bst_peer_caps      <= '{default: BLK_CNT_W'(64)};
    ack_bst_sec_valid      <= 1'b1;
    ack_bst_sec_len        <= 16'd44;
    hqr_bst_req_valid      <= 1'b1;
    hqr_bst_req_len        <= 16'd0;
    hqt_bst_ir_count_valid <= 1'b1;
    hqt_bst_ir_count       <= '0;
    buf_bst_scan_start     <= 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);
    exp_seq      = 0;
    frag_len_now = 0;
    cfg.link_en  = 1'b1;
  endtask

  // One exchange: the peer's DATA burst, our sections, and our DATA answer.
  // Right after link-up as initiator the answer to SETUP_ACK is still due.
  logic answer_due;

  task automatic exchange(string what, int unsigned ack_len, int unsigned req_len,
                          int unsigned offered, logic count_valid, int unsigned burst_max,
                          int unsigned frag_len = 0);
    int unsigned room;
    int unsigned fit;
    int unsigned expect_n;
    salt = rnd(256);
    cfg.burst_max = BYTE_CNT_W'(burst_max);
    if (!answer_due) begin
      hear(BURST_DATA, bst_all_epoch, 1'b0);
    end
    answer_due = 1'b0;
    clear_events();
    if (frag_len != 0) begin
      offer_fragment(frag_len);
    end
    rebuild_sections(ack_len, req_len, offered, count_valid);
    wait_burst(what);
    frag_len_now = frag_len;
    room = (burst_max > ack_len + req_len + 32) ? burst_max - ack_len - req_len - 32 : 0;
    fit = room / IR_ENTRY_BYTES;
    expect_n = !bst_all_harq || !count_valid ? 0 : (offered < fit ? offered : fit);
    check_burst(what, BURST_DATA, 1'b0, ack_len, bst_all_harq ? req_len : 0, expect_n);
    check(got_end_bytes <= burst_max, $sformatf(
          "%s: region of %0d bytes over BURST_MAX %0d", what, got_end_bytes, burst_max));
    check(takes == ((bst_all_harq && count_valid) ? 1 : 0), $sformatf("%s: %0d takes", what, takes
          ));
    check(take_count == expect_n, $sformatf(
          "%s: take count %0d, expected %0d", what, take_count, expect_n));
    hqt_bst_ir_count <= '0;
    frag_len_now = 0;
  endtask

  // Link-up as initiator: our SETUP and the peer's SETUP_ACK
  task automatic link_initiator(string what, logic peer_harq);
    salt = rnd(256);
    clear_events();
    wait_burst({what, " SETUP"});
    check_burst({what, " SETUP"}, BURST_SETUP, cfg.fec_harq, 44, 0, 0);
    check(takes == 0, $sformatf("%s: take in a SETUP", what));
    hear(BURST_SETUP_ACK, bst_all_epoch, peer_harq);
    wait_cycles(2);
    check(bst_all_linked, $sformatf("%s: link not up", what));
    check(bst_all_harq == (cfg.fec_harq && peer_harq), $sformatf(
          "%s: HARQ %0d with offer %0d and answer %0d", what, bst_all_harq, cfg.fec_harq, peer_harq
          ));
    check(bst_hrx_harq == bst_all_harq, $sformatf("%s: header front end level", what));
    answer_due = 1'b1;
  endtask

  // Link-up as responder: the peer's SETUP and our SETUP_ACK
  task automatic link_responder(string what, logic peer_harq);
    salt = rnd(256);
    hear(BURST_SETUP, 8'd5, peer_harq);
    wait_cycles(2);
    check(bst_all_linked, $sformatf("%s: link not up", what));
    check(bst_all_harq == (cfg.fec_harq && peer_harq), $sformatf(
          "%s: HARQ %0d with ours %0d and offer %0d", what, bst_all_harq, cfg.fec_harq, peer_harq));
    clear_events();
    // A request waiting is not sent in a SETUP_ACK
    rebuild_sections(44, 28, 3, 1'b1);
    wait_burst({what, " SETUP_ACK"});
    check_burst({what, " SETUP_ACK"}, BURST_SETUP_ACK, cfg.fec_harq && peer_harq, 44, 0, 0);
    check(takes == 0, $sformatf("%s: take in a SETUP_ACK", what));
    answer_due = 1'b0;
  endtask

  // Exchanges at odd word offsets, full and short counts, and BURST_MAX limits
  task automatic traffic(string what);
    exchange({what, " aligned"}, 64, 64, 2, 1'b1, 32'h0010_0000);
    exchange({what, " odd"}, 44, 28, 3, 1'b1, 32'h0010_0000);
    exchange({what, " odd with fragment"}, 44, 28, 3, 1'b1, 32'h0010_0000, 1 + rnd(1024));
    exchange({what, " odd long"}, 108, 148, 5, 1'b1, 32'h0010_0000);
    exchange({what, " odd long with fragment"}, 108, 148, 5, 1'b1, 32'h0010_0000, 1 + rnd(1024));
    exchange({what, " short fragment"}, 76, 52, 1, 1'b1, 32'h0010_0000, 1 + rnd(40));
    exchange({what, " no request"}, 52, 0, 4, 1'b1, 32'h0010_0000);
    exchange({what, " count not final"}, 44, 20, 6, 1'b0, 32'h0010_0000);
    exchange({what, " none offered"}, 60, 36, 0, 1'b1, 32'h0010_0000);
    // 44 + 28 + 32 + 3 * 64 = 296: three entries fit exactly, the fourth not
    exchange({what, " limit exact"}, 44, 28, 7, 1'b1, 296);
    exchange({what, " limit short"}, 44, 28, 7, 1'b1, 295);
    exchange({what, " limit none"}, 44, 28, 7, 1'b1, 120);
    // The longest sections of the build at the smallest BURST_MAX: at 2 MiB they fill it
    exchange({what, " longest sections"}, ACK_LONGEST, REQ_LONGEST, 8, 1'b1, BURST_MAX_MIN);
    for (int i = 0; i < 6; i++) begin
      int unsigned a;
      int unsigned r;
      a = 44 + 4 * rnd(40);
      r = 12 + 4 * rnd(100);
      exchange($sformatf("%s random %0d", what, i), a, r, rnd(12), 1'b1, a + r + 32 + 64 * rnd(10
               ) + rnd(64));
    end
  endtask

  // ACK_REQ after a timeout: the request section, no IR
  task automatic ack_req(string what);
    salt = rnd(256);
    clear_events();
    ack_bst_sec_len        <= 16'd44;
    hqr_bst_req_len        <= 16'd36;
    hqt_bst_ir_count       <= IR_CNT_W'(4);
    hqt_bst_ir_count_valid <= 1'b1;
    wait_burst(what);
    check_burst(what, BURST_ACK_REQ, 1'b0, 44, bst_all_harq ? 36 : 0, 0);
    check(takes == 0, $sformatf("%s: take in an ACK_REQ", what));
    hqt_bst_ir_count <= '0;
  endtask

  // DUT: HEADER FRONT END
  logic             bb_rx_valid;
  beat_t            bb_rx_data;
  logic             bb_rx_first;
  logic             bb_rx_last;
  logic             hrx_dec_valid;
  beat_t            hrx_dec_data;
  logic             hrx_dec_first;
  logic             hrx_dec_last;
  logic             hrx_dec_trunc;
  fec_mode_e        hrx_dec_mode;
  logic       [3:0] dec_valid_d;
  logic       [3:0] dec_last_d;
  logic             hrx_hdr_valid;
  logic             hrx_hdr_ok;
  burst_hdr_t       hrx_hdr;
  logic             hrx_rx_active;
  logic             hrx_rx_end;
  logic             hrx_rx_end_region;
  fec_mode_e        hrx_rx_end_mode;
  logic       [5:0] hrx_rx_end_bits;
  logic             hrx_region_valid;
  burst_hdr_t       hrx_region_hdr;
  logic             hrx_hqr_start;
  burst_hdr_t       hrx_hqr_hdr;
  fec_mode_e        hrx_csr_rx_mode;
  cnt_inc_t         hrx_csr_cnt;
  logic             rx_harq;

  bnh_hdr_rx u_hrx (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .bb_rx_valid      (bb_rx_valid),
      .bb_rx_data       (bb_rx_data),
      .bb_rx_first      (bb_rx_first),
      .bb_rx_last       (bb_rx_last),
      .hrx_dec_valid    (hrx_dec_valid),
      .hrx_dec_data     (hrx_dec_data),
      .hrx_dec_first    (hrx_dec_first),
      .hrx_dec_last     (hrx_dec_last),
      .hrx_dec_trunc    (hrx_dec_trunc),
      .hrx_dec_mode     (hrx_dec_mode),
      .dec_hrx_valid    (dec_valid_d[3]),
      .dec_hrx_last     (dec_last_d[3]),
      .bst_hrx_harq     (rx_harq),
      .hrx_hdr_valid    (hrx_hdr_valid),
      .hrx_hdr_ok       (hrx_hdr_ok),
      .hrx_hdr          (hrx_hdr),
      .hrx_rx_active    (hrx_rx_active),
      .hrx_rx_end       (hrx_rx_end),
      .hrx_rx_end_region(hrx_rx_end_region),
      .hrx_rx_end_mode  (hrx_rx_end_mode),
      .hrx_rx_end_bits  (hrx_rx_end_bits),
      .hrx_region_valid (hrx_region_valid),
      .hrx_region_hdr   (hrx_region_hdr),
      .hrx_hqr_start    (hrx_hqr_start),
      .hrx_hqr_hdr      (hrx_hqr_hdr),
      .hrx_csr_rx_mode  (hrx_csr_rx_mode),
      .hrx_csr_cnt      (hrx_csr_cnt)
  );

  // The decoder's latency, modelled by a delay of valid and last
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_d <= '0;
      dec_last_d  <= '0;
    end else begin
      dec_valid_d <= {dec_valid_d[2:0], hrx_dec_valid};
      dec_last_d  <= {dec_last_d[2:0], hrx_dec_valid && hrx_dec_last};
    end
  end

  // Front-end events of one burst
  int unsigned hrx_decisions;
  logic        hrx_last_ok;
  int unsigned hrx_starts;
  int unsigned hrx_start_cycle;
  burst_hdr_t  hrx_start_hdr;
  int unsigned hrx_first_cycle;
  int unsigned hrx_firsts;
  int unsigned hrx_regions;
  burst_hdr_t  hrx_region_seen;

  always @(posedge clk) begin
    if (hrx_hdr_valid) begin
      hrx_decisions++;
      hrx_last_ok = hrx_hdr_ok;
    end
    if (hrx_hqr_start) begin
      hrx_starts++;
      hrx_start_cycle = cyc;
      hrx_start_hdr   = hrx_hqr_hdr;
    end
    if (hrx_dec_valid && hrx_dec_first) begin
      hrx_firsts++;
      hrx_first_cycle = cyc;
    end
    if (dec_valid_d[3] && dec_last_d[3] && hrx_region_valid) begin
      hrx_regions++;
      hrx_region_seen = hrx_region_hdr;
    end
  end

  // One burst into the front end: a header beat and two region beats, or the
  // header beat alone
  task automatic send_hdr(string what, burst_hdr_t hdr, logic harq_level, logic expect_ok,
                          logic header_alone);
    logic [CODE_BLOCK_W-1:0] block;
    block         = ref_block(HDR_FIELD_W'(hdr));
    rx_harq       = harq_level;
    hrx_decisions = 0;
    hrx_starts    = 0;
    hrx_firsts    = 0;
    hrx_regions   = 0;
    @(negedge clk);
    bb_rx_valid = 1'b1;
    bb_rx_first = 1'b1;
    bb_rx_last  = header_alone;
    bb_rx_data  = {block, block};
    if (!header_alone) begin
      for (int i = 0; i < 2; i++) begin
        @(negedge clk);
        bb_rx_first = 1'b0;
        bb_rx_last  = (i == 1);
        bb_rx_data  = {16{32'(i + 1) * 32'h0101_0101}};
      end
    end
    @(negedge clk);
    bb_rx_valid = 1'b0;
    bb_rx_first = 1'b0;
    bb_rx_last  = 1'b0;
    wait_cycles(30);
    check(hrx_decisions == 1, $sformatf("%s: %0d header decisions", what, hrx_decisions));
    check(hrx_last_ok == expect_ok, $sformatf(
          "%s: header ok %0d, expected %0d", what, hrx_last_ok, expect_ok));
    if (expect_ok && !header_alone) begin
      check(hrx_starts == 1, $sformatf("%s: %0d HARQ receive starts", what, hrx_starts));
      check((hrx_firsts == 1) && (hrx_start_cycle < hrx_first_cycle), $sformatf(
            "%s: start at %0d, first region beat at %0d", what, hrx_start_cycle, hrx_first_cycle));
      check(hrx_start_hdr == hdr, $sformatf("%s: start header", what));
      check(
          (hrx_regions == 1) && (hrx_region_seen.req_len == hdr.req_len) &&
            (hrx_region_seen.ir_count == hdr.ir_count) && (hrx_region_seen.btype == hdr.btype),
          $sformatf("%s: region header", what));
    end else begin
      check(hrx_starts == 0, $sformatf("%s: %0d HARQ receive starts", what, hrx_starts));
    end
  endtask

  task automatic header_rules();
    burst_hdr_t hdr;
    hdr         = '0;
    hdr.btype   = BURST_DATA;
    hdr.epoch   = 8'd3;
    hdr.mode    = MODE_RS239;
    hdr.ack_len = 16'd44;
    send_hdr("hdr DATA plain, HARQ off", hdr, 1'b0, 1'b1, 1'b0);
    send_hdr("hdr DATA plain, HARQ on", hdr, 1'b1, 1'b1, 1'b0);
    hdr.req_len  = 16'd28;
    hdr.ir_count = IR_CNT_W'(3);
    send_hdr("hdr DATA sections, HARQ off", hdr, 1'b0, 1'b0, 1'b0);
    send_hdr("hdr DATA sections, HARQ on", hdr, 1'b1, 1'b1, 1'b0);
    hdr.req_len = 16'd0;
    send_hdr("hdr DATA IR only, HARQ off", hdr, 1'b0, 1'b0, 1'b0);
    hdr.btype    = BURST_ACK_REQ;
    hdr.req_len  = 16'd36;
    hdr.ir_count = '0;
    send_hdr("hdr ACK_REQ request, HARQ on", hdr, 1'b1, 1'b1, 1'b0);
    send_hdr("hdr ACK_REQ request, HARQ off", hdr, 1'b0, 1'b0, 1'b0);
    hdr.btype = BURST_SETUP;
    send_hdr("hdr SETUP request, HARQ on", hdr, 1'b1, 1'b0, 1'b0);
    hdr.req_len = '0;
    hdr.harq    = 1'b1;
    send_hdr("hdr SETUP harq bit, HARQ off", hdr, 1'b0, 1'b1, 1'b0);
    hdr.btype = BURST_SETUP_ACK;
    send_hdr("hdr SETUP_ACK harq bit, HARQ on", hdr, 1'b1, 1'b1, 1'b0);
    hdr.btype = BURST_DATA;
    send_hdr("hdr DATA harq bit, HARQ on", hdr, 1'b1, 1'b0, 1'b0);
    hdr.btype = BURST_ACK_REQ;
    send_hdr("hdr ACK_REQ harq bit, HARQ off", hdr, 1'b0, 1'b0, 1'b0);
    hdr.harq  = 1'b0;
    hdr.btype = BURST_DATA;
    hdr.spare = 25'd1;
    send_hdr("hdr DATA spare bit, HARQ on", hdr, 1'b1, 1'b0, 1'b0);
    hdr.spare    = '0;
    hdr.ir_count = IR_CNT_W'(1);
    send_hdr("hdr DATA header alone, HARQ on", hdr, 1'b1, 1'b1, 1'b1);
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_q = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    cyc = 0;
    errors = 0;
    checks = 0;
    bb_rx_valid = 1'b0;
    bb_rx_first = 1'b0;
    bb_rx_last = 1'b0;
    bb_rx_data = '0;
    rx_harq = 1'b0;
    clear_events();

    // Header front end
    reset_dut(1'b0, 1'b0);
    cfg.link_en = 1'b0;
    header_rules();

    // Initiator, both ends offering
    reset_dut(1'b0, 1'b1);
    link_initiator("initiator agreed", 1'b1);
    traffic("initiator agreed");
    ack_req("initiator agreed ACK_REQ");

    // Initiator, peer declining
    reset_dut(1'b0, 1'b1);
    link_initiator("initiator declined", 1'b0);
    exchange("initiator declined DATA", 44, 28, 3, 1'b1, 32'h0010_0000, 300);

    // Initiator not offering
    reset_dut(1'b0, 1'b0);
    link_initiator("initiator off", 1'b1);
    exchange("initiator off DATA", 44, 28, 3, 1'b1, 32'h0010_0000);
    ack_req("initiator off ACK_REQ");

    // Responder, both ends offering
    reset_dut(1'b1, 1'b1);
    link_responder("responder agreed", 1'b1);
    traffic("responder agreed");

    // Responder, peer not offering
    reset_dut(1'b1, 1'b1);
    link_responder("responder no offer", 1'b0);
    exchange("responder no offer DATA", 44, 28, 3, 1'b1, 32'h0010_0000);

    // Responder off, peer offering
    reset_dut(1'b1, 1'b0);
    link_responder("responder off", 1'b1);
    exchange("responder off DATA", 108, 20, 3, 1'b1, 32'h0010_0000);

    if (errors != 0) begin
      $fatal(1, "FAIL tb_burst_harq seed %0d: %0d errors in %0d checks", seed, errors, checks);
    end
    $display("PASS tb_burst_harq seed %0d: %0d checks, %0d cycles", seed, checks, cyc);
    $finish;
  end

endmodule
