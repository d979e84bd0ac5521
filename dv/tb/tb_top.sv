// Two Bonham-DLL instances joined by the testbench channel.
module tb_top
  import bnh_pkg::*;
  import bnh_tb_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned IRS_DEPTH   = 16,
    parameter int unsigned NUM_CLASSES = 4
);

  // CLOCKS
  logic clk;
  logic pclk;

  initial begin
    clk = 1'b0;
    forever #1302 clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #3337;
    forever #5000 pclk = ~pclk;
  end

  // INTERFACES
  bnh_apb_if apb_a (.pclk(pclk));
  bnh_apb_if apb_b (.pclk(pclk));
  bnh_bb_if bb_a (.clk(clk));
  bnh_bb_if bb_b (.clk(clk));
  bnh_axis_if ing_a[4] (.clk(clk));
  bnh_axis_if ing_b[4] (.clk(clk));
  bnh_axis_if egr_a[4] (.clk(clk));
  bnh_axis_if egr_b[4] (.clk(clk));

  virtual bnh_axis_if ing_vif[2][4];
  virtual bnh_axis_if egr_vif[2][4];

  // INSTANCE PORTS
  logic [1:0][NUM_CLASSES-1:0]                 s_tvalid;
  logic [1:0][NUM_CLASSES-1:0]                 s_tready;
  logic [1:0][NUM_CLASSES-1:0][    BEAT_W-1:0] s_tdata;
  logic [1:0][NUM_CLASSES-1:0][BEAT_BYTES-1:0] s_tkeep;
  logic [1:0][NUM_CLASSES-1:0]                 s_tlast;
  logic [1:0][NUM_CLASSES-1:0]                 s_tuser;
  logic [1:0][NUM_CLASSES-1:0]                 m_tvalid;
  logic [1:0][NUM_CLASSES-1:0]                 m_tready;
  logic [1:0][NUM_CLASSES-1:0][    BEAT_W-1:0] m_tdata;
  logic [1:0][NUM_CLASSES-1:0][BEAT_BYTES-1:0] m_tkeep;
  logic [1:0][NUM_CLASSES-1:0]                 m_tlast;
  logic [1:0][NUM_CLASSES-1:0]                 m_tuser;

  for (genvar c = 0; c < 4; c++) begin : g_class
    initial begin
      ing_vif[0][c] = ing_a[c];
      ing_vif[1][c] = ing_b[c];
      egr_vif[0][c] = egr_a[c];
      egr_vif[1][c] = egr_b[c];
    end
    if (c < NUM_CLASSES) begin : g_used
      assign s_tvalid[0][c]  = ing_a[c].tvalid;
      assign s_tdata[0][c]   = ing_a[c].tdata;
      assign s_tkeep[0][c]   = ing_a[c].tkeep;
      assign s_tlast[0][c]   = ing_a[c].tlast;
      assign s_tuser[0][c]   = ing_a[c].tuser;
      assign ing_a[c].tready = s_tready[0][c];
      assign s_tvalid[1][c]  = ing_b[c].tvalid;
      assign s_tdata[1][c]   = ing_b[c].tdata;
      assign s_tkeep[1][c]   = ing_b[c].tkeep;
      assign s_tlast[1][c]   = ing_b[c].tlast;
      assign s_tuser[1][c]   = ing_b[c].tuser;
      assign ing_b[c].tready = s_tready[1][c];

      assign egr_a[c].tvalid = m_tvalid[0][c];
      assign egr_a[c].tdata  = m_tdata[0][c];
      assign egr_a[c].tkeep  = m_tkeep[0][c];
      assign egr_a[c].tlast  = m_tlast[0][c];
      assign egr_a[c].tuser  = m_tuser[0][c];
      assign m_tready[0][c]  = egr_a[c].tready;
      assign egr_b[c].tvalid = m_tvalid[1][c];
      assign egr_b[c].tdata  = m_tdata[1][c];
      assign egr_b[c].tkeep  = m_tkeep[1][c];
      assign egr_b[c].tlast  = m_tlast[1][c];
      assign egr_b[c].tuser  = m_tuser[1][c];
      assign m_tready[1][c]  = egr_b[c].tready;
    end else begin : g_unused
      assign ing_a[c].tready = 1'b0;
      assign ing_b[c].tready = 1'b0;
      assign egr_a[c].tvalid = 1'b0;
      assign egr_a[c].tdata  = '0;
      assign egr_a[c].tkeep  = '0;
      assign egr_a[c].tlast  = 1'b0;
      assign egr_a[c].tuser  = 1'b0;
      assign egr_b[c].tvalid = 1'b0;
      assign egr_b[c].tdata  = '0;
      assign egr_b[c].tkeep  = '0;
      assign egr_b[c].tlast  = 1'b0;
      assign egr_b[c].tuser  = 1'b0;
    end
  end

  // INSTANCES
  bnh_top #(
      .BUF_BYTES  (BUF_BYTES),
      .IRS_DEPTH  (IRS_DEPTH),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_a (
      .clk          (clk),
      .rst_n        (bb_a.rst_n),
      .pclk         (pclk),
      .presetn      (apb_a.presetn),
      .psel         (apb_a.psel),
      .penable      (apb_a.penable),
      .pwrite       (apb_a.pwrite),
      .paddr        (apb_a.paddr),
      .pwdata       (apb_a.pwdata),
      .prdata       (apb_a.prdata),
      .pready       (apb_a.pready),
      .pslverr      (apb_a.pslverr),
      .irq          (apb_a.irq),
      .s_axis_tvalid(s_tvalid[0]),
      .s_axis_tready(s_tready[0]),
      .s_axis_tdata (s_tdata[0]),
      .s_axis_tkeep (s_tkeep[0]),
      .s_axis_tlast (s_tlast[0]),
      .s_axis_tuser (s_tuser[0]),
      .m_axis_tvalid(m_tvalid[0]),
      .m_axis_tready(m_tready[0]),
      .m_axis_tdata (m_tdata[0]),
      .m_axis_tkeep (m_tkeep[0]),
      .m_axis_tlast (m_tlast[0]),
      .m_axis_tuser (m_tuser[0]),
      .bb_tx_valid  (bb_a.tx_valid),
      .bb_tx_ready  (bb_a.tx_ready),
      .bb_tx_data   (bb_a.tx_data),
      .bb_tx_first  (bb_a.tx_first),
      .bb_tx_last   (bb_a.tx_last),
      .bb_rx_valid  (bb_a.rx_valid),
      .bb_rx_data   (bb_a.rx_data),
      .bb_rx_first  (bb_a.rx_first),
      .bb_rx_last   (bb_a.rx_last)
  );

  bnh_top #(
      .BUF_BYTES  (BUF_BYTES),
      .IRS_DEPTH  (IRS_DEPTH),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_b (
      .clk          (clk),
      .rst_n        (bb_b.rst_n),
      .pclk         (pclk),
      .presetn      (apb_b.presetn),
      .psel         (apb_b.psel),
      .penable      (apb_b.penable),
      .pwrite       (apb_b.pwrite),
      .paddr        (apb_b.paddr),
      .pwdata       (apb_b.pwdata),
      .prdata       (apb_b.prdata),
      .pready       (apb_b.pready),
      .pslverr      (apb_b.pslverr),
      .irq          (apb_b.irq),
      .s_axis_tvalid(s_tvalid[1]),
      .s_axis_tready(s_tready[1]),
      .s_axis_tdata (s_tdata[1]),
      .s_axis_tkeep (s_tkeep[1]),
      .s_axis_tlast (s_tlast[1]),
      .s_axis_tuser (s_tuser[1]),
      .m_axis_tvalid(m_tvalid[1]),
      .m_axis_tready(m_tready[1]),
      .m_axis_tdata (m_tdata[1]),
      .m_axis_tkeep (m_tkeep[1]),
      .m_axis_tlast (m_tlast[1]),
      .m_axis_tuser (m_tuser[1]),
      .bb_tx_valid  (bb_b.tx_valid),
      .bb_tx_ready  (bb_b.tx_ready),
      .bb_tx_data   (bb_b.tx_data),
      .bb_tx_first  (bb_b.tx_first),
      .bb_tx_last   (bb_b.tx_last),
      .bb_rx_valid  (bb_b.rx_valid),
      .bb_rx_data   (bb_b.rx_data),
      .bb_rx_first  (bb_b.rx_first),
      .bb_rx_last   (bb_b.rx_last)
  );

  // TEST
  bnh_env env;
  bnh_tests test;
  bit tb_ready;

  always @(posedge clk) if (tb_ready) env.tick();

  initial begin
    string name;
    int seed;
    // Resets start high so that their assertion is an edge
    tb_ready = 1'b0;
    bb_a.rst_n = 1'b1;
    bb_b.rst_n = 1'b1;
    apb_a.presetn = 1'b1;
    apb_b.presetn = 1'b1;
    name = "smoke";
    void'($value$plusargs("TEST=%s", name));
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    bnh_log::test_name = name;
    bnh_log::seed = seed;
    process::self().srandom(seed);
    #1;
    bb_a.rst_n = 1'b0;
    bb_b.rst_n = 1'b0;
    apb_a.presetn = 1'b0;
    apb_b.presetn = 1'b0;
    env = new(BUF_BYTES, IRS_DEPTH, NUM_CLASSES, bb_a, bb_b, apb_a, apb_b, ing_vif, egr_vif);
    void'($value$plusargs("WATCHDOG=%d", env.watchdog_cycles));
    void'($value$plusargs("ERROR_LIMIT=%d", bnh_log::print_limit));
    void'($value$plusargs("MAX_CYCLES=%d", env.max_cycles));
    if ($test$plusargs("NO_PARITY")) env.parser.check_parity = 0;
    if ($test$plusargs("TRACE")) begin
      env.trace = 1;
      env.arq[0].trace = 1;
      env.arq[1].trace = 1;
    end
    test = new(env, name);
    env.drive_idle();
    tb_ready = 1'b1;

    fork
      test.run();
      wait (env.stop_requested);
    join_any
    disable fork;
    env.cover_report();

    if (bnh_log::errors == 0) begin
      $display("PASS %s seed %0d params %0d/%0d/%0d cycles %0d", name, seed, BUF_BYTES, IRS_DEPTH,
               NUM_CLASSES, bnh_log::cycle);
    end else begin
      bnh_log::summary();
      $display("FAIL %s seed %0d params %0d/%0d/%0d cycles %0d errors %0d", name, seed, BUF_BYTES,
               IRS_DEPTH, NUM_CLASSES, bnh_log::cycle, bnh_log::errors);
      $error("%0d errors", bnh_log::errors);
    end
    $finish;
  end

endmodule
