// Random APB traffic across random resets of both domains for the register block checker.
module tb_csr_apb;
  import bnh_pkg::*;

  localparam int unsigned ACCESSES = 4000;

  logic                     clk;
  logic                     rst_n;
  logic                     pclk;
  logic                     presetn;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic     [         11:0] paddr;
  logic     [         31:0] pwdata;
  logic                     pready;
  logic                     pslverr;
  status_t                  status;
  cnt_inc_t                 cnt_inc;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read data and outputs are judged by the bound checker
  logic     [         31:0] prdata;
  logic                     irq;
  cfg_t                     cfg;
  logic     [TIME_US_W-1:0] now_us;
  /* verilator lint_on UNUSEDSIGNAL */
  int                       ok_count;
  int                       err_count;
  int                       abort_count;

  assign status  = '0;
  assign cnt_inc = '0;

  bnh_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .csr_all_cfg    (cfg),
      .all_csr_status (status),
      .all_csr_cnt_inc(cnt_inc),
      .csr_all_now_us (now_us)
  );

  // CLOCKS
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    forever #12 pclk = ~pclk;
  end

  // RESETS
  // Either domain is reset now and then, at any time, also in the middle of an access
  /* verilator lint_off ZERODLY */
  // Random delays are never zero
  task automatic reset_wait(int unsigned low, int unsigned high);
    int unsigned delay;
    delay = $urandom_range(high, low);
    #(delay);
  endtask

  initial begin
    rst_n   = 1'b0;
    presetn = 1'b0;
    #100;
    rst_n   = 1'b1;
    presetn = 1'b1;
    forever begin
      reset_wait(500, 20000);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          rst_n = 1'b0;
          reset_wait(1, 200);
          rst_n = 1'b1;
        end
        1: begin
          presetn = 1'b0;
          reset_wait(1, 200);
          presetn = 1'b1;
        end
        default: begin
          rst_n = 1'b0;
          reset_wait(1, 100);
          presetn = 1'b0;
          reset_wait(1, 100);
          rst_n = 1'b1;
          reset_wait(1, 100);
          presetn = 1'b1;
        end
      endcase
    end
  end
  /* verilator lint_on ZERODLY */

  // APB MASTER
  // An APB reset ends the access at once, as the master's own reset would
  logic [11:0] reg_addr           [4];
  logic        sel_q;
  logic        enable_q;
  int          reset_count;
  int          access_reset_count;

  initial begin
    reg_addr[0] = 12'h014;
    reg_addr[1] = 12'h01C;
    reg_addr[2] = 12'h020;
    reg_addr[3] = 12'h030;
  end

  initial reset_count = 0;

  always @(negedge presetn) reset_count++;

  assign psel    = sel_q && (reset_count == access_reset_count);
  assign penable = enable_q && (reset_count == access_reset_count);

  initial begin
    sel_q              = 1'b0;
    enable_q           = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    access_reset_count = 0;
    ok_count           = 0;
    err_count          = 0;
    abort_count        = 0;
    for (int n = 0; n < ACCESSES; n++) begin
      repeat ($urandom_range(0, 3)) @(posedge pclk);
      while (!presetn) @(posedge pclk);
      access_reset_count = reset_count;
      sel_q    <= 1'b1;
      enable_q <= 1'b0;
      pwrite   <= 1'($urandom_range(0, 1));
      paddr    <= reg_addr[$urandom_range(0, 3)];
      pwdata   <= $urandom;
      @(posedge pclk);
      enable_q <= 1'b1;
      do begin
        @(posedge pclk);
      end while ((reset_count == access_reset_count) && !pready);
      if (reset_count != access_reset_count) begin
        abort_count++;
      end else if (pslverr) begin
        err_count++;
      end else begin
        ok_count++;
      end
      sel_q    <= 1'b0;
      enable_q <= 1'b0;
    end
    $display("tb_csr_apb: %0d completed, %0d refused, %0d cut by APB reset", ok_count, err_count,
             abort_count);
    if (ok_count < ACCESSES / 2 || err_count == 0) begin
      $error("tb_csr_apb: too few completed or refused accesses");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #(ACCESSES * 5000);
    $error("tb_csr_apb: watchdog expired");
    $finish;
  end

endmodule
