// One-read one-write RAM wrapper, tiled from the ASAP7 register-file macro above 4096 bits.
module bnh_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_FLOPS = (BITS <= 4096);
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_AW = 7;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end else begin : g_macros
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
    logic [           ROW_W-1:0]                       wr_row;
    logic [           ROW_W-1:0]                       rd_row;
    logic [           ROW_W-1:0]                       rd_row_q;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(wr_data);

    if (ROWS > 1) begin : g_row_sel
      assign wr_row = ROW_W'(wr_addr >> MACRO_AW);
      assign rd_row = ROW_W'(rd_addr >> MACRO_AW);
    end else begin : g_row_one
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wen;
      logic row_ren;
      assign row_wen = wr_en && (wr_row == ROW_W'(row));
      assign row_ren = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_AW'(wr_addr)),
            .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_AW'(rd_addr)),
            .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Columns past WIDTH are padding of the last macro
    logic [COLS*MACRO_WIDTH-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    // An AND-OR of row compares, so a row count that is not a power of two
    // never reads past the array
    always_comb begin
      rdata_wide = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        rdata_wide |= row_rdata[row] & {(COLS * MACRO_WIDTH) {rd_row_q == ROW_W'(row)}};
      end
    end

    assign rd_data = rdata_wide[WIDTH-1:0];
  end

endmodule
