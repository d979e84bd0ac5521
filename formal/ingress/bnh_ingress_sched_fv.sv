// New-fragment scheduler under free heads and a planner that takes within a bound.
module bnh_ingress_sched_fv
  import bnh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLASSES_MAX-1:0][15:0] drr_quantum,
    input logic [NUM_CLASSES_MAX-1:0] head_valid,
    input frag_desc_t [NUM_CLASSES_MAX-1:0] head,
    input logic [NUM_CLASSES_MAX-1:0] head_expired,
    input logic [NUM_CLASSES_MAX-1:0] head_busy,
    input logic [NUM_CLASSES_MAX-1:0] class_ok,
    input logic new_take,
    input logic linkup,
    input logic drop_event,
    input logic [CLASS_W-1:0] drop_cls,

    // Watched class choice
    input logic               any_watch,
    input logic [CLASS_W-1:0] any_watch_cls
);

  localparam int unsigned NC = NUM_CLASSES_MAX;
  localparam int unsigned QUANTUM_MAX = 2;  // bytes, scaled down with the lengths
  localparam int unsigned LEN_MAX = 2;
  localparam int unsigned TAKE_MAX = 1;  // cycles the planner may leave an offer
  localparam int unsigned BUSY_MAX = 2;  // cycles a head stays busy after its pop
  localparam int unsigned VISITS_MAX = 1;  // arrivals at the watched class before the one that picks it
  localparam int unsigned STEP_MAX = 4;  // cycles between picks or pointer moves
  localparam int unsigned AGE_W = 4;

  // DESIGN UNDER PROOF
  logic                    new_valid;
  new_frag_t               new_frag;
  logic                    take_pop;
  logic      [CLASS_W-1:0] take_cls;

  bnh_ingress_sched #(
      .NUM_CLASSES(NC)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .drr_quantum (drr_quantum),
      .head_valid  (head_valid),
      .head        (head),
      .head_expired(head_expired),
      .head_busy   (head_busy),
      .class_ok    (class_ok),
      .new_valid   (new_valid),
      .new_frag    (new_frag),
      .new_take    (new_take),
      .linkup      (linkup),
      .drop_event  (drop_event),
      .drop_cls    (drop_cls),
      .take_pop    (take_pop),
      .take_cls    (take_cls)
  );

  // HISTORY
  logic                      init_q = 1'b0;
  logic                      run_p = 1'b0;  // previous cycle out of reset
  logic                      new_valid_p;
  logic       [NC-1:0]       allowed;
  logic       [NC-1:0]       allowed_p;
  frag_desc_t [NC-1:0]       head_p;
  logic       [NC-1:0][15:0] quantum_p;
  logic       [NC-1:0][ 2:0] busy_age;
  logic       [   2:0]       offer_age;
  logic                      linkup_p;
  logic                      take_p;
  new_frag_t                 new_frag_p;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      allowed[c] = head_valid[c] && class_ok[c] && !head_expired[c] && !head_busy[c];
    end
  end

  always_ff @(posedge clk) begin
    init_q      <= 1'b1;
    run_p       <= init_q && rst_n;
    new_valid_p <= new_valid;
    allowed_p   <= allowed;
    head_p      <= head;
    quantum_p   <= drr_quantum;
    linkup_p    <= linkup;
    take_p      <= take_pop;
    new_frag_p  <= new_frag;
  end

  // Deficit a DRR pick was charged from, and the pointer and quantum flag of its visit
  logic [16:0] charged_def_q;
  logic [CLASS_W-1:0] charged_ptr_q;

  always_ff @(posedge clk) begin
    if (u_sched.pick) begin
      charged_def_q <= u_sched.eff[u_sched.pick_cls];
      charged_ptr_q <= u_sched.pick_cls;
    end
  end

  // Cycles since each class's last pop, and since the offer was made
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_age  <= '1;
      offer_age <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        if (take_pop && (take_cls == CLASS_W'(c))) begin
          busy_age[c] <= '0;
        end else if (busy_age[c] != '1) begin
          busy_age[c] <= busy_age[c] + 3'd1;
        end
      end
      if (!new_valid || take_pop) begin
        offer_age <= '0;
      end else if (offer_age != '1) begin
        offer_age <= offer_age + 3'd1;
      end
    end
  end

  // Watched class: stays allowed with a fixed head until it is picked
  logic               watch_q;
  logic [CLASS_W-1:0] watch_cls_q;
  logic [        2:0] watch_visits;  // arrivals of the DRR pointer at the watched class
  logic [  AGE_W-1:0] step_age;  // cycles without a pick or a pointer move
  logic [CLASS_W-1:0] ptr_p;
  logic               watch_pick;

  assign watch_pick = watch_q && new_valid && !new_valid_p && (new_frag.cls == watch_cls_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q      <= 1'b0;
      watch_cls_q  <= '0;
      watch_visits <= '0;
      step_age     <= '0;
      ptr_p        <= CLASS_W'(1);
    end else begin
      ptr_p <= u_sched.ptr_q;
      if (!watch_q) begin
        if (any_watch && (any_watch_cls != '0) && allowed[any_watch_cls]) begin
          watch_q      <= 1'b1;
          watch_cls_q  <= any_watch_cls;
          watch_visits <= '0;
          step_age     <= '0;
        end
      end else if (watch_pick) begin
        watch_q <= 1'b0;
      end else begin
        if ((u_sched.ptr_q != ptr_p) && (u_sched.ptr_q == watch_cls_q) && (watch_visits != '1)) begin
          watch_visits <= watch_visits + 3'd1;
        end
        if ((u_sched.ptr_q != ptr_p) || (new_valid && !new_valid_p)) begin
          step_age <= '0;
        end else if (step_age != '1) begin
          step_age <= step_age + AGE_W'(1);
        end
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (run_p) begin
      assume (drr_quantum == quantum_p);
    end
    for (int c = 0; c < NC; c++) begin
      assume (drr_quantum[c] >= 16'd1 && drr_quantum[c] <= 16'(QUANTUM_MAX));
      assume (head[c].len_m1 < LEN_W'(LEN_MAX));
      assume (!head_busy[c] || (busy_age[c] < 3'(BUSY_MAX)));
`ifdef LIVE
      // A DRR class leaves its visit only by running empty or out of deficit
      if ((c != 0) && head_valid[c]) begin
        assume (class_ok[c] && !head_expired[c]);
      end
`endif
    end
    assume (!new_valid || new_take || (offer_age < 3'(TAKE_MAX)));
    // The planner takes nothing at a link-up, and the queue drops no head of the offered class
    assume (!(linkup && new_take));
    assume (!(drop_event && new_valid && (drop_cls == new_frag.cls)));
    if (watch_q && !watch_pick) begin
      assume (allowed[watch_cls_q]);
      assume (!allowed[0] && !head_busy[0]);
      assume (head[watch_cls_q] == head_p[watch_cls_q]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (run_p) begin
      // An offer is made the cycle after the scheduler went idle with class 0 allowed, and it is class 0
      if (!new_valid_p && allowed_p[0]) begin
        assert (new_valid && (new_frag.cls == '0) && (new_frag.handle == head_p[0].first_blk));
      end

      // Only an allowed head is offered, and never past an allowed class 0
      if (new_valid && !new_valid_p) begin
        assert (allowed_p[new_frag.cls]);
        assert ((new_frag.cls == '0) || !allowed_p[0]);
        assert (new_frag.len_m1 == head_p[new_frag.cls].len_m1);
      end

      // An offer is held unchanged until it is taken or a link-up withdraws it
      if (new_valid_p && !take_p && !linkup_p) begin
        assert (new_valid && (new_frag == new_frag_p));
      end
      if (new_valid_p && linkup_p) begin
        assert (!new_valid);
      end

      // A withdrawn DRR offer gives its class back the deficit it was charged from
      if (new_valid_p && linkup_p && (new_frag_p.cls != '0)) begin
        assert (u_sched.def_q[new_frag_p.cls] == charged_def_q);
        assert ((u_sched.ptr_q == new_frag_p.cls) && (charged_ptr_q == new_frag_p.cls) && u_sched.added_q);
      end

`ifdef LIVE
      // A DRR deficit stays below one quantum plus one fragment
      for (int c = 1; c < NC; c++) begin
        assert (u_sched.def_q[c] < 17'(QUANTUM_MAX + LEN_MAX));
      end

      // A DRR class that stays allowed is picked within a few visits, and the
      // scheduler picks or moves on at least every few cycles meanwhile
      assert (!watch_q || (watch_visits <= 3'(VISITS_MAX)));
      assert (!watch_q || (step_age <= AGE_W'(STEP_MAX)));
`endif
    end
  end

`ifdef COVER
  always_comb begin
    cover (init_q && watch_pick && (watch_visits == 3'(VISITS_MAX)));
    cover (init_q && watch_q && (step_age == AGE_W'(STEP_MAX)));
    cover (init_q && new_valid && !new_valid_p && (new_frag.cls == 2'd3));
  end
`endif

endmodule
