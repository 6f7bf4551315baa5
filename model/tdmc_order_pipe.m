-- ============================================================================
-- tdmc_order_pipe.m : admission and hazard pipeline, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_ENTRIES : 4;
  NUM_LINES   : 2;

  -- Schemes checked (see scheme_t)
  CHECK_INDEX_AT_GRANT   : true;
  CHECK_INDEX_AT_INSERT  : true;

  -- Rules under check. A false value selects the rejected alternative. The
  -- compare is A1 with the index chosen at the grant and A2 with the index
  -- chosen at the insert, where no carry stage exists.
  COMPARE_APPLIES_RETIRE : true;
  CARRY_APPLIES_RETIRE   : true;
  INSERT_APPLIES_RETIRE  : true;
  STAGES_SEE_RETIRE_1    : true;
  COMPARE_PIPELINE       : true;
  INSERT_SEES_COMPARE    : true;
  NO_SAME_CYCLE_REUSE    : true;
  DROP_CLEARS_NOTHING    : true;

-- ============================================================================
-- Types
-- ============================================================================
type
  entry_t     : scalarset(NUM_ENTRIES);
  line_t      : scalarset(NUM_LINES);
  stage_t     : 1..3;

  -- Where the entry index is chosen: at the grant, so that a younger
  -- request can name a request still in the pipeline (architecture), or at
  -- the insert, with a link to the request inserted in the cycle before
  -- (hazard unit as built). The reset rule starts either scheme.
  scheme_t    : enum { SCHEME_GRANT, SCHEME_LINK };

  -- HELD: index handed out at the grant, request still in the pipeline
  ent_state_t : enum { ENT_FREE, ENT_HELD, ENT_VALID };
  cas_t       : enum { CAS_FIRST, CAS_FINAL };

  ent_rec     : record
    state   : ent_state_t;
    line    : line_t;
    tail    : boolean;
    waits   : boolean;
    pred    : entry_t;
    started : boolean;
    older   : array [entry_t] of boolean;
  end;

  stage_rec   : record
    valid : boolean;
    drop  : boolean;
    idx   : entry_t;
    line  : line_t;
    tail  : boolean;
    waits : boolean;
    pred  : entry_t;
    link  : boolean;
    match : array [entry_t] of boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================
-- ent[e].line is a ghost copy while the entry is HELD, and older is the
-- ghost admission order (older[j] set when j was admitted before e).
var
  scheme   : scheme_t;
  ent      : array [entry_t] of ent_rec;
  pipe     : array [stage_t] of stage_rec;
  last_idx : entry_t;

-- ============================================================================
-- Reset
-- ============================================================================
procedure ClearEntry(e: entry_t);
begin
  undefine ent[e];
  ent[e].state := ENT_FREE;
  for j: entry_t do
    ent[e].older[j] := false;
  endfor;
end;

procedure ClearStage(s: stage_t);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

ruleset sc: scheme_t do
  startstate "reset"
  begin
    scheme := sc;
    if sc = SCHEME_GRANT & !CHECK_INDEX_AT_GRANT then
      scheme := SCHEME_LINK;
    elsif sc = SCHEME_LINK & !CHECK_INDEX_AT_INSERT then
      scheme := SCHEME_GRANT;
    endif;
    for e: entry_t do
      ClearEntry(e);
    endfor;
    for s: stage_t do
      ClearStage(s);
    endfor;
    undefine last_idx;
  end;
end;

-- ============================================================================
-- One clock cycle, index chosen at the grant
-- ============================================================================
-- grant: a line request enters A1 with index gk for line gl; drop marks a
--        request that leaves without an entry (DECERR, offline rank),
--        known in A1
-- cas:   one CAS, the first of an RMW or scrub, or a final CAS (retire[0])
-- cancel: retire[1], an entry that ends without a CAS
-- Every stage and entry reads the registered state of the cycle (old_ent,
-- old_pipe) and the two final events of the same cycle.
procedure CycleGrant(grant: boolean; drop: boolean; gl: line_t; gk: entry_t;
                cas: boolean; kind: cas_t; ce: entry_t;
                cancel: boolean; re: entry_t);
var
  old_ent  : array [entry_t] of ent_rec;
  old_pipe : array [stage_t] of stage_rec;
  retire   : array [entry_t] of boolean;
  seen     : array [entry_t] of boolean;
  hit_2    : boolean;
  hit_3    : boolean;
  hit_ent  : array [entry_t] of boolean;
  hits     : 0..NUM_ENTRIES + 2;
  chains   : boolean;
  k        : entry_t;
begin
  old_ent := ent;
  old_pipe := pipe;

  -- Final events of the cycle. The admission stages see retire[1] only
  -- when STAGES_SEE_RETIRE_1 holds; queue entries always see both.
  for j: entry_t do
    retire[j] := (cas & kind = CAS_FINAL & ce = j) | (cancel & re = j);
    seen[j] := (cas & kind = CAS_FINAL & ce = j) |
               (cancel & re = j & STAGES_SEE_RETIRE_1);
  endfor;

  -- Scheduler checks
  if cas & cancel then
    assert ce != re "one entry with two final events in a cycle";
  endif;
  if cas then
    assert old_ent[ce].state = ENT_VALID & !old_ent[ce].waits
      "CAS of an entry that is not eligible";
    for j: entry_t do
      if old_ent[j].state != ENT_FREE & j != ce then
        assert !(old_ent[j].line = old_ent[ce].line & old_ent[ce].older[j])
          "line accessed out of admission order";
      endif;
    endfor;
  endif;
  if cancel then
    assert old_ent[re].state = ENT_VALID & old_ent[re].started
      "cancel of an entry without a first CAS";
  endif;

  -- A1: compare against tail entries and the later stages
  hit_2 := false;
  hit_3 := false;
  hits := 0;
  for j: entry_t do
    hit_ent[j] := false;
  endfor;
  if old_pipe[1].valid then
    if COMPARE_PIPELINE then
      hit_2 := old_pipe[2].valid & old_pipe[2].tail &
               old_pipe[2].line = old_pipe[1].line;
      hit_3 := old_pipe[3].valid & old_pipe[3].tail &
               old_pipe[3].line = old_pipe[1].line;
    endif;
    if hit_2 then
      hits := hits + 1;
    endif;
    if hit_3 then
      hits := hits + 1;
    endif;
    for j: entry_t do
      if old_ent[j].state = ENT_VALID & old_ent[j].tail then
        hit_ent[j] := old_ent[j].line = old_pipe[1].line;
        if hit_ent[j] then
          hits := hits + 1;
        endif;
      endif;
    endfor;
    assert hits <= 1 "two tails match one request";

    -- A dropped request takes no part in the chain
    chains := !old_pipe[1].drop | !DROP_CLEARS_NOTHING;
    if !chains then
      hit_2 := false;
      hit_3 := false;
      for j: entry_t do
        hit_ent[j] := false;
      endfor;
    endif;
  endif;

  -- Queue entries: final events free, broadcasts release, tails move
  for j: entry_t do
    if old_ent[j].state = ENT_VALID then
      if retire[j] then
        ClearEntry(j);
        for x: entry_t do
          ent[x].older[j] := false;
        endfor;
      else
        if old_ent[j].waits then
          if retire[old_ent[j].pred] then
            ent[j].waits := false;
            undefine ent[j].pred;
          endif;
        endif;
        if hit_ent[j] then
          ent[j].tail := false;
        endif;
        if cas & kind = CAS_FIRST & ce = j then
          ent[j].started := true;
        endif;
      endif;
    endif;
  endfor;

  -- A3: insert into the held index
  if old_pipe[3].valid then
    k := old_pipe[3].idx;
    assert old_ent[k].state = ENT_HELD "insert into an index not held";
    assert !retire[k] "insert and final event name one index";
    ent[k].state := ENT_VALID;
    ent[k].tail := old_pipe[3].tail & !(hit_3 & INSERT_SEES_COMPARE);
    ent[k].waits := old_pipe[3].waits;
    if old_pipe[3].waits then
      ent[k].pred := old_pipe[3].pred;
      if INSERT_APPLIES_RETIRE & seen[old_pipe[3].pred] then
        ent[k].waits := false;
        undefine ent[k].pred;
      endif;
    endif;
    ent[k].started := false;
  endif;

  -- A2 to A3: carry the predecessor
  ClearStage(3);
  if old_pipe[2].valid then
    pipe[3] := old_pipe[2];
    pipe[3].tail := old_pipe[2].tail & !hit_2;
    if old_pipe[2].waits then
      if CARRY_APPLIES_RETIRE & seen[old_pipe[2].pred] then
        pipe[3].waits := false;
        undefine pipe[3].pred;
      endif;
    endif;
  endif;

  -- A1 to A2: the request becomes its line's tail, or leaves and frees
  -- its index at the end of the cycle
  ClearStage(2);
  if old_pipe[1].valid & old_pipe[1].drop then
    ClearEntry(old_pipe[1].idx);
    for x: entry_t do
      ent[x].older[old_pipe[1].idx] := false;
    endfor;
  elsif old_pipe[1].valid then
    pipe[2] := old_pipe[1];
    pipe[2].tail := true;
    pipe[2].waits := false;
    if hit_2 then
      pipe[2].waits := true;
      pipe[2].pred := old_pipe[2].idx;
    elsif hit_3 then
      pipe[2].waits := true;
      pipe[2].pred := old_pipe[3].idx;
    else
      for j: entry_t do
        if hit_ent[j] then
          pipe[2].waits := !(COMPARE_APPLIES_RETIRE & seen[j]);
          if pipe[2].waits then
            pipe[2].pred := j;
          endif;
        endif;
      endfor;
    endif;
  endif;

  -- Grant: hand out an index that was free at the start of the cycle
  ClearStage(1);
  if grant then
    if NO_SAME_CYCLE_REUSE then
      assert old_ent[gk].state = ENT_FREE "grant of a busy index";
    else
      assert ent[gk].state = ENT_FREE "grant of a busy index";
    endif;
    ent[gk].state := ENT_HELD;
    ent[gk].line := gl;
    for j: entry_t do
      ent[gk].older[j] := ent[j].state != ENT_FREE & j != gk;
    endfor;
    pipe[1].valid := true;
    pipe[1].drop := drop;
    pipe[1].idx := gk;
    pipe[1].line := gl;
  endif;
end;

-- ============================================================================
-- One clock cycle, index chosen at the insert
-- ============================================================================
-- A1 maps, A2 drops and compares, A3 inserts into index ik. A2 compares with
-- the tail entries and with the request in A3. A match on A3 is a link,
-- resolved at the insert to the index of the previous cycle's insert. The
-- insert clears its predecessor's tail bit.
procedure CycleLink(grant: boolean; drop: boolean; gl: line_t; ik: entry_t;
                    cas: boolean; kind: cas_t; ce: entry_t;
                    cancel: boolean; re: entry_t);
var
  old_ent  : array [entry_t] of ent_rec;
  old_pipe : array [stage_t] of stage_rec;
  retire   : array [entry_t] of boolean;
  seen     : array [entry_t] of boolean;
  live     : array [entry_t] of boolean;
  hits     : 0..NUM_ENTRIES + 1;
  k        : entry_t;
begin
  old_ent := ent;
  old_pipe := pipe;

  for j: entry_t do
    retire[j] := (cas & kind = CAS_FINAL & ce = j) | (cancel & re = j);
    seen[j] := (cas & kind = CAS_FINAL & ce = j) |
               (cancel & re = j & STAGES_SEE_RETIRE_1);
  endfor;

  -- Scheduler checks
  if cas & cancel then
    assert ce != re "one entry with two final events in a cycle";
  endif;
  if cas then
    assert old_ent[ce].state = ENT_VALID & !old_ent[ce].waits
      "CAS of an entry that is not eligible";
    for j: entry_t do
      if old_ent[j].state != ENT_FREE & j != ce then
        assert !(old_ent[j].line = old_ent[ce].line & old_ent[ce].older[j])
          "line accessed out of admission order";
      endif;
    endfor;
  endif;
  if cancel then
    assert old_ent[re].state = ENT_VALID & old_ent[re].started
      "cancel of an entry without a first CAS";
  endif;

  -- Queue entries: final events free, broadcasts release
  for j: entry_t do
    if old_ent[j].state = ENT_VALID then
      if retire[j] then
        ClearEntry(j);
        for x: entry_t do
          ent[x].older[j] := false;
        endfor;
      else
        if old_ent[j].waits then
          if retire[old_ent[j].pred] then
            ent[j].waits := false;
            undefine ent[j].pred;
          endif;
        endif;
        if cas & kind = CAS_FIRST & ce = j then
          ent[j].started := true;
        endif;
      endif;
    endif;
  endfor;

  -- A3: insert into a free index, resolve the link or the match
  if !old_pipe[3].valid then
    undefine last_idx;
  else
    k := ik;
    if NO_SAME_CYCLE_REUSE then
      assert old_ent[k].state = ENT_FREE "insert into a busy index";
    else
      assert ent[k].state = ENT_FREE "insert into a busy index";
    endif;
    ent[k].state := ENT_VALID;
    ent[k].line := old_pipe[3].line;
    ent[k].tail := true;
    ent[k].waits := false;
    ent[k].started := false;
    if old_pipe[3].link then
      ent[k].waits := !(INSERT_APPLIES_RETIRE & seen[last_idx]);
      if ent[k].waits then
        ent[k].pred := last_idx;
      endif;
    else
      hits := 0;
      for j: entry_t do
        live[j] := old_pipe[3].match[j] &
                   !(INSERT_APPLIES_RETIRE & seen[j]);
        if live[j] then
          hits := hits + 1;
          ent[k].waits := true;
          ent[k].pred := j;
        endif;
      endfor;
      assert hits <= 1 "two tails match one request";
    endif;
    if ent[k].waits then
      if ent[ent[k].pred].state = ENT_VALID then
        ent[ent[k].pred].tail := false;
      endif;
    endif;
    for j: entry_t do
      ent[k].older[j] := ent[j].state = ENT_VALID & j != k;
    endfor;
    last_idx := k;
  endif;

  -- A2: compare, unless the request is dropped
  ClearStage(3);
  if old_pipe[2].valid & !old_pipe[2].drop then
    pipe[3].valid := true;
    pipe[3].line := old_pipe[2].line;
    pipe[3].link := COMPARE_PIPELINE & old_pipe[3].valid &
                    old_pipe[3].line = old_pipe[2].line;
    for j: entry_t do
      pipe[3].match[j] := false;
      if old_ent[j].state = ENT_VALID & old_ent[j].tail then
        pipe[3].match[j] := old_ent[j].line = old_pipe[2].line &
                            !(COMPARE_APPLIES_RETIRE & seen[j]);
      endif;
    endfor;
  endif;

  -- A1 to A2, and the grant
  ClearStage(2);
  if old_pipe[1].valid then
    pipe[2].valid := true;
    pipe[2].drop := old_pipe[1].drop;
    pipe[2].line := old_pipe[1].line;
  endif;
  ClearStage(1);
  if grant then
    pipe[1].valid := true;
    pipe[1].drop := drop;
    pipe[1].line := gl;
  endif;
end;

procedure Cycle(grant: boolean; drop: boolean; gl: line_t; gk: entry_t;
                ik: entry_t; cas: boolean; kind: cas_t; ce: entry_t;
                cancel: boolean; re: entry_t);
begin
  if scheme = SCHEME_GRANT then
    CycleGrant(grant, drop, gl, gk, cas, kind, ce, cancel, re);
  else
    CycleLink(grant, drop, gl, ik, cas, kind, ce, cancel, re);
  endif;
end;

-- ============================================================================
-- Cycle rules
-- ============================================================================
-- Eligibility from the registered state. A grant needs an index that is
-- free (or, with same-cycle reuse, retiring), or with the index chosen at
-- the insert, more free entries than requests in the pipeline. A CAS needs
-- an entry that waits on nobody, a cancel an entry whose first CAS has
-- issued. An unused index argument must equal a used one, so that no cycle
-- is explored twice.
function InPipe(): 0..3;
var n: 0..3;
begin
  n := 0;
  for s: stage_t do
    if pipe[s].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function NumFree(): 0..NUM_ENTRIES;
var n: 0..NUM_ENTRIES;
begin
  n := 0;
  for e: entry_t do
    if ent[e].state = ENT_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function CanGrant(gk: entry_t; cas: boolean; kind: cas_t; ce: entry_t;
                  cancel: boolean; re: entry_t): boolean;
begin
  if scheme = SCHEME_LINK then
    return NumFree() > InPipe();
  endif;
  if ent[gk].state = ENT_FREE then
    return true;
  endif;
  if NO_SAME_CYCLE_REUSE then
    return false;
  endif;
  return (cas & kind = CAS_FINAL & ce = gk) | (cancel & re = gk);
end;

-- ik is the insert index with the index chosen at the insert
function CanInsert(ik: entry_t; other: entry_t; cas: boolean; kind: cas_t;
                   ce: entry_t; cancel: boolean; re: entry_t): boolean;
begin
  if scheme = SCHEME_LINK & pipe[3].valid then
    if ent[ik].state = ENT_FREE then
      return true;
    endif;
    if NO_SAME_CYCLE_REUSE then
      return false;
    endif;
    return (cas & kind = CAS_FINAL & ce = ik) | (cancel & re = ik);
  endif;
  return ik = other;
end;

function CanCas(kind: cas_t; ce: entry_t): boolean;
begin
  return ent[ce].state = ENT_VALID & !ent[ce].waits &
         (kind = CAS_FINAL | !ent[ce].started);
end;

function CanCancel(re: entry_t): boolean;
begin
  return ent[re].state = ENT_VALID & ent[re].started;
end;

ruleset ik: entry_t do
  rule "idle"
    scheme = SCHEME_GRANT | !pipe[3].valid | ent[ik].state = ENT_FREE
  ==>
  var l: line_t;
  begin
    -- Any line serves as the unused argument
    for m: line_t do
      l := m;
    endfor;
    Cycle(false, false, l, ik, ik, false, CAS_FINAL, ik, false, ik);
  end;
end;

ruleset drop: boolean; gl: line_t; gk: entry_t; ik: entry_t do
  rule "grant"
    CanGrant(gk, false, CAS_FINAL, gk, false, gk) &
    CanInsert(ik, gk, false, CAS_FINAL, gk, false, gk) &
    (scheme = SCHEME_GRANT | gk = ik)
  ==>
  begin
    Cycle(true, drop, gl, gk, ik, false, CAS_FINAL, gk, false, gk);
  end;
end;

ruleset kind: cas_t; ce: entry_t; ik: entry_t do
  rule "CAS"
    CanCas(kind, ce) & CanInsert(ik, ce, true, kind, ce, false, ce)
  ==>
  begin
    Cycle(false, false, ent[ce].line, ce, ik, true, kind, ce, false, ce);
  end;
end;

ruleset re: entry_t; ik: entry_t do
  rule "cancel"
    CanCancel(re) & CanInsert(ik, re, false, CAS_FINAL, re, true, re)
  ==>
  begin
    Cycle(false, false, ent[re].line, re, ik, false, CAS_FINAL, re, true, re);
  end;
end;

ruleset drop: boolean; gl: line_t; gk: entry_t; kind: cas_t; ce: entry_t;
        ik: entry_t do
  rule "grant and CAS"
    CanCas(kind, ce) & CanGrant(gk, true, kind, ce, false, ce) &
    CanInsert(ik, gk, true, kind, ce, false, ce) &
    (scheme = SCHEME_GRANT | gk = ik)
  ==>
  begin
    Cycle(true, drop, gl, gk, ik, true, kind, ce, false, ce);
  end;
end;

ruleset drop: boolean; gl: line_t; gk: entry_t; re: entry_t; ik: entry_t do
  rule "grant and cancel"
    CanCancel(re) & CanGrant(gk, false, CAS_FINAL, re, true, re) &
    CanInsert(ik, gk, false, CAS_FINAL, re, true, re) &
    (scheme = SCHEME_GRANT | gk = ik)
  ==>
  begin
    Cycle(true, drop, gl, gk, ik, false, CAS_FINAL, re, true, re);
  end;
end;

ruleset kind: cas_t; ce: entry_t; re: entry_t; ik: entry_t do
  rule "CAS and cancel"
    CanCas(kind, ce) & CanCancel(re) & ce != re &
    CanInsert(ik, ce, true, kind, ce, true, re)
  ==>
  begin
    Cycle(false, false, ent[ce].line, ce, ik, true, kind, ce, true, re);
  end;
end;

ruleset drop: boolean; gl: line_t; gk: entry_t; kind: cas_t; ce: entry_t;
        re: entry_t; ik: entry_t do
  rule "grant, CAS and cancel"
    CanCas(kind, ce) & CanCancel(re) & ce != re &
    CanGrant(gk, true, kind, ce, true, re) &
    CanInsert(ik, gk, true, kind, ce, true, re) &
    (scheme = SCHEME_GRANT | gk = ik)
  ==>
  begin
    Cycle(true, drop, gl, gk, ik, true, kind, ce, true, re);
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================
-- A request has been compared once it has left A1. Requests in the
-- pipeline have no index when the index is chosen at the insert.
function Compared(e: entry_t): boolean;
begin
  return ent[e].state = ENT_VALID |
         (scheme = SCHEME_GRANT &
          exists s: stage_t do
            s != 1 & pipe[s].valid & pipe[s].idx = e
          endexists);
end;

function IsTail(e: entry_t): boolean;
begin
  return (ent[e].state = ENT_VALID & ent[e].tail) |
         (scheme = SCHEME_GRANT &
          exists s: stage_t do
            s != 1 & pipe[s].valid & pipe[s].idx = e & pipe[s].tail
          endexists);
end;

invariant "no index owned twice"
  scheme = SCHEME_GRANT ->
  forall s: stage_t do
    pipe[s].valid ->
      (ent[pipe[s].idx].state = ENT_HELD &
       forall t: stage_t do
         (t != s & pipe[t].valid) -> pipe[t].idx != pipe[s].idx
       endforall)
  endforall &
  forall e: entry_t do
    ent[e].state = ENT_HELD ->
      exists s: stage_t do pipe[s].valid & pipe[s].idx = e endexists
  endforall;

invariant "entry waits only on an older valid entry of its line"
  forall e: entry_t do
    (ent[e].state = ENT_VALID & ent[e].waits) ->
      (ent[ent[e].pred].state = ENT_VALID &
       ent[e].older[ent[e].pred] &
       ent[ent[e].pred].line = ent[e].line)
  endforall;

invariant "stage waits only on an older request of its line"
  scheme = SCHEME_GRANT ->
  forall s: stage_t do
    (s != 1 & pipe[s].valid & pipe[s].waits) ->
      (ent[pipe[s].pred].state != ENT_FREE &
       ent[pipe[s].idx].older[pipe[s].pred] &
       ent[pipe[s].pred].line = pipe[s].line)
  endforall;

invariant "tail is the youngest compared request of its line"
  forall e: entry_t do
    forall f: entry_t do
      (e != f & IsTail(e) & Compared(f) & ent[f].line = ent[e].line) ->
        (ent[e].older[f] & !IsTail(f))
    endforall
  endforall;

invariant "queued work has an entry that waits on nobody"
  (exists e: entry_t do ent[e].state = ENT_VALID endexists) ->
  (exists e: entry_t do ent[e].state = ENT_VALID & !ent[e].waits endexists);
