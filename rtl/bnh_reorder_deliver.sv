// Reorder store delivery: per-class fragment contexts, shared store reads and credit.
module bnh_reorder_deliver
  import bnh_pkg::*;
#(
    parameter int unsigned BLOCKS = 8192,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned SLOT_W = 64,
    parameter int unsigned RAW_DEPTH = 8,
    localparam int unsigned BI_W = $clog2(BLOCKS),
    localparam int unsigned SADDR_W = BI_W + 2,
    localparam int unsigned CR_W = $clog2(RAW_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Slots found by the walk
    input  logic [NUM_CLASSES-1:0]             lk_dlv_job_valid,
    input  logic [NUM_CLASSES-1:0][SLOT_W-1:0] lk_dlv_job_slot,
    input  logic [NUM_CLASSES-1:0][ SEQ_W-1:0] lk_dlv_job_seq,
    output logic [NUM_CLASSES-1:0]             dlv_lk_job_pop,

    // Chain links
    output logic            dlv_alc_lrd_en,
    output logic [BI_W-1:0] dlv_alc_lrd_addr,
    input  logic [BI_W-1:0] alc_dlv_lrd_data,

    // Store reads
    output logic               dlv_st_rd_valid,
    input  logic               st_dlv_rd_ready,
    output logic [SADDR_W-1:0] dlv_st_rd_addr,

    // Raw beats to the class egress, data from the store read port
    output logic [NUM_CLASSES-1:0] dlv_eg_valid,
    output logic                   dlv_eg_marker,
    output logic [            6:0] dlv_eg_nbytes,
    output logic                   dlv_eg_start_valid,
    output logic [            5:0] dlv_eg_start_lane,
    input  logic [NUM_CLASSES-1:0] eg_dlv_pop,

    // Chain frees
    output logic                   dlv_alc_free_valid,
    input  logic                   alc_dlv_free_ready,
    output logic [    CLASS_W-1:0] dlv_alc_free_cls,
    output logic [       BI_W-1:0] dlv_alc_free_first,
    output logic [       BI_W-1:0] dlv_alc_free_last,
    output logic [FRAG_BLKS_W-1:0] dlv_alc_free_nblk,

    // Credit and class events
    output logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] dlv_all_freed,
    output logic [    NUM_CLASSES-1:0]               dlv_all_done,
    output logic [    NUM_CLASSES-1:0]               dlv_all_done_held,
    output logic [    NUM_CLASSES-1:0]               dlv_all_discard,
    output logic [    NUM_CLASSES-1:0][   SEQ_W-1:0] dlv_all_done_seq,
    output logic [    NUM_CLASSES-1:0][   SEQ_W-1:0] dlv_all_dp
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned BEAT_IDX_W = LEN_W - 6;
  localparam int unsigned CQ_DEPTH = 2;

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

  // Slot passed by the delivery pointer, in class order
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [BI_W-1:0]        first;
    logic [BI_W-1:0]        last;
    logic [FRAG_BLKS_W-1:0] nblk;
    logic                   free;     // chain goes back to the free list
    logic                   held;     // slot held a fragment
    logic                   drop;     // discarded while looking for a frame start
    logic                   wait_rd;  // last beat read not yet accepted
  } done_t;

  // One-hot grant to the first requester after the last one served
  function automatic logic [NC-1:0] rr_pick(logic [NC-1:0] req, logic [CLASS_W-1:0] last);
    logic [NC-1:0] grant;
    logic          found;
    grant = '0;
    found = 1'b0;
    for (int k = 1; k <= NC; k++) begin
      for (int c = 0; c < NC; c++) begin
        if (!found && req[c] && ((int'(last) + k == c) || (int'(last) + k - NC == c))) begin
          grant[c] = 1'b1;
          found    = 1'b1;
        end
      end
    end
    return grant;
  endfunction

  slot_t [NC-1:0] jq_head;
  logic  [NC-1:0] jq_pop;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      jq_head[c] = slot_t'(lk_dlv_job_slot[c]);
    end
  end
  assign dlv_lk_job_pop = jq_pop;

  // CONTEXTS
  logic  [     NC-1:0]                 cx_busy;
  logic  [     NC-1:0]                 cx_skip;
  logic  [     NC-1:0]                 cx_disc;
  logic  [     NC-1:0]                 cx_read;
  logic  [     NC-1:0]                 cx_mark;
  logic  [     NC-1:0]                 cx_start;
  slot_t [     NC-1:0]                 cx_slot;
  logic  [     NC-1:0][     SEQ_W-1:0] cx_seq;
  logic  [     NC-1:0][BEAT_IDX_W-1:0] cx_beat;
  logic  [     NC-1:0][      BI_W-1:0] cx_blk;
  logic  [     NC-1:0][      BI_W-1:0] cx_nxt;
  logic  [     NC-1:0]                 cx_nxt_valid;
  logic  [     NC-1:0]                 cx_lpend;
  logic  [     NC-1:0]                 seek;
  logic  [     NC-1:0]                 last_beat;
  logic  [     NC-1:0]                 req_mark;
  logic  [     NC-1:0]                 req_beat;
  logic  [     NC-1:0]                 can_issue;
  logic  [     NC-1:0]                 fin_now;
  logic  [     NC-1:0]                 finish;
  logic  [     NC-1:0]                 take;
  logic  [     NC-1:0]                 lreq;
  logic  [     NC-1:0]                 lgrant;

  // COMPLETION QUEUES
  done_t [     NC-1:0][  CQ_DEPTH-1:0] cq;
  logic  [     NC-1:0]                 cq_wr;
  logic  [     NC-1:0]                 cq_rd;
  logic  [     NC-1:0][           1:0] cq_cnt;
  logic  [     NC-1:0]                 cq_room;
  logic  [     NC-1:0]                 cq_pop;
  done_t [     NC-1:0]                 cq_head;
  done_t [     NC-1:0]                 cq_new;
  logic  [     NC-1:0]                 fr_req;
  logic  [     NC-1:0]                 fr_grant;
  logic  [     NC-1:0]                 fr_pick;
  logic  [CLASS_W-1:0]                 fr_rr;

  // CREDIT AND POINTERS
  logic  [     NC-1:0][      CR_W-1:0] credit;
  logic  [     NC-1:0][     SEQ_W-1:0] dp;
  logic  [     NC-1:0][  CREDIT_W-1:0] freed;

  // SHARED READ STAGES
  logic                                rq_valid;
  logic  [CLASS_W-1:0]                 rq_cls;
  logic                                rq_marker;
  logic  [SADDR_W-1:0]                 rq_addr;
  logic  [        6:0]                 rq_nbytes;
  logic                                rq_sv;
  logic  [        5:0]                 rq_slane;
  logic                                rq_last;
  logic                                rq_adv;
  logic                                rq_free;
  logic  [     NC-1:0]                 sel;
  logic                                sel_any;
  logic  [CLASS_W-1:0]                 sel_cls;
  logic  [CLASS_W-1:0]                 rr_last;
  logic                                sb_valid;
  logic  [CLASS_W-1:0]                 sb_cls;
  logic                                sb_marker;
  logic  [        6:0]                 sb_nbytes;
  logic                                sb_sv;
  logic  [        5:0]                 sb_slane;
  logic                                lq_valid;
  logic  [CLASS_W-1:0]                 lq_cls;

  // CONTEXTS
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      cq_room[c] = (cq_cnt[c] != 2'(CQ_DEPTH));
      last_beat[c] = (cx_beat[c] == cx_slot[c].len_m1[LEN_W-1:6]);
      req_mark[c] = cx_busy[c] && cx_mark[c] && (cx_read[c] || cq_room[c]);
      req_beat[c]  = cx_busy[c] && !cx_mark[c] && cx_read[c] &&
          ((cx_beat[c][1:0] != 2'd3) || last_beat[c] || cx_nxt_valid[c]) &&
          (!last_beat[c] || cq_room[c]);
      can_issue[c] = (req_mark[c] || req_beat[c]) && (credit[c] != '0) && !flush;
      fin_now[c] = cx_busy[c] && !cx_mark[c] && (cx_skip[c] || cx_disc[c]) && cq_room[c];
      finish[c]    = fin_now[c] ||
          (sel[c] && cx_mark[c] && !cx_read[c]) ||
          (sel[c] && !cx_mark[c] && last_beat[c]);
      take[c] = lk_dlv_job_valid[c] && (!cx_busy[c] || finish[c]) && !flush;
      jq_pop[c] = take[c];
      lreq[c]      = cx_busy[c] && cx_read[c] && !cx_nxt_valid[c] && !cx_lpend[c] &&
          (cx_beat[c][BEAT_IDX_W-1:2] != cx_slot[c].len_m1[LEN_W-1:8]) && !flush;
    end
  end

  // Link reads by fixed priority, one per cycle
  always_comb begin
    lgrant = '0;
    for (int c = NC - 1; c >= 0; c--) begin
      if (lreq[c]) begin
        lgrant = '0;
        lgrant[c] = 1'b1;
      end
    end
    dlv_alc_lrd_en   = (lgrant != '0);
    dlv_alc_lrd_addr = '0;
    for (int c = 0; c < NC; c++) begin
      if (lgrant[c]) begin
        dlv_alc_lrd_addr = cx_blk[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_valid <= 1'b0;
      lq_cls   <= '0;
    end else begin
      lq_valid <= dlv_alc_lrd_en && !flush;
      for (int c = 0; c < NC; c++) begin
        if (lgrant[c]) begin
          lq_cls <= CLASS_W'(c);
        end
      end
    end
  end

  // Job decode: a skip or break flag ends the stream, and delivery then
  // looks for the first frame offset, discarding fragments without one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_busy      <= '0;
      cx_skip      <= '0;
      cx_disc      <= '0;
      cx_read      <= '0;
      cx_mark      <= '0;
      cx_start     <= '0;
      cx_nxt_valid <= '0;
      cx_lpend     <= '0;
      seek         <= '1;
    end else if (flush) begin
      cx_busy      <= '0;
      cx_skip      <= '0;
      cx_disc      <= '0;
      cx_read      <= '0;
      cx_mark      <= '0;
      cx_start     <= '0;
      cx_nxt_valid <= '0;
      cx_lpend     <= '0;
      seek         <= '1;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (take[c]) begin
          cx_busy[c] <= 1'b1;
          cx_mark[c] <= !seek[c] && (jq_head[c].skip || jq_head[c].brk);
          cx_nxt_valid[c] <= 1'b0;
          cx_lpend[c] <= 1'b0;
          cx_skip[c] <= jq_head[c].skip;
          cx_disc[c] <= !jq_head[c].skip && (seek[c] || jq_head[c].brk) && !jq_head[c].ffo_valid;
          cx_read[c] <= !jq_head[c].skip && !((seek[c] || jq_head[c].brk) && !jq_head[c].ffo_valid);
          cx_start[c] <= seek[c] || jq_head[c].brk;
          seek[c] <= jq_head[c].skip || ((seek[c] || jq_head[c].brk) && !jq_head[c].ffo_valid);
        end else begin
          if (finish[c]) begin
            cx_busy[c] <= 1'b0;
          end
          if (sel[c] && cx_mark[c]) begin
            cx_mark[c] <= 1'b0;
          end
          if (sel[c] && !cx_mark[c] && !last_beat[c] && (cx_beat[c][1:0] == 2'd3)) begin
            cx_nxt_valid[c] <= 1'b0;
          end
          if (lgrant[c]) begin
            cx_lpend[c] <= 1'b1;
          end
          if (lq_valid && (lq_cls == CLASS_W'(c))) begin
            cx_lpend[c]     <= 1'b0;
            cx_nxt_valid[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (take[c]) begin
        cx_slot[c] <= jq_head[c];
        cx_seq[c]  <= lk_dlv_job_seq[c];
        cx_beat[c] <= '0;
        cx_blk[c]  <= jq_head[c].first;
      end else begin
        if (sel[c] && !cx_mark[c] && !last_beat[c]) begin
          cx_beat[c] <= cx_beat[c] + BEAT_IDX_W'(1);
          if (cx_beat[c][1:0] == 2'd3) begin
            cx_blk[c] <= cx_nxt[c];
          end
        end
      end
      if (lq_valid && (lq_cls == CLASS_W'(c))) begin
        cx_nxt[c] <= alc_dlv_lrd_data;
      end
    end
  end

  // SHARED READ SCHEDULER
  // Class 0 first, the others round robin. A request is made only with room
  // reserved in the class's raw FIFO, so a stalled port never blocks the read
  // port.
  assign rq_adv  = rq_valid && (rq_marker || st_dlv_rd_ready);
  assign rq_free = !rq_valid || rq_adv;

  always_comb begin
    sel     = '0;
    sel_any = 1'b0;
    sel_cls = '0;
    if (rq_free) begin
      if (can_issue[0]) begin
        sel_any = 1'b1;
      end else begin
        for (int k = 1; k < NC; k++) begin
          for (int c = 1; c < NC; c++) begin
            if (!sel_any && can_issue[c] &&
                ((int'(rr_last) + k == c) || (int'(rr_last) + k - (NC - 1) == c))) begin
              sel_any = 1'b1;
              sel_cls = CLASS_W'(c);
            end
          end
        end
      end
    end
    for (int c = 0; c < NC; c++) begin
      sel[c] = sel_any && (sel_cls == CLASS_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid <= 1'b0;
      sb_valid <= 1'b0;
      rr_last  <= '0;
    end else if (flush) begin
      rq_valid <= 1'b0;
      sb_valid <= 1'b0;
    end else begin
      if (rq_free) begin
        rq_valid <= sel_any;
      end
      sb_valid <= rq_adv;
      if (sel_any && (sel_cls != '0)) begin
        rr_last <= sel_cls;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_free && sel_any) begin
      for (int c = 0; c < NC; c++) begin
        if (sel[c]) begin
          rq_cls    <= CLASS_W'(c);
          rq_marker <= cx_mark[c];
          rq_addr   <= {cx_blk[c], cx_beat[c][1:0]};
          rq_nbytes <= last_beat[c] ? 7'(cx_slot[c].len_m1[5:0]) + 7'd1 : 7'd64;
          rq_sv     <= cx_start[c] && (cx_beat[c] == cx_slot[c].ffo[LEN_W-1:6]);
          rq_slane  <= cx_slot[c].ffo[5:0];
          rq_last   <= !cx_mark[c] && last_beat[c];
        end
      end
    end
    if (rq_adv) begin
      sb_cls    <= rq_cls;
      sb_marker <= rq_marker;
      sb_nbytes <= rq_nbytes;
      sb_sv     <= rq_sv;
      sb_slane  <= rq_slane;
    end
  end

  assign dlv_st_rd_valid = rq_valid && !rq_marker;
  assign dlv_st_rd_addr  = rq_addr;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      dlv_eg_valid[c] = sb_valid && (sb_cls == CLASS_W'(c)) && !flush;
    end
  end
  assign dlv_eg_marker      = sb_marker;
  assign dlv_eg_nbytes      = sb_nbytes;
  assign dlv_eg_start_valid = sb_sv;
  assign dlv_eg_start_lane  = sb_slane;

  // RAW FIFO CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '{default: CR_W'(RAW_DEPTH)};
    end else if (flush) begin
      credit <= '{default: CR_W'(RAW_DEPTH)};
    end else begin
      for (int c = 0; c < NC; c++) begin
        credit[c] <= credit[c] - CR_W'(sel[c]) + CR_W'(eg_dlv_pop[c]);
      end
    end
  end

  // COMPLETION QUEUES
  always_comb begin
    for (int c = 0; c < NC; c++) begin
      cq_new[c].seq     = cx_seq[c];
      cq_new[c].first   = cx_slot[c].first;
      cq_new[c].last    = cx_slot[c].last;
      cq_new[c].nblk    = len_blocks(cx_slot[c].len_m1);
      cq_new[c].free    = !cx_skip[c];
      cq_new[c].held    = !cx_skip[c];
      cq_new[c].drop    = cx_disc[c];
      cq_new[c].wait_rd = cx_read[c];
      cq_head[c]        = cq[c][cq_rd[c]];
      fr_req[c]         = (cq_cnt[c] != '0) && !cq_head[c].wait_rd && cq_head[c].free && !flush;
    end
  end

  assign fr_pick  = rr_pick(fr_req, fr_rr);
  assign fr_grant = fr_pick & {NC{alc_dlv_free_ready}};

  always_comb begin
    dlv_alc_free_valid = (fr_req != '0);
    dlv_alc_free_cls   = '0;
    dlv_alc_free_first = '0;
    dlv_alc_free_last  = '0;
    dlv_alc_free_nblk  = '0;
    for (int c = 0; c < NC; c++) begin
      if (fr_pick[c]) begin
        dlv_alc_free_cls   = CLASS_W'(c);
        dlv_alc_free_first = cq_head[c].first;
        dlv_alc_free_last  = cq_head[c].last;
        dlv_alc_free_nblk  = cq_head[c].nblk;
      end
    end
    for (int c = 0; c < NC; c++) begin
      cq_pop[c] = (cq_cnt[c] != '0) && !cq_head[c].wait_rd &&
          (!cq_head[c].free || fr_grant[c]) && !flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_wr  <= '0;
      cq_rd  <= '0;
      cq_cnt <= '0;
    end else if (flush) begin
      cq_wr  <= '0;
      cq_rd  <= '0;
      cq_cnt <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        cq_wr[c]  <= cq_wr[c] ^ finish[c];
        cq_rd[c]  <= cq_rd[c] ^ cq_pop[c];
        cq_cnt[c] <= cq_cnt[c] + 2'(finish[c]) - 2'(cq_pop[c]);
      end
    end
  end

  // The last beat of a class leaves the request stage before any later beat
  // of that class enters it, so an accepted last beat releases every waiting
  // entry of its class.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < CQ_DEPTH; i++) begin
        if (rq_adv && rq_last && (rq_cls == CLASS_W'(c))) begin
          cq[c][i].wait_rd <= 1'b0;
        end
      end
      if (finish[c]) begin
        cq[c][cq_wr[c]] <= cq_new[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_rr <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (fr_grant[c]) begin
          fr_rr <= CLASS_W'(c);
        end
      end
    end
  end

  // DELIVERY POINTERS AND FREED COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp    <= '0;
      freed <= '0;
    end else if (flush) begin
      dp    <= '0;
      freed <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (cq_pop[c]) begin
          dp[c]    <= dp[c] + SEQ_W'(1);
          freed[c] <= freed[c] + CREDIT_W'(cq_head[c].nblk);
        end
      end
    end
  end

  always_comb begin
    dlv_all_freed = '0;
    for (int c = 0; c < NC; c++) begin
      dlv_all_freed[c]     = freed[c];
      dlv_all_done[c]      = cq_pop[c];
      dlv_all_done_held[c] = cq_pop[c] && cq_head[c].held;
      dlv_all_discard[c]   = cq_pop[c] && cq_head[c].drop;
      dlv_all_done_seq[c]  = cq_head[c].seq;
      dlv_all_dp[c]        = dp[c];
    end
  end

endmodule
