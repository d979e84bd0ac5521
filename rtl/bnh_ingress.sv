// Client ingress: per-class packing into store fragments, ready queues and the new-fragment scheduler.
module bnh_ingress
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [   TIME_US_W-1:0] now_us,
    input logic [FRAG_UNITS_W-1:0] frag_units_m1,

    // Client ports
    input  logic [NUM_CLASSES-1:0]                 s_axis_tvalid,
    output logic [NUM_CLASSES-1:0]                 s_axis_tready,
    input  logic [NUM_CLASSES-1:0][    BEAT_W-1:0] s_axis_tdata,
    input  logic [NUM_CLASSES-1:0][BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic [NUM_CLASSES-1:0]                 s_axis_tlast,
    input  logic [NUM_CLASSES-1:0]                 s_axis_tuser,

    // Transmit store
    input  logic                         buf_ing_free_valid,
    input  logic       [      BLK_W-1:0] buf_ing_free_blk,
    output logic                         ing_buf_free_pop,
    output logic                         ing_buf_wr_valid,
    output logic       [BEAT_ADDR_W-1:0] ing_buf_wr_addr,
    output logic       [     BEAT_W-1:0] ing_buf_wr_data,
    input  logic                         buf_ing_wr_ready,
    output logic                         ing_buf_link_valid,
    output logic       [      BLK_W-1:0] ing_buf_link_from,
    output logic       [      BLK_W-1:0] ing_buf_link_to,
    input  logic                         buf_ing_link_ready,
    output logic                         ing_buf_desc_valid,
    output frag_desc_t                   ing_buf_desc,
    input  logic                         buf_ing_desc_ready,
    output logic                         ing_buf_drop_valid,
    output logic       [      BLK_W-1:0] ing_buf_drop_handle,
    input  logic                         buf_ing_drop_ready,
    input  logic                         buf_ing_freed_valid,
    input  logic       [    CLASS_W-1:0] buf_ing_freed_cls,
    input  logic       [FRAG_BLKS_W-1:0] buf_ing_freed_nblk,

    // Planner
    output logic      [NUM_CLASSES_MAX-1:0]                  ing_bst_head_valid,
    output logic      [NUM_CLASSES_MAX-1:0][FRAG_BLKS_W-1:0] ing_bst_head_nblk,
    input  logic      [NUM_CLASSES_MAX-1:0]                  bst_ing_class_ok,
    output logic                                             ing_bst_new_valid,
    output new_frag_t                                        ing_bst_new,
    input  logic                                             bst_ing_new_take,
    input  logic                                             bst_ing_flush,
    input  logic                                             bst_ing_linkup,

    output cnt_inc_t ing_csr_cnt
);

  localparam int unsigned FID_W = 16;  // fragment order numbers of a class
  localparam int unsigned NC = NUM_CLASSES_MAX;

  // PER-CLASS REQUESTS
  logic       [NC-1:0]                  blk_req;
  logic       [NC-1:0]                  blk_gnt;
  logic       [NC-1:0]                  wr_req;
  logic       [NC-1:0][BEAT_ADDR_W-1:0] wr_addr;
  logic       [NC-1:0][     BEAT_W-1:0] wr_data;
  logic       [NC-1:0]                  wr_pres;
  logic       [NC-1:0]                  wr_gnt;
  logic       [NC-1:0]                  link_req;
  logic       [NC-1:0][      BLK_W-1:0] link_from;
  logic       [NC-1:0][      BLK_W-1:0] link_to;
  logic       [NC-1:0]                  link_pres;
  logic       [NC-1:0]                  link_gnt;
  logic       [NC-1:0]                  desc_req;
  frag_desc_t [NC-1:0]                  desc;
  logic       [NC-1:0]                  desc_append;
  logic       [NC-1:0]                  desc_pres;
  logic       [NC-1:0]                  desc_gnt;
  logic       [NC-1:0]                  park_req;
  logic       [NC-1:0]                  park_gnt;
  frag_desc_t [NC-1:0]                  app_desc;
  logic       [NC-1:0][      FID_W-1:0] elig_end;
  logic       [NC-1:0]                  frame_in;

  // CLASS PACKERS
  for (genvar c = 0; c < NC; c++) begin : g_class
    if (c < NUM_CLASSES) begin : g_on
      logic                 freed_valid;
      logic [BLK_CNT_W-1:0] tx_limit_q;

      assign freed_valid = buf_ing_freed_valid && (buf_ing_freed_cls == CLASS_W'(c));

      // The block limit is registered at the edge, so that the free-list request
      // starts at a flop. A limit written over the register port takes effect a
      // cycle later.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tx_limit_q <= '0;
        end else begin
          tx_limit_q <= cfg.tx_limit[c];
        end
      end

      bnh_ingress_pack #(
          .CLS  (c),
          .FID_W(FID_W)
      ) u_pack (
          .clk          (clk),
          .rst_n        (rst_n),
          .class_en     (cfg.class_en[c]),
          .max_frame    (cfg.max_frame),
          .flush_idle   (cfg.flush_idle),
          .tx_limit     (tx_limit_q),
          .now_us       (now_us),
          .frag_units_m1(frag_units_m1),
          .flush        (bst_ing_flush),
          .s_axis_tvalid(s_axis_tvalid[c]),
          .s_axis_tready(s_axis_tready[c]),
          .s_axis_tdata (s_axis_tdata[c]),
          .s_axis_tkeep (s_axis_tkeep[c]),
          .s_axis_tlast (s_axis_tlast[c]),
          .s_axis_tuser (s_axis_tuser[c]),
          .blk_req      (blk_req[c]),
          .blk_gnt      (blk_gnt[c]),
          .blk_free     (buf_ing_free_blk),
          .freed_valid  (freed_valid),
          .freed_nblk   (buf_ing_freed_nblk),
          .wr_req       (wr_req[c]),
          .wr_addr      (wr_addr[c]),
          .wr_data      (wr_data[c]),
          .wr_pres      (wr_pres[c]),
          .wr_gnt       (wr_gnt[c]),
          .link_req     (link_req[c]),
          .link_from    (link_from[c]),
          .link_to      (link_to[c]),
          .link_gnt     (link_gnt[c]),
          .desc_req     (desc_req[c]),
          .desc         (desc[c]),
          .desc_append  (desc_append[c]),
          .desc_pres    (desc_pres[c]),
          .desc_gnt     (desc_gnt[c]),
          .park_req     (park_req[c]),
          .park_gnt     (park_gnt[c]),
          .app_desc     (app_desc[c]),
          .elig_end     (elig_end[c]),
          .frame_in     (frame_in[c])
      );
    end else begin : g_off
      logic unused_grants;

      assign unused_grants  = ^{blk_gnt[c], wr_gnt[c], link_gnt[c], desc_gnt[c], park_gnt[c]};
      assign blk_req[c]     = 1'b0;
      assign wr_req[c]      = 1'b0;
      assign wr_addr[c]     = '0;
      assign wr_data[c]     = '0;
      assign link_req[c]    = 1'b0;
      assign link_from[c]   = '0;
      assign link_to[c]     = '0;
      assign desc_req[c]    = 1'b0;
      assign desc[c]        = '0;
      assign desc_append[c] = 1'b0;
      assign park_req[c]    = 1'b0;
      assign app_desc[c]    = '0;
      assign elig_end[c]    = '0;
      assign frame_in[c]    = 1'b0;
    end
  end

  // FREE LIST
  // The head is popped only when it was shown in the last cycle and not popped
  // there, so the pop comes from flops. The store holds a shown head until it
  // is popped. It refills from its recycled list at one block every two
  // cycles, so a pop every other cycle takes blocks as fast as they come back.
  logic                  free_valid_q;
  logic                  free_pop_q;
  logic                  free_any;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(NC)-1:0] free_sel;  // grants taken from free_pres
  // verilator lint_on UNUSEDSIGNAL
  logic [        NC-1:0] free_pres;

  bnh_ingress_arb #(
      .N(NC)
  ) u_free_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   ((free_valid_q && !free_pop_q) ? blk_req : '0),
      .accept(1'b1),
      .valid (free_any),
      .sel   (free_sel),
      .pres  (free_pres)
  );

  assign blk_gnt          = free_pres;
  assign ing_buf_free_pop = free_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_pop_q   <= 1'b0;
    end else begin
      free_valid_q <= buf_ing_free_valid;
      free_pop_q   <= free_any;
    end
  end

  // STORE WRITES
  logic                  wr_valid;
  logic [$clog2(NC)-1:0] wr_sel;

  bnh_ingress_arb #(
      .N(NC)
  ) u_wr_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (wr_req),
      .accept(buf_ing_wr_ready),
      .valid (wr_valid),
      .sel   (wr_sel),
      .pres  (wr_pres)
  );

  assign ing_buf_wr_valid = wr_valid;
  assign ing_buf_wr_addr  = wr_addr[wr_sel];
  assign ing_buf_wr_data  = wr_data[wr_sel];
  assign wr_gnt           = buf_ing_wr_ready ? wr_pres : '0;

  // LINKS
  logic                  link_valid;
  logic [$clog2(NC)-1:0] link_sel;

  bnh_ingress_arb #(
      .N(NC)
  ) u_link_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (link_req),
      .accept(buf_ing_link_ready),
      .valid (link_valid),
      .sel   (link_sel),
      .pres  (link_pres)
  );

  assign ing_buf_link_valid = link_valid;
  assign ing_buf_link_from  = link_from[link_sel];
  assign ing_buf_link_to    = link_to[link_sel];
  assign link_gnt           = buf_ing_link_ready ? link_pres : '0;

  // DESCRIPTORS
  logic                  desc_valid;
  logic [$clog2(NC)-1:0] desc_sel;
  logic                  desc_hs;
  logic                  desc_app;

  bnh_ingress_arb #(
      .N(NC)
  ) u_desc_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (desc_req),
      .accept(buf_ing_desc_ready),
      .valid (desc_valid),
      .sel   (desc_sel),
      .pres  (desc_pres)
  );

  assign ing_buf_desc_valid = desc_valid;
  assign ing_buf_desc       = desc[desc_sel];
  assign desc_gnt           = buf_ing_desc_ready ? desc_pres : '0;
  assign desc_hs            = desc_valid && buf_ing_desc_ready;
  assign desc_app           = desc_hs && desc_append[desc_sel];

  // QUEUE APPENDS
  // One append a cycle: a described fragment first, else the lowest parked class
  logic                     app_valid;
  logic       [CLASS_W-1:0] app_cls;
  frag_desc_t               app_frag;
  logic       [CLASS_W-1:0] park_cls;

  always_comb begin
    park_gnt = '0;
    park_cls = '0;
    for (int c = NC - 1; c >= 0; c--) begin
      if (park_req[c]) park_cls = CLASS_W'(c);
    end
    if (!desc_app && (park_req != '0)) park_gnt[park_cls] = 1'b1;
    app_valid = desc_app || (park_req != '0);
    app_cls   = desc_app ? CLASS_W'(desc_sel) : park_cls;
    app_frag  = app_desc[app_cls];
  end

  // READY QUEUES
  logic       [     NC-1:0] head_valid;
  frag_desc_t [     NC-1:0] head;
  logic       [     NC-1:0] head_expired;
  logic       [     NC-1:0] head_busy;
  logic                     take_pop;
  logic       [CLASS_W-1:0] take_cls;
  logic                     drop_event;
  logic       [CLASS_W-1:0] drop_cls;

  bnh_ingress_queue #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NUM_CLASSES),
      .FID_W      (FID_W)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .lifetime_us (cfg.lifetime_us),
      .now_us      (now_us),
      .app_valid   (app_valid),
      .app_cls     (app_cls),
      .app_desc    (app_frag),
      .elig_end    (elig_end),
      .head_valid  (head_valid),
      .head        (head),
      .head_expired(head_expired),
      .head_busy   (head_busy),
      .take_pop    (take_pop),
      .take_cls    (take_cls),
      .pick_valid  (ing_bst_new_valid),
      .pick_cls    (ing_bst_new.cls),
      .drop_valid  (ing_buf_drop_valid),
      .drop_handle (ing_buf_drop_handle),
      .drop_ready  (buf_ing_drop_ready),
      .drop_event  (drop_event),
      .drop_cls    (drop_cls)
  );

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      ing_bst_head_valid[c] = head_valid[c];
      ing_bst_head_nblk[c]  = head_valid[c] ? head[c].nblk : '0;
    end
  end

  // SCHEDULER
  // The quanta are registered here, so that the pick's add chain starts at a
  // flop and not at the port, whose budget leaves the chain too little of the
  // cycle. A quantum written over the register port takes effect a cycle later.
  logic [NUM_CLASSES_MAX-1:0][15:0] quantum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q <= {NUM_CLASSES_MAX{16'(FRAG_BYTES_MAX)}};
    end else begin
      quantum_q <= cfg.drr_quantum;
    end
  end

  bnh_ingress_sched #(
      .NUM_CLASSES(NUM_CLASSES)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .drr_quantum (quantum_q),
      .head_valid  (head_valid),
      .head        (head),
      .head_expired(head_expired),
      .head_busy   (head_busy),
      .class_ok    (bst_ing_class_ok),
      .new_valid   (ing_bst_new_valid),
      .new_frag    (ing_bst_new),
      .new_take    (bst_ing_new_take),
      .linkup      (bst_ing_linkup),
      .drop_event  (drop_event),
      .drop_cls    (drop_cls),
      .take_pop    (take_pop),
      .take_cls    (take_cls)
  );

  // COUNTERS
  logic [2:0] frames_q;
  logic       expired_q;
  logic [2:0] frames_d;

  always_comb begin
    frames_d = '0;
    for (int c = 0; c < NC; c++) frames_d = frames_d + 3'(frame_in[c]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q  <= '0;
      expired_q <= 1'b0;
    end else begin
      frames_q  <= frames_d;
      expired_q <= drop_event;
    end
  end

  always_comb begin
    ing_csr_cnt                     = '0;
    ing_csr_cnt[CNT_FRAME_IN]       = CNT_INC_W'(frames_q);
    ing_csr_cnt[CNT_UNSENT_EXPIRED] = CNT_INC_W'(expired_q);
  end

endmodule
