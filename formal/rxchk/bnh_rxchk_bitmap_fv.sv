// Receive bitmap against a shadow of resolved seqs, read by a builder that retries, checked by the proof.
module bnh_rxchk_bitmap_fv
  import bnh_pkg::*;
#(
    parameter int unsigned WINDOW     = 256,
    parameter int unsigned PEND_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic             hop_valid,
    input logic             hop_skip,
    input logic             hop_room,
    input logic [SEQ_W-1:0] hop_seq,

    input logic             vop_valid,
    input logic             vop_ok,
    input logic [SEQ_W-1:0] vop_seq,

    input logic       ack_rd_en,
    input logic [7:0] ack_rd_addr
);

  localparam int unsigned RING = 2 * WINDOW;
  localparam int unsigned POS_W = $clog2(RING);
  localparam int unsigned WORDS = RING / 64;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned PEND_AW = $clog2(PEND_DEPTH);

  typedef enum logic [1:0] {
    OP_CHK = 2'd0,
    OP_SKP = 2'd1,
    OP_VER = 2'd2
  } op_e;

  // DESIGN UNDER PROOF
  logic             hres_valid;
  logic             hres_skip;
  logic             hres_accept;
  logic             hres_nospace;
  logic             ack_rd_gnt;
  logic [     63:0] ack_rd_data;
  logic [SEQ_W-1:0] base;
  logic [SEQ_W-1:0] end_seq;
  logic             busy;

  bnh_rxchk_bitmap #(
      .WINDOW    (WINDOW),
      .PEND_DEPTH(PEND_DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      // HARQ inactive: the proof covers the bitmap as without holds and late verdicts
      .harq        (1'b0),
      .hop_valid   (hop_valid),
      .hop_skip    (hop_skip),
      .hop_room    (hop_room),
      .hop_seq     (hop_seq),
      .hres_valid  (hres_valid),
      .hres_skip   (hres_skip),
      .hres_accept (hres_accept),
      .hres_nospace(hres_nospace),
      .vop_valid   (vop_valid),
      .vop_ok      (vop_ok),
      .vop_hold    (1'b0),
      .vop_seq     (vop_seq),
      .late_slot   (),
      .lop_ready   (1'b0),
      .lop_valid   (1'b0),
      .lop_seq     ('0),
      .lop_deliver (1'b0),
      .lres_valid  (),
      .lres_held   (),
      .lres_deliver(),
      .ack_rd_en   (ack_rd_en),
      .ack_rd_addr (ack_rd_addr),
      .ack_rd_gnt  (ack_rd_gnt),
      .ack_rd_data (ack_rd_data),
      .held_rd_en  (1'b0),
      .held_rd_addr('0),
      .held_rd_gnt (),
      .held_rd_data(),
      .base        (base),
      .end_seq     (end_seq),
      .held_end    (),
      .busy        (busy)
  );

  // Receive-side write, for the covers
  logic               rx_wr_en;
  logic [WORD_AW-1:0] rx_wr_word;

  assign rx_wr_en   = u_dut.ram_wr_en;
  assign rx_wr_word = u_dut.ram_wr_addr;

  // RESET
  logic init_q = 1'b0;
  logic run_p = 1'b0;
  logic clear_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b1;
    run_p  <= init_q && rst_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  // SHADOW READ AND MODIFY STEPS
  // A header check takes the step in its cycle, a verdict in a cycle without one
  logic                             sm_valid;
  op_e                              sm_kind;
  logic [     SEQ_W-1:0]            sm_seq;
  logic                             sm_ok;
  logic                             hres_chk_q;  // check whose answer is out now
  logic [     SEQ_W-1:0]            hres_seq_q;

  // PENDING FRAGMENTS
  // Fragments that the check accepted, in order, from the one whose verdict
  // is applied next; the first given of them have their verdict queued
  logic [PEND_DEPTH-1:0][SEQ_W-1:0] pf_seq;
  logic [PEND_DEPTH-1:0]            pf_ok;
  logic [   PEND_AW-1:0]            pf_head;
  logic [   PEND_AW-1:0]            pf_tail;
  logic [     PEND_AW:0]            pf_count;
  logic [     PEND_AW:0]            pf_given;
  logic                             pf_push;
  logic                             pf_in_flight;  // head verdict in the modify step
  logic [   PEND_AW-1:0]            pf_next_verdict;
  logic [   PEND_AW-1:0]            pf_next_apply;
  logic                             ver_take;

  assign pf_push = hres_valid && !hres_skip && hres_accept && !clear;
  assign pf_in_flight = sm_valid && (sm_kind == OP_VER);
  assign pf_next_verdict = pf_head + PEND_AW'(pf_in_flight) + PEND_AW'(pf_given);
  assign pf_next_apply = pf_head + PEND_AW'(pf_in_flight);
  assign ver_take = !hop_valid && (pf_given != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_valid   <= 1'b0;
      sm_kind    <= OP_CHK;
      sm_seq     <= '0;
      sm_ok      <= 1'b0;
      hres_chk_q <= 1'b0;
      hres_seq_q <= '0;
    end else begin
      sm_valid   <= (hop_valid || ver_take) && !clear;
      sm_kind    <= hop_valid ? (hop_skip ? OP_SKP : OP_CHK) : OP_VER;
      sm_seq     <= hop_valid ? hop_seq : pf_seq[pf_next_apply];
      sm_ok      <= pf_ok[pf_next_apply];
      hres_chk_q <= sm_valid && (sm_kind == OP_CHK) && !clear;
      hres_seq_q <= sm_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (vop_valid) begin
      pf_ok[pf_next_verdict] <= vop_ok;
    end
    if (pf_push) begin
      pf_seq[pf_tail] <= hres_seq_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_head  <= '0;
      pf_tail  <= '0;
      pf_count <= '0;
      pf_given <= '0;
    end else if (clear) begin
      pf_head  <= '0;
      pf_tail  <= '0;
      pf_count <= '0;
      pf_given <= '0;
    end else begin
      if (pf_push) begin
        pf_tail <= pf_tail + PEND_AW'(1);
      end
      if (pf_in_flight) begin
        pf_head <= pf_head + PEND_AW'(1);
      end
      pf_count <= pf_count + (PEND_AW + 1)'(pf_push) - (PEND_AW + 1)'(pf_in_flight);
      pf_given <= pf_given + (PEND_AW + 1)'(vop_valid) - (PEND_AW + 1)'(ver_take);
    end
  end

  // SHADOW OF THE WATCHED POSITION
  // One position of the ring of two windows, chosen freely and then held. Its
  // flag is kept as the builder must read it: resolved for a seq in the
  // window, one behind base, zero past the window. When base steps, the
  // positions from the old base + WINDOW up to the word after the new window
  // are cleared, a cycle late from the base of the last cycle.
  logic [POS_W-1:0] watch_pos;
  logic             watch_q;
  logic             watch_now;
  logic             watch_next;
  logic             watch_reset;
  logic             watch_passed;
  logic             watch_cleared;
  logic             watch_write;
  logic [SEQ_W-1:0] base_p;
  logic [SEQ_W-1:0] base_step;
  logic [POS_W-1:0] clear_len;
  logic             sm_in_window;

  always_ff @(posedge clk) begin
    watch_pos <= watch_pos;
  end

  assign watch_reset = watch_pos >= POS_W'(WINDOW + 64);
  assign base_step = base - base_p;
  assign clear_len = POS_W'({base[POS_W-1:6], 6'd0} + POS_W'(WINDOW + 64)) -
                     POS_W'(base_p[POS_W-1:0] + POS_W'(WINDOW));
  assign watch_passed = POS_W'(watch_pos - base_p[POS_W-1:0]) < POS_W'(base_step);
  assign watch_cleared = POS_W'(watch_pos - base_p[POS_W-1:0] - POS_W'(WINDOW)) < clear_len;
  assign watch_now = clear_q ? watch_reset : (watch_q && !watch_cleared);

  assign sm_in_window = SEQ_W'(sm_seq - base) < SEQ_W'(WINDOW);
  assign watch_write = !clear && sm_valid && (sm_seq[POS_W-1:0] == watch_pos) &&
                       (((sm_kind == OP_SKP) && sm_in_window) || ((sm_kind == OP_VER) && sm_ok));
  assign watch_next = watch_now || watch_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= watch_reset;
      base_p  <= '0;
    end else begin
      watch_q <= clear ? watch_reset : watch_next;
      base_p  <= clear ? '0 : base;
    end
  end

  // EXPECTED BIT
  // The watched bit as the builder must see it in the cycle of its grant, with the write of that cycle
  logic [WORD_AW-1:0] rd_word;
  logic               expect_q;
  logic               check_q;
  logic               granted_q;

  assign rd_word = ack_rd_addr[WORD_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q   <= 1'b0;
      granted_q <= 1'b0;
      expect_q  <= 1'b0;
    end else begin
      granted_q <= ack_rd_en && ack_rd_gnt && !clear;
      check_q   <= ack_rd_en && ack_rd_gnt && !clear && (rd_word == watch_pos[POS_W-1:6]);
      expect_q  <= watch_next;
    end
  end

  logic refused;

  assign refused = ack_rd_en && !ack_rd_gnt && !clear;

  // ENVIRONMENT
  logic       refused_q;
  logic [7:0] refused_addr_q;
  logic       skip_meets_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q      <= 1'b0;
      refused_addr_q <= '0;
    end else begin
      refused_q      <= refused;
      refused_addr_q <= ack_rd_addr;
    end
  end

  always_comb begin
    skip_meets_pending = (sm_valid && (sm_kind == OP_CHK) && (sm_seq == hop_seq)) ||
                         (hres_chk_q && (hres_seq_q == hop_seq));
    for (int i = 0; i < PEND_DEPTH; i++) begin
      if (((PEND_AW + 1)'(i) < pf_count) && (pf_seq[pf_head+PEND_AW'(i)] == hop_seq)) begin
        skip_meets_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end

    // A verdict belongs to the oldest accepted fragment that has none yet
    if (vop_valid) begin
      assume (!clear);
      assume ((pf_given + (PEND_AW + 1)'(pf_in_flight)) < pf_count);
      assume (vop_seq == pf_seq[pf_next_verdict]);
    end

    // A fragment and its SKIP are never both in flight: the SKIP is sent a
    // burst after the fragment expired, long after its verdict
    if (hop_valid && hop_skip) begin
      assume (!skip_meets_pending);
    end

    // The builder asks again for a refused word, except across a link-up or link-down
    assume (ack_rd_addr < 8'(WORDS));
    if (refused_q && !clear) begin
      assume (ack_rd_en && (ack_rd_addr == refused_addr_q));
    end
  end

  // PROPERTIES
  always_comb begin
    if (run_p) begin
      // A granted read returns the watched bit in the next cycle, the write of its cycle included
`ifdef WORD_CHECK
      if (check_q) begin
        assert (ack_rd_data[watch_pos[5:0]] == expect_q);
      end
`endif

      // A read is granted in the first cycle without a header check, a queued
      // verdict or a base step for the port
      if (ack_rd_en && !hop_valid && (pf_given == '0) && !u_dut.base_req) begin
        assert (ack_rd_gnt);
      end

      // base steps only past resolved seqs, and never by more than a window
      if (!clear_q) begin
        assert (base_step <= SEQ_W'(WINDOW));
        assert (!watch_passed || watch_q);
      end
    end
  end

`ifdef COVER
  always_comb begin
    if (run_p) begin
      read_refused : cover (refused);
      read_refused_while_written : cover (refused && rx_wr_en && (rx_wr_word == rd_word));
      read_forwarded : cover (granted_q && u_dut.ack_byp_q);
      read_behind_base : cover (check_q && expect_q && !u_dut.ack_live_q && !u_dut.ack_byp_q);
      read_after_base_step :
      cover (check_q && expect_q && (base[5:0] != '0) && (watch_pos[5:0] < base[5:0]));
    end
  end
`endif

endmodule
