// Synthesized netlist of the sign-off build, or the renamed RTL, under the name and parameters of the RTL top.
module bnh_top
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 65536,
    parameter int unsigned IRS_DEPTH   = 8,
    parameter int unsigned NUM_CLASSES = 4,
    parameter bit          GATES       = 1   // 0: the RTL, renamed bnh_top_rtl
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    input  logic [NUM_CLASSES-1:0]                 s_axis_tvalid,
    output logic [NUM_CLASSES-1:0]                 s_axis_tready,
    input  logic [NUM_CLASSES-1:0][    BEAT_W-1:0] s_axis_tdata,
    input  logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic [NUM_CLASSES-1:0]                 s_axis_tlast,
    input  logic [NUM_CLASSES-1:0]                 s_axis_tuser,

    output logic [NUM_CLASSES-1:0]                 m_axis_tvalid,
    input  logic [NUM_CLASSES-1:0]                 m_axis_tready,
    output logic [NUM_CLASSES-1:0][    BEAT_W-1:0] m_axis_tdata,
    output logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] m_axis_tkeep,
    output logic [NUM_CLASSES-1:0]                 m_axis_tlast,
    output logic [NUM_CLASSES-1:0]                 m_axis_tuser,

    output logic              bb_tx_valid,
    input  logic              bb_tx_ready,
    output logic [BEAT_W-1:0] bb_tx_data,
    output logic              bb_tx_first,
    output logic              bb_tx_last,

    input logic              bb_rx_valid,
    input logic [BEAT_W-1:0] bb_rx_data,
    input logic              bb_rx_first,
    input logic              bb_rx_last
);

  // The netlist holds one build only
  initial begin
    if (BUF_BYTES != 65536 || IRS_DEPTH != 8 || NUM_CLASSES != 4) begin
      $fatal(1, "gate-level bnh_top is built for 65536/8/4, not %0d/%0d/%0d", BUF_BYTES, IRS_DEPTH,
             NUM_CLASSES);
    end
  end

  if (GATES) begin : g_gates
    bnh_top_gates u_gates (
        .clk          (clk),
        .rst_n        (rst_n),
        .pclk         (pclk),
        .presetn      (presetn),
        .psel         (psel),
        .penable      (penable),
        .pwrite       (pwrite),
        .paddr        (paddr),
        .pwdata       (pwdata),
        .prdata       (prdata),
        .pready       (pready),
        .pslverr      (pslverr),
        .irq          (irq),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(s_axis_tready),
        .s_axis_tdata (s_axis_tdata),
        .s_axis_tkeep (s_axis_tkeep),
        .s_axis_tlast (s_axis_tlast),
        .s_axis_tuser (s_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
        .bb_tx_valid  (bb_tx_valid),
        .bb_tx_ready  (bb_tx_ready),
        .bb_tx_data   (bb_tx_data),
        .bb_tx_first  (bb_tx_first),
        .bb_tx_last   (bb_tx_last),
        .bb_rx_valid  (bb_rx_valid),
        .bb_rx_data   (bb_rx_data),
        .bb_rx_first  (bb_rx_first),
        .bb_rx_last   (bb_rx_last)
    );
  end else begin : g_rtl
    bnh_top_rtl #(
        .BUF_BYTES  (BUF_BYTES),
        .IRS_DEPTH  (IRS_DEPTH),
        .NUM_CLASSES(NUM_CLASSES)
    ) u_rtl (
        .clk          (clk),
        .rst_n        (rst_n),
        .pclk         (pclk),
        .presetn      (presetn),
        .psel         (psel),
        .penable      (penable),
        .pwrite       (pwrite),
        .paddr        (paddr),
        .pwdata       (pwdata),
        .prdata       (prdata),
        .pready       (pready),
        .pslverr      (pslverr),
        .irq          (irq),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(s_axis_tready),
        .s_axis_tdata (s_axis_tdata),
        .s_axis_tkeep (s_axis_tkeep),
        .s_axis_tlast (s_axis_tlast),
        .s_axis_tuser (s_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(m_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
        .bb_tx_valid  (bb_tx_valid),
        .bb_tx_ready  (bb_tx_ready),
        .bb_tx_data   (bb_tx_data),
        .bb_tx_first  (bb_tx_first),
        .bb_tx_last   (bb_tx_last),
        .bb_rx_valid  (bb_rx_valid),
        .bb_rx_data   (bb_rx_data),
        .bb_rx_first  (bb_rx_first),
        .bb_rx_last   (bb_rx_last)
    );
  end

endmodule
