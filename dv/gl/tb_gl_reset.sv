// Gate-level reset test: from an unknown start, every control output and reset flop is known after reset.
module tb_gl_reset;
  import bnh_pkg::*;

  localparam int unsigned BUF_BYTES = 65536;
  localparam int unsigned IRS_DEPTH = 8;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 200;

  logic                                         clk = 1'b0;
  logic                                         pclk = 1'b0;
  logic                                         rst_n = 1'b0;
  logic                                         presetn = 1'b0;
  logic        [                          31:0] prdata;
  logic                                         pready;
  logic                                         pslverr;
  logic                                         irq;
  logic        [               NUM_CLASSES-1:0] s_axis_tready;
  logic        [               NUM_CLASSES-1:0] m_axis_tvalid;
  logic        [NUM_CLASSES-1:0][    BEAT_W-1:0] m_axis_tdata;
  logic        [NUM_CLASSES-1:0][BEAT_BYTES-1:0] m_axis_tkeep;
  logic        [               NUM_CLASSES-1:0] m_axis_tlast;
  logic        [               NUM_CLASSES-1:0] m_axis_tuser;
  logic                                         bb_tx_valid;
  logic        [                    BEAT_W-1:0] bb_tx_data;
  logic                                         bb_tx_first;
  logic                                         bb_tx_last;

  always #1302 clk = ~clk;
  always #2500 pclk = ~pclk;

  // Inputs stay idle and known; only the design's own state starts unknown
  bnh_top #(
      .BUF_BYTES  (BUF_BYTES),
      .IRS_DEPTH  (IRS_DEPTH),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .s_axis_tvalid('0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast ('0),
      .s_axis_tuser ('0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready('1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .bb_tx_valid  (bb_tx_valid),
      .bb_tx_ready  (1'b1),
      .bb_tx_data   (bb_tx_data),
      .bb_tx_first  (bb_tx_first),
      .bb_tx_last   (bb_tx_last),
      .bb_rx_valid  (1'b0),
      .bb_rx_data   ('0),
      .bb_rx_first  (1'b0),
      .bb_rx_last   (1'b0)
  );

  // CHECKS
  int unsigned errors = 0;
  int unsigned flops = 0;
  int unsigned ports = 0;

  task automatic check_value(input logic unknown, input string name, input string phase);
    if (unknown) begin
      errors++;
      if (errors <= 100) begin
        $error("%s is unknown %s", name, phase);
      end
    end
  endtask

  // Control ports always, data ports whenever their valid is asserted
  task automatic check_ports(input string phase);
    check_value($isunknown(pready), "pready", phase);
    check_value($isunknown(pslverr), "pslverr", phase);
    check_value($isunknown(irq), "irq", phase);
    check_value($isunknown(bb_tx_valid), "bb_tx_valid", phase);
    ports += 4;
    if (bb_tx_valid === 1'b1) begin
      check_value($isunknown({bb_tx_data, bb_tx_first, bb_tx_last}), "bb_tx data", phase);
      ports++;
    end
    if (pready === 1'b1) begin
      check_value($isunknown(prdata), "prdata", phase);
      ports++;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      check_value($isunknown(s_axis_tready[c]), $sformatf("s_axis_tready[%0d]", c), phase);
      check_value($isunknown(m_axis_tvalid[c]), $sformatf("m_axis_tvalid[%0d]", c), phase);
      ports += 2;
      if (m_axis_tvalid[c] === 1'b1) begin
        check_value($isunknown({m_axis_tdata[c], m_axis_tkeep[c], m_axis_tlast[c], m_axis_tuser[c]}),
                    $sformatf("m_axis data[%0d]", c), phase);
        ports++;
      end
    end
  endtask

`define CHECK_FLOP(PIN, NAME) \
    begin \
      check_value($isunknown(PIN), NAME, phase); \
      flops++; \
    end

  task automatic check_flops(input string phase);
`include "gl_flops.svh"
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_flops("in reset");
    check_ports("in reset");
    rst_n = 1'b1;
    presetn = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_ports("after reset");
    end
    check_flops("after reset");

    if (errors == 0 && flops > 0) begin
      $display("PASS gl_reset flop checks %0d port checks %0d", flops, ports);
    end else begin
      $display("FAIL gl_reset errors %0d flop checks %0d port checks %0d", errors, flops, ports);
    end
    $finish;
  end

endmodule
