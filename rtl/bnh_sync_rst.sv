// Reset of another clock domain, asserted and released on this clock.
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

  // The output is the only sampling flop on assertion, so it changes one edge ahead of a
  // two-flop data synchronizer of a signal that the same reset clears. The bridge relies on that
  // order. The flop needs no reset of its own, because a held reset reaches it on the next edge.
  always_ff @(posedge clk) begin
    out_q <= hold_q;
  end

  assign rst_out_n = out_q;

endmodule
