// Zlib CRC-32 of a byte stream taken one 64-byte beat per cycle.
module bnh_crc32
  import bnh_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic              in_first,   // restart from the initial value
    input  logic              in_last,
    input  logic [BEAT_W-1:0] in_data,
    input  logic [       6:0] in_bytes,   // bytes 0 to in_bytes-1 count, 0 to 64
    output logic              out_valid,  // cycle after in_last
    output logic [      31:0] out_crc     // held until the next in_valid
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned WORDS = BEAT_BYTES / 4;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB88320;  // reflected 0x04C11DB7

  typedef logic [CRC_W-1:0][BEAT_W-1:0] data_rows_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_rows_t;
  typedef state_rows_t [WORDS:0] word_rows_t;
  typedef state_rows_t [3:0] byte_rows_t;

  // MATRICES
  function automatic logic [CRC_W-1:0] shift_bit(logic [CRC_W-1:0] state);
    return state[0] ? ((state >> 1) ^ CRC_POLY) : (state >> 1);
  endfunction

  // Bit j of row i is set when beat bit j feeds CRC bit i, zero initial state
  function automatic data_rows_t make_data_rows();
    data_rows_t rows;
    logic [CRC_W-1:0] column;
    for (int i = 0; i < CRC_W; i++) begin
      rows[i] = '0;
    end
    column = CRC_POLY;
    for (int j = BEAT_W - 1; j >= 0; j--) begin
      for (int i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
      column = shift_bit(column);
    end
    return rows;
  endfunction

  // State advanced over zero bits, in steps of step_bits
  function automatic state_rows_t advance_rows(state_rows_t rows_in, int unsigned step_bits);
    state_rows_t rows;
    logic [CRC_W-1:0] column;
    for (int i = 0; i < CRC_W; i++) begin
      for (int r = 0; r < CRC_W; r++) begin
        column[r] = rows_in[r][i];
      end
      for (int k = 0; k < step_bits; k++) begin
        column = shift_bit(column);
      end
      for (int r = 0; r < CRC_W; r++) begin
        rows[r][i] = column[r];
      end
    end
    return rows;
  endfunction

  function automatic state_rows_t identity_rows();
    state_rows_t rows;
    rows = '0;
    for (int i = 0; i < CRC_W; i++) begin
      rows[i][i] = 1'b1;
    end
    return rows;
  endfunction

  function automatic word_rows_t make_word_rows();
    word_rows_t rows;
    rows[0] = identity_rows();
    for (int n = 1; n <= WORDS; n++) begin
      rows[n] = advance_rows(rows[n-1], 32);
    end
    return rows;
  endfunction

  function automatic byte_rows_t make_byte_rows();
    byte_rows_t rows;
    rows[0] = identity_rows();
    for (int n = 1; n < 4; n++) begin
      rows[n] = advance_rows(rows[n-1], 8);
    end
    return rows;
  endfunction

  localparam data_rows_t DATA_ROWS = make_data_rows();
  localparam word_rows_t WORD_ROWS = make_word_rows();
  localparam byte_rows_t BYTE_ROWS = make_byte_rows();

  function automatic logic [CRC_W-1:0] apply_rows(state_rows_t rows, logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    for (int i = 0; i < CRC_W; i++) begin
      result[i] = ^(rows[i] & state);
    end
    return result;
  endfunction

  // STEP
  // Whole words are moved to the top of the beat so that the leading zeros add
  // nothing; the state is then advanced by the number of bytes actually taken.
  logic [       4:0]            word_count;
  logic [       1:0]            tail_bytes;
  logic [BEAT_W-1:0]            words_top;
  logic                         full_beat;
  logic [ WORDS-1:0][CRC_W-1:0] data_words;
  logic [ CRC_W-1:0]            tail_word;
  logic [ CRC_W-1:0]            tail_top;
  logic [ CRC_W-1:0]            data_term;
  logic [ CRC_W-1:0]            tail_term;
  logic [ CRC_W-1:0]            state_q;
  logic [ CRC_W-1:0]            state_in;
  logic [ CRC_W-1:0]            state_words;
  logic [ CRC_W-1:0]            state_next;
  logic [   WORDS:0][CRC_W-1:0] word_products;
  logic [       3:0][CRC_W-1:0] byte_products;

  // A full beat has no tail; counts above 64 are not used
  assign full_beat  = in_bytes[6];
  assign word_count = full_beat ? 5'(WORDS) : {1'b0, in_bytes[5:2]};
  assign tail_bytes = full_beat ? 2'd0 : in_bytes[1:0];
  assign words_top  = in_data << (CRC_W * (WORDS - 32'(word_count)));
  assign data_words = in_data;
  assign tail_word  = full_beat ? '0 : data_words[in_bytes[5:2]];
  assign tail_top   = tail_word << (8 * (4 - 32'(tail_bytes)));

  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      data_term[i] = ^(DATA_ROWS[i] & words_top);
      tail_term[i] = ^(DATA_ROWS[i][BEAT_W-1-:CRC_W] & tail_top);
    end
  end

  assign state_in = in_first ? '1 : state_q;

  always_comb begin
    for (int n = 0; n <= WORDS; n++) begin
      word_products[n] = apply_rows(WORD_ROWS[n], state_in);
    end
  end

  assign state_words = (full_beat ? word_products[WORDS] : word_products[in_bytes[5:2]]) ^ data_term;

  always_comb begin
    for (int n = 0; n < 4; n++) begin
      byte_products[n] = apply_rows(BYTE_ROWS[n], state_words);
    end
  end

  assign state_next = byte_products[tail_bytes] ^ tail_term;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '1;
      out_valid <= 1'b0;
    end else begin
      if (in_valid) begin
        state_q <= state_next;
      end
      out_valid <= in_valid && in_last;
    end
  end

  assign out_crc = ~state_q;

endmodule
