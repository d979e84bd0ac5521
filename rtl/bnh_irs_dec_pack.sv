// Drops pad and parity slots from corrected beats and packs the data bytes into whole beats.
module bnh_irs_dec_pack
  import bnh_pkg::*;
  import bnh_rs_pkg::*;
#(
    parameter int unsigned IRS_DEPTH = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  slot_beat_e                  in_type,
    input  logic                        in_first,     // first slot beat of the region
    input  logic                        in_last,      // last slot beat of the region
    input  logic       [    BEAT_W-1:0] in_data,
    input  logic       [BEAT_BYTES-1:0] in_fail,
    input  logic       [BEAT_BYTES-1:0] in_suspect,
    input  logic                        in_keep,      // kept block
    output logic                        out_valid,
    output logic       [    BEAT_W-1:0] out_data,
    output logic       [BEAT_BYTES-1:0] out_fail,
    output logic       [BEAT_BYTES-1:0] out_suspect,
    output logic       [BEAT_BYTES-1:0] out_kept,
    output logic                        out_first,
    output logic                        out_last
);

  localparam int unsigned P = BEAT_BYTES / IRS_DEPTH;
  localparam int unsigned CNT_W = $clog2(BEAT_BYTES) + 1;
  localparam int unsigned TOTAL_W = CNT_W + 1;

  typedef logic [BEAT_BYTES-1:0][SYM_W-1:0] beat_t;
  typedef logic [2*BEAT_BYTES-1:0][SYM_W-1:0] window_t;

  // Per-byte marks of kept codewords, carried beside the failure flags
  typedef struct packed {
    logic [BEAT_BYTES-1:0] suspect;
    logic [BEAT_BYTES-1:0] keep;
  } mark_t;

  typedef struct packed {
    logic [2*BEAT_BYTES-1:0] suspect;
    logic [2*BEAT_BYTES-1:0] keep;
  } window_mark_t;

  // COMPACTION
  beat_t                  beat_in;
  beat_t                  compact;
  logic  [BEAT_BYTES-1:0] compact_fail;
  logic  [BEAT_BYTES-1:0] compact_suspect;
  mark_t                  compact_mark;
  logic  [     CNT_W-1:0] compact_bytes;

  assign beat_in = in_data;

  always_comb begin
    compact = '0;
    compact_fail = '0;
    compact_suspect = '0;
    case (in_type)
      SB_FIRST: begin
        compact_bytes = CNT_W'(BEAT_BYTES - IRS_DEPTH);
        for (int unsigned lane = 0; lane < IRS_DEPTH; lane++) begin
          for (int unsigned j = 1; j < P; j++) begin
            compact[(P-1)*lane+j-1] = beat_in[P*lane+j];
            compact_fail[(P-1)*lane+j-1] = in_fail[P*lane+j];
            compact_suspect[(P-1)*lane+j-1] = in_suspect[P*lane+j];
          end
        end
      end
      SB_PART: begin
        compact_bytes = CNT_W'(2 * IRS_DEPTH);
        for (int unsigned lane = 0; lane < IRS_DEPTH; lane++) begin
          for (int unsigned j = 0; j < 2; j++) begin
            compact[2*lane+j] = beat_in[P*lane+j];
            compact_fail[2*lane+j] = in_fail[P*lane+j];
            compact_suspect[2*lane+j] = in_suspect[P*lane+j];
          end
        end
      end
      default: begin
        compact_bytes = CNT_W'(BEAT_BYTES);
        compact = beat_in;
        compact_fail = in_fail;
        compact_suspect = in_suspect;
      end
    endcase
  end

  // A kept block's failed and suspect codewords are the kept ones
  assign compact_mark = '{
          suspect: compact_suspect,
          keep: in_keep ? (compact_fail | compact_suspect) : '0
      };

  logic                   pk_valid_q;
  logic                   pk_first_q;
  logic                   pk_last_q;
  beat_t                  pk_data_q;
  logic  [BEAT_BYTES-1:0] pk_fail_q;
  mark_t                  pk_mark_q;
  logic  [     CNT_W-1:0] pk_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid_q <= 1'b0;
      pk_first_q <= 1'b0;
      pk_last_q  <= 1'b0;
      pk_bytes_q <= '0;
    end else begin
      pk_valid_q <= in_valid;
      if (in_valid) begin
        pk_first_q <= in_first;
        pk_last_q  <= in_last;
        pk_bytes_q <= compact_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pk_data_q <= compact;
      pk_fail_q <= compact_fail;
      pk_mark_q <= compact_mark;
    end
  end

  // GEARBOX
  beat_t                           hold_q;
  logic         [  BEAT_BYTES-1:0] hold_fail_q;
  logic         [       CNT_W-2:0] hold_bytes_q;  // 0 to 63
  logic                            first_pend_q;
  logic                            spill_valid_q;
  beat_t                           spill_data_q;
  logic         [  BEAT_BYTES-1:0] spill_fail_q;
  mark_t                           hold_mark_q;
  mark_t                           spill_mark_q;

  window_t                         window;
  logic         [2*BEAT_BYTES-1:0] window_fail;
  window_mark_t                    window_mark;
  mark_t                           window_mark_lo;
  mark_t                           window_mark_hi;
  logic         [     TOTAL_W-1:0] total;
  logic                            full_beat;
  logic                            rest;
  logic                            emit;

  // Bytes above hold_bytes_q are kept zero, so an OR places the new bytes
  assign window = {beat_t'(0), hold_q} | (window_t'(pk_data_q) << {hold_bytes_q, 3'b000});
  assign window_fail = {(BEAT_BYTES)'(0), hold_fail_q} |
      ((2 * BEAT_BYTES)'(pk_fail_q) << hold_bytes_q);
  assign window_mark = '{
          suspect: {
          (BEAT_BYTES)'(0)
          ,
          hold_mark_q.suspect
          } | (
          (2 * BEAT_BYTES)'(pk_mark_q.suspect) << hold_bytes_q
          ),
          keep: {
          (BEAT_BYTES)'(0)
          ,
          hold_mark_q.keep
          } | (
          (2 * BEAT_BYTES)'(pk_mark_q.keep) << hold_bytes_q
          )
      };
  assign window_mark_lo = '{
          suspect: window_mark.suspect[BEAT_BYTES-1:0],
          keep: window_mark.keep[BEAT_BYTES-1:0]
      };
  assign window_mark_hi = '{
          suspect: window_mark.suspect[2*BEAT_BYTES-1:BEAT_BYTES],
          keep: window_mark.keep[2*BEAT_BYTES-1:BEAT_BYTES]
      };
  assign total = TOTAL_W'(hold_bytes_q) + TOTAL_W'(pk_bytes_q);
  assign full_beat = total >= TOTAL_W'(BEAT_BYTES);
  assign rest = full_beat ? (total != TOTAL_W'(BEAT_BYTES)) : (total != '0);
  assign emit = pk_valid_q && (full_beat || (pk_last_q && rest));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_bytes_q  <= '0;
      first_pend_q  <= 1'b0;
      spill_valid_q <= 1'b0;
    end else begin
      if (pk_valid_q) begin
        first_pend_q <= (first_pend_q || pk_first_q) && !emit;
        if (pk_last_q) begin
          hold_bytes_q <= '0;
        end else if (full_beat) begin
          hold_bytes_q <= (CNT_W - 1)'(total - TOTAL_W'(BEAT_BYTES));
        end else begin
          hold_bytes_q <= (CNT_W - 1)'(total);
        end
      end
      spill_valid_q <= pk_valid_q && pk_last_q && full_beat && rest;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= '0;
      hold_fail_q <= '0;
      hold_mark_q <= '0;
    end else if (pk_valid_q) begin
      if (pk_last_q) begin
        hold_q      <= '0;
        hold_fail_q <= '0;
        hold_mark_q <= '0;
      end else if (full_beat) begin
        hold_q      <= window[2*BEAT_BYTES-1:BEAT_BYTES];
        hold_fail_q <= window_fail[2*BEAT_BYTES-1:BEAT_BYTES];
        hold_mark_q <= window_mark_hi;
      end else begin
        hold_q      <= window[BEAT_BYTES-1:0];
        hold_fail_q <= window_fail[BEAT_BYTES-1:0];
        hold_mark_q <= window_mark_lo;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pk_valid_q && pk_last_q && full_beat && rest) begin
      spill_data_q <= window[2*BEAT_BYTES-1:BEAT_BYTES];
      spill_fail_q <= window_fail[2*BEAT_BYTES-1:BEAT_BYTES];
      spill_mark_q <= window_mark_hi;
    end
  end

  // OUTPUT REGISTER
  mark_t out_mark;

  assign out_mark = spill_valid_q ? spill_mark_q : window_mark_lo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= spill_valid_q || emit;
      if (spill_valid_q) begin
        out_first <= 1'b0;
        out_last  <= 1'b1;
      end else begin
        out_first <= emit && (first_pend_q || pk_first_q);
        out_last  <= emit && pk_last_q && !(full_beat && rest);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spill_valid_q) begin
      out_data <= spill_data_q;
      out_fail <= spill_fail_q;
    end else if (emit) begin
      out_data <= window[BEAT_BYTES-1:0];
      out_fail <= window_fail[BEAT_BYTES-1:0];
    end
    if (spill_valid_q || emit) begin
      out_suspect <= out_mark.suspect;
      out_kept    <= out_mark.keep;
    end
  end

endmodule
