// Testbench of the reorder store's held slots, late verdicts and beat patches.
`timescale 1ns / 1ps
module tb_reorder_harq;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = 65536;
  parameter int unsigned IRS_DEPTH = 8;  // taken with the build, not used

  localparam int unsigned NC = 4;
  localparam int unsigned BLOCKS = BUF_BYTES / BLOCK_BYTES;
  localparam int unsigned CAP = BLOCKS / NC;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned DRAIN_LIMIT = 200000;

  typedef enum int {
    F_OK,            // good verdict at once
    F_HOLD_DELIVER,  // held, patched, recovered
    F_HOLD_RELEASE,  // held, patched, released, then sent again
    F_HOLD_SKIP,     // held, patched, SKIP, then a late verdict
    F_HOLE_SKIP      // never received, SKIP
  } fate_e;

  typedef struct {
    int unsigned cls;
    int unsigned cs;
    int unsigned beat;
    logic [BEAT_BYTES-1:0] mask;
    logic [BEAT_W-1:0] bits;
  } patch_item_t;

  typedef struct {
    int unsigned cls;
    int unsigned cs;
    bit deliver;
    bit wait_skip;
  } late_item_t;

  // CLOCK, RESET, WATCHDOG
  logic        clk;
  logic        rst_n;
  int unsigned cyc;
  int unsigned errors;
  int unsigned seed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "tb_reorder_harq: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  cfg_t                                                cfg;
  logic                                                bst_ror_linkup;
  logic                                                bst_ror_linkdown;
  logic                                                rxc_ror_frag_valid;
  rx_frag_t                                            rxc_ror_frag;
  logic                                                rxc_ror_data_valid;
  logic          [         BEAT_W-1:0]                 rxc_ror_data;
  logic                                                rxc_ror_data_last;
  logic                                                rxc_ror_verdict_valid;
  logic                                                rxc_ror_verdict_ok;
  logic                                                rxc_ror_verdict_hold;
  logic                                                rxc_ror_skip_valid;
  rx_skip_t                                            rxc_ror_skip;
  logic          [NUM_CLASSES_MAX-1:0][ BLK_CNT_W-1:0] ror_rxc_free_blks;
  logic                                                rxc_ror_late_valid;
  harq_verdict_t                                       rxc_ror_late;
  logic                                                ror_rxc_late_ready;
  logic                                                ror_rxc_hold_ok;
  logic                                                hqr_ror_patch_valid;
  patch_addr_t                                         hqr_ror_patch_addr;
  logic          [     BEAT_BYTES-1:0]                 hqr_ror_patch_mask;
  logic          [         BEAT_W-1:0]                 hqr_ror_patch_xor;
  logic                                                ror_hqr_patch_ready;
  logic          [NUM_CLASSES_MAX-1:0][  CREDIT_W-1:0] ror_ack_freed;
  logic          [             NC-1:0]                 m_axis_tvalid;
  logic          [             NC-1:0]                 m_axis_tready;
  logic          [             NC-1:0][    BEAT_W-1:0] m_axis_tdata;
  logic          [             NC-1:0][BEAT_BYTES-1:0] m_axis_tkeep;
  logic          [             NC-1:0]                 m_axis_tlast;
  logic          [             NC-1:0]                 m_axis_tuser;
  cnt_inc_t                                            ror_csr_cnt;

  bnh_reorder #(
      .BUF_BYTES  (BUF_BYTES),
      .NUM_CLASSES(NC)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .bst_ror_linkup       (bst_ror_linkup),
      .bst_ror_linkdown     (bst_ror_linkdown),
      .rxc_ror_frag_valid   (rxc_ror_frag_valid),
      .rxc_ror_frag         (rxc_ror_frag),
      .rxc_ror_data_valid   (rxc_ror_data_valid),
      .rxc_ror_data         (rxc_ror_data),
      .rxc_ror_data_last    (rxc_ror_data_last),
      .rxc_ror_verdict_valid(rxc_ror_verdict_valid),
      .rxc_ror_verdict_ok   (rxc_ror_verdict_ok),
      .rxc_ror_verdict_hold (rxc_ror_verdict_hold),
      .rxc_ror_skip_valid   (rxc_ror_skip_valid),
      .rxc_ror_skip         (rxc_ror_skip),
      .ror_rxc_free_blks    (ror_rxc_free_blks),
      .ror_rxc_hold_ok      (ror_rxc_hold_ok),
      .rxc_ror_late_valid   (rxc_ror_late_valid),
      .rxc_ror_late         (rxc_ror_late),
      .ror_rxc_late_ready   (ror_rxc_late_ready),
      .hqr_ror_patch_valid  (hqr_ror_patch_valid),
      .hqr_ror_patch_addr   (hqr_ror_patch_addr),
      .hqr_ror_patch_mask   (hqr_ror_patch_mask),
      .hqr_ror_patch_xor    (hqr_ror_patch_xor),
      .ror_hqr_patch_ready  (ror_hqr_patch_ready),
      .ror_ack_freed        (ror_ack_freed),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tkeep         (m_axis_tkeep),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .ror_csr_cnt          (ror_csr_cnt)
  );

  // HOLDS ONLY ONCE THE STORE TAKES THEM
  // The flag stays high from its rise until the next reset, through link events
  bit hold_ok_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_ok_seen <= 1'b0;
    end else begin
      if (ror_rxc_hold_ok) begin
        hold_ok_seen <= 1'b1;
      end else if (hold_ok_seen) begin
        $display("ERROR at cycle %0d: the store stopped taking held fragments", cyc);
        errors++;
      end
      if (rxc_ror_verdict_valid && rxc_ror_verdict_hold && !ror_rxc_hold_ok) begin
        $display("ERROR at cycle %0d: hold sent while the store cannot take it", cyc);
        errors++;
      end
    end
  end

  // TRACE
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (rxc_ror_frag_valid)
        $display(
            "%0d: header class %0d cs %0d len %0d",
            cyc,
            rxc_ror_frag.cls,
            rxc_ror_frag.class_seq,
            rxc_ror_frag.len_m1 + 1
        );
      if (rxc_ror_data_valid) $display("%0d: beat last %0d", cyc, rxc_ror_data_last);
      if (rxc_ror_verdict_valid)
        $display("%0d: verdict ok %0d hold %0d", cyc, rxc_ror_verdict_ok, rxc_ror_verdict_hold);
      if (rxc_ror_skip_valid)
        $display("%0d: skip class %0d cs %0d", cyc, rxc_ror_skip.cls, rxc_ror_skip.class_seq);
      if (rxc_ror_late_valid && ror_rxc_late_ready)
        $display(
            "%0d: late class %0d cs %0d deliver %0d",
            cyc,
            rxc_ror_late.cls,
            rxc_ror_late.class_seq,
            rxc_ror_late.deliver
        );
      if (hqr_ror_patch_valid && ror_hqr_patch_ready)
        $display(
            "%0d: patch class %0d cs %0d beat %0d",
            cyc,
            hqr_ror_patch_addr.cls,
            hqr_ror_patch_addr.class_seq,
            hqr_ror_patch_addr.beat
        );
    end
  end

  // RANDOM NUMBERS
  function automatic int unsigned rnd(int unsigned n);
    return $urandom % n;
  endfunction

  // REFERENCE MODEL
  // Frames expected on each port, and the freed blocks of every slot passed
  typedef byte unsigned frame_t[$];
  frame_t exp_frames[NC][$];
  int unsigned exp_freed[NC];
  int unsigned next_cs[NC];
  int unsigned got_frames[NC];
  int unsigned frames_total;

  // Patches and late verdicts waiting, with their progress by class and class_seq
  patch_item_t patch_q[$];
  patch_item_t patch_stage[$];  // patches of a fragment not yet held
  late_item_t late_q[$];
  int unsigned patch_total[int unsigned];
  int unsigned patch_done[int unsigned];
  bit skip_sent[int unsigned];
  bit late_done[int unsigned];
  bit abort_ports;
  int unsigned patches_taken;
  int unsigned lates_taken;
  int unsigned rx_beats;
  int unsigned skips_meeting_patch;  // SKIPs of held slots with a patch still unwritten
  int unsigned lates_waiting;  // cycles a late verdict waited for patch writes

  function automatic int unsigned key(int unsigned c, int unsigned cs);
    return c * 65536 + (cs % 65536);
  endfunction

  // EGRESS MONITOR
  int unsigned ready_pct;
  frame_t      cur_frame [NC];

  always @(negedge clk) begin
    for (int c = 0; c < NC; c++) begin
      m_axis_tready[c] = (rnd(100) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        if (m_axis_tvalid[c] && m_axis_tready[c]) begin
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (m_axis_tkeep[c][b]) begin
              cur_frame[c].push_back(m_axis_tdata[c][8*b+:8]);
            end
          end
          if (m_axis_tlast[c]) begin
            check_frame(c);
          end
        end
      end
    end
  end

  task automatic check_frame(int c);
    frame_t exp;
    if (m_axis_tuser[c]) begin
      $display("ERROR class %0d: frame ended with tuser at cycle %0d", c, cyc);
      errors++;
    end
    if (exp_frames[c].size() == 0) begin
      $display("ERROR class %0d: unexpected frame of %0d bytes at cycle %0d", c,
               cur_frame[c].size(), cyc);
      errors++;
    end else begin
      exp = exp_frames[c].pop_front();
      if (exp.size() != cur_frame[c].size()) begin
        $display("ERROR class %0d: frame of %0d bytes, expected %0d, cycle %0d", c,
                 cur_frame[c].size(), exp.size(), cyc);
        errors++;
      end else begin
        for (int i = 0; i < exp.size(); i++) begin
          if (exp[i] != cur_frame[c][i]) begin
            $display("ERROR class %0d: frame byte %0d is %02x, expected %02x, cycle %0d", c, i,
                     cur_frame[c][i], exp[i], cyc);
            errors++;
            break;
          end
        end
      end
    end
    got_frames[c]++;
    frames_total++;
    cur_frame[c].delete();
  endtask

  // RECEIVE SIDE DRIVER
  // Inputs change at the falling edge. A fragment takes its header with its
  // first beat, one beat a cycle, and its verdict in the cycle after the last.
  task automatic idle_rx();
    rxc_ror_frag_valid    = 1'b0;
    rxc_ror_data_valid    = 1'b0;
    rxc_ror_data_last     = 1'b0;
    rxc_ror_verdict_valid = 1'b0;
    rxc_ror_verdict_ok    = 1'b0;
    rxc_ror_verdict_hold  = 1'b0;
    rxc_ror_skip_valid    = 1'b0;
  endtask

  task automatic wait_room(int c, int unsigned blks);
    int unsigned n;
    n = 0;
    while (ror_rxc_free_blks[c] < blks) begin
      @(negedge clk);
      n++;
      if (n > DRAIN_LIMIT) begin
        $fatal(1, "tb_reorder_harq: class %0d never had %0d blocks of room", c, blks);
      end
    end
  endtask

  // verdict: 0 free, 1 good, 2 held
  task automatic send_frag(int c, int unsigned cs, byte unsigned pl[$], int verdict, int gap);
    int unsigned nbeats;
    rx_frag_t    f;
    nbeats = (pl.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    if (trace)
      $display("%0d: send class %0d cs %0d bytes %0d verdict %0d", cyc, c, cs, pl.size(), verdict);
    wait_room(c, (pl.size() + BLOCK_BYTES - 1) / BLOCK_BYTES);
    f           = '0;
    f.cls       = CLASS_W'(c);
    f.class_seq = SEQ_W'(cs);
    f.len_m1    = LEN_W'(pl.size() - 1);
    f.ffo_valid = 1'b1;
    f.ffo       = '0;
    for (int b = 0; b < nbeats; b++) begin
      logic [BEAT_W-1:0] d;
      d = '0;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (b * BEAT_BYTES + i < pl.size()) begin
          d[8*i+:8] = pl[b*BEAT_BYTES+i];
        end
      end
      rxc_ror_frag_valid = (b == 0);
      rxc_ror_frag       = f;
      rxc_ror_data_valid = 1'b1;
      rxc_ror_data       = d;
      rxc_ror_data_last  = (b == nbeats - 1);
      rx_beats++;
      @(negedge clk);
    end
    idle_rx();
    rxc_ror_verdict_valid = 1'b1;
    rxc_ror_verdict_ok    = (verdict == 1);
    rxc_ror_verdict_hold  = (verdict == 2);
    @(negedge clk);
    idle_rx();
    repeat (gap) @(negedge clk);
  endtask

  task automatic send_skip(int c, int unsigned cs, int unsigned len);
    rxc_ror_skip_valid     = 1'b1;
    rxc_ror_skip.cls       = CLASS_W'(c);
    rxc_ror_skip.class_seq = SEQ_W'(cs);
    rxc_ror_skip.len_m1    = LEN_W'(len - 1);
    @(negedge clk);
    idle_rx();
    repeat (2) @(negedge clk);
  endtask

  // PATCH AND LATE VERDICT DRIVERS
  // Each port is sampled half a cycle after the falling edge, when the
  // inputs of every driver have settled.
  initial begin
    hqr_ror_patch_valid = 1'b0;
    hqr_ror_patch_addr  = '0;
    hqr_ror_patch_mask  = '0;
    hqr_ror_patch_xor   = '0;
    forever begin
      @(negedge clk);
      if (abort_ports) begin
        hqr_ror_patch_valid = 1'b0;
      end else if (patch_q.size() != 0) begin
        patch_item_t p;
        p                            = patch_q[0];
        hqr_ror_patch_valid          = 1'b1;
        hqr_ror_patch_addr.cls       = CLASS_W'(p.cls);
        hqr_ror_patch_addr.class_seq = SEQ_W'(p.cs);
        hqr_ror_patch_addr.beat      = (LEN_W - BEAT_W_LOG)'(p.beat);
        hqr_ror_patch_mask           = p.mask;
        hqr_ror_patch_xor            = p.bits;
        #0.5;
        if (ror_hqr_patch_ready && !abort_ports) begin
          patch_done[key(p.cls, p.cs)]++;
          patches_taken++;
          void'(patch_q.pop_front());
        end
      end else begin
        hqr_ror_patch_valid = 1'b0;
      end
    end
  end

  initial begin
    rxc_ror_late_valid = 1'b0;
    rxc_ror_late       = '0;
    forever begin
      @(negedge clk);
      rxc_ror_late_valid = 1'b0;
      if (!abort_ports && late_q.size() != 0) begin
        late_item_t  l;
        int unsigned k;
        l = late_q[0];
        k = key(l.cls, l.cs);
        if ((patch_done[k] == patch_total[k]) && (!l.wait_skip || skip_sent[k])) begin
          rxc_ror_late_valid     = 1'b1;
          rxc_ror_late.cls       = CLASS_W'(l.cls);
          rxc_ror_late.seq       = SEQ_W'(l.cs);
          rxc_ror_late.class_seq = SEQ_W'(l.cs);
          rxc_ror_late.deliver   = l.deliver;
          #0.5;
          if (ror_rxc_late_ready && !abort_ports) begin
            late_done[k] = 1'b1;
            lates_taken++;
            void'(late_q.pop_front());
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rxc_ror_late_valid && !ror_rxc_late_ready && (u_dut.hq_chk_patch_cnt != '0)) begin
      lates_waiting++;
    end
  end

  // FRAGMENT CONTENT
  // One whole frame per payload: the delimiter, then random bytes
  function automatic frame_t make_payload(int unsigned len);
    frame_t pl;
    int unsigned flen;
    flen = len - 4;
    pl.push_back(byte'(flen & 8'hff));
    pl.push_back(byte'((flen >> 8) & 8'hff));
    pl.push_back(8'h00);
    pl.push_back(8'h00);
    for (int i = 4; i < len; i++) begin
      pl.push_back(byte'(rnd(256)));
    end
    return pl;
  endfunction

  function automatic frame_t frame_of(frame_t pl);
    frame_t f;
    for (int i = 4; i < pl.size(); i++) begin
      f.push_back(pl[i]);
    end
    return f;
  endfunction

  // Corrupt some bytes past the delimiter and stage the patches that undo
  // them, one or two per beat touched, so that two patches can meet in a beat.
  // They are queued once the fragment is held.
  task automatic corrupt(int c, int unsigned cs, ref frame_t pl, input int unsigned nerr);
    logic        [BEAT_BYTES-1:0] mask[int unsigned];
    logic        [    BEAT_W-1:0] bits[int unsigned];
    int unsigned                  n;
    for (int e = 0; e < nerr; e++) begin
      int unsigned  off;
      byte unsigned v;
      off = 4 + rnd(pl.size() - 4);
      v   = byte'(1 + rnd(255));
      if (!mask.exists(off / BEAT_BYTES)) begin
        mask[off/BEAT_BYTES] = '0;
        bits[off/BEAT_BYTES] = '0;
      end
      if (!mask[off/BEAT_BYTES][off%BEAT_BYTES]) begin
        pl[off] = pl[off] ^ v;
        mask[off/BEAT_BYTES][off%BEAT_BYTES] = 1'b1;
        bits[off/BEAT_BYTES][8*(off%BEAT_BYTES)+:8] = v;
      end
    end
    n = 0;
    foreach (mask[b]) begin
      patch_item_t p;
      p.cls  = c;
      p.cs   = cs;
      p.beat = b;
      if (rnd(3) == 0 && $countones(mask[b]) > 1) begin
        logic [BEAT_BYTES-1:0] m1;
        m1 = '0;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (mask[b][i] && rnd(2) == 0) m1[i] = 1'b1;
        end
        p.mask = m1;
        p.bits = bits[b];
        patch_stage.push_back(p);
        p.mask = mask[b] & ~m1;
        patch_stage.push_back(p);
        n += 2;
      end else begin
        p.mask = mask[b];
        p.bits = bits[b];
        patch_stage.push_back(p);
        n++;
      end
    end
    patch_total[key(c, cs)] = n;
    patch_done[key(c, cs)]  = 0;
  endtask

  task automatic release_patches();
    while (patch_stage.size() != 0) begin
      patch_q.push_back(patch_stage.pop_front());
    end
  endtask

  // ROUND OF MIXED TRAFFIC
  // Each class gets K fragments in class_seq order, interleaved over the
  // classes, with a random fate each. Held ones are patched and then
  // recovered, released and sent again, or reached by a SKIP first.
  task automatic round(int unsigned k, int unsigned max_len, bit check_freed);
    fate_e       fate  [NC] [$];
    frame_t      good  [NC] [$];
    int unsigned cs0   [NC];
    int unsigned len_of[NC] [$];
    late_item_t  l;

    for (int c = 0; c < NC; c++) begin
      cs0[c] = next_cs[c];
      for (int i = 0; i < k; i++) begin
        int unsigned r;
        int unsigned len;
        frame_t pl;
        r   = rnd(100);
        len = 8 + rnd(max_len - 7);
        pl  = make_payload(len);
        good[c].push_back(pl);
        len_of[c].push_back(len);
        fate[c].push_back(
            r < 50 ? F_OK : r < 70 ? F_HOLD_DELIVER : r < 82 ? F_HOLD_RELEASE :
                          r < 92 ? F_HOLD_SKIP : F_HOLE_SKIP);
        if (fate[c][i] == F_OK || fate[c][i] == F_HOLD_DELIVER || fate[c][i] == F_HOLD_RELEASE) begin
          exp_frames[c].push_back(frame_of(pl));
        end
        exp_freed[c] += (len + BLOCK_BYTES - 1) / BLOCK_BYTES;
        next_cs[c]++;
      end
    end

    // First copies, classes interleaved
    for (int i = 0; i < k; i++) begin
      for (int c = 0; c < NC; c++) begin
        int unsigned cs;
        frame_t pl;
        cs = cs0[c] + i;
        pl = good[c][i];
        case (fate[c][i])
          F_OK: send_frag(c, cs, pl, 1, rnd(3));
          F_HOLE_SKIP: send_skip(c, cs, len_of[c][i]);
          default: begin
            corrupt(c, cs, pl, 1 + rnd(6));
            skip_sent[key(c, cs)] = 1'b0;
            late_done[key(c, cs)] = 1'b0;
            send_frag(c, cs, pl, 2, rnd(3));
            release_patches();
            l.cls = c;
            l.cs = cs;
            l.deliver = (fate[c][i] == F_HOLD_DELIVER) ||
                ((fate[c][i] == F_HOLD_SKIP) && rnd(2) == 0);
            l.wait_skip = (fate[c][i] == F_HOLD_SKIP);
            late_q.push_back(l);
          end
        endcase
      end
    end

    // SKIPs of held slots, sent once some patch of the slot is taken and
    // while others may still be waiting for their write
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < k; i++) begin
        if (fate[c][i] == F_HOLD_SKIP) begin
          int unsigned kk;
          kk = key(c, cs0[c] + i);
          while (patch_done[kk] == 0) @(negedge clk);
          if (u_dut.hq_chk_patch_cnt != '0) skips_meeting_patch++;
          send_skip(c, cs0[c] + i, len_of[c][i]);
          skip_sent[kk] = 1'b1;
        end
      end
    end

    // Second copies of released fragments, once the release is taken
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < k; i++) begin
        if (fate[c][i] == F_HOLD_RELEASE) begin
          int unsigned kk;
          kk = key(c, cs0[c] + i);
          while (!late_done[kk]) @(negedge clk);
          repeat (4) @(negedge clk);
          send_frag(c, cs0[c] + i, good[c][i], 1, 2);
        end
      end
    end

    drain(check_freed);
  endtask

  task automatic drain(bit check_freed);
    int unsigned n;
    n = 0;
    while (late_q.size() != 0 || patch_q.size() != 0 || pending_frames() != 0) begin
      @(negedge clk);
      n++;
      if (n > DRAIN_LIMIT) begin
        $display("ERROR drain: %0d patches, %0d late verdicts and %0d frames still waiting",
                 patch_q.size(), late_q.size(), pending_frames());
        errors++;
        return;
      end
    end
    repeat (40) @(negedge clk);
    if (check_freed) begin
      for (int c = 0; c < NC; c++) begin
        if (ror_ack_freed[c] != CREDIT_W'(exp_freed[c])) begin
          $display("ERROR class %0d: freed %0d, expected %0d", c, ror_ack_freed[c], exp_freed[c]);
          errors++;
        end
        if (ror_rxc_free_blks[c] != BLK_CNT_W'(CAP)) begin
          $display("ERROR class %0d: room %0d after the drain, expected %0d", c,
                   ror_rxc_free_blks[c], CAP);
          errors++;
        end
      end
    end
  endtask

  function automatic int unsigned pending_frames();
    int unsigned n;
    n = 0;
    for (int c = 0; c < NC; c++) begin
      n += exp_frames[c].size();
    end
    return n;
  endfunction

  // LINK EVENTS
  task automatic link_event(bit up);
    @(negedge clk);
    bst_ror_linkup   = up;
    bst_ror_linkdown = !up;
    @(negedge clk);
    bst_ror_linkup   = 1'b0;
    bst_ror_linkdown = 1'b0;
    @(negedge clk);
  endtask

  // Link-down with patches accepted and not yet written: holds in every
  // class with many patches each, then the link goes down after a few are
  // taken. Frames behind the held slots are dropped with them.
  task automatic linkdown_with_patches();
    int unsigned taken0;
    abort_ports = 1'b1;
    for (int c = 0; c < NC; c++) begin
      frame_t pl;
      int unsigned cs;
      cs = next_cs[c];
      pl = make_payload(1024);
      exp_frames[c].push_back(frame_of(pl));
      send_frag(c, cs, pl, 1, 1);
      pl = make_payload(2048);
      corrupt(c, cs + 1, pl, 40);
      send_frag(c, cs + 1, pl, 2, 1);
      release_patches();
      pl = make_payload(512);
      send_frag(c, cs + 2, pl, 1, 1);
      next_cs[c] += 3;
    end
    while (exp_frames[0].size() + exp_frames[1].size() + exp_frames[2].size() +
           exp_frames[3].size() != 0) begin
      @(negedge clk);
    end
    taken0 = patches_taken;
    abort_ports = 1'b0;
    while (patches_taken < taken0 + 3) @(negedge clk);
    abort_ports = 1'b1;
    @(negedge clk);
    if (u_dut.hq_chk_patch_cnt == '0) begin
      $display("ERROR no accepted patch was waiting for its write at the link-down");
      errors++;
    end
    bst_ror_linkdown = 1'b1;
    @(negedge clk);
    bst_ror_linkdown = 1'b0;
    patch_q.delete();
    late_q.delete();
    abort_ports = 1'b0;
    repeat (20) @(negedge clk);
    if (m_axis_tvalid != '0) begin
      $display("ERROR egress still valid after the link-down");
      errors++;
    end
    link_event(1'b1);
    for (int c = 0; c < NC; c++) begin
      next_cs[c]   = 0;
      exp_freed[c] = 0;
    end
    repeat (10) @(negedge clk);
    for (int c = 0; c < NC; c++) begin
      if (ror_ack_freed[c] != '0 || ror_rxc_free_blks[c] != BLK_CNT_W'(CAP)) begin
        $display("ERROR class %0d: freed %0d and room %0d after the link-up", c, ror_ack_freed[c],
                 ror_rxc_free_blks[c]);
        errors++;
      end
    end
  endtask

  // PATCH RATE
  // Class 1 holds four 4 KiB fragments that take a patch in every beat,
  // while classes 0, 2 and 3 in turn receive 4 KiB fragments back to back.
  int unsigned rate_cycles;
  int unsigned rate_patches;
  int unsigned rate_rx_beats;

  task automatic patch_rate();
    frame_t      pl1    [4];
    bit          stop;
    int unsigned start;
    int unsigned cs1;
    int unsigned beats0;
    int unsigned taken0;
    ready_pct = 100;
    abort_ports = 1'b1;  // hold the patches back until the traffic runs
    cs1 = next_cs[1];
    for (int i = 0; i < 4; i++) begin
      frame_t bad;
      pl1[i] = make_payload(4096);
      bad = pl1[i];
      exp_frames[1].push_back(frame_of(pl1[i]));
      exp_freed[1] += 16;
      for (int b = 0; b < 64; b++) begin
        patch_item_t p;
        int unsigned off;
        off = b * BEAT_BYTES + 4 + rnd(BEAT_BYTES - 4);
        p.cls = 1;
        p.cs = cs1 + i;
        p.beat = b;
        p.mask = '0;
        p.bits = '0;
        p.mask[off%BEAT_BYTES] = 1'b1;
        p.bits[8*(off%BEAT_BYTES)+:8] = 8'h5a;
        bad[off] = bad[off] ^ 8'h5a;
        patch_q.push_back(p);
      end
      patch_total[key(1, cs1+i)] = 64;
      patch_done[key(1, cs1+i)]  = 0;
      send_frag(1, cs1 + i, bad, 2, 0);
    end
    next_cs[1] += 4;

    stop   = 1'b0;
    beats0 = rx_beats;
    taken0 = patches_taken;
    fork
      begin
        int unsigned k;
        k = 0;
        while (!stop) begin
          frame_t pl;
          int c;
          c  = (k % 3 == 0) ? 0 : (k % 3 == 1) ? 2 : 3;
          pl = make_payload(4096);
          exp_frames[c].push_back(frame_of(pl));
          exp_freed[c] += 16;
          send_frag(c, next_cs[c], pl, 1, 0);
          next_cs[c]++;
          k++;
        end
      end
      begin
        repeat (200) @(negedge clk);
        start = cyc;
        beats0 = rx_beats;
        abort_ports = 1'b0;
        while (patches_taken < taken0 + 256) @(negedge clk);
        rate_cycles = cyc - start;
        rate_patches = 256;
        rate_rx_beats = rx_beats - beats0;
        stop = 1'b1;
      end
    join
    for (int i = 0; i < 4; i++) begin
      late_item_t l;
      l.cls = 1;
      l.cs = cs1 + i;
      l.deliver = 1'b1;
      l.wait_skip = 1'b0;
      late_q.push_back(l);
    end
    drain(1'b1);
    ready_pct = 70;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    errors              = 0;
    ready_pct           = 70;
    abort_ports         = 1'b0;
    patches_taken       = 0;
    lates_taken         = 0;
    rx_beats            = 0;
    skips_meeting_patch = 0;
    lates_waiting       = 0;
    cfg                 = '0;
    cfg.class_en        = '1;
    for (int c = 0; c < NC; c++) begin
      cfg.rx_cap[c] = BLK_CNT_W'(CAP);
      exp_freed[c]  = 0;
      next_cs[c]    = 0;
      got_frames[c] = 0;
    end
    frames_total     = 0;
    bst_ror_linkup   = 1'b0;
    bst_ror_linkdown = 1'b0;
    rxc_ror_frag     = '0;
    rxc_ror_data     = '0;
    rxc_ror_skip     = '0;
    idle_rx();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // The held-slot index table clears itself after reset, one entry a cycle, and holds wait
    // for it
    begin
      int unsigned waited;
      waited = 0;
      while (!ror_rxc_hold_ok && waited < NC * BLOCKS + 8) begin
        @(negedge clk);
        waited++;
      end
      if (waited != NC * BLOCKS) begin
        $display("ERROR the store took held fragments %0d cycles after reset, expected %0d",
                 waited, NC * BLOCKS);
        errors++;
      end
    end
    link_event(1'b1);

    for (int r = 0; r < 6; r++) begin
      round(6, (r % 2 == 0) ? 600 : 2048, 1'b1);
    end
    linkdown_with_patches();
    for (int r = 0; r < 3; r++) begin
      round(6, 1024, 1'b1);
    end
    patch_rate();
    round(4, 300, 1'b1);

    $display("tb_reorder_harq: %0d frames, %0d patches and %0d late verdicts taken, %0d cycles",
             frames_total, patches_taken, lates_taken, cyc);
    $display(
        "tb_reorder_harq: %0d patch beats in %0d cycles (%0d.%02d a patch) with %0d receive beats",
        rate_patches, rate_cycles, rate_cycles / rate_patches,
        (100 * rate_cycles / rate_patches) % 100, rate_rx_beats);
    $display(
        "tb_reorder_harq: %0d SKIPs of held slots met an unwritten patch, %0d cycles of late verdicts waiting for patch writes",
        skips_meeting_patch, lates_waiting);
    if (skips_meeting_patch == 0 || lates_waiting == 0) begin
      $display("ERROR no SKIP met an unwritten patch, or no late verdict waited for one");
      errors++;
    end
    if (rate_cycles > 4 * rate_patches) begin
      $display("ERROR patch rate below one beat every 4 cycles");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_reorder_harq seed %0d buffer %0d", seed, BUF_BYTES);
    end else begin
      $display("FAIL tb_reorder_harq seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
