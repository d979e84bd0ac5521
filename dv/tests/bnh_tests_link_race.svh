  // RACES AT THE LINK, THE RECEIVER AND THE REGISTER BRIDGE

  // PER-CLASS REGISTERS OF CLASSES THE BUILD LACKS

  // Reset value of a per-class register of class c
  function bit [31:0] lr_class_reset(bit [11:0] base, int c);
    if (c >= num_classes) return 0;
    if (base == REG_DRR_QUANTUM) return 4096;
    return 32'(env.buf_bytes / 256 / num_classes);
  endfunction

  task lr_class_regs(int side, string what);
    bit [11:0] bases[3] = '{REG_DRR_QUANTUM, REG_TX_LIMIT, REG_RX_CAP};
    string names[3] = '{"DRR_QUANTUM", "TX_LIMIT", "RX_CAP"};
    for (int c = 0; c < 4; c++)
      foreach (bases[r]) begin
        bit [31:0] v;
        env.apb[side].read(bases[r] + 12'(4 * c), v);
        expect_true(v == lr_class_reset(bases[r], c), $sformatf("%s %s %s[%0d]", what, side ? "B" : "A", names[r], c),
                    $sformatf("%08h", lr_class_reset(bases[r], c)), $sformatf("%08h", v));
      end
    env.apb[side].read_expect(REG_CLASSES, 32'((1 << num_classes) - 1));
  endtask

  // Every per-class register after both resets, then after values were written to every class and
  // the clk domain alone was reset
  task t_drr_quantum_reset();
    reset_all();
    for (int s = 0; s < 2; s++) lr_class_regs(s, "after reset");
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) begin
        env.apb[s].write(REG_DRR_QUANTUM + 12'(4 * c), 32'h0000_0700);
        env.apb[s].write(REG_TX_LIMIT + 12'(4 * c), 32'd5);
        env.apb[s].write(REG_RX_CAP + 12'(4 * c), 32'd5);
      end
    for (int s = 0; s < 2; s++) env.apb[s].read_expect(REG_DRR_QUANTUM, 32'h0000_0700);
    for (int s = 0; s < 2; s++) env.bb[s].rst_n <= 1'b0;
    cycles(32);
    for (int s = 0; s < 2; s++) env.bb[s].rst_n <= 1'b1;
    cycles(32);
    for (int s = 0; s < 2; s++) lr_class_regs(s, "after clk reset");
  endtask

  // Tests of this group, dispatched by name
  task run_link_race(output bit found);
    found = 1;
    case (name)
      "drr_quantum_reset": t_drr_quantum_reset();
      default: found = 0;
    endcase
  endtask
