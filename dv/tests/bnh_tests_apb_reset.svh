// APB BRIDGE RESETS

  // presetn falls between pclk edges at stepped times into a write, also in the clk cycle in
  // which the core takes it. The write lands whole or not at all, and nothing else is written.
  task apb_cut_by_presetn(int side);
    virtual bnh_apb_if vif;
    bit [31:0] rd;
    bit [31:0] prior;
    bit [31:0] value;
    bit err;
    int landed;
    vif = env.apb[side].vif;
    prior = 32'h0000_0000;
    landed = 0;
    for (int k = 0; k < 30; k++) begin
      value = 32'hA5C3_0F00 | 32'(k);
      @(posedge vif.pclk);
      fork
        env.apb[side].access(1'b1, REG_SCRATCH, value, rd, err);
        begin
          // Never on a pclk edge: the edges are 5,000 ps apart
          #(10250 + 1000 * k);
          vif.presetn <= 1'b0;
        end
      join
      env.apb[side].idle();
      repeat (4) @(posedge vif.pclk);
      vif.presetn <= 1'b1;
      repeat (2) @(posedge vif.pclk);
      env.apb[side].read(REG_SCRATCH, rd);
      expect_true(rd == prior || rd == value, $sformatf("write cut by presetn at step %0d", k),
                  $sformatf("SCRATCH %08h or %08h", prior, value), $sformatf("%08h", rd));
      if (rd == value) landed++;
      prior = rd;
      env.apb[side].read_expect(REG_CTRL, 0);
      env.apb[side].read_expect(REG_FEC, 32'h38);
    end
    bnh_log::info($sformatf("writes cut by presetn: %0d of 30 landed", landed));
    expect_true(landed > 0 && landed < 30, "writes cut by presetn", "some landed and some not",
                $sformatf("%0d of 30 landed", landed));
  endtask

  // rst_n falls between pclk edges at stepped times into a read of SCRATCH. The read completes
  // with PSLVERR, or with the value written before, and the reset clears SCRATCH.
  task apb_cut_by_rst(int side);
    virtual bnh_apb_if vif;
    bit [31:0] rd;
    bit [31:0] value;
    bit err;
    int refused;
    vif = env.apb[side].vif;
    refused = 0;
    for (int k = 0; k < 20; k++) begin
      value = 32'h5A3C_F000 | 32'(k);
      env.apb[side].write(REG_SCRATCH, value);
      @(posedge vif.pclk);
      fork
        env.apb[side].access(1'b0, REG_SCRATCH, 32'h0, rd, err);
        begin
          #(20250 + 2000 * k);
          env.bb[side].rst_n <= 1'b0;
        end
      join
      if (err) refused++;
      else
        expect_true(rd == value, $sformatf("read cut by rst_n at step %0d", k),
                    $sformatf("PSLVERR or %08h", value), $sformatf("OKAY with %08h", rd));
      cycles(40);
      env.bb[side].rst_n <= 1'b1;
      cycles(16);
      env.apb[side].read_expect(REG_SCRATCH, 0);
    end
    bnh_log::info($sformatf("reads cut by rst_n: %0d of 20 refused", refused));
    expect_true(refused > 0 && refused < 20, "reads cut by rst_n", "some refused and some done",
                $sformatf("%0d of 20 refused", refused));
  endtask

  // Reads of SCRATCH whose access phase the bridge first samples at pclk edge k after rst_n
  // rises, k = 1 to 16. Each is refused or returns the reset value, and the first edge at which
  // one is not refused, and the edge of its answer, are logged.
  task apb_after_rst(int side);
    virtual bnh_apb_if vif;
    bit [31:0] rd;
    bit err;
    int edges;
    int first_ok;
    int first_ok_done;
    vif = env.apb[side].vif;
    first_ok = 0;
    first_ok_done = 0;
    for (int k = 1; k <= 16; k++) begin
      env.apb[side].write(REG_SCRATCH, 32'h0000_0C00 | 32'(k));
      env.bb[side].rst_n <= 1'b0;
      cycles(40);
      edges = -2;
      @(posedge vif.pclk);
      fork
        begin
          repeat (2) @(posedge vif.pclk);
          #1;
          env.bb[side].rst_n <= 1'b1;
        end
        begin
          while (edges < 40) begin
            @(posedge vif.pclk);
            edges++;
          end
        end
        begin
          repeat (k - 1) @(posedge vif.pclk);
          env.apb[side].access(1'b0, REG_SCRATCH, 32'h0, rd, err);
          if (!err && first_ok == 0) begin
            first_ok = k;
            first_ok_done = edges;
          end
          expect_true(err || rd == 0, $sformatf("read at pclk edge %0d after rst_n rises", k),
                      "PSLVERR or 00000000", $sformatf("OKAY with %08h", rd));
        end
      join
      cycles(8);
    end
    bnh_log::info($sformatf(
                  "first read not refused: access phase at pclk edge %0d, answer seen at edge %0d",
                  first_ok, first_ok_done));
    expect_true(first_ok > 1, "reads after rst_n rises", "the first ones refused",
                $sformatf("first accepted at pclk edge %0d", first_ok));
  endtask

  task t_apb_reset();
    reset_all();
    // Classes the build lacks have their per-class registers at zero
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < 4; c++) begin
        env.apb[s].read_expect(REG_DRR_QUANTUM + 12'(4 * c), (c < num_classes) ? 32'd4096 : 32'd0);
        env.apb[s].read_expect(REG_TX_LIMIT + 12'(4 * c),
                               (c < num_classes) ? 32'(env.buf_bytes / 256 / num_classes) : 0);
        env.apb[s].read_expect(REG_RX_CAP + 12'(4 * c),
                               (c < num_classes) ? 32'(env.buf_bytes / 256 / num_classes) : 0);
      end
    apb_cut_by_presetn(SIDE_B);
    apb_cut_by_rst(SIDE_B);
    apb_after_rst(SIDE_B);
  endtask

  task run_apb_reset(output bit found);
    found = 1;
    case (name)
      "apb_reset": t_apb_reset();
      default: found = 0;
    endcase
  endtask
