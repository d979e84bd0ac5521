// HARQ replay decoder of kept codewords, from 2t+16 combined syndromes to slot-ordered corrections.
module bnh_harq_replay
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    localparam int unsigned COUNT_W = 6  // corrections of one codeword, up to t + 8 + SUSPECT_T
) (
    input logic clk,
    input logic rst_n,

    // Kept codewords with their combined syndromes
    input  logic     kept_rpl_valid,
    output logic     rpl_kept_ready,
    input  keep_cw_t kept_rpl_cw,

    // Corrections of a codeword in slot order, then its done record
    output logic                       rpl_patch_valid,
    input  logic                       patch_rpl_ready,
    output logic                       rpl_patch_done,
    output logic                       rpl_patch_failed,  // done record: decode failed
    output logic      [   COUNT_W-1:0] rpl_patch_count,   // done record: corrections sent
    output logic      [     SYM_W-1:0] rpl_patch_slot,    // correction: 1 to 255
    output logic      [     SYM_W-1:0] rpl_patch_value,   // correction: XOR into the symbol
    output fec_mode_e                  rpl_patch_mode,
    output logic      [ IRS_BLK_W-1:0] rpl_patch_block,
    output logic      [LANE_IDX_W-1:0] rpl_patch_lane
);

  localparam int unsigned EXTRA = IR_VALUES;
  localparam int unsigned T_MAX = RS_T_MAX + EXTRA / 2;
  localparam int unsigned LAM = T_MAX + 1;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned COUNT_PAR = 16;  // root count slots per cycle
  localparam int unsigned COUNT_CYCLES = SLOTS / COUNT_PAR;
  localparam int unsigned COUNT_CW = $clog2(COUNT_CYCLES);
  localparam int unsigned CHIEN_P = 8;  // Chien slots per cycle
  localparam int unsigned CHIEN_BEATS = SLOTS / CHIEN_P;
  localparam int unsigned CHIEN_BW = $clog2(CHIEN_BEATS);
  localparam int unsigned CHIEN_PW = $clog2(CHIEN_P);
  localparam int unsigned CHIEN_LAT = 3;  // beat to error values
  localparam int unsigned FIFO_DEPTH = 20;  // beats with corrections or a done record
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef logic [LAM-1:0][SYM_W-1:0] lam_t;
  typedef logic [T_MAX-1:0][SYM_W-1:0] om_t;
  typedef logic [CHIEN_P-1:0][SYM_W-1:0] chien_sym_t;

  // Codeword fields that travel with it through the stages
  typedef struct packed {
    logic [SUSPECT_T-1:0][SYM_W-1:0] fix_pos;
    logic [SUSPECT_T-1:0][SYM_W-1:0] fix_val;
    logic                            suspect;
    fec_mode_e                       mode;
    logic [IRS_BLK_W-1:0]            block;
    logic [LANE_IDX_W-1:0]           lane;
  } cw_tag_t;

  // One Chien beat on its way to the output queue
  typedef struct packed {
    logic                  decoded;  // beat of a decoded codeword
    logic                  done;     // last beat, or the only one of a failed codeword
    logic [CHIEN_BW-1:0]   beat;
    chien_sym_t            undo;     // first correction at the beat's slots
    fec_mode_e             mode;
    logic [IRS_BLK_W-1:0]  block;
    logic [LANE_IDX_W-1:0] lane;
  } issue_t;

  // Output queue entry: the corrections of one beat and the done record
  typedef struct packed {
    logic [CHIEN_BW-1:0]   beat;
    logic [CHIEN_P-1:0]    mask;
    chien_sym_t            value;
    logic                  done;
    logic                  failed;
    fec_mode_e             mode;
    logic [IRS_BLK_W-1:0]  block;
    logic [LANE_IDX_W-1:0] lane;
  } fix_beat_t;

  // BM iterations of a mode, 2t + 16
  function automatic logic [ITER_W-1:0] replay_iters(fec_mode_e mode);
    case (mode)
      MODE_RS249: return ITER_W'(6 + EXTRA);
      MODE_RS239: return ITER_W'(16 + EXTRA);
      default: return ITER_W'(32 + EXTRA);
    endcase
  endfunction

  // INPUT REGISTER
  logic     in_valid_q;
  keep_cw_t in_cw_q;
  cw_tag_t  in_tag;
  logic     bm_start;

  assign rpl_kept_ready = !in_valid_q || bm_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (rpl_kept_ready) begin
      in_valid_q <= kept_rpl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (kept_rpl_valid && rpl_kept_ready) begin
      in_cw_q <= kept_rpl_cw;
    end
  end

  assign in_tag.fix_pos = in_cw_q.fix_pos;
  assign in_tag.fix_val = in_cw_q.fix_val;
  assign in_tag.suspect = in_cw_q.suspect;
  assign in_tag.mode    = in_cw_q.mode;
  assign in_tag.block   = in_cw_q.block;
  assign in_tag.lane    = in_cw_q.lane;

  // BERLEKAMP-MASSEY
  logic                 bm_busy_q;
  logic                 bm_done_q;  // result waits for the root count
  logic    [ITER_W-1:0] bm_iter_q;
  logic    [ITER_W-1:0] bm_iters;
  logic                 bm_last;
  cw_tag_t              bm_tag_q;
  lam_t                 bm_lam;
  om_t                  bm_om;
  logic    [       5:0] bm_len;
  logic                 cnt_load;

  // A new codeword waits a cycle after the root count takes the last result, which keeps the
  // count stage's state off the path into the BM array
  assign bm_start = in_valid_q && !bm_busy_q && !bm_done_q;
  assign bm_iters = replay_iters(bm_tag_q.mode);
  assign bm_last  = bm_busy_q && (bm_iter_q == bm_iters - ITER_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_busy_q <= 1'b0;
      bm_done_q <= 1'b0;
      bm_iter_q <= '0;
    end else begin
      if (bm_start) begin
        bm_busy_q <= 1'b1;
        bm_iter_q <= ITER_W'(1);
      end else if (bm_busy_q) begin
        bm_iter_q <= bm_iter_q + ITER_W'(1);
        if (bm_last) begin
          bm_busy_q <= 1'b0;
        end
      end
      if (bm_last) begin
        bm_done_q <= 1'b1;
      end else if (cnt_load) begin
        bm_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bm_start) begin
      bm_tag_q <= in_tag;
    end
  end

  bnh_rs_bm #(
      .EXTRA(EXTRA)
  ) u_bm (
      .clk   (clk),
      .rst_n (rst_n),
      .start (bm_start),
      .step  (bm_busy_q),
      .mode  (in_cw_q.mode),
      .syn   (in_cw_q.syn),
      .lambda(bm_lam),
      .omega (bm_om),
      .len   (bm_len)
  );

  // ROOT COUNT
  logic                   cnt_busy_q;
  logic    [COUNT_CW-1:0] cnt_cyc_q;
  logic                   cnt_fin1_q;
  logic                   cnt_fin2_q;
  logic    [         8:0] roots;
  logic                   pend_done_q;  // counted, waits for the Chien search
  logic                   pend_fail_q;
  lam_t                   pend_lam_q;
  om_t                    pend_om_q;
  logic    [         5:0] pend_len_q;
  cw_tag_t                pend_tag_q;
  logic    [         5:0] pend_degree;
  logic                   pend_fail;
  logic                   pend_take;

  assign cnt_load = bm_done_q && !cnt_busy_q && !cnt_fin1_q && !cnt_fin2_q && !pend_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_busy_q  <= 1'b0;
      cnt_cyc_q   <= '0;
      cnt_fin1_q  <= 1'b0;
      cnt_fin2_q  <= 1'b0;
      pend_done_q <= 1'b0;
      pend_fail_q <= 1'b0;
    end else begin
      cnt_fin1_q <= cnt_busy_q && (cnt_cyc_q == COUNT_CW'(COUNT_CYCLES - 1));
      cnt_fin2_q <= cnt_fin1_q;
      if (cnt_load) begin
        cnt_busy_q <= 1'b1;
        cnt_cyc_q  <= COUNT_CW'(1);
      end else if (cnt_busy_q) begin
        cnt_cyc_q <= cnt_cyc_q + COUNT_CW'(1);
        if (cnt_cyc_q == COUNT_CW'(COUNT_CYCLES - 1)) begin
          cnt_busy_q <= 1'b0;
        end
      end
      if (cnt_fin2_q) begin
        pend_done_q <= 1'b1;
        pend_fail_q <= pend_fail;
      end else if (pend_take) begin
        pend_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cnt_load) begin
      pend_lam_q <= bm_lam;
      pend_om_q  <= bm_om;
      pend_len_q <= bm_len;
      pend_tag_q <= bm_tag_q;
    end
  end

  bnh_rs_root_count #(
      .C    (COUNT_PAR),
      .EXTRA(EXTRA)
  ) u_count (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (cnt_load),
      .run   (cnt_busy_q),
      .lam_in(bm_lam),
      .roots (roots)
  );

  // Highest nonzero locator coefficient
  always_comb begin
    pend_degree = '0;
    for (int unsigned i = 1; i < LAM; i++) begin
      if (pend_lam_q[i] != '0) begin
        pend_degree = 6'(i);
      end
    end
  end

  // Decoded only with L roots in slots 1 to 255 and a locator of degree L
  assign pend_fail = (roots != 9'(pend_len_q)) || (pend_degree != pend_len_q);

  // CHIEN SEARCH AND FORNEY
  // A failed codeword takes one issue slot for its done record and skips the search
  logic                        chien_busy_q;
  logic       [  CHIEN_BW-1:0] chien_beat_q;
  cw_tag_t                     chien_tag_q;
  logic                        issue_room_q;
  logic                        issue_room;
  logic                        chien_load;
  logic                        chien_run;
  logic                        chien_last;
  logic                        done_only;
  cw_tag_t                     issue_tag;
  issue_t                      issue;
  logic                        issue_valid;
  chien_sym_t                  chien_err;
  logic       [FIFO_CNT_W-1:0] fifo_count;

  // The queue takes at most one entry a beat, and CHIEN_LAT beats are in flight. The room is taken
  // from the last cycle's count, one entry lower, which keeps the queue count off the select path
  // into the Chien search.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_room_q <= 1'b1;
    end else begin
      issue_room_q <= fifo_count <= FIFO_CNT_W'(FIFO_DEPTH - CHIEN_LAT - 2);
    end
  end

  assign issue_room = issue_room_q;
  assign chien_run  = chien_busy_q && issue_room;
  assign chien_last = chien_run && (chien_beat_q == CHIEN_BW'(CHIEN_BEATS - 1));
  assign pend_take  = !chien_busy_q && pend_done_q && issue_room;
  assign chien_load = pend_take && !pend_fail_q;
  assign done_only  = pend_take && pend_fail_q;
  assign issue_tag  = pend_take ? pend_tag_q : chien_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chien_busy_q <= 1'b0;
      chien_beat_q <= '0;
    end else begin
      if (chien_load) begin
        chien_busy_q <= 1'b1;
        chien_beat_q <= CHIEN_BW'(1);
      end else if (chien_run) begin
        chien_beat_q <= chien_beat_q + CHIEN_BW'(1);
        if (chien_last) begin
          chien_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chien_load) begin
      chien_tag_q <= pend_tag_q;
    end
  end

  bnh_rs_chien_forney #(
      .P    (CHIEN_P),
      .EXTRA(EXTRA)
  ) u_chien (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (chien_load),
      .run   (chien_run),
      .mode  (pend_tag_q.mode),
      .lam_in(pend_lam_q),
      .om_in (pend_om_q),
      .err   (chien_err)
  );

  // ISSUE
  assign issue_valid = chien_load || chien_run || done_only;

  always_comb begin
    issue.decoded = chien_load || chien_run;
    issue.done    = done_only || chien_last;
    issue.beat    = pend_take ? '0 : chien_beat_q;
    issue.mode    = issue_tag.mode;
    issue.block   = issue_tag.block;
    issue.lane    = issue_tag.lane;

    // A suspect's first correction is added back at its slots
    for (int unsigned m = 0; m < CHIEN_P; m++) begin
      issue.undo[m] = '0;
      for (int unsigned j = 0; j < SUSPECT_T; j++) begin
        if (issue_tag.suspect && (issue_tag.fix_pos[j] == {issue.beat, CHIEN_PW'(m)})) begin
          issue.undo[m] ^= issue_tag.fix_val[j];
        end
      end
    end
  end

  // Beats in step with the error values
  logic   [CHIEN_LAT:1] flight_valid_q;
  issue_t [CHIEN_LAT:1] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[CHIEN_LAT-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      flight_q[1] <= issue;
    end
    for (int unsigned k = 2; k <= CHIEN_LAT; k++) begin
      if (flight_valid_q[k-1]) begin
        flight_q[k] <= flight_q[k-1];
      end
    end
  end

  // NET CORRECTION OF A BEAT
  issue_t     arrive;
  fix_beat_t  push_beat;
  logic       push;
  chien_sym_t net;

  assign arrive = flight_q[CHIEN_LAT];

  always_comb begin
    for (int unsigned m = 0; m < CHIEN_P; m++) begin
      net[m] = arrive.decoded ? (chien_err[m] ^ arrive.undo[m]) : '0;
      // Slot 0 lies outside the code
      push_beat.mask[m] = (net[m] != '0) && !((arrive.beat == '0) && (m == 0));
    end
    push_beat.beat   = arrive.beat;
    push_beat.value  = net;
    push_beat.done   = arrive.done;
    push_beat.failed = !arrive.decoded;
    push_beat.mode   = arrive.mode;
    push_beat.block  = arrive.block;
    push_beat.lane   = arrive.lane;
  end

  assign push = flight_valid_q[CHIEN_LAT] && ((push_beat.mask != '0) || arrive.done);

  // OUTPUT QUEUE
  fix_beat_t head;
  logic      head_valid;
  logic      pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      fifo_push_ready;  // never low at a push, see issue_room
  /* verilator lint_on UNUSEDSIGNAL */

  bnh_fifo #(
      .WIDTH($bits(fix_beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (push),
      .push_data (push_beat),
      .push_ready(fifo_push_ready),
      .pop       (pop),
      .pop_data  (head),
      .pop_valid (head_valid),
      .count     (fifo_count)
  );

  // SERIALIZER
  logic [ CHIEN_P-1:0] sent_q;  // corrections of the head beat already sent
  logic [ CHIEN_P-1:0] left;
  logic [ CHIEN_P-1:0] pick;
  logic [CHIEN_PW-1:0] pick_idx;
  logic                pick_valid;
  logic                more_left;
  logic                out_load;
  logic                out_take;
  logic [ COUNT_W-1:0] sent_count_q;  // corrections of the codeword so far

  assign left = head.mask & ~sent_q;

  // Lowest slot first
  always_comb begin
    pick     = '0;
    pick_idx = '0;
    for (int m = CHIEN_P - 1; m >= 0; m--) begin
      if (left[m]) begin
        pick     = '0;
        pick[m]  = 1'b1;
        pick_idx = CHIEN_PW'(m);
      end
    end
  end

  assign pick_valid = left != '0;
  assign more_left  = (left & ~pick) != '0;
  assign out_load   = !rpl_patch_valid || patch_rpl_ready;
  assign out_take   = out_load && head_valid;
  assign pop        = out_take && (pick_valid ? (!more_left && !head.done) : 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q          <= '0;
      sent_count_q    <= '0;
      rpl_patch_valid <= 1'b0;
    end else begin
      if (out_load) begin
        rpl_patch_valid <= head_valid;
      end
      if (out_take) begin
        sent_q       <= pop ? '0 : (sent_q | pick);
        sent_count_q <= pick_valid ? sent_count_q + COUNT_W'(1) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      rpl_patch_done   <= !pick_valid;
      rpl_patch_failed <= !pick_valid && head.failed;
      rpl_patch_count  <= pick_valid ? '0 : sent_count_q;
      rpl_patch_slot   <= pick_valid ? {head.beat, pick_idx} : '0;
      rpl_patch_value  <= pick_valid ? head.value[pick_idx] : '0;
      rpl_patch_mode   <= head.mode;
      rpl_patch_block  <= head.block;
      rpl_patch_lane   <= head.lane;
    end
  end

endmodule
