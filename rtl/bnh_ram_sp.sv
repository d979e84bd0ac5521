// Single-port RAM wrapper, tiled from ASAP7 fakeram macros above 4096 bits.
module bnh_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;

  // Macro choice: narrow and deep arrays take the 2048x39 macro, the rest 256x256
  localparam bit USE_FLOPS = (BITS <= 4096);
  localparam bit USE_NARROW = !USE_FLOPS && (WIDTH <= 39) && (DEPTH >= 1024);
  localparam int unsigned MACRO_DEPTH = USE_NARROW ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = USE_NARROW ? 39 : 256;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end else begin : g_macros
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
    logic [        MACRO_AW-1:0]                       macro_addr;
    logic [           ROW_W-1:0]                       row_sel;
    logic [           ROW_W-1:0]                       row_sel_q;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(wdata);
    assign macro_addr = MACRO_AW'(addr);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_W'(addr >> MACRO_AW);
    end else begin : g_row_one
      assign row_sel = '0;
    end

    // Read row select follows the macro's one-cycle read latency
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      assign row_en = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (USE_NARROW) begin : g_narrow
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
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
        rdata_wide |= row_rdata[row] & {(COLS * MACRO_WIDTH) {row_sel_q == ROW_W'(row)}};
      end
    end

    assign rdata = rdata_wide[WIDTH-1:0];
  end

endmodule
