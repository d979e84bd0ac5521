// APB bridge with free-running clocks and resets, checked by the proof.
module bnh_csr_apb_fv (
    input logic pclk,
    input logic presetn,
    input logic clk,
    input logic rst_n,

    // Master and register file choices
    input logic       any_start,
    input logic       any_mark,
    input logic       any_write,
    input logic [1:0] any_addr,
    input logic       any_data,
    input logic       any_rbit
);

  localparam int unsigned FAIR_STEPS = 6;  // steps between rising edges of either clock
  localparam int unsigned UP_EDGES = 3;  // clk edges from clk reset release to the clk side up
  localparam int unsigned ERR_AGE = 2;  // pclk edges from the clk side up to a refusal
  localparam int unsigned WAIT_MAX = 25;  // pclk edges an access may wait with both domains up
  localparam int unsigned AGE_W = 5;

  typedef enum logic [1:0] {
    M_IDLE,
    M_SETUP,
    M_ACCESS
  } master_state_e;

  // APB MASTER
  master_state_e        m_state;
  logic                 m_go;
  logic                 m_write;
  logic          [ 1:0] m_addr;
  logic                 m_data;
  logic                 m_mark;  // the one watched access
  logic                 mark_used;

  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic          [11:0] paddr;
  logic          [31:0] pwdata;
  logic          [31:0] prdata;
  logic                 pready;
  logic                 pslverr;

  assign m_go = any_start && ((m_state == M_IDLE) || ((m_state == M_ACCESS) && pready));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      m_state <= M_IDLE;
      m_write <= 1'b0;
      m_addr  <= '0;
      m_data  <= 1'b0;
      m_mark  <= 1'b0;
    end else begin
      case (m_state)
        M_SETUP: m_state <= M_ACCESS;
        M_ACCESS: begin
          if (pready) begin
            m_state <= M_IDLE;
          end
        end
        default: ;
      endcase
      if (m_go) begin
        m_state <= M_SETUP;
        m_write <= any_write;
        m_addr  <= any_addr;
        m_data  <= any_data;
        m_mark  <= any_mark && !mark_used;
      end
    end
  end

  // The watch mark rides in write-data bit 0, so a core access of the watched access is known by it
  assign psel    = (m_state != M_IDLE);
  assign penable = (m_state == M_ACCESS);
  assign pwrite  = m_write;
  assign paddr   = {8'h00, m_addr, 2'b00};
  assign pwdata  = {30'h0, m_data, m_mark};

  // REGISTER FILE
  logic        apb_reg_req;
  logic        apb_reg_write;
  logic [11:2] apb_reg_addr;
  logic [31:0] apb_reg_wdata;
  logic        reg_apb_done;
  logic [31:0] reg_apb_rdata;
  logic        core_done_q;
  logic        core_rbit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_done_q <= 1'b0;
      core_rbit_q <= 1'b0;
    end else begin
      core_done_q <= apb_reg_req;
      if (apb_reg_req) begin
        core_rbit_q <= any_rbit;
      end
    end
  end

  assign reg_apb_done  = core_done_q;
  assign reg_apb_rdata = {31'h0, core_rbit_q};

  // DESIGN UNDER PROOF
  bnh_csr_apb u_apb (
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
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_reg_req  (apb_reg_req),
      .apb_reg_write(apb_reg_write),
      .apb_reg_addr (apb_reg_addr),
      .apb_reg_wdata(apb_reg_wdata),
      .reg_apb_done (reg_apb_done),
      .reg_apb_rdata(reg_apb_rdata)
  );

  // ACCESS LOG
  // Every core access flips log_toggle, reset or not, so nothing the core took is missed.
  logic       log_toggle;
  logic       log_mark;
  logic       log_write;
  logic [1:0] log_addr;
  logic       log_data;
  logic       log_rbit;
  logic       log_high;

  always_ff @(posedge clk) begin
    if (apb_reg_req) begin
      log_toggle <= !log_toggle;
      log_mark   <= apb_reg_wdata[0];
      log_write  <= apb_reg_write;
      log_addr   <= apb_reg_addr[3:2];
      log_data   <= apb_reg_wdata[1];
      log_rbit   <= any_rbit;
      log_high   <= (apb_reg_wdata[31:2] != '0) || (apb_reg_addr[11:4] != '0);
    end
  end

  // pclk edges since clk has been out of reset for UP_EDGES of its own edges
  logic [      1:0] clk_age;
  logic             clk_up_n;
  logic [AGE_W-1:0] rst_age;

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
      rst_age <= '0;
    end else if (rst_age != '1) begin
      rst_age <= rst_age + AGE_W'(1);
    end
  end

  // pclk edges of waiting with both domains out of reset
  logic             both_up_n;
  logic [AGE_W-1:0] wait_age;

  assign both_up_n = presetn && rst_n;

  always_ff @(posedge pclk or negedge both_up_n) begin
    if (!both_up_n) begin
      wait_age <= '0;
    end else if ((m_state == M_ACCESS) && !pready) begin
      if (wait_age != '1) begin
        wait_age <= wait_age + AGE_W'(1);
      end
    end else begin
      wait_age <= '0;
    end
  end

  // Request fields and the clk side's hold of a request, one step back
  localparam int unsigned FIELD_W = 1 + 10 + 32;

  logic [FIELD_W-1:0] field_d;
  logic [FIELD_W-1:0] field_q;
  logic [        3:0] hold_d;
  logic [        3:0] hold_q;
  logic               fields_changed;
  logic               hold_free_p;

  assign field_d = {apb_reg_write, apb_reg_addr, apb_reg_wdata};
  assign hold_d  = {u_apb.ack_c_q, u_apb.busy_c_q, u_apb.req_c, u_apb.u_sync_to_c.meta_q[1]};

  logic [63-FIELD_W:0] field_unused;
  logic [        27:0] hold_unused;

  bnh_fv_step u_field_lo (
      .d(field_d[31:0]),
      .q(field_q[31:0])
  );

  bnh_fv_step u_field_hi (
      .d(32'(field_d[FIELD_W-1:32])),
      .q({field_unused, field_q[FIELD_W-1:32]})
  );

  bnh_fv_step u_hold (
      .d(32'(hold_d)),
      .q({hold_unused, hold_q})
  );

  // Nothing of a request that the clk side would take is in its synchronizer or handshake
  assign fields_changed = (field_d != field_q);
  assign hold_free_p    = hold_q[3] || (hold_q[2:0] == 3'b000);

  // GLOBAL STEP HISTORY
  localparam int unsigned HIST_W = 2 + 1 + 1 + 1 + 1;
  localparam int unsigned PERF_W = 1 + 1 + 2 + 1;
  localparam int unsigned FAIR_W = 3;

  logic          [HIST_W-1:0] hist_d;
  logic          [HIST_W-1:0] hist_q;
  logic          [PERF_W-1:0] perf_d;
  logic          [PERF_W-1:0] perf_q;

  master_state_e              m_state_p;
  logic                       m_mark_p;
  logic                       log_toggle_p;
  logic                       pclk_p;
  logic                       clk_p;

  assign hist_d = {m_state, m_mark, log_toggle, pclk, clk};
  assign {m_state_p, m_mark_p, log_toggle_p, pclk_p, clk_p} = hist_q;

  logic [31-HIST_W:0] hist_unused;

  bnh_fv_step u_hist (
      .d(32'(hist_d)),
      .q({hist_unused, hist_q})
  );

  // Nothing happened before the first step
  logic past_valid;

  logic [30:0] past_unused;

  bnh_fv_step u_past_valid (
      .d(32'h1),
      .q({past_unused, past_valid})
  );

  // Core accesses of the watched access
  logic       core_event;
  logic [1:0] perf_count;
  logic       perf_rbit;
  logic       perf_used;
  logic       lone_rst_seen;  // clk reset while pclk stayed up

  assign core_event = past_valid && (log_toggle != log_toggle_p);
  assign {lone_rst_seen, perf_used, perf_count, perf_rbit} = perf_q;
  assign mark_used = perf_used;

  always_comb begin
    perf_d = perf_q;
    if (m_mark) begin
      perf_d[3] = 1'b1;
    end
    if (past_valid && presetn && !rst_n && u_apb.apb_rst_n) begin
      perf_d[4] = 1'b1;
    end
    if (core_event && log_mark) begin
      perf_d[2:1] = (perf_count == 2'd3) ? 2'd3 : perf_count + 2'd1;
      perf_d[0]   = log_rbit;
    end
  end

  logic [31-PERF_W:0] perf_unused;

  bnh_fv_step u_perf (
      .d(32'(perf_d)),
      .q({perf_unused, perf_q})
  );

  // The watched access, kept across presetn
  // watch_up: clk was out of reset at some step of its access, before its answer
  localparam int unsigned WATCH_W = 1 + 1 + 1 + 1 + 2 + 1;

  logic [WATCH_W-1:0] watch_d;
  logic [WATCH_W-1:0] watch_q;
  logic               watch_seen_p;
  logic               watch_done_p;
  logic               watch_up_p;
  logic               watch_write_p;
  logic [        1:0] watch_addr_p;
  logic               watch_data_p;

  assign {watch_seen_p, watch_done_p, watch_up_p, watch_write_p, watch_addr_p, watch_data_p} =
      watch_q;

  always_comb begin
    watch_d = watch_q;
    if (m_mark && (m_state != M_IDLE)) begin
      watch_d[6]   = 1'b1;
      watch_d[3:0] = {m_write, m_addr, m_data};
      if (rst_n && !watch_done_p) begin
        watch_d[4] = 1'b1;
      end
    end
    if (m_mark && (m_state == M_ACCESS) && pready) begin
      watch_d[5] = 1'b1;
    end
  end

  logic [31-WATCH_W:0] watch_unused;

  bnh_fv_step u_watch (
      .d(32'(watch_d)),
      .q({watch_unused, watch_q})
  );

  // Reset spacing, in turns in which each clock has risen at least once since both domains last
  // left reset
  localparam int unsigned QUIET_TURNS = 12;
  localparam int unsigned QUIET_W = 4;

  logic               both_up;
  logic [QUIET_W-1:0] quiet_d;
  logic [QUIET_W-1:0] quiet_q;
  logic               turn_p_d;
  logic               turn_p_q;
  logic               turn_c_d;
  logic               turn_c_q;
  logic               both_up_q;

  assign both_up = presetn && rst_n;

  always_comb begin
    quiet_d  = quiet_q;
    turn_p_d = turn_p_q || (pclk && !pclk_p);
    turn_c_d = turn_c_q || (clk && !clk_p);
    if (!both_up) begin
      quiet_d  = '0;
      turn_p_d = 1'b0;
      turn_c_d = 1'b0;
    end else if (turn_p_d && turn_c_d) begin
      turn_p_d = 1'b0;
      turn_c_d = 1'b0;
      if (quiet_q != '1) begin
        quiet_d = quiet_q + QUIET_W'(1);
      end
    end
  end

  logic [31-QUIET_W-3:0] quiet_unused;

  bnh_fv_step u_quiet (
      .d(32'({both_up, turn_p_d, turn_c_d, quiet_d})),
      .q({quiet_unused, both_up_q, turn_p_q, turn_c_q, quiet_q})
  );

  // Clock fairness
  logic [FAIR_W-1:0] pclk_wait_d;
  logic [FAIR_W-1:0] pclk_wait_q;
  logic [FAIR_W-1:0] clk_wait_d;
  logic [FAIR_W-1:0] clk_wait_q;
  logic              pclk_rise;
  logic              clk_rise;

  assign pclk_rise   = pclk && !pclk_p;
  assign clk_rise    = clk && !clk_p;
  assign pclk_wait_d = pclk_rise ? '0 : pclk_wait_q + FAIR_W'(1);
  assign clk_wait_d  = clk_rise ? '0 : clk_wait_q + FAIR_W'(1);

  logic [31-2*FAIR_W:0] fair_unused;

  bnh_fv_step u_fair (
      .d(32'({pclk_wait_d, clk_wait_d})),
      .q({fair_unused, pclk_wait_q, clk_wait_q})
  );

  // PROPERTIES
  always_comb begin
    if (!past_valid) begin
      assume (!presetn && !rst_n);
    end
    if (past_valid && both_up_q && !both_up) begin
      assume (quiet_q >= QUIET_W'(QUIET_TURNS));
    end
`ifdef FAIR_CLOCKS
    assume (pclk_wait_q < FAIR_W'(FAIR_STEPS));
    assume (clk_wait_q < FAIR_W'(FAIR_STEPS));
`endif

    // The watched access reaches the core once, with its own fields, not before its access phase
    // and not if clk stayed in reset through it. A refused or cut access may be done late.
    if (core_event && log_mark) begin
      assert (watch_seen_p);
      assert (!m_mark_p || watch_done_p || (m_state_p == M_ACCESS));
      assert (watch_up_p);
      assert (perf_count == 2'd0);
      assert (log_write == watch_write_p && log_addr == watch_addr_p && log_data == watch_data_p &&
              !log_high);
    end

    // A good completion of the watched access was performed, and a read returns the core's data
    if ((m_state == M_ACCESS) && m_mark && pready && !pslverr) begin
      assert (perf_count == 2'd1);
      assert (m_write || (prdata == {31'h0, perf_rbit}));
    end

    // The fields change only while the clk side holds no request it would take
    if (past_valid && fields_changed) begin
      assert (hold_free_p);
    end

    // Refusals only around a clk reset
    if (pslverr) begin
      assert (rst_age <= AGE_W'(ERR_AGE));
    end

`ifdef FAIR_CLOCKS
    assert (wait_age <= AGE_W'(WAIT_MAX));
`endif
  end

  // REACHABILITY
`ifdef COVER
  always_comb begin
    cover ((m_state == M_ACCESS) && m_mark && pready && !pslverr && m_write);
    cover ((m_state == M_ACCESS) && m_mark && pready && !pslverr && !m_write && prdata[0]);
    cover ((m_state == M_ACCESS) && m_mark && pready && pslverr && (perf_count == 2'd1));
    cover ((m_state == M_ACCESS) && m_mark && pready && !pslverr && lone_rst_seen);
  end
`endif

endmodule
