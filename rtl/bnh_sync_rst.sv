// Reset of another clock domain as a level on this clock, asserted at the next edge.
module bnh_sync_rst (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic hold_q;
  logic out_q;

  // A pulse shorter than a clock period is held until the next edge
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= 1'b1;
    end
  end

  // Only one flop samples the assertion, so the level falls one edge ahead of a two-flop
  // synchronizer of a signal that the same reset changes. The release takes two edges. The flop
  // needs no reset, because a held reset reaches it at the next edge and the level is read only
  // as a condition of this domain's logic, never as a reset.
  always_ff @(posedge clk) begin
    out_q <= hold_q;
  end

  assign rst_out_n = out_q;

endmodule
