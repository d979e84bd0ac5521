// ACK builder's bitmap reads against a receive side that grants at random, checked by the proof.
module bnh_ack_build_read_fv
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW      = 256,
    parameter int unsigned NUM_CLASSES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic start,

    input logic [          SEQ_W-1:0]                base,
    input logic [          SEQ_W-1:0]                end_seq,
    input logic [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] freed,
    input logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] caps,

    input logic        bm_rd_gnt,
    input logic [63:0] bm_rd_data,

    input logic       sec_rd_en,
    input logic [4:0] sec_rd_addr
);

  // DESIGN UNDER PROOF
  logic              bm_rd_en;
  logic [       7:0] bm_rd_addr;
  logic              sec_valid;
  logic [      15:0] sec_len;
  logic [BEAT_W-1:0] sec_rd_data;
  logic              built;

  bnh_ack_build #(
      .WINDOW     (WINDOW),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_build (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (restart),
      .start      (start),
      .base       (base),
      .end_seq    (end_seq),
      .freed      (freed),
      .caps       (caps),
      .bm_rd_en   (bm_rd_en),
      .bm_rd_addr (bm_rd_addr),
      .bm_rd_gnt  (bm_rd_gnt),
      .bm_rd_data (bm_rd_data),
      .sec_valid  (sec_valid),
      .sec_len    (sec_len),
      .sec_rd_en  (sec_rd_en),
      .sec_rd_addr(sec_rd_addr),
      .sec_rd_data(sec_rd_data),
      .built      (built)
  );

  // RESET AND HISTORY
  logic       init_q = 1'b0;
  logic       run_p = 1'b0;
  logic       refused_q;
  logic [7:0] refused_addr_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b1;
    run_p  <= init_q && rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q      <= 1'b0;
      refused_addr_q <= '0;
    end else begin
      refused_q      <= bm_rd_en && !bm_rd_gnt && !restart;
      refused_addr_q <= bm_rd_addr;
    end
  end

  // ENVIRONMENT
  // The receive check keeps base and end within a window of each other
  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (SEQ_W'(end_seq - base) <= SEQ_W'(WINDOW));
  end

  // PROPERTIES
  always_comb begin
    if (run_p) begin
      // A refused read is asked again, for the same word, in the next cycle
      if (refused_q) begin
        assert (bm_rd_en && (bm_rd_addr == refused_addr_q));
      end
    end
  end

`ifdef COVER
  always_comb begin
    if (run_p) begin
      builder_read_again : cover (refused_q && bm_rd_gnt);
    end
  end
`endif

endmodule
