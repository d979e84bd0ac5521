  // LINK-DOWN DROP COUNTERS

  // The per-class link-down drop counters at reset, read-only, and the end of the counter block
  task t_ldn_drop_regs();
    reset_all();
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 4; c++) begin
        env.apb[s].write(REG_CNT_LO + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 32'hFFFFFFFF);
        env.apb[s].write(REG_CNT_HI + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 32'hFFFFFFFF);
        env.apb[s].read_expect(REG_CNT_LO + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 0);
        env.apb[s].read_expect(REG_CNT_HI + 12'(8 * (int'(CNT_LDN_DROP_C0) + c)), 0);
      end
      env.apb[s].read_expect(REG_CNT_LO + 12'(8 * NUM_CNT), 0);
      env.apb[s].read_expect(REG_CNT_HI + 12'(8 * NUM_CNT), 0);
      env.apb[s].read_expect(12'hFFC, 0);
      env.apb[s].read_expect(REG_SCRATCH, 0);
    end
  endtask

  // Tests of this group, dispatched by name
  task run_drops(output bit found);
    found = 1;
    case (name)
      "ldn_drop_regs": t_ldn_drop_regs();
      default: found = 0;
    endcase
  endtask
