// Assertions on the ACK unit: section buffer use, section length, peer result pulses.
module bnh_ack_chk
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW = 8192
) (
    input logic            clk,
    input logic            rst_n,
    input logic            sec_valid,
    input logic     [15:0] sec_len,
    input logic            sec_rd_en,
    input logic     [ 4:0] sec_rd_addr,
    input logic            sec_taken,
    input logic            sec_hold,
    input logic            peer_done,
    input logic            peer_ok,
    input logic            peer_valid,
    input logic            la_fail,
    input logic            lat_valid,
    input logic            restart,
    input logic            bm_rd_en,
    input logic     [ 7:0] bm_rd_addr,
    input logic            bm_rd_gnt,
    input logic            cnt_fail,
    input cnt_inc_t        cnt,
    input logic            sec_accept,
    input logic            expand_start,
    input logic            expand_finish,
    input logic            all_applied,
    input logic            sec_lost
);

  localparam int unsigned SEC_MAX = ACK_HEAD_BYTES + WINDOW / 8 + CRC32_BYTES;
  localparam int unsigned EXPAND_MAX = WINDOW / 64 + 1 + ACK_SEC_BEATS_MAX + 3;
  function automatic cnt_inc_t own_lanes();
    cnt_inc_t lanes;
    lanes               = '0;
    lanes[CNT_ACK_FAIL] = '1;
    return lanes;
  endfunction

  localparam cnt_inc_t OWN_LANES = own_lanes();

  // OUR SECTION
  section_read_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sec_rd_en |-> sec_valid);

  section_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sec_rd_en |-> (32'(sec_rd_addr) * BEAT_BYTES < 32'(sec_len)));

  section_taken_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sec_taken |-> sec_valid);

  // The section being sent stays on offer, at its length, until it is taken
  section_kept_while_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sec_hold && sec_valid |=> sec_valid && $stable(
      sec_len
  ));

  section_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sec_valid |-> ((sec_len >= 16'(ACK_HEAD_BYTES + CRC32_BYTES)) &&
                     (sec_len <= 16'(SEC_MAX)) && (sec_len[1:0] == 2'b00)));

  bitmap_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_rd_en |-> (32'(bm_rd_addr) < 2 * WINDOW / 64));

  // A bitmap read that the receive side refused is asked again, for the same word
  bitmap_read_presented_again :
  assert property (@(posedge clk) disable iff (!rst_n)
      bm_rd_en && !bm_rd_gnt && !restart |=> bm_rd_en && $stable(
      bm_rd_addr
  ));

  latency_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lat_valid |=> !lat_valid);

  // PEER SECTION
  logic ok_seen;  // a good section since the last peer ACK handed on

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_seen <= 1'b0;
    end else if (peer_done && peer_ok) begin
      ok_seen <= 1'b1;
    end else if (peer_valid) begin
      ok_seen <= 1'b0;
    end
  end

  peer_done_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) peer_done |=> !peer_done);

  peer_ack_after_good_section :
  assert property (@(posedge clk) disable iff (!rst_n) peer_valid |-> (ok_seen || (peer_done && peer_ok)));

  fail_pulse_matches :
  assert property (@(posedge clk) disable iff (!rst_n) la_fail == (peer_done && !peer_ok));

  fail_counted :
  assert property (@(posedge clk) disable iff (!rst_n) la_fail |=> cnt_fail);

  own_counter_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) (cnt & ~OWN_LANES) == '0);

  // SECTION APPLICATION
  // Every section judged whole is applied once, in order: an ALL section at
  // once, any other by one expansion that runs to its last word. One runs and
  // one waits, each in its own bank of the section store. A section may also
  // wait for the transmit store's scan of the last one, so it is applied within
  // the 1,024 cycles that the planner waits for a scan.
  logic [1:0] open_count;  // judged whole and not yet applied
  logic       applied;

  assign applied = all_applied || expand_finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + 2'(sec_accept) - 2'(applied) - 2'(sec_lost);
    end
  end

  section_applied_after_judged :
  assert property (@(posedge clk) disable iff (!rst_n) applied |-> ((open_count != '0) || sec_accept));

  sections_open_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= 2'd2);

  expansion_runs_to_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      expand_start |=> (!expand_start && !all_applied) [* 0: $] ##1 expand_finish);

  expansion_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) expand_start |-> ##[1:EXPAND_MAX] expand_finish);

  section_applied_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) (open_count != '0) |-> ##[0:1023] applied);

  // A section is dropped only if the second region after it starts before its
  // expansion ends, so the region between them with its two gaps must last
  // longer than one expansion
  section_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !sec_lost);

endmodule

`ifndef SYNTHESIS
bind bnh_ack bnh_ack_chk #(
    .WINDOW(BUF_BYTES / BLOCK_BYTES)
) u_ack_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sec_valid    (ack_bst_sec_valid),
    .sec_len      (ack_bst_sec_len),
    .sec_rd_en    (bst_ack_sec_rd_en),
    .sec_rd_addr  (bst_ack_sec_rd_addr),
    .sec_taken    (bst_ack_sec_taken),
    .sec_hold     (bst_ack_sec_hold),
    .peer_done    (ack_bst_peer_done),
    .peer_ok      (ack_bst_peer_ok),
    .peer_valid   (ack_buf_peer_valid),
    .la_fail      (ack_la_fail),
    .lat_valid    (ack_csr_lat_valid),
    .restart      (restart),
    .bm_rd_en     (ack_rxc_bm_rd_en),
    .bm_rd_addr   (ack_rxc_bm_rd_addr),
    .bm_rd_gnt    (rxc_ack_bm_rd_gnt),
    .cnt_fail     (ack_csr_cnt[CNT_ACK_FAIL] != '0),
    .cnt          (ack_csr_cnt),
    .sec_accept   (u_parse.u_expand.sec_valid),
    .expand_start (u_parse.u_expand.ex_start),
    .expand_finish(u_parse.u_expand.ex_finish),
    .all_applied  (u_parse.u_expand.all_go),
    .sec_lost     (u_parse.u_expand.sec_lost)
);
`endif
