// ACK unit: builds our ACK section and checks and expands the peer's.
module bnh_ack
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = 2 * 1024 * 1024,
    parameter int unsigned NUM_CLASSES = 4
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Link events
    input logic               bst_ack_linkup,
    input logic               bst_ack_linkdown,
    input logic               bst_ack_linked,
    input logic [EPOCH_W-1:0] bst_ack_epoch,

    // Burst ends and the header of the region leaving the decoder
    input burst_hdr_t hrx_ack_region_hdr,
    input logic       hrx_ack_rx_end,

    // Decoded region
    input logic                  dec_ack_valid,
    input logic [    BEAT_W-1:0] dec_ack_data,
    input logic [BEAT_BYTES-1:0] dec_ack_fail,
    input logic                  dec_ack_first,
    input logic                  dec_ack_last,

    // Receive bitmap
    output logic                                     ack_rxc_bm_rd_en,
    output logic [                7:0]               ack_rxc_bm_rd_addr,
    input  logic                                     rxc_ack_bm_rd_gnt,
    input  logic [               63:0]               rxc_ack_bm_rd_data,
    input  logic [          SEQ_W-1:0]               rxc_ack_base,
    input  logic [          SEQ_W-1:0]               rxc_ack_end,
    input  logic                                     rxc_ack_done,
    input  logic [NUM_CLASSES_MAX-1:0][CREDIT_W-1:0] ror_ack_freed,

    // Our section
    output logic              ack_bst_sec_valid,
    output logic              ack_bst_sec_current,  // built after the last burst end
    output logic [      15:0] ack_bst_sec_len,
    input  logic              bst_ack_sec_rd_en,
    input  logic [       4:0] bst_ack_sec_rd_addr,
    output logic [BEAT_W-1:0] ack_bst_sec_rd_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              bst_ack_sec_taken,    // watched by the checker
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              bst_ack_sec_hold,     // from the decision until taken

    // Peer section
    output logic                                             ack_bst_peer_done,
    output logic                                             ack_bst_peer_ok,
    output burst_type_e                                      ack_bst_peer_type,
    output logic        [        EPOCH_W-1:0]                ack_bst_peer_epoch,
    output logic        [NUM_CLASSES_MAX-1:0][ CREDIT_W-1:0] ack_bst_peer_freed,
    output logic        [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] ack_bst_peer_caps,
    output logic                                             ack_buf_peer_valid,
    output peer_ack_t                                        ack_buf_peer,
    input  logic                                             buf_ack_pbm_rd_en,
    input  logic        [                6:0]                buf_ack_pbm_rd_addr,
    output logic        [               63:0]                ack_buf_pbm_rd_data,
    input  logic                                             buf_ack_scan_busy,

    // Adaptation, registers and counters
    output logic            ack_la_fail,
    output logic            ack_csr_lat_valid,
    output logic     [15:0] ack_csr_lat,
    output cnt_inc_t        ack_csr_cnt
);

  localparam int unsigned WINDOW = BUF_BYTES / BLOCK_BYTES;

  // BUILD
  logic                                      restart;
  logic                                      built;
  logic [NUM_CLASSES_MAX-1:0][BLK_CNT_W-1:0] caps;

  assign restart = bst_ack_linkup || bst_ack_linkdown;
  assign caps = cfg.rx_cap;

  bnh_ack_build #(
      .WINDOW     (WINDOW),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_build (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (restart),
      .burst_end  (hrx_ack_rx_end),
      .start      (rxc_ack_done),
      .hold       (bst_ack_sec_hold),
      .base       (rxc_ack_base),
      .end_seq    (rxc_ack_end),
      .freed      (ror_ack_freed),
      .caps       (caps),
      .bm_rd_en   (ack_rxc_bm_rd_en),
      .bm_rd_addr (ack_rxc_bm_rd_addr),
      .bm_rd_gnt  (rxc_ack_bm_rd_gnt),
      .bm_rd_data (rxc_ack_bm_rd_data),
      .sec_valid  (ack_bst_sec_valid),
      .sec_current(ack_bst_sec_current),
      .sec_len    (ack_bst_sec_len),
      .sec_rd_en  (bst_ack_sec_rd_en),
      .sec_rd_addr(bst_ack_sec_rd_addr),
      .sec_rd_data(ack_bst_sec_rd_data),
      .built      (built)
  );

  // PARSE
  bnh_ack_parse #(
      .WINDOW     (WINDOW),
      .NUM_CLASSES(NUM_CLASSES)
  ) u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .linked     (bst_ack_linked),
      .epoch      (bst_ack_epoch),
      .region_hdr (hrx_ack_region_hdr),
      .in_valid   (dec_ack_valid),
      .in_data    (dec_ack_data),
      .in_fail    (dec_ack_fail),
      .in_first   (dec_ack_first),
      .in_last    (dec_ack_last),
      .peer_done  (ack_bst_peer_done),
      .peer_ok    (ack_bst_peer_ok),
      .peer_type  (ack_bst_peer_type),
      .peer_epoch (ack_bst_peer_epoch),
      .peer_freed (ack_bst_peer_freed),
      .peer_caps  (ack_bst_peer_caps),
      .peer_valid (ack_buf_peer_valid),
      .peer       (ack_buf_peer),
      .pbm_rd_en  (buf_ack_pbm_rd_en),
      .pbm_rd_addr(buf_ack_pbm_rd_addr),
      .pbm_rd_data(ack_buf_pbm_rd_data),
      .scan_busy  (buf_ack_scan_busy)
  );

  assign ack_la_fail = ack_bst_peer_done && !ack_bst_peer_ok;

  // ACK LATENCY
  logic        lat_run;
  logic [15:0] lat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_run           <= 1'b0;
      lat_count         <= '0;
      ack_csr_lat_valid <= 1'b0;
      ack_csr_lat       <= '0;
    end else begin
      ack_csr_lat_valid <= 1'b0;
      if (hrx_ack_rx_end) begin
        lat_run   <= 1'b1;
        lat_count <= 16'd1;
      end else if (lat_run) begin
        if (built) begin
          lat_run           <= 1'b0;
          ack_csr_lat_valid <= 1'b1;
          ack_csr_lat       <= lat_count;
        end
        if (lat_count != '1) begin
          lat_count <= lat_count + 16'd1;
        end
      end
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_csr_cnt <= '0;
    end else begin
      ack_csr_cnt               <= '0;
      ack_csr_cnt[CNT_ACK_FAIL] <= CNT_INC_W'(ack_la_fail);
    end
  end

endmodule
