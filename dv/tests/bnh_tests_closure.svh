  // STORE FULL
  // B offers a small receive capacity for one class at SETUP and stalls that class's egress, so A's
  // credit fills B's store. Egress then drains slowly, and the credit A gets back meets blocks that
  // are still being read out.
  task t_store_full();
    int cls;
    int cap_blocks;
    longint t0;
    bit full;
    reset_all();
    configure_both(2);
    cls = num_classes - 1;
    cap_blocks = 24;
    env.apb[SIDE_B].write(REG_RX_CAP + 12'(4 * cls), 32'(cap_blocks));
    link_up_both();
    env.snk[SIDE_B][cls].stalled = 1;
    traffic(SIDE_A, frames_given ? frames : 40, 64, 3000, 0, 0, 1 << cls);

    // Fill until A's credit for the class is spent
    t0 = bnh_log::cycle;
    full = 0;
    while (!full && bnh_log::cycle - t0 < 1500000 && !env.stop_requested) begin
      cycles(1000);
      full = env.arq[SIDE_A].reserved[cls] - env.arq[SIDE_A].freed_abs[cls] > cap_blocks - 4;
    end
    expect_true(full, "side 1 store full", $sformatf("class %0d credit of %0d blocks spent", cls, cap_blocks),
                $sformatf("%0d reserved, %0d freed", env.arq[SIDE_A].reserved[cls],
                          env.arq[SIDE_A].freed_abs[cls]));
    bnh_log::info($sformatf("store of class %0d full after %0d cycles", cls, bnh_log::cycle - t0));
    cycles(30000);

    // Slow drain, then full speed
    env.snk[SIDE_B][cls].ready_pct = 5;
    env.snk[SIDE_B][cls].stalled = 0;
    cycles(300000);
    env.snk[SIDE_B][cls].ready_pct = 100;
    drain();
    check_counters();
  endtask

  // RX_CAP WRITTEN WHILE LINKED
  // The peer keeps the capacity it heard at SETUP until the next link-up, so lowering RX_CAP while
  // linked must not cost a fragment that the old capacity allowed.
  task t_rx_cap_live();
    int cls;
    bring_up(2);
    cls = num_classes - 1;
    env.snk[SIDE_B][cls].stalled = 1;
    env.apb[SIDE_B].write(REG_RX_CAP + 12'(4 * cls), 32'h8);
    traffic(SIDE_A, frames_given ? frames : 30, 64, 2000, 0, 0, 1 << cls);
    cycles(100000);
    env.snk[SIDE_B][cls].stalled = 0;
    drain();
    check_counters();
    env.apb[SIDE_B].read_counter(CNT_RX_NOSPACE, env.apb[SIDE_B].cnt[CNT_RX_NOSPACE]);
    expect_true(env.apb[SIDE_B].cnt[CNT_RX_NOSPACE] == 0, "side 1 fragments dropped without room",
                "0 within the capacity heard at SETUP", $sformatf("%0d", env.apb[SIDE_B].cnt[CNT_RX_NOSPACE]));
  endtask

  // Tests of this group, dispatched by name
  task run_closure(output bit found);
    found = 1;
    case (name)
      "store_full": t_store_full();
      "rx_cap_live": t_rx_cap_live();
      default: found = 0;
    endcase
  endtask
