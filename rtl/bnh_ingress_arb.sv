// Round-robin arbiter that holds its choice until the presented request is accepted.
module bnh_ingress_arb
  import bnh_pkg::*;
#(
    parameter int unsigned N = NUM_CLASSES_MAX
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] req,
    input  logic                 accept,
    output logic                 valid,
    output logic [$clog2(N)-1:0] sel,
    output logic [        N-1:0] pres
);

  localparam int unsigned SEL_W = $clog2(N);

  logic [SEL_W-1:0] last_q;
  logic [SEL_W-1:0] sel_q;
  logic             lock_q;
  logic [SEL_W-1:0] rr_pick;
  logic             rr_found;
  logic [SEL_W-1:0] idx;

  // ROUND ROBIN AFTER LAST GRANT
  always_comb begin
    rr_pick  = last_q;
    rr_found = 1'b0;
    for (int k = 1; k <= N; k++) begin
      idx = SEL_W'(32'(last_q) + k);
      if (!rr_found && req[idx]) begin
        rr_pick  = idx;
        rr_found = 1'b1;
      end
    end
  end

  // Requesters keep a presented request high until it is accepted
  assign sel   = lock_q ? sel_q : rr_pick;
  assign valid = req[sel];

  always_comb begin
    pres = '0;
    pres[sel] = valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
      sel_q  <= '0;
      lock_q <= 1'b0;
    end else begin
      lock_q <= valid && !accept;
      sel_q  <= sel;
      if (valid && accept) begin
        last_q <= sel;
      end
    end
  end

endmodule
