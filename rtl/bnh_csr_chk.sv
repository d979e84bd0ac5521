// Bound checks of the register block and its APB bridge.
module bnh_csr_chk
  import bnh_pkg::*;
(
    input logic               pclk,
    input logic               presetn,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [       11:2] paddr,
    input logic [       31:0] pwdata,
    input logic [       31:0] prdata,
    input logic               pready,
    input logic               pslverr,
    input logic               clk,
    input logic               rst_n,
    input logic               apb_reg_req,
    input logic               apb_reg_write,
    input logic [       11:2] apb_reg_addr,
    input logic [       31:0] apb_reg_wdata,
    input logic               reg_apb_done,
    input logic [       31:0] reg_apb_rdata,
    input logic [NUM_IRQ-1:0] irq_status_q,
    input logic [NUM_IRQ-1:0] irq_event,
    input logic               hs_rst_p_n,
    input logic               hs_rst_c_n,
    input logic               core_up_p_n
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

  // APB ACCESS ORDER
  // Every core access is the APB access in flight, started with clk out of
  // reset, and performed once; refusals come only around a clk reset.
  localparam int unsigned ERR_AGE = 2;  // pclk edges from clk reset release to a refusal
  localparam int unsigned WAIT_MAX = 25;  // for clocks within a factor of three of each other

  logic [ 7:0] access_id;
  logic        core_up_p_q;
  logic        access_clean;
  logic [ 2:0] core_rst_age;
  logic        both_up_n;
  logic [ 4:0] wait_age;
  logic [ 7:0] done_id;
  logic        done_valid;
  logic [31:0] done_rdata;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      access_id <= '0;
    end else if (psel && !penable) begin
      access_id <= access_id + 8'd1;
    end
  end

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      core_up_p_q  <= 1'b0;
      access_clean <= 1'b0;
      core_rst_age <= '0;
    end else begin
      core_up_p_q <= 1'b1;
      if (psel && !penable) begin
        access_clean <= core_up_p_q;
      end
      if (core_rst_age != '1) begin
        core_rst_age <= core_rst_age + 3'd1;
      end
    end
  end

  assign both_up_n = presetn && rst_n;

  always_ff @(posedge pclk or negedge both_up_n) begin
    if (!both_up_n) begin
      wait_age <= '0;
    end else if (psel && penable && !pready) begin
      if (wait_age != '1) begin
        wait_age <= wait_age + 5'd1;
      end
    end else begin
      wait_age <= '0;
    end
  end

  // Last access the core performed, kept across clk resets
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      done_id    <= '0;
      done_valid <= 1'b0;
    end else if (apb_reg_req) begin
      done_id    <= access_id;
      done_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_apb_done) begin
      done_rdata <= reg_apb_rdata;
    end
  end

  ap_req_is_access_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !presetn) apb_reg_req |->
      psel && penable && access_clean && (apb_reg_write == pwrite) &&
      (apb_reg_addr == paddr) && (apb_reg_wdata == pwdata));

  ap_req_once :
  assert property (@(posedge clk) disable iff (!rst_n || !presetn) apb_reg_req |->
      !(done_valid && (done_id == access_id)));

  ap_ok_was_performed :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && pready && !pslverr |->
      done_valid && (done_id == access_id) && (pwrite || (prdata == done_rdata)));

  ap_err_near_core_reset :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> core_rst_age <= 3'(ERR_AGE));

  ap_ready_bound :
  assert property (@(posedge pclk) disable iff (!both_up_n) wait_age <= 5'(WAIT_MAX));

  // RESET CROSSINGS
  // The handshake resets of either side fall with that side's own reset or at its own clock edge,
  // and the request fields held for clk change only at a pclk edge while clk is up. Each fall is
  // timed against the last rising edge, in the same time step as the edge when it is caused by it,
  // and the flag it leaves is asserted low at the next edge.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  time  pclk_rise_time = 0;
  time  clk_rise_time = 0;
  logic hs_p_off_edge = 1'b0;
  logic hs_c_off_edge = 1'b0;
  logic core_up_off_edge = 1'b0;
  logic fields_off_edge = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge pclk) begin
    pclk_rise_time = $time;
  end

  always @(posedge clk) begin
    clk_rise_time = $time;
  end

  always @(negedge hs_rst_p_n) begin
    if (presetn && ($time != pclk_rise_time)) hs_p_off_edge = 1'b1;
  end

  always @(negedge core_up_p_n) begin
    if ($time != pclk_rise_time) core_up_off_edge = 1'b1;
  end

  always @(negedge hs_rst_c_n) begin
    if (rst_n && ($time != clk_rise_time)) hs_c_off_edge = 1'b1;
  end

  always @(apb_reg_write or apb_reg_addr or apb_reg_wdata) begin
    if (rst_n && ($time != pclk_rise_time)) fields_off_edge = 1'b1;
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge pclk) begin
    hs_p_off_edge    <= 1'b0;
    core_up_off_edge <= 1'b0;
    fields_off_edge  <= 1'b0;
  end

  always @(posedge clk) begin
    hs_c_off_edge <= 1'b0;
  end

  ap_hs_rst_p_at_pclk_edge :
  assert property (@(posedge pclk) !hs_p_off_edge);

  ap_core_up_at_pclk_edge :
  assert property (@(posedge pclk) !core_up_off_edge);

  ap_hs_rst_c_at_clk_edge :
  assert property (@(posedge clk) !hs_c_off_edge);

  ap_req_fields_at_pclk_edge :
  assert property (@(posedge pclk) !fields_off_edge);

  // The fields the core reads are those of the request it is taking
  ap_req_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_reg_req |-> $stable(
      apb_reg_write
  ) && $stable(
      apb_reg_addr
  ) && $stable(
      apb_reg_wdata
  ));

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
    .pclk         (pclk),
    .presetn      (presetn),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr[11:2]),
    .pwdata       (pwdata),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_reg_req  (apb_reg_req),
    .apb_reg_write(apb_reg_write),
    .apb_reg_addr (apb_reg_addr),
    .apb_reg_wdata(apb_reg_wdata),
    .reg_apb_done (reg_apb_done),
    .reg_apb_rdata(reg_apb_rdata),
    .irq_status_q (irq_status_q),
    .irq_event    (irq_event),
    .hs_rst_p_n   (u_apb.hs_rst_p_n),
    .hs_rst_c_n   (u_apb.hs_rst_c_n),
    .core_up_p_n  (u_apb.core_up_p_n)
);
`endif
