-- tracker match pipeline, cycle level

const
  NLINE: 2;
  NTRK: 2;
  NRP: 3;
  NBEAT: 2;
  NEED: 1;
  NMASK: 4;

  -- design switches, the checked design has all of them true
  M2_REVALIDATE: true;
  HOLD_ON_NO_BUFFER: true;

type
  line_t: 0..NLINE-1;
  trk_t: 0..NTRK-1;
  slot_t: 0..NRP-1;
  buf_t: 0..NRP-1;
  count_t: 0..NRP;
  beats_t: 0..NBEAT;
  mask_t: 0..NMASK-1;

  slot_state_t: enum { S_FREE, S_RESERVED, S_PIPE, S_LIVE, S_DEAD };
  m2_action_t: enum { A_NONE, A_HOLD, A_DEAD, A_MERGE, A_ALLOC };

  trk_rec: record
    valid: boolean;
    line: line_t;
    nomerge: boolean;
    beats: beats_t;
    buf: buf_t;
    stale: boolean;
  end;

  buf_rec: record
    busy: boolean;
    refs: count_t;
    beats: beats_t;
  end;

  slot_rec: record
    state: slot_state_t;
    buf: buf_t;
  end;

  stage_rec: record
    valid: boolean;
    slot: slot_t;
    dead: boolean;
    line: line_t;
    hit: boolean;
    hit_trk: trk_t;
    after_event: boolean;
  end;

var
  trks: array [trk_t] of trk_rec;
  bufs: array [buf_t] of buf_rec;
  slots: array [slot_t] of slot_rec;
  head: slot_t;
  tail: slot_t;
  used: count_t;
  m1: stage_rec;
  m2: stage_rec;
  event_seen: boolean;

function bit(m: mask_t; t: trk_t): boolean;
var
  v: mask_t;
begin
  v := m;
  for u: trk_t do
    if u < t then
      v := v / 2;
    endif;
  endfor;
  return v % 2 = 1;
end;

function refs_of(b: buf_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for s: slot_t do
    if slots[s].state = S_LIVE & slots[s].buf = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_trk_exists(): boolean;
begin
  return exists u: trk_t do !trks[u].valid endexists;
end;

function free_buf_exists(): boolean;
begin
  return exists c: buf_t do !bufs[c].busy endexists;
end;

-- what m2 does this cycle, from the registers at the start of the cycle
function m2_action(): m2_action_t;
begin
  if !m2.valid then
    return A_NONE;
  endif;
  if m2.dead then
    return A_DEAD;
  endif;
  if m2.hit & (trks[m2.hit_trk].valid | !M2_REVALIDATE) then
    if trks[m2.hit_trk].valid & trks[m2.hit_trk].nomerge then
      return A_HOLD;
    endif;
    return A_MERGE;
  endif;
  if !free_trk_exists() then
    return A_HOLD;
  endif;
  if HOLD_ON_NO_BUFFER & !free_buf_exists() then
    return A_HOLD;
  endif;
  return A_ALLOC;
end;

function head_ready(): boolean;
begin
  return used > 0
    & (slots[head].state = S_DEAD
       | (slots[head].state = S_LIVE & bufs[slots[head].buf].beats >= NEED));
end;

procedure clear_stage(var st: stage_rec);
begin
  undefine st;
  st.valid := false;
end;

procedure fill(s: slot_t; live: boolean; b: buf_t);
begin
  assert slots[s].state = S_PIPE "slot filled twice or never reserved";
  if live then
    slots[s].state := S_LIVE;
    slots[s].buf := b;
  else
    slots[s].state := S_DEAD;
  endif;
end;

startstate
begin
  for t: trk_t do
    undefine trks[t];
    trks[t].valid := false;
  endfor;
  for b: buf_t do
    undefine bufs[b];
    bufs[b].busy := false;
  endfor;
  for s: slot_t do
    undefine slots[s];
    slots[s].state := S_FREE;
  endfor;
  head := 0;
  tail := 0;
  used := 0;
  clear_stage(m1);
  clear_stage(m2);
  event_seen := false;
end;

procedure free_idle_bufs();
begin
  for c: buf_t do
    if bufs[c].busy & bufs[c].refs = 0 & bufs[c].beats = NBEAT then
      undefine bufs[c];
      bufs[c].busy := false;
    endif;
  endfor;
end;

-- one clock of m1 and m2: arrive names the reserved slot whose request reaches
-- m1 (NRP for none), kind is its line or NLINE for a dead request. r beats,
-- lane writes, no-merge events and slot reservation are separate rules, so
-- each can fall on either side of a clock edge.
ruleset arrive: 0..NRP; kind: 0..NLINE do
  rule "clock"
    (arrive = NRP -> kind = 0)
    & (arrive < NRP -> (slots[arrive].state = S_RESERVED
                        & (!m1.valid | m2_action() != A_HOLD)))
    & (m1.valid | m2.valid | arrive < NRP)
  ==>
  var
    action: m2_action_t;
    target: trk_t;
    b: buf_t;
    found: boolean;
    m2_moves: boolean;
    next_m2: stage_rec;
  begin
    action := m2_action();

    -- m2
    m2_moves := !m2.valid;
    if action = A_DEAD then
      fill(m2.slot, false, 0);
      m2_moves := true;
    elsif action = A_MERGE then
      target := m2.hit_trk;
      assert trks[target].valid "merge onto an idle tracker";
      assert trks[target].line = m2.line "merge onto another line";
      assert !(m2.after_event & trks[target].stale)
        "merge onto a tracker in flight at a flush, cancellation or write of its line";
      b := trks[target].buf;
      assert bufs[b].busy "merge onto a free buffer";
      bufs[b].refs := bufs[b].refs + 1;
      fill(m2.slot, true, b);
      m2_moves := true;
    elsif action = A_ALLOC then
      found := false;
      for u: trk_t do
        if !found & !trks[u].valid then
          target := u;
          found := true;
        endif;
      endfor;
      assert !exists u: trk_t do trks[u].valid & trks[u].line = m2.line endexists
        "second tracker for one line";
      found := false;
      for c: buf_t do
        if !found & !bufs[c].busy then
          b := c;
          found := true;
        endif;
      endfor;
      assert found "no free line buffer for a free tracker";
      assert refs_of(b) = 0 "buffer reused while a slot references it";
      fill(m2.slot, true, b);
    endif;

    -- m1 compare with the table and the m2 bypass
    if m2_moves | action = A_ALLOC then
      clear_stage(next_m2);
      if m1.valid then
        next_m2 := m1;
        next_m2.hit := false;
        if !m1.dead then
          for u: trk_t do
            if trks[u].valid & trks[u].line = m1.line then
              next_m2.hit := true;
              next_m2.hit_trk := u;
            endif;
          endfor;
          if (action = A_MERGE | action = A_ALLOC) & m2.line = m1.line then
            next_m2.hit := true;
            next_m2.hit_trk := target;
          endif;
        endif;
        if !next_m2.hit then
          undefine next_m2.hit_trk;
        endif;
      endif;
    endif;

    -- table writes at the clock edge
    if action = A_ALLOC then
      trks[target].valid := true;
      trks[target].line := m2.line;
      trks[target].nomerge := false;
      trks[target].beats := 0;
      trks[target].buf := b;
      trks[target].stale := false;
      bufs[b].busy := true;
      bufs[b].refs := 1;
      bufs[b].beats := 0;
      m2_moves := true;
    endif;

    if m2_moves then
      m2 := next_m2;
      clear_stage(m1);
    endif;
    if !m1.valid & arrive < NRP then
      m1.valid := true;
      m1.slot := arrive;
      m1.dead := (kind = NLINE);
      if kind < NLINE then
        m1.line := kind;
      endif;
      m1.after_event := event_seen;
      slots[arrive].state := S_PIPE;
    endif;
  end;
endruleset;

ruleset t: trk_t do
  rule "r beat"
    trks[t].valid
  ==>
  var
    b: buf_t;
  begin
    b := trks[t].buf;
    assert bufs[b].busy "beat into a free buffer";
    trks[t].beats := trks[t].beats + 1;
    bufs[b].beats := bufs[b].beats + 1;
    if trks[t].beats = NBEAT then
      undefine trks[t];
      trks[t].valid := false;
      free_idle_bufs();
    endif;
  end;
endruleset;

rule "lane write"
  head_ready()
==>
var
  b: buf_t;
begin
  if slots[head].state = S_LIVE then
    b := slots[head].buf;
    assert bufs[b].busy & bufs[b].refs > 0 "head releases a free buffer";
    bufs[b].refs := bufs[b].refs - 1;
  endif;
  undefine slots[head];
  slots[head].state := S_FREE;
  head := (head + 1) % NRP;
  used := used - 1;
  free_idle_bufs();
end;

-- flush or fault cancellation (every line), or a store write response of one line
ruleset scope: 0..NLINE do
  rule "no-merge event"
    !event_seen & exists u: trk_t do trks[u].valid endexists
  ==>
  begin
    for u: trk_t do
      if trks[u].valid & (scope = NLINE | trks[u].line = scope) then
        trks[u].nomerge := true;
        trks[u].stale := true;
      endif;
    endfor;
    event_seen := true;
  end;
endruleset;

rule "reserve slot"
  used < NRP
==>
begin
  slots[tail].state := S_RESERVED;
  tail := (tail + 1) % NRP;
  used := used + 1;
end;

invariant "one tracker per line"
  forall t: trk_t do forall u: trk_t do
    t = u | !trks[t].valid | !trks[u].valid | trks[t].line != trks[u].line
  endforall endforall;

invariant "buffer reference count"
  forall b: buf_t do bufs[b].busy -> bufs[b].refs = refs_of(b) endforall;

invariant "live slot references a busy buffer"
  forall s: slot_t do slots[s].state = S_LIVE -> bufs[slots[s].buf].busy endforall;

invariant "tracker owns a busy buffer"
  forall t: trk_t do trks[t].valid -> bufs[trks[t].buf].busy endforall;

liveness "ring drains"
  used = 0 & !m1.valid & !m2.valid;
