// Payload intake: store beats trimmed to their fragment's length, with each fragment's CRC.
module bnh_burst_intake
  import bnh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fragment lengths, in slot order
    input logic             len_push,
    input logic [LEN_W-1:0] len_m1,

    // Beats from the transmit store
    input  logic              data_valid,
    input  logic [BEAT_W-1:0] data,
    output logic              data_ready,
    output logic              pay_last,    // the beat offered is the last of its fragment

    // Beats to the composer, up to two a cycle
    output logic [       2:0] beat_count,
    output logic [BEAT_W-1:0] beat_first,
    output logic [BEAT_W-1:0] beat_second,
    input  logic [       1:0] beat_pop,

    // CRCs, in fragment order, up to two a cycle
    output logic [ 1:0] crc_count,
    output logic [31:0] crc_first,
    output logic [31:0] crc_second,
    input  logic [ 1:0] crc_pop
);

  localparam int unsigned LEN_DEPTH = 2;  // the slot being built and the next one
  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned CRC_DEPTH = 2;
  localparam int unsigned BEAT_IDX_W = LEN_W - 6;

  // LENGTH QUEUE
  logic                  len_valid;
  // Lengths are pushed only for slots the assembler has room for
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  len_room;
  logic [           1:0] len_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     LEN_W-1:0] len_head;
  logic [BEAT_IDX_W-1:0] beat_idx_q;
  logic                  take;
  logic                  take_last;
  logic [           6:0] last_bytes;

  assign pay_last   = (beat_idx_q == len_head[LEN_W-1:6]);
  assign last_bytes = {1'b0, len_head[5:0]} + 7'd1;
  assign data_ready = len_valid && (beat_count < 3'(BEAT_DEPTH));
  assign take       = data_valid && data_ready;
  assign take_last  = take && pay_last;

  bnh_fifo #(
      .WIDTH(LEN_W),
      .DEPTH(LEN_DEPTH)
  ) u_len (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (len_push),
      .push_data (len_m1),
      .push_ready(len_room),
      .pop       (take_last),
      .pop_data  (len_head),
      .pop_valid (len_valid),
      .count     (len_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx_q <= '0;
    end else begin
      if (take_last) begin
        beat_idx_q <= '0;
      end else if (take) begin
        beat_idx_q <= beat_idx_q + BEAT_IDX_W'(1);
      end
    end
  end

  // TRIM AND CRC
  // Bytes past the payload in its last beat become the zero pad of the slot
  logic [BEAT_W-1:0] trimmed;
  logic              crc_valid;
  logic [      31:0] crc_value;

  always_comb begin
    trimmed = data;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (pay_last && (7'(i) >= last_bytes)) begin
        trimmed[8*i+:8] = '0;
      end
    end
  end

  bnh_crc32 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_first (beat_idx_q == '0),
      .in_last  (take_last),
      .in_data  (data),
      .in_bytes (pay_last ? last_bytes : 7'd64),
      .out_valid(crc_valid),
      .out_crc  (crc_value)
  );

  // BEAT QUEUE
  logic [BEAT_DEPTH-1:0][BEAT_W-1:0] beat_q;
  logic [           1:0]             beat_wr_q;
  logic [           1:0]             beat_rd_q;
  logic [           2:0]             beat_count_q;

  assign beat_count  = beat_count_q;
  assign beat_first  = beat_q[beat_rd_q];
  assign beat_second = beat_q[beat_rd_q+2'd1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wr_q    <= '0;
      beat_rd_q    <= '0;
      beat_count_q <= '0;
    end else begin
      if (take) begin
        beat_wr_q <= beat_wr_q + 2'd1;
      end
      beat_rd_q    <= beat_rd_q + beat_pop;
      beat_count_q <= beat_count_q + 3'(take) - 3'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_q[beat_wr_q] <= trimmed;
    end
  end

  // CRC QUEUE
  logic [CRC_DEPTH-1:0][31:0] crc_q;
  logic                       crc_wr_q;
  logic                       crc_rd_q;
  logic [          1:0]       crc_count_q;

  assign crc_count  = crc_count_q;
  assign crc_first  = crc_q[crc_rd_q];
  assign crc_second = crc_q[!crc_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_wr_q    <= 1'b0;
      crc_rd_q    <= 1'b0;
      crc_count_q <= '0;
    end else begin
      if (crc_valid) begin
        crc_wr_q <= !crc_wr_q;
      end
      crc_rd_q    <= crc_rd_q ^ crc_pop[0];
      crc_count_q <= crc_count_q + 2'(crc_valid) - crc_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_valid) begin
      crc_q[crc_wr_q] <= crc_value;
    end
  end

endmodule
