// Burst planner: retransmissions, SKIPs and new fragments under credit, window and burst_max.
module bnh_burst_plan
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    // Every unit gets the whole register struct
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Exchange
    input logic                                           linkup,
    input logic                                           linkdown,
    input logic                                           caps_load,
    input logic                                           freed_load,
    input logic                                           req_load,
    input fec_mode_e                                      req_mode_in,
    input logic      [   FRAG_UNITS_W-1:0]                req_frag_in,
    input logic      [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] peer_caps,
    input logic      [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] peer_freed,
    input logic                                           plan_start,
    input logic                                           plan_frags,
    input logic                                           plan_prepare,
    input logic      [      ACK_LEN_W-1:0]                ack_len,
    input logic      [               15:0]                req_len,       // zero unless sent

    // HARQ entries to serve
    input  logic                harq,
    input  logic                ir_count_valid,
    input  logic [IR_CNT_W-1:0] ir_count,
    output logic                ir_decide,       // the IR count is decided this cycle
    output logic                ir_take,
    output logic [IR_CNT_W-1:0] ir_take_count,

    // Ingress
    input  logic      [NUM_CLASSES_MAX-1:0]                  ing_head_valid,
    input  logic      [NUM_CLASSES_MAX-1:0][FRAG_BLKS_W-1:0] ing_head_nblk,
    output logic      [NUM_CLASSES_MAX-1:0]                  ing_class_ok,
    input  logic                                             ing_new_valid,
    input  new_frag_t                                        ing_new,
    output logic                                             ing_new_take,
    output logic                                             ing_flush,
    output logic      [   FRAG_UNITS_W-1:0]                  ing_frag_units_m1,

    // Transmit store
    output logic                  buf_bind_valid,
    output bind_t                 buf_bind,
    input  logic                  buf_rtx_valid,
    input  logic                  buf_rtx_idle,
    input  logic                  buf_scan_start,
    input  rtx_frag_t             buf_rtx,
    output logic                  buf_rtx_take,
    output logic                  buf_burst_start,
    output logic                  buf_fetch_valid,
    output fetch_t                buf_fetch,
    input  logic                  buf_fetch_ready,
    input  logic      [SEQ_W-1:0] buf_oldest_seq,
    input  logic                  buf_drain,
    output logic      [SEQ_W-1:0] buf_next_seq,

    // Slots to the assembler
    output logic      slot_valid,
    output frag_hdr_t slot_hdr,
    input  logic      slot_ready,
    output logic      has_slot,
    output logic      slots_open,  // slots of the burst still being taken
    output fec_mode_e data_mode,
    output logic      mode_change, // data_mode moved by an accepted peer request

    // Counter events
    output logic cnt_frag_sent,
    output logic cnt_frag_resent,
    output logic cnt_skip_sent
);

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned IDLE_FIRST_CYCLES = 64;  // without a candidate before the first slot
  localparam int unsigned IDLE_NEXT_CYCLES = 8;  // and after it
  localparam int unsigned IDLE_W = $clog2(IDLE_FIRST_CYCLES + 1);
  localparam logic [IDLE_W-1:0] IDLE_FIRST = IDLE_W'(IDLE_FIRST_CYCLES);
  localparam logic [IDLE_W-1:0] IDLE_NEXT = IDLE_W'(IDLE_NEXT_CYCLES);
  localparam int unsigned BLOCK_LOG = $clog2(BLOCK_BYTES);
  localparam logic [SLOT_BYTES_W-1:0] SKIP_SLOT_BYTES = SLOT_BYTES_W'(SLOT_MIN_BYTES);
  localparam logic [SLOT_BYTES_W-1:0] SLOT_OVERHEAD = SLOT_BYTES_W'(CODE_BLOCK_BYTES + CRC32_BYTES);
  localparam int unsigned ACK_WAIT_CYCLES = 1024;  // from an accepted ACK to its scan
  localparam int unsigned ACK_WAIT_W = $clog2(ACK_WAIT_CYCLES);
  localparam logic [ACK_WAIT_W-1:0] ACK_WAIT_MAX = '1;

  typedef enum logic [1:0] {
    P_IDLE = 2'd0,
    P_TAKE = 2'd1,
    P_END  = 2'd2,
    P_IR   = 2'd3
  } plan_state_e;

  // STATE
  plan_state_e state_q;
  logic [BYTE_CNT_W-1:0] room_q;  // region bytes left for slots
  logic [IDLE_W-1:0] idle_q;
  logic cool_q;  // one cycle after a take
  logic [SLOT_BYTES_W-1:0] taken_bytes_q;  // leaves room_q in the cool cycle
  logic has_slot_q;
  logic prep_q;  // fragments closed for the answer that only waits for the turnaround
  logic [SEQ_W-1:0] next_seq_q;
  logic [NUM_CLASSES_MAX-1:0][SEQ_W-1:0] class_next_q;
  logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] reserved_q;
  logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] freed_q;
  logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] caps_q;
  logic [NUM_CLASSES_MAX-1:0][CREDIT_W:0] headroom_q;  // capacity minus blocks held
  logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] freed_step;  // peer count minus the one held
  logic window_ok_q;
  logic ack_wait_q;  // accepted peer ACK whose scan has not started
  logic [ACK_WAIT_W-1:0] ack_wait_age_q;
  fec_mode_e req_mode_q;
  logic [FRAG_UNITS_W-1:0] req_frag_q;
  logic flush_q;  // burst start shown to ingress and the store

  // Copies of the offers and settings, one cycle old
  logic [NUM_CLASSES_MAX-1:0] head_valid_q;
  logic [NUM_CLASSES_MAX-1:0][FRAG_BLKS_W-1:0] head_nblk_q;
  logic new_valid_q;
  new_frag_t new_q;
  logic rtx_valid_q;
  logic rtx_idle_q;
  logic rtx_gone_q;  // the candidate copied was withdrawn in that cycle
  // Retransmissions need no credit, so the block count is not read
  /* verilator lint_off UNUSEDSIGNAL */
  rtx_frag_t rtx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ir_count_valid_q;
  logic [IR_CNT_W-1:0] ir_count_q;
  logic fec_adaptive_q;
  fec_mode_e fec_fixed_q;
  fec_mode_e fec_initial_q;
  logic [FRAG_UNITS_W-1:0] frag_units_q;

  // Slot queue
  logic queue_push;
  logic queue_room;
  logic queue_pop;
  // The full flag is enough here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH + 1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  frag_hdr_t push_hdr;

  // Fetch register
  logic fetch_valid_q;
  fetch_t fetch_q;

  // EDGE REGISTERS
  // Takes and class checks use copies of the offers from the cycle before, so
  // that no output follows an input in the same cycle. Every offer is held
  // until taken, and the cool cycle after a take skips the stale copy of the
  // offer just taken. A candidate withdrawn by a scan or a burst start is not
  // taken from its copy. The HARQ sender changes its count only when a
  // request is judged, and its count is not valid in that cycle, so a valid
  // copy is the count of the take. A write of the FEC or fragment settings
  // takes effect here one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q     <= '0;
      new_valid_q      <= 1'b0;
      rtx_valid_q      <= 1'b0;
      rtx_idle_q       <= 1'b0;
      rtx_gone_q       <= 1'b0;
      ir_count_valid_q <= 1'b0;
    end else begin
      head_valid_q     <= ing_head_valid;
      new_valid_q      <= ing_new_valid;
      rtx_valid_q      <= buf_rtx_valid;
      rtx_idle_q       <= buf_rtx_idle;
      rtx_gone_q       <= buf_scan_start || flush_q;
      ir_count_valid_q <= ir_count_valid;
    end
  end

  always_ff @(posedge clk) begin
    head_nblk_q    <= ing_head_nblk;
    new_q          <= ing_new;
    rtx_q          <= buf_rtx;
    ir_count_q     <= ir_count;
    fec_adaptive_q <= cfg.fec_adaptive;
    fec_fixed_q    <= cfg.fec_fixed;
    fec_initial_q  <= cfg.fec_initial;
    frag_units_q   <= cfg.frag_units_m1;
  end

  // CANDIDATES
  logic can_take;
  logic [SLOT_BYTES_W-1:0] rtx_bytes;
  logic rtx_fits;
  logic [SLOT_BYTES_W-1:0] new_bytes;
  logic take_rtx;
  logic take_new;
  logic idle_out;
  logic [IDLE_W-1:0] idle_limit;
  logic [NUM_CLASSES_MAX-1:0] class_ok;
  logic [BYTE_CNT_W-1:0] room_start;
  logic [BYTE_CNT_W-1:0] room_used;
  logic [SEQ_W-1:0] window_span;
  logic prep_start;
  logic prep_idle;

  // Nothing is taken while the store restarts its walk at the burst start
  assign can_take = (state_q == P_TAKE) && !cool_q && !fetch_valid_q && !ack_wait_q && queue_room &&
      !flush_q;

  assign rtx_bytes = rtx_q.expired ? SKIP_SLOT_BYTES : slot_bytes(rtx_q.len_m1);
  assign rtx_fits = (BYTE_CNT_W'(rtx_bytes) <= room_q);
  assign new_bytes = slot_bytes(new_q.len_m1);

  // Class check against registered headroom and room; a take is followed by
  // one idle cycle so that both have caught up before the next check. A head
  // that the copy does not show yet may be up to the largest fragment, so
  // that ingress can offer a reloaded head as soon as it is there.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      logic [FRAG_BLKS_W-1:0] nblk_bound;
      logic [ BYTE_CNT_W-1:0] slot_bound;
      nblk_bound = head_valid_q[c] ? head_nblk_q[c] : FRAG_BLKS_W'(FRAG_BLKS_MAX);
      slot_bound = BYTE_CNT_W'({nblk_bound, BLOCK_LOG'(0)}) + BYTE_CNT_W'(SLOT_OVERHEAD);
      class_ok[c] = (c < NUM_CLASSES) && can_take && window_ok_q &&
          !headroom_q[c][CREDIT_W] && ((CREDIT_W + 1)'(nblk_bound) <= headroom_q[c]) &&
          (slot_bound <= room_q);
    end
  end

  // Freed counts run modulo 2^CREDIT_W and never move back within an epoch
  always_comb begin
    for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
      freed_step[c] = peer_freed[c] - freed_q[c];
    end
  end

  assign take_rtx = can_take && rtx_valid_q && !rtx_gone_q && rtx_fits;
  // New fragments wait until the retransmission walk has offered everything
  assign take_new = can_take && !rtx_valid_q && rtx_idle_q && new_valid_q && class_ok[new_q.cls];
  assign idle_limit = has_slot_q ? IDLE_NEXT : IDLE_FIRST;

  // Open fragments are closed once only the turnaround holds the answer back.
  // Until the answer is decided the wait for the first slot counts only cycles
  // without any candidate, and nothing is taken. The scheduler offers nothing
  // while no class is allowed, so the queue heads are read instead. The last
  // IDLE_NEXT cycles of the wait are left for after the decision, which covers
  // the scheduler's answer to the first allowed cycle.
  assign prep_start = (state_q == P_IDLE) && !prep_q && ((plan_start && plan_frags) || plan_prepare);
  assign prep_idle = !ack_wait_q && buf_rtx_idle && !buf_rtx_valid &&
      (ing_head_valid[NUM_CLASSES-1:0] == '0) && (idle_q < IDLE_FIRST - IDLE_NEXT);
  assign idle_out   = (state_q == P_TAKE) && !take_rtx && !take_new &&
      ((can_take && rtx_valid_q && !rtx_gone_q && !rtx_fits) || (idle_q >= idle_limit));

  // The END header is reserved with the ACK and request sections. A request
  // is at most the largest slot, so with any allowed BURST_MAX the three fit
  // and the IR entries and fragments share what is left.
  assign room_used = BYTE_CNT_W'(ack_len) + BYTE_CNT_W'(req_len) + BYTE_CNT_W'(CODE_BLOCK_BYTES);
  assign room_start = (room_used >= cfg.burst_max) ? '0 : (cfg.burst_max - room_used);
  assign window_span = next_seq_q - buf_oldest_seq;

  // SLOT HEADERS
  always_comb begin
    push_hdr = '0;
    if (take_rtx) begin
      push_hdr.ftype     = rtx_q.expired ? FRAG_SKIP : FRAG_DATA;
      push_hdr.cls       = rtx_q.cls;
      push_hdr.seq       = rtx_q.seq;
      push_hdr.class_seq = rtx_q.class_seq;
      push_hdr.len_m1    = rtx_q.len_m1;
      if (!rtx_q.expired) begin
        push_hdr.brk       = rtx_q.brk;
        push_hdr.ffo_valid = rtx_q.ffo_valid;
        push_hdr.ffo       = rtx_q.ffo;
      end
    end else if (take_new) begin
      push_hdr.ftype     = FRAG_DATA;
      push_hdr.brk       = new_q.brk;
      push_hdr.cls       = new_q.cls;
      push_hdr.seq       = next_seq_q;
      push_hdr.class_seq = class_next_q[new_q.cls];
      push_hdr.len_m1    = new_q.len_m1;
      push_hdr.ffo_valid = new_q.ffo_valid;
      push_hdr.ffo       = new_q.ffo;
    end else begin
      push_hdr.ftype = FRAG_END;
    end
  end

  assign queue_push = take_rtx || take_new || ((state_q == P_END) && queue_room);
  assign queue_pop  = slot_valid && slot_ready;

  // IR ENTRIES
  // A DATA burst with HARQ active spends one cycle on the entries before its
  // first candidate: as many as the room after the sections and END holds, none
  // while the count is not final. Without HARQ the state is never entered.
  localparam int unsigned IR_ENTRY_LOG = $clog2(IR_ENTRY_BYTES);
  localparam int unsigned IR_ROOM_W = BYTE_CNT_W - IR_ENTRY_LOG;

  logic [IR_ROOM_W-1:0] ir_room;
  logic [ IR_CNT_W-1:0] ir_fit_count;

  assign ir_room = room_q[BYTE_CNT_W-1:IR_ENTRY_LOG];
  assign ir_fit_count = !ir_count_valid_q ? '0 :
      (IR_ROOM_W'(ir_count_q) <= ir_room) ? ir_count_q : IR_CNT_W'(ir_room);

  assign ir_decide = (state_q == P_IR);
  assign ir_take = ir_decide && ir_count_valid_q;
  assign ir_take_count = ir_fit_count;

  // PLAN STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= P_IDLE;
      room_q     <= '0;
      idle_q     <= '0;
      cool_q     <= 1'b0;
      has_slot_q <= 1'b0;
      prep_q     <= 1'b0;
      flush_q    <= 1'b0;
    end else begin
      prep_q  <= (state_q == P_IDLE) && plan_prepare && !plan_start;
      flush_q <= prep_start;
      cool_q  <= take_rtx || take_new;
      if (cool_q) begin
        room_q <= room_q - BYTE_CNT_W'(taken_bytes_q);
      end
      case (state_q)
        P_IDLE: begin
          if (plan_start) begin
            state_q    <= !plan_frags ? P_END : (harq ? P_IR : P_TAKE);
            room_q     <= room_start;
            has_slot_q <= 1'b0;
            if (!prep_q) begin
              idle_q <= '0;
            end
          end else if (prep_start) begin
            idle_q <= '0;
          end else if (plan_prepare && prep_idle) begin
            idle_q <= idle_q + IDLE_W'(1);
          end
        end
        P_IR: begin
          state_q <= P_TAKE;
          room_q  <= room_q - BYTE_CNT_W'({ir_fit_count, IR_ENTRY_LOG'(0)});
        end
        P_TAKE: begin
          if (take_rtx || take_new) begin
            idle_q     <= '0;
            has_slot_q <= 1'b1;
          end else if (idle_out) begin
            state_q <= P_END;
          end else if (can_take && rtx_idle_q) begin
            // The wait counts only once the retransmission walk is finished
            idle_q <= idle_q + IDLE_W'(1);
          end
        end
        default: begin
          if (queue_push) begin
            state_q <= P_IDLE;
          end
        end
      endcase
    end
  end

  // SEQUENCE NUMBERS AND CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q   <= '0;
      class_next_q <= '0;
      reserved_q   <= '0;
      freed_q      <= '0;
      caps_q       <= '0;
      headroom_q   <= '0;
      window_ok_q  <= 1'b0;
    end else begin
      // The store drops every seq at link-down, so next seq restarts there
      // as well and meets oldest at 0 until the link is up again
      if (linkup || linkdown) begin
        next_seq_q <= '0;
      end else if (take_new) begin
        next_seq_q <= next_seq_q + SEQ_W'(1);
      end
      if (linkup) begin
        class_next_q <= '0;
        reserved_q   <= '0;
        freed_q      <= '0;
      end else begin
        if (take_new) begin
          class_next_q[new_q.cls] <= class_next_q[new_q.cls] + SEQ_W'(1);
          reserved_q[new_q.cls]   <= reserved_q[new_q.cls] + CREDIT_W'(new_q.nblk);
        end
        // A replayed older section must not take freed blocks back, so a
        // count is taken only when it is not behind the one held
        for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
          if (freed_load && !freed_step[c][CREDIT_W-1]) begin
            freed_q[c] <= peer_freed[c];
          end
        end
      end
      if (caps_load) begin
        caps_q <= peer_caps;
      end
      for (int c = 0; c < NUM_CLASSES_MAX; c++) begin
        headroom_q[c] <= (CREDIT_W + 1)'(caps_q[c]) - {1'b0, reserved_q[c] - freed_q[c]};
      end
      window_ok_q <= !buf_drain && ({1'b0, window_span} + (SEQ_W + 1)'(1) < (SEQ_W + 1)'(WINDOW));
    end
  end

  // ACK WAIT
  // The peer bitmap of an accepted ACK is expanded before the transmit store
  // scans it, which takes up to about 420 cycles for a RANGES body. No
  // candidate is read meanwhile, so that its retransmissions come first. The
  // age bound ends the wait for an ACK whose expansion was abandoned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_q     <= 1'b0;
      ack_wait_age_q <= '0;
    end else begin
      if (linkup || buf_scan_start) begin
        ack_wait_q <= 1'b0;
      end else if (freed_load) begin
        ack_wait_q     <= 1'b1;
        ack_wait_age_q <= '0;
      end else if (ack_wait_q) begin
        ack_wait_age_q <= ack_wait_age_q + ACK_WAIT_W'(1);
        if (ack_wait_age_q == ACK_WAIT_MAX) begin
          ack_wait_q <= 1'b0;
        end
      end
    end
  end

  // REQUESTED MODE AND FRAGMENT LENGTH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_mode_q <= MODE_RS223;
      req_frag_q <= '0;
    end else begin
      if (linkup) begin
        req_mode_q <= fec_initial_q;
        req_frag_q <= frag_units_q;
      end else if (req_load) begin
        req_mode_q <= req_mode_in;
        req_frag_q <= req_frag_in;
      end
    end
  end

  // MODE CHANGE
  // Raised only by an accepted request, never by link-up or a write of FEC
  assign mode_change = req_load && !linkup && fec_adaptive_q && (req_mode_in != req_mode_q);

  // SLOT QUEUE
  bnh_fifo #(
      .WIDTH($bits(frag_hdr_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (queue_push),
      .push_data (push_hdr),
      .push_ready(queue_room),
      .pop       (queue_pop),
      .pop_data  (slot_hdr),
      .pop_valid (slot_valid),
      .count     (queue_count)
  );

  always_ff @(posedge clk) begin
    if (take_rtx) begin
      taken_bytes_q <= rtx_bytes;
    end else if (take_new) begin
      taken_bytes_q <= new_bytes;
    end
  end

  // FETCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      if ((take_rtx && !rtx_q.expired) || take_new) begin
        fetch_valid_q <= 1'b1;
      end else if (buf_fetch_ready) begin
        fetch_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_rtx) begin
      fetch_q.handle <= rtx_q.handle;
      fetch_q.len_m1 <= rtx_q.len_m1;
    end else if (take_new) begin
      fetch_q.handle <= new_q.handle;
      fetch_q.len_m1 <= new_q.len_m1;
    end
  end

  // OUTPUTS
  assign ing_class_ok       = class_ok;
  assign ing_new_take       = take_new;
  assign ing_flush          = flush_q;
  assign ing_frag_units_m1  = fec_adaptive_q ? req_frag_q : frag_units_q;

  assign buf_bind_valid     = take_new;
  assign buf_bind.handle    = new_q.handle;
  assign buf_bind.seq       = next_seq_q;
  assign buf_bind.class_seq = class_next_q[new_q.cls];
  assign buf_bind.brk       = new_q.brk;
  assign buf_rtx_take       = take_rtx;
  assign buf_burst_start    = flush_q;
  assign buf_fetch_valid    = fetch_valid_q;
  assign buf_fetch          = fetch_q;
  assign buf_next_seq       = next_seq_q;

  assign has_slot           = has_slot_q;
  assign slots_open         = (state_q == P_IR) || (state_q == P_TAKE);
  assign data_mode          = fec_adaptive_q ? req_mode_q : fec_fixed_q;

  assign cnt_frag_sent      = take_new;
  assign cnt_frag_resent    = take_rtx && !rtx_q.expired;
  assign cnt_skip_sent      = take_rtx && rtx_q.expired;

endmodule
