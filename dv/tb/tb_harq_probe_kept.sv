// Records the start and end of each replay of one RTL instance's kept store for the HARQ timeline.
module tb_harq_probe_kept
  import bnh_pkg::*;
  import bnh_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hqr_hld_feed_start,
    input logic                   hqr_ptc_valid,
    input logic                   ptc_hqr_ready,
    input logic                   hqr_ptc_done,
    input logic                   hqr_ptc_failed,
    input logic                   hqr_ptc_replay_end,
    input logic [BURST_NUM_W-1:0] hqr_ptc_replay_burst_num
);

  int side = -1;
  longint done_cw;
  longint failed_cw;

  initial begin
    side = probe_side($sformatf("%m"));
    if (side < 0) $fatal(1, "tb_harq_probe_kept: no side in %m");
  end

  always @(posedge clk) begin
    if (side >= 0 && rst_n) begin
      if (hqr_hld_feed_start) begin
        bnh_harq_probe::replays[side]++;
        bnh_harq_probe::replay_from[side] = bnh_log::cycle;
        done_cw = 0;
        failed_cw = 0;
      end
      if (hqr_ptc_valid && ptc_hqr_ready && hqr_ptc_done) begin
        done_cw++;
        if (hqr_ptc_failed) failed_cw++;
      end
      // One event per replay at its end: burst, replay number, start cycle, codewords, failed again
      if (hqr_ptc_replay_end)
        bnh_harq_probe::add(side, "replay", int'(hqr_ptc_replay_burst_num),
                            longint'(bnh_harq_probe::replays[side]),
                            bnh_harq_probe::replay_from[side], (done_cw << 32) | failed_cw);
    end
  end

endmodule

bind bnh_harq_kept tb_harq_probe_kept u_harq_probe_kept (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hqr_hld_feed_start      (hqr_hld_feed_start),
    .hqr_ptc_valid           (hqr_ptc_valid),
    .ptc_hqr_ready           (ptc_hqr_ready),
    .hqr_ptc_done            (hqr_ptc_done),
    .hqr_ptc_failed          (hqr_ptc_failed),
    .hqr_ptc_replay_end      (hqr_ptc_replay_end),
    .hqr_ptc_replay_burst_num(hqr_ptc_replay_burst_num)
);
