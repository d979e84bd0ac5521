// Flop FIFO with occupancy count, synchronous clear and push and pop handshakes.
module bnh_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clr,

    // Push side: a push is taken with room, or at full with a pop in the same cycle
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             push_ready,

    // Pop side
    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             pop_valid,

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

  assign pop_valid  = (count != '0);
  assign push_ready = (count != CNT_W'(DEPTH));
  assign pop_go     = pop && pop_valid && !clr;
  assign push_go    = push && (push_ready || pop_go) && !clr;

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
  // Entries are selected by compare, so a depth that is not a power of two
  // never indexes past the array.
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push_go && (wr_ptr == PTR_W'(i))) begin
        mem[i] <= push_data;
      end
    end
  end

  always_comb begin
    pop_data = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (rd_ptr == PTR_W'(i)) begin
        pop_data = mem[i];
      end
    end
  end

endmodule
