// APB slave front end that carries one access at a time into the clk domain.
module bnh_csr_apb (
    // APB side
    input  logic        pclk,
    input  logic        presetn,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole words, so the byte offset is not decoded
    input  logic [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Core side
    input  logic        clk,
    input  logic        rst_n,
    output logic        apb_reg_req,
    output logic        apb_reg_write,
    output logic [11:2] apb_reg_addr,
    output logic [31:0] apb_reg_wdata,
    input  logic        reg_apb_done,
    input  logic [31:0] reg_apb_rdata
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  // PCLK RESET AND CORE STATE
  logic apb_rst_n;
  logic core_up_c;
  logic core_up_p;

  bnh_rst_sync u_apb_rst (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(apb_rst_n)
  );

  // Read as a condition only: the clk reset never resets a pclk flop
  bnh_sync_rst u_core_up_p (
      .clk      (pclk),
      .rst_in_n (core_up_c),
      .rst_out_n(core_up_p)
  );

  // CLK SIDE LEVELS ON PCLK
  // Both read as set after presetn, so the pclk side waits for the real levels to be low
  logic ack_c_q;
  logic align_ack_c_q;
  logic ack_p;
  logic align_ack_p;

  bnh_sync_bit #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync_to_p (
      .clk  (pclk),
      .rst_n(apb_rst_n),
      .d    ({ack_c_q, align_ack_c_q}),
      .q    ({ack_p, align_ack_p})
  );

  // ALIGNMENT AFTER EITHER RESET
  // A reset of either side can leave a dropped request in the clk synchronizer, which the clk
  // side may still take and acknowledge after the pclk side has given up on it. After presetn and
  // after every clk reset the pclk side therefore raises align_q once, with a handshake of its own,
  // and raises no new request and loads no fields until the clk side has answered, having seen the
  // request low and finished any access. A late acknowledgment is then never taken for a new
  // request.
  logic align_need_q;
  logic align_q;
  logic align_start;

  assign align_start = align_need_q && core_up_p && !align_q && !align_ack_p;

  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      align_need_q <= 1'b1;
      align_q      <= 1'b0;
    end else begin
      if (!core_up_p) begin
        align_need_q <= 1'b1;
      end else if (align_start) begin
        align_need_q <= 1'b0;
      end
      if (align_start) begin
        align_q <= 1'b1;
      end else if (align_ack_p && core_up_p) begin
        align_q <= 1'b0;
      end
    end
  end

  // APB FSM
  apb_state_e        apb_state_q;
  logic              req_q;
  logic       [31:0] rdata_c_q;
  logic              ready_p;
  logic              access_start;

  assign ready_p = !align_need_q && !align_q && !align_ack_p && !ack_p;
  assign access_start = (apb_state_q == APB_IDLE) && psel && penable && !pready && core_up_p &&
                        ready_p;

  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q <= APB_IDLE;
      req_q       <= 1'b0;
      pready      <= 1'b0;
      pslverr     <= 1'b0;
      prdata      <= '0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      case (apb_state_q)
        APB_IDLE: begin
          // Refused while clk is in reset
          if (psel && penable && !pready && !core_up_p) begin
            pready      <= 1'b1;
            pslverr     <= 1'b1;
            prdata      <= '0;
            apb_state_q <= APB_DONE;
          end else if (access_start) begin
            req_q       <= 1'b1;
            apb_state_q <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (!core_up_p) begin
            pready      <= 1'b1;
            pslverr     <= 1'b1;
            prdata      <= '0;
            req_q       <= 1'b0;
            apb_state_q <= APB_DONE;
          end else if (ack_p) begin
            pready      <= 1'b1;
            prdata      <= rdata_c_q;
            req_q       <= 1'b0;
            apb_state_q <= APB_DONE;
          end
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // Held request, loaded only when an access starts
  logic        req_write_q;
  logic [11:2] req_addr_q;
  logic [31:0] req_wdata_q;

  always_ff @(posedge pclk) begin
    if (access_start) begin
      req_write_q <= pwrite;
      req_addr_q  <= paddr[11:2];
      req_wdata_q <= pwdata;
    end
  end

  // CLK SIDE
  // After rst_n both levels read as set and both acknowledgments start set, so the clk side takes
  // nothing and raises no answer until it has seen the level low. A request held across the reset
  // is never taken after it, and so never done twice.
  localparam int unsigned UP_DELAY = 2;  // clk edges before the core_up_c_q edge

  logic                req_c;
  logic                align_c;
  logic                busy_c_q;
  logic [UP_DELAY-1:0] up_delay_c_q;
  logic                core_up_c_q;

  // The clk side reports itself up from the edge at which it first acts on real samples of the
  // pclk levels, so the pclk side reads no answer that the reset alone has set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_delay_c_q <= '0;
      core_up_c_q  <= 1'b0;
    end else begin
      up_delay_c_q <= {up_delay_c_q[UP_DELAY-2:0], 1'b1};
      core_up_c_q  <= up_delay_c_q[UP_DELAY-1];
    end
  end

  assign core_up_c = core_up_c_q;

  bnh_sync_bit #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync_to_c (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({req_q, align_q}),
      .q    ({req_c, align_c})
  );

  // The request fields are stable from req_q rising until ack_p is seen
  assign apb_reg_req   = req_c && !ack_c_q && !busy_c_q;
  assign apb_reg_write = req_write_q;
  assign apb_reg_addr  = req_addr_q;
  assign apb_reg_wdata = req_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_c_q      <= 1'b0;
      ack_c_q       <= 1'b1;
      align_ack_c_q <= 1'b1;
    end else begin
      if (apb_reg_req) begin
        busy_c_q <= 1'b1;
      end
      if (busy_c_q && reg_apb_done) begin
        busy_c_q <= 1'b0;
        ack_c_q  <= 1'b1;
      end
      if (ack_c_q && !req_c) begin
        ack_c_q <= 1'b0;
      end
      if (!align_c) begin
        align_ack_c_q <= 1'b0;
      end else if (!req_c && !busy_c_q && !ack_c_q) begin
        align_ack_c_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy_c_q && reg_apb_done) begin
      rdata_c_q <= reg_apb_rdata;
    end
  end

endmodule
