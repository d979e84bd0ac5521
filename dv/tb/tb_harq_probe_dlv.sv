// Records when delivery passes a recovered held slot of one RTL instance for the HARQ timeline.
module tb_harq_probe_dlv
  import bnh_pkg::*;
  import bnh_tb_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_CLASSES-1:0]            dlv_all_done,
    input logic [NUM_CLASSES-1:0][SEQ_W-1:0] dlv_all_done_seq
);

  int side = -1;

  initial begin
    side = probe_side($sformatf("%m"));
    if (side < 0) $fatal(1, "tb_harq_probe_dlv: no side in %m");
  end

  always @(posedge clk) begin
    if (side >= 0 && rst_n && bnh_harq_probe::pending.num() != 0) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int key;
        key = bnh_harq_probe::slot_key(side, c, int'(dlv_all_done_seq[c]));
        if (dlv_all_done[c] && bnh_harq_probe::pending.exists(key)) begin
          bnh_harq_probe::add(side, "delivered", bnh_harq_probe::pending[key], c,
                              longint'(dlv_all_done_seq[c]));
          bnh_harq_probe::pending.delete(key);
        end
      end
    end
  end

endmodule

bind bnh_reorder_deliver tb_harq_probe_dlv #(
    .NUM_CLASSES(NUM_CLASSES)
) u_harq_probe_dlv (
    .clk             (clk),
    .rst_n           (rst_n),
    .dlv_all_done    (dlv_all_done),
    .dlv_all_done_seq(dlv_all_done_seq)
);
