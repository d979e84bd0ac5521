// IRS block decoder: lane syndromes, BM, root count, Chien and Forney, then repacked data.
module bnh_irs_dec
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic hrx_dec_valid,
    input logic [BEAT_W-1:0] hrx_dec_data,
    input logic hrx_dec_first,
    input logic hrx_dec_last,
    input logic hrx_dec_trunc,
    input fec_mode_e hrx_dec_mode,
    input logic hqr_dec_en,  // taken with each burst's first beat, low drops the burst's keeps
    input logic [KEEP_CNT_W-1:0] hqr_dec_limit,  // taken with each burst's first beat
    output logic dec_rxc_valid,
    output logic [BEAT_W-1:0] dec_rxc_data,
    output logic [BEAT_BYTES-1:0] dec_rxc_fail,
    output logic [BEAT_BYTES-1:0] dec_rxc_suspect,
    output logic [BEAT_BYTES-1:0] dec_rxc_kept,
    output logic dec_rxc_first,
    output logic dec_rxc_last,
    output logic dec_la_stat_valid,
    output dec_stat_t dec_la_stat,
    output cnt_inc_t dec_csr_cnt,
    output logic dec_hqr_valid,
    output keep_cw_t dec_hqr_cw,
    output logic [BLK_CW_CNT_W-1:0] dec_hqr_kept_inc,  // codewords kept, per block
    output logic [BLK_CW_CNT_W-1:0] dec_hqr_notkept_inc  // failed codewords not kept, per block
);

  localparam int unsigned D = IRS_DEPTH;
  localparam int unsigned P = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned P_LOG = $clog2(P);
  localparam int unsigned BLOCK_BEATS = SLOTS / P;
  localparam int unsigned BIDX_W = $clog2(BLOCK_BEATS);
  localparam int unsigned NBEAT_W = BIDX_W + 1;
  localparam int unsigned RAM_DEPTH = 256;  // beats, circular
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned DESC_AW = $clog2(DESC_DEPTH);
  localparam int unsigned COUNT_PAR = 16;  // root count slots per cycle
  localparam int unsigned COUNT_CYCLES = SLOTS / COUNT_PAR;
  localparam int unsigned COUNT_CW = $clog2(COUNT_CYCLES);
  localparam int unsigned LANE_W = $clog2(D) + 1;

  typedef logic [BEAT_BYTES-1:0][SYM_W-1:0] beat_t;
  typedef logic [LAM_N-1:0][SYM_W-1:0] lam_t;
  typedef logic [RS_T_MAX-1:0][SYM_W-1:0] om_t;

  typedef struct packed {
    logic [RAM_AW-1:0]     base;    // buffer address of beat 0
    fec_mode_e             mode;
    logic                  coded;
    logic                  trunc;   // every codeword reported failed
    logic [NBEAT_W-1:0]    beats;   // beats received
    logic                  rfirst;  // first block of the region
    logic                  rlast;   // last block of the region
    logic                  harq;    // HARQ on for the region
    logic [KEEP_CNT_W-1:0] limit;   // codewords the kept store takes in the region
    logic [IRS_BLK_W-1:0]  index;   // block of the region
  } desc_t;

  // INPUT REGISTER
  logic                       in_valid_q;
  beat_t                      in_data_q;
  logic                       in_first_q;
  logic                       in_last_q;
  logic                       in_trunc_q;
  fec_mode_e                  in_mode_q;

  // HARQ settings of the region of the registered beat
  logic                       in_harq_q;
  logic      [KEEP_CNT_W-1:0] in_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_trunc_q <= 1'b0;
      in_mode_q  <= MODE_OFF;
      in_harq_q  <= 1'b0;
      in_limit_q <= '0;
    end else begin
      in_valid_q <= hrx_dec_valid;
      if (hrx_dec_valid) begin
        in_first_q <= hrx_dec_first;
        in_last_q  <= hrx_dec_last;
        in_trunc_q <= hrx_dec_trunc;
        in_mode_q  <= hrx_dec_mode;
      end
      if (hrx_dec_valid && hrx_dec_first) begin
        in_harq_q  <= hqr_dec_en;
        in_limit_q <= hqr_dec_limit;
      end else if (!hqr_dec_en) begin
        in_harq_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hrx_dec_valid) begin
      in_data_q <= hrx_dec_data;
    end
  end

  // BLOCK TRACKING
  fec_mode_e                 region_mode_q;
  logic      [   BIDX_W-1:0] bidx_q;
  logic      [   RAM_AW-1:0] wr_ptr_q;
  logic      [   RAM_AW-1:0] blk_base_q;
  logic                      region_head_q;  // next block is the region's first
  logic      [IRS_BLK_W-1:0] blk_index_q;
  logic      [IRS_BLK_W-1:0] blk_index;
  fec_mode_e                 blk_mode;
  logic      [   BIDX_W-1:0] blk_beat;
  logic                      blk_coded;
  logic                      blk_end;
  logic                      blk_trunc;
  beat_t                     wr_beat;
  desc_t                     push_desc;

  assign blk_mode = in_first_q ? in_mode_q : region_mode_q;
  assign blk_beat = in_first_q ? '0 : bidx_q;
  assign blk_index = in_first_q ? '0 : blk_index_q;
  assign blk_coded = blk_mode != MODE_OFF;
  assign blk_end = in_valid_q && ((blk_beat == BIDX_W'(BLOCK_BEATS - 1)) || in_last_q);
  assign blk_trunc = blk_coded && in_last_q && (in_trunc_q || (blk_beat != BIDX_W'(BLOCK_BEATS - 1)));

  // Pad slot forced to zero
  always_comb begin
    wr_beat = in_data_q;
    if (blk_coded && (blk_beat == '0)) begin
      for (int unsigned lane = 0; lane < D; lane++) begin
        wr_beat[P*lane] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_mode_q <= MODE_OFF;
      bidx_q        <= '0;
      wr_ptr_q      <= '0;
      blk_base_q    <= '0;
      region_head_q <= 1'b0;
      blk_index_q   <= '0;
    end else if (in_valid_q) begin
      region_mode_q <= blk_mode;
      wr_ptr_q      <= wr_ptr_q + RAM_AW'(1);
      if (blk_beat == '0) begin
        blk_base_q <= wr_ptr_q;
      end
      blk_index_q <= blk_end ? (blk_index + IRS_BLK_W'(1)) : blk_index;
      if (blk_end) begin
        bidx_q        <= '0;
        region_head_q <= 1'b0;
      end else begin
        bidx_q        <= blk_beat + BIDX_W'(1);
        region_head_q <= in_first_q || region_head_q;
      end
    end
  end

  assign push_desc = '{
          base: (blk_beat == '0) ? wr_ptr_q : blk_base_q,
          mode: blk_mode,
          coded: blk_coded,
          trunc: blk_trunc,
          beats: NBEAT_W'(blk_beat) + NBEAT_W'(1),
          rfirst: in_first_q || region_head_q,
          rlast: in_last_q,
          harq: in_harq_q,
          limit: in_limit_q,
          index: blk_index
      };

  // DELAY BUFFER
  logic               rd_en;
  logic  [RAM_AW-1:0] rd_addr;
  beat_t              rd_beat;

  bnh_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (in_valid_q),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_beat),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_beat)
  );

  // SYNDROMES AND BM
  logic bm_start_q;
  logic bm_store_q;  // the block's syndromes go to the store
  logic bm_busy_q;
  logic bm_done_q;  // result waits for the root count stage
  logic cnt_load;
  logic [5:0] bm_iter_q;
  logic [5:0] bm_roots;  // 2t of the running block
  fec_mode_e bm_mode_q;

  logic [D-1:0][HARQ_SYN_MAX-1:0][SYM_W-1:0] syn_all;
  logic [D-1:0][PAR_MAX-1:0][SYM_W-1:0] syn;
  lam_t [D-1:0] bm_lam;
  om_t [D-1:0] bm_om;
  logic [D-1:0][5:0] bm_len;

  assign bm_roots = mode_roots(bm_mode_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_start_q <= 1'b0;
      bm_store_q <= 1'b0;
      bm_busy_q  <= 1'b0;
      bm_done_q  <= 1'b0;
      bm_iter_q  <= '0;
      bm_mode_q  <= MODE_OFF;
    end else begin
      bm_start_q <= blk_end && blk_coded && !blk_trunc;
      bm_store_q <= blk_end && blk_coded && !blk_trunc && in_harq_q;
      if (blk_end && blk_coded && !blk_trunc) begin
        bm_mode_q <= blk_mode;
      end
      if (bm_busy_q && (bm_iter_q == bm_roots - 6'd1)) begin
        bm_done_q <= 1'b1;
      end else if (cnt_load) begin
        bm_done_q <= 1'b0;
      end
      if (bm_start_q) begin
        bm_busy_q <= 1'b1;
        bm_iter_q <= 6'd1;
      end else if (bm_busy_q) begin
        bm_iter_q <= bm_iter_q + 6'd1;
        if (bm_iter_q == bm_roots - 6'd1) begin
          bm_busy_q <= 1'b0;
        end
      end
    end
  end

  for (genvar lane = 0; lane < D; lane++) begin : g_front
    logic [P-1:0][SYM_W-1:0] lane_sym;

    for (genvar m = 0; m < P; m++) begin : g_sym
      assign lane_sym[m] = wr_beat[P*lane+m];
    end

    // S_0 to S_47 in every mode; the BM takes the first 2t
    bnh_rs_syndrome #(
        .P      (P),
        .NUM_SYN(HARQ_SYN_MAX)
    ) u_syndrome (
        .clk        (clk),
        .rst_n      (rst_n),
        .beat_en    (in_valid_q && blk_coded),
        .block_start(blk_beat == '0),
        .sym        (lane_sym),
        .syn        (syn_all[lane])
    );

    assign syn[lane] = syn_all[lane][PAR_MAX-1:0];

    bnh_rs_bm u_bm (
        .clk   (clk),
        .rst_n (rst_n),
        .start (bm_start_q),
        .step  (bm_busy_q),
        .mode  (bm_mode_q),
        .syn   (syn[lane]),
        .lambda(bm_lam[lane]),
        .omega (bm_om[lane]),
        .len   (bm_len[lane])
    );
  end

  // ROOT COUNT
  logic                     cnt_busy_q;
  logic [COUNT_CW-1:0]      cnt_cyc_q;
  logic                     cnt_fin1_q;
  logic                     cnt_fin2_q;
  logic [       D-1:0][8:0] roots;

  lam_t [       D-1:0]      pend_lam_q;
  om_t  [       D-1:0]      pend_om_q;
  logic [       D-1:0][5:0] pend_len_q;
  logic [       D-1:0]      pend_fail_q;
  logic                     pend_done_q;  // count done, waits for the ready stage
  logic [       D-1:0]      pend_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_busy_q <= 1'b0;
      cnt_cyc_q  <= '0;
      cnt_fin1_q <= 1'b0;
      cnt_fin2_q <= 1'b0;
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
    end
  end

  for (genvar lane = 0; lane < D; lane++) begin : g_count
    logic [4:0] degree;

    bnh_rs_root_count #(
        .C(COUNT_PAR)
    ) u_count (
        .clk   (clk),
        .rst_n (rst_n),
        .load  (cnt_load),
        .run   (cnt_busy_q),
        .lam_in(bm_lam[lane]),
        .roots (roots[lane])
    );

    // Highest nonzero locator coefficient
    always_comb begin
      degree = '0;
      for (int unsigned i = 1; i < LAM_N; i++) begin
        if (pend_lam_q[lane][i] != '0) begin
          degree = 5'(i);
        end
      end
    end

    assign pend_fail[lane] = (roots[lane] != 9'(pend_len_q[lane])) ||
        (6'(degree) != pend_len_q[lane]);
  end

  // READY STAGE
  logic              ready_valid_q;
  lam_t [D-1:0]      ready_lam_q;
  om_t  [D-1:0]      ready_om_q;
  logic [D-1:0]      ready_fail_q;
  logic [D-1:0][5:0] ready_len_q;
  logic              ready_load;
  logic              ready_take;

  assign ready_load = pend_done_q && !ready_valid_q;

  // After a drop in t the BM can finish before the count stage is free
  assign cnt_load   = bm_done_q && !cnt_busy_q && !cnt_fin1_q && !cnt_fin2_q && !pend_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_done_q   <= 1'b0;
      pend_fail_q   <= '0;
      ready_valid_q <= 1'b0;
      ready_fail_q  <= '0;
      ready_len_q   <= '0;
    end else begin
      if (cnt_fin2_q) begin
        pend_done_q <= 1'b1;
        pend_fail_q <= pend_fail;
      end else if (ready_load) begin
        pend_done_q <= 1'b0;
      end
      if (ready_load) begin
        ready_valid_q <= 1'b1;
        ready_fail_q  <= pend_fail_q;
        ready_len_q   <= pend_len_q;
      end else if (ready_take) begin
        ready_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cnt_load) begin
      pend_lam_q <= bm_lam;
      pend_om_q  <= bm_om;
      pend_len_q <= bm_len;
    end
    if (ready_load) begin
      ready_lam_q <= pend_lam_q;
      ready_om_q  <= pend_om_q;
    end
  end

  // BLOCK QUEUE
  desc_t [DESC_DEPTH-1:0] desc_q;
  logic  [   DESC_AW-1:0] desc_wr_q;
  logic  [   DESC_AW-1:0] desc_rd_q;
  logic  [     DESC_AW:0] desc_cnt_q;
  desc_t                  head;
  logic                   head_valid;
  logic                   pop;

  // The HARQ enable falls at a link-down, which clears the kept store, so every block then queued
  // loses its keep. Its harq field still marks the syndromes it put in the store.
  logic  [DESC_DEPTH-1:0] desc_live_q;
  logic                   head_live;

  assign head_live = desc_live_q[desc_rd_q] && hqr_dec_en;

  assign head = desc_q[desc_rd_q];
  assign head_valid = desc_cnt_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_q  <= '0;
      desc_rd_q  <= '0;
      desc_cnt_q <= '0;
    end else begin
      if (blk_end) begin
        desc_wr_q <= desc_wr_q + DESC_AW'(1);
      end
      if (pop) begin
        desc_rd_q <= desc_rd_q + DESC_AW'(1);
      end
      desc_cnt_q <= desc_cnt_q + (DESC_AW + 1)'(blk_end) - (DESC_AW + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (blk_end) begin
      desc_q[desc_wr_q] <= push_desc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_live_q <= '0;
    end else if (!hqr_dec_en) begin
      desc_live_q <= '0;
    end else if (blk_end) begin
      desc_live_q[desc_wr_q] <= in_harq_q;
    end
  end

  // KEEP DECISION
  // A block's failed and suspect codewords are kept all or none, while the region's count stays
  // within its limit
  logic [         D-1:0] head_suspect;
  logic [    LANE_W-1:0] head_flagged;
  logic                  head_harq;
  logic                  head_keep;
  logic [KEEP_CNT_W-1:0] keep_base;
  logic [  KEEP_CNT_W:0] keep_sum;
  logic [KEEP_CNT_W-1:0] keep_total_q;

  assign head_harq = head.harq && head.coded && head_live;

  always_comb begin
    head_flagged = '0;
    for (int unsigned lane = 0; lane < D; lane++) begin
      head_suspect[lane] = head_harq && !head.trunc && (head.mode == MODE_RS249) &&
          !ready_fail_q[lane] && (ready_len_q[lane] == 6'(SUSPECT_T));
      head_flagged += LANE_W'(ready_fail_q[lane] || head_suspect[lane]);
    end
    if (head.trunc) begin
      head_flagged = LANE_W'(D);
    end
  end

  assign keep_base = head.rfirst ? '0 : keep_total_q;
  assign keep_sum = (KEEP_CNT_W + 1)'(keep_base) + (KEEP_CNT_W + 1)'(head_flagged);
  assign head_keep = head_harq && !head.trunc && (head_flagged != '0) &&
      (keep_sum <= (KEEP_CNT_W + 1)'(head.limit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_total_q <= '0;
    end else if (pop) begin
      keep_total_q <= head_keep ? KEEP_CNT_W'(keep_sum) : keep_base;
    end
  end

  // OUTPUT SEQUENCER
  logic                    act_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The HARQ settings are read at the head of the queue only
  desc_t                   cur_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [BIDX_W-1:0] ob_q;
  logic       [     D-1:0] cur_fail_q;
  logic       [     D-1:0] cur_suspect_q;
  logic                    cur_keep_q;
  logic                    cur_stored_q;  // syndromes in the store
  logic                    cur_capture_q;  // kept with a suspect codeword
  logic       [BIDX_W-1:0] cur_last_ob;
  logic       [BIDX_W-1:0] cur_read_last;
  logic       [BIDX_W-1:0] cur_data_last;
  logic                    cur_part;
  logic                    head_ready;
  logic                    issue_last;
  logic                    issue_data;
  slot_beat_e              issue_type;

  assign cur_data_last = BIDX_W'(mode_k(cur_q.mode) >> P_LOG);
  assign cur_part = (mode_k(cur_q.mode) & 8'(P - 1)) != 8'(P - 1);

  // Beats read per block: received beats, data beats only when coded
  logic [BIDX_W-1:0] cur_got_last;

  assign cur_got_last = BIDX_W'(cur_q.beats - NBEAT_W'(1));
  assign cur_last_ob = !cur_q.coded ? cur_got_last :
      (cur_q.trunc && (cur_got_last < cur_data_last)) ? cur_got_last : cur_data_last;
  // A kept suspect needs every slot searched, so its block also reads its parity beats. The added
  // beats go through Chien and Forney and not to the packer.
  assign cur_read_last = cur_capture_q ? BIDX_W'(BLOCK_BEATS - 1) : cur_last_ob;
  assign issue_last = act_q && (ob_q == cur_read_last);
  assign issue_data = act_q && (ob_q <= cur_last_ob);

  // A region's last block is never chained, so that a flush beat has a free output cycle
  assign head_ready = head_valid && (!head.coded || head.trunc || ready_valid_q);
  assign pop = head_ready && (!act_q || (issue_last && !cur_q.rlast));
  assign ready_take = pop && head.coded && !head.trunc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q         <= 1'b0;
      ob_q          <= '0;
      cur_fail_q    <= '0;
      cur_q         <= '0;
      cur_suspect_q <= '0;
      cur_stored_q  <= 1'b0;
      cur_capture_q <= 1'b0;
    end else if (pop) begin
      act_q         <= 1'b1;
      ob_q          <= '0;
      cur_q         <= head;
      cur_fail_q    <= !head.coded ? '0 : head.trunc ? '1 : ready_fail_q;
      cur_suspect_q <= head_suspect;
      cur_stored_q  <= head.harq && head.coded && !head.trunc;
      cur_capture_q <= head_keep && (head_suspect != '0);
    end else if (issue_last) begin
      act_q <= 1'b0;
    end else if (act_q) begin
      ob_q <= ob_q + BIDX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_keep_q <= 1'b0;
    end else if (pop) begin
      cur_keep_q <= head_keep;
    end else if (!hqr_dec_en) begin
      cur_keep_q <= 1'b0;
    end
  end

  always_comb begin
    if (!cur_q.coded) begin
      issue_type = SB_PLAIN;
    end else if (ob_q == '0) begin
      issue_type = SB_FIRST;
    end else if ((ob_q == cur_data_last) && cur_part) begin
      issue_type = SB_PART;
    end else begin
      issue_type = SB_FULL;
    end
  end

  assign rd_en   = issue_data;
  assign rd_addr = cur_q.base + RAM_AW'(ob_q);

  // BLOCK STATISTICS
  logic [LANE_W-1:0] stat_failed;
  logic [LANE_W-1:0] stat_cw_corrected;
  logic [       8:0] stat_symbols;

  always_comb begin
    stat_failed = '0;
    stat_cw_corrected = '0;
    stat_symbols = '0;
    for (int unsigned lane = 0; lane < D; lane++) begin
      if (ready_fail_q[lane]) begin
        stat_failed += LANE_W'(1);
      end else begin
        stat_symbols += 9'(ready_len_q[lane]);
        if (ready_len_q[lane] != '0) begin
          stat_cw_corrected += LANE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_la_stat_valid   <= 1'b0;
      dec_la_stat         <= '0;
      dec_csr_cnt         <= '0;
      dec_hqr_kept_inc    <= '0;
      dec_hqr_notkept_inc <= '0;
    end else begin
      dec_la_stat_valid   <= pop && head.coded;
      dec_csr_cnt         <= '0;
      dec_hqr_kept_inc    <= '0;
      dec_hqr_notkept_inc <= '0;
      if (pop && head_keep) begin
        dec_hqr_kept_inc <= BLK_CW_CNT_W'(head_flagged);
      end
      if (pop && head_harq && !head_keep) begin
        dec_hqr_notkept_inc <= head.trunc ? BLK_CW_CNT_W'(D) : BLK_CW_CNT_W'(stat_failed);
      end
      if (pop && head.coded) begin
        dec_la_stat.codewords <= 5'(D);
        if (head.trunc) begin
          dec_la_stat.corrected <= '0;
          dec_la_stat.failed    <= 5'(D);
          dec_csr_cnt[CNT_CW_FAILED] <= CNT_INC_W'(D);
        end else begin
          dec_la_stat.corrected <= stat_symbols;
          dec_la_stat.failed    <= 5'(stat_failed);
          dec_csr_cnt[CNT_CW_CORRECTED] <= CNT_INC_W'(stat_cw_corrected);
          dec_csr_cnt[CNT_CW_FAILED]    <= CNT_INC_W'(stat_failed);
          dec_csr_cnt[CNT_SYM_CORRECTED] <= CNT_INC_W'(stat_symbols);
        end
      end
    end
  end

  // CHIEN AND FORNEY
  logic [D-1:0][P-1:0][SYM_W-1:0] lane_err;

  for (genvar lane = 0; lane < D; lane++) begin : g_chien
    bnh_rs_chien_forney #(
        .P(P)
    ) u_chien (
        .clk   (clk),
        .rst_n (rst_n),
        .load  (act_q && (ob_q == '0)),
        .run   (act_q),
        .mode  (cur_q.mode),
        .lam_in(ready_lam_q[lane]),
        .om_in (ready_om_q[lane]),
        .err   (lane_err[lane])
    );
  end

  // CORRECTION PIPELINE
  typedef struct packed {
    logic                 valid;    // data beat for the packer
    slot_beat_e           btype;
    logic                 rfirst;
    logic                 rlast;
    logic                 correct;  // coded and decoded, FEC off beats pass unchanged
    logic [D-1:0]         fail;
    logic [D-1:0]         suspect;
    logic                 keep;
    logic                 chien;    // any beat read, added parity beats included
    logic                 first;
    logic                 last;     // last beat read for the block
    logic [BIDX_W-1:0]    beat;
    logic                 stored;
    logic                 capture;
    fec_mode_e            mode;
    logic [IRS_BLK_W-1:0] index;
  } tag_t;

  tag_t tag_q[3];
  beat_t data_2_q;
  beat_t data_3_q;
  beat_t corrected;
  logic [BEAT_BYTES-1:0] byte_fail;
  logic [BEAT_BYTES-1:0] byte_suspect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < 3; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= '{
          valid: issue_data,
          btype: issue_type,
          rfirst: cur_q.rfirst && (ob_q == '0),
          rlast: cur_q.rlast && issue_data && (ob_q == cur_last_ob),
          correct: cur_q.coded,
          fail: cur_fail_q,
          suspect: cur_suspect_q,
          keep: cur_keep_q && hqr_dec_en,
          chien: act_q,
          first: ob_q == '0,
          last: issue_last,
          beat: ob_q,
          stored: cur_stored_q,
          capture: cur_capture_q,
          mode: cur_q.mode,
          index: cur_q.index
      };
      tag_q[1] <= tag_q[0];
      tag_q[2] <= tag_q[1];
      if (!hqr_dec_en) begin
        tag_q[1].keep <= 1'b0;
        tag_q[2].keep <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[0].valid) begin
      data_2_q <= rd_beat;
    end
    if (tag_q[1].valid) begin
      data_3_q <= data_2_q;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < D; lane++) begin
      for (int unsigned m = 0; m < P; m++) begin
        corrected[P*lane+m] = data_3_q[P*lane+m] ^
            ((tag_q[2].correct && !tag_q[2].fail[lane]) ? lane_err[lane][m] : '0);
        byte_fail[P*lane+m] = tag_q[2].fail[lane];
        byte_suspect[P*lane+m] = tag_q[2].suspect[lane];
      end
    end
  end

  bnh_irs_dec_pack #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (tag_q[2].valid),
      .in_type    (tag_q[2].btype),
      .in_first   (tag_q[2].rfirst),
      .in_last    (tag_q[2].rlast),
      .in_data    (corrected),
      .in_fail    (byte_fail),
      .in_suspect (byte_suspect),
      .in_keep    (tag_q[2].keep),
      .out_valid  (dec_rxc_valid),
      .out_data   (dec_rxc_data),
      .out_fail   (dec_rxc_fail),
      .out_suspect(dec_rxc_suspect),
      .out_kept   (dec_rxc_kept),
      .out_first  (dec_rxc_first),
      .out_last   (dec_rxc_last)
  );

  // KEPT CODEWORDS
  bnh_irs_dec_keep #(
      .IRS_DEPTH(IRS_DEPTH)
  ) u_keep (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (!hqr_dec_en),
      .snap_en      (bm_store_q),
      .snap_syn     (syn_all),
      .beat_valid   (tag_q[2].chien),
      .beat_first   (tag_q[2].first),
      .beat_last    (tag_q[2].last),
      .beat_index   (tag_q[2].beat),
      .beat_err     (lane_err),
      .blk_stored   (tag_q[2].stored),
      .blk_keep     (tag_q[2].keep && hqr_dec_en),
      .blk_capture  (tag_q[2].capture),
      .blk_fail     (tag_q[2].fail),
      .blk_suspect  (tag_q[2].suspect),
      .blk_mode     (tag_q[2].mode),
      .blk_index    (tag_q[2].index),
      .dec_hqr_valid(dec_hqr_valid),
      .dec_hqr_cw   (dec_hqr_cw)
  );

endmodule
