// HARQ sender: redundancy store, request parser, peer-held list and IR section source.
module bnh_harq_tx
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 2 * 1024 * 1024,
    parameter int unsigned IRS_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Link
    input  logic               bst_hqt_en,        // HARQ active on the link
    input  logic               bst_all_linkdown,
    input  logic [EPOCH_W-1:0] bst_all_epoch,
    output logic               hqt_enc_en,

    // Our bursts, each announced once with its header beat
    input logic                   bst_hqt_burst_sent,
    input logic [BURST_NUM_W-1:0] bst_hqt_sent_num,
    input logic [    EPOCH_W-1:0] bst_hqt_sent_epoch,

    // Redundancy values of our codewords
    input logic       enc_hqt_valid,
    input ir_values_t enc_hqt_values,

    // Decoded region of the peer's burst
    input burst_hdr_t                  hrx_hqt_region_hdr,
    input logic                        dec_hqt_valid,
    input logic       [    BEAT_W-1:0] dec_hqt_data,
    input logic       [BEAT_BYTES-1:0] dec_hqt_fail,
    input logic                        dec_hqt_first,
    input logic                        dec_hqt_last,

    // Peer-held list
    output logic        hqt_buf_list_ready,
    input  logic        buf_hqt_held_rd_en,
    input  logic [ 6:0] buf_hqt_held_rd_addr,
    output logic [63:0] hqt_buf_held_rd_data,

    // IR section
    output logic                hqt_bst_ir_count_valid,
    output logic [IR_CNT_W-1:0] hqt_bst_ir_count,
    input  logic                bst_hqt_ir_take,
    input  logic [IR_CNT_W-1:0] bst_hqt_ir_take_count,
    output logic                hqt_bst_ir_valid,
    output logic [  BEAT_W-1:0] hqt_bst_ir_data,
    output logic                hqt_bst_ir_last,
    input  logic                bst_hqt_ir_ready
);

  // SIZES
  localparam int unsigned STORE_BYTES_MAX = 1024 * 1024;
  localparam int unsigned STORE_BYTES = (BUF_BYTES < STORE_BYTES_MAX) ? BUF_BYTES : STORE_BYTES_MAX;
  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned HARQ_HELD = 2 * (BUF_BYTES / HARQ_KEEP_BYTES);
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 4;

  // IRS blocks that cover the first STORE_BYTES region bytes at k data bytes a lane
  function automatic int unsigned store_blocks(int unsigned k);
    return (STORE_BYTES + IRS_DEPTH * k - 1) / (IRS_DEPTH * k);
  endfunction

  localparam int unsigned STORE_BLOCKS = store_blocks(223);
  localparam int unsigned BLK_IDX_W = $clog2(STORE_BLOCKS);
  localparam int unsigned LANE_W = $clog2(IRS_DEPTH);
  localparam int unsigned STORE_AW = BLK_IDX_W + LANE_W - 1;
  localparam int unsigned STORE_WORDS = STORE_BLOCKS * IRS_DEPTH / 2;  // two codewords a word
  localparam int unsigned VALUES_W = IR_VALUES * 8;
  localparam int unsigned LIST_WORDS = (STORE_BLOCKS + BEAT_WORDS - 1) / BEAT_WORDS + 1;
  localparam int unsigned LIST_AW = $clog2(LIST_WORDS);
  localparam int unsigned ENTRY_W = BLK_IDX_W + IRS_DEPTH;
  localparam int unsigned CW_CNT_W = $clog2(BEAT_WORDS * IRS_DEPTH + 1);
  localparam int unsigned LIST_W = CW_CNT_W + BEAT_WORDS * ENTRY_W;
  localparam int unsigned RANGE_BEATS = (HARQ_HELD + BEAT_WORDS - 1) / BEAT_WORDS + 2;
  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned REL_W = SLOT_W + 1;
  localparam int unsigned WORD_AW = SLOT_W - 6;
  localparam int unsigned RANGE_BEAT_W = BEAT_WORDS * (1 + 2 * REL_W);

  localparam logic [BLK_IDX_W:0] LIMIT_RS249 = (BLK_IDX_W + 1)'(store_blocks(249));
  localparam logic [BLK_IDX_W:0] LIMIT_RS239 = (BLK_IDX_W + 1)'(store_blocks(239));
  localparam logic [BLK_IDX_W:0] LIMIT_RS223 = (BLK_IDX_W + 1)'(STORE_BLOCKS);

  // Blocks of a burst in this mode whose codewords are stored
  function automatic logic [BLK_IDX_W:0] mode_limit(fec_mode_e mode);
    case (mode)
      MODE_RS249: return LIMIT_RS249;
      MODE_RS239: return LIMIT_RS239;
      MODE_RS223: return LIMIT_RS223;
      default: return '0;
    endcase
  endfunction

  // Link-down, restart or HARQ inactive: nothing stored, no list, no entries
  logic clr;

  assign clr = bst_all_linkdown || !bst_hqt_en;

  // The encoder's enable comes from a flop, so that bst_hqt_en does not pass
  // this unit. The level never changes while our burst's beats go out. A drain
  // that meets a fall of bst_hqt_en can give two more values, and the write
  // drops both by clr and the registered enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hqt_enc_en <= 1'b0;
    end else begin
      hqt_enc_en <= bst_hqt_en;
    end
  end

  // BURSTS SENT AND BANKS
  // A burst is announced with its header beat, before its first values. The
  // first values then switch the write bank and tie it to that burst. A burst
  // sent without values (FEC off) leaves no bank to serve.
  logic wr_valid;
  ir_values_t wr_values;
  logic wr_bank;  // bank of the burst being encoded
  logic wr_bank_now;
  fec_mode_e [1:0] bank_mode;
  logic [1:0][BLK_IDX_W:0] bank_blocks;  // blocks stored, from block 0
  logic sent_open;  // announced burst whose first values have not come
  logic [BURST_NUM_W-1:0] last_num;  // our last burst sent
  logic [EPOCH_W-1:0] last_epoch;
  logic last_valid;  // its values are in last_bank
  logic last_bank;
  logic wr_first;
  logic wr_store;
  logic wr_odd;
  logic [VALUES_W-1:0] even_values;
  logic [STORE_AW-1:0] wr_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= enc_hqt_valid && hqt_enc_en && !clr;
    end
  end

  always_ff @(posedge clk) begin
    if (enc_hqt_valid) begin
      wr_values <= enc_hqt_values;
    end
  end

  assign wr_first = wr_valid && wr_values.first && !clr;
  assign wr_bank_now = wr_first ? !wr_bank : wr_bank;
  assign wr_store = wr_valid && !clr && (IRS_BLK_W'(wr_values.block) < IRS_BLK_W'(mode_limit(
      wr_values.mode
  )));
  assign wr_odd = wr_values.lane[0];
  assign wr_addr = {wr_values.block[BLK_IDX_W-1:0], wr_values.lane[LANE_W-1:1]};

  always_ff @(posedge clk) begin
    if (wr_valid && !wr_odd) begin
      even_values <= wr_values.values;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank     <= 1'b0;
      bank_mode   <= {MODE_OFF, MODE_OFF};
      bank_blocks <= '0;
      sent_open   <= 1'b0;
      last_num    <= '0;
      last_epoch  <= '0;
      last_valid  <= 1'b0;
      last_bank   <= 1'b0;
    end else if (clr) begin
      bank_blocks <= '0;
      sent_open   <= 1'b0;
      last_valid  <= 1'b0;
    end else begin
      if (wr_first) begin
        wr_bank               <= !wr_bank;
        bank_mode[!wr_bank]   <= wr_values.mode;
        bank_blocks[!wr_bank] <= '0;
        last_bank             <= !wr_bank;
        last_valid            <= sent_open;
        sent_open             <= 1'b0;
      end
      if (wr_store && (wr_values.lane == LANE_IDX_W'(IRS_DEPTH - 1))) begin
        bank_blocks[wr_bank_now] <= (BLK_IDX_W + 1)'(wr_values.block) + (BLK_IDX_W + 1)'(1);
      end
      if (bst_hqt_burst_sent) begin
        last_num   <= bst_hqt_sent_num;
        last_epoch <= bst_hqt_sent_epoch;
        last_valid <= 1'b0;
        sent_open  <= 1'b1;
      end
    end
  end

  // REDUNDANCY STORE
  // One single-port RAM per bank: the encoder writes one bank while the IR
  // source reads the other
  logic                                store_rd_en;
  logic [STORE_AW-1:0]                 store_rd_addr;
  logic                                store_rd_bank;
  logic [         1:0][2*VALUES_W-1:0] store_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_wr;
    logic bank_rd;
    assign bank_wr = wr_store && wr_odd && (wr_bank_now == 1'(b));
    assign bank_rd = store_rd_en && (store_rd_bank == 1'(b));

    bnh_ram_sp #(
        .DEPTH(STORE_WORDS),
        .WIDTH(2 * VALUES_W)
    ) u_store (
        .clk  (clk),
        .en   (bank_wr || bank_rd),
        .we   (bank_wr),
        .addr (bank_wr ? wr_addr : store_rd_addr),
        .wdata({wr_values.values, even_values}),
        .rdata(store_rdata[b])
    );
  end

  // REQUEST PARSER
  logic                    srv_ok;
  logic                    req_opened;
  logic                    req_start;
  logic                    list_wr_en;
  logic [     LIST_AW-1:0] list_wr_word;
  logic [      LIST_W-1:0] list_wr_data;
  logic                    range_push;
  logic [RANGE_BEAT_W-1:0] range_beat;
  logic [     WORD_AW-1:0] range_origin;
  logic                    req_done;
  logic                    req_pass;
  logic                    req_named;
  logic [ BURST_NUM_W-1:0] req_num;
  logic [    IR_CNT_W-1:0] req_count;
  logic [       LIST_AW:0] req_words;

  assign srv_ok = last_valid && (last_epoch == bst_all_epoch);

  bnh_harq_tx_req #(
      .WINDOW    (WINDOW),
      .IRS_DEPTH (IRS_DEPTH),
      .BLK_IDX_W (BLK_IDX_W),
      .LIST_WORDS(LIST_WORDS)
  ) u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (clr),
      .epoch       (bst_all_epoch),
      .region_hdr  (hrx_hqt_region_hdr),
      .in_valid    (dec_hqt_valid),
      .in_data     (dec_hqt_data),
      .in_fail     (dec_hqt_fail),
      .in_first    (dec_hqt_first),
      .in_last     (dec_hqt_last),
      .srv_ok      (srv_ok),
      .srv_num     (last_num),
      .srv_blocks  (bank_blocks[last_bank]),
      .opened      (req_opened),
      .start       (req_start),
      .list_wr_en  (list_wr_en),
      .list_wr_word(list_wr_word),
      .list_wr_data(list_wr_data),
      .range_push  (range_push),
      .range_beat  (range_beat),
      .range_origin(range_origin),
      .done        (req_done),
      .done_pass   (req_pass),
      .done_named  (req_named),
      .done_num    (req_num),
      .done_count  (req_count),
      .done_words  (req_words)
  );

  // SERVED REQUEST
  // The block list has two banks: the parser writes one while the other holds
  // the request waiting to be taken or being sent. A request that passes while
  // entries are being sent is not served, so the bank in use is never written.
  logic                        req_busy;  // a request of ours not yet judged
  logic                        srv_bank;  // list bank of the pending or streaming request
  logic                        parse_bank;
  logic                        parse_bank_now;
  logic                        pend;
  logic      [   IR_CNT_W-1:0] pend_count;
  logic      [      LIST_AW:0] pend_words;
  logic                        pend_store_bank;
  logic      [BURST_NUM_W-1:0] pend_num;
  fec_mode_e                   pend_mode;
  logic                        ir_busy;
  logic                        served;
  logic                        take_go;
  logic      [   IR_CNT_W-1:0] take_count;

  assign parse_bank_now = req_start ? !srv_bank : parse_bank;
  assign served = req_done && req_pass && req_named && srv_ok && (req_num == last_num) &&
                  !ir_busy && !bst_hqt_ir_take && !bst_hqt_burst_sent;
  assign take_go = bst_hqt_ir_take && pend && !ir_busy && (bst_hqt_ir_take_count != '0);
  assign take_count = (bst_hqt_ir_take_count < pend_count) ? bst_hqt_ir_take_count : pend_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_busy        <= 1'b0;
      srv_bank        <= 1'b0;
      parse_bank      <= 1'b1;
      pend            <= 1'b0;
      pend_count      <= '0;
      pend_words      <= '0;
      pend_store_bank <= 1'b0;
      pend_num        <= '0;
      pend_mode       <= MODE_OFF;
      store_rd_bank   <= 1'b0;
    end else if (clr) begin
      req_busy <= 1'b0;
      pend     <= 1'b0;
    end else begin
      if (req_opened) begin
        req_busy <= 1'b1;
      end else if (req_done) begin
        req_busy <= 1'b0;
      end
      parse_bank <= parse_bank_now;
      if (bst_hqt_ir_take || bst_hqt_burst_sent) begin
        pend <= 1'b0;
      end
      if (take_go) begin
        store_rd_bank <= pend_store_bank;
      end
      if (served) begin
        pend            <= req_count != '0;
        pend_count      <= req_count;
        pend_words      <= req_words;
        pend_store_bank <= last_bank;
        pend_num        <= req_num;
        pend_mode       <= bank_mode[last_bank];
        srv_bank        <= parse_bank_now;
      end
    end
  end

  assign hqt_bst_ir_count_valid = !req_busy;
  assign hqt_bst_ir_count = pend ? pend_count : '0;

  // BLOCK LIST
  logic               list_rd_en;
  logic [LIST_AW-1:0] list_rd_word;
  logic [ LIST_W-1:0] list_rd_data;

  bnh_ram_1r1w #(
      .DEPTH(2 << LIST_AW),
      .WIDTH(LIST_W)
  ) u_list (
      .clk    (clk),
      .wr_en  (list_wr_en),
      .wr_addr({parse_bank_now, list_wr_word}),
      .wr_data(list_wr_data),
      .rd_en  (list_rd_en),
      .rd_addr({srv_bank, list_rd_word}),
      .rd_data(list_rd_data)
  );

  // IR SOURCE
  logic [2*VALUES_W-1:0] store_rd_data;

  assign store_rd_data = store_rdata[store_rd_bank];

  bnh_harq_tx_ir #(
      .IRS_DEPTH (IRS_DEPTH),
      .BLK_IDX_W (BLK_IDX_W),
      .LIST_WORDS(LIST_WORDS)
  ) u_ir (
      .clk          (clk),
      .rst_n        (rst_n),
      .clr          (clr),
      .take         (take_go),
      .take_count   (take_count),
      .take_words   (pend_words),
      .take_num     (pend_num),
      .take_mode    (pend_mode),
      .busy         (ir_busy),
      .list_rd_en   (list_rd_en),
      .list_rd_word (list_rd_word),
      .list_rd_data (list_rd_data),
      .store_rd_en  (store_rd_en),
      .store_rd_addr(store_rd_addr),
      .store_rd_data(store_rd_data),
      .ir_valid     (hqt_bst_ir_valid),
      .ir_data      (hqt_bst_ir_data),
      .ir_last      (hqt_bst_ir_last),
      .ir_ready     (bst_hqt_ir_ready)
  );

  // PEER-HELD LIST
  logic held_building;

  bnh_harq_tx_held #(
      .WINDOW     (WINDOW),
      .RANGE_BEATS(RANGE_BEATS)
  ) u_held (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (clr),
      .start       (req_start),
      .range_push  (range_push),
      .range_beat  (range_beat),
      .range_origin(range_origin),
      .done        (req_done),
      .done_pass   (req_pass),
      .building    (held_building),
      .rd_en       (buf_hqt_held_rd_en),
      .rd_addr     (buf_hqt_held_rd_addr),
      .rd_data     (hqt_buf_held_rd_data)
  );

  assign hqt_buf_list_ready = !req_busy && !held_building;

endmodule
