// Classes of the Bonham-DLL top-level testbench.
package bnh_tb_pkg;
  import bnh_pkg::*;

  // REGISTER MAP
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_PARAMS = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_BURST_MAX = 12'h010;
  localparam bit [11:0] REG_FRAG = 12'h014;
  localparam bit [11:0] REG_FEC = 12'h018;
  localparam bit [11:0] REG_CLASSES = 12'h01C;
  localparam bit [11:0] REG_DRR_QUANTUM = 12'h020;  // + 4c
  localparam bit [11:0] REG_TX_LIMIT = 12'h030;  // + 4c
  localparam bit [11:0] REG_RX_CAP = 12'h040;  // + 4c
  localparam bit [11:0] REG_LIFETIME_US = 12'h050;
  localparam bit [11:0] REG_US_PRESCALE = 12'h054;
  localparam bit [11:0] REG_PREAMBLE = 12'h058;
  localparam bit [11:0] REG_TURNAROUND = 12'h05C;
  localparam bit [11:0] REG_TIMEOUT_INIT = 12'h060;
  localparam bit [11:0] REG_TIMEOUT_RESP = 12'h064;
  localparam bit [11:0] REG_TRIES = 12'h068;
  localparam bit [11:0] REG_RX_HOLD_MAX = 12'h06C;
  localparam bit [11:0] REG_FLUSH_IDLE = 12'h070;
  localparam bit [11:0] REG_MAX_FRAME = 12'h074;
  localparam bit [11:0] REG_LA_FAIL_LIMIT = 12'h078;
  localparam bit [11:0] REG_LA_SHIFT = 12'h07C;
  localparam bit [11:0] REG_LA_ROW_A = 12'h080;  // + 8m
  localparam bit [11:0] REG_LA_ROW_B = 12'h084;  // + 8m
  localparam bit [11:0] REG_IRQ_STATUS = 12'h0A0;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h0A4;
  localparam bit [11:0] REG_IRQ_TEST = 12'h0A8;
  localparam bit [11:0] REG_ACK_LAT_LAST = 12'h0AC;
  localparam bit [11:0] REG_ACK_LAT_WORST = 12'h0B0;
  localparam bit [11:0] REG_SCRATCH = 12'h0B4;
  localparam bit [11:0] REG_CNT_LO = 12'h100;  // + 8i
  localparam bit [11:0] REG_CNT_HI = 12'h104;  // + 8i

  localparam bit [31:0] ID_VALUE = 32'h424E4831;

  // FEC register values of bnh_cfg
  localparam int FEC_ADAPTIVE = 4;
  localparam int FEC_HARQ_BIT = 6;
  localparam int STATUS_HARQ_BIT = 28;

  localparam int ROLE_INITIATOR = 0;
  localparam int ROLE_RESPONDER = 1;

  // Baseband beat rate at 384 MHz, Mbps
  localparam longint BEAT_RATE_MBPS = 196608;
  localparam real CLK_NS = 1000.0 / 384.0;

  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;

  // LOG AND CHECKS
  class bnh_log;
    static int errors;
    static int warnings;
    static longint cycle;
    static int print_limit = 30;
    static string test_name = "none";
    static bit quiet;
    static int by_kind[string];  // error counts by tag with numbers taken out

    static function string kind(string tag);
      string k;
      k = "";
      for (int i = 0; i < tag.len(); i++) if (!(tag[i] inside {["0" : "9"]})) k = {k, tag.substr(i, i)};
      return k;
    endfunction

    static function void summary();
      foreach (by_kind[k]) $display("ERRORS %0d x %s", by_kind[k], k);
    endfunction
    static int seed;

    static function void error(string tag, string expected, string seen);
      errors++;
      if (!quiet) begin
        if (!by_kind.exists(kind(tag))) by_kind[kind(tag)] = 0;
        by_kind[kind(tag)]++;
      end
      if (errors <= print_limit && !quiet)
        $display("ERROR (%s, %0d, %0d, %s) expected: %s seen: %s", test_name, seed, cycle, tag,
                 expected, seen);
    endfunction

    static function void warn(string tag, string msg);
      warnings++;
      if (warnings <= print_limit) $display("WARNING cycle %0d %s: %s", cycle, tag, msg);
    endfunction

    static function void info(string msg);
      $display("[%0d] %s", cycle, msg);
    endfunction

    static function void check(bit cond, string tag, string expected, string seen);
      if (!cond) error(tag, expected, seen);
    endfunction
  endclass

  // Serial-number order of 16-bit seqs
  function automatic bit seq_before(int a, int b);
    int d;
    d = (b - a) & 'hFFFF;
    return d != 0 && d < 'h8000;
  endfunction

  function automatic int seq_diff(int a, int b);
    return (a - b) & 'hFFFF;
  endfunction

  // Cycles at 384 MHz, rounded up
  function automatic longint ns_to_cycles(longint ns);
    return (ns * 384 + 999) / 1000;
  endfunction

  // NEW-FRAGMENT OFFERS
  // Kept by tb_sched_probe, which is bound to the scheduler of each RTL instance
  class bnh_offers;
    static int cls[2] = '{-1, -1};  // class of an offer waiting for its take, else -1
    static longint waited[2];  // cycles that offer has waited
    static int at_linkup[2][4];  // offers standing at a link-up, by class
  endclass

  // HARQ EXCHANGE EVENTS
  // Kept by the tb_harq_probe_* modules, which are bound inside each RTL instance and only record.
  // Replays are numbered in the order they start; a late verdict belongs to the last replay started.
  typedef struct {
    int     side;
    string  kind;
    int     burst;  // burst_num, or the replay's number for verdicts and deliveries
    longint cycle;
    longint a;
    longint b;
    longint c;
  } harq_probe_ev_t;

  class bnh_harq_probe;
    static bit record;  // set by a test for the span it reads
    static harq_probe_ev_t ev[$];
    static int heard_num[2] = '{-1, -1};  // burst_num of the burst being heard, -1 unknown
    static int replays[2];  // replays started
    static longint replay_from[2];
    static int pending[int];  // recovered held slot (side, class, class_seq) to its replay

    static function void add(int side, string kind, int burst, longint a = 0, longint b = 0, longint c = 0);
      harq_probe_ev_t e;
      if (!record) return;
      e.side = side;
      e.kind = kind;
      e.burst = burst;
      e.cycle = bnh_log::cycle;
      e.a = a;
      e.b = b;
      e.c = c;
      ev.push_back(e);
    endfunction

    static function int slot_key(int side, int cls, int class_seq);
      return (side << 20) | (cls << 16) | (class_seq & 'hFFFF);
    endfunction
  endclass

  // Side of a probe from its instance path: tb_top.u_a or tb_top.u_b
  function automatic int probe_side(string path);
    int side;
    side = -1;
    for (int i = 0; i + 4 <= path.len(); i++) begin
      if (path.substr(i, i + 3) == "u_a.") side = SIDE_A;
      if (path.substr(i, i + 3) == "u_b.") side = SIDE_B;
    end
    return side;
  endfunction

  `include "bnh_tb_codec.svh"
  `include "bnh_tb_apb.svh"
  `include "bnh_tb_axis.svh"
  `include "bnh_tb_scoreboard.svh"
  `include "bnh_tb_channel.svh"
  `include "bnh_tb_model.svh"
  `include "bnh_tb_harq.svh"
  `include "bnh_tb_env.svh"
  `include "bnh_tests.svh"
endpackage
