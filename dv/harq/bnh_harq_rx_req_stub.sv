// Port stub of the request section builder for the HARQ receiver's testbench and lint.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDPARAM */
module bnh_harq_rx_req
  import bnh_pkg::*;
#(
    parameter int unsigned BUF_BYTES   = BUF_BYTES_MAX,
    parameter int unsigned IRS_DEPTH   = IRS_DEPTH_MAX,
    parameter int unsigned NUM_CLASSES = NUM_CLASSES_MAX
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    bst_all_harq,
    input  logic                    bst_all_linkdown,
    input  logic                    hrx_hqr_start,
    input  burst_hdr_t              hrx_hqr_hdr,
    input  logic                    dec_hqr_valid,
    input  keep_cw_t                dec_hqr_cw,
    input  logic                    rxc_hqr_hold_valid,
    input  hold_rec_t               rxc_hqr_hold,
    input  logic                    req_held_busy,
    input  logic                    rxc_hqr_ack_done,
    input  logic       [ SEQ_W-1:0] rxc_hqr_ack_base,
    input  logic       [ SEQ_W-1:0] rxc_hqr_ack_end,
    output logic                    hqr_rxc_held_rd_en,
    output logic       [       7:0] hqr_rxc_held_rd_addr,
    input  logic                    rxc_hqr_held_rd_gnt,
    input  logic       [      63:0] rxc_hqr_held_rd_data,
    output logic                    hqr_bst_req_valid,
    output logic       [      15:0] hqr_bst_req_len,
    input  logic                    bst_hqr_req_rd_en,
    input  logic       [       6:0] bst_hqr_req_rd_addr,
    output logic       [BEAT_W-1:0] hqr_bst_req_rd_data,
    input  logic                    bst_hqr_req_taken
    /* verilator lint_on UNUSEDSIGNAL */
);

  assign hqr_rxc_held_rd_en   = 1'b0;
  assign hqr_rxc_held_rd_addr = '0;
  assign hqr_bst_req_valid    = 1'b0;
  assign hqr_bst_req_len      = '0;
  assign hqr_bst_req_rd_data  = '0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on DECLFILENAME */
