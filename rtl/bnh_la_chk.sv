// Assertions on link adaptation.
module bnh_la_chk
  import bnh_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fec_adaptive,
    input fec_mode_e                    fec_fixed,
    input fec_mode_e                    fec_initial,
    input logic      [FRAG_UNITS_W-1:0] frag_units_m1,
    input logic                         bst_la_linkup,
    input logic                         rxc_la_valid,
    input logic                         hdr_seen,
    input fec_mode_e                    close_mode,
    input logic      [  FRAG_CNT_W-1:0] frags_failed,
    input logic      [  FRAG_CNT_W-1:0] codewords_failed,
    input logic                         ack_la_fail,
    input logic                         close,
    input logic      [             1:0] ack_fails_held,
    input logic      [    FRAG_CNT_W:0] closed_fail,
    input fec_mode_e                    row,
    input logic      [  FEC_MODE_W-1:0] target,
    input logic                         idle,
    input logic                         closed_valid,
    input logic                         wait_valid,
    input logic                         merge,
    input logic                         decide,
    input fec_mode_e                    la_bst_req_mode,
    input logic      [FRAG_UNITS_W-1:0] la_bst_req_frag
);

  // Close to start, decay, smooth, five issues, three drain cycles, decide
  localparam int unsigned EVAL_CYCLES = 13;

  // The checks start once every $past reaches past the reset. They are also
  // off while rst_n is low: a reset that is low from power-up has no edge, so
  // the age and the counts below keep their power-up values until the first
  // clock edge.
  logic [2:0] age;
  logic       aged;
  logic       armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!aged) begin
      age <= age + 3'd1;
    end
  end

  assign aged  = (age == '1);
  assign armed = rst_n && aged;

  // REQUEST
  fixed_request_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      !fec_adaptive
  ) |-> la_bst_req_mode == $past(
      fec_fixed
  ) && la_bst_req_frag == $past(
      frag_units_m1
  ));

  adaptive_request_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      fec_adaptive
  ) |-> la_bst_req_mode == $past(
      row
  ));

  // ROW MOVES
  linkup_row_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      bst_la_linkup
  ) |-> row == $past(
      fec_initial
  ));

  row_moves_at_decision_a :
  assert property (@(posedge clk) disable iff (!armed) row != $past(
      row
  ) |-> $past(
      decide
  ) || $past(
      bst_la_linkup
  ));

  down_one_row_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      decide
  ) && !$past(
      bst_la_linkup
  ) && row < $past(
      row
  ) |-> FEC_MODE_W'(row) == FEC_MODE_W'($past(
      row
  )) - FEC_MODE_W'(1));

  // A move down never leaves the row a burst asked for by its own figures
  down_above_target_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      decide
  ) && !$past(
      bst_la_linkup
  ) && row < $past(
      row
  ) |-> FEC_MODE_W'(row) >= $past(
      target
  ));

  up_to_target_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      decide
  ) && !$past(
      bst_la_linkup
  ) && FEC_MODE_W'($past(
      row
  )) < $past(
      target
  ) |-> FEC_MODE_W'(row) == $past(
      target
  ));

  // EVERY BURST EVALUATED
  // Each burst closed with a good header is owed one decision until it is
  // decided or merged into the waiting one. Nothing may stay owed once the
  // unit is idle, and a decision is never further off than two evaluations.
  logic [2:0] owed;
  logic [4:0] stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else if (bst_la_linkup) begin
      owed <= '0;
    end else begin
      owed <= owed + 3'(rxc_la_valid && hdr_seen) - 3'(decide) - 3'(merge);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= '0;
    end else if (bst_la_linkup || decide || owed == '0) begin
      stalled <= '0;
    end else if (stalled != '1) begin
      stalled <= stalled + 5'd1;
    end
  end

  owed_bounded_a :
  assert property (@(posedge clk) disable iff (!armed) owed <= 3'd3);

  idle_owes_nothing_a :
  assert property (@(posedge clk) disable iff (!armed) idle && !closed_valid && !wait_valid &&
                   !bst_la_linkup |-> owed == '0);

  decision_in_time_a :
  assert property (@(posedge clk) disable iff (!armed) stalled <= 5'(EVAL_CYCLES + 1));

  // ACK-SECTION FAILURES
  // A failure counts for the burst open when it arrives, or for the burst
  // closed in that cycle or the cycle before. Every failure is held until
  // its burst closes, and the closed figures carry them all.
  logic                  close_last;
  logic [           2:0] held_fails;
  logic [           2:0] closing_fails;
  logic [FRAG_CNT_W-1:0] closing_units_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_last <= 1'b0;
      held_fails <= '0;
    end else begin
      close_last <= close;
      if (bst_la_linkup || close) begin
        held_fails <= '0;
      end else if (ack_la_fail && !close_last && held_fails != '1) begin
        held_fails <= held_fails + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      closing_fails        <= held_fails + 3'(ack_la_fail);
      closing_units_failed <= (close_mode == MODE_OFF) ? frags_failed : codewords_failed;
    end
  end

  close_spacing_a :
  assert property (@(posedge clk) disable iff (!armed) close |=> !close);

  fails_held_a :
  assert property (@(posedge clk) disable iff (!armed) 3'(ack_fails_held) == held_fails);

  fails_in_closing_burst_a :
  assert property (@(posedge clk) disable iff (!armed) closed_valid && !bst_la_linkup |->
                   closed_fail == (FRAG_CNT_W + 1)'(closing_units_failed) +
                   (FRAG_CNT_W + 1)'(closing_fails) + (FRAG_CNT_W + 1)'(ack_la_fail));

endmodule

`ifndef SYNTHESIS
bind bnh_la bnh_la_chk u_la_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fec_adaptive    (cfg.fec_adaptive),
    .fec_fixed       (cfg.fec_fixed),
    .fec_initial     (cfg.fec_initial),
    .frag_units_m1   (cfg.frag_units_m1),
    .bst_la_linkup   (bst_la_linkup),
    .rxc_la_valid    (rxc_la_valid),
    .hdr_seen        (close_hdr_good),
    .close_mode      (close_mode),
    .frags_failed    (rxc_la_frags_failed),
    .codewords_failed(acc_failed_q),
    .ack_la_fail     (ack_la_fail),
    .close           (close),
    .ack_fails_held  (acc_ack_fails_q),
    .closed_fail     (closed_figures.fail),
    .row             (row_q),
    .target          (target),
    .idle            (state_q == ST_IDLE),
    .closed_valid    (closed_valid_q),
    .wait_valid      (wait_valid_q),
    .merge           (merge),
    .decide          (state_q == ST_DECIDE),
    .la_bst_req_mode (la_bst_req_mode),
    .la_bst_req_frag (la_bst_req_frag)
);
`endif
