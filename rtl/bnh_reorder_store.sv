// Reorder data store: four single-port banks with a receive write, a patch write and one read.
module bnh_reorder_store #(
    parameter  int unsigned DEPTH  = 32768,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Receive writes, never refused
    input  logic              wr_valid,
    output logic              wr_ready,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,

    // Patch writes, after the receive write and the read
    input  logic              pw_valid,
    output logic              pw_ready,
    input  logic [ADDR_W-1:0] pw_addr,
    input  logic [ WIDTH-1:0] pw_data,

    // Reads, data the next cycle
    input  logic              rd_valid,
    output logic              rd_ready,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic              rd_data_valid,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BANK_AW = ADDR_W - BANK_W;

  logic [BANK_W-1:0]            wr_bank;
  logic [BANK_W-1:0]            pw_bank;
  logic [BANK_W-1:0]            rd_bank;
  logic                         rd_go;
  logic [BANK_W-1:0]            rd_bank_q;
  logic [ BANKS-1:0][WIDTH-1:0] bank_rdata;

  assign wr_bank = wr_addr[BANK_W-1:0];
  assign pw_bank = pw_addr[BANK_W-1:0];
  assign rd_bank = rd_addr[BANK_W-1:0];

  // ARBITRATION
  assign wr_ready = 1'b1;
  assign rd_ready = !(wr_valid && (wr_bank == rd_bank));
  assign rd_go = rd_valid && rd_ready;
  assign pw_ready = !(wr_valid && (wr_bank == pw_bank)) && !(rd_go && (rd_bank == pw_bank));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic               bank_wr;
    logic               bank_pw;
    logic               bank_rd;
    logic [BANK_AW-1:0] bank_addr;

    assign bank_wr = wr_valid && (wr_bank == BANK_W'(bank));
    assign bank_pw = pw_valid && pw_ready && (pw_bank == BANK_W'(bank));
    assign bank_rd = rd_go && (rd_bank == BANK_W'(bank));

    always_comb begin
      if (bank_wr) begin
        bank_addr = wr_addr[ADDR_W-1:BANK_W];
      end else if (bank_pw) begin
        bank_addr = pw_addr[ADDR_W-1:BANK_W];
      end else begin
        bank_addr = rd_addr[ADDR_W-1:BANK_W];
      end
    end

    bnh_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_wr || bank_pw || bank_rd),
        .we   (bank_wr || bank_pw),
        .addr (bank_addr),
        .wdata(bank_wr ? wr_data : pw_data),
        .rdata(bank_rdata[bank])
    );
  end

  // READ RETURN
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
