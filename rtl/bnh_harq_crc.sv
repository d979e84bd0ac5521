// Held-record CRC table, with the payload CRC-32 of each record brought up to date by linearity.
module bnh_harq_crc
  import bnh_pkg::*;
#(
    parameter  int unsigned BUF_BYTES = BUF_BYTES_MAX,
    localparam int unsigned HELD      = 2 * BUF_BYTES / HARQ_KEEP_BYTES
) (
    input logic clk,
    input logic rst_n,

    // Record load from the receive check
    input  logic                  hold_crc_valid,
    output logic                  crc_hold_ready,
    input  logic [HELD_IDX_W-1:0] hold_crc_idx,
    input  logic [          31:0] hold_crc_crc,     // CRC-32 of the payload as received
    input  logic [          31:0] hold_crc_trailer, // CRC field as received

    // Corrections from the replay
    input  logic                  patch_crc_valid,
    output logic                  crc_patch_ready,
    input  logic [HELD_IDX_W-1:0] patch_crc_idx,
    input  logic [     LEN_W-1:0] patch_crc_len_m1,
    input  logic                  patch_crc_trailer,  // correction of the CRC field
    input  logic [     LEN_W-1:0] patch_crc_offset,   // payload offset, or CRC field byte
    input  logic [           7:0] patch_crc_value,    // XOR into the byte

    // Verdict queries
    input  logic                  query_crc_valid,
    output logic                  crc_query_ready,
    input  logic [HELD_IDX_W-1:0] query_crc_idx,
    output logic                  crc_verdict_valid,
    output logic [HELD_IDX_W-1:0] crc_verdict_idx,
    output logic                  crc_verdict_match,   // CRC equals the CRC field
    output logic [          31:0] crc_verdict_crc,
    output logic [          31:0] crc_verdict_trailer
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned REC_W = 2 * CRC_W;
  localparam int unsigned ADDR_W = (HELD > 1) ? $clog2(HELD) : 1;
  localparam int unsigned DIGIT_W = 4;  // distance bits per table
  localparam int unsigned DIGITS = 3;  // covers distances up to 4095
  localparam int unsigned DIGIT_VALUES = 1 << DIGIT_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB88320;  // reflected 0x04C11DB7
  localparam logic [CRC_W-1:0] POLY_ONE = 32'h8000_0000;  // x^0 in the reflected order

  typedef enum logic [1:0] {
    OP_LOAD,
    OP_PAYLOAD,
    OP_TRAILER,
    OP_QUERY
  } op_e;

  // Record word: the CRC field above the payload CRC
  typedef struct packed {
    logic [CRC_W-1:0] trailer;
    logic [CRC_W-1:0] crc;
  } rec_t;

  typedef logic [2*CRC_W-2:0][CRC_W-1:0] reduce_rows_t;
  typedef logic [7:0][CRC_W-1:0] byte_rows_t;
  typedef logic [DIGITS-1:0][DIGIT_VALUES-1:0][CRC_W-1:0] power_rows_t;

  // GF(2) ARITHMETIC
  // Polynomials are held in the reflected order: bit 31 is x^0 and bit 0 is x^31.
  function automatic logic [CRC_W-1:0] times_x(logic [CRC_W-1:0] value);
    return value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
  endfunction

  // Row k is x^k mod G
  function automatic reduce_rows_t make_reduce_rows();
    reduce_rows_t rows;
    rows[0] = POLY_ONE;
    for (int k = 1; k < 2 * CRC_W - 1; k++) begin
      rows[k] = times_x(rows[k-1]);
    end
    return rows;
  endfunction

  localparam reduce_rows_t REDUCE_ROWS = make_reduce_rows();

  // Product mod G, as a carry-less product folded by the constant rows
  function automatic logic [CRC_W-1:0] mul_mod(logic [CRC_W-1:0] left, logic [CRC_W-1:0] right);
    logic [2*CRC_W-2:0] product;
    logic [  CRC_W-1:0] result;
    product = '0;
    for (int i = 0; i < CRC_W; i++) begin
      for (int j = 0; j < CRC_W; j++) begin
        product[i+j] ^= left[CRC_W-1-i] & right[CRC_W-1-j];
      end
    end
    result = '0;
    for (int k = 0; k < 2 * CRC_W - 1; k++) begin
      result ^= REDUCE_ROWS[k] & {CRC_W{product[k]}};
    end
    return result;
  endfunction

  // Row b is the CRC register, from zero, after byte bit b alone
  function automatic byte_rows_t make_byte_rows();
    byte_rows_t rows;
    for (int b = 0; b < 8; b++) begin
      rows[b] = CRC_W'(1) << b;
      for (int k = 0; k < 8; k++) begin
        rows[b] = times_x(rows[b]);
      end
    end
    return rows;
  endfunction

  // Entry [j][v] is x^(8 * v * 16^j) mod G, the advance over v * 16^j zero bytes
  function automatic power_rows_t make_power_rows();
    power_rows_t rows;
    logic [CRC_W-1:0] step;
    step = POLY_ONE;
    for (int k = 0; k < 8; k++) begin
      step = times_x(step);
    end
    for (int j = 0; j < DIGITS; j++) begin
      rows[j][0] = POLY_ONE;
      for (int v = 1; v < DIGIT_VALUES; v++) begin
        rows[j][v] = mul_mod(rows[j][v-1], step);
      end
      step = mul_mod(rows[j][DIGIT_VALUES-1], step);
    end
    return rows;
  endfunction

  localparam byte_rows_t BYTE_ROWS = make_byte_rows();
  localparam power_rows_t POWER_ROWS = make_power_rows();

  // ARBITER
  // A load wins over a correction and a correction over a query. One request enters a cycle and
  // the pipeline never stalls, so requests land in the order they were taken.
  logic hold_take;
  logic patch_take;
  logic query_take;

  assign crc_hold_ready  = 1'b1;
  assign crc_patch_ready = !hold_crc_valid;
  assign crc_query_ready = !hold_crc_valid && !patch_crc_valid;

  assign hold_take       = hold_crc_valid;
  assign patch_take      = patch_crc_valid && crc_patch_ready;
  assign query_take      = query_crc_valid && crc_query_ready;

  // STAGE 1: REQUEST
  logic                  req_valid_p1;
  op_e                   req_op_p1;
  logic [HELD_IDX_W-1:0] req_idx_p1;
  logic [     LEN_W-1:0] req_len_m1_p1;
  logic [     LEN_W-1:0] req_offset_p1;
  logic [           7:0] req_value_p1;
  rec_t                  req_word_p1;  // load value, or the CRC field's delta
  logic                  req_take;
  op_e                   req_op;
  logic [HELD_IDX_W-1:0] req_idx;
  rec_t                  req_word;

  assign req_take = hold_take || patch_take || query_take;

  always_comb begin
    req_op   = OP_QUERY;
    req_idx  = query_crc_idx;
    req_word = '0;
    if (hold_take) begin
      req_op           = OP_LOAD;
      req_idx          = hold_crc_idx;
      req_word.crc     = hold_crc_crc;
      req_word.trailer = hold_crc_trailer;
    end else if (patch_take) begin
      req_op  = patch_crc_trailer ? OP_TRAILER : OP_PAYLOAD;
      req_idx = patch_crc_idx;
      if (patch_crc_trailer) begin
        req_word.trailer = CRC_W'(patch_crc_value) << (8 * patch_crc_offset[1:0]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_p1 <= 1'b0;
    end else begin
      req_valid_p1 <= req_take;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      req_op_p1     <= req_op;
      req_idx_p1    <= req_idx;
      req_len_m1_p1 <= patch_crc_len_m1;
      req_offset_p1 <= patch_crc_offset;
      req_value_p1  <= patch_crc_value;
      req_word_p1   <= req_word;
    end
  end

  // STAGE 2: FACTORS
  // The delta of byte e at distance d from the payload's end is
  // CRC0(e) * x^(8d) mod G, with x^(8d) taken as three table factors.
  logic [     LEN_W-1:0]            distance_p1;
  logic [     CRC_W-1:0]            byte_crc_p1;
  logic                             fac_valid_p2;
  op_e                              fac_op_p2;
  logic [HELD_IDX_W-1:0]            fac_idx_p2;
  logic [    DIGITS-1:0][CRC_W-1:0] fac_power_p2;
  logic [     CRC_W-1:0]            fac_byte_p2;
  rec_t                             fac_word_p2;

  assign distance_p1 = req_len_m1_p1 - req_offset_p1;

  always_comb begin
    byte_crc_p1 = '0;
    for (int b = 0; b < 8; b++) begin
      byte_crc_p1 ^= BYTE_ROWS[b] & {CRC_W{req_value_p1[b]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fac_valid_p2 <= 1'b0;
    end else begin
      fac_valid_p2 <= req_valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_p1) begin
      fac_op_p2   <= req_op_p1;
      fac_idx_p2  <= req_idx_p1;
      fac_byte_p2 <= byte_crc_p1;
      fac_word_p2 <= req_word_p1;
      for (int j = 0; j < DIGITS; j++) begin
        fac_power_p2[j] <= POWER_ROWS[j][distance_p1[j*DIGIT_W+:DIGIT_W]];
      end
    end
  end

  // STAGE 3: PAIR PRODUCTS
  logic                  pair_valid_p3;
  op_e                   pair_op_p3;
  logic [HELD_IDX_W-1:0] pair_idx_p3;
  logic [     CRC_W-1:0] pair_low_p3;
  logic [     CRC_W-1:0] pair_high_p3;
  rec_t                  pair_word_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_p3 <= 1'b0;
    end else begin
      pair_valid_p3 <= fac_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (fac_valid_p2) begin
      pair_op_p3   <= fac_op_p2;
      pair_idx_p3  <= fac_idx_p2;
      pair_low_p3  <= mul_mod(fac_power_p2[0], fac_power_p2[1]);
      pair_high_p3 <= mul_mod(fac_power_p2[2], fac_byte_p2);
      pair_word_p3 <= fac_word_p2;
    end
  end

  // STAGE 4: DELTA AND RECORD READ
  logic                  upd_valid_p4;
  op_e                   upd_op_p4;
  logic [HELD_IDX_W-1:0] upd_idx_p4;
  rec_t                  upd_word_p4;  // load value, or the delta of an update
  rec_t                  pair_word;
  logic                  table_rd_en;

  always_comb begin
    pair_word = pair_word_p3;
    if (pair_op_p3 == OP_PAYLOAD) begin
      pair_word.crc = mul_mod(pair_low_p3, pair_high_p3);
    end
  end

  assign table_rd_en = pair_valid_p3 && (pair_op_p3 != OP_LOAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_p4 <= 1'b0;
    end else begin
      upd_valid_p4 <= pair_valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_p3) begin
      upd_op_p4   <= pair_op_p3;
      upd_idx_p4  <= pair_idx_p3;
      upd_word_p4 <= pair_word;
    end
  end

  // STAGE 5: MODIFY AND WRITE
  // A read issued in the cycle that writes the same record returns the old word, so the written
  // word is forwarded to the next stage instead.
  logic table_wr_en;
  rec_t table_rd_word;
  rec_t base_word;
  rec_t new_word;
  logic fwd_hit_q;
  rec_t fwd_word_q;
  logic fwd_hit;

  assign base_word   = fwd_hit_q ? fwd_word_q : table_rd_word;
  assign new_word    = (upd_op_p4 == OP_LOAD) ? upd_word_p4 : (base_word ^ upd_word_p4);
  assign table_wr_en = upd_valid_p4 && (upd_op_p4 != OP_QUERY);
  assign fwd_hit     = table_wr_en && table_rd_en && (upd_idx_p4 == pair_idx_p3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit_q <= 1'b0;
    end else begin
      fwd_hit_q <= fwd_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_hit) begin
      fwd_word_q <= new_word;
    end
  end

  bnh_ram_1r1w #(
      .DEPTH(HELD),
      .WIDTH(REC_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(ADDR_W'(upd_idx_p4)),
      .wr_data(new_word),
      .rd_en  (table_rd_en),
      .rd_addr(ADDR_W'(pair_idx_p3)),
      .rd_data(table_rd_word)
  );

  // VERDICT
  logic verdict_take;

  assign verdict_take = upd_valid_p4 && (upd_op_p4 == OP_QUERY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_verdict_valid <= 1'b0;
    end else begin
      crc_verdict_valid <= verdict_take;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_take) begin
      crc_verdict_idx     <= upd_idx_p4;
      crc_verdict_match   <= (base_word.crc == base_word.trailer);
      crc_verdict_crc     <= base_word.crc;
      crc_verdict_trailer <= base_word.trailer;
    end
  end

endmodule
