// Assertions on the burst header front end.
module bnh_hdr_rx_chk
  import bnh_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        bb_rx_valid,
    input logic                        bb_rx_first,
    input logic                        hrx_dec_valid,
    input logic        [   BEAT_W-1:0] hrx_dec_data,
    input logic                        hrx_dec_first,
    input logic                        hrx_dec_last,
    input logic                        hrx_dec_trunc,
    input logic                        hrx_hdr_valid,
    input logic                        hrx_hdr_ok,
    input logic        [         24:0] hrx_hdr_spare,
    input logic                        hrx_hdr_harq,
    input logic        [         27:0] hrx_hdr_sections,   // req_len and ir_count
    input burst_type_e                 hrx_hdr_btype,
    input logic                        bst_hrx_harq,
    input logic                        hrx_hqr_start,
    input logic                        hrx_rx_active,
    input logic                        hrx_rx_end,
    input logic                        hrx_rx_end_region,
    input logic                        slot_empty,
    input logic                        region_push,
    input logic                        region_pop,
    input logic                        region_valid,
    input logic        [          4:0] region_count,
    input logic                        cut_push,
    input logic                        cut_valid,
    input logic        [          4:0] cut_count,
    input logic        [CNT_INC_W-1:0] cnt_burst_rx,
    input logic        [CNT_INC_W-1:0] cnt_hdr_fail,
    input logic        [CNT_INC_W-1:0] cnt_trunc_rx
);

  localparam int unsigned HDR_LAT = HDR_DEC_LAT + 1;
  localparam int unsigned REGION_DEPTH = 16;

  // BURST TRACKING
  logic [2:0] age;  // cycles since reset, saturating
  logic armed;
  logic dec_open;  // between hrx_dec_first and hrx_dec_last
  logic hdr_open;  // header broadcast and its end not yet seen
  logic last_ok;
  logic end_empty;  // the end now reported is that of a header beat alone

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age       <= '0;
      dec_open  <= 1'b0;
      hdr_open  <= 1'b0;
      last_ok   <= 1'b0;
      end_empty <= 1'b0;
    end else begin
      end_empty <= slot_empty;
      if (age != '1) begin
        age <= age + 3'd1;
      end
      if (hrx_dec_valid && hrx_dec_last) begin
        dec_open <= 1'b0;
      end else if (hrx_dec_valid && hrx_dec_first) begin
        dec_open <= 1'b1;
      end
      if (hrx_hdr_valid) begin
        hdr_open <= !hrx_rx_end;
        last_ok  <= hrx_hdr_ok;
      end else if (hrx_rx_end) begin
        hdr_open <= 1'b0;
      end
    end
  end

  // The checks start once every $past reaches past the reset. They are also
  // off while rst_n is low: a reset that is low from power-up has no edge, so
  // the age and the flags above keep their power-up values until the first
  // clock edge.
  assign armed = rst_n && (age == '1);

  // HEADER TIMING
  hdr_latency_a :
  assert property (@(posedge clk) disable iff (!armed) age >= 3'(HDR_LAT) && $past(
      bb_rx_valid && bb_rx_first, HDR_LAT
  ) |-> hrx_hdr_valid);

  hdr_source_a :
  assert property (@(posedge clk) disable iff (!armed) hrx_hdr_valid |-> $past(
      bb_rx_valid && bb_rx_first, HDR_LAT
  ));

  hdr_spare_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_hdr_valid && hrx_hdr_ok |-> hrx_hdr_spare == '0);

  // HARQ FIELDS
  // The front end registers the HARQ level and the decision, so the level
  // that a decision used is the one of two cycles ago
  logic harq_q;
  logic harq_qq;
  logic setup_type;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harq_q  <= 1'b0;
      harq_qq <= 1'b0;
    end else begin
      harq_q  <= bst_hrx_harq;
      harq_qq <= harq_q;
    end
  end

  assign setup_type = (hrx_hdr_btype == BURST_SETUP) || (hrx_hdr_btype == BURST_SETUP_ACK);

  hdr_harq_bit_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_hdr_valid && hrx_hdr_ok && hrx_hdr_harq |-> setup_type);

  hdr_sections_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_hdr_valid && hrx_hdr_ok && (hrx_hdr_sections != '0) |-> harq_qq && !setup_type);

  // The HARQ receive start comes with a good decision, at least a cycle
  // before the region's first beat
  logic start_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
    end else if (hrx_hqr_start) begin
      start_seen <= 1'b1;
    end else if (hrx_dec_valid && hrx_dec_first) begin
      start_seen <= 1'b0;
    end
  end

  hqr_start_good_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_hqr_start |=> hrx_hdr_valid && hrx_hdr_ok);

  hqr_start_before_first_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_dec_valid && hrx_dec_first |-> start_seen);

  active_a :
  assert property (@(posedge clk) disable iff (!armed) $past(
      bb_rx_valid && bb_rx_first
  ) |-> hrx_rx_active);

  // ONE END PER HEADER
  // The end of a burst never comes before its header and always before the
  // next header.
  end_after_hdr_a :
  assert property (@(posedge clk) disable iff (!armed) hrx_rx_end |-> hdr_open || hrx_hdr_valid);

  hdr_after_end_a :
  assert property (@(posedge clk) disable iff (!armed) hrx_hdr_valid |-> !hdr_open);

  // DECODER STREAM
  flags_need_valid_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_dec_first || hrx_dec_last || hrx_dec_trunc |-> hrx_dec_valid);

  trunc_zero_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_dec_trunc |-> hrx_dec_last && hrx_dec_data == '0);

  first_once_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_dec_valid |-> (hrx_dec_first != dec_open));

  good_burst_only_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_dec_valid |-> (hrx_hdr_valid ? hrx_hdr_ok : last_ok));

  last_at_end_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_dec_valid && hrx_dec_last |-> hrx_rx_end);

  end_closes_good_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_rx_end && !end_empty && (hrx_hdr_valid ? hrx_hdr_ok : last_ok) |-> hrx_dec_valid && hrx_dec_last);

  // A burst heard as its header alone sends nothing to the decoder
  empty_sends_nothing_a :
  assert property (@(posedge clk) disable iff (!armed) hrx_rx_end && end_empty |-> !hrx_dec_valid);

  empty_counts_cut_a :
  assert property (@(posedge clk) disable iff (!armed) hrx_rx_end && end_empty |-> cnt_trunc_rx != '0);

  // The region flag tells the receive check whether a decoded region follows
  region_flag_a :
  assert property (@(posedge clk) disable iff (!armed)
    hrx_rx_end_region == (hrx_rx_end && hrx_dec_valid && hrx_dec_last));

  // REGION HEADERS
  // The queue is sized for every region the decoder can hold, so a push never
  // meets a full queue, even one that is being popped
  region_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed)
    region_push |-> 32'(region_count) < REGION_DEPTH);

  region_has_header_a :
  assert property (@(posedge clk) disable iff (!armed) region_pop |-> region_valid);

  region_push_at_first_a :
  assert property (@(posedge clk) disable iff (!armed)
    region_push |=> hrx_dec_valid && hrx_dec_first);

  // Every region queues its end once, after its header and before it leaves the decoder
  cut_queue_room_a :
  assert property (@(posedge clk) disable iff (!armed) cut_push |-> 32'(cut_count) < REGION_DEPTH);

  cut_behind_header_a :
  assert property (@(posedge clk) disable iff (!armed) cut_count <= region_count);

  region_has_end_a :
  assert property (@(posedge clk) disable iff (!armed) region_pop |-> cut_valid);

  cut_push_at_last_a :
  assert property (@(posedge clk) disable iff (!armed) cut_push |=> hrx_dec_valid && hrx_dec_last);

  // COUNTER LANES
  counter_lanes_a :
  assert property (@(posedge clk) disable iff (!armed)
    cnt_burst_rx <= CNT_INC_W'(1) && cnt_hdr_fail <= CNT_INC_W'(1)
    && cnt_trunc_rx <= CNT_INC_W'(1));

endmodule

`ifndef SYNTHESIS
bind bnh_hdr_rx bnh_hdr_rx_chk u_hdr_rx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .bb_rx_valid      (bb_rx_valid),
    .bb_rx_first      (bb_rx_first),
    .hrx_dec_valid    (hrx_dec_valid),
    .hrx_dec_data     (hrx_dec_data),
    .hrx_dec_first    (hrx_dec_first),
    .hrx_dec_last     (hrx_dec_last),
    .hrx_dec_trunc    (hrx_dec_trunc),
    .hrx_hdr_valid    (hrx_hdr_valid),
    .hrx_hdr_ok       (hrx_hdr_ok),
    .hrx_hdr_spare    (hrx_hdr.spare),
    .hrx_hdr_harq     (hrx_hdr.harq),
    .hrx_hdr_sections ({hrx_hdr.ir_count, hrx_hdr.req_len}),
    .hrx_hdr_btype    (hrx_hdr.btype),
    .bst_hrx_harq     (bst_hrx_harq),
    .hrx_hqr_start    (hrx_hqr_start),
    .hrx_rx_active    (hrx_rx_active),
    .hrx_rx_end       (hrx_rx_end),
    .hrx_rx_end_region(hrx_rx_end_region),
    .slot_empty       (slot_s2.empty),
    .region_push      (region_push),
    .region_pop       (region_pop),
    .region_valid     (hrx_region_valid),
    .region_count     (region_count),
    .cut_push         (cut_push),
    .cut_valid        (cut_valid),
    .cut_count        (cut_count),
    .cnt_burst_rx     (hrx_csr_cnt[CNT_BURST_RX]),
    .cnt_hdr_fail     (hrx_csr_cnt[CNT_HDR_FAIL]),
    .cnt_trunc_rx     (hrx_csr_cnt[CNT_TRUNC_RX])
);
`endif
