// Reset synchronizer: asynchronous assert, two-flop synchronous release.
module bnh_rst_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic meta_q;
  logic out_q;

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      meta_q <= 1'b0;
      out_q  <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      out_q  <= meta_q;
    end
  end

  assign rst_out_n = out_q;

endmodule
