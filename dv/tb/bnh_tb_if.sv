// Testbench interfaces: APB, one AXI4-Stream class port and the baseband pair.
interface bnh_apb_if (
    input logic pclk
);
  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface bnh_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
  logic [ 63:0] tkeep;
  logic         tlast;
  logic         tuser;
endinterface

interface bnh_bb_if (
    input logic clk
);
  logic         rst_n;
  logic         tx_valid;
  logic         tx_ready;
  logic [511:0] tx_data;
  logic         tx_first;
  logic         tx_last;
  logic         rx_valid;
  logic [511:0] rx_data;
  logic         rx_first;
  logic         rx_last;
endinterface
