// Records the offers of each new-fragment scheduler to its planner for the tests.
module tb_sched_probe
  import bnh_pkg::*;
  import bnh_tb_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      new_valid,
    input new_frag_t new_frag,
    input logic      new_take,
    input logic      linkup
);

  // Side from the instance path: tb_top.u_a or tb_top.u_b
  int side = -1;

  initial begin
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 4 <= path.len(); i++) begin
      if (path.substr(i, i + 3) == "u_a.") side = SIDE_A;
      if (path.substr(i, i + 3) == "u_b.") side = SIDE_B;
    end
    if (side < 0) $fatal(1, "tb_sched_probe: no side in %s", path);
  end

  always @(posedge clk) begin
    if (side >= 0) begin
      if (!rst_n) begin
        bnh_offers::cls[side]    = -1;
        bnh_offers::waited[side] = 0;
      end else begin
        if (new_valid && linkup) bnh_offers::at_linkup[side][new_frag.cls]++;
        if (new_valid && !new_take) bnh_offers::waited[side]++;
        else bnh_offers::waited[side] = 0;
        bnh_offers::cls[side] = new_valid && !new_take ? int'(new_frag.cls) : -1;
      end
    end
  end

endmodule

bind bnh_ingress_sched tb_sched_probe u_offer_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .new_valid(new_valid),
    .new_frag (new_frag),
    .new_take (new_take),
    .linkup   (linkup)
);
