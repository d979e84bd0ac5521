// Peer-held list: the latest request's ranges swept into a held bitmap that answers 64 seqs a cycle.
module bnh_harq_tx_held
  import bnh_pkg::*;
#(
    parameter  int unsigned WINDOW       = 8192,
    parameter  int unsigned RANGE_BEATS  = 66,
    localparam int unsigned BEAT_WORDS   = BEAT_BYTES / 4,
    localparam int unsigned SLOT_W       = $clog2(WINDOW),
    localparam int unsigned REL_W        = SLOT_W + 1,
    localparam int unsigned WORDS        = WINDOW / 64,
    localparam int unsigned WORD_AW      = SLOT_W - 6,
    localparam int unsigned RANGE_BEAT_W = BEAT_WORDS * (1 + 2 * REL_W)
) (
    input logic clk,
    input logic rst_n,
    input logic clr,

    // Ranges of the request being parsed, and its verdict
    input logic                    start,
    input logic                    range_push,
    input logic [RANGE_BEAT_W-1:0] range_beat,
    input logic [     WORD_AW-1:0] range_origin,
    input logic                    done,
    input logic                    done_pass,

    output logic building,  // a new list is on its way; the old one is not to be read

    // Held bits of one 64-seq word, one cycle after the request
    input  logic        rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 6:0] rd_addr,  // upper bits zero in smaller builds
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [63:0] rd_data
);

  localparam int unsigned FIFO_AW = (RANGE_BEATS > 1) ? $clog2(RANGE_BEATS) : 1;
  localparam int unsigned FIFO_CNT_W = $clog2(RANGE_BEATS + 1);
  localparam int unsigned CUR_W = WORD_AW + 1;  // relative words 0 to WORDS

  typedef struct packed {
    logic [REL_W-1:0] hi;  // one past the last held seq
    logic [REL_W-1:0] lo;
  } rel_range_t;

  typedef struct packed {
    logic [BEAT_WORDS-1:0]       valid;
    rel_range_t [BEAT_WORDS-1:0] ranges;
  } range_beat_t;

  // Bits below x, x from 0 to 64
  function automatic logic [63:0] below64(logic [6:0] x);
    logic [63:0] mask;
    for (int b = 0; b < 64; b++) begin
      mask[b] = 7'(b) < x;
    end
    return mask;
  endfunction

  // LIST STATE
  logic active_bank;  // bank the queries read
  logic active_valid;  // otherwise the list is empty
  logic closing;  // the request passed; the sweep finishes and swaps
  logic overflow;
  logic [1:0][WORDS-1:0] written;  // words of each bank written by its last sweep
  logic [WORD_AW-1:0] origin;

  // RANGE FIFO
  // Ranges come at up to 16 a beat and the sweep writes one word a cycle, so
  // beats wait here. A list of HARQ_HELD ranges fits whole. A beat read from
  // the RAM goes to the sweep straight away and waits in the head register
  // only while the sweep is still on it, so one beat can be swept a cycle.
  range_beat_t head;
  range_beat_t sweep_beat;
  logic sweep_valid;
  logic head_valid;
  logic head_pop;
  logic head_free;
  logic [FIFO_AW-1:0] fifo_wr_ptr;
  logic [FIFO_AW-1:0] fifo_rd_ptr;
  logic [FIFO_CNT_W-1:0] fifo_count;  // beats in the RAM not yet read
  logic fifo_rd_pend;
  logic fifo_rd_en;
  logic fifo_wr_en;
  logic bypass;
  logic [RANGE_BEAT_W-1:0] fifo_rd_data;
  logic push_lost;

  // A request wholly in one beat starts, pushes and is judged in one cycle
  logic keep_list;

  assign keep_list = done_pass && (building || start) && !(overflow && !start) && !push_lost;

  function automatic logic [FIFO_AW-1:0] ptr_next(logic [FIFO_AW-1:0] ptr);
    return (ptr == FIFO_AW'(RANGE_BEATS - 1)) ? '0 : ptr + FIFO_AW'(1);
  endfunction

  assign sweep_valid = head_valid || fifo_rd_pend;
  assign sweep_beat = head_valid ? head : fifo_rd_data;
  assign head_free = !sweep_valid || head_pop;
  assign bypass = range_push && (start || ((fifo_count == '0) && !fifo_rd_pend && head_free));
  assign fifo_wr_en = range_push && !bypass && (fifo_count != FIFO_CNT_W'(RANGE_BEATS));
  assign push_lost = range_push && !bypass && !fifo_wr_en;
  assign fifo_rd_en = building && !start && (fifo_count != '0) && head_free;

  bnh_ram_1r1w #(
      .DEPTH(RANGE_BEATS),
      .WIDTH(RANGE_BEAT_W)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (fifo_wr_en),
      .wr_addr(fifo_wr_ptr),
      .wr_data(range_beat),
      .rd_en  (fifo_rd_en),
      .rd_addr(fifo_rd_ptr),
      .rd_data(fifo_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      fifo_wr_ptr  <= '0;
      fifo_rd_ptr  <= '0;
      fifo_count   <= '0;
      fifo_rd_pend <= 1'b0;
    end else if (clr || (done && !keep_list)) begin
      head_valid   <= 1'b0;
      fifo_wr_ptr  <= '0;
      fifo_rd_ptr  <= '0;
      fifo_count   <= '0;
      fifo_rd_pend <= 1'b0;
    end else begin
      if (start) begin
        fifo_wr_ptr  <= '0;
        fifo_rd_ptr  <= '0;
        fifo_count   <= '0;
        fifo_rd_pend <= 1'b0;
      end else begin
        if (fifo_wr_en) begin
          fifo_wr_ptr <= ptr_next(fifo_wr_ptr);
        end
        if (fifo_rd_en) begin
          fifo_rd_ptr <= ptr_next(fifo_rd_ptr);
        end
        fifo_count   <= fifo_count + FIFO_CNT_W'(fifo_wr_en) - FIFO_CNT_W'(fifo_rd_en);
        fifo_rd_pend <= fifo_rd_en;
      end
      if (bypass || (sweep_valid && !head_pop && !start)) begin
        head_valid <= 1'b1;
      end else if (head_pop || start) begin
        head_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      head <= range_beat;
    end else if (fifo_rd_pend && !head_valid) begin
      head <= fifo_rd_data;
    end
  end

  // SWEEP
  // Ranges rise, so once a range runs past the current word nothing later
  // touches that word again, and each word is written once. The word past the
  // window shares its bank word with relative word 0 and takes its bits too.
  logic [     CUR_W-1:0]            cur;
  logic [          63:0]            acc;
  logic                             acc_any;
  logic [          63:0]            first_bits;
  logic [BEAT_WORDS-1:0][CUR_W-1:0] lo_word;
  logic [BEAT_WORDS-1:0][CUR_W-1:0] hi_word;
  logic [BEAT_WORDS-1:0][      6:0] lo_bit;
  logic [BEAT_WORDS-1:0][      6:0] hi_bit;
  logic [BEAT_WORDS-1:0]            range_done;
  logic [          63:0]            contrib;
  logic [          63:0]            word_bits;
  logic                             all_done;
  logic [BEAT_WORDS-1:0]            open_first;
  logic [     CUR_W-1:0]            open_lo_word;
  logic [     CUR_W-1:0]            cur_next;
  logic                             step;
  logic                             flush;
  logic                             map_wr_en;
  logic [   WORD_AW-1:0]            map_wr_word;
  logic [          63:0]            map_wr_data;
  logic                             swap;

  always_comb begin
    contrib = '0;
    for (int i = 0; i < BEAT_WORDS; i++) begin
      lo_word[i] = sweep_beat.ranges[i].lo[REL_W-1:6];
      hi_word[i] = sweep_beat.ranges[i].hi[REL_W-1:6];
      if (lo_word[i] < cur) begin
        lo_bit[i] = 7'd0;
      end else if (lo_word[i] == cur) begin
        lo_bit[i] = {1'b0, sweep_beat.ranges[i].lo[5:0]};
      end else begin
        lo_bit[i] = 7'd64;
      end
      if (hi_word[i] < cur) begin
        hi_bit[i] = 7'd0;
      end else if (hi_word[i] == cur) begin
        hi_bit[i] = {1'b0, sweep_beat.ranges[i].hi[5:0]};
      end else begin
        hi_bit[i] = 7'd64;
      end
      if (sweep_beat.valid[i]) begin
        contrib |= below64(hi_bit[i]) & ~below64(lo_bit[i]);
      end
      range_done[i] = !sweep_beat.valid[i] || (hi_word[i] <= cur) ||
                      ((hi_word[i] == cur + CUR_W'(1)) && (sweep_beat.ranges[i].hi[5:0] == '0));
    end
  end

  assign all_done  = &range_done;
  assign word_bits = acc | contrib;

  // The next word is the first one that a range still open touches
  always_comb begin
    logic seen;
    seen = 1'b0;
    open_first = '0;
    for (int i = 0; i < BEAT_WORDS; i++) begin
      open_first[i] = !range_done[i] && !seen;
      seen = seen || !range_done[i];
    end
    open_lo_word = '0;
    for (int i = 0; i < BEAT_WORDS; i++) begin
      open_lo_word |= lo_word[i] & {CUR_W{open_first[i]}};
    end
    cur_next = (open_lo_word > cur) ? open_lo_word : cur + CUR_W'(1);
  end

  assign step = building && sweep_valid && !start && !clr;
  assign head_pop = step && all_done;
  assign flush = closing && !sweep_valid && (fifo_count == '0) && !start && !clr;
  assign swap = flush;

  always_comb begin
    map_wr_en   = 1'b0;
    map_wr_data = word_bits;
    if (step && !all_done) begin
      map_wr_en = 1'b1;
    end else if (flush && acc_any) begin
      map_wr_en   = 1'b1;
      map_wr_data = acc;
    end
    if (cur == CUR_W'(WORDS)) begin
      map_wr_data |= first_bits;
    end
  end

  assign map_wr_word = origin + cur[WORD_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur        <= '0;
      acc        <= '0;
      acc_any    <= 1'b0;
      first_bits <= '0;
      origin     <= '0;
    end else begin
      if (start || clr) begin
        cur        <= '0;
        acc        <= '0;
        acc_any    <= 1'b0;
        first_bits <= '0;
      end else begin
        if (step && all_done) begin
          acc     <= word_bits;
          acc_any <= acc_any || (contrib != '0);
        end else if (step) begin
          cur     <= cur_next;
          acc     <= '0;
          acc_any <= 1'b0;
        end
        if (map_wr_en && (cur == '0)) begin
          first_bits <= map_wr_data;
        end
      end
      if (range_push && !clr) begin
        origin <= range_origin;
      end
    end
  end

  // LIST CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank  <= 1'b0;
      active_valid <= 1'b0;
      building     <= 1'b0;
      closing      <= 1'b0;
      overflow     <= 1'b0;
      written      <= '0;
    end else if (clr) begin
      active_valid <= 1'b0;
      building     <= 1'b0;
      closing      <= 1'b0;
      overflow     <= 1'b0;
    end else begin
      if (start) begin
        building              <= 1'b1;
        closing               <= 1'b0;
        overflow              <= push_lost;
        written[!active_bank] <= '0;
      end else begin
        overflow <= overflow || push_lost;
        if (map_wr_en) begin
          written[!active_bank][map_wr_word] <= 1'b1;
        end
      end
      if (done) begin
        if (keep_list) begin
          closing <= 1'b1;
        end else begin
          active_valid <= 1'b0;
          building     <= 1'b0;
          closing      <= 1'b0;
        end
      end else if (swap) begin
        active_bank  <= !active_bank;
        active_valid <= 1'b1;
        building     <= 1'b0;
        closing      <= 1'b0;
      end
    end
  end

  // BITMAP
  // Both banks in one RAM: the sweep writes the shadow bank while queries read
  // the active one
  logic        rd_hit;
  logic [63:0] map_rd_data;

  bnh_ram_1r1w #(
      .DEPTH(2 * WORDS),
      .WIDTH(64)
  ) u_map (
      .clk    (clk),
      .wr_en  (map_wr_en),
      .wr_addr({!active_bank, map_wr_word}),
      .wr_data(map_wr_data),
      .rd_en  (rd_en),
      .rd_addr({active_bank, rd_addr[WORD_AW-1:0]}),
      .rd_data(map_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hit <= 1'b0;
    end else begin
      rd_hit <= rd_en && active_valid && written[active_bank][rd_addr[WORD_AW-1:0]] && !clr;
    end
  end

  assign rd_data = rd_hit ? map_rd_data : '0;

endmodule
