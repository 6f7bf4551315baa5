-- ============================================================================
-- tdmc_order_msg.m : ordering protocol between units, message level
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_PORTS    : 2;
  NUM_LINES    : 1;
  NUM_ENTRIES  : 3;
  NUM_SLOTS    : 2;
  NUM_WR_IDS   : 1;
  TXN_BUDGET   : 3;
  MAX_IN_FLIGHT: 2;
  SCRUB_BUDGET : 1;
  FAULT_BUDGET : 1;

  -- Rules under check. A false value selects the rejected alternative.
  CANCEL_IS_FINAL       : true;
  SCRUB_FINAL_AT_RESULT : true;
  EXCL_SET_AT_ADMIT     : true;
  SNOOP_PARTIAL         : true;

-- ============================================================================
-- Types
-- ============================================================================
type
  port_t      : scalarset(NUM_PORTS);
  line_t      : scalarset(NUM_LINES);
  entry_t     : scalarset(NUM_ENTRIES);
  slot_t      : scalarset(NUM_SLOTS);
  id_t        : 0..1;
  half_t      : 0..1;
  data_t      : 0..1;
  count_t     : 0..NUM_SLOTS;

  line_data_t : array [half_t] of data_t;
  strobe_t    : array [half_t] of boolean;

  err_t       : enum { ERR_NONE, ERR_CE, ERR_UE };
  op_t        : enum { OP_READ, OP_WRITE, OP_PWRITE, OP_SCRUB };
  resp_t      : enum { RESP_OKAY, RESP_EXOKAY, RESP_SLVERR };

  -- Port read buffer line: admitted, data in
  rd_state_t  : enum { RD_FREE, RD_QUEUED, RD_DATA };

  rd_slot_rec : record
    state  : rd_state_t;
    id     : id_t;
    excl   : boolean;
    line   : line_t;
    ahead  : count_t;
    data   : line_data_t;
    resp   : resp_t;
    expect : line_data_t;
    older  : array [slot_t] of boolean;
  end;

  -- Port write buffer line and its B
  wr_buf_t    : enum { WB_FREE, WB_QUEUED, WB_MERGED, WB_RELEASED };
  wr_b_t      : enum { B_WAIT, B_READY, B_SENT };

  wr_slot_rec : record
    buf    : wr_buf_t;
    b      : wr_b_t;
    op     : op_t;
    excl   : boolean;
    id     : id_t;
    line   : line_t;
    strobe : strobe_t;
    data   : line_data_t;
    ahead  : count_t;
    resp   : resp_t;
    older  : array [slot_t] of boolean;
  end;

  x_state_t   : enum { X_IDLE, X_READ, X_OWN };

  master_rec  : record
    xstate : x_state_t;
    xid    : id_t;
    xline  : line_t;
    xclean : boolean;
  end;

  resv_rec    : record
    valid : boolean;
    line  : line_t;
  end;

  -- Queue entry: needs read CAS, waits for merge or scrub result, needs
  -- write CAS, or ended without a final event (plan variant only)
  ent_state_t : enum { ENT_FREE, ENT_READ_CAS, ENT_MERGE, ENT_WRITE_CAS,
                       ENT_DEAD };

  ent_rec     : record
    state : ent_state_t;
    op    : op_t;
    port  : port_t;
    slot  : slot_t;
    line  : line_t;
    tail  : boolean;
    waits : boolean;
    pred  : entry_t;
  end;

  dram_rec    : record
    data : line_data_t;
    err  : err_t;
  end;

  scrub_state_t : enum { SCR_IDLE, SCR_READ, SCR_HOLD };

  scrub_rec   : record
    state  : scrub_state_t;
    budget : 0..SCRUB_BUDGET;
    entry  : entry_t;
    data   : line_data_t;
  end;

  -- Channels, one a destination: read path to a port read buffer line,
  -- read path to the write path (RMW) or scrubber, result to the scheduler
  to_port_rec : record
    valid : boolean;
    data  : line_data_t;
    err   : err_t;
  end;

  to_merge_rec : record
    valid : boolean;
    op    : op_t;
    port  : port_t;
    slot  : slot_t;
    data  : line_data_t;
    err   : err_t;
  end;

  to_sched_rec : record
    valid : boolean;
    op    : op_t;
    write : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  master   : array [port_t] of master_rec;
  rd       : array [port_t] of array [slot_t] of rd_slot_rec;
  wr       : array [port_t] of array [slot_t] of wr_slot_rec;
  resv     : array [port_t] of array [id_t] of resv_rec;
  ent      : array [entry_t] of ent_rec;
  to_port  : array [port_t] of array [slot_t] of to_port_rec;
  to_merge : array [entry_t] of to_merge_rec;
  to_sched : array [entry_t] of to_sched_rec;
  dram     : array [line_t] of dram_rec;
  memory   : array [line_t] of line_data_t;
  scrubber : scrub_rec;
  budget   : 0..TXN_BUDGET;
  done     : 0..TXN_BUDGET;
  faults   : 0..FAULT_BUDGET;
  ue_seen  : boolean;

-- ============================================================================
-- Reset
-- ============================================================================
procedure ClearRead(p: port_t; s: slot_t);
begin
  undefine rd[p][s];
  rd[p][s].state := RD_FREE;
  for t: slot_t do
    rd[p][s].older[t] := false;
  endfor;
end;

procedure ClearWrite(p: port_t; s: slot_t);
begin
  undefine wr[p][s];
  wr[p][s].buf := WB_FREE;
  wr[p][s].b := B_SENT;
  for t: slot_t do
    wr[p][s].older[t] := false;
  endfor;
end;

procedure ClearEntry(e: entry_t);
begin
  undefine ent[e];
  ent[e].state := ENT_FREE;
end;

procedure ClearToPort(p: port_t; s: slot_t);
begin
  undefine to_port[p][s];
  to_port[p][s].valid := false;
end;

procedure ClearToMerge(e: entry_t);
begin
  undefine to_merge[e];
  to_merge[e].valid := false;
end;

procedure ClearToSched(e: entry_t);
begin
  undefine to_sched[e];
  to_sched[e].valid := false;
end;

procedure Init();
begin
  for p: port_t do
    undefine master[p];
    master[p].xstate := X_IDLE;
    for s: slot_t do
      ClearRead(p, s);
      ClearWrite(p, s);
      ClearToPort(p, s);
    endfor;
    for i: id_t do
      undefine resv[p][i];
      resv[p][i].valid := false;
    endfor;
  endfor;
  for e: entry_t do
    ClearEntry(e);
  endfor;
  for e: entry_t do
    ClearToMerge(e);
    ClearToSched(e);
  endfor;
  for l: line_t do
    for h: half_t do
      dram[l].data[h] := 0;
      memory[l][h] := 0;
    endfor;
    dram[l].err := ERR_NONE;
  endfor;
  undefine scrubber;
  scrubber.state := SCR_IDLE;
  scrubber.budget := SCRUB_BUDGET;
  budget := TXN_BUDGET;
  done := 0;
  faults := FAULT_BUDGET;
  ue_seen := false;
end;

startstate "reset"
begin
  Init();
end;

-- ============================================================================
-- Helpers
-- ============================================================================
-- Port transactions not yet completed to their masters
function InFlight(): 0..NUM_PORTS * NUM_SLOTS * 2;
var n: 0..NUM_PORTS * NUM_SLOTS * 2;
begin
  n := 0;
  for p: port_t do
    for s: slot_t do
      if rd[p][s].state != RD_FREE then
        n := n + 1;
      endif;
      if wr[p][s].b != B_SENT then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

-- Same-line chain at admission
procedure Chain(e: entry_t; l: line_t);
begin
  ent[e].waits := false;
  for j: entry_t do
    if ent[j].state != ENT_FREE & ent[j].tail & ent[j].line = l then
      assert !ent[e].waits "two tails on one line";
      ent[e].waits := true;
      ent[e].pred := j;
      ent[j].tail := false;
    endif;
  endfor;
  ent[e].tail := true;
  ent[e].line := l;
end;

-- Final event broadcast: release every entry chained behind e
procedure Release(e: entry_t);
begin
  for j: entry_t do
    if ent[j].state != ENT_FREE & ent[j].waits then
      if ent[j].pred = e then
        ent[j].waits := false;
        undefine ent[j].pred;
      endif;
    endif;
  endfor;
end;

function ChainEnds(e: entry_t): boolean;
var f: entry_t;
    n: 0..NUM_ENTRIES;
begin
  f := e;
  n := 0;
  while ent[f].waits & n < NUM_ENTRIES do
    f := ent[f].pred;
    n := n + 1;
  endwhile;
  return !ent[f].waits;
end;

procedure Retire(e: entry_t);
begin
  Release(e);
  ClearEntry(e);
end;

-- Every admitted write, scrub write-backs excepted, clears overlapping
-- reservations in the same step
procedure Snoop(l: line_t);
begin
  for q: port_t do
    for i: id_t do
      if resv[q][i].valid then
        if resv[q][i].line = l then
          resv[q][i].valid := false;
          undefine resv[q][i].line;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure GhostWrite(l: line_t);
begin
  for q: port_t do
    if master[q].xstate != X_IDLE then
      if master[q].xline = l then
        master[q].xclean := false;
      endif;
    endif;
  endfor;
end;

procedure FreeWriteIfDone(p: port_t; s: slot_t);
begin
  if wr[p][s].buf = WB_RELEASED & wr[p][s].b = B_SENT then
    for t: slot_t do
      wr[p][t].older[s] := false;
    endfor;
    ClearWrite(p, s);
  endif;
end;

-- ============================================================================
-- AXI masters, port front ends and admission, the single ordering point
-- ============================================================================
-- A port request is admitted in the step in which its master issues it
procedure AdmitRead(p: port_t; s: slot_t; i: id_t; l: line_t; x: boolean;
                    e: entry_t);
var n: count_t;
begin
  n := 0;
  for t: slot_t do
    rd[p][s].older[t] := rd[p][t].state != RD_FREE;
    if rd[p][t].state != RD_FREE then
      if rd[p][t].id = i then
        n := n + 1;
      endif;
    endif;
  endfor;
  rd[p][s].state := RD_QUEUED;
  rd[p][s].id := i;
  rd[p][s].excl := x;
  rd[p][s].line := l;
  rd[p][s].ahead := n;
  rd[p][s].expect := memory[l];
  budget := budget - 1;

  Chain(e, l);
  ent[e].state := ENT_READ_CAS;
  ent[e].op := OP_READ;
  ent[e].port := p;
  ent[e].slot := s;

  if x then
    master[p].xstate := X_READ;
    master[p].xid := i;
    master[p].xline := l;
    master[p].xclean := true;
    if EXCL_SET_AT_ADMIT then
      resv[p][i].valid := true;
      resv[p][i].line := l;
    endif;
  endif;
end;

procedure AdmitWrite(p: port_t; s: slot_t; i: id_t; l: line_t;
                     partial: boolean; v: data_t; x: boolean; e: entry_t);
var n: count_t;
    ok: boolean;
begin
  n := 0;
  for t: slot_t do
    wr[p][s].older[t] := wr[p][t].b != B_SENT;
    if wr[p][t].b != B_SENT then
      if wr[p][t].id = i then
        n := n + 1;
      endif;
    endif;
  endfor;
  wr[p][s].b := B_WAIT;
  wr[p][s].excl := x;
  wr[p][s].id := i;
  wr[p][s].line := l;
  wr[p][s].ahead := n;
  wr[p][s].strobe[0] := true;
  wr[p][s].strobe[1] := !partial;
  wr[p][s].data[0] := v;
  if !partial then
    wr[p][s].data[1] := v;
    wr[p][s].op := OP_WRITE;
  else
    wr[p][s].op := OP_PWRITE;
  endif;
  budget := budget - 1;

  -- Exclusive write resolution
  ok := true;
  if x then
    ok := resv[p][i].valid;
    if ok then
      ok := resv[p][i].line = l;
    endif;
    assert ok -> master[p].xclean
      "exclusive write succeeds after another write to its block";
    assert master[p].xclean -> ok
      "exclusive write fails with no write to its block";
    master[p].xstate := X_IDLE;
    undefine master[p].xid;
    undefine master[p].xline;
    undefine master[p].xclean;
  endif;

  if !ok then
    -- Failed exclusive write: discarded, OKAY
    wr[p][s].buf := WB_RELEASED;
    wr[p][s].b := B_READY;
    wr[p][s].resp := RESP_OKAY;
    undefine wr[p][s].data;
  else
    if !partial | SNOOP_PARTIAL then
      Snoop(l);
    endif;
    GhostWrite(l);
    for h: half_t do
      if wr[p][s].strobe[h] then
        memory[l][h] := wr[p][s].data[h];
      endif;
    endfor;

    Chain(e, l);
    ent[e].op := wr[p][s].op;
    ent[e].port := p;
    ent[e].slot := s;
    wr[p][s].buf := WB_QUEUED;
    if partial then
      ent[e].state := ENT_READ_CAS;
    else
      ent[e].state := ENT_WRITE_CAS;
      wr[p][s].b := B_READY;
      if x then
        wr[p][s].resp := RESP_EXOKAY;
      else
        wr[p][s].resp := RESP_OKAY;
      endif;
    endif;
  endif;
end;

ruleset p: port_t; s: slot_t; i: id_t; l: line_t; e: entry_t do
  rule "read"
    budget > 0 & InFlight() < MAX_IN_FLIGHT & rd[p][s].state = RD_FREE &
    ent[e].state = ENT_FREE
  ==>
  begin
    AdmitRead(p, s, i, l, false, e);
  end;
end;

-- The exclusive pair shares one ID, so it comes from the write ID range.
-- Partial writes strobe half 0 only, because the halves are symmetric.
ruleset p: port_t; s: slot_t; i: 0..NUM_WR_IDS-1; l: line_t; e: entry_t do
  rule "exclusive read"
    budget > 0 & InFlight() < MAX_IN_FLIGHT & rd[p][s].state = RD_FREE &
    ent[e].state = ENT_FREE & master[p].xstate = X_IDLE
  ==>
  begin
    AdmitRead(p, s, i, l, true, e);
  end;
end;

ruleset p: port_t; s: slot_t; i: 0..NUM_WR_IDS-1; l: line_t;
        partial: boolean; v: data_t; e: entry_t do
  rule "write"
    budget > 0 & InFlight() < MAX_IN_FLIGHT & wr[p][s].buf = WB_FREE &
    ent[e].state = ENT_FREE
  ==>
  begin
    AdmitWrite(p, s, i, l, partial, v, false, e);
  end;
end;

ruleset p: port_t; s: slot_t; partial: boolean; v: data_t; e: entry_t do
  rule "exclusive write"
    budget > 0 & InFlight() < MAX_IN_FLIGHT & wr[p][s].buf = WB_FREE &
    ent[e].state = ENT_FREE & master[p].xstate = X_OWN
  ==>
  begin
    AdmitWrite(p, s, master[p].xid, master[p].xline, partial, v, true, e);
  end;
end;

-- R leaves in AXI order per ID
ruleset p: port_t; s: slot_t do
  rule "port R"
    rd[p][s].state = RD_DATA & rd[p][s].ahead = 0
  ==>
  begin
    for t: slot_t do
      if rd[p][t].state != RD_FREE & t != s then
        if rd[p][t].id = rd[p][s].id then
          assert !rd[p][s].older[t] "R out of per-ID order";
          assert rd[p][t].ahead > 0 "read order count";
          rd[p][t].ahead := rd[p][t].ahead - 1;
        endif;
      endif;
    endfor;

    if rd[p][s].resp = RESP_SLVERR then
      assert ue_seen "SLVERR without an uncorrectable line";
    else
      for h: half_t do
        assert rd[p][s].data[h] = rd[p][s].expect[h]
          "read data is not the last write admitted before it";
      endfor;
    endif;

    if rd[p][s].excl then
      assert master[p].xstate = X_READ "exclusive read response unexpected";
      master[p].xstate := X_OWN;
      if !EXCL_SET_AT_ADMIT then
        resv[p][rd[p][s].id].valid := true;
        resv[p][rd[p][s].id].line := rd[p][s].line;
      endif;
    endif;

    for t: slot_t do
      rd[p][t].older[s] := false;
    endfor;
    ClearRead(p, s);
    done := done + 1;
  end;
end;

-- B leaves in AXI order per ID
ruleset p: port_t; s: slot_t do
  rule "port B"
    wr[p][s].b = B_READY & wr[p][s].ahead = 0
  ==>
  begin
    for t: slot_t do
      if wr[p][t].b != B_SENT & t != s then
        if wr[p][t].id = wr[p][s].id then
          assert !wr[p][s].older[t] "B out of per-ID order";
          assert wr[p][t].ahead > 0 "write order count";
          wr[p][t].ahead := wr[p][t].ahead - 1;
        endif;
      endif;
    endfor;

    if wr[p][s].resp = RESP_SLVERR then
      assert ue_seen "SLVERR without an uncorrectable line";
    endif;
    if wr[p][s].resp = RESP_EXOKAY then
      assert wr[p][s].excl "EXOKAY on a normal write";
    endif;

    wr[p][s].b := B_SENT;
    done := done + 1;
    for t: slot_t do
      wr[p][t].older[s] := false;
    endfor;
    FreeWriteIfDone(p, s);
  end;
end;

-- ============================================================================
-- Scrubber requests
-- ============================================================================
ruleset l: line_t; e: entry_t do
  rule "admit scrub"
    scrubber.state = SCR_IDLE & scrubber.budget > 0 & ent[e].state = ENT_FREE
  ==>
  begin
    Chain(e, l);
    ent[e].state := ENT_READ_CAS;
    ent[e].op := OP_SCRUB;
    scrubber.state := SCR_READ;
    scrubber.entry := e;
    scrubber.budget := scrubber.budget - 1;
  end;
end;

-- ============================================================================
-- Scheduler: any entry that waits on nobody may issue its next CAS
-- ============================================================================
ruleset e: entry_t do
  rule "read CAS"
    ent[e].state = ENT_READ_CAS & !ent[e].waits
  ==>
  var l: line_t;
      p: port_t;
      s: slot_t;
  begin
    l := ent[e].line;
    if ent[e].op = OP_READ then
      p := ent[e].port;
      s := ent[e].slot;
      if to_port[p][s].valid then
        error "read data channel to a port already full";
      endif;
      to_port[p][s].valid := true;
      to_port[p][s].data := dram[l].data;
      to_port[p][s].err := dram[l].err;
      Retire(e);
    else
      if to_merge[e].valid then
        error "merge data channel already full";
      endif;
      to_merge[e].valid := true;
      to_merge[e].op := ent[e].op;
      to_merge[e].data := dram[l].data;
      to_merge[e].err := dram[l].err;
      if ent[e].op = OP_PWRITE then
        to_merge[e].port := ent[e].port;
        to_merge[e].slot := ent[e].slot;
      endif;
      ent[e].state := ENT_MERGE;
      if ent[e].op = OP_SCRUB & !SCRUB_FINAL_AT_RESULT then
        Release(e);
      endif;
    endif;
  end;

  rule "write CAS"
    ent[e].state = ENT_WRITE_CAS & !ent[e].waits
  ==>
  var l: line_t;
      p: port_t;
      s: slot_t;
  begin
    l := ent[e].line;
    if ent[e].op = OP_SCRUB then
      assert scrubber.state = SCR_HOLD & scrubber.entry = e
        "scrub write-back without a held line";
      dram[l].data := scrubber.data;
      scrubber.state := SCR_IDLE;
      undefine scrubber.entry;
      undefine scrubber.data;
    else
      p := ent[e].port;
      s := ent[e].slot;
      if ent[e].op = OP_WRITE then
        assert wr[p][s].buf = WB_QUEUED "write CAS without its buffer line";
      else
        assert wr[p][s].buf = WB_MERGED "write CAS of an unmerged line";
      endif;
      dram[l].data := wr[p][s].data;
      wr[p][s].buf := WB_RELEASED;
      FreeWriteIfDone(p, s);
    endif;
    dram[l].err := ERR_NONE;
    Retire(e);
  end;
end;

-- ============================================================================
-- Message delivery: read path, write path merge, scrubber, scheduler
-- ============================================================================
procedure SendToSched(e: entry_t; op: op_t; write: boolean);
begin
  if to_sched[e].valid then
    error "result channel to the scheduler already full";
  endif;
  to_sched[e].valid := true;
  to_sched[e].op := op;
  to_sched[e].write := write;
end;

-- Port read buffer
ruleset p: port_t; s: slot_t do
  rule "read data to port"
    to_port[p][s].valid
  ==>
  begin
    if rd[p][s].state != RD_QUEUED then
      error "read data for a read buffer line not waiting";
    endif;
    rd[p][s].state := RD_DATA;
    rd[p][s].data := to_port[p][s].data;
    if to_port[p][s].err = ERR_UE then
      rd[p][s].resp := RESP_SLVERR;
    else
      rd[p][s].resp := RESP_OKAY;
    endif;
    ClearToPort(p, s);
  end;
end;

-- Write path merge into the partial write's own buffer line, or scrubber
ruleset e: entry_t do
  rule "read data to merge"
    to_merge[e].valid
  ==>
  var p: port_t;
      s: slot_t;
      ok: boolean;
  begin
    switch to_merge[e].op
    case OP_PWRITE:
      p := to_merge[e].port;
      s := to_merge[e].slot;
      if wr[p][s].buf != WB_QUEUED | wr[p][s].op != OP_PWRITE then
        error "merge data for a write buffer line not waiting";
      endif;
      ok := to_merge[e].err != ERR_UE;
      if ok then
        for h: half_t do
          if !wr[p][s].strobe[h] then
            wr[p][s].data[h] := to_merge[e].data[h];
            wr[p][s].strobe[h] := true;
          endif;
        endfor;
        wr[p][s].buf := WB_MERGED;
        if wr[p][s].excl then
          wr[p][s].resp := RESP_EXOKAY;
        else
          wr[p][s].resp := RESP_OKAY;
        endif;
      else
        wr[p][s].buf := WB_RELEASED;
        wr[p][s].resp := RESP_SLVERR;
        undefine wr[p][s].data;
      endif;
      wr[p][s].b := B_READY;
      SendToSched(e, OP_PWRITE, ok);

    case OP_SCRUB:
      if scrubber.state != SCR_READ | scrubber.entry != e then
        error "scrub data for a scrubber not waiting";
      endif;
      ok := to_merge[e].err = ERR_CE;
      if ok then
        scrubber.state := SCR_HOLD;
        scrubber.data := to_merge[e].data;
      else
        scrubber.state := SCR_IDLE;
        undefine scrubber.entry;
      endif;
      SendToSched(e, OP_SCRUB, ok);

    else
      error "merge data for an entry type without a merge";
    endswitch;
    ClearToMerge(e);
  end;

  -- Scheduler: write phase follows, or the entry ends here
  rule "result to scheduler"
    to_sched[e].valid
  ==>
  begin
    if ent[e].state != ENT_MERGE | ent[e].op != to_sched[e].op then
      error "merge result for an entry not waiting";
    endif;
    if to_sched[e].write then
      ent[e].state := ENT_WRITE_CAS;
    elsif to_sched[e].op = OP_SCRUB | CANCEL_IS_FINAL then
      Retire(e);
    else
      ent[e].state := ENT_DEAD;
    endif;
    ClearToSched(e);
  end;
end;

-- ============================================================================
-- Environment: one retention fault, quiescent restart
-- ============================================================================
ruleset l: line_t; k: err_t do
  rule "inject fault"
    faults > 0 & k != ERR_NONE & dram[l].err = ERR_NONE
  ==>
  begin
    dram[l].err := k;
    if k = ERR_UE then
      ue_seen := true;
    endif;
    faults := faults - 1;
  end;
end;

-- Every transaction has completed: check memory, start again. With this
-- rule a state that has work left and no enabled rule is a deadlock.
rule "quiescent restart"
  budget = 0 &
  (forall p: port_t do
     forall s: slot_t do
       rd[p][s].state = RD_FREE & wr[p][s].buf = WB_FREE
     endforall
   endforall) &
  scrubber.state = SCR_IDLE & scrubber.budget = 0 &
  (forall e: entry_t do
     ent[e].state = ENT_FREE & !to_merge[e].valid & !to_sched[e].valid
   endforall) &
  (forall p: port_t do
     forall s: slot_t do !to_port[p][s].valid endforall
   endforall)
==>
begin
  assert done = TXN_BUDGET "a transaction did not complete exactly once";
  for l: line_t do
    if dram[l].err != ERR_UE then
      assert dram[l].data = memory[l] "memory lost an admitted write";
    endif;
  endfor;
  Init();
end;

-- ============================================================================
-- Invariants
-- ============================================================================
invariant "one tail per line"
  forall l: line_t do
    forall e: entry_t do
      forall f: entry_t do
        (ent[e].state != ENT_FREE & ent[f].state != ENT_FREE & e != f &
         ent[e].tail & ent[f].tail)
        -> !(ent[e].line = l & ent[f].line = l)
      endforall
    endforall
  endforall;

invariant "waits only on a queued entry of its line"
  forall e: entry_t do
    (ent[e].state != ENT_FREE & ent[e].waits) ->
      (ent[e].pred != e &
       ent[ent[e].pred].state != ENT_FREE &
       ent[ent[e].pred].line = ent[e].line)
  endforall;

invariant "every wait chain ends at an entry that waits on nobody"
  forall e: entry_t do
    ent[e].state != ENT_FREE -> ChainEnds(e)
  endforall;

invariant "queued work has an entry that waits on nobody"
  (exists e: entry_t do ent[e].state != ENT_FREE endexists) ->
  (exists e: entry_t do ent[e].state != ENT_FREE & !ent[e].waits endexists);
