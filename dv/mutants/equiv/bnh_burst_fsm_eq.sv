// Burst FSM against a mutant copy, any inputs and resets, for the equivalence proof.
module bnh_burst_fsm_eq
  import bnh_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input cfg_t                      cfg,
    input logic                      hrx_hdr_valid,
    input logic                      hrx_hdr_ok,
    input burst_type_e               hrx_btype,
    input logic        [EPOCH_W-1:0] hrx_epoch,
    input logic                      hrx_rx_active,
    input logic                      hrx_rx_end,
    input logic                      ack_peer_done,
    input logic                      ack_peer_ok,
    input burst_type_e               ack_peer_type,
    input logic        [EPOCH_W-1:0] ack_peer_epoch,
    input logic                      ack_sec_valid,
    input logic                      tx_end
);

  typedef struct packed {
    logic                          tx_start;
    burst_type_e                   tx_type;
    logic                          tx_frags;
    logic                          tx_prepare;
    logic                          tx_turn_ok;
    link_state_e                   link_state;
    logic        [    EPOCH_W-1:0] epoch;
    logic                          linked;
    logic                          linkup;
    logic                          linkdown;
    logic        [BURST_NUM_W-1:0] burst_num;
    logic                          caps_load;
    logic                          freed_load;
    logic                          req_load;
    logic                          cnt_timeout;
    logic                          cnt_link_down;
    logic                          cnt_epoch_drop;
    logic                          cnt_restart;
  } fsm_out_t;

  fsm_out_t gold;
  fsm_out_t mutant;

  bnh_burst_fsm u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .hrx_hdr_valid (hrx_hdr_valid),
      .hrx_hdr_ok    (hrx_hdr_ok),
      .hrx_btype     (hrx_btype),
      .hrx_epoch     (hrx_epoch),
      .hrx_rx_active (hrx_rx_active),
      .hrx_rx_end    (hrx_rx_end),
      .ack_peer_done (ack_peer_done),
      .ack_peer_ok   (ack_peer_ok),
      .ack_peer_type (ack_peer_type),
      .ack_peer_epoch(ack_peer_epoch),
      .ack_sec_valid (ack_sec_valid),
      .tx_start      (gold.tx_start),
      .tx_type       (gold.tx_type),
      .tx_frags      (gold.tx_frags),
      .tx_prepare    (gold.tx_prepare),
      .tx_turn_ok    (gold.tx_turn_ok),
      .tx_end        (tx_end),
      .link_state    (gold.link_state),
      .epoch         (gold.epoch),
      .linked        (gold.linked),
      .linkup        (gold.linkup),
      .linkdown      (gold.linkdown),
      .burst_num     (gold.burst_num),
      .caps_load     (gold.caps_load),
      .freed_load    (gold.freed_load),
      .req_load      (gold.req_load),
      .cnt_timeout   (gold.cnt_timeout),
      .cnt_link_down (gold.cnt_link_down),
      .cnt_epoch_drop(gold.cnt_epoch_drop),
      .cnt_restart   (gold.cnt_restart)
  );

  bnh_burst_fsm_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .hrx_hdr_valid (hrx_hdr_valid),
      .hrx_hdr_ok    (hrx_hdr_ok),
      .hrx_btype     (hrx_btype),
      .hrx_epoch     (hrx_epoch),
      .hrx_rx_active (hrx_rx_active),
      .hrx_rx_end    (hrx_rx_end),
      .ack_peer_done (ack_peer_done),
      .ack_peer_ok   (ack_peer_ok),
      .ack_peer_type (ack_peer_type),
      .ack_peer_epoch(ack_peer_epoch),
      .ack_sec_valid (ack_sec_valid),
      .tx_start      (mutant.tx_start),
      .tx_type       (mutant.tx_type),
      .tx_frags      (mutant.tx_frags),
      .tx_prepare    (mutant.tx_prepare),
      .tx_turn_ok    (mutant.tx_turn_ok),
      .tx_end        (tx_end),
      .link_state    (mutant.link_state),
      .epoch         (mutant.epoch),
      .linked        (mutant.linked),
      .linkup        (mutant.linkup),
      .linkdown      (mutant.linkdown),
      .burst_num     (mutant.burst_num),
      .caps_load     (mutant.caps_load),
      .freed_load    (mutant.freed_load),
      .req_load      (mutant.req_load),
      .cnt_timeout   (mutant.cnt_timeout),
      .cnt_link_down (mutant.cnt_link_down),
      .cnt_epoch_drop(mutant.cnt_epoch_drop),
      .cnt_restart   (mutant.cnt_restart)
  );

  // Both copies start in reset; afterwards every input is free
  logic [31:0] step;

  bnh_fv_step u_step (
      .d(32'd1),
      .q(step)
  );

  always_comb begin
    if (step == '0) begin
      assume (!rst_n);
    end
    assert (gold == mutant);
  end

endmodule
