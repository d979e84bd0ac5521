// CLIENT FRAMES
class bnh_frame;
  byte unsigned data[$];
  bit bad;
  int side;  // ingress instance
  int cls;
  int id;
  longint t_in;  // cycle of its last beat at ingress
  bit may_lose;  // in flight at a link-down or expiry: loss allowed
  longint t_first = -1;  // cycle of its first beat at ingress
  longint t_ref = -1;  // earliest creation of a fragment that can hold any of its bytes

  rand int unsigned len;
  rand bit mark_bad;
  int min_len = 64;
  int max_len = 9000;
  int bad_pct = 0;

  constraint c_len {
    len >= min_len;
    len <= max_len;
  }
  constraint c_bad {mark_bad dist {1 := bad_pct, 0 := 100 - bad_pct};}

  // Payload filled after the scalars are drawn
  function void post_randomize();
    fill(int'(len), mark_bad);
  endfunction

  function void fill(int n, bit is_bad);
    data.delete();
    for (int i = 0; i < n; i += 4) begin
      bit [31:0] w;
      w = $urandom();
      for (int j = 0; j < 4 && i + j < n; j++) data.push_back(w[8*j+:8]);
    end
    bad = is_bad;
  endfunction

  function string describe();
    return $sformatf("frame %0d class %0d len %0d%s", id, cls, data.size(), bad ? " bad" : "");
  endfunction
endclass

// INGRESS DRIVER
class bnh_axis_source;
  virtual bnh_axis_if vif;
  int side;
  int cls;
  string name;

  int min_len = 64;
  int max_len = 9000;
  int bad_pct = 0;
  int idle_pct = 10;  // chance of a gap before a beat
  bit alternate;  // a new beat only every other cycle, so that tvalid toggles while it is taken
  bit phase;
  int frames_to_send = 0;
  bit use_randomize = 0;  // draw lengths with randomize() instead of $urandom
  bnh_frame directed[$];  // sent first, as given
  int pause_at_beat = -1;  // directed: gap inside the next frame
  int pause_cycles;
  bit pause_may_lose;  // the paused frame may be lost
  int gap_min = 0;  // idle cycles after each frame, drawn from [gap_min, gap_max]
  int gap_max = 0;
  int gap_left;
  int frag_max = 4096;  // fragment length, for t_ref
  int max_frame = 9216;

  // Class stream offsets and first-beat cycles of recent frames, for t_ref
  longint stream_total;
  longint recent_end[$];
  longint recent_t[$];

  bnh_frame cur;
  int beat_idx;
  int frames_sent;
  int next_id;
  longint bytes_sent;
  bit in_reset;
  bit offer_in_reset;  // drive a beat while in reset, which must not be taken
  bnh_frame accepted_q[$];  // completed frames for the scoreboard

  function new(string name, virtual bnh_axis_if vif, int side, int cls);
    this.name = name;
    this.vif = vif;
    this.side = side;
    this.cls = cls;
    next_id = 0;
  endfunction

  task drive_idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.tkeep  <= '0;
    vif.tdata  <= '0;
  endtask

  function bnh_frame make_frame();
    bnh_frame f;
    f = new();
    if (directed.size() != 0) begin
      f = directed.pop_front();
    end else if (use_randomize) begin
      f.min_len = min_len;
      f.max_len = max_len;
      f.bad_pct = bad_pct;
      if (!f.randomize()) bnh_log::error({name, " randomize"}, "success", "failure");
    end else begin
      f.fill(min_len + int'($urandom_range(max_len - min_len)),
             ($urandom_range(99) < bad_pct));
    end
    f.side = side;
    f.cls  = cls;
    f.id   = next_id++;
    return f;
  endfunction

  function bit [511:0] beat_data(bnh_frame f, int b, output bit [63:0] keep, output bit last);
    bit [511:0] d;
    int base;
    d = '0;
    keep = '0;
    base = 64 * b;
    for (int i = 0; i < 64 && base + i < f.data.size(); i++) begin
      d[8*i+:8] = f.data[base+i];
      keep[i] = 1'b1;
    end
    last = (base + 64 >= f.data.size());
    return d;
  endfunction

  // A fragment holding any byte of this frame began at most frag_max bytes of stream earlier, so
  // it was created no earlier than the first beat of the frame holding that byte
  function void first_beat_taken();
    longint start;
    int n;
    start = stream_total;
    n = (cur.data.size() > max_frame) ? max_frame : cur.data.size();
    while (recent_end.size() != 0 && recent_end[0] <= start - frag_max + 1) begin
      void'(recent_end.pop_front());
      void'(recent_t.pop_front());
    end
    cur.t_first = bnh_log::cycle;
    cur.t_ref = (recent_t.size() != 0) ? recent_t[0] : bnh_log::cycle;
    stream_total += 4 + n;
    recent_end.push_back(stream_total);
    recent_t.push_back(bnh_log::cycle);
  endfunction

  // Abandon the frame under way, which the reset has cut off
  function void abort();
    cur = null;
    beat_idx = 0;
  endfunction

  task tick();
    bit [63:0] keep;
    bit last;
    bit [511:0] d;
    if (in_reset) begin
      if (cur != null && beat_idx > 0) abort();
      if (offer_in_reset) begin
        vif.tvalid <= 1'b1;
        vif.tdata  <= {16{32'hDEAD0000 | 32'(cls)}};
        vif.tkeep  <= '1;
        vif.tlast  <= 1'b0;
        vif.tuser  <= 1'b0;
      end else drive_idle();
      return;
    end

    if (vif.tvalid && vif.tready) begin
      bytes_sent += 64;
      if (beat_idx == 0) first_beat_taken();
      if (vif.tlast) begin
        cur.t_in = bnh_log::cycle;
        accepted_q.push_back(cur);
        frames_sent++;
        cur = null;
        beat_idx = 0;
        gap_left = gap_min + ((gap_max > gap_min) ? int'($urandom_range(gap_max - gap_min)) : 0);
      end else begin
        beat_idx++;
      end
    end else if (vif.tvalid) begin
      // Held until accepted
      return;
    end

    if (cur == null && gap_left > 0) begin
      gap_left--;
      drive_idle();
      return;
    end

    if (cur == null && (directed.size() != 0 || frames_sent < frames_to_send)) begin
      cur = make_frame();
      beat_idx = 0;
    end

    if (cur != null && beat_idx == pause_at_beat && beat_idx > 0) begin
      if (pause_may_lose) cur.may_lose = 1;
      if (pause_cycles > 0) begin
        pause_cycles--;
        drive_idle();
        return;
      end
      pause_at_beat = -1;
    end
    phase = !phase;
    if (cur == null || (alternate ? !phase : $urandom_range(99) < idle_pct)) begin
      drive_idle();
      return;
    end
    d = beat_data(cur, beat_idx, keep, last);
    vif.tvalid <= 1'b1;
    vif.tdata  <= d;
    vif.tkeep  <= keep;
    vif.tlast  <= last;
    vif.tuser  <= last & cur.bad;
  endtask

  function bit busy();
    return cur != null || directed.size() != 0 || frames_sent < frames_to_send;
  endfunction
endclass

// EGRESS MONITOR
typedef class bnh_scoreboard;

class bnh_axis_sink;
  virtual bnh_axis_if vif;
  int side;
  int cls;
  string name;

  int ready_pct = 100;
  bit toggle;  // tready inverted every cycle
  bit stalled;
  bit in_reset;
  bit ready_in_reset;  // offer tready while in reset
  bit reset_settled;
  byte unsigned cur[$];
  longint bytes_rcvd;
  longint beats;
  bit [511:0] held_data;
  bit held_last;
  bit held_user;
  bit held_valid;

  bnh_scoreboard sb;
  longint frames;
  longint frames_bad;

  function new(string name, virtual bnh_axis_if vif, int side, int cls);
    this.name = name;
    this.vif = vif;
    this.side = side;
    this.cls = cls;
  endfunction

  task tick();
    if (in_reset) begin
      if (vif.tvalid && reset_settled)
        bnh_log::error({name, " reset"}, "tvalid low in reset", "tvalid high");
      cur.delete();
      held_valid = 0;
      vif.tready <= ready_in_reset;
      return;
    end

    // A beat offered and refused must be offered again unchanged
    if (held_valid) begin
      if (!vif.tvalid)
        bnh_log::error({name, " axis"}, "tvalid held until accepted", "tvalid dropped");
      else if (vif.tdata !== held_data || vif.tlast !== held_last || vif.tuser !== held_user)
        bnh_log::error({name, " axis"}, "beat stable until accepted", "beat changed");
    end
    held_valid = 0;

    if (vif.tvalid && vif.tready) begin
      beats++;
      for (int i = 0; i < 64; i++) if (vif.tkeep[i]) cur.push_back(vif.tdata[8*i+:8]);
      if (!vif.tlast && vif.tkeep !== '1)
        bnh_log::error({name, " axis"}, "full tkeep before tlast", $sformatf("%h", vif.tkeep));
      if (vif.tlast) begin
        bytes_rcvd += cur.size();
        frames++;
        if (vif.tuser) frames_bad++;
        sb.observe(side, cls, cur, vif.tuser);
        cur.delete();
      end
    end else if (vif.tvalid) begin
      held_valid = 1;
      held_data = vif.tdata;
      held_last = vif.tlast;
      held_user = vif.tuser;
    end
    if (toggle) vif.tready <= !stalled && !vif.tready;
    else vif.tready <= !stalled && ($urandom_range(99) < ready_pct);
  endtask
endclass
