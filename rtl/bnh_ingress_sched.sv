// Picks the next new fragment for the planner: class 0 first, deficit round robin among the rest.
module bnh_ingress_sched
  import bnh_pkg::*;
#(
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLASSES_MAX-1:0][15:0] drr_quantum,

    input logic       [NUM_CLASSES_MAX-1:0] head_valid,
    input frag_desc_t [NUM_CLASSES_MAX-1:0] head,
    input logic       [NUM_CLASSES_MAX-1:0] head_expired,
    input logic       [NUM_CLASSES_MAX-1:0] head_busy,
    input logic       [NUM_CLASSES_MAX-1:0] class_ok,

    output logic      new_valid,
    output new_frag_t new_frag,
    input  logic      new_take,

    input logic               linkup,
    input logic               drop_event,
    input logic [CLASS_W-1:0] drop_cls,

    output logic               take_pop,
    output logic [CLASS_W-1:0] take_cls
);

  localparam int unsigned DEF_W = 17;  // quantum plus one fragment

  logic                                       new_valid_q;
  new_frag_t                                  new_q;
  logic      [NUM_CLASSES_MAX-1:0]            brk_q;
  logic      [        CLASS_W-1:0]            ptr_q;  // DRR class, 1 to 3
  logic                                       added_q;  // quantum added on this visit
  logic      [NUM_CLASSES_MAX-1:0][DEF_W-1:0] def_q;
  logic                                       waited_q;  // busy head waited for in this request
  logic      [          DEF_W-1:0]            refund;
  logic                                       withdraw;

  logic      [NUM_CLASSES_MAX-1:0]            cand;
  logic      [        CLASS_W-1:0]            ptr_after;
  logic      [        CLASS_W-1:0]            ptr_later;
  logic      [        CLASS_W-1:0]            ptr_next;
  logic      [NUM_CLASSES_MAX-1:0]            passed;  // DRR classes skipped on the move
  logic      [NUM_CLASSES_MAX-1:0][  DEF_W:0] eff_sum;
  logic      [NUM_CLASSES_MAX-1:0][DEF_W-1:0] eff;
  logic      [NUM_CLASSES_MAX-1:0][  DEF_W:0] rest;
  logic      [NUM_CLASSES_MAX-1:0]            fits;
  logic                                       hold;
  logic                                       serve;
  logic                                       visit_end;
  logic                                       pick;
  logic      [        CLASS_W-1:0]            pick_cls;

  // Break flag of the offered class, steady while it is offered
  always_comb begin
    new_frag     = new_q;
    new_frag.brk = brk_q[new_q.cls];
  end

  assign new_valid = new_valid_q;
  assign take_pop  = new_valid_q && new_take;
  assign take_cls  = new_q.cls;

  // The peer's capacities are reloaded at link-up, so an offer still held there
  // is withdrawn and picked again against them. The planner takes nothing in
  // that cycle. The DRR class charged for the offer gets the payload back and
  // keeps its visit.
  assign withdraw  = new_valid_q && linkup;
  assign refund    = def_q[new_q.cls] + DEF_W'(new_q.len_m1) + DEF_W'(1);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      cand[c] = (c < NUM_CLASSES) && head_valid[c] && class_ok[c] && !head_expired[c] && !head_busy[c];
    end

    // Deficit of every DRR class as its visit would see it, so that a move and
    // its pick fall in one cycle. The quantum is added once per visit and the
    // sum saturates.
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      eff_sum[c] = {1'b0, def_q[c]} + (DEF_W + 1)'(drr_quantum[c]);
      if (added_q && (ptr_q == CLASS_W'(c))) begin
        eff[c] = def_q[c];
      end else begin
        eff[c] = eff_sum[c][DEF_W] ? '1 : eff_sum[c][DEF_W-1:0];
      end
      // Deficit minus the payload length, len_m1 plus one
      rest[c] = {1'b0, eff[c]} + ~(DEF_W + 1)'(head[c].len_m1);
      fits[c] = !rest[c][DEF_W];
    end

    // The visit moves straight to the next DRR class with a candidate, or
    // starts again on the visited class when it is the only one
    ptr_after = (ptr_q == CLASS_W'(NUM_CLASSES_MAX - 1)) ? CLASS_W'(1) : ptr_q + CLASS_W'(1);
    ptr_later = (ptr_after == CLASS_W'(NUM_CLASSES_MAX - 1)) ? CLASS_W'(1) : ptr_after + CLASS_W'(1);
    passed = '0;
    if (cand[ptr_after]) begin
      ptr_next = ptr_after;
    end else if (cand[ptr_later]) begin
      ptr_next = ptr_later;
      passed[ptr_after] = 1'b1;
    end else begin
      ptr_next = ptr_q;
      passed[ptr_after] = 1'b1;
      passed[ptr_later] = 1'b1;
    end

    // A head is busy for a cycle after a pop, so a busy class 0 or visited
    // class is waited for once per request. A run of expired heads keeps a
    // class busy for longer, and the visit then passes it by.
    hold = !new_valid_q && !cand[0] && (cand != '0) && !waited_q &&
        ((head_busy[0] && class_ok[0]) || head_busy[ptr_q]);

    // The planner drops every class for a cycle after each take, so the visit
    // moves on only while some class is allowed; else DRR would turn into
    // plain round robin
    serve = !new_valid_q && !cand[0] && !hold && cand[ptr_q] && fits[ptr_q];
    visit_end = !new_valid_q && !cand[0] && !hold && (cand != '0) && !serve;

    // A move picks the new class at once when its fresh deficit covers the head
    pick = !new_valid_q && (cand[0] || serve ||
                            (visit_end && (ptr_next != ptr_q) && fits[ptr_next]));
    if (cand[0]) begin
      pick_cls = '0;
    end else if (serve) begin
      pick_cls = ptr_q;
    end else begin
      pick_cls = ptr_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_valid_q <= 1'b0;
      new_q       <= '0;
      ptr_q       <= CLASS_W'(1);
      added_q     <= 1'b0;
      def_q       <= '0;
      waited_q    <= 1'b0;
    end else begin
      if (pick) begin
        new_valid_q     <= 1'b1;
        new_q.handle    <= head[pick_cls].first_blk;
        new_q.cls       <= pick_cls;
        new_q.len_m1    <= head[pick_cls].len_m1;
        new_q.nblk      <= head[pick_cls].nblk;
        new_q.ffo_valid <= head[pick_cls].ffo_valid;
        new_q.ffo       <= head[pick_cls].ffo;
      end else if (take_pop || withdraw) begin
        new_valid_q <= 1'b0;
      end

      if (hold) begin
        waited_q <= 1'b1;
      end else if (pick || new_valid_q || (cand == '0)) begin
        waited_q <= 1'b0;
      end

      // DRR visit: serve while the deficit covers the head, then move on
      if (withdraw && (new_q.cls != '0)) begin
        def_q[new_q.cls] <= refund;
      end else if (serve) begin
        def_q[ptr_q] <= rest[ptr_q][DEF_W-1:0];
        added_q      <= 1'b1;
      end else if (visit_end) begin
        // A class left unserved (no head, or not allowed) keeps no deficit, so
        // a class blocked after each pick cannot save up rounds
        for (int c = 1; c < NUM_CLASSES_MAX; c++) begin
          if (passed[c]) begin
            def_q[c] <= '0;
          end
        end
        if (cand[ptr_q]) begin
          def_q[ptr_q] <= eff[ptr_q];
        end else begin
          def_q[ptr_q] <= '0;
        end
        if (ptr_next == ptr_q) begin
          added_q <= 1'b0;
        end else begin
          // The new visit has its quantum now, and a head longer than the
          // deficit ends it on the next cycle
          ptr_q   <= ptr_next;
          added_q <= 1'b1;
          if (fits[ptr_next]) begin
            def_q[ptr_next] <= rest[ptr_next][DEF_W-1:0];
          end else begin
            def_q[ptr_next] <= eff[ptr_next];
          end
        end
      end
    end
  end

  // BREAK FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      brk_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        if (linkup || (drop_event && (drop_cls == CLASS_W'(c)))) begin
          brk_q[c] <= 1'b1;
        end else if (take_pop && (new_q.cls == CLASS_W'(c))) begin
          brk_q[c] <= 1'b0;
        end
      end
    end
  end

endmodule
