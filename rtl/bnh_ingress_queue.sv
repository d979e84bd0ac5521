// Per-class ready queues of fragments, linked by handle, with head registers and lifetime expiry.
module bnh_ingress_queue
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned FID_W       = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_US_W-1:0] lifetime_us,
    input logic [TIME_US_W-1:0] now_us,

    // Appends in fragment order of each class
    input logic                                        app_valid,
    input logic       [        CLASS_W-1:0]            app_cls,
    input frag_desc_t                                  app_desc,
    input logic       [NUM_CLASSES_MAX-1:0][FID_W-1:0] elig_end,

    // Heads
    output logic       [NUM_CLASSES_MAX-1:0] head_valid,
    output frag_desc_t [NUM_CLASSES_MAX-1:0] head,
    output logic       [NUM_CLASSES_MAX-1:0] head_expired,
    output logic       [NUM_CLASSES_MAX-1:0] head_busy,

    // Head taken by the planner
    input logic               take_pop,
    input logic [CLASS_W-1:0] take_cls,
    input logic               pick_valid,
    input logic [CLASS_W-1:0] pick_cls,

    // Expired heads to the store
    output logic               drop_valid,
    output logic [  BLK_W-1:0] drop_handle,
    input  logic               drop_ready,
    output logic               drop_event,
    output logic [CLASS_W-1:0] drop_cls
);

  localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned ADDR_W = $clog2(BLOCKS);

  // Entry at handle h describes the fragment queued after h
  typedef struct packed {
    logic [BLK_W-1:0]     handle;
    logic [LEN_W-1:0]     len_m1;
    logic                 ffo_valid;
    logic [LEN_W-1:0]     ffo;
    logic [TIME_US_W-1:0] created_us;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Class, block count and last block are implied by the queue
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_t to_entry(input frag_desc_t d);
    entry_t e;
    e.handle     = d.first_blk;
    e.len_m1     = d.len_m1;
    e.ffo_valid  = d.ffo_valid;
    e.ffo        = d.ffo;
    e.created_us = d.created_us;
    return e;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic frag_desc_t from_entry(input entry_t e, input logic [CLASS_W-1:0] cls);
    frag_desc_t d;
    d            = '0;
    d.cls        = cls;
    d.first_blk  = e.handle;
    d.len_m1     = e.len_m1;
    d.nblk       = len_blocks(e.len_m1);
    d.ffo_valid  = e.ffo_valid;
    d.ffo        = e.ffo;
    d.created_us = e.created_us;
    return d;
  endfunction

  // STATE
  entry_t [NUM_CLASSES_MAX-1:0]            hd_q;
  logic   [NUM_CLASSES_MAX-1:0]            hd_valid_q;
  logic   [NUM_CLASSES_MAX-1:0][BLK_W-1:0] tail_q;
  logic   [NUM_CLASSES_MAX-1:0][FID_W-1:0] head_id_q;
  logic   [NUM_CLASSES_MAX-1:0][FID_W-1:0] app_id_q;
  logic   [NUM_CLASSES_MAX-1:0]            exp_q;
  logic                                    rl_valid_q;
  logic   [        CLASS_W-1:0]            rl_cls_q;
  logic                                    drop_valid_q;
  logic   [          BLK_W-1:0]            drop_handle_q;
  logic   [        CLASS_W-1:0]            drop_cls_q;

  logic   [NUM_CLASSES_MAX-1:0][FID_W-1:0] list_len;
  logic   [NUM_CLASSES_MAX-1:0]            app;
  logic   [NUM_CLASSES_MAX-1:0]            pop;
  logic   [NUM_CLASSES_MAX-1:0]            direct;
  logic   [NUM_CLASSES_MAX-1:0]            reload;
  logic   [NUM_CLASSES_MAX-1:0]            change;
  logic   [NUM_CLASSES_MAX-1:0]            exp_d;
  logic   [NUM_CLASSES_MAX-1:0]            drop_cand;
  logic                                    drop_go;
  logic   [        CLASS_W-1:0]            drop_sel;
  logic   [        CLASS_W-1:0]            pop_cls;
  logic                                    pop_any;
  logic                                    ram_wr_en;
  logic   [         ADDR_W-1:0]            ram_wr_addr;
  entry_t                                  ram_wr_data;
  logic                                    ram_rd_en;
  logic   [         ADDR_W-1:0]            ram_rd_addr;
  logic   [        ENTRY_W-1:0]            ram_rd_data;
  logic   [      TIME_US_W-1:0]            age;

  // EXPIRY AND DROP
  always_comb begin
    drop_cand = head_expired;
    if (pick_valid) drop_cand[pick_cls] = 1'b0;
    drop_sel = '0;
    for (int c = NUM_CLASSES_MAX - 1; c >= 0; c--) begin
      if (drop_cand[c]) drop_sel = CLASS_W'(c);
    end
  end

  // The read port serves one pop a cycle and a take goes first
  assign drop_go     = (drop_cand != '0) && !take_pop && (!drop_valid_q || drop_ready);
  assign drop_valid  = drop_valid_q;
  assign drop_handle = drop_handle_q;
  assign drop_event  = drop_go;
  assign drop_cls    = drop_sel;
  assign pop_any     = take_pop || drop_go;
  assign pop_cls     = take_pop ? take_cls : drop_sel;

  // LIST UPDATE
  always_comb begin
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      list_len[c] = app_id_q[c] - head_id_q[c];
      app[c] = app_valid && (app_cls == CLASS_W'(c));
      pop[c] = pop_any && (pop_cls == CLASS_W'(c));
      direct[c] = app[c] && ((list_len[c] == '0) || ((list_len[c] == FID_W'(1)) && pop[c]));
      reload[c] = rl_valid_q && (rl_cls_q == CLASS_W'(c));
      change[c] = pop[c] || direct[c] || reload[c];
      head_valid[c] = (c < NUM_CLASSES) && hd_valid_q[c] && (elig_end[c] != head_id_q[c]);
      // Head still reloading, or its expired predecessor not yet handed to the store
      head_busy[c] = (c < NUM_CLASSES) && ((!hd_valid_q[c] && (elig_end[c] != head_id_q[c])) ||
                                           (drop_valid_q && (drop_cls_q == CLASS_W'(c))));
      head[c] = from_entry(hd_q[c], CLASS_W'(c));
      age = now_us - hd_q[c].created_us;
      exp_d[c] = head_valid[c] && (age > lifetime_us);
      head_expired[c] = exp_q[c] && head_valid[c];
    end
    ram_wr_en   = app_valid && !direct[app_cls];
    ram_wr_addr = tail_q[app_cls][ADDR_W-1:0];
    ram_wr_data = to_entry(app_desc);
    ram_rd_en   = pop_any && (list_len[pop_cls] > FID_W'(1));
    ram_rd_addr = hd_q[pop_cls].handle[ADDR_W-1:0];
  end

  bnh_ram_1r1w #(
      .DEPTH(BLOCKS),
      .WIDTH(ENTRY_W)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_q          <= '0;
      hd_valid_q    <= '0;
      tail_q        <= '0;
      head_id_q     <= '0;
      app_id_q      <= '0;
      exp_q         <= '0;
      rl_valid_q    <= 1'b0;
      rl_cls_q      <= '0;
      drop_valid_q  <= 1'b0;
      drop_handle_q <= '0;
      drop_cls_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        if (direct[c]) begin
          hd_q[c]       <= to_entry(app_desc);
          hd_valid_q[c] <= 1'b1;
        end else if (pop[c]) begin
          hd_valid_q[c] <= 1'b0;
        end else if (reload[c]) begin
          hd_q[c]       <= entry_t'(ram_rd_data);
          hd_valid_q[c] <= 1'b1;
        end
        if (app[c]) begin
          tail_q[c]   <= app_desc.first_blk;
          app_id_q[c] <= app_id_q[c] + FID_W'(1);
        end
        if (pop[c]) head_id_q[c] <= head_id_q[c] + FID_W'(1);
      end
      exp_q      <= exp_d & ~change;
      rl_valid_q <= ram_rd_en;
      rl_cls_q   <= pop_cls;
      if (drop_go) begin
        drop_valid_q  <= 1'b1;
        drop_handle_q <= hd_q[drop_sel].handle;
        drop_cls_q    <= drop_sel;
      end else if (drop_ready) begin
        drop_valid_q <= 1'b0;
      end
    end
  end

endmodule
