// APB AGENT AND DRIVER CALLS
class bnh_apb_agent;
  virtual bnh_apb_if vif;
  string name;
  int buf_bytes;
  int irs_depth;
  int num_classes;
  int accesses;
  int wait_limit = 20000;  // pclk cycles for PREADY

  // Figures of the last configuration
  int burst_max = 'h100000;
  int raw_mbps = 128000;
  longint t_init;
  longint t_resp;
  longint preamble_cycles;
  longint turnaround_cycles;
  longint cnt[NUM_CNT];
  bit [31:0] status;
  bit harq_offer;  // FEC.HARQ written by bnh_cfg

  function new(string name, virtual bnh_apb_if vif, int buf_bytes, int irs_depth, int num_classes);
    this.name = name;
    this.vif = vif;
    this.buf_bytes = buf_bytes;
    this.irs_depth = irs_depth;
    this.num_classes = num_classes;
  endfunction

  task idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
  endtask

  // One transfer; err also reports a transfer cut off by presetn
  task access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit err);
    int waited;
    @(posedge vif.pclk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.pclk);
      waited++;
    end while (!vif.pready && vif.presetn && waited < wait_limit);
    rdata = vif.prdata;
    err   = vif.pslverr;
    if (!vif.presetn) err = 1'b1;
    if (waited >= wait_limit)
      bnh_log::error({name, " apb"}, $sformatf("PREADY within %0d pclk", wait_limit),
                     $sformatf("none at 0x%03h", addr));
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rd;
    bit err;
    access(1'b1, addr, data, rd, err);
    if (err) bnh_log::error({name, " apb"}, $sformatf("write 0x%03h done", addr), "PSLVERR");
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    access(1'b0, addr, 32'h0, data, err);
    if (err) bnh_log::error({name, " apb"}, $sformatf("read 0x%03h done", addr), "PSLVERR");
  endtask

  task read_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFFFFFF);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      bnh_log::error({name, " reg"}, $sformatf("0x%03h = 0x%08h", addr, expected & mask),
                     $sformatf("0x%08h", data & mask));
  endtask

  // DRIVER CALLS
  task bnh_cfg(int burst_max, int frag, int fec, int classes, int lifetime_us);
    bit [31:0] fec_reg;
    this.burst_max = burst_max;
    write(REG_BURST_MAX, 32'(burst_max));
    write(REG_FRAG, 32'(frag / 256 - 1));
    if (fec == FEC_ADAPTIVE) fec_reg = 32'h39;
    else fec_reg = 32'((fec << 2) | (fec << 4));
    fec_reg[FEC_HARQ_BIT] = harq_offer;
    write(REG_FEC, fec_reg);
    write(REG_CLASSES, 32'((1 << classes) - 1));
    write(REG_LIFETIME_US, 32'(lifetime_us));
  endtask

  // Thresholds are corrected symbols per codeword
  task bnh_la_table(int mode, real enter_above, real leave_below, int hold_bursts);
    bit [31:0] row_b;
    write(REG_LA_ROW_A + 12'(8 * mode), {16'(int'(leave_below * 256.0)), 16'(int'(enter_above * 256.0))});
    read(REG_LA_ROW_B + 12'(8 * mode), row_b);
    row_b[7:0] = 8'(hold_bursts);
    write(REG_LA_ROW_B + 12'(8 * mode), row_b);
  endtask

  // Longest burst of the peer in cycles: burst_max at RS(255,223) with one spare block
  function longint longest_burst_cycles();
    longint per_block;
    longint blocks;
    longint beats;
    per_block = longint'(irs_depth) * 223;
    blocks = (longint'(burst_max) + 4096 + per_block - 1) / per_block + 1;
    beats = blocks * 4 * irs_depth + 1;
    return (beats * BEAT_RATE_MBPS + raw_mbps - 1) / raw_mbps;
  endfunction

  task bnh_link_up(int role, longint preamble_ns, longint turnaround_ns, int raw_mbps = 128000);
    longint ack_req_cycles;
    this.raw_mbps = raw_mbps;
    preamble_cycles = ns_to_cycles(preamble_ns);
    turnaround_cycles = ns_to_cycles(turnaround_ns);
    ack_req_cycles = ((4 * irs_depth + 1) * BEAT_RATE_MBPS + raw_mbps - 1) / raw_mbps;
    t_init = longest_burst_cycles() + 2 * turnaround_cycles + preamble_cycles + 1024;
    t_resp = 2 * t_init + preamble_cycles + ack_req_cycles + turnaround_cycles + 1024;
    write(REG_PREAMBLE, 32'(preamble_cycles));
    write(REG_TURNAROUND, 32'(turnaround_cycles));
    write(REG_TIMEOUT_INIT, 32'(t_init));
    write(REG_TIMEOUT_RESP, 32'(t_resp));
    write(REG_RX_HOLD_MAX, 32'(longest_burst_cycles() + 256));
    write(REG_CTRL, 32'(1 | (role << 1)));
  endtask

  task bnh_link_down();
    bit [31:0] ctrl;
    read(REG_CTRL, ctrl);
    write(REG_CTRL, ctrl & ~32'h1);
  endtask

  task read_counter(int i, output longint value);
    bit [31:0] lo;
    bit [31:0] hi;
    read(REG_CNT_LO + 12'(8 * i), lo);
    read(REG_CNT_HI + 12'(8 * i), hi);
    value = longint'({hi, lo});
  endtask

  task bnh_stats();
    for (int i = 0; i < NUM_CNT; i++) read_counter(i, cnt[i]);
    read(REG_STATUS, status);
  endtask

  function string stats_line();
    return $sformatf(
        "%s: goodput %0d B, frames in %0d, frags sent %0d resent %0d expired %0d/%0d, cw corrected %0d failed %0d, hdr fail %0d, frag hdr fail %0d, crc fail %0d, dup %0d, timeouts %0d, link-downs %0d, ack fail %0d, bursts tx %0d rx %0d, drops %0d/%0d/%0d/%0d, link-down drops %0d/%0d/%0d/%0d, mode %0d, harq %0d, kept %0d/%0d, held %0d recovered %0d released %0d, IR %0d/%0d/%0d, failed again %0d",
        name, cnt[0], cnt[23], cnt[1], cnt[2], cnt[3], cnt[22], cnt[4], cnt[5], cnt[7], cnt[8],
        cnt[9], cnt[10], cnt[11], cnt[12], cnt[13], cnt[15], cnt[16], cnt[24], cnt[25], cnt[26],
        cnt[27], cnt[32], cnt[33], cnt[34], cnt[35], status[17:16], status[STATUS_HARQ_BIT],
        cnt[CNT_CW_KEPT], cnt[CNT_CW_NOT_KEPT], cnt[CNT_FRAG_HELD], cnt[CNT_HELD_RECOVERED],
        cnt[CNT_HELD_RELEASED], cnt[CNT_IR_SENT], cnt[CNT_IR_ACCEPTED], cnt[CNT_IR_REJECTED],
        cnt[CNT_CW_FAILED_AGAIN]);
  endfunction

  // HARQ offered at the next link-up; bnh_cfg keeps the choice for later writes of FEC
  task bnh_harq(bit offer);
    bit [31:0] fec_reg;
    harq_offer = offer;
    read(REG_FEC, fec_reg);
    fec_reg[FEC_HARQ_BIT] = offer;
    write(REG_FEC, fec_reg);
  endtask

  function bit harq_active();
    return status[STATUS_HARQ_BIT];
  endfunction

  function string harq_line();
    return $sformatf(
        "%s HARQ %0d: cw kept %0d not kept %0d, held %0d recovered %0d released %0d, IR sent %0d accepted %0d rejected %0d, failed again %0d",
        name, status[STATUS_HARQ_BIT], cnt[CNT_CW_KEPT], cnt[CNT_CW_NOT_KEPT], cnt[CNT_FRAG_HELD],
        cnt[CNT_HELD_RECOVERED], cnt[CNT_HELD_RELEASED], cnt[CNT_IR_SENT], cnt[CNT_IR_ACCEPTED],
        cnt[CNT_IR_REJECTED], cnt[CNT_CW_FAILED_AGAIN]);
  endfunction

  task link_state(output int state);
    bit [31:0] s;
    read(REG_STATUS, s);
    state = int'(s[1:0]);
  endtask
endclass
