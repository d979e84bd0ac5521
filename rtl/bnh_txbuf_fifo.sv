// Small flop FIFO with occupancy count and synchronous clear.
module bnh_txbuf_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] head,
    output logic             not_empty,
    output logic [CNT_W-1:0] count
);

  logic [WIDTH-1:0] mem     [DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             push_go;
  logic             pop_go;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign push_go   = push && !clr;
  assign pop_go    = pop && not_empty && !clr;
  assign not_empty = (count != '0);
  assign head      = mem[rd_ptr];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (clr) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push_go) begin
        wr_ptr <= ptr_next(wr_ptr);
      end
      if (pop_go) begin
        rd_ptr <= ptr_next(rd_ptr);
      end
      if (push_go != pop_go) begin
        count <= push_go ? count + CNT_W'(1) : count - CNT_W'(1);
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_go) begin
      mem[wr_ptr] <= push_data;
    end
  end

endmodule
