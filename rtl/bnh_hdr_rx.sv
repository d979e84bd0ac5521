// Burst header front end: decode both header copies, gate and delay the region beats.
module bnh_hdr_rx
  import bnh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only rx_hold_max of the register set is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Baseband receive
    input logic bb_rx_valid,
    input logic [BEAT_W-1:0] bb_rx_data,
    input logic bb_rx_first,
    input logic bb_rx_last,
    // Region beats to the decoder
    output logic hrx_dec_valid,
    output logic [BEAT_W-1:0] hrx_dec_data,
    output logic hrx_dec_first,
    output logic hrx_dec_last,
    output logic hrx_dec_trunc,
    output fec_mode_e hrx_dec_mode,
    // Decoder output, watched for the end of each region
    input logic dec_hrx_valid,
    input logic dec_hrx_last,
    // HARQ active on the link: DATA and ACK_REQ may name a request and IR entries
    input logic bst_hrx_harq,
    // Header broadcast
    output logic hrx_hdr_valid,
    output logic hrx_hdr_ok,
    output burst_hdr_t hrx_hdr,
    output logic hrx_rx_active,
    output logic hrx_rx_end,
    output logic hrx_rx_end_region,  // the burst ending sent a region to the decoder
    output fec_mode_e hrx_rx_end_mode,  // with rx_end_region: the burst's mode
    output logic [5:0] hrx_rx_end_bits,  // and the bits corrected in its header
    // Header of the region leaving the decoder
    output logic hrx_region_valid,
    output burst_hdr_t hrx_region_hdr,
    output logic hrx_region_cut,  // with the region's last beat: it is the zero beat of a cut burst
    // Header of every burst whose region goes to the decoder, ahead of its first beat
    output logic hrx_hqr_start,
    output burst_hdr_t hrx_hqr_hdr,
    // Registers
    output fec_mode_e hrx_csr_rx_mode,
    output cnt_inc_t hrx_csr_cnt
);

  localparam int unsigned SPARE_LSB = 79;  // burst header spare bits 103:79
  localparam int unsigned HARQ_BIT = 78;
  localparam int unsigned SECTION_LSB = 50;  // req_len and ir_count, bits 77:50
  localparam int unsigned REGION_W = HARQ_BIT;  // every field up to ir_count
  localparam int unsigned REGION_DEPTH = 16;  // regions held by the decoder, see the microarchitecture

  // Delay line slot, one per baseband cycle
  typedef struct packed {
    logic head;   // header beat of a new burst, never forwarded
    logic beat;   // region beat of the open burst
    logic fin;    // the burst ends in this slot
    logic trunc;  // the end is sent as a zero beat
    logic cut;    // the burst was cut off, held too long or heard as its header alone
    logic empty;  // the header beat carried bb_rx_last, so no region is sent
  } slot_t;

  // INPUT SIDE
  logic                rx_first;
  logic                rx_open;
  logic  [CYCLE_W-1:0] rx_age;  // cycles since the header beat
  logic                rx_head_only;  // header beat carried bb_rx_last
  logic                rx_timeout;
  logic                rx_region;
  logic                rx_open_next;
  slot_t               slot_in;

  assign rx_first   = bb_rx_valid && bb_rx_first;
  assign rx_timeout = rx_open && !rx_first && (rx_age >= cfg.rx_hold_max);
  assign rx_region  = rx_open && !rx_first && !rx_timeout && bb_rx_valid;

  // A header beat that carries bb_rx_last ends its burst in the next slot, so
  // that every slot holds at most one burst end. Such a burst sends nothing to
  // the decoder, so that it adds no failed codeword and no adaptation figure.
  always_comb begin
    slot_in.head = rx_first;
    slot_in.beat = rx_region;
    slot_in.fin = (rx_region && bb_rx_last) || rx_timeout || (rx_open && rx_first) || rx_head_only;
    slot_in.trunc = rx_timeout || (rx_open && rx_first);
    slot_in.cut = rx_timeout || (rx_open && rx_first) || rx_head_only;
    slot_in.empty = rx_head_only;
  end

  always_comb begin
    if (rx_first) begin
      rx_open_next = !bb_rx_last;
    end else begin
      rx_open_next = rx_open && !(rx_region && bb_rx_last) && !rx_timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open       <= 1'b0;
      rx_head_only  <= 1'b0;
      hrx_rx_active <= 1'b0;
    end else begin
      rx_open       <= rx_open_next;
      rx_head_only  <= rx_first && bb_rx_last;
      hrx_rx_active <= rx_open_next || rx_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_age <= '0;
    end else if (rx_first) begin
      rx_age <= CYCLE_W'(1);
    end else if (rx_open) begin
      rx_age <= rx_age + CYCLE_W'(1);
    end
  end

  // HEADER DECODERS
  logic                   dec_a_valid;
  logic [HDR_FIELD_W-1:0] dec_a_fields;
  logic                   dec_a_ok;
  logic [            5:0] dec_a_bits;
  // Copy B runs in step with copy A, so its valid is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   dec_b_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HDR_FIELD_W-1:0] dec_b_fields;
  logic                   dec_b_ok;
  logic [            5:0] dec_b_bits;

  bnh_hdr_dec u_dec_a (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (rx_first),
      .in_block          (bb_rx_data[0+:CODE_BLOCK_W]),
      .out_valid         (dec_a_valid),
      .out_fields        (dec_a_fields),
      .out_ok            (dec_a_ok),
      .out_bits_corrected(dec_a_bits)
  );

  bnh_hdr_dec u_dec_b (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (rx_first),
      .in_block          (bb_rx_data[CODE_BLOCK_W+:CODE_BLOCK_W]),
      .out_valid         (dec_b_valid),
      .out_fields        (dec_b_fields),
      .out_ok            (dec_b_ok),
      .out_bits_corrected(dec_b_bits)
  );

  // COPY SELECT
  logic             copy_a_good;
  logic             copy_b_good;
  logic             hdr_good;
  burst_hdr_t       hdr_pick;
  logic       [5:0] bits_pick;

  // HARQ LEVEL
  // Taken from a flop, so that the HARQ start and header do not pass the
  // input. It changes only at link-up and link-down, and a header decided in
  // the cycle after a change is judged like one decided a cycle earlier.
  logic             harq_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harq_level <= 1'b0;
    end else begin
      harq_level <= bst_hrx_harq;
    end
  end

  // FIELD RULES
  // The harq bit belongs to SETUP and SETUP_ACK, and a request or IR section
  // only to DATA and ACK_REQ while HARQ is active. Otherwise those bits fail
  // the header like the spare bits.
  function automatic logic fields_legal(logic [HDR_FIELD_W-1:0] fields, logic harq);
    burst_type_e btype;
    logic        setup_type;
    btype      = burst_type_e'(fields[1:0]);
    setup_type = (btype == BURST_SETUP) || (btype == BURST_SETUP_ACK);
    return (fields[HDR_FIELD_W-1:SPARE_LSB] == '0) && (setup_type || !fields[HARQ_BIT]) &&
        ((harq && !setup_type) || (fields[HARQ_BIT-1:SECTION_LSB] == '0));
  endfunction

  assign copy_a_good = dec_a_ok && fields_legal(dec_a_fields, harq_level);
  assign copy_b_good = dec_b_ok && fields_legal(dec_b_fields, harq_level);
  assign hdr_good = copy_a_good || copy_b_good;

  always_comb begin
    if (!copy_a_good && copy_b_good) begin
      hdr_pick  = burst_hdr_t'(dec_b_fields);
      bits_pick = dec_b_bits;
    end else begin
      hdr_pick  = burst_hdr_t'(dec_a_fields);
      bits_pick = dec_a_bits;
    end
  end

  // HEADER DECISION
  logic            burst_good;
  fec_mode_e       burst_mode;
  logic      [5:0] burst_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrx_hdr_valid   <= 1'b0;
      hrx_hdr_ok      <= 1'b0;
      burst_good      <= 1'b0;
      burst_mode      <= MODE_RS223;
      hrx_csr_rx_mode <= MODE_RS223;
    end else begin
      hrx_hdr_valid <= dec_a_valid;
      if (dec_a_valid) begin
        hrx_hdr_ok <= hdr_good;
        burst_good <= hdr_good;
        burst_mode <= hdr_pick.mode;
      end
      if (dec_a_valid && hdr_good) begin
        hrx_csr_rx_mode <= hdr_pick.mode;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_a_valid) begin
      hrx_hdr    <= hdr_pick;
      burst_bits <= bits_pick;
    end
  end

  // DELAY LINE
  // Slot k leaves the second stage in the cycle that the decision for a
  // header in slot k-1 comes out of the decoders, so that decision is taken
  // from the decoders directly and older ones from the register.
  slot_t                  slot_s1;
  slot_t                  slot_s2;
  logic      [BEAT_W-1:0] data_s1;
  logic      [BEAT_W-1:0] data_s2;
  logic                   gate_good;
  fec_mode_e              gate_mode;
  logic      [       5:0] gate_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
      slot_s2 <= '0;
    end else begin
      slot_s1 <= slot_in;
      slot_s2 <= slot_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_in.beat) begin
      data_s1 <= bb_rx_data;
    end
    if (slot_s1.beat) begin
      data_s2 <= data_s1;
    end
  end

  assign gate_good = dec_a_valid ? hdr_good : burst_good;
  assign gate_mode = dec_a_valid ? hdr_pick.mode : burst_mode;
  assign gate_bits = dec_a_valid ? bits_pick : burst_bits;

  // DECODER OUTPUT
  logic emit;
  logic emit_end;
  logic first_pending;  // no beat of the current burst sent yet

  assign emit_end = slot_s2.fin && !slot_s2.empty && gate_good;
  assign emit = emit_end || (slot_s2.beat && gate_good);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrx_dec_valid <= 1'b0;
      hrx_dec_first <= 1'b0;
      hrx_dec_last  <= 1'b0;
      hrx_dec_trunc <= 1'b0;
      hrx_dec_mode  <= MODE_RS223;
      hrx_rx_end    <= 1'b0;
      hrx_rx_end_region <= 1'b0;
      hrx_rx_end_mode <= MODE_RS223;
      hrx_rx_end_bits <= '0;
      first_pending <= 1'b0;
    end else begin
      hrx_dec_valid <= emit;
      hrx_dec_first <= emit && first_pending;
      hrx_dec_last  <= emit_end;
      hrx_dec_trunc <= emit_end && slot_s2.trunc;
      hrx_rx_end    <= slot_s2.fin;
      hrx_rx_end_region <= emit_end;
      if (emit_end) begin
        hrx_rx_end_mode <= gate_mode;
        hrx_rx_end_bits <= gate_bits;
      end
      if (emit) begin
        hrx_dec_mode <= gate_mode;
      end
      if (slot_s2.head) begin
        first_pending <= 1'b1;
      end else if (emit) begin
        first_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      hrx_dec_data <= slot_s2.trunc ? '0 : data_s2;
    end
  end

  // REGION HEADERS
  // Each region's header is queued as its first beat goes to the decoder and
  // leaves when the region's last beat comes out. The receive check and the
  // ACK parser read the head at the region's first beat, so a burst cut off
  // before its region has left the decoder keeps its own header.
  logic                region_push;
  logic [REGION_W-1:0] region_in;
  logic                region_pop;
  logic [REGION_W-1:0] region_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                region_room;  // checked by the bound assertions
  logic [         4:0] region_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign region_push = emit && first_pending;
  assign region_in   = dec_a_valid ? hdr_pick[REGION_W-1:0] : hrx_hdr[REGION_W-1:0];
  assign region_pop  = dec_hrx_valid && dec_hrx_last;

  bnh_fifo #(
      .WIDTH(REGION_W),
      .DEPTH(REGION_DEPTH)
  ) u_region_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (region_push),
      .push_data (region_in),
      .push_ready(region_room),
      .pop       (region_pop),
      .pop_data  (region_head),
      .pop_valid (hrx_region_valid),
      .count     (region_count)
  );

  assign hrx_region_hdr = burst_hdr_t'(HDR_FIELD_W'(region_head));

  // A cut burst's region ends in a zero beat that carries none of its bytes. Whether a region
  // ends so is queued as its last beat goes to the decoder and read as that beat comes out.
  logic cut_push;
  logic cut_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cut_room;  // checked by the bound assertions
  logic cut_valid;
  logic [4:0] cut_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cut_push = emit_end;

  bnh_fifo #(
      .WIDTH(1),
      .DEPTH(REGION_DEPTH)
  ) u_cut_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (1'b0),
      .push      (cut_push),
      .push_data (slot_s2.trunc),
      .push_ready(cut_room),
      .pop       (region_pop),
      .pop_data  (cut_head),
      .pop_valid (cut_valid),
      .count     (cut_count)
  );

  assign hrx_region_cut = cut_valid && cut_head;

  // HARQ RECEIVE START
  // The decision comes out of the decoders in the cycle that the region's
  // first beat leaves the delay line, one cycle before hrx_dec_first. The slot
  // after a header beat that carried bb_rx_last is the one leaving now.
  assign hrx_hqr_start = dec_a_valid && hdr_good && !slot_s2.empty;
  assign hrx_hqr_hdr = hdr_pick;

  // COUNTERS
  logic cnt_burst;
  logic cnt_fail;
  logic cnt_trunc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_burst <= 1'b0;
      cnt_fail  <= 1'b0;
      cnt_trunc <= 1'b0;
    end else begin
      cnt_burst <= rx_first;
      cnt_fail  <= dec_a_valid && !hdr_good;
      cnt_trunc <= slot_s2.fin && slot_s2.cut;
    end
  end

  always_comb begin
    hrx_csr_cnt               = '0;
    hrx_csr_cnt[CNT_BURST_RX] = CNT_INC_W'(cnt_burst);
    hrx_csr_cnt[CNT_HDR_FAIL] = CNT_INC_W'(cnt_fail);
    hrx_csr_cnt[CNT_TRUNC_RX] = CNT_INC_W'(cnt_trunc);
  end

endmodule
