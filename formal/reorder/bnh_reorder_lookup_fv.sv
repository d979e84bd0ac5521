// Reorder slot lookup against a slot table that answers and writes at random, checked by the proof.
module bnh_reorder_lookup_fv
  import bnh_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES = 4,
    parameter  int unsigned SLOT_W      = 3,
    localparam int unsigned NC          = NUM_CLASSES
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Slot table and delivery choices
    input logic               any_hit,
    input logic [ SLOT_W-1:0] any_slot,
    input logic               any_ev_valid,
    input logic [CLASS_W-1:0] any_ev_cls,
    input logic [  SEQ_W-1:0] any_ev_seq,
    input logic [ SLOT_W-1:0] any_ev_slot,
    input logic [     NC-1:0] any_pop
);

  // DESIGN UNDER PROOF
  logic                           lk_sl_valid;
  logic [CLASS_W-1:0]             lk_sl_cls;
  logic [  SEQ_W-1:0]             lk_sl_seq;
  logic [     NC-1:0]             job_valid;
  logic [     NC-1:0][SLOT_W-1:0] job_slot;
  logic [     NC-1:0][ SEQ_W-1:0] job_seq;
  logic [     NC-1:0]             job_pop;

  assign job_pop = any_pop & job_valid;

  bnh_reorder_lookup #(
      .NUM_CLASSES(NC),
      .SLOT_W     (SLOT_W)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .lk_sl_valid     (lk_sl_valid),
      .lk_sl_cls       (lk_sl_cls),
      .lk_sl_seq       (lk_sl_seq),
      .sl_lk_hit       (any_hit),
      .sl_lk_slot      (any_slot),
      .sl_lk_ev_valid  (any_ev_valid),
      .sl_lk_ev_cls    (any_ev_cls),
      .sl_lk_ev_seq    (any_ev_seq),
      .sl_lk_ev_slot   (any_ev_slot),
      .lk_dlv_job_valid(job_valid),
      .lk_dlv_job_slot (job_slot),
      .lk_dlv_job_seq  (job_seq),
      .dlv_lk_job_pop  (job_pop)
  );

  // WATCHED ENTRY
  // Registers that only hold their value are any class, sequence number and slot
  logic [CLASS_W-1:0] watch_cls;
  logic [  SEQ_W-1:0] watch_seq;
  logic [ SLOT_W-1:0] watch_slot;

  always_ff @(posedge clk) begin
    watch_cls  <= watch_cls;
    watch_seq  <= watch_seq;
    watch_slot <= watch_slot;
  end

  // SLOT TABLE MODEL
  // The read answers the previous cycle's lookup; the watched entry is found
  // only once written, and always in its own slot.
  logic               init_q = 1'b0;
  logic               run_p = 1'b0;
  logic               req_q;
  logic [CLASS_W-1:0] req_cls_q;
  logic [  SEQ_W-1:0] req_seq_q;
  logic               req_written_q;  // watched entry written before the read
  logic               written_q;
  logic               ev_watch;

  assign ev_watch = any_ev_valid && (any_ev_cls == watch_cls) && (any_ev_seq == watch_seq);

  always_ff @(posedge clk) begin
    init_q <= 1'b1;
    run_p  <= init_q && rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q         <= 1'b0;
      req_cls_q     <= '0;
      req_seq_q     <= '0;
      req_written_q <= 1'b0;
      written_q     <= 1'b0;
    end else begin
      req_q         <= lk_sl_valid;
      req_cls_q     <= lk_sl_cls;
      req_seq_q     <= lk_sl_seq;
      req_written_q <= written_q;
      if (flush) begin
        written_q <= 1'b0;
      end else if (ev_watch) begin
        written_q <= 1'b1;
      end
    end
  end

  // DELIVERY ORDER
  logic [NC-1:0][SEQ_W-1:0] expect_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_seq <= '0;
    end else if (flush) begin
      expect_seq <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (job_pop[c]) begin
          expect_seq[c] <= expect_seq[c] + SEQ_W'(1);
        end
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (!(flush && (any_pop != '0)));
    assume (int'(watch_cls) < NC);
    if (ev_watch) begin
      assume (!written_q && (any_ev_slot == watch_slot));
    end
    if (req_q && (req_cls_q == watch_cls) && (req_seq_q == watch_seq) && any_hit) begin
      assume (req_written_q && (any_slot == watch_slot));
    end
  end

  // PROPERTIES
  always_comb begin
    if (run_p) begin
      for (int c = 0; c < NC; c++) begin
        // Each class's jobs come in sequence order, every number once
        if (job_pop[c]) begin
          assert (job_seq[c] == expect_seq[c]);
        end
      end

      // The watched entry is delivered from its own slot, after it was written
      if (job_pop[watch_cls] && (job_seq[watch_cls] == watch_seq)) begin
        assert (written_q && (job_slot[watch_cls] == watch_slot));
      end
    end
  end

  // INDUCTION INVARIANTS
  // The lookup runs ahead of delivery by the queued jobs, which hold the next
  // numbers in order; a queued or found watched entry holds its own slot.
  always_comb begin
    if (run_p) begin
      for (int c = 0; c < NC; c++) begin
        logic rd;
        rd = u_lookup.jq_rd[c];
        assert (u_lookup.jq_cnt[c] <= 2'd2);
        assert (u_lookup.lk_seq[c] == expect_seq[c] + SEQ_W'(u_lookup.jq_cnt[c]));
        assert ((u_lookup.jq_cnt[c] == 2'd1) == (u_lookup.jq_wr[c] != u_lookup.jq_rd[c]));
        if (u_lookup.jq_cnt[c] != 2'd0) begin
          assert (u_lookup.jq_seq[c][rd] == expect_seq[c]);
        end
        if (u_lookup.jq_cnt[c] == 2'd2) begin
          assert (u_lookup.jq_seq[c][!rd] == expect_seq[c] + SEQ_W'(1));
        end
      end
      for (int e = 0; e < 2; e++) begin
        if ((u_lookup.jq_cnt[watch_cls] > 2'(e)) &&
            (u_lookup.jq_seq[watch_cls][u_lookup.jq_rd[watch_cls] ^ 1'(e)] == watch_seq)) begin
          assert (written_q &&
                  (u_lookup.jq_slot[watch_cls][u_lookup.jq_rd[watch_cls] ^ 1'(e)] == watch_slot));
        end
      end
      if ((u_lookup.lk_st[watch_cls] == 2'd3) && (u_lookup.lk_seq[watch_cls] == watch_seq)) begin
        assert (written_q && (u_lookup.lk_slot[watch_cls] == watch_slot));
      end
      if (req_q && (req_cls_q == watch_cls) && (req_seq_q == watch_seq) && req_written_q) begin
        assert (written_q);
      end
    end
  end

`ifdef COVER
  always_comb begin
    cover (run_p && job_pop[watch_cls] && (job_seq[watch_cls] == watch_seq) && (watch_seq == 16'd3));
    cover (run_p && (job_pop == '1));
  end
`endif

endmodule
