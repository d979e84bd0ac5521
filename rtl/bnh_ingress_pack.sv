// One class: frames packed into the class byte stream and cut into fragments of store blocks.
module bnh_ingress_pack
  import bnh_pkg::*;
#(
    parameter int unsigned CLS   = 0,
    parameter int unsigned FID_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic                    class_en,
    input logic [ FRAME_LEN_W-1:0] max_frame,
    input logic [     CYCLE_W-1:0] flush_idle,
    input logic [   BLK_CNT_W-1:0] tx_limit,
    input logic [   TIME_US_W-1:0] now_us,
    input logic [FRAG_UNITS_W-1:0] frag_units_m1,
    input logic                    flush,

    // Client port
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    BEAT_W-1:0] s_axis_tdata,
    input  logic [BEAT_BYTES-1:0] s_axis_tkeep,
    input  logic                  s_axis_tlast,
    input  logic                  s_axis_tuser,

    // Free list and freed blocks of this class
    output logic                   blk_req,
    input  logic                   blk_gnt,
    input  logic [      BLK_W-1:0] blk_free,
    input  logic                   freed_valid,
    input  logic [FRAG_BLKS_W-1:0] freed_nblk,

    // Store beat writes
    output logic                   wr_req,
    output logic [BEAT_ADDR_W-1:0] wr_addr,
    output logic [     BEAT_W-1:0] wr_data,
    input  logic                   wr_pres,
    input  logic                   wr_gnt,

    // Block links
    output logic             link_req,
    output logic [BLK_W-1:0] link_from,
    output logic [BLK_W-1:0] link_to,
    input  logic             link_gnt,

    // Descriptors
    output logic       desc_req,
    output frag_desc_t desc,
    output logic       desc_append,
    input  logic       desc_pres,
    input  logic       desc_gnt,

    // Queue appends ahead of the descriptor
    output logic       park_req,
    input  logic       park_gnt,
    output frag_desc_t app_desc,

    output logic [FID_W-1:0] elig_end,
    output logic             frame_in
);

  localparam int unsigned NB_W = $clog2(BEAT_BYTES) + 1;  // 0 to 64 bytes
  localparam int unsigned FILL_W = $clog2(BEAT_BYTES);
  localparam int unsigned FBEAT_W = $clog2(FRAG_BYTES_MAX / BEAT_BYTES);
  localparam int unsigned MARK_W = 16;
  localparam int unsigned CLOSE_DEPTH = 4;
  localparam int unsigned DLY_W = DELIM_BYTES * 8;

  typedef enum logic [1:0] {
    DL_ACC        = 2'd0,  // whole delimiter still in the accumulator
    DL_HELD       = 2'd1,  // whole delimiter in held beat 0
    DL_SPLIT_ACC  = 2'd2,  // head in held beat 0, tail in the accumulator
    DL_SPLIT_HELD = 2'd3   // head in held beat 0, tail in held beat 1
  } dl_state_e;

  typedef struct packed {
    frag_desc_t        desc;
    logic [FID_W-1:0]  fid;
    logic [MARK_W-1:0] wr_mark;
    logic [MARK_W-1:0] link_mark;
  } close_t;

  typedef struct packed {
    frag_desc_t       desc;
    logic [FID_W-1:0] fid;
  } parked_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [NB_W-1:0]   nbytes;
    logic              last;
    logic              user;
  } in_beat_t;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BEAT_W-1:0]      data;
  } wr_beat_t;

  // Delimiter bytes written at a signed byte offset into a beat, clipped to the beat
  function automatic logic [BEAT_W-1:0] delim_patch(
      input logic [BEAT_W-1:0] beat, input logic [7:0] start, input logic [DLY_W-1:0] value);
    logic [BEAT_W-1:0] res;
    logic [7:0] pos;
    res = beat;
    for (int j = 0; j < BEAT_BYTES; j++) begin
      pos = 8'(j) - start;
      if (pos < 8'(DELIM_BYTES)) res[8*j+:8] = value[8*pos[1:0]+:8];
    end
    return res;
  endfunction

  // INPUT BUFFER
  // tready comes from flops only: the enable register and the FIFO count
  logic                in_en_q;
  logic                in_room;
  logic                in_push;
  logic                in_pop;
  logic                in_valid;
  logic     [NB_W-1:0] in_nbytes;
  in_beat_t            in_beat;
  in_beat_t            in_head;
  // Room alone gives the ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [     1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axis_tready = in_en_q && in_room;
  assign in_push       = s_axis_tvalid && s_axis_tready;
  assign frame_in      = in_push && s_axis_tlast;

  // Valid bytes of the beat; keep is contiguous from byte 0
  always_comb begin
    in_nbytes = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (s_axis_tkeep[i]) in_nbytes = NB_W'(i + 1);
    end
    if (!s_axis_tlast) in_nbytes = NB_W'(BEAT_BYTES);
  end

  assign in_beat = '{
          data: s_axis_tdata,
          nbytes: in_nbytes,
          last: s_axis_tlast,
          user: s_axis_tuser
      };

  bnh_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(2)
  ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (in_push),
      .push_data (in_beat),
      .push_ready(in_room),
      .pop       (in_pop),
      .pop_data  (in_head),
      .pop_valid (in_valid),
      .count     (in_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_en_q <= 1'b0;
    end else begin
      in_en_q <= class_en;
    end
  end

  // FRAME LENGTH AND CUT AT MAX_FRAME
  logic                     b_valid_q;
  logic   [     BEAT_W-1:0] b_data_q;
  logic   [       NB_W-1:0] b_take_q;
  logic                     b_sof_q;
  logic                     b_eof_q;
  delim_t                   b_delim_q;
  logic                     frm_open_q;
  logic   [FRAME_LEN_W-1:0] frm_bytes_q;
  logic                     frm_err_q;
  logic                     b_load;
  logic                     flush_q;
  logic                     c_consume;
  logic                     a_sof;
  logic   [FRAME_LEN_W-1:0] a_base;
  logic   [  FRAME_LEN_W:0] a_sum;
  logic   [  FRAME_LEN_W:0] a_room;
  logic                     a_over;
  logic   [       NB_W-1:0] a_take;
  logic   [FRAME_LEN_W-1:0] a_count;
  logic                     a_err;
  delim_t                   a_delim;

  assign b_load = in_valid && (!b_valid_q || c_consume);
  assign in_pop = b_load;

  always_comb begin
    a_sof  = !frm_open_q;
    a_base = a_sof ? '0 : frm_bytes_q;
    a_sum  = {1'b0, a_base} + (FRAME_LEN_W + 1)'(in_head.nbytes);
    a_room = {1'b0, max_frame} - {1'b0, a_base};
    a_over = a_sum > {1'b0, max_frame};
    if (!a_over) begin
      a_take  = in_head.nbytes;
      a_count = a_sum[FRAME_LEN_W-1:0];
    end else if (a_room[FRAME_LEN_W]) begin
      // max_frame lowered below the bytes already taken
      a_take  = '0;
      a_count = a_base;
    end else begin
      a_take  = a_room[NB_W-1:0];
      a_count = max_frame;
    end
    a_err = (!a_sof && frm_err_q) || a_over || (in_head.last && in_head.user);
    a_delim = '0;
    a_delim.err = a_err;
    a_delim.len = a_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q   <= 1'b0;
      frm_open_q  <= 1'b0;
      frm_bytes_q <= '0;
      frm_err_q   <= 1'b0;
    end else begin
      if (b_load) begin
        b_valid_q   <= 1'b1;
        frm_open_q  <= !in_head.last;
        frm_bytes_q <= a_count;
        frm_err_q   <= a_err;
      end else if (c_consume) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_data_q  <= in_head.data;
      b_take_q  <= a_take;
      b_sof_q   <= a_sof;
      b_eof_q   <= in_head.last;
      b_delim_q <= a_delim;
    end
  end

  // STREAM STATE
  logic      [      BEAT_W-1:0]                  acc_q;
  logic      [      FILL_W-1:0]                  fill_q;
  logic                                          dl_done_q;  // delimiter of the waiting beat placed
  logic                                          dl_open_q;
  logic      [      FILL_W-1:0]                  dl_off_q;
  dl_state_e                                     dl_st_q;
  logic      [     FBEAT_W-1:0]                  fr_beats_q;
  logic      [FRAG_UNITS_W-1:0]                  fr_units_q;
  logic      [   TIME_US_W-1:0]                  fr_created_q;
  logic      [       BLK_W-1:0]                  fr_first_q;
  logic      [       BLK_W-1:0]                  fr_cur_q;
  logic                                          fr_ffo_valid_q;
  logic      [       LEN_W-1:0]                  fr_ffo_q;
  logic      [       FID_W-1:0]                  fr_fid_q;
  logic                                          nxt_valid_q;
  logic      [       BLK_W-1:0]                  nxt_blk_q;
  logic      [   BLK_CNT_W-1:0]                  held_blks_q;
  logic      [     CYCLE_W-1:0]                  idle_left_q;
  logic                                          idle_arm_q;

  // Held beats
  logic      [             1:0]                  hold_valid_q;
  logic      [             1:0]                  hold_final_q;
  logic      [             1:0][BEAT_ADDR_W-1:0] hold_addr_q;
  logic      [             1:0][     BEAT_W-1:0] hold_data_q;
  logic      [             1:0][      FID_W-1:0] hold_fid_q;

  // Write FIFO
  logic                                          wf_valid;
  wr_beat_t                                      wf_beat;
  wr_beat_t                                      wf_head;
  logic      [      MARK_W-1:0]                  wr_enq_q;
  logic      [      MARK_W-1:0]                  wr_done_q;

  // Link register
  logic                                          link_valid_q;
  logic      [       BLK_W-1:0]                  link_from_q;
  logic      [       BLK_W-1:0]                  link_to_q;
  logic      [      MARK_W-1:0]                  link_enq_q;
  logic      [      MARK_W-1:0]                  link_done_q;

  // Closed fragments and parked fragments
  logic                                          cf_valid;
  logic                                          pk_valid;
  logic                                          pk_room;
  parked_t                                       pk_rec;
  // The FIFOs' flags are enough here
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [             1:0]                  wf_count;
  logic      [             2:0]                  cf_count;
  logic      [             1:0]                  pk_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       FID_W-1:0]                  proc_id_q;

  // MERGE AND EMIT
  logic                                          act_flush;
  logic                                          act_donly;
  logic                                          act_beat;
  logic                                          put_delim;
  logic                                          eof_now;
  logic      [        NB_W-1:0]                  take_n;
  logic      [        FILL_W:0]                  shift;
  logic      [      FILL_W+1:0]                  total;
  logic                                          has_data;
  logic                                          placed;
  logic                                          emit;
  logic      [     FBEAT_W-1:0]                  beat_idx;
  logic                                          new_blk;
  logic                                          new_link;
  logic      [       BLK_W-1:0]                  emit_blk;
  logic                                          dl_after;
  logic                                          to_hold0;
  logic                                          to_hold1;
  logic                                          to_fifo;
  logic                                          cut;
  logic                                          close;
  logic                                          res_ok;
  logic                                          go;
  logic      [    2*BEAT_W-1:0]                  shifted;
  logic      [    2*BEAT_W-1:0]                  win;
  logic      [       DLY_W-1:0]                  dl_new_value;
  logic      [             1:0]                  dl_pos;
  logic      [      BEAT_W-1:0]                  emit_data;
  logic      [      FILL_W-1:0]                  fill_d;
  logic                                          ffo_valid_d;
  logic      [       LEN_W-1:0]                  ffo_d;
  logic                                          open_new;
  close_t                                        close_rec;
  logic      [       LEN_W-1:0]                  close_len_m1;
  logic      [       LEN_W-1:0]                  close_bytes;
  logic                                          wf_room;
  logic                                          link_room;
  logic                                          cf_room;
  logic                                          wf_pop;
  logic                                          cf_pop;
  logic                                          pk_pop;

  assign link_room = !link_valid_q || link_gnt;

  always_comb begin
    // Action of this cycle. A delimiter starting at byte 60 or later is placed alone, so that
    // one cycle never produces more than one beat.
    act_flush = flush_q && !b_valid_q;
    act_donly = !act_flush && b_valid_q && b_sof_q && !dl_done_q && (fill_q >= FILL_W'(BEAT_BYTES - DELIM_BYTES));
    act_beat = !act_flush && b_valid_q && !act_donly;
    put_delim = (act_beat || act_donly) && b_sof_q && !dl_done_q;
    eof_now = act_beat && b_eof_q;
    take_n = act_beat ? b_take_q : '0;
    shift = {1'b0, fill_q} + (put_delim ? (FILL_W + 1)'(DELIM_BYTES) : '0);
    total = {1'b0, shift} + (FILL_W + 2)'(take_n);
    has_data = (fr_beats_q != '0) || (fill_q != '0);
    placed = put_delim || (take_n != '0);
    emit = act_flush ? (fill_q != '0) : total[FILL_W+1] || total[FILL_W];

    // Window of accumulator, delimiter and shifted data
    shifted = {{BEAT_W{1'b0}}, b_data_q} << {shift[FILL_W-1:0], 3'b000};
    dl_new_value = eof_now ? DLY_W'(b_delim_q) : '0;
    for (int j = 0; j < 2 * BEAT_BYTES; j++) begin
      dl_pos = 2'(j - 32'(fill_q));
      if ((j < BEAT_BYTES) && (j < 32'(fill_q))) begin
        win[8*j+:8] = acc_q[8*(j&(BEAT_BYTES-1))+:8];
      end else if (j < 32'(shift)) begin
        win[8*j+:8] = dl_new_value[8*dl_pos+:8];
      end else begin
        win[8*j+:8] = shifted[8*j+:8];
      end
    end

    // Final length of a delimiter still in the accumulator
    if (eof_now && dl_open_q && (dl_st_q == DL_ACC)) begin
      win[BEAT_W-1:0] = delim_patch(win[BEAT_W-1:0], {2'b00, dl_off_q}, DLY_W'(b_delim_q));
    end else if (eof_now && dl_open_q && (dl_st_q == DL_SPLIT_ACC)) begin
      win[BEAT_W-1:0] = delim_patch(win[BEAT_W-1:0], {2'b11, dl_off_q}, DLY_W'(b_delim_q));
    end
    emit_data = win[BEAT_W-1:0];

    // Where the emitted beat goes
    beat_idx = fr_beats_q;
    new_blk = emit && (beat_idx[1:0] == 2'b00);
    new_link = new_blk && (beat_idx != '0);
    emit_blk = new_blk ? nxt_blk_q : fr_cur_q;
    dl_after = (dl_open_q || put_delim) && !eof_now;
    to_hold0 = emit && dl_after && (put_delim || (dl_open_q && (dl_st_q == DL_ACC)));
    to_hold1 = emit && dl_after && !put_delim && dl_open_q && (dl_st_q == DL_SPLIT_ACC);
    to_fifo = emit && !to_hold0 && !to_hold1;
    cut = emit && !act_flush && (beat_idx == {fr_units_q, 2'b11});
    close = cut || (act_flush && has_data);

    res_ok = (!to_fifo || wf_room) && (!to_hold0 || (hold_valid_q == 2'b00)) &&
        (!to_hold1 || !hold_valid_q[1]) && (!new_blk || nxt_valid_q) && (!new_link || link_room) &&
        (!close || cf_room);
    go = (act_flush || act_donly || act_beat) && res_ok;
    c_consume = act_beat && res_ok;

    if (act_flush) begin
      fill_d = '0;
    end else begin
      fill_d = total[FILL_W-1:0];
    end

    // First delimiter of the open fragment
    ffo_valid_d = fr_ffo_valid_q || put_delim;
    ffo_d = fr_ffo_valid_q ? fr_ffo_q : LEN_W'({beat_idx, fill_q});
    open_new = close ? (fill_d != '0) : (!has_data && placed);

    // Closed fragment record
    close_bytes = LEN_W'({beat_idx, fill_q});
    close_len_m1 = cut ? {fr_units_q, 8'hFF} : close_bytes - LEN_W'(1);
    close_rec = '0;
    close_rec.desc.cls = CLASS_W'(CLS);
    close_rec.desc.len_m1 = close_len_m1;
    close_rec.desc.nblk = len_blocks(close_len_m1);
    close_rec.desc.first_blk = (emit && (beat_idx == '0)) ? nxt_blk_q : fr_first_q;
    close_rec.desc.last_blk = emit_blk;
    close_rec.desc.ffo_valid = ffo_valid_d;
    close_rec.desc.ffo = ffo_valid_d ? ffo_d : '0;
    close_rec.desc.created_us = fr_created_q;
    close_rec.fid = fr_fid_q;
    close_rec.wr_mark = wr_enq_q + MARK_W'(to_fifo);
    close_rec.link_mark = link_enq_q + MARK_W'(new_link);
  end

  // STORE BLOCK LIMIT
  // Rule: class CLS holds every block it took from the free list until bnh_txbuf reports it freed.
  // It takes no new block while it holds tx_limit blocks, so a stalled class backpressures only itself.
  assign blk_req = !nxt_valid_q && (held_blks_q < tx_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nxt_valid_q <= 1'b0;
      nxt_blk_q   <= '0;
      held_blks_q <= '0;
    end else begin
      if (blk_gnt) begin
        nxt_valid_q <= 1'b1;
        nxt_blk_q   <= blk_free;
      end else if (go && new_blk) begin
        nxt_valid_q <= 1'b0;
      end
      if (blk_gnt || freed_valid) begin
        held_blks_q <= held_blks_q + BLK_CNT_W'(blk_gnt) - (freed_valid ? BLK_CNT_W'(freed_nblk) : '0);
      end
    end
  end

  // FLUSH ON IDLE OR PLANNER REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_left_q <= '0;
      idle_arm_q  <= 1'b0;
      flush_q     <= 1'b0;
    end else begin
      if (in_push) begin
        idle_left_q <= flush_idle;
        idle_arm_q  <= 1'b1;
      end else if (idle_arm_q && (idle_left_q == '0)) begin
        idle_arm_q <= 1'b0;
      end else if (idle_arm_q) begin
        idle_left_q <= idle_left_q - CYCLE_W'(1);
      end
      if (flush || (idle_arm_q && !in_push && (idle_left_q == '0))) begin
        flush_q <= 1'b1;
      end else if (act_flush && go) begin
        flush_q <= 1'b0;
      end
    end
  end

  // ACCUMULATOR, DELIMITER AND OPEN FRAGMENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q         <= '0;
      dl_done_q      <= 1'b0;
      dl_open_q      <= 1'b0;
      dl_off_q       <= '0;
      dl_st_q        <= DL_ACC;
      fr_beats_q     <= '0;
      fr_units_q     <= '0;
      fr_created_q   <= '0;
      fr_first_q     <= '0;
      fr_cur_q       <= '0;
      fr_ffo_valid_q <= 1'b0;
      fr_ffo_q       <= '0;
      fr_fid_q       <= '0;
    end else if (go) begin
      fill_q    <= fill_d;
      dl_done_q <= act_donly;

      if (eof_now) begin
        dl_open_q <= 1'b0;
      end else if (put_delim) begin
        dl_open_q <= 1'b1;
        dl_off_q  <= fill_q;
        if (!emit) begin
          dl_st_q <= DL_ACC;
        end else if (fill_q > FILL_W'(BEAT_BYTES - DELIM_BYTES)) begin
          dl_st_q <= DL_SPLIT_ACC;
        end else begin
          dl_st_q <= DL_HELD;
        end
      end else if (to_hold0) begin
        dl_st_q <= DL_HELD;
      end else if (to_hold1) begin
        dl_st_q <= DL_SPLIT_HELD;
      end

      if (close) begin
        fr_beats_q     <= '0;
        fr_ffo_valid_q <= 1'b0;
        fr_fid_q       <= fr_fid_q + FID_W'(1);
      end else begin
        fr_beats_q     <= fr_beats_q + FBEAT_W'(emit);
        fr_ffo_valid_q <= ffo_valid_d;
        fr_ffo_q       <= ffo_d;
      end
      if (emit && (beat_idx == '0)) fr_first_q <= nxt_blk_q;
      if (new_blk) fr_cur_q <= nxt_blk_q;
      if (open_new) begin
        fr_units_q   <= frag_units_m1;
        fr_created_q <= now_us;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      acc_q <= emit ? win[2*BEAT_W-1:BEAT_W] : win[BEAT_W-1:0];
    end
  end

  // HELD BEATS
  // The store has no write mask, so a beat with an open delimiter waits here until tlast gives the
  // frame length. Its fragment gets no descriptor, and so cannot be offered or expired, before the write.
  logic [1:0] wsel_q;
  logic [1:0] wsel;
  logic       wlock_q;
  logic [1:0] hold_ready;
  logic       hold0_patch;
  logic       hold1_patch;

  assign hold_ready  = hold_valid_q & hold_final_q;
  assign hold0_patch = eof_now && dl_open_q && (dl_st_q != DL_ACC);
  assign hold1_patch = eof_now && dl_open_q && (dl_st_q == DL_SPLIT_HELD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      hold_final_q <= '0;
      hold_addr_q  <= '0;
      hold_fid_q   <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (wr_gnt && (wsel == 2'(h))) begin
          hold_valid_q[h] <= 1'b0;
        end
      end
      if (go && to_hold0) begin
        hold_valid_q[0] <= 1'b1;
        hold_final_q[0] <= 1'b0;
        hold_addr_q[0]  <= {emit_blk, beat_idx[1:0]};
        hold_fid_q[0]   <= fr_fid_q;
      end
      if (go && to_hold1) begin
        hold_valid_q[1] <= 1'b1;
        hold_final_q[1] <= 1'b0;
        hold_addr_q[1]  <= {emit_blk, beat_idx[1:0]};
        hold_fid_q[1]   <= fr_fid_q;
      end
      if (go && hold0_patch) hold_final_q[0] <= 1'b1;
      if (go && hold1_patch) hold_final_q[1] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (go && to_hold0) begin
      hold_data_q[0] <= emit_data;
    end else if (go && hold0_patch) begin
      hold_data_q[0] <= delim_patch(hold_data_q[0], {2'b00, dl_off_q}, DLY_W'(b_delim_q));
    end
    if (go && to_hold1) begin
      hold_data_q[1] <= emit_data;
    end else if (go && hold1_patch) begin
      hold_data_q[1] <= delim_patch(hold_data_q[1], {2'b11, dl_off_q}, DLY_W'(b_delim_q));
    end
  end

  // WRITE FIFO
  assign wf_pop  = wr_gnt && (wsel == 2'd2);

  assign wf_beat = '{addr: {emit_blk, beat_idx[1:0]}, data: emit_data};

  bnh_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(2)
  ) u_wf (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (go && to_fifo),
      .push_data (wf_beat),
      .push_ready(wf_room),
      .pop       (wf_pop),
      .pop_data  (wf_head),
      .pop_valid (wf_valid),
      .count     (wf_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_enq_q  <= '0;
      wr_done_q <= '0;
    end else begin
      if (go && to_fifo) begin
        wr_enq_q <= wr_enq_q + MARK_W'(1);
      end
      if (wf_pop) begin
        wr_done_q <= wr_done_q + MARK_W'(1);
      end
    end
  end

  // WRITE SOURCE, HELD BEATS FIRST
  always_comb begin
    if (wlock_q) begin
      wsel = wsel_q;
    end else if (hold_ready[0]) begin
      wsel = 2'd0;
    end else if (hold_ready[1]) begin
      wsel = 2'd1;
    end else begin
      wsel = 2'd2;
    end
    case (wsel)
      2'd0: begin
        wr_req  = hold_ready[0];
        wr_addr = hold_addr_q[0];
        wr_data = hold_data_q[0];
      end
      2'd1: begin
        wr_req  = hold_ready[1];
        wr_addr = hold_addr_q[1];
        wr_data = hold_data_q[1];
      end
      default: begin
        wr_req  = wf_valid;
        wr_addr = wf_head.addr;
        wr_data = wf_head.data;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsel_q  <= 2'd2;
      wlock_q <= 1'b0;
    end else begin
      wsel_q  <= wsel;
      wlock_q <= wr_pres && !wr_gnt;
    end
  end

  // LINKS
  assign link_req  = link_valid_q;
  assign link_from = link_from_q;
  assign link_to   = link_to_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_from_q  <= '0;
      link_to_q    <= '0;
      link_enq_q   <= '0;
      link_done_q  <= '0;
    end else begin
      if (go && new_link) begin
        link_valid_q <= 1'b1;
        link_from_q  <= fr_cur_q;
        link_to_q    <= nxt_blk_q;
        link_enq_q   <= link_enq_q + MARK_W'(1);
      end else if (link_gnt) begin
        link_valid_q <= 1'b0;
      end
      if (link_gnt) link_done_q <= link_done_q + MARK_W'(1);
    end
  end

  // CLOSED FRAGMENTS
  close_t  cf_head;
  parked_t pk_head;
  logic    cf_done;
  logic    cf_held;
  logic    cf_desc_ok;
  logic    pk_ok;
  logic    dsel_q;
  logic    dsel;
  logic    dlock_q;
  logic    pk_push;
  logic [MARK_W-1:0] wr_lag;
  logic [MARK_W-1:0] link_lag;


  // Beats and links counted up to the fragment's marks are in the store
  assign wr_lag = wr_done_q - cf_head.wr_mark;
  assign link_lag = link_done_q - cf_head.link_mark;
  assign cf_done = cf_valid && !wr_lag[MARK_W-1] && !link_lag[MARK_W-1];
  assign cf_held = (hold_valid_q[0] && (hold_fid_q[0] == cf_head.fid)) ||
      (hold_valid_q[1] && (hold_fid_q[1] == cf_head.fid));
  assign pk_ok = pk_valid && !((hold_valid_q[0] && (hold_fid_q[0] == pk_head.fid)) ||
                                       (hold_valid_q[1] && (hold_fid_q[1] == pk_head.fid)));
  assign cf_desc_ok = cf_done && !cf_held;

  // A fragment whose held beat is not yet written joins the queue ahead of its descriptor
  assign park_req = cf_done && cf_held && pk_room;
  assign app_desc = cf_head.desc;

  assign dsel = dlock_q ? dsel_q : pk_ok;
  assign desc_req = dsel ? pk_ok : cf_desc_ok;
  assign desc = dsel ? pk_head.desc : cf_head.desc;
  assign desc_append = !dsel;

  assign pk_push = park_gnt;
  assign pk_pop = desc_gnt && dsel;
  assign cf_pop = (desc_gnt && !dsel) || park_gnt;
  assign elig_end = pk_valid ? pk_head.fid : proc_id_q;

  bnh_fifo #(
      .WIDTH($bits(close_t)),
      .DEPTH(CLOSE_DEPTH)
  ) u_cf (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (go && close),
      .push_data (close_rec),
      .push_ready(cf_room),
      .pop       (cf_pop),
      .pop_data  (cf_head),
      .pop_valid (cf_valid),
      .count     (cf_count)
  );

  assign pk_rec = '{desc: cf_head.desc, fid: cf_head.fid};

  bnh_fifo #(
      .WIDTH($bits(parked_t)),
      .DEPTH(2)
  ) u_pk (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (pk_push),
      .push_data (pk_rec),
      .push_ready(pk_room),
      .pop       (pk_pop),
      .pop_data  (pk_head),
      .pop_valid (pk_valid),
      .count     (pk_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_id_q <= '0;
      dsel_q    <= 1'b0;
      dlock_q   <= 1'b0;
    end else begin
      if (cf_pop) begin
        proc_id_q <= proc_id_q + FID_W'(1);
      end
      dsel_q  <= dsel;
      dlock_q <= desc_pres && !desc_gnt;
    end
  end

endmodule
