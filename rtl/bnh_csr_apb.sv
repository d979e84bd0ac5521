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

  // RESETS
  // The handshake toggles of both domains are reset whenever either domain
  // is reset, so they always restart aligned and never replay an access.
  logic apb_rst_n;
  logic hs_rst_p_n;
  logic hs_rst_c_n;
  logic core_up_p_n;
  logic hs_rst_p_in_n;
  logic hs_rst_c_in_n;

  assign hs_rst_p_in_n = presetn & rst_n;
  assign hs_rst_c_in_n = presetn & rst_n;

  bnh_rst_sync u_apb_rst (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(apb_rst_n)
  );

  bnh_rst_sync u_hs_rst_p (
      .clk      (pclk),
      .rst_in_n (hs_rst_p_in_n),
      .rst_out_n(hs_rst_p_n)
  );

  bnh_rst_sync u_hs_rst_c (
      .clk      (clk),
      .rst_in_n (hs_rst_c_in_n),
      .rst_out_n(hs_rst_c_n)
  );

  bnh_rst_sync u_core_up_p (
      .clk      (pclk),
      .rst_in_n (rst_n),
      .rst_out_n(core_up_p_n)
  );

  // PCLK DOMAIN
  logic hs_up_p_q;

  always_ff @(posedge pclk or negedge hs_rst_p_n) begin
    if (!hs_rst_p_n) begin
      hs_up_p_q <= 1'b0;
    end else begin
      hs_up_p_q <= 1'b1;
    end
  end

  apb_state_e        apb_state_q;
  logic              req_toggle_q;
  logic              ack_toggle_p;
  logic              core_ready_p;
  logic              core_ready_c_q;
  logic              ack_toggle_c_q;
  logic       [31:0] rdata_c_q;
  logic              access_start;

  bnh_sync_bit #(
      .WIDTH(2)
  ) u_sync_to_p (
      .clk  (pclk),
      .rst_n(hs_rst_p_n),
      .d    ({ack_toggle_c_q, core_ready_c_q}),
      .q    ({ack_toggle_p, core_ready_p})
  );

  assign access_start = (apb_state_q == APB_IDLE) && psel && penable && core_up_p_n && hs_up_p_q &&
                        core_ready_p;

  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q <= APB_IDLE;
      pready      <= 1'b0;
      pslverr     <= 1'b0;
      prdata      <= '0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      case (apb_state_q)
        APB_IDLE: begin
          // Refused while clk is in reset
          if (psel && penable && !pready && !core_up_p_n) begin
            pready      <= 1'b1;
            pslverr     <= 1'b1;
            prdata      <= '0;
            apb_state_q <= APB_DONE;
          end else if (psel && !pready && access_start) begin
            apb_state_q <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (!core_up_p_n || !hs_up_p_q) begin
            pready      <= 1'b1;
            pslverr     <= 1'b1;
            prdata      <= '0;
            apb_state_q <= APB_DONE;
          end else if (ack_toggle_p == req_toggle_q) begin
            pready      <= 1'b1;
            prdata      <= rdata_c_q;
            apb_state_q <= APB_DONE;
          end
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // Request toggle and held request
  logic        req_write_q;
  logic [11:2] req_addr_q;
  logic [31:0] req_wdata_q;

  always_ff @(posedge pclk or negedge hs_rst_p_n) begin
    if (!hs_rst_p_n) begin
      req_toggle_q <= 1'b0;
    end else if (access_start && !pready) begin
      req_toggle_q <= !req_toggle_q;
    end
  end

  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      req_write_q <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else if (access_start && !pready) begin
      req_write_q <= pwrite;
      req_addr_q  <= paddr[11:2];
      req_wdata_q <= pwdata;
    end
  end

  // CLK DOMAIN
  logic req_toggle_c;
  logic seen_toggle_c_q;
  logic busy_c_q;

  bnh_sync_bit u_sync_to_c (
      .clk  (clk),
      .rst_n(hs_rst_c_n),
      .d    (req_toggle_q),
      .q    (req_toggle_c)
  );

  // The request fields are stable from the toggle until the acknowledgment
  assign apb_reg_req   = (req_toggle_c != seen_toggle_c_q) && !busy_c_q && core_ready_c_q;
  assign apb_reg_write = req_write_q;
  assign apb_reg_addr  = req_addr_q;
  assign apb_reg_wdata = req_wdata_q;

  always_ff @(posedge clk or negedge hs_rst_c_n) begin
    if (!hs_rst_c_n) begin
      seen_toggle_c_q <= 1'b0;
      ack_toggle_c_q  <= 1'b0;
      busy_c_q        <= 1'b0;
      core_ready_c_q  <= 1'b0;
    end else begin
      core_ready_c_q <= 1'b1;
      if (apb_reg_req) begin
        busy_c_q        <= 1'b1;
        seen_toggle_c_q <= req_toggle_c;
      end
      if (busy_c_q && reg_apb_done) begin
        busy_c_q       <= 1'b0;
        ack_toggle_c_q <= seen_toggle_c_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_c_q <= '0;
    end else if (busy_c_q && reg_apb_done) begin
      rdata_c_q <= reg_apb_rdata;
    end
  end

endmodule
