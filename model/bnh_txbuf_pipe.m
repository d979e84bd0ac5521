-- Transmit-store pipeline cycle by cycle: ACK scan, retransmission queue,
-- background frees and the planner's two-stage read of candidates.

const
  SEQ_MOD: 8;
  WINDOW: 4;
  WORD: 2;       -- seqs scanned a cycle
  QDEPTH: 4;

type
  seq_t: 0..SEQ_MOD-1;
  qidx_t: 0..QDEPTH-1;
  qcnt_t: 0..QDEPTH;
  word_t: 0..(WINDOW / WORD);
  desc_t: enum { D_FREE, D_SENT };

var
  desc: array [seq_t] of desc_t;
  queued: array [seq_t] of boolean;
  freeing: array [seq_t] of boolean;   -- in the free queue
  taken: array [seq_t] of boolean;     -- sent in the current burst
  peer_has: array [seq_t] of boolean;  -- the peer holds it (ghost)
  on_air: array [seq_t] of boolean;    -- sent and not yet received or lost (ghost)

  next_seq: seq_t;
  oldest: seq_t;

  -- last accepted ACK
  ack_res: array [seq_t] of boolean;
  ack_base: seq_t;
  ack_next: seq_t;     -- next_seq when the ACK was accepted: the scan's end

  scan_on: boolean;
  scan_word: word_t;

  rtxq: array [qidx_t] of seq_t;
  rtxq_n: qcnt_t;
  freeq: array [qidx_t] of seq_t;
  freeq_n: qcnt_t;

  -- planner read stage
  rd_valid: boolean;
  rd_seq: seq_t;
  rd_ok: boolean;

  planning: boolean;                   -- our burst is being planned

function sdiff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function live(s: seq_t): boolean;
begin
  return sdiff(s, oldest) < sdiff(next_seq, oldest) & desc[s] = D_SENT;
end;

startstate
begin
  for s: seq_t do
    desc[s] := D_FREE; queued[s] := false; freeing[s] := false; taken[s] := false;
    peer_has[s] := false; ack_res[s] := false; on_air[s] := false;
  endfor;
  next_seq := 0; oldest := 0; ack_base := 0; ack_next := 0;
  scan_on := false; scan_word := 0;
  for q: qidx_t do undefine rtxq[q]; undefine freeq[q]; endfor;
  rtxq_n := 0; freeq_n := 0;
  rd_valid := false; undefine rd_seq; rd_ok := false;
  planning := false;
end;

-- ENVIRONMENT
ruleset s: seq_t do
  rule "peer receives a fragment"
    on_air[s]
  ==>
  begin
    peer_has[s] := true;
    on_air[s] := false;
  end;

  rule "fragment lost on air"
    on_air[s]
  ==>
  begin
    on_air[s] := false;
  end;
endruleset;

-- The peer's ACK arrives between our bursts; it restarts the scan
rule "peer ACK accepted"
  !planning
==>
var b: seq_t;
begin
  b := oldest;
  while b != next_seq & peer_has[b] do b := (b + 1) % SEQ_MOD; endwhile;
  for s: seq_t do ack_res[s] := peer_has[s]; endfor;
  ack_base := b;
  ack_next := next_seq;
  scan_on := true;
  scan_word := 0;
end;

rule "burst planning starts"
  !planning
==>
begin
  planning := true;
  for s: seq_t do taken[s] := false; endfor;
end;

rule "burst planning ends"
  planning & !rd_valid
==>
begin
  planning := false;
end;

-- ONE CYCLE: scan word, free walk, planner stages and a new fragment, all
-- reading the state at the start of the cycle
ruleset send_new: boolean do
  rule "cycle"
    scan_on | freeq_n > 0 | planning
  ==>
  var s: seq_t;
      rq: array [qidx_t] of seq_t;
      rn: qcnt_t;
      fq: array [qidx_t] of seq_t;
      fn: qcnt_t;
      n_desc: array [seq_t] of desc_t;
      n_queued: array [seq_t] of boolean;
      n_freeing: array [seq_t] of boolean;
      n_taken: array [seq_t] of boolean;
      n_oldest: seq_t;
      n_next: seq_t;
      scanning: boolean;
  begin
    scanning := scan_on;
    rq := rtxq; rn := rtxq_n; fq := freeq; fn := freeq_n;
    n_desc := desc; n_queued := queued; n_freeing := freeing; n_taken := taken;
    n_oldest := oldest; n_next := next_seq;

    -- free walk: one fragment a cycle
    if freeq_n > 0 then
      s := freeq[0];
      assert peer_has[s] "freed before the peer has it";
      assert desc[s] = D_SENT "freed twice";
      n_desc[s] := D_FREE;
      n_queued[s] := false;
      n_freeing[s] := false;
      for q: qidx_t do
        if q + 1 < fn then fq[q] := fq[q + 1]; endif;
      endfor;
      undefine fq[fn - 1];
      fn := fn - 1;
    endif;

    -- scan: one word of WORD seqs from the oldest unresolved seq; every seq
    -- below the ACK's base is resolved
    if scan_on then
      for k: 0..WORD-1 do
        s := (oldest + scan_word * WORD + k) % SEQ_MOD;
        if live(s) & !freeing[s] & sdiff(s, oldest) < sdiff(ack_next, oldest) then
          if sdiff(s, oldest) < sdiff(ack_base, oldest) | ack_res[s] then
            assert fn < QDEPTH "free queue overflow";
            fq[fn] := s; fn := fn + 1;
            n_freeing[s] := true;
          elsif !queued[s] then
            assert rn < QDEPTH "retransmission queue overflow";
            rq[rn] := s; rn := rn + 1;
            n_queued[s] := true;
          endif;
        endif;
      endfor;
      if scan_word * WORD + WORD >= WINDOW then
        scan_on := false;
        n_oldest := ack_base;
      else
        scan_word := scan_word + 1;
      endif;
    endif;

    -- planner take stage: uses what the read stage saw last cycle
    if rd_valid then
      if rd_ok then
        assert desc[rd_seq] = D_SENT & !freeing[rd_seq] "planner sends a freed fragment";
        assert !taken[rd_seq] "sent twice in one burst";
        n_taken[rd_seq] := true;
        n_queued[rd_seq] := false;
        on_air[rd_seq] := true;
      endif;
      rd_valid := false;
      undefine rd_seq;
      rd_ok := false;
    endif;

    -- planner read stage: head of the retransmission queue, checked again;
    -- candidates wait until the scan of the latest ACK is complete
    if planning & !scanning & rtxq_n > 0 then
      s := rtxq[0];
      rd_valid := true;
      rd_seq := s;
      rd_ok := desc[s] = D_SENT & queued[s] & !freeing[s] & !taken[s];
      for q: qidx_t do
        if q + 1 < rn then rq[q] := rq[q + 1]; endif;
      endfor;
      undefine rq[rn - 1];
      rn := rn - 1;
      -- entries pushed by this cycle's scan shift too
    elsif planning & send_new & rtxq_n = 0 & sdiff(next_seq, oldest) + 1 < WINDOW then
      assert desc[next_seq] = D_FREE "seq map entry reused while live";
      n_desc[next_seq] := D_SENT;
      n_taken[next_seq] := true;
      peer_has[next_seq] := false;
      on_air[next_seq] := true;
      n_next := (next_seq + 1) % SEQ_MOD;
    endif;

    rtxq := rq; rtxq_n := rn; freeq := fq; freeq_n := fn;
    desc := n_desc; queued := n_queued; freeing := n_freeing; taken := n_taken;
    oldest := n_oldest; next_seq := n_next;
  end;
endruleset;

invariant "a seq is queued at most once"
  forall q1: qidx_t do forall q2: qidx_t do
    (q1 < rtxq_n & q2 < rtxq_n & q1 != q2) -> rtxq[q1] != rtxq[q2]
  endforall endforall;

liveness "every fragment can be resolved and freed"
  forall s: seq_t do desc[s] = D_FREE endforall;
