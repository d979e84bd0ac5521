// Half-duplex exchange: link state, epoch, answer and response timers.
module bnh_burst_fsm
  import bnh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Every unit gets the whole register struct
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Receive side
    input logic                      hrx_hdr_valid,
    input logic                      hrx_hdr_ok,
    input burst_type_e               hrx_btype,
    input logic        [EPOCH_W-1:0] hrx_epoch,
    input logic                      hrx_harq,
    input logic                      hrx_rx_active,
    input logic                      hrx_rx_end,
    input logic                      ack_peer_done,
    input logic                      ack_peer_ok,
    input burst_type_e               ack_peer_type,   // header of the section's own burst
    input logic        [EPOCH_W-1:0] ack_peer_epoch,
    input logic                      ack_sec_valid,
    input logic                      ack_sec_newest,  // ACK section built after the last end

    // Transmit control
    output logic        tx_start,
    output burst_type_e tx_type,
    output logic        tx_frags,    // DATA burst that may carry fragments
    output logic        tx_prepare,  // only the turnaround holds back a DATA answer
    output logic        tx_turn_ok,
    input  logic        tx_end,

    // Link
    output link_state_e                   link_state,
    output logic        [    EPOCH_W-1:0] epoch,
    output logic                          linked,
    output logic                          linkup,
    output logic                          linkdown,
    output logic        [BURST_NUM_W-1:0] burst_num,
    output logic                          caps_load,   // take the peer capacities now
    output logic                          freed_load,  // take the peer freed counts now
    output logic                          req_load,    // take the peer requests now
    output logic                          harq,        // HARQ active on the link
    output logic                          harq_offer,  // harq bit of our SETUP or SETUP_ACK

    // Counter events
    output logic cnt_timeout,
    output logic cnt_link_down,
    output logic cnt_epoch_drop,
    output logic cnt_restart
);

  localparam logic [1:0] SETTLE = 2'd3;  // cycles after a link event while bnh_ack restarts its section
  localparam int unsigned SEC_WAIT_BIT = 12;  // give up waiting for a rebuilt section after 4096 cycles

  // STATE
  link_state_e                   state_q;
  logic        [    EPOCH_W-1:0] epoch_q;
  logic                          heard_data_q;  // DATA of this epoch heard since link-up
  logic        [            7:0] tries_q;
  logic        [    CYCLE_W-1:0] timer_q;
  logic                          timer_armed_q;
  logic        [    CYCLE_W-1:0] turn_q;
  logic                          turn_need_q;
  logic                          tx_busy_q;
  logic                          answer_q;  // a heard burst waits for its answer
  logic        [            1:0] settle_q;
  logic                          send_q;  // timeout or setup send waiting for the ACK section
  burst_type_e                   send_type_q;
  logic                          setup_ack_q;  // answer with SETUP_ACK
  logic                          restart_q;  // link-up of a restart is due
  logic        [    EPOCH_W-1:0] restart_epoch_q;
  logic        [BURST_NUM_W-1:0] burst_num_q;
  logic                          linkup_q;
  logic                          linkdown_q;
  logic                          rx_tail_q;  // burst over at the input, its end not yet reported
  logic                          down_pend_q;  // LINK_EN cleared, link not yet taken down

  logic                          heard_setup_q;  // last burst header heard was a good SETUP
  logic                          peer_harq_q;  // harq bit of the last good SETUP or SETUP_ACK heard
  logic                          offer_q;  // harq bit of our last SETUP
  logic                          harq_q;
  logic                          restart_harq_q;  // HARQ agreed by the SETUP of a pending restart

  // EVENTS
  logic                          link_en;
  logic                          responder;
  logic                          hdr_good;
  logic                          hdr_current;
  logic                          ev_disable;
  logic                          ev_init;
  logic                          ev_rx_end;
  logic                          hearing;
  logic                          sec_event;
  logic                          setup_good;
  logic                          setup_linkup;
  logic                          setup_repeat;
  logic                          setup_restart;
  logic                          setup_ack_good;
  logic                          sec_fresh;
  logic                          settled;
  logic                          turn_done;
  logic                          answer_ready;
  logic                          ev_decide;
  logic                          answer_yes;
  burst_type_e                   answer_type;
  logic                          ev_send;
  logic        [    CYCLE_W-1:0] timeout_limit;
  logic                          ev_timeout;
  logic                          tries_spent;
  logic                          ev_tries_down;
  logic                          ev_down;

  // A clear of LINK_EN holds until the link is down, even if LINK_EN is set again meanwhile
  assign link_en = cfg.link_en && !down_pend_q;
  assign responder = cfg.role_responder;
  assign hdr_good = hrx_hdr_valid && hrx_hdr_ok;
  assign hdr_current = (hrx_epoch == epoch_q);

  // Link enable cleared; waits for our own burst to finish
  assign ev_disable = !link_en && (state_q != LINK_DOWN) && !tx_busy_q && !restart_q;

  // Initiator opens a new epoch
  assign ev_init = link_en && !responder && (state_q == LINK_DOWN) && !tx_busy_q && !restart_q;

  // A burst counts as heard from its first beat until its end is reported
  assign hearing = hrx_rx_active || rx_tail_q;

  // Bursts heard while we transmit are not answered
  assign ev_rx_end = hrx_rx_end && link_en && !tx_busy_q;

  // Peer ACK section result, judged by the header of its own burst. A burst cut
  // off by the next header has its section checked after that header is heard.
  assign sec_event = ack_peer_done && !tx_busy_q && link_en && !restart_q;
  assign setup_good = sec_event && ack_peer_ok && (ack_peer_type == BURST_SETUP) && responder;
  assign setup_linkup = setup_good && (state_q == LINK_DOWN);
  assign setup_repeat = setup_good && (state_q == LINK_UP) && (ack_peer_epoch == epoch_q) &&
      !heard_data_q;
  assign setup_restart = setup_good && (state_q == LINK_UP) && !setup_repeat;
  assign setup_ack_good = sec_event && ack_peer_ok && (ack_peer_type == BURST_SETUP_ACK) &&
      !responder && (state_q == LINK_SETUP) && (ack_peer_epoch == epoch_q);

  assign freed_load = ack_peer_done && ack_peer_ok && (state_q == LINK_UP) &&
      (ack_peer_epoch == epoch_q) &&
      ((ack_peer_type == BURST_DATA) || (ack_peer_type == BURST_ACK_REQ));
  assign caps_load = setup_linkup || setup_restart || setup_ack_good;

  // ANSWER
  // The ACK section stays valid from the previous burst until bnh_ack starts
  // the rebuild for the burst just heard, and a cut-off burst's rebuild can
  // follow the next burst's end. bnh_ack therefore marks its section current
  // once it is built for the last burst end. The request section is withdrawn
  // at each of those builds and offered again only when its newest one is
  // done, which is before the ACK section is current again. Nothing is decided
  // while a burst arrives or before the turnaround has passed. The region is
  // built from the decision on, ACK section first, so a burst that starts
  // within the turnaround must restart the wait for the answer to carry the
  // section built after it.
  assign turn_done = (turn_q >= cfg.turnaround);
  assign settled = (settle_q == '0) && !linkup_q && !linkdown_q && !restart_q;
  assign sec_fresh = ack_sec_valid && settled && (ack_sec_newest || turn_q[SEC_WAIT_BIT]);
  assign answer_ready = answer_q && sec_fresh && !tx_busy_q && !ack_peer_done && !restart_q &&
      link_en && !hearing;
  assign ev_decide = answer_ready && turn_done;

  always_comb begin
    answer_yes  = 1'b0;
    answer_type = BURST_DATA;
    case (state_q)
      LINK_UP: begin
        if (setup_ack_q) begin
          answer_yes  = 1'b1;
          answer_type = BURST_SETUP_ACK;
        end else if (!(responder && heard_setup_q)) begin
          answer_yes  = 1'b1;
          answer_type = BURST_DATA;
        end
      end
      LINK_SETUP: begin
        answer_yes  = 1'b1;
        answer_type = BURST_SETUP;
      end
      default: begin
        answer_yes = 1'b0;
      end
    endcase
  end

  // TIMEOUT
  assign timeout_limit = responder ? cfg.timeout_resp : cfg.timeout_init;
  assign ev_timeout = timer_armed_q && !answer_q && !send_q && !tx_busy_q && link_en &&
      (timer_q >= timeout_limit);
  assign tries_spent = ({1'b0, tries_q} + 9'd1) >= {1'b0, cfg.tries};
  assign ev_tries_down = ev_timeout && tries_spent;

  // Link taken down from up: TRIES timeouts, LINK_EN cleared or a restart
  assign ev_down = (state_q == LINK_UP) && (ev_disable || ev_tries_down || setup_restart);

  assign ev_send = send_q && sec_fresh && !tx_busy_q && !answer_q && link_en && !hearing;

  // TRANSMIT REQUEST
  assign tx_start = (ev_decide && answer_yes) || ev_send;
  assign tx_type = ev_send ? send_type_q : answer_type;
  assign tx_frags = !ev_send && answer_yes && (answer_type == BURST_DATA);

  // The planner may close open fragments and wait for them during the
  // turnaround, because that takes nothing and reads no section
  assign tx_prepare = answer_ready && answer_yes && (answer_type == BURST_DATA);

  // LINK STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= LINK_DOWN;
      epoch_q         <= '0;
      heard_data_q    <= 1'b0;
      tries_q         <= '0;
      restart_q       <= 1'b0;
      restart_epoch_q <= '0;
      linkup_q        <= 1'b0;
      linkdown_q      <= 1'b0;
      burst_num_q     <= '0;
    end else begin
      linkup_q   <= 1'b0;
      linkdown_q <= ev_down;

      if (ev_disable) begin
        state_q <= LINK_DOWN;
      end else if (ev_init) begin
        state_q     <= LINK_SETUP;
        epoch_q     <= epoch_q + 1'b1;
        tries_q     <= '0;
        burst_num_q <= '0;
      end else if (restart_q) begin
        restart_q    <= 1'b0;
        state_q      <= LINK_UP;
        epoch_q      <= restart_epoch_q;
        linkup_q     <= 1'b1;
        heard_data_q <= 1'b0;
        tries_q      <= '0;
        burst_num_q  <= '0;
      end else if (setup_linkup || setup_ack_good) begin
        state_q      <= LINK_UP;
        epoch_q      <= ack_peer_epoch;
        linkup_q     <= 1'b1;
        heard_data_q <= 1'b0;
        tries_q      <= '0;
        burst_num_q  <= '0;
      end else if (setup_restart) begin
        state_q         <= LINK_DOWN;
        restart_q       <= 1'b1;
        restart_epoch_q <= ack_peer_epoch;
      end else if (ev_tries_down) begin
        state_q <= LINK_DOWN;
        tries_q <= '0;
      end else begin
        if (ev_timeout) begin
          tries_q <= tries_q + 1'b1;
        end else if (hdr_good && (state_q == LINK_UP) && hdr_current) begin
          tries_q <= '0;
        end
        if (hdr_good && (state_q == LINK_UP) && hdr_current && (hrx_btype == BURST_DATA)) begin
          heard_data_q <= 1'b1;
        end
        if (tx_end) begin
          burst_num_q <= burst_num_q + 1'b1;
        end
      end
    end
  end

  // SETUP HEARD
  // A responder does not answer a SETUP whose section failed. The answer goes to
  // the last burst heard, so this one bit follows the headers, not the sections.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heard_setup_q <= 1'b0;
      setup_ack_q   <= 1'b0;
    end else begin
      if (hrx_hdr_valid) begin
        heard_setup_q <= hrx_hdr_ok && (hrx_btype == BURST_SETUP);
      end

      if (hrx_hdr_valid || ev_decide || ev_disable || ev_tries_down) begin
        setup_ack_q <= 1'b0;
      end else if (setup_linkup || setup_repeat || setup_restart) begin
        setup_ack_q <= 1'b1;
      end
    end
  end

  // HARQ ACTIVATION
  // The harq bit is taken from the header broadcast, because the section
  // result that brings the link up carries only the type and epoch of its
  // burst. Only SETUP and SETUP_ACK headers move it, so a later DATA header
  // heard before a section's late result does not change it. The initiator
  // offers FEC.HARQ in every SETUP and the responder's SETUP_ACK answers with
  // the agreement, so both ends take the same level at their link-up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_harq_q    <= 1'b0;
      offer_q        <= 1'b0;
      harq_q         <= 1'b0;
      restart_harq_q <= 1'b0;
    end else begin
      if (hdr_good && ((hrx_btype == BURST_SETUP) || (hrx_btype == BURST_SETUP_ACK))) begin
        peer_harq_q <= hrx_harq;
      end

      if (tx_start && (tx_type == BURST_SETUP)) begin
        offer_q <= cfg.fec_harq;
      end

      if (setup_restart) begin
        restart_harq_q <= cfg.fec_harq && peer_harq_q;
      end

      if (ev_down || ev_disable || ev_init) begin
        harq_q <= 1'b0;
      end else if (restart_q) begin
        harq_q <= restart_harq_q;
      end else if (setup_linkup) begin
        harq_q <= cfg.fec_harq && peer_harq_q;
      end else if (setup_ack_good) begin
        harq_q <= offer_q && peer_harq_q;
      end
    end
  end

  // ANSWER AND SEND REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q    <= 1'b0;
      settle_q    <= '0;
      turn_q      <= '0;
      turn_need_q <= 1'b0;
      send_q      <= 1'b0;
      send_type_q <= BURST_SETUP;
      tx_busy_q   <= 1'b0;
    end else begin
      if (linkup_q || linkdown_q) begin
        settle_q <= SETTLE;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      // A burst heard before ours has started moves the turnaround as well
      if (hrx_rx_end && link_en) begin
        turn_q <= '0;
      end else begin
        if (turn_q != '1) begin
          turn_q <= turn_q + 1'b1;
        end
      end

      if (ev_disable || ev_tries_down || !link_en) begin
        answer_q <= 1'b0;
      end else if (ev_rx_end) begin
        answer_q <= 1'b1;
      end else if (ev_decide) begin
        answer_q <= 1'b0;
      end

      if (ev_disable || ev_tries_down || ev_rx_end || ev_send || !link_en) begin
        send_q <= 1'b0;
      end else if (ev_init) begin
        // A link-down kept until our own burst ended still owes the peer its answer, so the
        // SETUP then waits for that answer or for our timeout
        send_q      <= !timer_armed_q;
        send_type_q <= BURST_SETUP;
      end else if (ev_timeout) begin
        send_q      <= 1'b1;
        send_type_q <= (state_q == LINK_UP) ? BURST_ACK_REQ : BURST_SETUP;
      end

      if (tx_start) begin
        tx_busy_q   <= 1'b1;
        turn_need_q <= !ev_send;
      end else begin
        if (tx_end) begin
          tx_busy_q <= 1'b0;
        end
        if (hrx_rx_end && link_en) begin
          turn_need_q <= 1'b1;
        end
      end
    end
  end

  // LINK ENABLE CLEARED
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_pend_q <= 1'b0;
    end else if (ev_disable) begin
      down_pend_q <= 1'b0;
    end else if (!cfg.link_en && (state_q != LINK_DOWN)) begin
      down_pend_q <= 1'b1;
    end
  end

  // RECEPTION
  // The end of a burst is reported a few cycles after its last beat, and a
  // cut-off end arrives while the next burst is already active.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tail_q <= 1'b0;
    end else if (hrx_rx_active) begin
      rx_tail_q <= 1'b1;
    end else if (hrx_rx_end) begin
      rx_tail_q <= 1'b0;
    end
  end

  // RESPONSE TIMER
  // Runs from the end of our own burst, held while a burst is heard, and
  // stopped while an answer is pending or a burst is on its way out. It keeps
  // running through the initiator's link-down at the end of its own burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_armed_q <= 1'b0;
      timer_q       <= '0;
    end else begin
      if (tx_end) begin
        timer_armed_q <= 1'b1;
        timer_q       <= '0;
      end else if (tx_start || ev_timeout || (ev_disable && responder) || !cfg.link_en) begin
        timer_armed_q <= 1'b0;
        timer_q       <= '0;
      end else if (timer_armed_q && !hrx_rx_active && !answer_q && (timer_q != '1)) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign tx_turn_ok = (!turn_need_q || turn_done) && !hearing;
  assign link_state = state_q;
  assign epoch = epoch_q;
  assign linked = (state_q == LINK_UP);
  assign linkup = linkup_q;
  assign linkdown = linkdown_q;
  assign burst_num = burst_num_q;
  assign harq = harq_q;
  assign harq_offer = responder ? harq_q : cfg.fec_harq;
  assign req_load       = hdr_good && (state_q == LINK_UP) && hdr_current &&
      ((hrx_btype == BURST_DATA) || (hrx_btype == BURST_ACK_REQ));

  assign cnt_timeout = ev_timeout;
  assign cnt_link_down = ev_down;
  assign cnt_epoch_drop = hdr_good && (state_q != LINK_DOWN) && !hdr_current &&
      ((hrx_btype == BURST_DATA) || (hrx_btype == BURST_ACK_REQ));
  assign cnt_restart = setup_restart;

endmodule
