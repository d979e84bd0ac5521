module tb_harq_tx;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 2097152;
  parameter int unsigned IRS_DEPTH = 16;

  // Sizes by the interface specification, sections "Redundancy store", "Keep" and "Hold"
  localparam int unsigned STORE_BYTES = (BUF_BYTES < 1048576) ? BUF_BYTES : 1048576;
  localparam int unsigned WINDOW = BUF_BYTES / 256;
  localparam int unsigned WORDS = WINDOW / 64;
  localparam int unsigned HARQ_HELD = 2 * (BUF_BYTES / 4096);
  localparam int unsigned COUNT_MAX = 4095;
  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned READY_WAIT = 4000;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [127:0] values_t;
  typedef logic [7:0] byte_q_t[$];

  function automatic int store_blocks(int k);
    return (STORE_BYTES + IRS_DEPTH * k - 1) / (IRS_DEPTH * k);
  endfunction

  function automatic int mode_blocks(fec_mode_e mode);
    case (mode)
      MODE_RS249: return store_blocks(249);
      MODE_RS239: return store_blocks(239);
      MODE_RS223: return store_blocks(223);
      default: return 0;
    endcase
  endfunction

  localparam int unsigned MAX_BLOCKS = (STORE_BYTES + IRS_DEPTH * 223 - 1) / (IRS_DEPTH * 223);

  // CLOCK, RESET, COUNTERS
  logic        clk;
  logic        rst_n;
  int unsigned cyc;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "tb_harq_tx: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                         bst_hqt_en;
  logic                         bst_all_linkdown;
  logic       [    EPOCH_W-1:0] bst_all_epoch;
  logic                         hqt_enc_en;
  logic                         bst_hqt_burst_sent;
  logic       [BURST_NUM_W-1:0] bst_hqt_sent_num;
  logic       [    EPOCH_W-1:0] bst_hqt_sent_epoch;
  logic                         enc_hqt_valid;
  ir_values_t                   enc_hqt_values;
  burst_hdr_t                   hrx_hqt_region_hdr;
  logic                         dec_hqt_valid;
  beat_t                        dec_hqt_data;
  logic       [ BEAT_BYTES-1:0] dec_hqt_fail;
  logic                         dec_hqt_first;
  logic                         dec_hqt_last;
  logic                         hqt_buf_list_ready;
  logic                         buf_hqt_held_rd_en;
  logic       [            6:0] buf_hqt_held_rd_addr;
  logic       [           63:0] hqt_buf_held_rd_data;
  logic                         hqt_bst_ir_count_valid;
  logic       [   IR_CNT_W-1:0] hqt_bst_ir_count;
  logic                         bst_hqt_ir_take;
  logic       [   IR_CNT_W-1:0] bst_hqt_ir_take_count;
  logic                         hqt_bst_ir_valid;
  beat_t                        hqt_bst_ir_data;
  logic                         hqt_bst_ir_last;
  logic                         bst_hqt_ir_ready;

  bnh_harq_tx #(
      .BUF_BYTES(BUF_BYTES),
      .IRS_DEPTH(IRS_DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bst_hqt_en            (bst_hqt_en),
      .bst_all_linkdown      (bst_all_linkdown),
      .bst_all_epoch         (bst_all_epoch),
      .hqt_enc_en            (hqt_enc_en),
      .bst_hqt_burst_sent    (bst_hqt_burst_sent),
      .bst_hqt_sent_num      (bst_hqt_sent_num),
      .bst_hqt_sent_epoch    (bst_hqt_sent_epoch),
      .enc_hqt_valid         (enc_hqt_valid),
      .enc_hqt_values        (enc_hqt_values),
      .hrx_hqt_region_hdr    (hrx_hqt_region_hdr),
      .dec_hqt_valid         (dec_hqt_valid),
      .dec_hqt_data          (dec_hqt_data),
      .dec_hqt_fail          (dec_hqt_fail),
      .dec_hqt_first         (dec_hqt_first),
      .dec_hqt_last          (dec_hqt_last),
      .hqt_buf_list_ready    (hqt_buf_list_ready),
      .buf_hqt_held_rd_en    (buf_hqt_held_rd_en),
      .buf_hqt_held_rd_addr  (buf_hqt_held_rd_addr),
      .hqt_buf_held_rd_data  (hqt_buf_held_rd_data),
      .hqt_bst_ir_count_valid(hqt_bst_ir_count_valid),
      .hqt_bst_ir_count      (hqt_bst_ir_count),
      .bst_hqt_ir_take       (bst_hqt_ir_take),
      .bst_hqt_ir_take_count (bst_hqt_ir_take_count),
      .hqt_bst_ir_valid      (hqt_bst_ir_valid),
      .hqt_bst_ir_data       (hqt_bst_ir_data),
      .hqt_bst_ir_last       (hqt_bst_ir_last),
      .bst_hqt_ir_ready      (bst_hqt_ir_ready)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return (n == 0) ? 0 : rng_q[31:0] % n;
  endfunction

  function automatic values_t rnd_values();
    values_t v;
    for (int i = 0; i < 4; i++) begin
      v[32*i+:32] = rnd(32'hFFFF_FFFF);
    end
    return v;
  endfunction

  // REFERENCE CODES
  // Written from the specification (sections "Header code" and "ACK section"),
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

  function automatic logic [CODE_BLOCK_W-1:0] ref_encode(logic [HDR_FIELD_W-1:0] fields);
    logic [  HDR_INFO_W-1:0] info;
    logic [CODE_BLOCK_W-1:0] block;
    info  = {ref_crc16(fields), fields};
    block = '0;
    for (int w = 0; w < 10; w++) begin
      logic [23:0] word;
      word = ref_golay(info[12*w+:12]);
      for (int j = 0; j < 24; j++) begin
        block[10*j+w] = word[j];
      end
    end
    return block;
  endfunction

  function automatic logic [31:0] ref_crc32(byte_q_t data);
    logic [31:0] crc;
    crc = '1;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Expected IR entry: two code blocks, values 0 to 7 then 8 to 15
  function automatic beat_t ref_entry(int num, int block, int lane, fec_mode_e mode, values_t v);
    logic [HDR_FIELD_W-1:0] f0;
    logic [HDR_FIELD_W-1:0] f1;
    f0 = '0;
    f0[0] = 1'b0;
    f0[16:1] = 16'(num);
    f0[28:17] = 12'(block);
    f0[32:29] = 4'(lane);
    f0[34:33] = 2'(mode);
    for (int i = 0; i < 8; i++) begin
      f0[35+8*i+:8] = v[8*i+:8];
    end
    f1 = f0;
    f1[0] = 1'b1;
    for (int i = 0; i < 8; i++) begin
      f1[35+8*i+:8] = v[64+8*i+:8];
    end
    return {ref_encode(f1), ref_encode(f0)};
  endfunction

  task automatic self_test();
    byte_q_t check;
    logic [CODE_BLOCK_W-1:0] exp_block;
    // The three worked blocks of the section "Header code"
    logic [HDR_FIELD_W-1:0] fields[3];
    logic [255:0] blocks[3];
    fields[0] = 104'h00c0d848d168;
    blocks[0] = 256'h0000_4020_2003_0181_8050_0604_83e0_a800_02c0_a08c_2b09_4130_e016_0a80_a010_1f0a;
    fields[1] = 104'h427fe010002048;
    blocks[1] = 256'h0000_0010_8422_0802_0190_200c_8260_8868_00c2_8100_330e_8430_d07b_0380_c17c_5f1d;
    fields[2] = 104'h02;
    blocks[2] = 256'h0000_c000_0c00_0000_0008_0000_8020_0004_0000_400c_0101_8000_0005_0140_5010_0700;
    for (int i = 0; i < 3; i++) begin
      exp_block = ref_encode(fields[i]);
      if (exp_block !== blocks[i]) begin
        $error("tb_harq_tx: reference encoder gives %h for worked block %0d, not %h", exp_block, i,
               blocks[i]);
        errors++;
      end
    end
    check = {8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (ref_crc32(check) != 32'hCBF4_3926) begin
      $error("tb_harq_tx: reference CRC-32 of 123456789 is %h", ref_crc32(check));
      errors++;
    end
  endtask

  // MODEL
  logic      harq_on;
  int        m_epoch;
  int        m_last_num;
  logic      m_sent_open;
  logic      m_last_valid;
  int        m_last_bank;
  int        m_wr_bank;
  int        m_bank_blocks[     2];
  fec_mode_e m_bank_mode  [     2];
  values_t   m_vals       [     2] [MAX_BLOCKS*IRS_DEPTH];
  logic      m_pend;
  int        m_pend_num;
  fec_mode_e m_pend_mode;
  int        m_pend_bank;
  int        m_pend_block [     $];
  int        m_pend_lane  [     $];
  logic      m_held       [WINDOW];

  task automatic model_clear();
    m_sent_open      = 1'b0;
    m_last_valid     = 1'b0;
    m_pend           = 1'b0;
    m_bank_blocks[0] = 0;
    m_bank_blocks[1] = 0;
    m_pend_block.delete();
    m_pend_lane.delete();
    foreach (m_held[s]) m_held[s] = 1'b0;
  endtask

  // IR MONITOR
  beat_t       got_data    [$];
  logic        got_last    [$];
  logic        stream_open;
  int unsigned ready_pct;
  logic        ready_hold;

  logic        en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= 1'b0;
    end else begin
      en_q <= bst_hqt_en;
    end
  end

  always @(posedge clk) begin
    if (hqt_enc_en !== en_q) begin
      $error("tb_harq_tx: the encoder's HARQ enable does not follow the link's a cycle later");
      errors++;
    end
    if (rst_n && hqt_bst_ir_valid && bst_hqt_ir_ready) begin
      if (!stream_open) begin
        $error("tb_harq_tx: IR entry with no request taken at cycle %0d", cyc);
        errors++;
      end
      got_data.push_back(hqt_bst_ir_data);
      got_last.push_back(hqt_bst_ir_last);
    end
  end

  always @(negedge clk) begin
    bst_hqt_ir_ready <= !ready_hold && (rnd(100) < ready_pct);
  end

  // STIMULUS
  logic        trace;
  logic        force_all;  // the next request asks for every stored codeword
  int unsigned stat_requests                                                 [string];
  int unsigned stat_malformed                                                [string];
  int unsigned stat_entries;
  int unsigned stat_words;
  int unsigned stat_served;
  int unsigned stat_ranges_max;
  int unsigned stat_wrap;
  int unsigned stat_ready_max;
  int unsigned stat_cut_streams;
  int unsigned stat_saturated;
  int          burst_num;

  task automatic linkdown();
    @(negedge clk);
    bst_all_linkdown = 1'b1;
    model_clear();
    @(negedge clk);
    bst_all_linkdown = 1'b0;
    m_epoch = (m_epoch + 1 + int'(rnd(200))) % 256;
    bst_all_epoch = EPOCH_W'(m_epoch);
  endtask

  // Our burst: announced with its header, then the encoder's values block by block. With cut_lane
  // set, the link goes down after the burst's last beat, in the drain of the last block at that
  // lane. The encoder sees the enable a cycle late and stops a cycle after that, so its drain gives
  // that lane and the next, and nothing stores them. HARQ comes back after cut_low cycles, a
  // single one at a restart.
  int unsigned stat_cut_drains;

  task automatic send_burst(fec_mode_e mode, int nblocks, int cut_lane = -1, int cut_low = 1);
    int num;
    num = burst_num;
    burst_num = (burst_num + 1) % 65536;
    @(negedge clk);
    bst_hqt_burst_sent = 1'b1;
    bst_hqt_sent_num   = BURST_NUM_W'(num);
    bst_hqt_sent_epoch = EPOCH_W'(m_epoch);
    if (harq_on) begin
      m_last_num   = num;
      m_last_valid = 1'b0;
      m_sent_open  = 1'b1;
      m_pend       = 1'b0;
    end
    @(negedge clk);
    bst_hqt_burst_sent = 1'b0;
    if (mode == MODE_OFF) begin
      return;
    end
    repeat (int'(rnd(12))) @(negedge clk);
    for (int b = 0; b < nblocks; b++) begin
      for (int l = 0; l < IRS_DEPTH; l++) begin
        values_t v;
        if ((b == nblocks - 1) && (l == cut_lane)) begin
          bst_hqt_en = 1'b0;
          harq_on = 1'b0;
          bst_all_linkdown = 1'b1;
          model_clear();
          for (int k = 0; k < 2 || k < cut_low; k++) begin
            if (k == cut_low) begin
              bst_hqt_en = 1'b1;
              m_epoch = (m_epoch + 1) % 256;
              bst_all_epoch = EPOCH_W'(m_epoch);
            end
            enc_hqt_valid = (k < 2) && (l + k < IRS_DEPTH);
            enc_hqt_values.first = 1'b0;
            enc_hqt_values.lane = LANE_IDX_W'(l + k);
            enc_hqt_values.values = rnd_values();
            @(negedge clk);
            bst_all_linkdown = 1'b0;
          end
          enc_hqt_valid = 1'b0;
          if (!bst_hqt_en) begin
            bst_hqt_en = 1'b1;
            m_epoch = (m_epoch + 1) % 256;
            bst_all_epoch = EPOCH_W'(m_epoch);
          end
          harq_on = 1'b1;
          stat_cut_drains++;
          return;
        end
        v = rnd_values();
        enc_hqt_valid = 1'b1;
        enc_hqt_values.first = (b == 0) && (l == 0);
        enc_hqt_values.mode = mode;
        enc_hqt_values.block = IRS_BLK_W'(b);
        enc_hqt_values.lane = LANE_IDX_W'(l);
        enc_hqt_values.values = v;
        if (harq_on) begin
          if ((b == 0) && (l == 0)) begin
            m_wr_bank = 1 - m_wr_bank;
            m_bank_blocks[m_wr_bank] = 0;
            m_bank_mode[m_wr_bank] = mode;
            m_last_bank = m_wr_bank;
            m_last_valid = m_sent_open;
            m_sent_open = 1'b0;
          end
          if (b < mode_blocks(mode)) begin
            m_vals[m_wr_bank][b*IRS_DEPTH+l] = v;
            if (l == IRS_DEPTH - 1) begin
              m_bank_blocks[m_wr_bank] = b + 1;
            end
          end
        end
        @(negedge clk);
      end
      enc_hqt_valid = 1'b0;
      // A block period is longer than its drain
      repeat (int'(rnd(3))) @(negedge clk);
    end
    enc_hqt_valid = 1'b0;
  endtask

  // REQUEST SECTIONS
  typedef enum int {
    REQ_GOOD,
    REQ_BAD_CRC,
    REQ_WRONG_NUM,
    REQ_EMPTY,
    REQ_CUT,
    REQ_FLAGGED_BYTE,
    REQ_NOT_OURS,
    REQ_MALFORMED,
    REQ_BAD_LENGTH,
    REQ_BUSY
  } req_kind_e;

  int req_block[$];
  int req_lanes[$];
  int req_first[$];
  int req_count[$];

  function automatic void push_le(ref byte_q_t q, input int value, input int bytes);
    for (int i = 0; i < bytes; i++) begin
      q.push_back(8'(value >> (8 * i)));
    end
  endfunction

  task automatic gen_blocks(int stored);
    int nb;
    int blk;
    int style;
    req_block.delete();
    req_lanes.delete();
    style = force_all ? 1 : int'(rnd(20));
    if (style == 0) begin
      nb = 0;
    end else if ((style == 1) && (stored > 0)) begin
      // every stored codeword, and one block past them
      for (int b = 0; b <= stored && b < 4096; b++) begin
        req_block.push_back(b);
        req_lanes.push_back(32'hFFFF);
      end
      stat_saturated += (stored * IRS_DEPTH > COUNT_MAX) ? 1 : 0;
      return;
    end else if (style < 7) begin
      // Around the last stored block
      blk = (stored > 3) ? stored - 3 : 0;
      for (int i = 0; i < 7; i++) begin
        req_block.push_back(blk + i);
        req_lanes.push_back(int'(rnd(65536)) | 1);
      end
      return;
    end else if (style < 10) begin
      nb = 1 + int'(rnd(6));
    end else begin
      nb = 1 + int'(rnd(40));
    end
    blk = int'(rnd(3)) == 0 ? int'(rnd(stored + 4)) : int'(rnd(4));
    for (int i = 0; i < nb && blk < 4096; i++) begin
      int lanes;
      lanes = int'(rnd(65536));
      if (IRS_DEPTH < 16 && rnd(4) != 0) begin
        lanes &= (1 << IRS_DEPTH) - 1;
      end
      if (lanes == 0) begin
        lanes = 1 << rnd(IRS_DEPTH);
      end
      req_block.push_back(blk);
      req_lanes.push_back(lanes);
      blk += 1 + ((rnd(4) == 0) ? int'(rnd(stored / 4 + 2)) : int'(rnd(2)));
    end
  endtask

  task automatic gen_ranges();
    int origin;
    int pos;
    int target;
    int style;
    int gap_max;
    int len_max;
    req_first.delete();
    req_count.delete();
    origin = int'(rnd(65536));
    style  = int'(rnd(12));
    if (style == 0) begin
      return;
    end
    if (style == 1) begin
      // One range over the whole window from an unaligned origin
      req_first.push_back(origin);
      req_count.push_back(WINDOW);
      if ((origin % 64) != 0) stat_wrap++;
      return;
    end
    if ((style == 2) && (HARQ_HELD >= 64)) begin
      // Sixteen ranges spread over half the window, then the rest packed:
      // the deepest wait in the range FIFO
      pos = 0;
      for (int i = 0; i < 16; i++) begin
        req_first.push_back((origin + pos) % 65536);
        req_count.push_back(1);
        pos += WINDOW / 32;
      end
      while ((req_first.size() < HARQ_HELD) && (pos + 2 < WINDOW)) begin
        pos += 1;
        req_first.push_back((origin + pos) % 65536);
        req_count.push_back(1);
        pos += 1;
      end
      return;
    end
    case (int'(rnd(
        4
    )))
      0: begin
        target  = HARQ_HELD;
        gap_max = 2;
        len_max = 2;
      end
      1: begin
        target  = 1 + int'(rnd(16));
        gap_max = WINDOW / 16;
        len_max = WINDOW / 32;
      end
      2: begin
        target  = 1 + int'(rnd(HARQ_HELD));
        gap_max = 8;
        len_max = 8;
      end
      default: begin
        target  = 1 + int'(rnd(40));
        gap_max = 64;
        len_max = 70;
      end
    endcase
    pos = 0;
    for (int i = 0; i < target; i++) begin
      int gap;
      int len;
      gap = (i == 0) ? 0 : 1 + int'(rnd(gap_max));
      len = 1 + int'(rnd(len_max));
      if (pos + gap >= WINDOW) break;
      if (pos + gap + len > WINDOW) len = WINDOW - pos - gap;
      req_first.push_back((origin + pos + gap) % 65536);
      req_count.push_back(len);
      pos += gap + len;
    end
    if ((pos == WINDOW) && ((origin % 64) != 0)) stat_wrap++;
  endtask

  // A section with a good CRC that breaks the format
  int    malformed_zero;
  int    malformed_len;  // 1: req_len, 2: ack_len one to three bytes over
  string malformed_name;

  task automatic malform();
    int k;
    malformed_zero = 0;
    malformed_len  = 0;
    case (int'(rnd(
        8
    )))
      0: begin
        malformed_name = "ranges falling";
        if (req_first.size() < 2) begin
          req_first.delete();
          req_count.delete();
          req_first.push_back(100);
          req_count.push_back(3);
          req_first.push_back(100);
          req_count.push_back(1);
        end else begin
          k = 1 + int'(rnd(req_first.size() - 1));
          req_first[k] = req_first[k-1];
        end
      end
      1: begin
        malformed_name = "range of no seqs";
        if (req_first.size() == 0) begin
          req_first.push_back(int'(rnd(65536)));
          req_count.push_back(0);
        end else begin
          req_count[rnd(req_first.size())] = 0;
        end
      end
      2: begin
        malformed_name = "range past window";
        req_first.delete();
        req_count.delete();
        req_first.push_back(int'(rnd(65536)));
        req_count.push_back(WINDOW + 1 + int'(rnd(64)));
      end
      3: begin
        malformed_name = "blocks falling";
        if (req_block.size() < 2) begin
          req_block.delete();
          req_lanes.delete();
          req_block.push_back(1);
          req_lanes.push_back(1);
          req_block.push_back(1);
          req_lanes.push_back(2);
        end else begin
          k = 1 + int'(rnd(req_block.size() - 1));
          req_block[k] = req_block[k-1] - int'(rnd(2));
          if (req_block[k] < 0) req_block[k] = 0;
        end
      end
      4: begin
        malformed_name = "block bits 15:12";
        if (req_block.size() == 0) begin
          req_block.push_back(0);
          req_lanes.push_back(1);
        end
        k = int'(rnd(req_block.size()));
        req_block[k] = (req_block[k] & 12'hFFF) | ((1 + int'(rnd(15))) << 12);
      end
      5: begin
        malformed_name = "head bytes 6 and 7";
        malformed_zero = 1 + int'(rnd(255));
      end
      6: begin
        malformed_name = "req_len not of words";
        malformed_len  = 1;
      end
      default: begin
        malformed_name = "ack_len not of words";
        malformed_len  = 2;
      end
    endcase
  endtask

  function automatic byte_q_t build_section(int num, int extra_words);
    byte_q_t q;
    logic [31:0] crc;
    push_le(q, num, 2);
    push_le(q, req_block.size(), 2);
    push_le(q, req_first.size(), 2);
    push_le(q, 0, 2);
    foreach (req_block[i]) begin
      push_le(q, (req_block[i] & 16'hFFFF) | (req_lanes[i] << 16), 4);
    end
    foreach (req_first[i]) begin
      push_le(q, req_first[i] | (req_count[i] << 16), 4);
    end
    for (int i = 0; i < extra_words; i++) begin
      push_le(q, int'(rnd(32'hFFFF_FFFF)), 4);
    end
    crc = ref_crc32(q);
    push_le(q, int'(crc), 4);
    return q;
  endfunction

  // Region of the peer's burst: ACK section, request section, the rest
  task automatic send_region(burst_hdr_t hdr, byte_q_t region, int fail_byte);
    int beats;
    beats = (region.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int i = 0; i < beats; i++) begin
      beat_t        data;
      logic  [63:0] fail;
      repeat ((rnd(
          4
      ) == 0) ? int'(rnd(
          4
      )) : 0) begin
        dec_hqt_valid = 1'b0;
        @(negedge clk);
      end
      data = '0;
      fail = '0;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (i * BEAT_BYTES + b < region.size()) begin
          data[8*b+:8] = region[i*BEAT_BYTES+b];
        end
        if (i * BEAT_BYTES + b == fail_byte) begin
          fail[b] = 1'b1;
        end
      end
      if (i == 0) begin
        hrx_hqt_region_hdr = hdr;
      end
      dec_hqt_valid = 1'b1;
      dec_hqt_data  = data;
      dec_hqt_fail  = fail;
      dec_hqt_first = i == 0;
      dec_hqt_last  = i == beats - 1;
      @(negedge clk);
    end
    dec_hqt_valid = 1'b0;
    dec_hqt_first = 1'b0;
    dec_hqt_last  = 1'b0;
  endtask

  // The held bits that the model expects and the unit answers, every word of the window
  task automatic check_held(string when);
    int order[$];
    int prev;
    for (int w = 0; w < WORDS; w++) order.push_back(w);
    for (int w = WORDS - 1; w > 0; w--) begin
      int j;
      int t;
      j = int'(rnd(w + 1));
      t = order[w];
      order[w] = order[j];
      order[j] = t;
    end
    prev = -1;
    for (int i = 0; i <= WORDS; i++) begin
      @(negedge clk);
      if (prev >= 0) begin
        logic [63:0] expect_bits;
        for (int b = 0; b < 64; b++) expect_bits[b] = m_held[prev*64+b];
        if (hqt_buf_held_rd_data !== expect_bits) begin
          $error("tb_harq_tx: %s: held word %0d is %h, expected %h", when, prev,
                 hqt_buf_held_rd_data, expect_bits);
          errors++;
        end
        stat_words++;
      end
      if (i < WORDS) begin
        buf_hqt_held_rd_en   = 1'b1;
        buf_hqt_held_rd_addr = 7'(order[i]);
        prev                 = order[i];
      end else begin
        buf_hqt_held_rd_en = 1'b0;
      end
    end
  endtask

  task automatic wait_ready(string when, int unsigned end_cyc);
    int unsigned start;
    repeat (8) @(negedge clk);
    start = cyc;
    while (!(hqt_buf_list_ready && hqt_bst_ir_count_valid) && (cyc - start < READY_WAIT)) begin
      @(negedge clk);
    end
    if (!(hqt_buf_list_ready && hqt_bst_ir_count_valid)) begin
      $error("tb_harq_tx: %s: list not ready %0d cycles after the region", when, READY_WAIT);
      errors++;
    end
    if (cyc - end_cyc > stat_ready_max) stat_ready_max = cyc - end_cyc;
  endtask

  task automatic check_count(string when);
    int exp_count;
    exp_count = m_pend ? m_pend_block.size() : 0;
    if (exp_count > COUNT_MAX) exp_count = COUNT_MAX;
    if (int'(hqt_bst_ir_count) != exp_count) begin
      $error("tb_harq_tx: %s: IR count %0d, expected %0d", when, hqt_bst_ir_count, exp_count);
      errors++;
    end
  endtask

  // One peer burst with a request of the given kind
  task automatic peer_burst(req_kind_e kind, logic stream_busy);
    burst_hdr_t  hdr;
    byte_q_t     region;
    byte_q_t     section;
    int          ack_len;
    int          tail;
    int          num;
    int          fail_byte;
    int          stored;
    logic        ours;
    logic        pass;
    int unsigned end_cyc;

    stat_requests[kind.name()]++;
    num = m_last_num;
    if (kind == REQ_WRONG_NUM) begin
      num = (m_last_num + 1 + int'(rnd(65535))) % 65536;
    end
    stored = m_last_valid ? m_bank_blocks[m_last_bank] : int'(rnd(MAX_BLOCKS));
    gen_blocks(stored);
    gen_ranges();
    if (req_first.size() > stat_ranges_max) stat_ranges_max = req_first.size();
    if (kind == REQ_MALFORMED) begin
      malform();
    end
    section = build_section(num, 0);
    if ((kind == REQ_MALFORMED) && (malformed_zero != 0)) begin
      // Bytes 6 and 7 of the head must be zero; the CRC is made again
      section[6] = 8'(malformed_zero);
      repeat (4) void'(section.pop_back());
      push_le(section, int'(ref_crc32(section)), 4);
    end
    if (kind == REQ_BAD_CRC) begin
      int at;
      at = int'(rnd(section.size()));
      section[at] ^= 8'(1 << rnd(8));
    end
    if (kind == REQ_BAD_LENGTH) begin
      section = build_section(num, 1 + int'(rnd(3)));
    end

    ack_len = ACK_HEAD_BYTES + CRC32_BYTES + 4 * int'(rnd(rnd(2) == 0 ? 300 : 20));
    tail = int'(rnd(200));
    hdr = '0;
    hdr.btype = (rnd(2) == 0) ? BURST_DATA : BURST_ACK_REQ;
    hdr.epoch = EPOCH_W'(m_epoch);
    hdr.mode = MODE_RS223;
    hdr.ack_len = 16'(ack_len);
    hdr.req_len = (kind == REQ_EMPTY) ? 16'd0 : 16'(section.size());
    if ((kind == REQ_MALFORMED) && (malformed_len == 1)) begin
      hdr.req_len += 16'(1 + rnd(3));
    end
    if ((kind == REQ_MALFORMED) && (malformed_len == 2)) begin
      hdr.ack_len += 16'(1 + rnd(3));
    end
    if (kind == REQ_NOT_OURS) begin
      if (rnd(2) == 0) begin
        hdr.btype = (rnd(2) == 0) ? BURST_SETUP : BURST_SETUP_ACK;
      end else begin
        hdr.epoch = EPOCH_W'(m_epoch + 1 + int'(rnd(254)));
      end
    end
    for (int i = 0; i < ack_len; i++) region.push_back(8'(rnd(256)));
    if (kind != REQ_EMPTY) begin
      foreach (section[i]) region.push_back(section[i]);
    end
    for (int i = 0; i < tail; i++) region.push_back(8'(rnd(256)));
    if (kind == REQ_CUT) begin
      int keep;
      keep = ack_len + int'(rnd(section.size()));
      if (rnd(4) == 0) keep = 1 + int'(rnd(ack_len));
      while (region.size() > keep) void'(region.pop_back());
    end
    fail_byte = -1;
    if (kind == REQ_FLAGGED_BYTE) begin
      fail_byte = ack_len + int'(rnd(section.size()));
    end else if (rnd(4) == 0) begin
      // a failed byte of the ACK section changes nothing here
      fail_byte = int'(rnd(ack_len));
    end

    // Expected outcome
    ours = harq_on && (hdr.btype == BURST_DATA || hdr.btype == BURST_ACK_REQ) &&
           (int'(hdr.epoch) == m_epoch);
    pass = ours && (kind inside {REQ_GOOD, REQ_WRONG_NUM, REQ_BUSY});
    if (kind == REQ_MALFORMED) stat_malformed[malformed_name]++;
    if (ours && !pass) begin
      foreach (m_held[s]) m_held[s] = 1'b0;
    end
    if (pass) begin
      foreach (m_held[s]) m_held[s] = 1'b0;
      foreach (req_first[i]) begin
        for (int c = 0; c < req_count[i]; c++) begin
          m_held[(req_first[i]+c)%WINDOW] = 1'b1;
        end
      end
      if ((num == m_last_num) && m_last_valid && !stream_busy) begin
        m_pend_block.delete();
        m_pend_lane.delete();
        foreach (req_block[i]) begin
          for (int l = 0; l < IRS_DEPTH; l++) begin
            if (((req_lanes[i] >> l) & 1) && (req_block[i] < m_bank_blocks[m_last_bank])) begin
              m_pend_block.push_back(req_block[i]);
              m_pend_lane.push_back(l);
            end
          end
        end
        m_pend = m_pend_block.size() != 0;
        m_pend_num = num;
        m_pend_bank = m_last_bank;
        m_pend_mode = m_bank_mode[m_last_bank];
        stat_served++;
      end
    end

    if (trace) begin
      $display(
          "tb_harq_tx: cycle %0d: %s for burst %0d (ours %0b, pass %0b), ack_len %0d, %0d blocks, %0d ranges",
          cyc, kind.name(), num, ours, pass, ack_len, req_block.size(), req_first.size());
      foreach (req_first[i]) begin
        if (i < 4 || i + 2 > req_first.size()) begin
          $display("tb_harq_tx:   range %0d: %0d + %0d", i, req_first[i], req_count[i]);
        end
      end
    end
    send_region(hdr, region, fail_byte);
    end_cyc = cyc;
    wait_ready(kind.name(), end_cyc);
    check_count(kind.name());
    check_held(kind.name());
  endtask

  // Take the pending request and check what comes out. A link-down while it
  // runs cuts the stream: what came before must still be right.
  task automatic take_and_check(int take, logic cut);
    beat_t       exp_beats[$];
    int          n;
    int unsigned start;
    n = 0;
    if (m_pend && (take != 0)) begin
      n = (take < m_pend_block.size()) ? take : m_pend_block.size();
      for (int i = 0; i < n; i++) begin
        exp_beats.push_back(ref_entry(
                            m_pend_num,
                            m_pend_block[i],
                            m_pend_lane[i],
                            m_pend_mode,
                            m_vals[m_pend_bank][m_pend_block[i]*IRS_DEPTH+m_pend_lane[i]]
                            ));
      end
    end
    got_data.delete();
    got_last.delete();
    stream_open = 1'b1;
    @(negedge clk);
    bst_hqt_ir_take = 1'b1;
    bst_hqt_ir_take_count = IR_CNT_W'(take);
    m_pend = 1'b0;
    @(negedge clk);
    bst_hqt_ir_take = 1'b0;
    start = cyc;
    while ((got_data.size() < n) && (cyc - start < 40 * n + 1000) && !(cut && bst_all_linkdown)) begin
      @(negedge clk);
    end
    if (cut) begin
      while (cyc - start < 200) @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (!cut && (got_data.size() != n)) begin
      $error("tb_harq_tx: %0d IR entries, expected %0d", got_data.size(), n);
      errors++;
    end
    if (cut && (got_data.size() < n)) stat_cut_streams++;
    if (got_data.size() > n) begin
      $error("tb_harq_tx: %0d IR entries, more than the %0d taken", got_data.size(), n);
      errors++;
    end
    for (int i = 0; i < got_data.size() && i < n; i++) begin
      if (got_data[i] !== exp_beats[i]) begin
        $error("tb_harq_tx: IR entry %0d of %0d (block %0d lane %0d) differs:\n got %h\n exp %h",
               i, n, m_pend_block[i], m_pend_lane[i], got_data[i], exp_beats[i]);
        errors++;
      end
      if (got_last[i] !== (i == n - 1)) begin
        $error("tb_harq_tx: IR entry %0d of %0d has last %0b", i, n, got_last[i]);
        errors++;
      end
      stat_entries++;
    end
    stream_open = 1'b0;
    check_count("after take");
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned steps;
    logic        burst_ready;

    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("STEPS=%d", steps)) begin
      steps = 60;
    end
    rng_q = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd(2));

    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    harq_on = 1'b1;
    bst_hqt_en = 1'b1;
    bst_all_linkdown = 1'b0;
    m_epoch = int'(rnd(256));
    bst_all_epoch = EPOCH_W'(m_epoch);
    bst_hqt_burst_sent = 1'b0;
    bst_hqt_sent_num = '0;
    bst_hqt_sent_epoch = '0;
    enc_hqt_valid = 1'b0;
    enc_hqt_values = '0;
    hrx_hqt_region_hdr = '0;
    dec_hqt_valid = 1'b0;
    dec_hqt_data = '0;
    dec_hqt_fail = '0;
    dec_hqt_first = 1'b0;
    dec_hqt_last = 1'b0;
    buf_hqt_held_rd_en = 1'b0;
    buf_hqt_held_rd_addr = '0;
    bst_hqt_ir_take = 1'b0;
    bst_hqt_ir_take_count = '0;
    stream_open = 1'b0;
    ready_pct = 100;
    ready_hold = 1'b0;
    burst_num = int'(rnd(65536));
    m_wr_bank = 1;
    m_last_num = 0;
    m_last_bank = 0;
    m_bank_mode[0] = MODE_OFF;
    m_bank_mode[1] = MODE_OFF;
    model_clear();
    stat_entries = 0;
    stat_words = 0;
    stat_served = 0;
    stat_ranges_max = 0;
    stat_wrap = 0;
    stat_ready_max = 0;
    stat_cut_streams = 0;
    stat_saturated = 0;
    force_all = 1'b0;

    self_test();
    $display(
        "tb_harq_tx: BUF_BYTES %0d, depth %0d, %0d stored blocks at RS(255,223), window %0d, seed %0d",
        BUF_BYTES, IRS_DEPTH, MAX_BLOCKS, WINDOW, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check_held("after reset");

    // Every codeword of a full burst asked for and taken: the count saturates
    // where the store holds more than an IR count can name
    send_burst(MODE_RS223, MAX_BLOCKS);
    force_all = 1'b1;
    peer_burst(REQ_GOOD, 1'b0);
    force_all = 1'b0;
    take_and_check(int'(hqt_bst_ir_count), 1'b0);
    $display("tb_harq_tx: full burst: %0d codewords stored, %0d IR entries sent",
             MAX_BLOCKS * IRS_DEPTH, stat_entries);

    burst_ready = 1'b0;
    for (int step = 0; step < int'(steps); step++) begin
      fec_mode_e mode;
      int        nblocks;
      req_kind_e kind;
      int        pick;

      ready_pct = (rnd(3) == 0) ? 30 + rnd(60) : 100;

      // Our burst, unless the last take already sent it
      if (!burst_ready) begin
        mode = fec_mode_e'(rnd(8) == 0 ? 0 : 1 + rnd(3));
        nblocks = (rnd(3) == 0) ? mode_blocks(mode) - 1 + int'(rnd(4)) : 1 + int'(rnd(12));
        send_burst(mode, nblocks);
        check_count("after our burst");
      end
      burst_ready = 1'b0;

      // The peer's answer
      pick = int'(rnd(100));
      if (pick < 45) kind = REQ_GOOD;
      else if (pick < 52) kind = REQ_BAD_CRC;
      else if (pick < 59) kind = REQ_WRONG_NUM;
      else if (pick < 65) kind = REQ_EMPTY;
      else if (pick < 71) kind = REQ_CUT;
      else if (pick < 74) kind = REQ_FLAGGED_BYTE;
      else if (pick < 78) kind = REQ_NOT_OURS;
      else if (pick < 86) kind = REQ_MALFORMED;
      else if (pick < 90) kind = REQ_BAD_LENGTH;
      else kind = REQ_GOOD;
      peer_burst(kind, 1'b0);

      // Take it, with our next burst's values written beside the stream, or
      // send the next burst without it, or take the link down
      pick = int'(rnd(100));
      if (pick < 6) begin
        linkdown();
        check_count("after link-down");
        check_held("after link-down");
      end else if (pick < 10 && m_pend) begin
        fork
          take_and_check(int'(hqt_bst_ir_count), 1'b1);
          begin
            repeat (2 + int'(rnd(20))) @(negedge clk);
            linkdown();
          end
        join
        check_held("after link-down in a stream");
      end else if (pick < 14) begin
        // HARQ off for a while: nothing stored, empty list, no entries
        @(negedge clk);
        bst_hqt_en = 1'b0;
        harq_on = 1'b0;
        model_clear();
        send_burst(MODE_RS239, 2);
        peer_burst(REQ_GOOD, 1'b0);
        check_count("HARQ inactive");
        @(negedge clk);
        bst_hqt_en = 1'b1;
        harq_on = 1'b1;
        m_epoch = (m_epoch + 1) % 256;
        bst_all_epoch = EPOCH_W'(m_epoch);
      end else if (pick < 20 && m_pend) begin
        // A request judged while entries are still going out is not served
        int take;
        take = 1 + int'(rnd(int'(hqt_bst_ir_count)));
        ready_hold = 1'b1;
        fork
          take_and_check(take, 1'b0);
          begin
            repeat (4) @(negedge clk);
            peer_burst(REQ_BUSY, 1'b1);
            ready_hold = 1'b0;
          end
        join
      end else if (pick < 28) begin
        // Not taken: the next burst drops it
        mode = fec_mode_e'(1 + rnd(3));
        send_burst(mode, 1 + int'(rnd(6)));
        check_count("next burst without the request");
        burst_ready = 1'b1;
      end else begin
        int take;
        take = int'(hqt_bst_ir_count);
        if (rnd(4) == 0) take = int'(rnd(take + 1));
        mode = fec_mode_e'(1 + rnd(3));
        nblocks = (rnd(4) == 0) ? mode_blocks(mode) - 1 + int'(rnd(4)) : 1 + int'(rnd(12));
        fork
          take_and_check(take, 1'b0);
          begin
            repeat (int'(rnd(6))) @(negedge clk);
            send_burst(mode, nblocks);
          end
        join
        burst_ready = 1'b1;
      end
    end

    // DRAIN CUT BY A LINK-DOWN RIGHT AFTER OUR BURST'S LAST BEAT, THEN A BURST SERVED
    stat_cut_drains = 0;
    for (int r = 0; r < 4; r++) begin
      send_burst(fec_mode_e'(1 + rnd(3)), 1 + int'(rnd(4)), 1 + int'(rnd(IRS_DEPTH - 1)),
                 (r % 2 == 0) ? 1 : 3 + int'(rnd(10)));
      check_count("after a drain cut by link-down");
      send_burst(fec_mode_e'(1 + rnd(3)), 1 + int'(rnd(6)));
      check_count("after the burst that follows a cut drain");
      peer_burst(REQ_GOOD, 1'b0);
      take_and_check(int'(hqt_bst_ir_count), 1'b0);
    end
    $display("tb_harq_tx: %0d drains cut by a link-down", stat_cut_drains);
    if (stat_cut_drains != 4) begin
      $error("tb_harq_tx: a drain was not cut");
      errors++;
    end

    $display("tb_harq_tx: requests by kind:");
    foreach (stat_requests[k]) $display("tb_harq_tx:   %s %0d", k, stat_requests[k]);
    foreach (stat_malformed[k]) $display("tb_harq_tx:   malformed, %s %0d", k, stat_malformed[k]);
    $display("tb_harq_tx: %0d served, %0d IR entries checked, %0d held words checked", stat_served,
             stat_entries, stat_words);
    $display(
        "tb_harq_tx: most ranges %0d, window-wide lists %0d, streams cut by link-down %0d, saturated counts %0d",
        stat_ranges_max, stat_wrap, stat_cut_streams, stat_saturated);
    $display("tb_harq_tx: list ready at most %0d cycles after the region's last beat",
             stat_ready_max);
    if (stat_served == 0 || stat_entries == 0) begin
      $error("tb_harq_tx: no request was served");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_harq_tx: FAILED with %0d errors", errors);
    end
    $display("tb_harq_tx: PASSED (BUF_BYTES %0d, depth %0d, seed %0d, %0d steps)", BUF_BYTES,
             IRS_DEPTH, seed, steps);
    $finish;
  end

endmodule
