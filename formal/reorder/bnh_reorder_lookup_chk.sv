// Bound checker for the reorder slot lookup: jobs of each class in sequence order.
module bnh_reorder_lookup_chk
  import bnh_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic [NUM_CLASSES-1:0]            lk_dlv_job_valid,
    input logic [NUM_CLASSES-1:0][SEQ_W-1:0] lk_dlv_job_seq,
    input logic [NUM_CLASSES-1:0]            dlv_lk_job_pop,
    input logic [NUM_CLASSES-1:0][      1:0] jq_cnt
);

  // Next number each class must deliver
  logic [NUM_CLASSES-1:0][SEQ_W-1:0] expect_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_seq <= '0;
    end else if (flush) begin
      expect_seq <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dlv_lk_job_pop[c] && lk_dlv_job_valid[c]) begin
          expect_seq[c] <= expect_seq[c] + SEQ_W'(1);
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    ap_job_in_order :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        dlv_lk_job_pop[c] && lk_dlv_job_valid[c] |-> lk_dlv_job_seq[c] == expect_seq[c]);

    ap_job_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) jq_cnt[c] <= 2'd2);
  end

endmodule

`ifndef SYNTHESIS
bind bnh_reorder_lookup bnh_reorder_lookup_chk #(
    .NUM_CLASSES(NUM_CLASSES)
) u_lookup_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .lk_dlv_job_valid(lk_dlv_job_valid),
    .lk_dlv_job_seq  (lk_dlv_job_seq),
    .dlv_lk_job_pop  (dlv_lk_job_pop),
    .jq_cnt          (jq_cnt)
);
`endif
