// Bound checks of the register block and its APB bridge.
module bnh_csr_chk
  import bnh_pkg::*;
(
    input logic               pclk,
    input logic               presetn,
    input logic               psel,
    input logic               penable,
    input logic               pready,
    input logic               pslverr,
    input logic               clk,
    input logic               rst_n,
    input logic               apb_reg_req,
    input logic               reg_apb_done,
    input logic [NUM_IRQ-1:0] irq_status_q,
    input logic [NUM_IRQ-1:0] irq_event
);

  // APB
  ap_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);

  ap_err_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready);

  ap_ready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);

  // Core side: one access at a time
  ap_done_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) apb_reg_req |=> reg_apb_done);

  ap_no_req_while_done :
  assert property (@(posedge clk) disable iff (!rst_n) apb_reg_req |=> !apb_reg_req);

  // Interrupt events are never lost
  ap_irq_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_event != '0) |=> ((irq_status_q & $past(
      irq_event
  )) == $past(
      irq_event
  )));

endmodule

`ifndef SYNTHESIS
bind bnh_csr bnh_csr_chk u_csr_chk (
    .pclk        (pclk),
    .presetn     (presetn),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_reg_req (apb_reg_req),
    .reg_apb_done(reg_apb_done),
    .irq_status_q(irq_status_q),
    .irq_event   (irq_event)
);
`endif
