-- Incremental-redundancy HARQ over the selective-repeat ARQ of one class from A to B.

const
  SEQ_MOD: 8;    -- sequence numbers modulo SEQ_MOD
  WINDOW: 3;     -- next_seq - oldest stays below WINDOW
  CAP: 2;        -- receiver blocks of the class, one block a fragment
  NITEMS: 3;     -- client items, each one fragment
  BMAX: 2;       -- fragment slots in one burst
  CRED_MOD: 8;   -- credit counters modulo CRED_MOD
  NCW: 2;        -- codewords a burst; slot 0 lies over both, slot 1 over codeword 1
  NBANK: 2;      -- kept-store banks
  HELD: 2;       -- held queue entries
  WMASK: (1 << HELD) - 1;
  LINK_DOWNS: 0; -- 0 checks recovery by retransmission and replay alone

type
  seq_t: 0..SEQ_MOD-1;
  cred_t: 0..CRED_MOD-1;
  item_t: 0..NITEMS;                       -- NITEMS stands for none
  item_idx_t: 0..NITEMS-1;
  slot_idx_t: 0..BMAX-1;
  cw_t: 0..NCW-1;
  bank_t: 0..NBANK;                        -- NBANK stands for none
  bank_idx_t: 0..NBANK-1;
  held_idx_t: 0..HELD-1;
  epoch_t: 0..1;
  item_state_t: enum { I_QUEUED, I_SENT, I_DONE, I_DROPPED };
  tx_state_t: enum { T_FREE, T_SENT, T_SKIP };
  rx_state_t: enum { R_EMPTY, R_FILLED, R_SKIPPED, R_HELD, R_HELD_SKIPPED };
  cw_state_t: enum { C_NONE, C_KEPT, C_COMBINED, C_RECOVERED, C_FAILED };
  frag_type_t: enum { F_NONE, F_DATA, F_SKIP };
  link_t: enum { L_DOWN, L_SETUP, L_UP };
  phase_t: enum { P_A_TX, P_B_TX };

  tx_entry_t: record
    st: tx_state_t;
    item: item_t;
    queued: boolean;
    expired: boolean;   -- lifetime passed; acted on at the scan or the planner
  end;

  rx_slot_t: record
    st: rx_state_t;
    item: item_t;
  end;

  held_rec_t: record
    valid: boolean;
    seq: seq_t;
    bank: bank_idx_t;
    over: array [cw_t] of boolean;  -- failed codewords under the payload
  end;

  frag_t: record
    ftype: frag_type_t;
    seq: seq_t;
    item: item_t;
  end;

var
  phase: phase_t;

  -- sender (A)
  a_link: link_t;
  a_epoch: epoch_t;
  items: array [item_idx_t] of item_state_t;
  next_item: item_t;
  tx: array [seq_t] of tx_entry_t;
  next_seq: seq_t;
  oldest: seq_t;
  reserved: cred_t;
  peer_freed: cred_t;
  burst: array [slot_idx_t] of frag_t;
  a_ir: array [cw_t] of boolean;      -- IR entries owed in our next burst

  -- receiver (B)
  b_link: link_t;
  b_epoch: epoch_t;
  b_data_seen: boolean;
  b_heard_last: boolean;              -- A's last burst was heard with a decoded header
  rx_res: array [seq_t] of boolean;   -- resolved bitmap
  rx_slot: array [seq_t] of rx_slot_t;
  base: seq_t;
  end_seq: seq_t;
  dp: seq_t;                          -- delivery pointer
  freed: cred_t;
  bank: array [bank_idx_t] of array [cw_t] of cw_state_t;
  bank_used: array [bank_idx_t] of boolean;
  kept_bank: bank_t;                  -- bank of the last burst heard, awaiting its IR section
  hq: array [held_idx_t] of held_rec_t;
  pw: array [seq_t] of boolean;       -- a patch write waits for the store's write port

  -- ghosts for the checks
  delivered: array [item_idx_t] of boolean;
  flushed: array [item_idx_t] of boolean;
  last_delivered: item_t;

function sdiff(a: seq_t; b: seq_t): seq_t;   -- (a - b) mod SEQ_MOD
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function cdiff(a: cred_t; b: cred_t): cred_t;
begin
  return (a + CRED_MOD - b) % CRED_MOD;
end;

function rx_used(): 0..SEQ_MOD;
var n: 0..SEQ_MOD;
begin
  n := 0;
  for s: seq_t do
    if rx_slot[s].st = R_FILLED | rx_slot[s].st = R_HELD | rx_slot[s].st = R_HELD_SKIPPED then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- slot 0 lies over both codewords, slot 1 over codeword 1
function under(j: slot_idx_t; c: cw_t): boolean;
begin
  return j = 0 | c = 1;
end;

function mask_bit(m: 0..WMASK; h: held_idx_t): boolean;
begin
  return (m >> h) % 2 = 1;
end;

function bank_refs(b: bank_idx_t): 0..HELD;
var n: 0..HELD;
begin
  n := 0;
  for h: held_idx_t do
    if hq[h].valid & hq[h].bank = b then n := n + 1; endif;
  endfor;
  return n;
end;

function request_nonempty(): boolean;
begin
  for h: held_idx_t do
    if hq[h].valid & rx_slot[hq[h].seq].st = R_HELD then return true; endif;
  endfor;
  return false;
end;

function write_pending(): boolean;
begin
  return exists s: seq_t do pw[s] endexists;
end;

procedure bank_reset(b: bank_idx_t);
begin
  for c: cw_t do bank[b][c] := C_NONE; endfor;
  bank_used[b] := false;
end;

procedure held_clear(h: held_idx_t);
begin
  undefine hq[h];
  hq[h].valid := false;
end;

-- Everything a link-down drops at the sender: every sent fragment and the owed IR section
procedure a_link_down();
begin
  for s: seq_t do
    if tx[s].st = T_SENT then
      items[tx[s].item] := I_DROPPED;
    endif;
    undefine tx[s];
    tx[s].st := T_FREE;
    tx[s].queued := false;
    tx[s].expired := false;
  endfor;
  for c: cw_t do a_ir[c] := false; endfor;
  next_seq := 0;
  oldest := 0;
  reserved := 0;
  peer_freed := 0;
  a_link := L_DOWN;
end;

-- The reorder store drops all it holds, delivered or not; the kept store, the
-- held queue and the pending patch writes go in the same step
procedure b_flush();
begin
  cover b_link = L_UP & write_pending() "a link-down drops a patch write"; -- LINK_DOWNS = 1
  for s: seq_t do
    if rx_slot[s].st = R_FILLED | rx_slot[s].st = R_HELD | rx_slot[s].st = R_HELD_SKIPPED then
      if rx_slot[s].item != NITEMS then
        flushed[rx_slot[s].item] := true;
      endif;
    endif;
    undefine rx_slot[s];
    rx_slot[s].st := R_EMPTY;
    rx_res[s] := false;
    pw[s] := false;
  endfor;
  for b: bank_idx_t do bank_reset(b); endfor;
  for h: held_idx_t do held_clear(h); endfor;
  kept_bank := NBANK;
  b_heard_last := false;
  base := 0;
  end_seq := 0;
  dp := 0;
  freed := 0;
  b_data_seen := false;
end;

-- A seq becomes resolved: end moves past it
procedure b_resolve(s: seq_t);
begin
  rx_res[s] := true;
  if sdiff(s, base) >= sdiff(end_seq, base) then
    end_seq := (s + 1) % SEQ_MOD;
  endif;
end;

-- base past resolved seqs
procedure b_advance();
var n: 0..SEQ_MOD;
begin
  n := 0;
  while n < WINDOW & rx_res[base] do
    rx_res[base] := false;
    base := (base + 1) % SEQ_MOD;
    n := n + 1;
  endwhile;
  if sdiff(end_seq, base) >= WINDOW then
    end_seq := base;
  endif;
end;

-- Deliver (every codeword recovered and the CRC matches), release, or retire
-- a seq that a SKIP resolved meanwhile
procedure held_verdict(h: held_idx_t; crc_ok: boolean);
var s: seq_t;
    all_ok: boolean;
    b: bank_idx_t;
begin
  s := hq[h].seq;
  b := hq[h].bank;
  all_ok := true;
  for c: cw_t do
    if hq[h].over[c] & bank[b][c] = C_FAILED then all_ok := false; endif;
  endfor;
  if rx_slot[s].st = R_HELD_SKIPPED then
    rx_slot[s].st := R_SKIPPED;
    rx_slot[s].item := NITEMS;
  elsif all_ok & crc_ok then
    assert rx_slot[s].st = R_HELD "verdict on a slot not held";
    cover true "a held fragment recovered";
    rx_slot[s].st := R_FILLED;
    b_resolve(s);
    b_advance();
  else
    assert rx_slot[s].st = R_HELD "verdict on a slot not held";
    cover all_ok "a replayed fragment fails its CRC";
    cover exists c: cw_t do hq[h].over[c] & bank[b][c] = C_RECOVERED endexists
      "a fragment released with one codeword recovered and another failed";
    undefine rx_slot[s];
    rx_slot[s].st := R_EMPTY;
  endif;
  held_clear(h);
  if bank_refs(b) = 0 then
    bank_reset(b);
    if kept_bank = b then kept_bank := NBANK; endif;
  endif;
end;

-- Held entries packed to the front in arrival order, used banks first
procedure b_compact();
var n: 0..HELD;
    m: 0..NBANK;
begin
  n := 0;
  for h: held_idx_t do
    if hq[h].valid then
      if n != h then
        hq[n] := hq[h];
        held_clear(h);
      endif;
      n := n + 1;
    endif;
  endfor;
  m := 0;
  for b: bank_idx_t do
    if bank_used[b] then
      if m != b then
        bank[m] := bank[b];
        bank_used[m] := true;
        bank_reset(b);
        for h: held_idx_t do
          if hq[h].valid & hq[h].bank = b then hq[h].bank := m; endif;
        endfor;
        if kept_bank = b then kept_bank := m; endif;
      endif;
      m := m + 1;
    endif;
  endfor;
  if kept_bank = NBANK then b_heard_last := false; endif;
end;

procedure check_delivery(i: item_idx_t);
begin
  assert last_delivered = NITEMS | i > last_delivered "delivered twice or out of order";
  for j: item_idx_t do
    if (last_delivered = NITEMS | j > last_delivered) & j < i then
      assert items[j] = I_DROPPED | flushed[j] "an item was passed over that the sender still holds";
    endif;
  endfor;
  delivered[i] := true;
  last_delivered := i;
end;

startstate
begin
  phase := P_A_TX;
  a_link := L_DOWN;
  a_epoch := 0;
  for i: item_idx_t do items[i] := I_QUEUED; delivered[i] := false; flushed[i] := false; endfor;
  next_item := 0;
  for s: seq_t do
    undefine tx[s];
    tx[s].st := T_FREE; tx[s].queued := false; tx[s].expired := false;
    undefine rx_slot[s];
    rx_slot[s].st := R_EMPTY;
    rx_res[s] := false;
    pw[s] := false;
  endfor;
  for k: slot_idx_t do undefine burst[k]; burst[k].ftype := F_NONE; endfor;
  for c: cw_t do a_ir[c] := false; endfor;
  next_seq := 0; oldest := 0; reserved := 0; peer_freed := 0;
  b_link := L_DOWN; b_epoch := 0; b_data_seen := false; b_heard_last := false;
  base := 0; end_seq := 0; dp := 0; freed := 0;
  for b: bank_idx_t do bank_reset(b); endfor;
  for h: held_idx_t do held_clear(h); endfor;
  kept_bank := NBANK;
  last_delivered := NITEMS;
end;

-- LINK-UP: SETUP from A, answered by B only when its section passed the CRC
ruleset setup_ok: boolean; ack_ok: boolean do
  rule "A sends SETUP"
    phase = P_A_TX & a_link != L_UP
  ==>
  begin
    if a_link = L_DOWN then
      a_epoch := 1 - a_epoch;
      a_link := L_SETUP;
    endif;
    if setup_ok then
      -- a repeat of the current epoch before any DATA has no other effect
      if b_link != L_UP | b_epoch != a_epoch | b_data_seen then
        b_flush();
      endif;
      b_link := L_UP;
      b_epoch := a_epoch;
      if ack_ok then
        a_link := L_UP;
      endif;
    endif;
  end;
endruleset;

-- CLIENT AND LIFETIME
rule "unsent head item expires"
  next_item < NITEMS
==>
begin
  items[next_item] := I_DROPPED;
  next_item := next_item + 1;
end;

ruleset s: seq_t do
  rule "sent fragment's lifetime passes"
    tx[s].st = T_SENT & !tx[s].expired
  ==>
  begin
    tx[s].expired := true;
  end;
endruleset;

-- DATA BURST FROM A
-- lost: no decoded burst header; fail0/fail1: codewords the decoder could not
-- correct; ir0/ir1: the IR entry of that codeword arrives; cut: first slot whose
-- header fails (BMAX = none)
ruleset lost: boolean; fail0: boolean; fail1: boolean; ir0: boolean; ir1: boolean;
        cut: 0..BMAX do
  rule "A sends a burst"
    phase = P_A_TX & a_link = L_UP
    & (a_ir[0] | !ir0) & (a_ir[1] | !ir1)
    & (!lost | (!fail0 & !fail1 & !ir0 & !ir1 & cut = 0))
    & (cut > 0 | (!fail0 & !fail1))
  ==>
  var k: 0..BMAX;
      s: seq_t;
      fail: array [cw_t] of boolean;
      ir: array [cw_t] of boolean;
      over: array [cw_t] of boolean;
      any_over: boolean;
      shared: boolean;
      new_bank: bank_t;
      h: 0..HELD;
  begin
    fail[0] := fail0; fail[1] := fail1;
    ir[0] := ir0; ir[1] := ir1;

    -- planner: retransmission candidates first, in seq order from oldest
    for k2: slot_idx_t do undefine burst[k2]; burst[k2].ftype := F_NONE; endfor;
    k := 0;
    for d: seq_t do
      s := (oldest + d) % SEQ_MOD;
      if k < BMAX & tx[s].st = T_SKIP & tx[s].queued then
        -- a SKIP the peer has not seen goes again
        tx[s].queued := false;
        burst[k].ftype := F_SKIP;
        burst[k].seq := s;
        burst[k].item := NITEMS;
        k := k + 1;
      elsif k < BMAX & tx[s].st = T_SENT & tx[s].queued then
        tx[s].queued := false;
        if tx[s].expired then
          -- SKIP: data dropped now, descriptor kept until the ACK covers it
          items[tx[s].item] := I_DROPPED;
          tx[s].st := T_SKIP;
          tx[s].item := NITEMS;
          burst[k].ftype := F_SKIP;
          burst[k].seq := s;
          burst[k].item := NITEMS;
        else
          burst[k].ftype := F_DATA;
          burst[k].seq := s;
          burst[k].item := tx[s].item;
        endif;
        k := k + 1;
      endif;
    endfor;
    -- then new fragments within window and credit
    while k < BMAX & next_item < NITEMS & sdiff(next_seq, oldest) + 1 < WINDOW
          & cdiff(reserved, peer_freed) + 1 <= CAP do
      s := next_seq;
      assert tx[s].st = T_FREE "seq reused while live";
      tx[s].st := T_SENT;
      tx[s].item := next_item;
      tx[s].queued := false;
      tx[s].expired := false;
      items[next_item] := I_SENT;
      burst[k].ftype := F_DATA;
      burst[k].seq := s;
      burst[k].item := next_item;
      next_item := next_item + 1;
      next_seq := (next_seq + 1) % SEQ_MOD;
      reserved := (reserved + 1) % CRED_MOD;
      k := k + 1;
    endwhile;

    -- receiver
    cover lost & (a_ir[0] | a_ir[1]) "the burst carrying an IR section is lost";
    if !lost & b_link = L_UP & b_epoch = a_epoch then
      b_data_seen := true;
      cover exists b: bank_idx_t do exists c: cw_t do bank[b][c] = C_COMBINED endexists endexists
        "a replay still runs when the next burst arrives";

      -- IR section: entries answer A's last burst, whose kept codewords wait
      for c: cw_t do
        if a_ir[c] & ir[c] & b_heard_last & kept_bank != NBANK then
          if bank[kept_bank][c] = C_KEPT then
            bank[kept_bank][c] := C_COMBINED;
            cover a_ir[1 - c] & !ir[1 - c] "a single IR entry is lost";
          else
            assert bank[kept_bank][c] = C_NONE "IR entry combined twice";
          endif;
        endif;
      endfor;

      -- keep this burst's failed codewords, all or none, in a free bank
      new_bank := NBANK;
      if fail0 | fail1 then
        for b: bank_idx_t do
          if new_bank = NBANK & !bank_used[b] then new_bank := b; endif;
        endfor;
        cover new_bank = NBANK & cut > 0 "failed codewords not kept while every bank is in use";
        if new_bank != NBANK then
          bank_used[new_bank] := true;
          for c: cw_t do
            if fail[c] then bank[new_bank][c] := C_KEPT; endif;
          endfor;
        endif;
      endif;

      -- fragment slots up to the first failed header
      for j: slot_idx_t do
        if j < cut & burst[j].ftype != F_NONE then
          s := burst[j].seq;
          any_over := false;
          for c: cw_t do
            over[c] := fail[c] & under(j, c);
            if over[c] then any_over := true; endif;
          endfor;
          if sdiff(s, base) < WINDOW & !rx_res[s] then
            if rx_slot[s].st = R_HELD then
              -- held: a DATA copy is a duplicate, a SKIP resolves it
              if burst[j].ftype = F_SKIP then
                rx_slot[s].st := R_HELD_SKIPPED;
                b_resolve(s);
              endif;
              cover burst[j].ftype = F_SKIP "a SKIP resolves a held seq";
              cover burst[j].ftype = F_DATA "a copy of a held seq is dropped";
            elsif burst[j].ftype = F_DATA & any_over then
              h := HELD;
              for h2: held_idx_t do
                if h = HELD & !hq[h2].valid then h := h2; endif;
              endfor;
              cover new_bank != NBANK & h = HELD "a fragment not held with the held queue full"; -- HELD = 1
              if new_bank != NBANK & h != HELD then
                shared := exists h2: held_idx_t do
                            hq[h2].valid & hq[h2].bank = new_bank & hq[h2].over[1] & over[1]
                          endexists;
                cover shared "two held fragments share a codeword"; -- HELD = 2
                assert rx_slot[s].st = R_EMPTY "slot overwritten";
                rx_slot[s].st := R_HELD;
                rx_slot[s].item := burst[j].item;
                hq[h].valid := true;
                hq[h].seq := s;
                hq[h].bank := new_bank;
                for c: cw_t do hq[h].over[c] := over[c]; endfor;
              endif;
            elsif burst[j].ftype = F_DATA then
              assert rx_slot[s].st = R_EMPTY "slot overwritten";
              rx_slot[s].st := R_FILLED;
              rx_slot[s].item := burst[j].item;
              b_resolve(s);
            elsif burst[j].ftype = F_SKIP then
              assert rx_slot[s].st = R_EMPTY "slot overwritten";
              rx_slot[s].st := R_SKIPPED;
              rx_slot[s].item := NITEMS;
              b_resolve(s);
            endif;
          endif;
        endif;
      endfor;

      -- burst end: codewords of the last burst still without an IR entry fail
      if kept_bank != NBANK then
        for c: cw_t do
          if bank[kept_bank][c] = C_KEPT then bank[kept_bank][c] := C_FAILED; endif;
        endfor;
      endif;
      kept_bank := NBANK;
      if new_bank != NBANK then
        if bank_refs(new_bank) = 0 then
          bank_reset(new_bank);
        else
          -- codewords under no held fragment are not asked for
          for c: cw_t do
            if bank[new_bank][c] = C_KEPT then
              bank[new_bank][c] := C_NONE;
              for h2: held_idx_t do
                if hq[h2].valid & hq[h2].bank = new_bank & hq[h2].over[c] then
                  bank[new_bank][c] := C_KEPT;
                endif;
              endfor;
            endif;
          endfor;
          kept_bank := new_bank;
        endif;
      endif;
      b_heard_last := true;

      -- held fragments of the last burst with no IR entry left are released now
      for h2: held_idx_t do
        if hq[h2].valid & hq[h2].bank != kept_bank
           & forall c: cw_t do !hq[h2].over[c] | bank[hq[h2].bank][c] = C_FAILED endforall then
          cover true "a held fragment released at the end of a burst without its IR entries";
          held_verdict(h2, false);
        endif;
      endfor;
      b_advance();
    elsif b_link = L_UP then
      b_heard_last := false;
    endif;
    b_compact();

    for k2: slot_idx_t do undefine burst[k2]; burst[k2].ftype := F_NONE; endfor;
    for c: cw_t do a_ir[c] := false; endfor;
    phase := P_B_TX;
  end;
endruleset;

-- ACK AND REQUEST FROM B
-- heard: A decodes the burst header; ack_ok, req_ok: each section passes its CRC
ruleset heard: boolean; ack_ok: boolean; req_ok: boolean do
  rule "B answers with its ACK and request"
    phase = P_B_TX
    & (heard | (!ack_ok & !req_ok))
    & (req_ok | request_nonempty() | kept_bank != NBANK)
  ==>
  var s: seq_t;
      held: array [seq_t] of boolean;
  begin
    for s2: seq_t do held[s2] := false; endfor;
    if heard & a_link = L_UP & b_link = L_UP & b_epoch = a_epoch then
      cover !req_ok & request_nonempty() "a request naming held seqs is lost";
      cover req_ok & !b_heard_last & kept_bank != NBANK "a request for a burst not the last sent";
      -- request: held seqs still unresolved, kept codewords of the last burst heard
      if req_ok then
        for h: held_idx_t do
          if hq[h].valid & rx_slot[hq[h].seq].st = R_HELD then
            held[hq[h].seq] := true;
          endif;
        endfor;
        -- served only when it names our last burst sent
        if b_heard_last & kept_bank != NBANK then
          for c: cw_t do a_ir[c] := bank[kept_bank][c] = C_KEPT; endfor;
        endif;
      endif;

      if ack_ok then
        -- everything below base is resolved
        while oldest != base & sdiff(base, oldest) <= WINDOW do
          if tx[oldest].st = T_SENT then items[tx[oldest].item] := I_DONE; endif;
          undefine tx[oldest];
          tx[oldest].st := T_FREE; tx[oldest].queued := false;
          tx[oldest].expired := false;
          oldest := (oldest + 1) % SEQ_MOD;
        endwhile;
        -- from base to next_seq: resolved if the ACK shows it, else missing; a
        -- missing seq the peer holds is queued only once its lifetime has passed
        for d: seq_t do
          s := (base + d) % SEQ_MOD;
          if d < sdiff(next_seq, base) & tx[s].st != T_FREE then
            if d < sdiff(end_seq, base) & rx_res[s] then
              if tx[s].st = T_SENT then items[tx[s].item] := I_DONE; endif;
              tx[s].st := T_FREE;
              tx[s].queued := false;
              tx[s].expired := false;
              tx[s].item := NITEMS;
            elsif !held[s] | tx[s].expired | tx[s].st = T_SKIP then
              tx[s].queued := true;
            endif;
          endif;
        endfor;
        peer_freed := freed;
      endif;
    endif;
    phase := P_A_TX;
  end;
endruleset;

-- REPLAY AT B, at its own pace
-- ok: the combined codeword decodes; wmask: held entries whose payload its
-- correction touches, each a read-modify-write queued behind the receive stream
ruleset b: bank_idx_t; c: cw_t; ok: boolean; wmask: 0..WMASK do
  rule "replay decodes a combined codeword"
    bank[b][c] = C_COMBINED
    & (ok | wmask = 0)
    & forall h: held_idx_t do
        !mask_bit(wmask, h) | (hq[h].valid & hq[h].bank = b & hq[h].over[c])
      endforall
  ==>
  begin
    if ok then
      bank[b][c] := C_RECOVERED;
      for h: held_idx_t do
        if mask_bit(wmask, h) then pw[hq[h].seq] := true; endif;
      endfor;
    else
      cover exists h: held_idx_t do hq[h].valid & hq[h].bank = b & hq[h].over[c] endexists
        "a combined codeword fails again";
      bank[b][c] := C_FAILED;
    endif;
  end;
endruleset;

ruleset s: seq_t do
  rule "patch write reaches the store"
    pw[s]
  ==>
  begin
    assert rx_slot[s].st = R_HELD | rx_slot[s].st = R_HELD_SKIPPED
      "patch write into a block its held fragment no longer owns";
    pw[s] := false;
  end;
endruleset;

-- Verdict once every codeword under the payload is done and its last patch
-- write has landed: deliver, release, or retire a skipped seq
ruleset h: held_idx_t; crc_ok: boolean do
  rule "held fragment's verdict"
    hq[h].valid
    & !pw[hq[h].seq]
    & (crc_ok | rx_slot[hq[h].seq].st = R_HELD)
    & forall c: cw_t do
        !hq[h].over[c] | bank[hq[h].bank][c] = C_RECOVERED | bank[hq[h].bank][c] = C_FAILED
      endforall
  ==>
  begin
    held_verdict(h, crc_ok);
    b_compact();
  end;
endruleset;

-- DELIVERY AT B, whenever its egress takes data
rule "B delivers or passes a slot"
  b_link = L_UP & (rx_slot[dp].st = R_FILLED | rx_slot[dp].st = R_SKIPPED)
==>
begin
  if rx_slot[dp].st = R_FILLED then
    assert !pw[dp] "delivered before its patch write landed";
    check_delivery(rx_slot[dp].item);
  endif;
  undefine rx_slot[dp];
  rx_slot[dp].st := R_EMPTY;
  dp := (dp + 1) % SEQ_MOD;
  freed := (freed + 1) % CRED_MOD;
end;

-- LINK-DOWN after unanswered tries, at either end alone
rule "A declares link-down"
  LINK_DOWNS = 1 & a_link != L_DOWN
==>
begin
  a_link_down();
end;

rule "B declares link-down"
  LINK_DOWNS = 1 & b_link = L_UP
==>
begin
  b_flush();
  b_link := L_DOWN;
end;

-- CHECKS
invariant "window"
  sdiff(next_seq, oldest) < WINDOW;

invariant "receive store within capacity"
  rx_used() <= CAP;

invariant "credit never overstated"
  a_link != L_UP | b_link != L_UP | b_epoch != a_epoch | cdiff(reserved, peer_freed) <= CAP;

invariant "a held record owns a held slot, unresolved unless skipped"
  forall h: held_idx_t do
    !hq[h].valid
    | (rx_slot[hq[h].seq].st = R_HELD & !rx_res[hq[h].seq])
    | rx_slot[hq[h].seq].st = R_HELD_SKIPPED
  endforall;

cover "a held fragment's verdict waits for its patch write"
  exists h: held_idx_t do
    hq[h].valid & pw[hq[h].seq]
    & forall c: cw_t do
        !hq[h].over[c] | bank[hq[h].bank][c] = C_RECOVERED | bank[hq[h].bank][c] = C_FAILED
      endforall
  endexists;

cover "a skipped held seq waits for its patch write"
  exists h: held_idx_t do hq[h].valid & pw[hq[h].seq] & rx_slot[hq[h].seq].st = R_HELD_SKIPPED endexists;

cover "every bank in use"
  forall b: bank_idx_t do bank_used[b] endforall;

liveness "every item ends delivered, dropped by the sender or flushed"
  forall i: item_idx_t do
    delivered[i] | items[i] = I_DROPPED | flushed[i]
  endforall;

liveness "every held fragment is resolved"
  forall h: held_idx_t do !hq[h].valid endforall;
