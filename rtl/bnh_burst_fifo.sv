// Prefetch FIFO of region beats: RAM body with a two-entry output queue.
module bnh_burst_fifo #(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned WIDTH   = 512,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               wr_en,
    input  logic [  WIDTH-1:0] wr_data,
    input  logic               wr_tag,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic               out_tag,
    output logic [LEVEL_W-1:0] level       // beats written and not yet taken
);

  localparam int unsigned OUT_DEPTH = 2;

  logic [   ADDR_W-1:0]            wr_ptr_q;
  logic [   ADDR_W-1:0]            rd_ptr_q;
  logic [  LEVEL_W-1:0]            ram_count_q;  // beats not yet read from the RAM
  logic [  LEVEL_W-1:0]            level_q;
  logic                            rd_en;
  logic                            rd_pending_q;
  logic [    WIDTH-1:0]            rd_data;
  logic                            rd_tag;
  logic [OUT_DEPTH-1:0][WIDTH-1:0] out_q;
  logic [OUT_DEPTH-1:0]            out_tag_q;
  logic                            out_head_q;
  logic                            out_tail_q;
  logic [          1:0]            out_count_q;
  logic                            pop;

  assign pop = out_valid && out_ready;

  // A read is issued only when its beat is sure to find room in the output queue
  assign rd_en = (ram_count_q != '0) &&
      ((out_count_q + {1'b0, rd_pending_q}) < (2'(OUT_DEPTH) + {1'b0, pop}));

  bnh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_data)
  );

  // Tag bit kept apart so that the beat RAM stays a whole number of macros wide
  bnh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(1)
  ) u_tag_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_tag),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_tag)
  );

  // POINTERS AND COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      level_q      <= '0;
      rd_pending_q <= 1'b0;
      out_head_q   <= 1'b0;
      out_tail_q   <= 1'b0;
      out_count_q  <= '0;
    end else begin
      rd_pending_q <= rd_en;
      if (wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (wr_en && !rd_en) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (!wr_en && rd_en) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      if (wr_en && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (!wr_en && pop) begin
        level_q <= level_q - 1'b1;
      end
      if (rd_pending_q) begin
        out_tail_q <= !out_tail_q;
      end
      if (pop) begin
        out_head_q <= !out_head_q;
      end
      if (rd_pending_q && !pop) begin
        out_count_q <= out_count_q + 1'b1;
      end else if (!rd_pending_q && pop) begin
        out_count_q <= out_count_q - 1'b1;
      end
    end
  end

  // OUTPUT QUEUE
  always_ff @(posedge clk) begin
    if (rd_pending_q) begin
      out_q[out_tail_q]     <= rd_data;
      out_tag_q[out_tail_q] <= rd_tag;
    end
  end

  assign out_valid = (out_count_q != '0);
  assign out_data  = out_q[out_head_q];
  assign out_tag   = out_tag_q[out_head_q];
  assign level     = level_q;

endmodule
