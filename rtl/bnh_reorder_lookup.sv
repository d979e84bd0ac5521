// Reorder store slot walk: per-class lookups ahead of delivery and their job queues.
module bnh_reorder_lookup
  import bnh_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned SLOT_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Slot lookups and write events
    output logic               lk_sl_valid,
    output logic [CLASS_W-1:0] lk_sl_cls,
    output logic [  SEQ_W-1:0] lk_sl_seq,
    input  logic               sl_lk_hit,
    input  logic [ SLOT_W-1:0] sl_lk_slot,
    input  logic               sl_lk_ev_valid,
    input  logic [CLASS_W-1:0] sl_lk_ev_cls,
    input  logic [  SEQ_W-1:0] sl_lk_ev_seq,
    input  logic [ SLOT_W-1:0] sl_lk_ev_slot,

    // Slots found, in class_seq order per class
    output logic [NUM_CLASSES-1:0]             lk_dlv_job_valid,
    output logic [NUM_CLASSES-1:0][SLOT_W-1:0] lk_dlv_job_slot,
    output logic [NUM_CLASSES-1:0][ SEQ_W-1:0] lk_dlv_job_seq,
    input  logic [NUM_CLASSES-1:0]             dlv_lk_job_pop
);

  localparam int unsigned NC = NUM_CLASSES;
  localparam int unsigned JQ_DEPTH = 2;

  typedef enum logic [1:0] {
    LK_REQ  = 2'd0,
    LK_INFL = 2'd1,
    LK_WAIT = 2'd2,
    LK_HAVE = 2'd3
  } lk_state_e;

  typedef logic [SLOT_W-1:0] slot_t;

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

  // LOOKUP STATE
  lk_state_e [     NC-1:0]                          lk_st;
  logic      [     NC-1:0][   SEQ_W-1:0]            lk_seq;
  slot_t     [     NC-1:0]                          lk_slot;
  logic      [     NC-1:0]                          lk_grant;
  logic      [     NC-1:0]                          lk_snoop;
  logic      [     NC-1:0]                          lk_cand;
  logic      [CLASS_W-1:0]                          lk_rr;
  slot_t     [     NC-1:0]                          lk_cand_slot;

  // JOB QUEUES
  slot_t     [     NC-1:0][JQ_DEPTH-1:0]            jq_slot;
  logic      [     NC-1:0][JQ_DEPTH-1:0][SEQ_W-1:0] jq_seq;
  logic      [     NC-1:0]                          jq_wr;
  logic      [     NC-1:0]                          jq_rd;
  logic      [     NC-1:0][         1:0]            jq_cnt;
  logic      [     NC-1:0]                          jq_push;
  logic      [     NC-1:0]                          jq_pop;


  // LOOKUPS
  // A write seen while the lookup is outstanding or waiting is taken
  // directly, because the RAM read may have returned the older entry.
  always_comb begin
    logic [NC-1:0] lk_req;
    for (int c = 0; c < NC; c++) begin
      lk_req[c] = (lk_st[c] == LK_REQ) && !flush;
    end
    lk_grant = rr_pick(lk_req, lk_rr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_rr <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (lk_grant[c]) begin
          lk_rr <= CLASS_W'(c);
        end
      end
    end
  end

  always_comb begin
    lk_sl_valid = 1'b0;
    lk_sl_cls   = '0;
    lk_sl_seq   = '0;
    for (int c = 0; c < NC; c++) begin
      if (lk_grant[c]) begin
        lk_sl_valid = 1'b1;
        lk_sl_cls   = CLASS_W'(c);
        lk_sl_seq   = lk_seq[c];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      lk_snoop[c] = sl_lk_ev_valid && (sl_lk_ev_cls == CLASS_W'(c)) &&
          (sl_lk_ev_seq == lk_seq[c]) && (lk_st[c] != LK_HAVE);
      lk_cand[c] = (lk_st[c] == LK_HAVE) || lk_snoop[c] || ((lk_st[c] == LK_INFL) && sl_lk_hit);
      if (lk_st[c] == LK_HAVE) begin
        lk_cand_slot[c] = lk_slot[c];
      end else if (lk_snoop[c]) begin
        lk_cand_slot[c] = sl_lk_ev_slot;
      end else begin
        lk_cand_slot[c] = sl_lk_slot;
      end
      jq_push[c] = lk_cand[c] && ((jq_cnt[c] != 2'd2) || jq_pop[c]) && !flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_st  <= '{default: LK_REQ};
      lk_seq <= '0;
    end else if (flush) begin
      lk_st  <= '{default: LK_REQ};
      lk_seq <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (jq_push[c]) begin
          lk_st[c]  <= LK_REQ;
          lk_seq[c] <= lk_seq[c] + SEQ_W'(1);
        end else if (lk_cand[c]) begin
          lk_st[c] <= LK_HAVE;
        end else if (lk_grant[c]) begin
          lk_st[c] <= LK_INFL;
        end else if (lk_st[c] == LK_INFL) begin
          lk_st[c] <= LK_WAIT;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (lk_cand[c]) begin
        lk_slot[c] <= lk_cand_slot[c];
      end
    end
  end

  // JOB QUEUES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jq_wr  <= '0;
      jq_rd  <= '0;
      jq_cnt <= '0;
    end else if (flush) begin
      jq_wr  <= '0;
      jq_rd  <= '0;
      jq_cnt <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        jq_wr[c]  <= jq_wr[c] ^ jq_push[c];
        jq_rd[c]  <= jq_rd[c] ^ jq_pop[c];
        jq_cnt[c] <= jq_cnt[c] + 2'(jq_push[c]) - 2'(jq_pop[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (jq_push[c]) begin
        jq_slot[c][jq_wr[c]] <= lk_cand_slot[c];
        jq_seq[c][jq_wr[c]]  <= lk_seq[c];
      end
    end
  end

  // JOB HEADS
  assign jq_pop = dlv_lk_job_pop;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      lk_dlv_job_valid[c] = (jq_cnt[c] != '0);
      lk_dlv_job_slot[c]  = jq_slot[c][jq_rd[c]];
      lk_dlv_job_seq[c]   = jq_seq[c][jq_rd[c]];
    end
  end

endmodule
