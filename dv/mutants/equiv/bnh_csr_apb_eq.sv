// APB bridge against a mutant copy, any inputs, clocks and resets, for the equivalence proof.
module bnh_csr_apb_eq (
    input logic        pclk,
    input logic        presetn,
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        reg_apb_done,
    input logic [31:0] reg_apb_rdata
);

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
    logic        apb_reg_req;
    logic        apb_reg_write;
    logic [11:2] apb_reg_addr;
    logic [31:0] apb_reg_wdata;
  } apb_out_t;

  apb_out_t gold;
  apb_out_t mutant;

  bnh_csr_apb u_gold (
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (gold.prdata),
      .pready       (gold.pready),
      .pslverr      (gold.pslverr),
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_reg_req  (gold.apb_reg_req),
      .apb_reg_write(gold.apb_reg_write),
      .apb_reg_addr (gold.apb_reg_addr),
      .apb_reg_wdata(gold.apb_reg_wdata),
      .reg_apb_done (reg_apb_done),
      .reg_apb_rdata(reg_apb_rdata)
  );

  bnh_csr_apb_mutant u_mutant (
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (mutant.prdata),
      .pready       (mutant.pready),
      .pslverr      (mutant.pslverr),
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_reg_req  (mutant.apb_reg_req),
      .apb_reg_write(mutant.apb_reg_write),
      .apb_reg_addr (mutant.apb_reg_addr),
      .apb_reg_wdata(mutant.apb_reg_wdata),
      .reg_apb_done (reg_apb_done),
      .reg_apb_rdata(reg_apb_rdata)
  );

  // Both copies start in reset; afterwards every input is free. The request fields are data
  // registers without a reset, so they are compared only while a request is offered.
  logic [31:0] step;

  bnh_fv_step u_step (
      .d(32'd1),
      .q(step)
  );

  always_comb begin
    if (step == '0) begin
      assume (!presetn && !rst_n);
    end
    assert (gold.prdata == mutant.prdata);
    assert (gold.pready == mutant.pready);
    assert (gold.pslverr == mutant.pslverr);
    assert (gold.apb_reg_req == mutant.apb_reg_req);
    if (gold.apb_reg_req) begin
      assert (gold.apb_reg_write == mutant.apb_reg_write);
      assert (gold.apb_reg_addr == mutant.apb_reg_addr);
      assert (gold.apb_reg_wdata == mutant.apb_reg_wdata);
    end
  end

endmodule
