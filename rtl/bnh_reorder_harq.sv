// Reorder store HARQ part: held slots, their late verdicts, SKIPs that reach them and patches.
module bnh_reorder_harq
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned SLOT_W = 64,
    parameter int unsigned HOLD_W = 64,
    localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES,
    localparam int unsigned BI_W = $clog2(BLOCKS),
    localparam int unsigned SADDR_W = BI_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Held fragments from the receive side
    input  logic              rx_hq_hold_valid,
    input  logic [HOLD_W-1:0] rx_hq_hold,
    output logic              hq_rx_hold_ok,

    // SKIP slot writes from the receive side
    input logic               rx_hq_skip_valid,
    input logic [CLASS_W-1:0] rx_hq_skip_cls,
    input logic [  SEQ_W-1:0] rx_hq_skip_seq,
    input logic [ SLOT_W-1:0] rx_hq_skip_slot,

    // Late verdicts
    input  logic          rxc_ror_late_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  harq_verdict_t rxc_ror_late,
    // verilator lint_on UNUSEDSIGNAL
    output logic          ror_rxc_late_ready,

    // Beat patches
    input  logic                         hqr_ror_patch_valid,
    input  patch_addr_t                  hqr_ror_patch_addr,
    input  logic        [BEAT_BYTES-1:0] hqr_ror_patch_mask,
    input  logic        [    BEAT_W-1:0] hqr_ror_patch_xor,
    output logic                         ror_hqr_patch_ready,

    // Slot writes, in place of the receive side's SKIP port
    output logic               hq_sl_wr_valid,
    output logic [CLASS_W-1:0] hq_sl_wr_cls,
    output logic [  SEQ_W-1:0] hq_sl_wr_seq,
    output logic [ SLOT_W-1:0] hq_sl_wr_slot,

    // Chain frees, taken in a cycle without a receive free
    output logic                   hq_alc_free_valid,
    input  logic                   alc_hq_free_ready,
    output logic [    CLASS_W-1:0] hq_alc_free_cls,
    output logic [       BI_W-1:0] hq_alc_free_first,
    output logic [       BI_W-1:0] hq_alc_free_last,
    output logic [FRAG_BLKS_W-1:0] hq_alc_free_nblk,
    output logic [FRAG_BLKS_W-1:0] hq_alc_free_rel,

    // Recovered fragment recorded in its slot
    output logic               hq_all_held_valid,
    output logic [CLASS_W-1:0] hq_all_cls,

    // Store read and patch write
    output logic               hq_st_rd_valid,
    input  logic               st_hq_rd_ready,
    output logic [SADDR_W-1:0] hq_st_rd_addr,
    input  logic [ BEAT_W-1:0] st_hq_rd_data,
    output logic               hq_st_wr_valid,
    input  logic               st_hq_wr_ready,
    output logic [SADDR_W-1:0] hq_st_wr_addr,
    output logic [ BEAT_W-1:0] hq_st_wr_data,

    // Checker taps
    output logic                               hq_chk_init,
    output logic                               hq_chk_pool_empty,
    output logic                               hq_chk_end_valid,
    output logic                               hq_chk_end_free,
    output logic [      CLASS_W-1:0]           hq_chk_end_cls,
    output logic [        SEQ_W-1:0]           hq_chk_end_seq,
    output logic [  FRAG_BLKS_W-1:0]           hq_chk_end_nblk,
    output logic [FRAG_BLKS_MAX-1:0][BI_W-1:0] hq_chk_end_blks,
    output logic                               hq_chk_late_miss,
    output logic                               hq_chk_patch_drop,
    output logic [              4:0]           hq_chk_patch_cnt
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned WINDOW = BLOCKS;
  localparam int unsigned WIN_W = $clog2(WINDOW);
  localparam int unsigned ENTRIES = NC * WINDOW;
  localparam int unsigned EADDR_W = $clog2(ENTRIES);
  localparam int unsigned HELD = 2 * BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned HELD_N = HELD + 4;  // records whose late verdict is still in flight
  localparam int unsigned HIDX_W = $clog2(HELD_N);
  localparam int unsigned HIDX_N = 2 ** HIDX_W;  // flags and free indices cover every index value
  localparam int unsigned PQ_DEPTH = 4;
  localparam int unsigned PBEAT_W = LEN_W - BEAT_W_LOG;

  // Slot entry, same layout as on the receive side
  typedef struct packed {
    logic             skip;
    logic [BI_W-1:0]  first;
    logic [BI_W-1:0]  last;
    logic [LEN_W-1:0] len_m1;
    logic             ffo_valid;
    logic [LEN_W-1:0] ffo;
    logic             brk;
  } slot_t;

  // Held fragment, same layout as on the receive side
  typedef struct packed {
    logic [CLASS_W-1:0]                 cls;
    logic [SEQ_W-1:0]                   class_seq;
    logic [BI_W-1:0]                    first;
    logic [BI_W-1:0]                    last;
    logic [FRAG_BLKS_W-1:0]             nblk;
    logic [FRAG_BLKS_W-1:0]             rsv;
    logic [LEN_W-1:0]                   len_m1;
    logic                               ffo_valid;
    logic [LEN_W-1:0]                   ffo;
    logic                               brk;
    logic [FRAG_BLKS_MAX-1:0][BI_W-1:0] blks;
  } hold_t;

  typedef enum logic [1:0] {
    LK_SKIP  = 2'd0,
    LK_LATE  = 2'd1,
    LK_PATCH = 2'd2
  } lk_kind_e;

  // Lookup of a slot by class and class_seq
  typedef struct packed {
    lk_kind_e           kind;
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   seq;
    logic [LEN_W-1:0]   len_m1;   // SKIP
    logic               deliver;  // late verdict
    logic [PBEAT_W-1:0] beat;     // patch
  } lk_t;

  // Resolved patch, in acceptance order
  typedef struct packed {
    logic               ok;
    logic [SADDR_W-1:0] addr;
  } paddr_t;

  // Patch bytes, in acceptance order
  typedef struct packed {
    logic [BEAT_BYTES-1:0] mask;
    logic [BEAT_W-1:0]     bits;
  } pdata_t;

  function automatic logic [EADDR_W-1:0] slot_addr(logic [CLASS_W-1:0] cls, logic [WIN_W-1:0] idx);
    return EADDR_W'({cls, idx});
  endfunction

  hold_t hold;
  // verilator lint_off UNUSEDSIGNAL
  slot_t skip_slot;
  // verilator lint_on UNUSEDSIGNAL
  assign hold = hold_t'(rx_hq_hold);
  assign skip_slot = slot_t'(rx_hq_skip_slot);

  // INDEX TABLE CLEARING
  logic   [  EADDR_W:0]              ini_addr;
  logic                              ini_busy;

  // RECORD STATE
  logic   [ HIDX_N-1:0]              rec_valid;
  logic   [ HIDX_N-1:0]              rec_skipped;
  logic   [   HIDX_W:0]              held_cnt;
  logic                              hold_wr;

  // LOOKUP PIPELINE
  logic                              lk0_skip;
  logic                              lk0_late;
  logic                              lk0_patch;
  logic                              lk0_valid;
  logic                              skip_look;
  logic                              late_wait;  // a late verdict was on offer and not taken
  logic                              late_ready;
  logic                              patch_ready;
  lk_t                               lk0;
  logic                              skip_direct;
  logic                              l1_valid;
  lk_t                               l1;
  logic                              l1_fwd;
  logic                              l1_known;
  logic                              l2_known;
  logic   [ HIDX_W-1:0]              l1_fwd_idx;
  logic   [ HIDX_W-1:0]              l1_idx_rd;
  logic   [ HIDX_W-1:0]              l1_idx;
  logic                              l2_valid;
  lk_t                               l2;
  logic   [ HIDX_W-1:0]              l2_idx;
  logic                              l2_fwd;
  hold_t                             l2_fwd_rec;
  hold_t                             l2_rec_rd;
  hold_t                             l2_rec;
  logic                              l2_hit;
  logic                              late_busy;

  // FREE HAND-OFF
  logic                              fr_valid;

  // INDEX POOL
  logic                              rdy_valid;
  logic                              rdy_ram;
  logic   [ HIDX_W-1:0]              rdy_reg;
  logic   [ HIDX_W-1:0]              rdy_idx;
  logic   [   HIDX_W:0]              fresh;
  logic   [ HIDX_W-1:0]              pf_wr;
  logic   [ HIDX_W-1:0]              pf_rd;
  logic   [   HIDX_W:0]              pf_cnt;
  logic                              pf_push;
  logic                              pf_rd_en;
  logic   [ HIDX_W-1:0]              pf_rd_data;
  logic                              refill;

  // PATCHES
  logic                              patch_take;
  logic                              pd_ready;
  logic                              pd_valid;
  pdata_t                            pd_head;
  logic                              pa_push;
  paddr_t                            pa_push_data;
  logic                              pa_valid;
  paddr_t                            pa_head;
  logic                              pq_pop;
  logic                              rd_grant;
  logic                              d_valid;
  logic   [SADDR_W-1:0]              d_addr;
  pdata_t                            d_data;
  logic   [        1:0]              w_cnt;
  logic                              w_rd;
  logic                              w_wr;
  logic   [        1:0][SADDR_W-1:0] w_addr;
  logic   [        1:0][ BEAT_W-1:0] w_data;
  logic                              w_hazard;
  logic                              w_done;
  logic   [        4:0]              patch_cnt;  // accepted, not yet written or dropped
  // verilator lint_off UNUSEDSIGNAL
  logic   [        2:0]              pd_cnt;
  logic   [        2:0]              pa_cnt;
  logic                              pa_ready;  // never full: it holds no more than the byte queue
  // verilator lint_on UNUSEDSIGNAL

  // REQUESTS
  // A SKIP goes straight to the slot maps while nothing is held, as without
  // HARQ. A late verdict waits until every patch accepted before it is
  // written, and holds off new patches so that they drain.
  //
  // Both readies come from flops and are never high together. Patches are
  // refused from the second cycle a late verdict is on offer, and the verdict
  // is taken from then on, after any patch taken in its first cycle is
  // written. A flush in the cycle of a take drops what was taken.
  assign late_busy = (l1_valid && (l1.kind == LK_LATE)) || (l2_valid && (l2.kind == LK_LATE));
  assign skip_direct = (held_cnt == '0) && !l1_valid && !l2_valid;
  assign skip_look = rx_hq_skip_valid && !skip_direct;
  assign late_ready = late_wait && !skip_look && (patch_cnt == '0) && !late_busy && !fr_valid &&
      !ini_busy;
  assign patch_ready = !late_wait && !skip_look && pd_ready && !ini_busy;
  assign lk0_skip = skip_look && !flush;
  assign lk0_late = rxc_ror_late_valid && late_ready && !flush;
  assign lk0_patch = hqr_ror_patch_valid && patch_ready && !flush;
  assign lk0_valid = lk0_skip || lk0_late || lk0_patch;
  assign ror_rxc_late_ready = late_ready;
  assign ror_hqr_patch_ready = patch_ready;
  assign patch_take = lk0_patch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_wait <= 1'b0;
    end else if (flush) begin
      late_wait <= 1'b0;
    end else begin
      late_wait <= rxc_ror_late_valid && !late_ready;
    end
  end

  always_comb begin
    lk0 = '0;
    if (lk0_skip) begin
      lk0.kind   = LK_SKIP;
      lk0.cls    = rx_hq_skip_cls;
      lk0.seq    = rx_hq_skip_seq;
      lk0.len_m1 = skip_slot.len_m1;
    end else if (lk0_late) begin
      lk0.kind    = LK_LATE;
      lk0.cls     = rxc_ror_late.cls;
      lk0.seq     = rxc_ror_late.class_seq;
      lk0.deliver = rxc_ror_late.deliver;
    end else begin
      lk0.kind = LK_PATCH;
      lk0.cls  = hqr_ror_patch_addr.cls;
      lk0.seq  = hqr_ror_patch_addr.class_seq;
      lk0.beat = hqr_ror_patch_addr.beat;
    end
  end

  // STAGE 0: INDEX TABLE
  // The table is cleared once after reset, and never at a flush: an entry
  // is only believed when the record it names is valid and carries the same
  // class and class_seq.
  logic               idx_wr_en;
  logic [EADDR_W-1:0] idx_wr_addr;
  logic [   HIDX_W:0] idx_wr_data;
  logic [   HIDX_W:0] l1_entry;

  assign hold_wr = rx_hq_hold_valid && !flush;
  assign idx_wr_en = hold_wr || ini_busy;
  assign idx_wr_addr = ini_busy ? EADDR_W'(ini_addr) : slot_addr(
      hold.cls, hold.class_seq[WIN_W-1:0]
  );
  assign idx_wr_data = ini_busy ? '0 : {1'b1, rdy_idx};
  assign hq_chk_init = ini_busy;

  // Holds wait for the clear, which at 2 MiB outlasts the first link-up
  assign hq_rx_hold_ok = !ini_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ini_addr <= '0;
      ini_busy <= 1'b1;
    end else if (ini_busy) begin
      ini_addr <= ini_addr + (EADDR_W + 1)'(1);
      ini_busy <= (ini_addr != (EADDR_W + 1)'(ENTRIES - 1));
    end
  end

  bnh_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(HIDX_W + 1)
  ) u_index (
      .clk    (clk),
      .wr_en  (idx_wr_en),
      .wr_addr(idx_wr_addr),
      .wr_data(idx_wr_data),
      .rd_en  (lk0_valid),
      .rd_addr(slot_addr(lk0.cls, lk0.seq[WIN_W-1:0])),
      .rd_data(l1_entry)
  );

  assign l1_idx_rd = l1_entry[HIDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
    end else if (flush) begin
      l1_valid <= 1'b0;
      l2_valid <= 1'b0;
    end else begin
      l1_valid <= lk0_valid;
      l2_valid <= l1_valid;
    end
  end

  // A lookup of the entry being written takes the new index
  always_ff @(posedge clk) begin
    if (lk0_valid) begin
      l1 <= lk0;
      l1_fwd <= hold_wr && (slot_addr(
          hold.cls, hold.class_seq[WIN_W-1:0]
      ) == slot_addr(
          lk0.cls, lk0.seq[WIN_W-1:0]
      ));
      l1_fwd_idx <= rdy_idx;
    end
  end

  assign l1_idx   = l1_fwd ? l1_fwd_idx : l1_idx_rd;
  assign l1_known = l1_fwd || l1_entry[HIDX_W];

  // STAGE 1: RECORDS
  bnh_ram_1r1w #(
      .DEPTH(HELD_N),
      .WIDTH($bits(hold_t))
  ) u_records (
      .clk    (clk),
      .wr_en  (hold_wr),
      .wr_addr(rdy_idx),
      .wr_data(hold),
      .rd_en  (l1_valid),
      .rd_addr(l1_idx),
      .rd_data(l2_rec_rd)
  );

  always_ff @(posedge clk) begin
    if (l1_valid) begin
      l2         <= l1;
      l2_idx     <= l1_idx;
      l2_known   <= l1_known;
      l2_fwd     <= hold_wr && (rdy_idx == l1_idx);
      l2_fwd_rec <= hold;
    end
  end

  // STAGE 2: ACTIONS
  assign l2_rec = l2_fwd ? l2_fwd_rec : l2_rec_rd;
  assign l2_hit = l2_valid && l2_known && rec_valid[l2_idx] && (l2_rec.cls == l2.cls) &&
      (l2_rec.class_seq == l2.seq) && !flush;

  logic  l2_end;
  logic  l2_free;
  slot_t l2_slot;

  assign l2_end  = l2_hit && (l2.kind == LK_LATE);
  assign l2_free = l2_end && (rec_skipped[l2_idx] || !l2.deliver);

  always_comb begin
    l2_slot           = '0;
    l2_slot.first     = l2_rec.first;
    l2_slot.last      = l2_rec.last;
    l2_slot.len_m1    = l2_rec.len_m1;
    l2_slot.ffo_valid = l2_rec.ffo_valid;
    l2_slot.ffo       = l2_rec.ffo;
    l2_slot.brk       = l2_rec.brk;
    if (l2.kind == LK_SKIP) begin
      l2_slot        = '0;
      l2_slot.skip   = 1'b1;
      l2_slot.len_m1 = l2.len_m1;
    end else if (rec_skipped[l2_idx]) begin
      l2_slot        = '0;
      l2_slot.skip   = 1'b1;
      l2_slot.len_m1 = l2_rec.len_m1;
    end
  end

  // A SKIP of a held slot only marks it, and delivery waits there until the
  // late verdict writes it as skipped.
  always_comb begin
    hq_sl_wr_valid = 1'b0;
    hq_sl_wr_cls   = rx_hq_skip_cls;
    hq_sl_wr_seq   = rx_hq_skip_seq;
    hq_sl_wr_slot  = rx_hq_skip_slot;
    if (rx_hq_skip_valid && skip_direct) begin
      hq_sl_wr_valid = !flush;
    end else if (l2_valid) begin
      hq_sl_wr_valid = !flush && (((l2.kind == LK_SKIP) && !l2_hit) ||
          (l2_end && (rec_skipped[l2_idx] || l2.deliver)));
      hq_sl_wr_cls = l2.cls;
      hq_sl_wr_seq = l2.seq;
      hq_sl_wr_slot = SLOT_W'(l2_slot);
    end
  end

  assign hq_all_held_valid = l2_end && !rec_skipped[l2_idx] && l2.deliver;
  assign hq_all_cls = l2.cls;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid   <= '0;
      rec_skipped <= '0;
      held_cnt    <= '0;
    end else if (flush) begin
      rec_valid   <= '0;
      rec_skipped <= '0;
      held_cnt    <= '0;
    end else begin
      if (hold_wr) begin
        rec_valid[rdy_idx]   <= 1'b1;
        rec_skipped[rdy_idx] <= 1'b0;
      end
      if (l2_hit && (l2.kind == LK_SKIP)) begin
        rec_skipped[l2_idx] <= 1'b1;
      end
      if (l2_end) begin
        rec_valid[l2_idx] <= 1'b0;
      end
      held_cnt <= held_cnt + (HIDX_W + 1)'(hold_wr) - (HIDX_W + 1)'(l2_end);
    end
  end

  // FREE HAND-OFF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid <= 1'b0;
    end else if (flush) begin
      fr_valid <= 1'b0;
    end else if (l2_free) begin
      fr_valid <= 1'b1;
    end else if (alc_hq_free_ready) begin
      fr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l2_free) begin
      hq_alc_free_cls   <= l2_rec.cls;
      hq_alc_free_first <= l2_rec.first;
      hq_alc_free_last  <= l2_rec.last;
      hq_alc_free_nblk  <= l2_rec.nblk;
      hq_alc_free_rel   <= l2_rec.rsv;
    end
  end

  assign hq_alc_free_valid = fr_valid && !flush;

  // INDEX POOL
  // Fresh indices first, then those returned by ended records. The next
  // index is ready before a hold needs it, and a hold takes it at once.
  assign pf_push = l2_end;
  assign refill = (!rdy_valid || hold_wr) && !flush;
  assign pf_rd_en = refill && (fresh == (HIDX_W + 1)'(HELD_N)) && (pf_cnt != '0);
  assign rdy_idx = rdy_ram ? pf_rd_data : rdy_reg;
  assign hq_chk_pool_empty = rx_hq_hold_valid && !flush && !rdy_valid;

  bnh_ram_1r1w #(
      .DEPTH(HIDX_N),
      .WIDTH(HIDX_W)
  ) u_pool (
      .clk    (clk),
      .wr_en  (pf_push),
      .wr_addr(pf_wr),
      .wr_data(l2_idx),
      .rd_en  (pf_rd_en),
      .rd_addr(pf_rd),
      .rd_data(pf_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_valid <= 1'b0;
      rdy_ram   <= 1'b0;
      fresh     <= '0;
      pf_wr     <= '0;
      pf_rd     <= '0;
      pf_cnt    <= '0;
    end else if (flush) begin
      rdy_valid <= 1'b0;
      rdy_ram   <= 1'b0;
      fresh     <= '0;
      pf_wr     <= '0;
      pf_rd     <= '0;
      pf_cnt    <= '0;
    end else begin
      if (pf_push) begin
        pf_wr <= pf_wr + HIDX_W'(1);
      end
      if (pf_rd_en) begin
        pf_rd <= pf_rd + HIDX_W'(1);
      end
      pf_cnt <= pf_cnt + (HIDX_W + 1)'(pf_push) - (HIDX_W + 1)'(pf_rd_en);
      if (refill) begin
        if (fresh != (HIDX_W + 1)'(HELD_N)) begin
          rdy_valid <= 1'b1;
          rdy_ram   <= 1'b0;
          fresh     <= fresh + (HIDX_W + 1)'(1);
        end else begin
          rdy_valid <= pf_rd_en;
          rdy_ram   <= pf_rd_en;
        end
      end else begin
        rdy_ram <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refill && (fresh != (HIDX_W + 1)'(HELD_N))) begin
      rdy_reg <= HIDX_W'(fresh);
    end else if (rdy_ram) begin
      rdy_reg <= pf_rd_data;
    end
  end

  // PATCH QUEUES
  // Bytes wait from acceptance and addresses from the record lookup, both in
  // order, so the heads always belong to the same patch.
  bnh_fifo #(
      .WIDTH($bits(pdata_t)),
      .DEPTH(PQ_DEPTH)
  ) u_patch_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush),
      .push      (patch_take),
      .push_data ({hqr_ror_patch_mask, hqr_ror_patch_xor}),
      .push_ready(pd_ready),
      .pop       (pq_pop),
      .pop_data  (pd_head),
      .pop_valid (pd_valid),
      .count     (pd_cnt)
  );

  // A patch beyond the payload, or for a slot that is not held, is dropped
  assign pa_push = l2_valid && (l2.kind == LK_PATCH) && !flush;
  assign pa_push_data.ok = l2_hit && (l2.beat <= l2_rec.len_m1[LEN_W-1:BEAT_W_LOG]);
  assign pa_push_data.addr = {l2_rec.blks[l2.beat[PBEAT_W-1:2]], l2.beat[1:0]};

  bnh_fifo #(
      .WIDTH($bits(paddr_t)),
      .DEPTH(PQ_DEPTH)
  ) u_patch_addr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (flush),
      .push      (pa_push),
      .push_data (pa_push_data),
      .push_ready(pa_ready),
      .pop       (pq_pop),
      .pop_data  (pa_head),
      .pop_valid (pa_valid),
      .count     (pa_cnt)
  );

  // READ, MERGE AND WRITE BACK
  // One read is in flight at a time and two merged beats can wait for the
  // write port. A patch does not read a beat that an earlier one has still
  // to write, so a later patch of the same beat always reads merged data.
  always_comb begin
    w_hazard = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if ((w_cnt > 2'(i)) && (w_addr[w_rd^1'(i)] == pa_head.addr)) begin
        w_hazard = 1'b1;
      end
    end
  end

  assign hq_st_rd_valid = pa_valid && pa_head.ok && pd_valid && !d_valid && (w_cnt != 2'd2) &&
      !w_hazard && !flush;
  assign hq_st_rd_addr = pa_head.addr;
  assign rd_grant = hq_st_rd_valid && st_hq_rd_ready;
  assign pq_pop = pa_valid && pd_valid && (!pa_head.ok || rd_grant) && !flush;
  assign hq_chk_patch_drop = pa_valid && pd_valid && !pa_head.ok && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      w_cnt   <= '0;
      w_rd    <= 1'b0;
      w_wr    <= 1'b0;
    end else if (flush) begin
      d_valid <= 1'b0;
      w_cnt   <= '0;
      w_rd    <= 1'b0;
      w_wr    <= 1'b0;
    end else begin
      d_valid <= rd_grant;
      w_cnt   <= w_cnt + 2'(d_valid) - 2'(w_done);
      w_wr    <= w_wr ^ d_valid;
      w_rd    <= w_rd ^ w_done;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      d_addr <= pa_head.addr;
      d_data <= pd_head;
    end
    if (d_valid) begin
      w_addr[w_wr] <= d_addr;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        w_data[w_wr][8*i+:8] <= st_hq_rd_data[8*i+:8] ^ (d_data.bits[8*i+:8] & {8{d_data.mask[i]}});
      end
    end
  end

  assign hq_st_wr_valid = (w_cnt != '0) && !flush;
  assign hq_st_wr_addr = w_addr[w_rd];
  assign hq_st_wr_data = w_data[w_rd];
  assign w_done = hq_st_wr_valid && st_hq_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_cnt <= '0;
    end else if (flush) begin
      patch_cnt <= '0;
    end else begin
      patch_cnt <= patch_cnt + 5'(patch_take) - 5'(hq_chk_patch_drop) - 5'(w_done);
    end
  end

  // CHECKER TAPS
  assign hq_chk_end_valid = l2_end;
  assign hq_chk_end_free  = l2_free;
  assign hq_chk_end_cls   = l2.cls;
  assign hq_chk_end_seq   = l2.seq;
  assign hq_chk_end_nblk  = l2_rec.nblk;
  assign hq_chk_end_blks  = l2_rec.blks;
  assign hq_chk_late_miss = l2_valid && (l2.kind == LK_LATE) && !l2_hit && !flush;
  assign hq_chk_patch_cnt = patch_cnt;

endmodule
