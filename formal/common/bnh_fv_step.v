// Register on the proof's global step, for history across clock domains.
module bnh_fv_step (
    input      [31:0] d,
    output reg [31:0] q
);

  initial q = 32'h0;

  always @($global_clock) q <= d;

endmodule
