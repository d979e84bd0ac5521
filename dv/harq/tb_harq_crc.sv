module tb_harq_crc;
  import bnh_pkg::*;

  parameter int unsigned BUF_BYTES = BUF_BYTES_MAX;

  localparam int unsigned HELD = 2 * BUF_BYTES / HARQ_KEEP_BYTES;
  localparam int unsigned WATCHDOG = 4000000;
  localparam int unsigned DRAIN_LIMIT = 100;
  localparam int unsigned LIVE_MAX = 8;  // records being corrected at once
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;

  // CLOCK, RESET, COUNTERS
  logic        clk;
  logic        rst_n;
  int unsigned cyc;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "tb_harq_crc: watchdog at cycle %0d", cyc);
    end
  end

  // DUT
  logic                  hold_crc_valid;
  logic                  crc_hold_ready;
  logic [HELD_IDX_W-1:0] hold_crc_idx;
  logic [          31:0] hold_crc_crc;
  logic [          31:0] hold_crc_trailer;
  logic                  patch_crc_valid;
  logic                  crc_patch_ready;
  logic [HELD_IDX_W-1:0] patch_crc_idx;
  logic [     LEN_W-1:0] patch_crc_len_m1;
  logic                  patch_crc_trailer;
  logic [     LEN_W-1:0] patch_crc_offset;
  logic [           7:0] patch_crc_value;
  logic                  query_crc_valid;
  logic                  crc_query_ready;
  logic [HELD_IDX_W-1:0] query_crc_idx;
  logic                  crc_verdict_valid;
  logic [HELD_IDX_W-1:0] crc_verdict_idx;
  logic                  crc_verdict_match;
  logic [          31:0] crc_verdict_crc;
  logic [          31:0] crc_verdict_trailer;

  bnh_harq_crc #(
      .BUF_BYTES(BUF_BYTES)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold_crc_valid     (hold_crc_valid),
      .crc_hold_ready     (crc_hold_ready),
      .hold_crc_idx       (hold_crc_idx),
      .hold_crc_crc       (hold_crc_crc),
      .hold_crc_trailer   (hold_crc_trailer),
      .patch_crc_valid    (patch_crc_valid),
      .crc_patch_ready    (crc_patch_ready),
      .patch_crc_idx      (patch_crc_idx),
      .patch_crc_len_m1   (patch_crc_len_m1),
      .patch_crc_trailer  (patch_crc_trailer),
      .patch_crc_offset   (patch_crc_offset),
      .patch_crc_value    (patch_crc_value),
      .query_crc_valid    (query_crc_valid),
      .crc_query_ready    (crc_query_ready),
      .query_crc_idx      (query_crc_idx),
      .crc_verdict_valid  (crc_verdict_valid),
      .crc_verdict_idx    (crc_verdict_idx),
      .crc_verdict_match  (crc_verdict_match),
      .crc_verdict_crc    (crc_verdict_crc),
      .crc_verdict_trailer(crc_verdict_trailer)
  );

  // RANDOM NUMBERS
  logic [63:0] rng_q;

  function automatic int unsigned rnd(int unsigned n);
    rng_q = rng_q ^ (rng_q << 13);
    rng_q = rng_q ^ (rng_q >> 7);
    rng_q = rng_q ^ (rng_q << 17);
    return rng_q[31:0] % n;
  endfunction

  // REFERENCE CRC
  // Bytewise zlib CRC-32 over the testbench's own copy of the payload
  logic [31:0] crc_table[256];

  function automatic void make_crc_table();
    logic [31:0] value;
    for (int b = 0; b < 256; b++) begin
      value = 32'(b);
      for (int k = 0; k < 8; k++) begin
        value = value[0] ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
      end
      crc_table[b] = value;
    end
  endfunction

  // RECORDS
  typedef struct packed {
    logic             trailer;
    logic [LEN_W-1:0] where;
    logic [7:0]       value;
  } fix_t;

  typedef struct packed {
    logic [HELD_IDX_W-1:0] idx;
    logic [31:0]           crc;
    logic [31:0]           trailer;
    logic                  last;          // after the record's last correction
    logic                  has_zlib;
    logic [31:0]           zlib_crc;
    logic [31:0]           zlib_trailer;
  } expect_t;

  logic [7:0] ref_data[HARQ_HELD_MAX][FRAG_BYTES_MAX];
  int unsigned ref_len[HARQ_HELD_MAX];
  logic [31:0] ref_trailer[HARQ_HELD_MAX];
  fix_t ref_fixes[HARQ_HELD_MAX][$];
  logic ref_has_zlib[HARQ_HELD_MAX];
  logic [31:0] ref_zlib_crc[HARQ_HELD_MAX];
  logic [31:0] ref_zlib_trailer[HARQ_HELD_MAX];

  int unsigned free_idx[$];
  int unsigned live_idx[$];  // loaded, with corrections left
  int unsigned load_queue[$];
  int unsigned query_queue[$];
  logic query_last[$];
  expect_t expect_queue[$];

  function automatic logic [31:0] ref_crc(logic [HELD_IDX_W-1:0] idx);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < ref_len[idx]; i++) begin
      value = (value >> 8) ^ crc_table[value[7:0]^ref_data[idx][i]];
    end
    return ~value;
  endfunction

  function automatic int unsigned take_free();
    int unsigned pick;
    int unsigned idx;
    pick = rnd(free_idx.size());
    idx  = free_idx[pick];
    free_idx.delete(pick);
    return idx;
  endfunction

  // Payload as sent, then received with byte errors, then the corrections that undo them
  function automatic void new_record(int unsigned idx);
    int unsigned len;
    int unsigned nerr;
    int unsigned fate;
    logic [31:0] field;
    fix_t fix;
    case (rnd(
        6
    ))
      0: len = 1;
      1: len = FRAG_BYTES_MAX;
      2: len = 1 + rnd(16);
      default: len = 1 + rnd(FRAG_BYTES_MAX);
    endcase
    ref_len[idx] = len;
    for (int unsigned i = 0; i < len; i++) begin
      ref_data[idx][i] = 8'(rnd(256));
    end
    field = ref_crc(HELD_IDX_W'(idx));
    ref_fixes[idx].delete();
    nerr = 1 + rnd(8);
    for (int unsigned e = 0; e < nerr; e++) begin
      fix.value   = 8'(1 + rnd(255));
      fix.trailer = (rnd(5) == 0);
      if (fix.trailer) begin
        fix.where = LEN_W'(rnd(4));
        field ^= 32'(fix.value) << (8 * fix.where[1:0]);
      end else begin
        case (rnd(
            4
        ))
          0: fix.where = '0;
          1: fix.where = LEN_W'(len - 1);
          default: fix.where = LEN_W'(rnd(len));
        endcase
        ref_data[idx][fix.where] ^= fix.value;
      end
      ref_fixes[idx].push_back(fix);
    end
    ref_trailer[idx] = field;

    // Leave one error in, or add a wrong correction
    fate = rnd(10);
    if ((fate == 0) && (ref_fixes[idx].size() > 1)) begin
      ref_fixes[idx].delete(rnd(ref_fixes[idx].size()));
    end else if (fate == 1) begin
      fix.trailer = 1'b0;
      fix.where   = LEN_W'(rnd(len));
      fix.value   = 8'(1 + rnd(255));
      ref_fixes[idx].push_back(fix);
    end
    ref_fixes[idx].shuffle();
    ref_has_zlib[idx] = 1'b0;
    load_queue.push_back(idx);
  endfunction

  // ZLIB VECTORS
  int unsigned vec_records;

  function automatic logic [3:0] hex_digit(byte c);
    if (c >= "a") begin
      return 4'(c - "a" + 10);
    end
    return 4'(c - "0");
  endfunction

  task automatic read_vectors(string path);
    int fd;
    int code;
    int unsigned idx;
    int unsigned len;
    logic [31:0] crc;
    logic [31:0] field;
    logic [31:0] match;
    string word;
    string data;
    string kind;
    logic [LEN_W-1:0] where;
    logic [7:0] value;
    fix_t fix;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_harq_crc: cannot open %s", path);
    end
    idx = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) begin
        break;
      end
      if (word == "#") begin
        code = $fgets(data, fd);
      end else if (word == "rec") begin
        code = $fscanf(fd, "%d %h %h", len, crc, field);
        idx = take_free();
        ref_len[idx] = len;
        ref_trailer[idx] = field;
        ref_fixes[idx].delete();
        ref_zlib_crc[idx] = crc;
      end else if (word == "data") begin
        code = $fscanf(fd, "%s", data);
        if (data.len() != 2 * ref_len[idx]) begin
          $fatal(1, "tb_harq_crc: vector payload of %0d characters for %0d bytes", data.len(),
                 ref_len[idx]);
        end
        for (int unsigned i = 0; i < ref_len[idx]; i++) begin
          ref_data[idx][i] = {hex_digit(data[2*i]), hex_digit(data[2*i+1])};
        end
        if (ref_crc(HELD_IDX_W'(idx)) != ref_zlib_crc[idx]) begin
          $error("tb_harq_crc: reference CRC %08h, zlib %08h", ref_crc(HELD_IDX_W'(idx)),
                 ref_zlib_crc[idx]);
          errors++;
        end
      end else if (word == "fix") begin
        code = $fscanf(fd, "%s %d %h", kind, where, value);
        fix.trailer = (kind == "t");
        fix.where = where;
        fix.value = value;
        ref_fixes[idx].push_back(fix);
      end else if (word == "end") begin
        code = $fscanf(fd, "%h %h %d", crc, field, match);
        if (match[0] != (crc == field)) begin
          $fatal(1, "tb_harq_crc: vector verdict %0d disagrees with its CRCs", match);
        end
        ref_has_zlib[idx] = 1'b1;
        ref_zlib_crc[idx] = crc;
        ref_zlib_trailer[idx] = field;
        load_queue.push_back(idx);
        vec_records++;
      end else begin
        $fatal(1, "tb_harq_crc: unknown vector line '%s'", word);
      end
    end
    $fclose(fd);
  endtask

  // STIMULUS AND CHECKS
  // Handshakes are sampled and inputs changed at the falling edge.
  int unsigned records_total;
  int unsigned records_made;
  int unsigned records_done;
  int unsigned live_target;
  int unsigned burst_idx;
  int unsigned burst_left;
  int unsigned gap_patch;  // percent of idle cycles on the correction port

  int unsigned n_verdicts;
  int unsigned n_match;
  int unsigned n_mismatch;
  int unsigned n_zlib;
  int unsigned n_patches;
  int unsigned n_trailer_fixes;
  int unsigned n_back_to_back;
  int unsigned n_interleaved;
  int unsigned n_patch_stalls;
  int unsigned n_query_stalls;
  int unsigned n_mid_queries;
  int unsigned n_query_after_last;  // query taken the cycle after its record's last correction
  int unsigned n_reload_in_flight;  // load of a record taken while its verdict is in flight
  logic last_patch_take;
  int unsigned last_patch_idx;
  logic [HELD_IDX_W-1:0] last_last_idx;
  logic last_last_take;
  int unsigned verdict_wait[HARQ_HELD_MAX];

  task automatic sample_edge();
    expect_t exp;
    logic patch_take;
    logic query_take;
    patch_take = patch_crc_valid && crc_patch_ready;
    query_take = query_crc_valid && crc_query_ready;

    if (patch_crc_valid && !crc_patch_ready) begin
      n_patch_stalls++;
    end
    if (query_crc_valid && !crc_query_ready) begin
      n_query_stalls++;
    end

    // Load taken
    if (hold_crc_valid && crc_hold_ready) begin
      void'(load_queue.pop_front());
      if (verdict_wait[hold_crc_idx] != 0) begin
        n_reload_in_flight++;
      end
      live_idx.push_back(int'(hold_crc_idx));
    end

    // Query taken: expected values from the reference at this point in the order
    if (query_take) begin
      exp.idx = query_crc_idx;
      exp.crc = ref_crc(query_crc_idx);
      exp.trailer = ref_trailer[query_crc_idx];
      exp.last = query_last.pop_front();
      exp.has_zlib = exp.last && ref_has_zlib[query_crc_idx];
      exp.zlib_crc = ref_zlib_crc[query_crc_idx];
      exp.zlib_trailer = ref_zlib_trailer[query_crc_idx];
      void'(query_queue.pop_front());
      expect_queue.push_back(exp);
      verdict_wait[query_crc_idx]++;
      if (last_last_take && (last_last_idx == query_crc_idx)) begin
        n_query_after_last++;
      end
      if (exp.last) begin
        free_idx.push_back(int'(query_crc_idx));
      end else begin
        n_mid_queries++;
      end
    end
    last_last_take = 1'b0;

    // Correction taken
    if (patch_take) begin
      n_patches++;
      if (patch_crc_trailer) begin
        n_trailer_fixes++;
        ref_trailer[patch_crc_idx] ^= 32'(patch_crc_value) << (8 * patch_crc_offset[1:0]);
      end else begin
        ref_data[patch_crc_idx][patch_crc_offset] ^= patch_crc_value;
      end
      if (last_patch_take) begin
        if (last_patch_idx == int'(patch_crc_idx)) begin
          n_back_to_back++;
        end else begin
          n_interleaved++;
        end
      end
      void'(ref_fixes[patch_crc_idx].pop_front());
      if (ref_fixes[patch_crc_idx].size() == 0) begin
        for (int i = live_idx.size() - 1; i >= 0; i--) begin
          if (live_idx[i] == int'(patch_crc_idx)) begin
            live_idx.delete(i);
          end
        end
        query_queue.push_back(int'(patch_crc_idx));
        query_last.push_back(1'b1);
        last_last_take = 1'b1;
        last_last_idx  = patch_crc_idx;
        if (burst_idx == int'(patch_crc_idx)) begin
          burst_left = 0;
        end
      end else if (rnd(20) == 0) begin
        query_queue.push_back(int'(patch_crc_idx));
        query_last.push_back(1'b0);
      end
    end
    last_patch_take = patch_take;
    last_patch_idx  = int'(patch_crc_idx);

    // Verdict
    if (crc_verdict_valid) begin
      n_verdicts++;
      if (expect_queue.size() == 0) begin
        $error("tb_harq_crc: verdict on record %0d without a query", crc_verdict_idx);
        errors++;
      end else begin
        exp = expect_queue.pop_front();
        verdict_wait[exp.idx]--;
        if ((crc_verdict_idx != exp.idx) || (crc_verdict_crc != exp.crc) ||
            (crc_verdict_trailer != exp.trailer) ||
            (crc_verdict_match != (exp.crc == exp.trailer))) begin
          $error(
              "tb_harq_crc: record %0d verdict %0d crc %08h field %08h, expected record %0d crc %08h field %08h",
              crc_verdict_idx, crc_verdict_match, crc_verdict_crc, crc_verdict_trailer, exp.idx,
              exp.crc, exp.trailer);
          errors++;
        end
        if (exp.has_zlib) begin
          n_zlib++;
          if ((crc_verdict_crc != exp.zlib_crc) || (crc_verdict_trailer != exp.zlib_trailer)) begin
            $error("tb_harq_crc: record %0d crc %08h field %08h, zlib %08h %08h", crc_verdict_idx,
                   crc_verdict_crc, crc_verdict_trailer, exp.zlib_crc, exp.zlib_trailer);
            errors++;
          end
        end
        if (exp.last) begin
          records_done++;
          if (crc_verdict_match) begin
            n_match++;
          end else begin
            n_mismatch++;
          end
        end
      end
    end
  endtask

  task automatic drive_edge();
    fix_t fix;
    logic [HELD_IDX_W-1:0] idx;

    // New records up to the live target
    while ((records_made < records_total) && (free_idx.size() > 0) &&
           (live_idx.size() + load_queue.size() < live_target)) begin
      new_record(take_free());
      records_made++;
    end
    if (rnd(200) == 0) begin
      live_target = 1 + rnd(LIVE_MAX);
      gap_patch   = rnd(3) * 25;
    end

    // Load port
    if (!(hold_crc_valid && !crc_hold_ready)) begin
      hold_crc_valid = 1'b0;
      if ((load_queue.size() > 0) && (rnd(4) == 0)) begin
        idx = HELD_IDX_W'(load_queue[0]);
        hold_crc_valid = 1'b1;
        hold_crc_idx = idx;
        hold_crc_crc = ref_crc(idx);
        hold_crc_trailer = ref_trailer[idx];
      end
    end

    // Correction port: bursts on one record, then another
    if (!(patch_crc_valid && !crc_patch_ready)) begin
      patch_crc_valid = 1'b0;
      if ((burst_left == 0) && (live_idx.size() > 0)) begin
        burst_idx  = live_idx[rnd(live_idx.size())];
        burst_left = 1 + rnd(4);
      end
      if ((burst_left > 0) && (rnd(100) >= gap_patch)) begin
        fix = ref_fixes[burst_idx][0];
        patch_crc_valid = 1'b1;
        patch_crc_idx = HELD_IDX_W'(burst_idx);
        patch_crc_len_m1 = LEN_W'(ref_len[burst_idx] - 1);
        patch_crc_trailer = fix.trailer;
        patch_crc_offset = fix.where;
        patch_crc_value = fix.value;
        burst_left--;
      end
    end

    // Query port
    if (!(query_crc_valid && !crc_query_ready)) begin
      query_crc_valid = 1'b0;
      if ((query_queue.size() > 0) && (rnd(3) != 0)) begin
        query_crc_valid = 1'b1;
        query_crc_idx   = HELD_IDX_W'(query_queue[0]);
      end
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    int unsigned drain;
    string vec;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("RECORDS=%d", records_total)) begin
      records_total = 300;
    end
    rng_q = {32'h9E37_79B9, seed} ^ 64'h5DEE_CE66_D1CE_4E5B;
    for (int i = 0; i < 8; i++) begin
      void'(rnd(2));
    end
    make_crc_table();
    for (int unsigned r = 0; r < HELD; r++) begin
      free_idx.push_back(r);
    end
    for (int unsigned r = 0; r < HARQ_HELD_MAX; r++) begin
      verdict_wait[r] = 0;
    end
    live_target = LIVE_MAX;
    gap_patch = 0;
    burst_left = 0;
    last_patch_take = 1'b0;
    last_last_take = 1'b0;

    hold_crc_valid = 1'b0;
    patch_crc_valid = 1'b0;
    query_crc_valid = 1'b0;
    hold_crc_idx = '0;
    hold_crc_crc = '0;
    hold_crc_trailer = '0;
    patch_crc_idx = '0;
    patch_crc_len_m1 = '0;
    patch_crc_trailer = 1'b0;
    patch_crc_offset = '0;
    patch_crc_value = '0;
    query_crc_idx = '0;

    if ($value$plusargs("VEC=%s", vec)) begin
      read_vectors(vec);
    end
    records_total += vec_records;
    records_made = vec_records;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (records_done < records_total) begin
      @(negedge clk);
      sample_edge();
      drive_edge();
    end
    drain = 0;
    while ((drain < DRAIN_LIMIT) && (expect_queue.size() > 0)) begin
      @(negedge clk);
      sample_edge();
      drain++;
    end

    if (expect_queue.size() != 0) begin
      $error("tb_harq_crc: %0d verdicts missing", expect_queue.size());
      errors++;
    end
    if (n_zlib != vec_records) begin
      $error("tb_harq_crc: %0d of %0d zlib records checked", n_zlib, vec_records);
      errors++;
    end
    // Every case the test is meant to reach must have been reached
    if ((n_back_to_back == 0) || (n_interleaved == 0) || (n_patch_stalls == 0) ||
        (n_query_stalls == 0) || (n_mid_queries == 0) || (n_trailer_fixes == 0) ||
        (n_match == 0) || (n_mismatch == 0) || (n_query_after_last == 0)) begin
      $error("tb_harq_crc: a stimulus case was never reached");
      errors++;
    end
    $display(
        "tb_harq_crc: HELD=%0d seed %0d, %0d records (%0d zlib), %0d corrections (%0d of the CRC field)",
        HELD, seed, records_done, n_zlib, n_patches, n_trailer_fixes);
    $display(
        "tb_harq_crc: %0d verdicts, %0d recovered and %0d not at the last correction, %0d mid-way",
        n_verdicts, n_match, n_mismatch, n_mid_queries);
    $display(
        "tb_harq_crc: %0d back to back on one record, %0d on another, %0d correction and %0d query stalls",
        n_back_to_back, n_interleaved, n_patch_stalls, n_query_stalls);
    $display(
        "tb_harq_crc: %0d queries right after the last correction, %0d reloads while a verdict was in flight",
        n_query_after_last, n_reload_in_flight);
    if (errors == 0) begin
      $display("PASS tb_harq_crc in %0d cycles", cyc);
    end else begin
      $display("FAIL tb_harq_crc with %0d errors", errors);
    end
    $finish;
  end

endmodule
