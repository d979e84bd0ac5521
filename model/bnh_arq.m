-- Selective-repeat ARQ of one class between two ends over a lossy half-duplex link.

const
  SEQ_MOD: 8;    -- sequence numbers modulo SEQ_MOD, so the model wraps
  WINDOW: 3;     -- next_seq - oldest stays below WINDOW
  CAP: 2;        -- receiver blocks of the class, one block a fragment
  NITEMS: 5;     -- client items, each one fragment
  BMAX: 2;       -- fragment slots in one burst
  CRED_MOD: 8;   -- credit counters modulo CRED_MOD
  LINK_DOWNS: 1; -- 0 checks recovery by retransmission alone, with no link-down

type
  seq_t: 0..SEQ_MOD-1;
  cred_t: 0..CRED_MOD-1;
  item_t: 0..NITEMS;                       -- NITEMS stands for none
  item_idx_t: 0..NITEMS-1;
  slot_idx_t: 0..BMAX-1;
  epoch_t: 0..1;
  item_state_t: enum { I_QUEUED, I_SENT, I_DONE, I_DROPPED };
  tx_state_t: enum { T_FREE, T_SENT, T_SKIP };
  rx_state_t: enum { R_EMPTY, R_FILLED, R_SKIPPED };
  frag_type_t: enum { F_NONE, F_DATA, F_SKIP };
  link_t: enum { L_DOWN, L_SETUP, L_UP };
  phase_t: enum { P_A_TX, P_B_TX };

  tx_entry_t: record
    st: tx_state_t;
    item: item_t;
    queued: boolean;
    expired: boolean;   -- lifetime passed; acted on when the planner reads it
  end;

  rx_slot_t: record
    st: rx_state_t;
    item: item_t;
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

  -- receiver (B)
  b_link: link_t;
  b_epoch: epoch_t;
  b_data_seen: boolean;
  rx_res: array [seq_t] of boolean;   -- resolved bitmap
  rx_slot: array [seq_t] of rx_slot_t;
  base: seq_t;
  end_seq: seq_t;
  dp: seq_t;                          -- delivery pointer
  freed: cred_t;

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
    if rx_slot[s].st = R_FILLED then n := n + 1; endif;
  endfor;
  return n;
end;

-- Everything a link-down drops at the sender: every sent fragment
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
  next_seq := 0;
  oldest := 0;
  reserved := 0;
  peer_freed := 0;
  a_link := L_DOWN;
end;

-- The reorder store drops all it holds, delivered or not
procedure b_flush();
begin
  for s: seq_t do
    if rx_slot[s].st = R_FILLED then
      flushed[rx_slot[s].item] := true;
    endif;
    undefine rx_slot[s];
    rx_slot[s].st := R_EMPTY;
    rx_res[s] := false;
  endfor;
  base := 0;
  end_seq := 0;
  dp := 0;
  freed := 0;
  b_data_seen := false;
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
  endfor;
  for k: slot_idx_t do undefine burst[k]; burst[k].ftype := F_NONE; endfor;
  next_seq := 0; oldest := 0; reserved := 0; peer_freed := 0;
  b_link := L_DOWN; b_epoch := 0; b_data_seen := false;
  base := 0; end_seq := 0; dp := 0; freed := 0;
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
-- cut: first slot whose header fails (BMAX = none); crc0/crc1: payload CRC
-- failures; lost: the whole burst is lost
ruleset cut: 0..BMAX; crc0: boolean; crc1: boolean; lost: boolean do
  rule "A sends a burst"
    phase = P_A_TX & a_link = L_UP
  ==>
  var k: 0..BMAX;
      s: seq_t;
      n: 0..SEQ_MOD;
      crc_bad: boolean;
  begin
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
    if !lost & b_link = L_UP & b_epoch = a_epoch then
      b_data_seen := true;
      for j: slot_idx_t do
        if j < cut & burst[j].ftype != F_NONE then
          s := burst[j].seq;
          if j = 0 then crc_bad := crc0; else crc_bad := crc1; endif;
          if sdiff(s, base) < WINDOW & !rx_res[s] then
            if burst[j].ftype = F_DATA & !crc_bad then
              assert rx_slot[s].st = R_EMPTY "slot overwritten";
              rx_slot[s].st := R_FILLED;
              rx_slot[s].item := burst[j].item;
              rx_res[s] := true;
            elsif burst[j].ftype = F_SKIP then
              rx_slot[s].st := R_SKIPPED;
              rx_slot[s].item := NITEMS;
              rx_res[s] := true;
            endif;
            if rx_res[s] & sdiff(s, base) >= sdiff(end_seq, base) then
              end_seq := (s + 1) % SEQ_MOD;
            endif;
          endif;
        endif;
      endfor;
      -- base past resolved seqs
      n := 0;
      while n < WINDOW & rx_res[base] do
        rx_res[base] := false;
        base := (base + 1) % SEQ_MOD;
        n := n + 1;
      endwhile;
      if sdiff(end_seq, base) >= WINDOW then
        end_seq := base;
      endif;
    endif;
    for k2: slot_idx_t do undefine burst[k2]; burst[k2].ftype := F_NONE; endfor;
    phase := P_B_TX;
  end;
endruleset;

-- ACK FROM B, lost or not; a lost ACK costs A a timeout
ruleset ack_lost: boolean do
  rule "B answers with its ACK"
    phase = P_B_TX
  ==>
  var s: seq_t;
  begin
    if !ack_lost & a_link = L_UP & b_link = L_UP & b_epoch = a_epoch then
      -- everything below base is resolved
      while oldest != base & sdiff(base, oldest) <= WINDOW do
        if tx[oldest].st = T_SENT then items[tx[oldest].item] := I_DONE; endif;
        undefine tx[oldest];
        tx[oldest].st := T_FREE; tx[oldest].queued := false;
        tx[oldest].expired := false;
        oldest := (oldest + 1) % SEQ_MOD;
      endwhile;
      -- from base to next_seq: resolved if the ACK shows it, else missing,
      -- including seqs at or beyond end
      for d: seq_t do
        s := (base + d) % SEQ_MOD;
        if d < sdiff(next_seq, base) & tx[s].st != T_FREE then
          if d < sdiff(end_seq, base) & rx_res[s] then
            if tx[s].st = T_SENT then items[tx[s].item] := I_DONE; endif;
            tx[s].st := T_FREE;
            tx[s].queued := false;
            tx[s].expired := false;
            tx[s].item := NITEMS;
          else
            tx[s].queued := true;
          endif;
        endif;
      endfor;
      peer_freed := freed;
    endif;
    phase := P_A_TX;
  end;
endruleset;

-- DELIVERY AT B, whenever its egress takes data
rule "B delivers or passes a slot"
  b_link = L_UP & rx_slot[dp].st != R_EMPTY
==>
begin
  if rx_slot[dp].st = R_FILLED then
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

liveness "every item ends delivered, dropped by the sender or flushed"
  forall i: item_idx_t do
    delivered[i] | items[i] = I_DROPPED | flushed[i]
  endforall;
