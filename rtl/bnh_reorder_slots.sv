// Per-class slot maps of the reorder store, cleared in one cycle by word valid flags.
module bnh_reorder_slots
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW = 8192,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned SLOT_W = 64,
    localparam int unsigned WIN_W = $clog2(WINDOW),
    localparam int unsigned LAP_W = SEQ_W - WIN_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Slot writes, two per cycle at most
    input logic [1:0]              rx_sl_wr_valid,
    input logic [1:0][CLASS_W-1:0] rx_sl_wr_cls,
    input logic [1:0][  SEQ_W-1:0] rx_sl_wr_seq,
    input logic [1:0][ SLOT_W-1:0] rx_sl_wr_slot,

    // Lookups, answered the next cycle
    input  logic               lk_sl_valid,
    input  logic [CLASS_W-1:0] lk_sl_cls,
    input  logic [  SEQ_W-1:0] lk_sl_seq,
    output logic               sl_lk_hit,
    output logic [ SLOT_W-1:0] sl_lk_slot,

    // Every slot written, the cycle after it reaches the RAMs
    output logic               sl_lk_ev_valid,
    output logic [CLASS_W-1:0] sl_lk_ev_cls,
    output logic [  SEQ_W-1:0] sl_lk_ev_seq,
    output logic [ SLOT_W-1:0] sl_lk_ev_slot,

    output logic sl_chk_wq_ovf
);

  localparam int unsigned ENTRIES = NUM_CLASSES * WINDOW;
  localparam int unsigned ADDR_W = $clog2(ENTRIES);
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned WORDS = ENTRIES / WORD_BITS;
  localparam int unsigned WADDR_W = ADDR_W - 6;
  localparam int unsigned ENTRY_W = LAP_W + SLOT_W;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);

  function automatic logic [ADDR_W-1:0] slot_addr(logic [CLASS_W-1:0] cls, logic [WIN_W-1:0] idx);
    return ADDR_W'({cls, idx});
  endfunction

  // WRITE QUEUE
  logic [    WQ_DEPTH-1:0][CLASS_W-1:0] wq_cls;
  logic [    WQ_DEPTH-1:0][  SEQ_W-1:0] wq_seq;
  logic [    WQ_DEPTH-1:0][ SLOT_W-1:0] wq_slot;
  logic [        WQ_W-1:0]              wq_wr_ptr;
  logic [        WQ_W-1:0]              wq_rd_ptr;
  logic [          WQ_W:0]              wq_cnt;
  logic                                 wq_pop;
  logic [        WQ_W-1:0]              wq_wr_ptr_b;
  logic [          WQ_W:0]              wq_push_cnt;

  // WRITE PIPELINE
  logic [      ADDR_W-1:0]              s0_addr;
  logic                                 s1_valid;
  logic [     CLASS_W-1:0]              s1_cls;
  logic [       SEQ_W-1:0]              s1_seq;
  logic [      SLOT_W-1:0]              s1_slot;
  logic [      ADDR_W-1:0]              s1_addr;
  logic [   WORD_BITS-1:0]              s1_old_word;
  logic [   WORD_BITS-1:0]              s1_new_word;
  logic [   WORD_BITS-1:0]              last_word;
  logic [     WADDR_W-1:0]              last_waddr;
  logic                                 last_valid;
  logic [(1<<WADDR_W)-1:0]              word_valid;  // words past WORDS stay unused

  // LOOKUP
  logic [      ADDR_W-1:0]              lk_addr;
  logic                                 lk_word_valid_q;
  logic [             5:0]              lk_bit_q;
  logic [       LAP_W-1:0]              lk_lap_q;
  logic [   WORD_BITS-1:0]              lk_word;
  logic [     ENTRY_W-1:0]              lk_entry;

  // WRITE QUEUE
  assign wq_pop = (wq_cnt != '0);
  assign wq_wr_ptr_b = rx_sl_wr_valid[0] ? wq_wr_ptr + WQ_W'(1) : wq_wr_ptr;
  assign wq_push_cnt = (WQ_W + 1)'(rx_sl_wr_valid[0]) + (WQ_W + 1)'(rx_sl_wr_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wr_ptr <= '0;
      wq_rd_ptr <= '0;
      wq_cnt    <= '0;
    end else if (flush) begin
      wq_wr_ptr <= '0;
      wq_rd_ptr <= '0;
      wq_cnt    <= '0;
    end else begin
      wq_wr_ptr <= wq_wr_ptr + WQ_W'(wq_push_cnt);
      if (wq_pop) begin
        wq_rd_ptr <= wq_rd_ptr + WQ_W'(1);
      end
      wq_cnt <= wq_cnt + wq_push_cnt - (WQ_W + 1)'(wq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rx_sl_wr_valid[0]) begin
      wq_cls[wq_wr_ptr]  <= rx_sl_wr_cls[0];
      wq_seq[wq_wr_ptr]  <= rx_sl_wr_seq[0];
      wq_slot[wq_wr_ptr] <= rx_sl_wr_slot[0];
    end
    if (rx_sl_wr_valid[1]) begin
      wq_cls[wq_wr_ptr_b]  <= rx_sl_wr_cls[1];
      wq_seq[wq_wr_ptr_b]  <= rx_sl_wr_seq[1];
      wq_slot[wq_wr_ptr_b] <= rx_sl_wr_slot[1];
    end
  end

  assign sl_chk_wq_ovf = ((WQ_W + 2)'(wq_cnt) + (WQ_W + 2)'(wq_push_cnt) - (WQ_W + 2)'(wq_pop)) >
      (WQ_W + 2)'(WQ_DEPTH);

  // WRITE PIPELINE
  // Stage 0 reads the valid word, stage 1 writes entry and word. A word
  // written in the cycle before is forwarded, because the RAM still returns
  // the old word for it.
  assign s0_addr = slot_addr(wq_cls[wq_rd_ptr], wq_seq[wq_rd_ptr][WIN_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= wq_pop && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_pop) begin
      s1_cls  <= wq_cls[wq_rd_ptr];
      s1_seq  <= wq_seq[wq_rd_ptr];
      s1_slot <= wq_slot[wq_rd_ptr];
      s1_addr <= s0_addr;
    end
  end

  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_BITS)
  ) u_valid_rmw (
      .clk    (clk),
      .wr_en  (s1_valid && !flush),
      .wr_addr(s1_addr[ADDR_W-1:6]),
      .wr_data(s1_new_word),
      .rd_en  (wq_pop),
      .rd_addr(s0_addr[ADDR_W-1:6]),
      .rd_data(s1_old_word)
  );

  always_comb begin
    logic [WORD_BITS-1:0] base;
    if (!word_valid[s1_addr[ADDR_W-1:6]]) begin
      base = '0;
    end else if (last_valid && (last_waddr == s1_addr[ADDR_W-1:6])) begin
      base = last_word;
    end else begin
      base = s1_old_word;
    end
    s1_new_word = base | (WORD_BITS'(1) << s1_addr[5:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= '0;
      last_valid <= 1'b0;
    end else if (flush) begin
      word_valid <= '0;
      last_valid <= 1'b0;
    end else begin
      last_valid <= s1_valid;
      if (s1_valid) begin
        word_valid[s1_addr[ADDR_W-1:6]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      last_word  <= s1_new_word;
      last_waddr <= s1_addr[ADDR_W-1:6];
    end
  end

  // ENTRY AND LOOKUP RAMS
  assign lk_addr = slot_addr(lk_sl_cls, lk_sl_seq[WIN_W-1:0]);

  bnh_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_BITS)
  ) u_valid_lookup (
      .clk    (clk),
      .wr_en  (s1_valid && !flush),
      .wr_addr(s1_addr[ADDR_W-1:6]),
      .wr_data(s1_new_word),
      .rd_en  (lk_sl_valid),
      .rd_addr(lk_addr[ADDR_W-1:6]),
      .rd_data(lk_word)
  );

  bnh_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_entry (
      .clk    (clk),
      .wr_en  (s1_valid && !flush),
      .wr_addr(s1_addr),
      .wr_data({s1_seq[SEQ_W-1:WIN_W], s1_slot}),
      .rd_en  (lk_sl_valid),
      .rd_addr(lk_addr),
      .rd_data(lk_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_word_valid_q <= 1'b0;
    end else if (lk_sl_valid) begin
      lk_word_valid_q <= word_valid[lk_addr[ADDR_W-1:6]] && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (lk_sl_valid) begin
      lk_bit_q <= lk_addr[5:0];
      lk_lap_q <= lk_sl_seq[SEQ_W-1:WIN_W];
    end
  end

  assign sl_lk_hit = lk_word_valid_q && lk_word[lk_bit_q] &&
      (lk_entry[ENTRY_W-1:SLOT_W] == lk_lap_q);
  assign sl_lk_slot = lk_entry[SLOT_W-1:0];

  // WRITE EVENTS
  // Reported the cycle after the RAM write, when a new lookup already reads
  // the entry, so one outstanding lookup still sees the event.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_lk_ev_valid <= 1'b0;
    end else begin
      sl_lk_ev_valid <= s1_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      sl_lk_ev_cls  <= s1_cls;
      sl_lk_ev_seq  <= s1_seq;
      sl_lk_ev_slot <= s1_slot;
    end
  end

endmodule
