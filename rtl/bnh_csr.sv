// Registers, 64-bit counters, interrupts and the microsecond time base.
module bnh_csr
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned IRS_DEPTH   = 16,
    parameter int unsigned NUM_CLASSES = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     pclk,
    input  logic                     presetn,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic     [         11:0] paddr,
    input  logic     [         31:0] pwdata,
    output logic     [         31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq,
    output cfg_t                     csr_all_cfg,
    input  status_t                  all_csr_status,
    input  cnt_inc_t                 all_csr_cnt_inc,
    input  logic                     bst_csr_mode_change,
    output logic     [TIME_US_W-1:0] csr_all_now_us
);

  localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES;
  localparam logic [BLK_CNT_W-1:0] CLASS_BLOCKS = BLK_CNT_W'(BLOCKS / NUM_CLASSES);
  localparam logic [31:0] ID_VALUE = 32'h424E_4831;
  localparam logic [15:0] DRR_QUANTUM_MIN = 16'(BLOCK_BYTES);

  // ADDRESS MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_PARAMS = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_BURST_MAX = 12'h010;
  localparam logic [11:0] ADDR_FRAG = 12'h014;
  localparam logic [11:0] ADDR_FEC = 12'h018;
  localparam logic [11:0] ADDR_CLASSES = 12'h01C;
  localparam logic [11:0] ADDR_DRR = 12'h020;
  localparam logic [11:0] ADDR_TX_LIMIT = 12'h030;
  localparam logic [11:0] ADDR_RX_CAP = 12'h040;
  localparam logic [11:0] ADDR_LIFETIME = 12'h050;
  localparam logic [11:0] ADDR_PRESCALE = 12'h054;
  localparam logic [11:0] ADDR_PREAMBLE = 12'h058;
  localparam logic [11:0] ADDR_TURNAROUND = 12'h05C;
  localparam logic [11:0] ADDR_TIMEOUT_INIT = 12'h060;
  localparam logic [11:0] ADDR_TIMEOUT_RESP = 12'h064;
  localparam logic [11:0] ADDR_TRIES = 12'h068;
  localparam logic [11:0] ADDR_RX_HOLD_MAX = 12'h06C;
  localparam logic [11:0] ADDR_FLUSH_IDLE = 12'h070;
  localparam logic [11:0] ADDR_MAX_FRAME = 12'h074;
  localparam logic [11:0] ADDR_LA_FAIL_LIMIT = 12'h078;
  localparam logic [11:0] ADDR_LA_SHIFT = 12'h07C;
  localparam logic [11:0] ADDR_LA_ROW = 12'h080;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h0A0;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h0A4;
  localparam logic [11:0] ADDR_IRQ_TEST = 12'h0A8;
  localparam logic [11:0] ADDR_ACK_LAT_LAST = 12'h0AC;
  localparam logic [11:0] ADDR_ACK_LAT_WORST = 12'h0B0;
  localparam logic [11:0] ADDR_SCRATCH = 12'h0B4;
  localparam logic [11:0] ADDR_CNT = 12'h100;

  // APB BRIDGE
  logic        apb_reg_req;
  logic        apb_reg_write;
  logic [11:2] apb_reg_addr;
  logic [31:0] apb_reg_wdata;
  logic        reg_apb_done;
  logic [31:0] reg_apb_rdata;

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

  // ACCESS DECODE, stage 0
  logic        wr_en;
  logic        rd_en;
  logic [11:0] acc_addr;
  logic [31:0] acc_wdata;

  assign wr_en     = apb_reg_req && apb_reg_write;
  assign rd_en     = apb_reg_req && !apb_reg_write;
  assign acc_addr  = {apb_reg_addr, 2'b00};
  assign acc_wdata = apb_reg_wdata;

  function automatic logic hit(logic [11:0] addr, logic [11:0] base);
    return addr == base;
  endfunction

  // CONFIGURATION REGISTERS
  cfg_t cfg_q;
  logic [31:0] scratch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q               <= '0;
      cfg_q.burst_max     <= BYTE_CNT_W'(32'h0010_0000);
      cfg_q.frag_units_m1 <= FRAG_UNITS_W'(3);
      cfg_q.fec_fixed     <= MODE_RS239;
      cfg_q.fec_initial   <= MODE_RS223;
      cfg_q.class_en      <= NUM_CLASSES_MAX'((1 << NUM_CLASSES) - 1);
      cfg_q.max_frame     <= FRAME_LEN_W'(9216);
      cfg_q.lifetime_us   <= TIME_US_W'(500);
      cfg_q.us_prescale   <= 16'd384;
      cfg_q.flush_idle    <= CYCLE_W'(3840);
      cfg_q.preamble      <= CYCLE_W'(726);
      cfg_q.turnaround    <= CYCLE_W'(384);
      cfg_q.timeout_init  <= CYCLE_W'(32768);
      cfg_q.timeout_resp  <= CYCLE_W'(69632);
      cfg_q.rx_hold_max   <= CYCLE_W'(32768);
      cfg_q.tries         <= 8'd4;
      cfg_q.la_fail_limit <= 16'h0800;
      cfg_q.la_shift      <= 4'd2;
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        cfg_q.drr_quantum[c] <= (c < NUM_CLASSES) ? 16'd4096 : '0;
        cfg_q.tx_limit[c]    <= (c < NUM_CLASSES) ? CLASS_BLOCKS : '0;
        cfg_q.rx_cap[c]      <= (c < NUM_CLASSES) ? CLASS_BLOCKS : '0;
      end
      cfg_q.la_row[MODE_OFF]   <= la_row_t'({16'h0000, 16'h0000, 8'd4, 4'd15});
      cfg_q.la_row[MODE_RS249] <= la_row_t'({16'h0040, 16'h000D, 8'd4, 4'd15});
      cfg_q.la_row[MODE_RS239] <= la_row_t'({16'h0100, 16'h0080, 8'd4, 4'd3});
      cfg_q.la_row[MODE_RS223] <= la_row_t'({16'h0300, 16'h0280, 8'd4, 4'd3});
      scratch_q                <= '0;
    end else if (wr_en) begin
      case (1'b1)
        hit(
            acc_addr, ADDR_CTRL
        ): begin
          cfg_q.link_en        <= acc_wdata[0];
          cfg_q.role_responder <= acc_wdata[1];
        end
        hit(acc_addr, ADDR_BURST_MAX):     cfg_q.burst_max <= acc_wdata[BYTE_CNT_W-1:0];
        hit(acc_addr, ADDR_FRAG):          cfg_q.frag_units_m1 <= acc_wdata[FRAG_UNITS_W-1:0];
        hit(
            acc_addr, ADDR_FEC
        ): begin
          cfg_q.fec_adaptive <= acc_wdata[0];
          cfg_q.fec_fixed    <= fec_mode_e'(acc_wdata[3:2]);
          cfg_q.fec_initial  <= fec_mode_e'(acc_wdata[5:4]);
          cfg_q.fec_harq     <= acc_wdata[6];
        end
        hit(acc_addr, ADDR_CLASSES):       cfg_q.class_en <= acc_wdata[NUM_CLASSES_MAX-1:0];
        hit(acc_addr, ADDR_LIFETIME):      cfg_q.lifetime_us <= acc_wdata[TIME_US_W-1:0];
        hit(acc_addr, ADDR_PRESCALE):      cfg_q.us_prescale <= acc_wdata[15:0];
        hit(acc_addr, ADDR_PREAMBLE):      cfg_q.preamble <= acc_wdata;
        hit(acc_addr, ADDR_TURNAROUND):    cfg_q.turnaround <= acc_wdata;
        hit(acc_addr, ADDR_TIMEOUT_INIT):  cfg_q.timeout_init <= acc_wdata;
        hit(acc_addr, ADDR_TIMEOUT_RESP):  cfg_q.timeout_resp <= acc_wdata;
        hit(acc_addr, ADDR_TRIES):         cfg_q.tries <= acc_wdata[7:0];
        hit(acc_addr, ADDR_RX_HOLD_MAX):   cfg_q.rx_hold_max <= acc_wdata;
        hit(acc_addr, ADDR_FLUSH_IDLE):    cfg_q.flush_idle <= acc_wdata;
        hit(acc_addr, ADDR_MAX_FRAME):     cfg_q.max_frame <= acc_wdata[FRAME_LEN_W-1:0];
        hit(acc_addr, ADDR_LA_FAIL_LIMIT): cfg_q.la_fail_limit <= acc_wdata[15:0];
        hit(acc_addr, ADDR_LA_SHIFT):      cfg_q.la_shift <= acc_wdata[3:0];
        hit(acc_addr, ADDR_SCRATCH):       scratch_q <= acc_wdata;
        default: begin
          // Arrays
          for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
            if (acc_addr == ADDR_DRR + 12'(4 * c)) begin
              // A quantum below one block is raised to it, so a class visit
              // always covers a 256-byte fragment
              cfg_q.drr_quantum[c] <= (acc_wdata[15:0] < DRR_QUANTUM_MIN) ? DRR_QUANTUM_MIN :
                  acc_wdata[15:0];
            end
            if (acc_addr == ADDR_TX_LIMIT + 12'(4 * c)) begin
              cfg_q.tx_limit[c] <= acc_wdata[BLK_CNT_W-1:0];
            end
            if (acc_addr == ADDR_RX_CAP + 12'(4 * c)) begin
              cfg_q.rx_cap[c] <= acc_wdata[BLK_CNT_W-1:0];
            end
          end
          for (int m = 0; m < NUM_MODES; m++) begin
            if (acc_addr == ADDR_LA_ROW + 12'(8 * m)) begin
              cfg_q.la_row[m].enter_above <= acc_wdata[15:0];
              cfg_q.la_row[m].leave_below <= acc_wdata[31:16];
            end
            if (acc_addr == ADDR_LA_ROW + 12'(8 * m + 4)) begin
              cfg_q.la_row[m].hold_bursts   <= acc_wdata[7:0];
              cfg_q.la_row[m].frag_units_m1 <= acc_wdata[11:8];
            end
          end
        end
      endcase
    end
  end

  // APPLIED RECEIVE CAPACITIES
  // The peer hears RX_CAP only at SETUP and SETUP_ACK, so the copy used by the
  // reorder store and the ACK section follows the register only while the
  // link is down.
  logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] rx_cap_applied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        rx_cap_applied_q[c] <= (c < NUM_CLASSES) ? CLASS_BLOCKS : '0;
      end
    end else if (all_csr_status.link_state == LINK_DOWN) begin
      rx_cap_applied_q <= cfg_q.rx_cap;
    end
  end

  always_comb begin
    csr_all_cfg        = cfg_q;
    csr_all_cfg.rx_cap = rx_cap_applied_q;
  end

  // MICROSECOND TIME BASE
  logic [15:0] prescale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q     <= '0;
      csr_all_now_us <= '0;
    end else begin
      if (prescale_q + 16'd1 >= cfg_q.us_prescale) begin
        prescale_q     <= '0;
        csr_all_now_us <= csr_all_now_us + TIME_US_W'(1);
      end else begin
        prescale_q <= prescale_q + 16'd1;
      end
    end
  end

  // COUNTERS
  // The low half adds the increment and registers its carry, and the high
  // half takes the carry a cycle later, so no adder is longer than 32 bits.
  // Reads add the pending carry to the high half.
  logic [NUM_CNT-1:0][31:0] cnt_lo_q;
  logic [NUM_CNT-1:0][31:0] cnt_hi_q;
  logic [NUM_CNT-1:0]       cnt_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_lo_q    <= '0;
      cnt_hi_q    <= '0;
      cnt_carry_q <= '0;
    end else begin
      for (int i = 0; i < NUM_CNT; i++) begin
        {cnt_carry_q[i], cnt_lo_q[i]} <= {1'b0, cnt_lo_q[i]} + 33'(all_csr_cnt_inc[i]);
        if (cnt_carry_q[i]) begin
          cnt_hi_q[i] <= cnt_hi_q[i] + 32'd1;
        end
      end
    end
  end

  // INTERRUPTS
  logic        [NUM_IRQ-1:0] irq_status_q;
  logic        [NUM_IRQ-1:0] irq_enable_q;
  logic        [NUM_IRQ-1:0] irq_event;
  link_state_e               link_state_q;

  function automatic logic any_inc(cnt_inc_t inc, cnt_id_e id);
    return inc[id] != '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state_q <= LINK_DOWN;
    end else begin
      link_state_q <= all_csr_status.link_state;
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LINK_UP] = (all_csr_status.link_state == LINK_UP) && (link_state_q != LINK_UP);
    irq_event[IRQ_LINK_DOWN] = any_inc(all_csr_cnt_inc, CNT_LINK_DOWN);
    irq_event[IRQ_TIMEOUT] = any_inc(all_csr_cnt_inc, CNT_TIMEOUT);
    irq_event[IRQ_HDR_FAIL] = any_inc(all_csr_cnt_inc, CNT_HDR_FAIL);
    irq_event[IRQ_CRC_FAIL] = any_inc(all_csr_cnt_inc, CNT_CRC_FAIL);
    irq_event[IRQ_MODE_CHANGE] = bst_csr_mode_change;
    irq_event[IRQ_EXPIRED] = any_inc(all_csr_cnt_inc, CNT_FRAG_EXPIRED) ||
        any_inc(all_csr_cnt_inc, CNT_UNSENT_EXPIRED);
    irq_event[IRQ_ACK_FAIL] = any_inc(all_csr_cnt_inc, CNT_ACK_FAIL);
    irq_event[IRQ_RX_DROP] = any_inc(all_csr_cnt_inc, CNT_RX_NOSPACE) ||
        any_inc(all_csr_cnt_inc, CNT_DROP_C0) || any_inc(all_csr_cnt_inc, CNT_DROP_C1) ||
        any_inc(all_csr_cnt_inc, CNT_DROP_C2) || any_inc(all_csr_cnt_inc, CNT_DROP_C3);
  end

  // An event in the cycle of a W1C of the same bit leaves the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      logic [NUM_IRQ-1:0] clear_bits;
      logic [NUM_IRQ-1:0] test_bits;
      clear_bits = (wr_en && hit(acc_addr, ADDR_IRQ_STATUS)) ? acc_wdata[NUM_IRQ-1:0] : '0;
      test_bits  = (wr_en && hit(acc_addr, ADDR_IRQ_TEST)) ? acc_wdata[NUM_IRQ-1:0] : '0;
      irq_status_q <= (irq_status_q & ~clear_bits) | irq_event | test_bits;
      if (wr_en && hit(acc_addr, ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= acc_wdata[NUM_IRQ-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ACK LATENCY
  logic [15:0] ack_lat_last_q;
  logic [15:0] ack_lat_worst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_lat_last_q  <= '0;
      ack_lat_worst_q <= '0;
    end else begin
      if (all_csr_status.ack_lat_valid) begin
        ack_lat_last_q <= all_csr_status.ack_lat_last;
      end
      if (wr_en && hit(acc_addr, ADDR_ACK_LAT_WORST)) begin
        ack_lat_worst_q <= '0;
      end else if (all_csr_status.ack_lat_valid &&
                   (all_csr_status.ack_lat_last > ack_lat_worst_q)) begin
        ack_lat_worst_q <= all_csr_status.ack_lat_last;
      end
    end
  end

  // READ PIPELINE
  // Stage 1 captures the addressed value; stage 2 completes a counter's high
  // half and its snapshot.
  logic                             rd_q;
  logic                             wr_q;
  logic                             rd_cnt_q;
  logic                             rd_cnt_hi_q;
  logic [$clog2(NUM_CNT)-1:0]       rd_cnt_idx_q;
  logic [               31:0]       rd_value_q;
  logic [               31:0]       rd_cnt_hi_value_q;
  logic                             rd_cnt_carry_q;
  logic [        NUM_CNT-1:0][31:0] cnt_snap_q;
  logic [               31:0]       params_value;
  logic [               31:0]       status_value;
  logic [$clog2(NUM_CNT)-1:0]       cnt_idx;
  logic [               31:0]       cnt_lo_value;
  logic [               31:0]       cnt_hi_value;
  logic [               31:0]       cnt_snap_value;
  logic                             cnt_carry_value;

  assign cnt_idx = $clog2(NUM_CNT)'((acc_addr - ADDR_CNT) >> 3);

  // Counter select by compare, because NUM_CNT is not a power of two
  always_comb begin
    cnt_lo_value    = '0;
    cnt_hi_value    = '0;
    cnt_snap_value  = '0;
    cnt_carry_value = 1'b0;
    for (int i = 0; i < NUM_CNT; i++) begin
      if (cnt_idx == $clog2(NUM_CNT)'(i)) begin
        cnt_lo_value    = cnt_lo_q[i];
        cnt_hi_value    = cnt_hi_q[i];
        cnt_snap_value  = cnt_snap_q[i];
        cnt_carry_value = cnt_carry_q[i];
      end
    end
  end

  assign params_value = {13'd0, 3'(NUM_CLASSES), 3'd0, 5'(IRS_DEPTH), 3'd0, 5'($clog2(BUF_BYTES))};
  assign status_value = {
    3'd0,
    all_csr_status.harq,
    all_csr_status.tx_frag_units_m1,
    2'd0,
    all_csr_status.req_mode,
    all_csr_status.rx_mode,
    all_csr_status.tx_mode,
    all_csr_status.epoch,
    6'd0,
    all_csr_status.link_state
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q              <= 1'b0;
      wr_q              <= 1'b0;
      rd_cnt_q          <= 1'b0;
      rd_cnt_hi_q       <= 1'b0;
      rd_cnt_idx_q      <= '0;
      rd_value_q        <= '0;
      rd_cnt_hi_value_q <= '0;
      rd_cnt_carry_q    <= 1'b0;
    end else begin
      rd_q     <= rd_en;
      wr_q     <= wr_en;
      rd_cnt_q <= 1'b0;
      if (rd_en) begin
        rd_value_q <= '0;
        if (acc_addr >= ADDR_CNT && acc_addr < ADDR_CNT + 12'(8 * NUM_CNT)) begin
          rd_cnt_q <= 1'b1;
          rd_cnt_hi_q <= acc_addr[2];
          rd_cnt_idx_q <= cnt_idx;
          rd_value_q <= acc_addr[2] ? cnt_snap_value : cnt_lo_value;
          rd_cnt_hi_value_q <= cnt_hi_value;
          rd_cnt_carry_q <= cnt_carry_value;
        end else begin
          case (1'b1)
            hit(acc_addr, ADDR_ID): rd_value_q <= ID_VALUE;
            hit(acc_addr, ADDR_PARAMS): rd_value_q <= params_value;
            hit(acc_addr, ADDR_CTRL): rd_value_q <= {30'd0, cfg_q.role_responder, cfg_q.link_en};
            hit(acc_addr, ADDR_STATUS): rd_value_q <= status_value;
            hit(acc_addr, ADDR_BURST_MAX): rd_value_q <= 32'(cfg_q.burst_max);
            hit(acc_addr, ADDR_FRAG): rd_value_q <= 32'(cfg_q.frag_units_m1);
            hit(
                acc_addr, ADDR_FEC
            ): begin
              rd_value_q <= {
                25'd0, cfg_q.fec_harq, cfg_q.fec_initial, cfg_q.fec_fixed, 1'b0, cfg_q.fec_adaptive
              };
            end
            hit(acc_addr, ADDR_CLASSES): rd_value_q <= 32'(cfg_q.class_en);
            hit(acc_addr, ADDR_LIFETIME): rd_value_q <= 32'(cfg_q.lifetime_us);
            hit(acc_addr, ADDR_PRESCALE): rd_value_q <= 32'(cfg_q.us_prescale);
            hit(acc_addr, ADDR_PREAMBLE): rd_value_q <= cfg_q.preamble;
            hit(acc_addr, ADDR_TURNAROUND): rd_value_q <= cfg_q.turnaround;
            hit(acc_addr, ADDR_TIMEOUT_INIT): rd_value_q <= cfg_q.timeout_init;
            hit(acc_addr, ADDR_TIMEOUT_RESP): rd_value_q <= cfg_q.timeout_resp;
            hit(acc_addr, ADDR_TRIES): rd_value_q <= 32'(cfg_q.tries);
            hit(acc_addr, ADDR_RX_HOLD_MAX): rd_value_q <= cfg_q.rx_hold_max;
            hit(acc_addr, ADDR_FLUSH_IDLE): rd_value_q <= cfg_q.flush_idle;
            hit(acc_addr, ADDR_MAX_FRAME): rd_value_q <= 32'(cfg_q.max_frame);
            hit(acc_addr, ADDR_LA_FAIL_LIMIT): rd_value_q <= 32'(cfg_q.la_fail_limit);
            hit(acc_addr, ADDR_LA_SHIFT): rd_value_q <= 32'(cfg_q.la_shift);
            hit(acc_addr, ADDR_IRQ_STATUS): rd_value_q <= 32'(irq_status_q);
            hit(acc_addr, ADDR_IRQ_ENABLE): rd_value_q <= 32'(irq_enable_q);
            hit(acc_addr, ADDR_ACK_LAT_LAST): rd_value_q <= 32'(ack_lat_last_q);
            hit(acc_addr, ADDR_ACK_LAT_WORST): rd_value_q <= 32'(ack_lat_worst_q);
            hit(acc_addr, ADDR_SCRATCH): rd_value_q <= scratch_q;
            default: begin
              for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
                if (acc_addr == ADDR_DRR + 12'(4 * c)) begin
                  rd_value_q <= 32'(cfg_q.drr_quantum[c]);
                end
                if (acc_addr == ADDR_TX_LIMIT + 12'(4 * c)) begin
                  rd_value_q <= 32'(cfg_q.tx_limit[c]);
                end
                if (acc_addr == ADDR_RX_CAP + 12'(4 * c)) begin
                  rd_value_q <= 32'(cfg_q.rx_cap[c]);
                end
              end
              for (int m = 0; m < NUM_MODES; m++) begin
                if (acc_addr == ADDR_LA_ROW + 12'(8 * m)) begin
                  rd_value_q <= {cfg_q.la_row[m].leave_below, cfg_q.la_row[m].enter_above};
                end
                if (acc_addr == ADDR_LA_ROW + 12'(8 * m + 4)) begin
                  rd_value_q <= {20'd0, cfg_q.la_row[m].frag_units_m1, cfg_q.la_row[m].hold_bursts};
                end
              end
            end
          endcase
        end
      end
    end
  end

  // Snapshot of the high half, taken with the low half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_snap_q <= '0;
    end else if (rd_cnt_q && !rd_cnt_hi_q) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        if (rd_cnt_idx_q == $clog2(NUM_CNT)'(i)) begin
          cnt_snap_q[i] <= rd_cnt_hi_value_q + 32'(rd_cnt_carry_q);
        end
      end
    end
  end

  assign reg_apb_done  = rd_q || wr_q;
  assign reg_apb_rdata = rd_value_q;

endmodule
