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
    input logic               core_up_p,
    input logic               ack_p,
    input logic               align_ack_p,
    input logic               req_q,
    input logic               access_start,
    input logic               req_c,
    input logic               align_c,
    input logic               busy_c_q,
    input logic               ack_c_q,
    input logic               align_ack_c_q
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
  // reset, and performed once; refusals come only around a clk reset, up to
  // ERR_AGE pclk edges after the clk side has been up for UP_EDGES clk edges.
  localparam int unsigned UP_EDGES = 3;  // clk edges from clk reset release to the clk side up
  localparam int unsigned ERR_AGE = 2;  // pclk edges from the clk side up to a refusal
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
    end else begin
      core_up_p_q <= 1'b1;
      if (psel && !penable) begin
        access_clean <= core_up_p_q;
      end
    end
  end

  logic [1:0] clk_age;
  logic       clk_up_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_age <= '0;
    end else if (clk_age != 2'(UP_EDGES)) begin
      clk_age <= clk_age + 2'd1;
    end
  end

  assign clk_up_n = (clk_age == 2'(UP_EDGES));

  always_ff @(posedge pclk or negedge clk_up_n) begin
    if (!clk_up_n) begin
      core_rst_age <= '0;
    end else if (core_rst_age != '1) begin
      core_rst_age <= core_rst_age + 3'd1;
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

  // HANDSHAKE
  // One core access per request level, and a new request only once the clk side holds nothing of
  // the last one. The level held at a clk reset is not taken after it.
  logic taken_c_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_c_q <= 1'b1;
    end else if (apb_reg_req) begin
      taken_c_q <= 1'b1;
    end else if (!req_c) begin
      taken_c_q <= 1'b0;
    end
  end

  ap_req_once_per_level :
  assert property (@(posedge clk) disable iff (!rst_n) apb_reg_req |-> !taken_c_q);

  ap_req_after_ack_fell :
  assert property (@(posedge pclk) disable iff (!presetn) access_start && core_up_p_q |->
      !req_c && !busy_c_q && !ack_c_q);

  ap_req_only_when_aligned :
  assert property (@(posedge pclk) disable iff (!presetn) access_start |-> !align_ack_p && !ack_p);

  // The fields the core reads stay those of the request while the clk side holds it
  ap_req_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_c && !ack_c_q |-> $stable(
      apb_reg_write
  ) && $stable(
      apb_reg_addr
  ) && $stable(
      apb_reg_wdata
  ));

  // CLOCK CROSSINGS
  // Each side reads the other only through flops on its own clock, and no reset of the other side
  // reaches it. A change of a watched signal is timed against the last rising edge of its own
  // clock, which falls in the same time step when the edge caused it, and an off-edge change leaves
  // a flag that is asserted low at the next edge. The own reset may change a side at any time.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  time  pclk_rise_time = 0;
  time  clk_rise_time = 0;
  logic pclk_side_off_edge = 1'b0;
  logic clk_side_off_edge = 1'b0;
  logic fields_off_edge = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge pclk) begin
    pclk_rise_time = $time;
  end

  always @(posedge clk) begin
    clk_rise_time = $time;
  end

  always @(pready or pslverr or prdata or core_up_p or ack_p or align_ack_p or req_q) begin
    if (presetn && ($time != pclk_rise_time)) pclk_side_off_edge = 1'b1;
  end

  always @(apb_reg_req or req_c or align_c or busy_c_q or ack_c_q or align_ack_c_q) begin
    if (rst_n && ($time != clk_rise_time)) clk_side_off_edge = 1'b1;
  end

  always @(apb_reg_write or apb_reg_addr or apb_reg_wdata) begin
    if ($time != pclk_rise_time) fields_off_edge = 1'b1;
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge pclk) begin
    pclk_side_off_edge <= 1'b0;
    fields_off_edge    <= 1'b0;
  end

  always @(posedge clk) begin
    clk_side_off_edge <= 1'b0;
  end

  ap_pclk_side_at_pclk_edge :
  assert property (@(posedge pclk) !pclk_side_off_edge);

  ap_clk_side_at_clk_edge :
  assert property (@(posedge clk) !clk_side_off_edge);

  ap_req_fields_at_pclk_edge :
  assert property (@(posedge pclk) !fields_off_edge);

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
    .core_up_p    (u_apb.core_up_p),
    .ack_p        (u_apb.ack_p),
    .align_ack_p  (u_apb.align_ack_p),
    .req_q        (u_apb.req_q),
    .access_start (u_apb.access_start),
    .req_c        (u_apb.req_c),
    .align_c      (u_apb.align_c),
    .busy_c_q     (u_apb.busy_c_q),
    .ack_c_q      (u_apb.ack_c_q),
    .align_ack_c_q(u_apb.align_ack_c_q)
);
`endif
