// CRC-32 of the request section: beats read back as they are written, and the share of R added last.
module bnh_harq_rx_req_crc
  import bnh_pkg::*;
#(
    parameter int unsigned SEC_AW      = 7,
    parameter int unsigned WORD_W      = 11,
    parameter int unsigned RANGE_CNT_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // a build starts, or link-down

    input logic                   reading,    // entries are being written
    input logic                   closing,    // every word is written
    input logic                   fix_start,  // B and R are final
    input logic                   final_pos,
    input logic [     WORD_W-1:0] pos,        // word of the CRC field
    input logic [BURST_NUM_W-1:0] burst_num,
    input logic [ KEEP_CNT_W-1:0] blocks,
    input logic [RANGE_CNT_W-1:0] ranges,

    // Section RAM of the build
    output logic              rd_en,
    output logic [SEC_AW-1:0] rd_addr,
    input  logic [BEAT_W-1:0] rd_data,

    output logic        done,
    output logic [31:0] crc
);

  localparam int unsigned ENTRY_CNT_W = 11;  // block and range entries, up to 1536

  // R'S SHARE
  // The section's CRC is run with R = 0 in the head while the entries are written, and R's share
  // is added at the end: R's two bytes run from a zero register, then advanced over the 2 + 4m
  // bytes after them (m = B + R) by the matrices of 4 * 2^j zero bytes.
  localparam int unsigned CRC_W = 32;
  localparam int unsigned ADV_STEPS = ENTRY_CNT_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB88320;

  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_cols_t;  // column i is the image of bit i
  typedef logic [15:0][CRC_W-1:0] feed_cols_t;
  typedef crc_cols_t [ADV_STEPS-1:0] adv_cols_t;

  function automatic logic [CRC_W-1:0] crc_shift(logic [CRC_W-1:0] state, int unsigned bits);
    logic [CRC_W-1:0] s;
    s = state;
    for (int unsigned b = 0; b < bits; b++) begin
      s = s[0] ? ((s >> 1) ^ CRC_POLY) : (s >> 1);
    end
    return s;
  endfunction

  function automatic logic [CRC_W-1:0] cols_apply(crc_cols_t cols, logic [CRC_W-1:0] v);
    logic [CRC_W-1:0] r;
    r = '0;
    for (int i = 0; i < CRC_W; i++) begin
      if (v[i]) begin
        r = r ^ cols[i];
      end
    end
    return r;
  endfunction

  function automatic adv_cols_t make_adv();
    adv_cols_t adv;
    for (int i = 0; i < CRC_W; i++) begin
      adv[0][i] = crc_shift(CRC_W'(1) << i, 32);
    end
    for (int j = 1; j < ADV_STEPS; j++) begin
      for (int i = 0; i < CRC_W; i++) begin
        adv[j][i] = cols_apply(adv[j-1], adv[j-1][i]);
      end
    end
    return adv;
  endfunction

  // Bit t of R enters the register at bit 0 before step t of 16, then 16 zero steps follow
  function automatic feed_cols_t make_feed();
    feed_cols_t feed;
    for (int t = 0; t < 16; t++) begin
      feed[t] = crc_shift(CRC_W'(1), 32 - t);
    end
    return feed;
  endfunction

  localparam adv_cols_t ADV = make_adv();
  localparam feed_cols_t FEED = make_feed();

  // Rows of FEED for the parallel form of the first step
  typedef logic [CRC_W-1:0][15:0] feed_rows_t;

  function automatic feed_rows_t make_feed_rows();
    feed_rows_t rows;
    for (int i = 0; i < CRC_W; i++) begin
      for (int t = 0; t < 16; t++) begin
        rows[i][t] = FEED[t][i];
      end
    end
    return rows;
  endfunction

  localparam feed_rows_t FEED_ROWS = make_feed_rows();

  // BEATS
  // A beat is read once a later one has been started, so that the last beat is known when read
  logic      [SEC_AW-1:0] written_beats;
  logic                   crc_done_q;
  logic                   fix_done_q;
  logic      [SEC_AW-1:0] crc_rd_beat_q;
  logic      [SEC_AW-1:0] last_beat;
  logic                   crc_in_q;
  logic                   crc_in_first_q;
  logic                   crc_in_last_q;
  logic      [       6:0] crc_in_bytes_q;
  logic      [BEAT_W-1:0] crc_in_data;
  logic                   crc_last_sent_q;
  logic                   crc_out_valid;
  logic      [ CRC_W-1:0] crc_out;
  req_head_t              head_zero_r;
  logic      [WORD_W+1:0] sec_bytes;  // bytes before the CRC field

  assign written_beats = SEC_AW'(pos[WORD_W-1:4]);
  assign sec_bytes = {pos, 2'b00};
  assign last_beat = SEC_AW'((pos - WORD_W'(1)) >> 4);
  assign rd_en = !crc_last_sent_q &&
                 (reading ? ((32'(crc_rd_beat_q) + 1) < 32'(written_beats)) :
                            (closing && (crc_rd_beat_q <= last_beat)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_rd_beat_q   <= '0;
      crc_in_q        <= 1'b0;
      crc_in_first_q  <= 1'b0;
      crc_in_last_q   <= 1'b0;
      crc_in_bytes_q  <= '0;
      crc_last_sent_q <= 1'b0;
      crc_done_q      <= 1'b0;
    end else if (clear) begin
      crc_rd_beat_q   <= '0;
      crc_in_q        <= 1'b0;
      crc_in_first_q  <= 1'b0;
      crc_in_last_q   <= 1'b0;
      crc_in_bytes_q  <= '0;
      crc_last_sent_q <= 1'b0;
      crc_done_q      <= 1'b0;
    end else begin
      crc_in_q <= rd_en;
      crc_in_first_q <= crc_rd_beat_q == '0;
      crc_in_last_q <= rd_en && final_pos && (crc_rd_beat_q == last_beat);
      crc_in_bytes_q <= (final_pos && (crc_rd_beat_q == last_beat)) ?
                        7'(sec_bytes - (WORD_W + 2)'({crc_rd_beat_q, 6'b000000})) : 7'd64;
      if (rd_en) begin
        crc_rd_beat_q <= crc_rd_beat_q + SEC_AW'(1);
        if (final_pos && (crc_rd_beat_q == last_beat)) begin
          crc_last_sent_q <= 1'b1;
        end
      end
      if (crc_out_valid) begin
        crc_done_q <= 1'b1;
      end
    end
  end

  always_comb begin
    head_zero_r           = '0;
    head_zero_r.burst_num = burst_num;
    head_zero_r.blocks    = 16'(blocks);
    crc_in_data           = rd_data;
    if (crc_in_first_q) begin
      crc_in_data[63:0] = head_zero_r;
    end
  end

  bnh_crc32 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_q),
      .in_first (crc_in_first_q),
      .in_last  (crc_in_last_q),
      .in_data  (crc_in_data),
      .in_bytes (crc_in_bytes_q),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // R'S SHARE OF THE CRC
  logic [              CRC_W-1:0] fix_q;
  logic [        ENTRY_CNT_W-1:0] fix_m_q;
  logic [$clog2(ADV_STEPS+1)-1:0] fix_step_q;
  logic                           fix_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_q      <= '0;
      fix_m_q    <= '0;
      fix_step_q <= '0;
      fix_run_q  <= 1'b0;
      fix_done_q <= 1'b0;
    end else if (clear) begin
      fix_run_q  <= 1'b0;
      fix_done_q <= 1'b0;
    end else if (fix_start && !fix_run_q) begin
      fix_run_q  <= 1'b1;
      fix_step_q <= '0;
      fix_m_q    <= ENTRY_CNT_W'(blocks) + ENTRY_CNT_W'(ranges);
      for (int i = 0; i < CRC_W; i++) begin
        fix_q[i] <= ^(FEED_ROWS[i] & 16'(ranges));
      end
    end else if (fix_run_q && !fix_done_q) begin
      for (int j = 0; j < ADV_STEPS; j++) begin
        if (fix_step_q == ($clog2(ADV_STEPS + 1))'(j)) begin
          if (fix_m_q[j]) begin
            fix_q <= cols_apply(ADV[j], fix_q);
          end
        end
      end
      fix_step_q <= fix_step_q + 1'b1;
      if (fix_step_q == ($clog2(ADV_STEPS + 1))'(ADV_STEPS - 1)) begin
        fix_done_q <= 1'b1;
      end
    end
  end


  assign rd_addr = crc_rd_beat_q;
  assign done    = crc_done_q && fix_done_q;
  assign crc     = crc_out ^ fix_q;

endmodule
