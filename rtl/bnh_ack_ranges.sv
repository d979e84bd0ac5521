// RANGES body of our ACK section: run edges of the missing seqs, 32 a cycle.
module bnh_ack_ranges
  import bnh_pkg::*;
#(
    parameter int unsigned CHUNK_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Chunks of 64 seqs from base, in order
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [       63:0] in_bits,   // resolved seqs
    input  logic [       63:0] in_span,   // seqs of the chunk below end
    input  logic               in_last,
    input  logic [CHUNK_W-1:0] in_index,
    input  logic [  CHUNK_W:0] limit,     // BITMAP body in four-byte words

    // Body beats from section byte 40
    output logic                               wr_en,
    output logic [                        4:0] wr_addr,
    output logic [                 BEAT_W-1:0] wr_data,
    output logic [BEAT_W-8*ACK_HEAD_BYTES-1:0] beat0,    // body part of beat 0

    output logic        done,
    output logic        shorter,    // RANGES body shorter than BITMAP, valid with done
    output logic [15:0] body_bytes  // valid with done
);

  localparam int unsigned EDGES = 32;
  localparam int unsigned HW_W = 11;  // halfword index in the section
  localparam int unsigned HEAD_HW = ACK_HEAD_BYTES / 2;
  localparam int unsigned LANES = BEAT_BYTES / 2;

  // RUN EDGES
  logic        carry;
  logic [63:0] missing;
  logic [63:0] edges;

  assign missing = ~in_bits & in_span;
  assign edges   = missing ^ {missing[62:0], carry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= 1'b0;
    end else if (clear) begin
      carry <= 1'b0;
    end else if (in_valid && in_ready) begin
      carry <= missing[63];
    end
  end

  // RANKS: WITHIN EACH BYTE, THEN BYTE OFFSETS
  logic                    r1_valid;
  logic                    r1_last;
  logic [CHUNK_W-1:0]      r1_index;
  logic [       63:0]      r1_edges;
  logic [        7:0][3:0] r1_byte_count;
  logic [       63:0][2:0] r1_in_byte;
  logic                    r2_valid;
  logic                    r2_last;
  logic [CHUNK_W-1:0]      r2_index;
  logic [       63:0]      r2_edges;
  logic [       63:0][6:0] r2_rank;
  logic [        6:0]      r2_count;
  logic                    r2_pass;
  logic                    r2_more;
  logic [        7:0][3:0] in_byte_count;
  logic [       63:0][2:0] in_in_byte;
  logic [        7:0][6:0] r1_byte_base;
  logic [       63:0][6:0] r1_rank;
  logic [        6:0]      r1_count;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      in_byte_count[b] = '0;
      for (int i = 0; i < 8; i++) begin
        in_in_byte[8*b+i] = in_byte_count[b][2:0];
        in_byte_count[b]  = in_byte_count[b] + 4'(edges[8*b+i]);
      end
    end
  end

  always_comb begin
    r1_count = '0;
    for (int b = 0; b < 8; b++) begin
      r1_byte_base[b] = r1_count;
      r1_count = r1_count + 7'(r1_byte_count[b]);
    end
    for (int b = 0; b < 8; b++) begin
      for (int i = 0; i < 8; i++) begin
        r1_rank[8*b+i] = r1_byte_base[b] + 7'(r1_in_byte[8*b+i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else if (clear) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else if (in_ready) begin
      r1_valid <= in_valid;
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) begin
      r1_last       <= in_last;
      r1_index      <= in_index;
      r1_edges      <= edges;
      r1_byte_count <= in_byte_count;
      r1_in_byte    <= in_in_byte;
      r2_last       <= r1_last;
      r2_index      <= r1_index;
      r2_edges      <= r1_edges;
      r2_rank       <= r1_rank;
      r2_count      <= r1_count;
    end
  end

  // EDGE PICK
  logic                  abandon;  // RANGES would be no shorter than BITMAP
  logic [ HW_W-1:0]      edges_seen;  // edges of the chunks before r2
  logic                  doomed;
  logic [EDGES-1:0][5:0] pick_pos;
  logic [      5:0]      pick_count;
  logic [      6:0]      pass_base;

  // Edges come in pairs, so 2 * limit - 1 edges already make limit ranges
  assign doomed = r2_valid && ((edges_seen + HW_W'(r2_count)) >= ((HW_W'(limit) << 1) - HW_W'(1)));
  assign pass_base = 7'({r2_pass, 5'b00000});
  assign r2_more = r2_valid && !abandon && !doomed && (r2_count > (pass_base + 7'(EDGES)));
  assign in_ready = !r2_more;

  always_comb begin
    for (int r = 0; r < EDGES; r++) begin
      pick_pos[r] = '0;
      for (int i = 0; i < 64; i++) begin
        if (r2_edges[i] && (r2_rank[i] == (pass_base + 7'(r)))) begin
          pick_pos[r] = pick_pos[r] | 6'(i);
        end
      end
    end
    if (r2_count > pass_base + 7'(EDGES)) begin
      pick_count = 6'(EDGES);
    end else begin
      pick_count = 6'(r2_count - pass_base);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_pass    <= 1'b0;
      edges_seen <= '0;
      abandon    <= 1'b0;
    end else if (clear) begin
      r2_pass    <= 1'b0;
      edges_seen <= '0;
      abandon    <= 1'b0;
    end else begin
      r2_pass <= !in_ready;
      if (in_ready && r2_valid) begin
        edges_seen <= edges_seen + HW_W'(r2_count);
      end
      if (doomed) begin
        abandon <= 1'b1;
      end
    end
  end

  logic                        e_valid;
  logic                        e_last;
  logic [      5:0]            e_count;
  logic [EDGES-1:0][SEQ_W-1:0] e_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
      e_last  <= 1'b0;
      e_count <= '0;
    end else begin
      e_valid <= r2_valid && !clear;
      e_last  <= r2_valid && r2_last && !r2_more && !clear;
      if (r2_valid) begin
        e_count <= (abandon || doomed) ? '0 : pick_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid) begin
      for (int r = 0; r < EDGES; r++) begin
        e_off[r] <= SEQ_W'({r2_index, 6'b000000}) + SEQ_W'(pick_pos[r]);
      end
    end
  end

  // HALFWORDS: EVEN EDGES OPEN A RUN (OFFSET), ODD EDGES CLOSE IT (LENGTH)
  logic [   HW_W-1:0]       edges_done;
  logic [  SEQ_W-1:0]       last_off;
  logic [  EDGES-1:0][15:0] half;
  logic [   HW_W-1:0]       hw_pos;
  logic [        4:0]       hw_lane;
  logic [2*LANES-1:0][15:0] hw_win;
  logic [  LANES-1:0][15:0] acc;
  logic                     spill;
  logic                     flush;
  logic                     tail;  // last batch spilled into one more beat

  assign hw_pos  = edges_done + HW_W'(HEAD_HW);
  assign hw_lane = hw_pos[4:0];

  always_comb begin
    for (int i = 0; i < EDGES; i++) begin
      if (edges_done[0] ^ i[0]) begin
        half[i] = e_off[i] - ((i == 0) ? last_off : e_off[(i+EDGES-1)%EDGES]);
      end else begin
        half[i] = e_off[i];
      end
    end
    for (int lane = 0; lane < 2 * LANES; lane++) begin
      hw_win[lane] = (lane < LANES) ? acc[lane%LANES] : '0;
      for (int i = 0; i < EDGES; i++) begin
        if ((lane == 32'(hw_lane) + i) && (i < 32'(e_count))) begin
          hw_win[lane] = half[i];
        end
      end
    end
  end

  assign spill   = e_valid && !abandon && ((6'(hw_lane) + e_count) >= 6'(LANES));
  assign flush   = e_valid && e_last && !abandon && !spill && ((6'(hw_lane) + e_count) != 6'd0);
  assign wr_en   = ((spill || flush) && (hw_pos[HW_W-1:5] != '0)) || tail;
  assign wr_addr = 5'(hw_pos[HW_W-1:5]);
  assign wr_data = tail ? BEAT_W'(acc) : BEAT_W'(hw_win[LANES-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_done <= '0;
      last_off   <= '0;
      acc        <= '0;
      beat0      <= '0;
    end else if (clear) begin
      edges_done <= '0;
      last_off   <= '0;
      acc        <= '0;
      beat0      <= '0;
    end else if (e_valid && !abandon) begin
      if (e_count != '0) begin
        edges_done <= edges_done + HW_W'(e_count);
        last_off   <= e_off[5'(e_count-6'd1)];
      end
      acc <= spill ? hw_win[2*LANES-1:LANES] : hw_win[LANES-1:0];
      if ((spill || flush) && (hw_pos[HW_W-1:5] == '0)) begin
        beat0 <= hw_win[LANES-1:HEAD_HW];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= 1'b0;
      done <= 1'b0;
    end else begin
      tail <= e_valid && e_last && !abandon && spill && ((6'(hw_lane) + e_count) != 6'(LANES));
      done <= e_valid && e_last && !clear;
    end
  end

  assign shorter    = !abandon;
  assign body_bytes = 16'(edges_done) << 1;

endmodule
