// Kept codewords of the IRS decoder: block syndromes, suspect corrections and kept-store offers.
module bnh_irs_dec_keep
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter  int unsigned IRS_DEPTH = 16,
    localparam int unsigned D         = IRS_DEPTH,
    localparam int unsigned P         = BEAT_BYTES / IRS_DEPTH,
    localparam int unsigned BIDX_W    = $clog2(SLOTS / P),
    localparam int unsigned SYN_W     = HARQ_SYN_MAX * SYM_W     // syndromes of one lane
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,          // link-down
    input  logic                                  snap_en,        // BM start, stored block
    input  logic      [         D-1:0][SYN_W-1:0] snap_syn,
    input  logic                                  beat_valid,     // Chien beat at stage 3
    input  logic                                  beat_first,
    input  logic                                  beat_last,      // last beat read
    input  logic      [    BIDX_W-1:0]            beat_index,
    input  logic      [BEAT_BYTES-1:0][SYM_W-1:0] beat_err,       // byte P * lane + m
    input  logic                                  blk_stored,     // syndromes stored
    input  logic                                  blk_keep,
    input  logic                                  blk_capture,    // kept with a suspect
    input  logic      [         D-1:0]            blk_fail,
    input  logic      [         D-1:0]            blk_suspect,
    input  fec_mode_e                             blk_mode,
    input  logic      [ IRS_BLK_W-1:0]            blk_index,
    output logic                                  dec_hqr_valid,
    output keep_cw_t                              dec_hqr_cw
);

  localparam int unsigned P_LOG = $clog2(P);
  localparam int unsigned LANE_AW = $clog2(D);
  localparam int unsigned SYN_WORDS = 64;  // lane entries of the syndrome store
  localparam int unsigned SYN_BLOCKS = SYN_WORDS / D;
  localparam int unsigned SLOT_W = $clog2(SYN_BLOCKS);
  localparam int unsigned FIX_CNT_W = $clog2(SUSPECT_T + 1);

  typedef logic [HARQ_SYN_MAX-1:0][SYM_W-1:0] lane_syn_t;

  typedef struct packed {
    logic [SUSPECT_T-1:0][SYM_W-1:0] pos;  // slots in increasing order
    logic [SUSPECT_T-1:0][SYM_W-1:0] val;
    logic [FIX_CNT_W-1:0]            cnt;
  } fix_t;

  // SYNDROME SNAPSHOT
  // The next block's first beat can overwrite the accumulators right after the BM start, so every
  // lane is copied at once and then written to the store one lane per cycle.
  lane_syn_t [      D-1:0] snap_q;
  logic                    drain_act_q;
  logic      [LANE_AW-1:0] drain_lane_q;
  logic      [ SLOT_W-1:0] drain_slot_q;
  logic      [ SLOT_W-1:0] snap_slot_q;  // slot of the next stored block

  always_ff @(posedge clk) begin
    if (snap_en) begin
      snap_q <= snap_syn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_act_q  <= 1'b0;
      drain_lane_q <= '0;
      drain_slot_q <= '0;
      snap_slot_q  <= '0;
    end else if (snap_en) begin
      drain_act_q  <= 1'b1;
      drain_lane_q <= '0;
      drain_slot_q <= snap_slot_q;
      snap_slot_q  <= snap_slot_q + SLOT_W'(1);
    end else if (drain_act_q) begin
      drain_lane_q <= drain_lane_q + LANE_AW'(1);
      if (drain_lane_q == LANE_AW'(D - 1)) begin
        drain_act_q <= 1'b0;
      end
    end
  end

  // SYNDROME STORE
  logic                           rd_en;
  logic      [SLOT_W+LANE_AW-1:0] rd_addr;
  lane_syn_t                      rd_syn;

  bnh_ram_1r1w #(
      .DEPTH(SYN_WORDS),
      .WIDTH(SYN_W)
  ) u_syn_ram (
      .clk    (clk),
      .wr_en  (drain_act_q),
      .wr_addr({drain_slot_q, drain_lane_q}),
      .wr_data(snap_q[drain_lane_q]),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_syn)
  );

  // SUSPECT CORRECTIONS
  // Chien and Forney report error values in slot order; the first three are kept per lane
  fix_t [D-1:0] fix_q;
  fix_t [D-1:0] fix_next;

  always_comb begin
    for (int unsigned lane = 0; lane < D; lane++) begin
      fix_t fix;
      fix = beat_first ? '0 : fix_q[lane];
      for (int unsigned m = 0; m < P; m++) begin
        if ((beat_err[P*lane+m] != '0) && (fix.cnt < FIX_CNT_W'(SUSPECT_T))) begin
          fix.pos[fix.cnt] = {beat_index, P_LOG'(m)};
          fix.val[fix.cnt] = beat_err[P*lane+m];
          fix.cnt += FIX_CNT_W'(1);
        end
      end
      fix_next[lane] = fix;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && blk_capture) begin
      fix_q <= fix_next;
    end
  end

  // OFFER ROUND
  // A kept block offers its failed and suspect lanes, one lane a cycle, once its read-out is over.
  // A link-down ends the round and drops the offers on their way out, because the kept store has
  // been cleared.
  logic                      round_start;
  logic                      round_act_q;
  logic      [  LANE_AW-1:0] round_lane_q;
  logic      [   SLOT_W-1:0] rd_slot_q;  // slot of the next stored block to end its read-out
  logic      [   SLOT_W-1:0] bank_slot_q;
  fix_t      [        D-1:0] bank_fix_q;
  logic      [        D-1:0] bank_offer_q;
  logic      [        D-1:0] bank_suspect_q;
  fec_mode_e                 bank_mode_q;
  logic      [IRS_BLK_W-1:0] bank_index_q;

  assign round_start = beat_valid && beat_last && blk_stored && blk_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_q    <= '0;
      round_act_q  <= 1'b0;
      round_lane_q <= '0;
    end else begin
      if (beat_valid && beat_last && blk_stored) begin
        rd_slot_q <= rd_slot_q + SLOT_W'(1);
      end
      if (round_start) begin
        round_act_q  <= 1'b1;
        round_lane_q <= '0;
      end else if (flush) begin
        round_act_q <= 1'b0;
      end else if (round_act_q) begin
        round_lane_q <= round_lane_q + LANE_AW'(1);
        if (round_lane_q == LANE_AW'(D - 1)) begin
          round_act_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round_start) begin
      bank_slot_q    <= rd_slot_q;
      bank_fix_q     <= blk_capture ? fix_next : '0;
      bank_offer_q   <= blk_fail | blk_suspect;
      bank_suspect_q <= blk_suspect;
      bank_mode_q    <= blk_mode;
      bank_index_q   <= blk_index;
    end
  end

  assign rd_en   = round_act_q && bank_offer_q[round_lane_q];
  assign rd_addr = {bank_slot_q, round_lane_q};

  // OFFER OUTPUT
  logic                    offer_valid_q;
  logic      [LANE_AW-1:0] offer_lane_q;
  lane_syn_t               offer_syn;
  logic                    offer_suspect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_lane_q  <= '0;
    end else begin
      offer_valid_q <= rd_en && !flush;
      if (rd_en) begin
        offer_lane_q <= round_lane_q;
      end
    end
  end

  // S_0 to S_(2t+15) of the mode, the rest zero
  always_comb begin
    for (int unsigned i = 0; i < HARQ_SYN_MAX; i++) begin
      offer_syn[i] = (7'(i) < 7'(mode_roots(bank_mode_q)) + 7'(IR_VALUES)) ? rd_syn[i] : '0;
    end
  end

  assign offer_suspect = bank_suspect_q[offer_lane_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_hqr_valid <= 1'b0;
    end else begin
      dec_hqr_valid <= offer_valid_q && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_valid_q) begin
      dec_hqr_cw.syn     <= offer_syn;
      dec_hqr_cw.fix_pos <= offer_suspect ? bank_fix_q[offer_lane_q].pos : '0;
      dec_hqr_cw.fix_val <= offer_suspect ? bank_fix_q[offer_lane_q].val : '0;
      dec_hqr_cw.suspect <= offer_suspect;
      dec_hqr_cw.mode    <= bank_mode_q;
      dec_hqr_cw.block   <= bank_index_q;
      dec_hqr_cw.lane    <= LANE_IDX_W'(offer_lane_q);
    end
  end

endmodule
