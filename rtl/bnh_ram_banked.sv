// One-read one-write store built from single-port banks interleaved by address.
module bnh_ram_banked #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 512,
    parameter int unsigned BANKS = 4,
    parameter bit READ_PRIORITY = 1'b1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_valid,
    output logic              wr_ready,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_valid,
    output logic              rd_ready,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic              rd_data_valid,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BANK_AW = ADDR_W - BANK_W;

  logic [BANK_W-1:0]            wr_bank;
  logic [BANK_W-1:0]            rd_bank;
  logic                         conflict;
  logic                         wr_go;
  logic                         rd_go;
  logic [BANK_W-1:0]            rd_bank_q;
  logic [ BANKS-1:0][WIDTH-1:0] bank_rdata;

  assign wr_bank  = wr_addr[BANK_W-1:0];
  assign rd_bank  = rd_addr[BANK_W-1:0];
  assign conflict = wr_valid && rd_valid && (wr_bank == rd_bank);

  // Arbitration
  assign rd_ready = READ_PRIORITY ? 1'b1 : !(conflict);
  assign wr_ready = READ_PRIORITY ? !(conflict) : 1'b1;
  assign wr_go    = wr_valid && wr_ready;
  assign rd_go    = rd_valid && rd_ready;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_wr;
    logic bank_rd;
    logic [BANK_AW-1:0] bank_addr;

    assign bank_wr   = wr_go && (wr_bank == BANK_W'(bank));
    assign bank_rd   = rd_go && (rd_bank == BANK_W'(bank));
    assign bank_addr = bank_wr ? wr_addr[ADDR_W-1:BANK_W] : rd_addr[ADDR_W-1:BANK_W];

    bnh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_wr || bank_rd),
        .we   (bank_wr),
        .addr (bank_addr),
        .wdata(wr_data),
        .rdata(bank_rdata[bank])
    );
  end

  // Read return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_valid <= 1'b0;
    end else begin
      rd_data_valid <= rd_go;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_go) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

endmodule
