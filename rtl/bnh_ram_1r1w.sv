// One-read one-write RAM wrapper, packed into the ASAP7 register-file macro above 4096 bits.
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
  localparam int unsigned GROUP_MAX = 8;

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned tiles(int unsigned group);
    return ceil_div(ceil_div(DEPTH, group), MACRO_DEPTH) * ceil_div(group * WIDTH, MACRO_WIDTH);
  endfunction

  // Entries per macro word: the power of two up to GROUP_MAX that takes the
  // fewest macros, the smallest on a tie
  function automatic int unsigned best_group();
    int unsigned best;
    best = 1;
    for (int unsigned group = 2; group <= GROUP_MAX; group *= 2) begin
      if ((group <= DEPTH) && (tiles(group) < tiles(best))) begin
        best = group;
      end
    end
    return best;
  endfunction

  localparam int unsigned GROUP = best_group();
  localparam int unsigned GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned WORDS = ceil_div(DEPTH, GROUP);
  localparam int unsigned WORD_AW = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned ROWS = ceil_div(WORDS, MACRO_DEPTH);
  localparam int unsigned COLS = ceil_div(GROUP * WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // An address past a table that is not a power of two reads zero, as past
    // the last macro row, so that every tool gives the same value there
    if (DEPTH == (1 << ADDR_W)) begin : g_read_full
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end
    end else begin : g_read_part
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data <= (rd_addr < ADDR_W'(DEPTH)) ? mem[rd_addr] : '0;
        end
      end
    end
  end else begin : g_macros
    logic [WORD_AW-1:0] wr_word;
    logic [WORD_AW-1:0] rd_word;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] wmask_wide;

    /* verilator lint_off UNUSEDSIGNAL */
    // Bits past GROUP * WIDTH are padding of the last macro column
    logic [WIDE_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    logic [ROWS-1:0][WIDE_W-1:0] row_rdata;

    if (ROWS > 1) begin : g_row_sel
      assign wr_row = ROW_W'(wr_word >> MACRO_AW);
      assign rd_row = ROW_W'(rd_word >> MACRO_AW);
    end else begin : g_row_one
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    // LANES
    // Several entries share a macro word. The write data is repeated in every
    // lane and the write mask opens the addressed one.
    if (GROUP > 1) begin : g_lanes
      logic [GROUP_W-1:0]            wr_lane;
      logic [GROUP_W-1:0]            rd_lane_q;
      logic [  GROUP-1:0][WIDTH-1:0] rdata_lanes;

      assign wr_word = WORD_AW'(wr_addr >> GROUP_W);
      assign rd_word = WORD_AW'(rd_addr >> GROUP_W);
      assign wr_lane = wr_addr[GROUP_W-1:0];

      always_comb begin
        wdata_wide = '0;
        wmask_wide = '0;
        for (int unsigned lane = 0; lane < GROUP; lane++) begin
          wdata_wide[lane*WIDTH+:WIDTH] = wr_data;
          wmask_wide[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == GROUP_W'(lane)}};
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_lane_q <= rd_addr[GROUP_W-1:0];
        end
      end

      assign rdata_lanes = rdata_wide[GROUP*WIDTH-1:0];
      assign rd_data     = rdata_lanes[rd_lane_q];
    end else begin : g_one_lane
      assign wr_word    = WORD_AW'(wr_addr);
      assign rd_word    = WORD_AW'(rd_addr);
      assign wdata_wide = WIDE_W'(wr_data);
      assign wmask_wide = '1;
      assign rd_data    = rdata_wide[WIDTH-1:0];
    end

    // MACROS
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wen;
      logic row_ren;
      assign row_wen = wr_en && (wr_row == ROW_W'(row));
      assign row_ren = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wen),
            .waddr_in (MACRO_AW'(wr_word)),
            .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk),
            .ren_in   (row_ren),
            .raddr_in (MACRO_AW'(rd_word)),
            .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // READ ROW
    // An AND-OR of row compares, so a row count that is not a power of two
    // never reads past the array
    always_comb begin
      rdata_wide = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        rdata_wide |= row_rdata[row] & {WIDE_W{rd_row_q == ROW_W'(row)}};
      end
    end
  end

endmodule
