// Bound checker for bnh_fifo: handshakes, occupancy bounds and head stability.
module bnh_fifo_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             push,
    input logic             push_ready,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             pop_valid,
    input logic [CNT_W-1:0] count
);

  logic in_reset;
  logic push_taken;
  logic pop_taken;

  assign in_reset   = !rst_n;
  assign pop_taken  = pop && !clr;
  assign push_taken = push && !clr;

  // HANDSHAKES
  // A push into a full FIFO is allowed only while the head leaves
  assert_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) push_taken && !push_ready |-> pop_taken);

  assert_no_underflow :
  assert property (@(posedge clk) disable iff (in_reset) pop_taken |-> pop_valid);

  assert_head_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      pop_valid && !pop && !clr |=> pop_valid && $stable(
      pop_data
  ));

  // OCCUPANCY
  // A count of CNT_W bits cannot pass a depth of 2^CNT_W - 1
  if (DEPTH < (1 << CNT_W) - 1) begin : g_bound
    assert_count_bound :
    assert property (@(posedge clk) disable iff (in_reset) count <= CNT_W'(DEPTH));
  end

  assert_count_flags :
  assert property (@(posedge clk) disable iff (in_reset)
      (pop_valid == (count != '0)) && (push_ready == (count != CNT_W'(DEPTH))));

  // The sampled reset is in the antecedent, because the reset is released on a
  // clock edge and disable iff sees its new value
  assert_count_step :
  assert property (@(posedge clk) disable iff (in_reset) rst_n && !clr |=> count == $past(
      count + CNT_W'(push_taken) - CNT_W'(pop_taken)
  ));

  assert_clear :
  assert property (@(posedge clk) disable iff (in_reset) clr |=> count == '0);

  // COVERAGE
  cover_full :
  cover property (@(posedge clk) disable iff (in_reset) !push_ready);

  cover_push_pop_full :
  cover property (@(posedge clk) disable iff (in_reset) push_taken && pop_taken && !push_ready);

endmodule

`ifndef SYNTHESIS
bind bnh_fifo bnh_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clr       (clr),
    .push      (push),
    .push_ready(push_ready),
    .pop       (pop),
    .pop_data  (pop_data),
    .pop_valid (pop_valid),
    .count     (count)
);
`endif
