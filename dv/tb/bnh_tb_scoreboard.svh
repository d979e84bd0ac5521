// END-TO-END SCOREBOARD
class bnh_scoreboard;
  bnh_frame exp_q[2][4][$];  // by ingress side and class
  bit lossy[2];  // frames from this side may be lost (expiry, link-down)
  int max_frame = 9216;

  longint expected_cnt[2][4];
  longint delivered[2][4];
  longint delivered_bytes[2][4];  // client bytes delivered, by source side
  longint lost[2][4];
  longint partial[2][4];
  longint bad_delivered[2][4];
  longint cut_by_reset[2][4];
  longint last_delivery_cycle;

  // Deferred verdicts: a frame skipped or cut short before the test has decided whether it was in
  // flight at a link-down is judged by judge_deferred() once every epoch is closed
  bit defer;
  bnh_frame deferred_frame[$];
  string deferred_tag[$];
  string deferred_expected[$];
  string deferred_seen[$];
  longint deferred_judged;

  function void fault(int rx_side, int cls, bnh_frame f, string expected, string seen);
    string tag;
    tag = $sformatf("delivery side %0d class %0d", rx_side, cls);
    if (defer) begin
      deferred_frame.push_back(f);
      deferred_tag.push_back(tag);
      deferred_expected.push_back(expected);
      deferred_seen.push_back($sformatf("%s at cycle %0d", seen, bnh_log::cycle));
    end else bnh_log::error(tag, expected, seen);
  endfunction

  function void judge_deferred();
    foreach (deferred_frame[i]) begin
      deferred_judged++;
      if (!deferred_frame[i].may_lose) bnh_log::error(deferred_tag[i], deferred_expected[i], deferred_seen[i]);
    end
    deferred_frame.delete();
    deferred_tag.delete();
    deferred_expected.delete();
    deferred_seen.delete();
  endfunction

  function void add(bnh_frame f);
    exp_q[f.side][f.cls].push_back(f);
    expected_cnt[f.side][f.cls]++;
  endfunction

  // Frame cut off at ingress by a reset: never expected at egress
  function void cut(int side, int cls);
    cut_by_reset[side][cls]++;
  endfunction

  function int expected_len(bnh_frame f);
    return (f.data.size() > max_frame) ? max_frame : f.data.size();
  endfunction

  function bit expected_user(bnh_frame f);
    return f.bad || f.data.size() > max_frame;
  endfunction

  // Frames queued or entering now may be lost; later ones may not
  function void barrier(int side, bnh_frame in_flight[$]);
    lossy[side] = 1;
    for (int c = 0; c < 4; c++) for (int i = 0; i < exp_q[side][c].size(); i++) exp_q[side][c][i].may_lose = 1;
    foreach (in_flight[i]) in_flight[i].may_lose = 1;
  endfunction

  // Frames never delivered at the end of a test
  function void settle(int src);
    for (int c = 0; c < 4; c++)
      while (exp_q[src][c].size() != 0) begin
        bnh_frame f;
        f = exp_q[src][c].pop_front();
        if (f.may_lose) lost[src][c]++;
        else
          bnh_log::error($sformatf("drain side %0d class %0d", src, c), "every frame delivered",
                         $sformatf("%s never delivered", f.describe()));
      end
  endfunction

  // 1 whole match, 2 prefix delivered with tuser, 0 none
  function int match(bnh_frame f, byte unsigned d[$], bit user, bit allow_partial);
    int n;
    n = expected_len(f);
    if (d.size() > n) return 0;
    for (int i = 0; i < d.size(); i++) if (d[i] != f.data[i]) return 0;
    if (d.size() == n && user == expected_user(f)) return 1;
    if (allow_partial && user && d.size() < n) return 2;
    return 0;
  endfunction

  function string mismatch(bnh_frame f, byte unsigned d[$], bit user);
    int n;
    n = expected_len(f);
    for (int i = 0; i < d.size() && i < n; i++)
      if (d[i] != f.data[i])
        return $sformatf("len %0d tuser %0d, byte %0d is %02h not %02h", d.size(), user, i, d[i],
                         f.data[i]);
    return $sformatf("len %0d tuser %0d", d.size(), user);
  endfunction

  function void observe(int rx_side, int cls, byte unsigned d[$], bit user);
    int src;
    int kind;
    int found;
    src = 1 - rx_side;
    last_delivery_cycle = bnh_log::cycle;
    if (exp_q[src][cls].size() == 0) begin
      bnh_log::error($sformatf("delivery side %0d class %0d", rx_side, cls), "no frame",
                     $sformatf("frame len %0d tuser %0d", d.size(), user));
      return;
    end

    kind = match(exp_q[src][cls][0], d, user, lossy[src]);
    found = (kind != 0) ? 0 : -1;
    if (found < 0 && lossy[src]) begin
      for (int i = 1; i < exp_q[src][cls].size(); i++) begin
        kind = match(exp_q[src][cls][i], d, user, 1'b1);
        if (kind != 0) begin
          found = i;
          break;
        end
      end
    end

    if (found < 0) begin
      bnh_log::error($sformatf("delivery side %0d class %0d", rx_side, cls),
                     $sformatf("%s", exp_q[src][cls][0].describe()),
                     mismatch(exp_q[src][cls][0], d, user));
      void'(exp_q[src][cls].pop_front());
      return;
    end

    lost[src][cls] += found;
    for (int i = 0; i < found; i++) begin
      bnh_frame f;
      f = exp_q[src][cls].pop_front();
      if (!f.may_lose) fault(rx_side, cls, f, $sformatf("%s delivered", f.describe()), "skipped over");
    end
    if (kind == 2) begin
      partial[src][cls]++;
      if (!exp_q[src][cls][0].may_lose)
        fault(rx_side, cls, exp_q[src][cls][0], $sformatf("%s whole", exp_q[src][cls][0].describe()),
              "cut short with tuser");
    end
    else begin
      delivered[src][cls]++;
      delivered_bytes[src][cls] += d.size();
      if (user) bad_delivered[src][cls]++;
    end
    void'(exp_q[src][cls].pop_front());
  endfunction

  function int pending(int src);
    int n;
    n = 0;
    for (int c = 0; c < 4; c++) n += exp_q[src][c].size();
    return n;
  endfunction

  function longint total_delivered_bytes(int src);
    longint n;
    n = 0;
    for (int c = 0; c < 4; c++) n += delivered_bytes[src][c];
    return n;
  endfunction

  function string summary(int src);
    string s;
    s = $sformatf("from side %0d:", src);
    for (int c = 0; c < 4; c++)
      if (expected_cnt[src][c] != 0)
        s = {
          s,
          $sformatf(
              " c%0d in %0d out %0d bad %0d lost %0d partial %0d pending %0d",
              c,
              expected_cnt[src][c],
              delivered[src][c],
              bad_delivered[src][c],
              lost[src][c],
              partial[src][c],
              exp_q[src][c].size()
          )
        };
    return s;
  endfunction
endclass
