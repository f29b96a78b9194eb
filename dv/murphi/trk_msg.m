-- load replay and ordering, message level

const
  NLINE: 2;
  NTRK: 3;
  NOP: 3;
  NLOAD: 2;
  NRP: 3;
  NWALK: 2;
  NBEAT: 2;
  STORE_LINE: 0;
  NEED: 1;
  READ_ERRORS: true;

  -- design switches, the checked design has all of them true
  NOMERGE_ON_STORE: true;
  NOMERGE_ON_FLUSH: true;
  NOMERGE_ON_CANCEL: true;
  SIG_ON_RELEASE: true;

type
  line_t: 0..NLINE-1;
  trk_t: 0..NTRK-1;
  op_t: 0..NOP-1;
  slot_t: 0..NRP-1;
  buf_t: 0..NRP-1;
  walk_t: 0..NWALK-1;
  beat_t: 0..NBEAT-1;
  ver_t: 0..1;
  elem_t: 0..1;
  ptr_t: 0..NRP;
  count_t: 0..NOP;
  beats_t: 0..NBEAT;
  need_t: 1..NBEAT;

  kind_t: enum { K_NONE, K_LOAD, K_STORE };
  store_t: enum { S_WAIT, S_WRITE, S_LANDED, S_ACKED, S_DONE };
  fill_t: enum { F_NONE, F_LIVE, F_FAULT, F_DEAD, F_END };
  req_t: enum { R_TLB, R_WALK, R_STORE, R_READY, R_M2 };

  op_rec: record
    kind: kind_t;
    committed: boolean;
    completed: boolean;
    trapped: boolean;
    squashed: boolean;
    cancelled: boolean;
    vstart: elem_t;
    written: array [elem_t] of boolean;
    store: store_t;
  end;

  slot_rec: record
    used: boolean;
    op: op_t;
    elem: elem_t;
    last: boolean;
    is_end: boolean;
    need: need_t;
    line: line_t;
    req: req_t;
    dead: boolean;
    fault: boolean;
    walk: walk_t;
    fill: fill_t;
    buf: buf_t;
  end;

  trk_rec: record
    valid: boolean;
    line: line_t;
    nomerge: boolean;
    buf: buf_t;
  end;

  -- memory side of one read id
  read_rec: record
    pending: boolean;
    line: line_t;
    left: beats_t;
    version: ver_t;
  end;

  buf_rec: record
    busy: boolean;
    refs: 0..NRP;
    beats: beats_t;
    version: array [beat_t] of ver_t;
    failed: array [beat_t] of boolean;
  end;

  walk_rec: record
    busy: boolean;
    page: line_t;
  end;

var
  ops: array [op_t] of op_rec;
  issued: count_t;
  loads_issued: 0..NLOAD;
  slots: array [slot_t] of slot_rec;
  head: ptr_t;
  tail: ptr_t;
  trks: array [trk_t] of trk_rec;
  reads: array [trk_t] of read_rec;
  bufs: array [buf_t] of buf_rec;
  walks: array [walk_t] of walk_rec;
  tlb: array [line_t] of boolean;
  mem: array [line_t] of ver_t;
  m2_valid: boolean;
  m2_slot: slot_t;
  flushed: boolean;
  walk_faulted: boolean;
  read_failed: boolean;
  finished: boolean;

function store_blocks(s: slot_t): boolean;
begin
  return slots[s].line = STORE_LINE
    & exists o: op_t do
        o < slots[s].op & ops[o].kind = K_STORE
        & !ops[o].squashed & !ops[o].completed
      endexists;
end;

-- version a load element must read: program order on one line
function expected_version(o: op_t; l: line_t): ver_t;
begin
  if l = STORE_LINE
     & exists p: op_t do p < o & ops[p].kind = K_STORE & !ops[p].squashed endexists then
    return 1;
  endif;
  return 0;
end;

function older_done(o: op_t): boolean;
begin
  return forall p: op_t do
    p >= o | ops[p].kind = K_NONE | ops[p].squashed
    | (ops[p].completed & !ops[p].trapped)
  endforall;
end;

function refs_of(b: buf_t): ptr_t;
var
  n: ptr_t;
begin
  n := 0;
  for s: slot_t do
    if slots[s].used & slots[s].fill = F_LIVE & slots[s].buf = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure set_nomerge();
begin
  for t: trk_t do
    if trks[t].valid then
      trks[t].nomerge := true;
    endif;
  endfor;
end;

procedure set_nomerge_line(l: line_t);
begin
  for t: trk_t do
    if trks[t].valid & trks[t].line = l then
      trks[t].nomerge := true;
    endif;
  endfor;
end;

procedure free_buf(b: buf_t);
begin
  undefine bufs[b];
  bufs[b].busy := false;
end;

procedure drop_ref(b: buf_t);
begin
  assert bufs[b].busy & bufs[b].refs > 0 "reference to a free buffer";
  bufs[b].refs := bufs[b].refs - 1;
  if bufs[b].refs = 0 & bufs[b].beats = NBEAT then
    free_buf(b);
  endif;
end;

-- requests not yet at m2 turn into dead fills
procedure kill_requests(o: op_t; all_stages: boolean);
begin
  for s: slot_t do
    if slots[s].used & slots[s].op = o & slots[s].fill = F_NONE then
      if slots[s].req = R_WALK | slots[s].req = R_STORE then
        slots[s].dead := true;
        slots[s].req := R_READY;
        undefine slots[s].walk;
      elsif slots[s].req = R_TLB | all_stages then
        slots[s].dead := true;
      endif;
    endif;
  endfor;
end;

procedure fill(s: slot_t; f: fill_t);
begin
  assert slots[s].used "fill of a slot never reserved";
  assert slots[s].fill = F_NONE "slot filled twice";
  slots[s].fill := f;
  slots[s].req := R_M2;
  m2_valid := false;
  undefine m2_slot;
end;

function m2_can_move(s: slot_t): boolean;
begin
  if slots[s].dead | slots[s].fault | slots[s].is_end then
    return true;
  endif;
  for u: trk_t do
    if trks[u].valid & trks[u].line = slots[s].line then
      return !trks[u].nomerge;
    endif;
  endfor;
  return exists u: trk_t do !trks[u].valid endexists;
end;

-- merge, allocate or hold
procedure m2_step(s: slot_t);
var
  t: trk_t;
  b: buf_t;
  found: boolean;
begin
  if slots[s].dead then
    fill(s, F_DEAD);
    return;
  endif;
  if slots[s].fault then
    fill(s, F_FAULT);
    return;
  endif;
  if slots[s].is_end then
    fill(s, F_END);
    return;
  endif;

  found := false;
  for u: trk_t do
    if !found & trks[u].valid & trks[u].line = slots[s].line then
      t := u;
      found := true;
    endif;
  endfor;
  if found then
    if trks[t].nomerge then
      return;
    endif;
    b := trks[t].buf;
    bufs[b].refs := bufs[b].refs + 1;
    fill(s, F_LIVE);
    slots[s].buf := b;
    return;
  endif;

  for u: trk_t do
    if !found & !trks[u].valid then
      t := u;
      found := true;
    endif;
  endfor;
  if !found then
    return;
  endif;

  found := false;
  for c: buf_t do
    if !found & !bufs[c].busy then
      b := c;
      found := true;
    endif;
  endfor;
  assert found "no free line buffer for a free tracker";
  assert refs_of(b) = 0 "buffer reused while a slot references it";

  trks[t].valid := true;
  trks[t].line := slots[s].line;
  trks[t].nomerge := false;
  trks[t].buf := b;
  bufs[b].busy := true;
  bufs[b].refs := 1;
  bufs[b].beats := 0;
  assert !reads[t].pending "read id reused before its last beat";
  reads[t].pending := true;
  reads[t].line := slots[s].line;
  reads[t].left := NBEAT;
  reads[t].version := mem[slots[s].line];
  fill(s, F_LIVE);
  slots[s].buf := b;
end;

procedure consume();
begin
  undefine slots[head];
  slots[head].used := false;
  head := head + 1;
end;

procedure head_fault(o: op_t; k: elem_t);
begin
  assert forall e: elem_t do e < k | !ops[o].written[e] endforall
    "element at or above the fault written";
  ops[o].trapped := true;
  ops[o].completed := true;
  ops[o].vstart := k;
  ops[o].cancelled := true;
  kill_requests(o, false);
  if NOMERGE_ON_CANCEL then
    set_nomerge();
  endif;
end;

startstate
begin
  for o: op_t do
    undefine ops[o];
    ops[o].kind := K_NONE;
  endfor;
  issued := 0;
  loads_issued := 0;
  for s: slot_t do
    undefine slots[s];
    slots[s].used := false;
  endfor;
  head := 0;
  tail := 0;
  for t: trk_t do
    undefine trks[t];
    trks[t].valid := false;
    undefine reads[t];
    reads[t].pending := false;
  endfor;
  for b: buf_t do
    free_buf(b);
  endfor;
  for w: walk_t do
    undefine walks[w];
    walks[w].busy := false;
  endfor;
  for l: line_t do
    tlb[l] := false;
    mem[l] := 0;
  endfor;
  m2_valid := false;
  undefine m2_slot;
  flushed := false;
  walk_faulted := false;
  read_failed := false;
  finished := false;
end;

procedure reserve(o: op_t; e: elem_t; l: line_t; last: boolean; is_end: boolean);
begin
  slots[tail].used := true;
  slots[tail].op := o;
  slots[tail].elem := e;
  slots[tail].last := last;
  slots[tail].is_end := is_end;
  slots[tail].need := NEED;
  slots[tail].dead := false;
  slots[tail].fault := false;
  slots[tail].fill := F_NONE;
  if is_end then
    slots[tail].req := R_READY;
  else
    slots[tail].line := l;
    slots[tail].req := R_TLB;
  endif;
  tail := tail + 1;
end;

procedure new_op(k: kind_t);
begin
  ops[issued].kind := k;
  ops[issued].committed := false;
  ops[issued].completed := false;
  ops[issued].trapped := false;
  ops[issued].squashed := false;
  ops[issued].cancelled := false;
  for e: elem_t do
    ops[issued].written[e] := false;
  endfor;
  issued := issued + 1;
end;

-- issue and load generation; a load's line requests are generated in one step,
-- in age order, so its slots are contiguous

ruleset n: 0..2; l0: line_t; l1: line_t do
  rule "issue load"
    issued < NOP & loads_issued < NLOAD
    & (n = 2 | l1 = 0) & (n >= 1 | l0 = 0)
    & tail + (n = 2 ? 2 : 1) <= NRP
  ==>
  begin
    if n = 0 then
      reserve(issued, 0, 0, true, true);
    else
      reserve(issued, 0, l0, n = 1, false);
      if n = 2 then
        reserve(issued, 1, l1, true, false);
      endif;
    endif;
    loads_issued := loads_issued + 1;
    new_op(K_LOAD);
  end;
endruleset;

rule "issue store"
  issued < NOP & !exists p: op_t do ops[p].kind = K_STORE endexists
==>
begin
  ops[issued].store := S_WAIT;
  new_op(K_STORE);
end;

ruleset o: op_t do
  rule "commit store"
    ops[o].kind = K_STORE & !ops[o].committed & !ops[o].squashed & older_done(o)
  ==>
  begin
    ops[o].committed := true;
    ops[o].store := S_WRITE;
  end;
endruleset;

ruleset f: op_t do
  rule "flush"
    ops[f].kind != K_NONE & (!flushed | ops[f].trapped) & !ops[f].squashed
    & exists o: op_t do o > f & ops[o].kind != K_NONE & !ops[o].squashed endexists
    & forall o: op_t do o <= f | ops[o].kind = K_NONE | !ops[o].committed endforall
  ==>
  begin
    flushed := true;
    for o: op_t do
      if o > f & ops[o].kind != K_NONE & !ops[o].squashed then
        ops[o].squashed := true;
        if ops[o].kind = K_LOAD then
          kill_requests(o, true);
        endif;
      endif;
    endfor;
    if NOMERGE_ON_FLUSH then
      set_nomerge();
    endif;
  end;
endruleset;

-- translation

ruleset s: slot_t do
  rule "translate"
    slots[s].used & slots[s].fill = F_NONE & slots[s].req = R_TLB
  ==>
  var
    found: boolean;
  begin
    if slots[s].dead then
      slots[s].req := R_READY;
    elsif tlb[slots[s].line] then
      if store_blocks(s) then
        slots[s].req := R_STORE;
      else
        slots[s].req := R_READY;
      endif;
    else
      found := false;
      for w: walk_t do
        if !found & walks[w].busy & walks[w].page = slots[s].line then
          slots[s].walk := w;
          found := true;
        endif;
      endfor;
      for w: walk_t do
        if !found & !walks[w].busy then
          walks[w].busy := true;
          walks[w].page := slots[s].line;
          slots[s].walk := w;
          found := true;
        endif;
      endfor;
      assert found "walk slots exhausted";
      slots[s].req := R_WALK;
    endif;
  end;
endruleset;

ruleset w: walk_t; ok: boolean do
  rule "walk response"
    walks[w].busy & (ok | !walk_faulted)
  ==>
  begin
    if !ok then
      walk_faulted := true;
    endif;
    if ok then
      tlb[walks[w].page] := true;
    endif;
    for s: slot_t do
      if slots[s].used & slots[s].fill = F_NONE & slots[s].req = R_WALK
         & slots[s].walk = w then
        undefine slots[s].walk;
        if !ok then
          slots[s].fault := true;
          slots[s].req := R_READY;
        elsif SIG_ON_RELEASE & store_blocks(s) then
          slots[s].req := R_STORE;
        else
          slots[s].req := R_READY;
        endif;
      endif;
    endfor;
    undefine walks[w];
    walks[w].busy := false;
  end;
endruleset;

-- match and fill

ruleset s: slot_t do
  rule "enter m2"
    !m2_valid & slots[s].used & slots[s].fill = F_NONE & slots[s].req = R_READY
  ==>
  begin
    m2_valid := true;
    m2_slot := s;
    slots[s].req := R_M2;
    m2_step(s);
  end;
endruleset;

rule "m2 retry"
  m2_valid & m2_can_move(m2_slot)
==>
begin
  m2_step(m2_slot);
end;

-- axi read data, any order across ids

ruleset t: trk_t; v: ver_t; e: boolean do
  rule "read beat"
    reads[t].pending
    & (reads[t].left > NBEAT - NEED
       -> ((!e | (READ_ERRORS & !read_failed & reads[t].left = NBEAT))
           & (v = reads[t].version | v = mem[reads[t].line])))
    & (reads[t].left <= NBEAT - NEED -> (!e & v = 0))
  ==>
  var
    b: buf_t;
  begin
    assert trks[t].valid "read beat for an idle tracker";
    assert trks[t].line = reads[t].line "read beat for another line";
    b := trks[t].buf;
    assert bufs[b].busy & bufs[b].beats < NBEAT "beat into a free or full buffer";
    if reads[t].left > NBEAT - NEED then
      bufs[b].version[bufs[b].beats] := v;
      bufs[b].failed[bufs[b].beats] := e;
      if e then
        read_failed := true;
      endif;
    endif;
    bufs[b].beats := bufs[b].beats + 1;
    reads[t].left := reads[t].left - 1;
    if reads[t].left = NBEAT - NEED then
      undefine reads[t].version;
    endif;
    if reads[t].left = 0 then
      undefine reads[t];
      reads[t].pending := false;
      undefine trks[t];
      trks[t].valid := false;
      if bufs[b].refs = 0 then
        free_buf(b);
      endif;
    endif;
  end;
endruleset;

-- store drain

ruleset o: op_t do
  rule "store write lands"
    ops[o].kind = K_STORE & ops[o].store = S_WRITE
  ==>
  begin
    mem[STORE_LINE] := 1;
    ops[o].store := S_LANDED;
  end;

  -- the write response marks the trackers of the written line only; the op
  -- completes in a later step, which releases the loads parked behind it
  rule "store response"
    ops[o].kind = K_STORE & ops[o].store = S_LANDED
  ==>
  begin
    ops[o].store := S_ACKED;
    if NOMERGE_ON_STORE then
      set_nomerge_line(STORE_LINE);
    endif;
  end;

  rule "store completion"
    ops[o].kind = K_STORE & ops[o].store = S_ACKED
  ==>
  begin
    ops[o].store := S_DONE;
    ops[o].completed := true;
    for s: slot_t do
      if slots[s].used & slots[s].fill = F_NONE & slots[s].req = R_STORE
         & !store_blocks(s) then
        slots[s].req := R_READY;
      endif;
    endfor;
  end;
endruleset;

-- write-back head

rule "head drain"
  head < tail & slots[head].fill != F_NONE
  & (ops[slots[head].op].squashed | ops[slots[head].op].cancelled)
==>
begin
  if slots[head].fill = F_LIVE then
    drop_ref(slots[head].buf);
  endif;
  consume();
end;

rule "head fault"
  head < tail & slots[head].fill = F_FAULT
  & !ops[slots[head].op].squashed & !ops[slots[head].op].cancelled
==>
begin
  head_fault(slots[head].op, slots[head].elem);
  consume();
end;

rule "head end"
  head < tail & slots[head].fill = F_END
  & !ops[slots[head].op].squashed & !ops[slots[head].op].cancelled
==>
begin
  ops[slots[head].op].completed := true;
  consume();
end;

rule "head unexpected dead fill"
  head < tail & slots[head].fill = F_DEAD
  & !ops[slots[head].op].squashed & !ops[slots[head].op].cancelled
==>
begin
  error "dead fill at the head of a live op";
end;

rule "head write"
  head < tail & slots[head].fill = F_LIVE
  & !ops[slots[head].op].squashed & !ops[slots[head].op].cancelled
  & bufs[slots[head].buf].beats >= slots[head].need
==>
var
  o: op_t;
  b: buf_t;
  bad: boolean;
begin
  o := slots[head].op;
  b := slots[head].buf;
  bad := false;
  for i: beat_t do
    if i < slots[head].need & bufs[b].failed[i] then
      bad := true;
    endif;
  endfor;
  if bad then
    head_fault(o, slots[head].elem);
  else
    assert !ops[o].trapped "element written after a fault";
    for i: beat_t do
      if i < slots[head].need then
        assert bufs[b].version[i] = expected_version(o, slots[head].line)
          "stale or future data written";
      endif;
    endfor;
    ops[o].written[slots[head].elem] := true;
    if slots[head].last then
      ops[o].completed := true;
    endif;
  endif;
  drop_ref(b);
  consume();
end;

-- properties

invariant "one tracker per line"
  forall t: trk_t do forall u: trk_t do
    t = u | !trks[t].valid | !trks[u].valid | trks[t].line != trks[u].line
  endforall endforall;

invariant "tracker and read id agree"
  forall t: trk_t do trks[t].valid = reads[t].pending endforall;

invariant "buffer reference count"
  forall b: buf_t do bufs[b].busy -> bufs[b].refs = refs_of(b) endforall;

invariant "nothing written at or above a fault"
  forall o: op_t do
    (ops[o].kind = K_LOAD & ops[o].trapped) ->
      forall e: elem_t do e < ops[o].vstart | !ops[o].written[e] endforall
  endforall;

-- progress: every rule but the one below advances a bounded count, so a state
-- that cannot finish leads to a state with no enabled rule, which the verifier
-- reports as a deadlock
function all_done(): boolean;
begin
  return head = tail & !m2_valid
    & forall o: op_t do
        ops[o].kind = K_NONE | ops[o].completed | ops[o].squashed
      endforall;
end;

rule "all ops finished"
  all_done()
==>
begin
  finished := !finished;
end;
