-- rq_lsu message protocol between the core, the unit, the cache and a remote writer

const
  NOPS: 4;
  NADDR: 2;
  MAXV: 3;
  QDEPTH: 4;
  REMOTE_WRITES: 1;
  EVICTIONS: 0;
  NACKS: 1;
  FAULTS: 1;

type
  pos_t: 0..NOPS-1;
  pref_t: 0..NOPS;
  addr_t: 0..NADDR-1;
  ver_t: 0..MAXV;
  vers_t: array [addr_t] of ver_t;
  kind_t: enum { K_LD, K_ST, K_FN };
  lstate_t: enum { L_IDLE, L_PEND, L_WAIT, L_DONE };
  reason_t: enum { R_LINE, R_ANY, R_FENCE };
  cmsg_t: enum { C_HIT, C_MISS, C_NACK, C_REFILL, C_INV, C_ACCEPT };

  -- cache to unit, in order, as on the cache port
  cm_t: record
    kind: cmsg_t;
    p: pos_t;
    g: boolean;
    a: addr_t;
    v: ver_t;
  end;

  -- core's view of each op
  core_t: record
    live: boolean;
    gen: boolean;
    issued: boolean;
    cmp: boolean;
    fault: boolean;
    viol: boolean;
    cancels: 0..1;
    wakes: 0..1;
    committed: boolean;
  end;

  -- unit's record of each op
  unit_t: record
    live: boolean;
    ls: lstate_t;
    reason: reason_t;
    lready: boolean;
    retry: boolean;
    searched: boolean;
    observed: boolean;
    src: pref_t;
    rv: ver_t;
    snap: vers_t;
    addrv: boolean;
    committed: boolean;
    sent: boolean;
    drained: boolean;
    wrote: boolean;
    sv: vers_t;
    cleared: boolean;
  end;

  -- unit to core, one slot a kind and op
  out_t: record
    cancel: boolean;
    wake: boolean;
    cmp: boolean;
    viol_of: pref_t;
  end;

var
  kind: array [pos_t] of kind_t;
  addr: array [pos_t] of addr_t;
  fpr: boolean;
  fpw: boolean;

  core: array [pos_t] of core_t;
  disp: pref_t;
  unit: array [pos_t] of unit_t;
  out: array [pos_t] of out_t;


  -- unit to cache
  req: array [pos_t] of boolean;
  req_g: array [pos_t] of boolean;
  req_v: array [pos_t] of ver_t;
  req_hit: array [pos_t] of boolean;
  st_write: pref_t;

  cq: array [0..QDEPTH-1] of cm_t;
  cqn: 0..QDEPTH;

  mem: vers_t;
  present: array [addr_t] of boolean;
  owed: array [addr_t] of boolean;

  seen: vers_t;
  ffloor: vers_t;
  rw_left: 0..REMOTE_WRITES;
  ev_left: 0..EVICTIONS;
  nack_left: 0..NACKS;
  fault_left: 0..FAULTS;

function is_ld(p: pos_t): boolean;
begin
  return kind[p] = K_LD;
end;

function is_st(p: pos_t): boolean;
begin
  return kind[p] = K_ST;
end;

procedure push(k: cmsg_t; p: pos_t; g: boolean; a: addr_t; v: ver_t);
begin
  assert cqn < QDEPTH "cache queue overflow";
  cq[cqn].kind := k;
  cq[cqn].p := p;
  cq[cqn].g := g;
  cq[cqn].a := a;
  cq[cqn].v := v;
  cqn := cqn + 1;
end;

procedure pop();
begin
  for i: 0..QDEPTH-2 do
    if i + 1 < cqn then cq[i] := cq[i + 1]; endif;
  endfor;
  cqn := cqn - 1;
  undefine cq[cqn];
end;

procedure purge(p: pos_t);
var
  n: 0..QDEPTH;
  keep: array [0..QDEPTH-1] of cm_t;
begin
  n := 0;
  for i: 0..QDEPTH-1 do
    if i < cqn then
      if cq[i].kind = C_REFILL | cq[i].kind = C_INV | cq[i].kind = C_ACCEPT | cq[i].p < p then
        keep[n] := cq[i];
        n := n + 1;
      endif;
    endif;
  endfor;
  for i: 0..QDEPTH-1 do
    if i < n then cq[i] := keep[i]; else undefine cq[i]; endif;
  endfor;
  cqn := n;
end;

-- The invalidate is a wire, seen by the unit in the cycle the line leaves. Queued
-- behind answers and refills it lets a load read the new value before an older
-- stale load is marked (mc_inv_late).
procedure invalidate(a: addr_t);
begin
  for t: pos_t do
    if is_ld(t) & unit[t].live & unit[t].searched & addr[t] = a then
      unit[t].observed := true;
    endif;
  endfor;
end;

function fence_holds(p: pos_t): boolean;
begin
  return exists f: pos_t do
    f < p & kind[f] = K_FN & unit[f].live & !unit[f].cleared
  endexists;
end;

procedure clear_unit(p: pos_t);
begin
  undefine unit[p];
  unit[p].live := false;
  out[p].cancel := false;
  out[p].wake := false;
  out[p].cmp := false;
  out[p].viol_of := NOPS;
  req[p] := false;
  undefine req_g[p];
  undefine req_v[p];
  undefine req_hit[p];
end;

-- a report travels with the searching op's own message
procedure report(p: pos_t; q: pos_t);
begin
  if q < out[p].viol_of then out[p].viol_of := q; endif;
end;

procedure complete(p: pos_t);
begin
  unit[p].ls := L_DONE;
  undefine unit[p].reason;
  out[p].cmp := true;
  if unit[p].retry then
    assert !out[p].wake "second wakeup";
    out[p].wake := true;
  endif;
end;

procedure cancel(p: pos_t; r: reason_t);
begin
  unit[p].ls := L_WAIT;
  unit[p].reason := r;
  unit[p].lready := false;
  unit[p].searched := false;
  unit[p].observed := false;
  undefine unit[p].src;
  undefine unit[p].rv;
  undefine unit[p].snap;
  if !unit[p].retry then
    assert !out[p].cancel "second cancel";
    out[p].cancel := true;
  endif;
end;

-- a load pass: fence check, both searches, then forward or ask the cache
procedure load_pass(p: pos_t);
var
  s: pref_t;
  q: pref_t;
begin
  if fence_holds(p) then
    cancel(p, R_FENCE);
    return;
  endif;

  s := NOPS;
  for t: pos_t do
    if t < p & is_st(t) & unit[t].live & unit[t].addrv & !unit[t].drained & addr[t] = addr[p] then
      s := t;
    endif;
  endfor;

  q := NOPS;
  for t: pos_t do
    if q = NOPS & t > p & is_ld(t) & unit[t].live & unit[t].searched & unit[t].observed
       & addr[t] = addr[p] then
      q := t;
    endif;
  endfor;
  if q != NOPS then
    -- A load still waiting for its cache answer may be reported. Its answer will
    -- follow the invalidate and be fresh, so the refetch is only wasted work.
    assert unit[q].ls = L_DONE | unit[q].ls = L_PEND "false violation: reported load holds no value";
    report(p, q);
  endif;

  unit[p].searched := true;
  unit[p].observed := false;
  unit[p].src := s;
  unit[p].snap := mem;
  if s != NOPS then
    complete(p);
  else
    unit[p].ls := L_PEND;
    assert !req[p] "second request in flight";
    req[p] := true;
    req_g[p] := core[p].gen;
    -- The cache reads the line in M. Data read later, after the line left and
    -- came back, can be newer than a younger load's with no mark (mc_late_data).
    req_hit[p] := present[addr[p]];
    req_v[p] := mem[addr[p]];
  endif;
end;

procedure unit_issue(p: pos_t);
var
  q: pref_t;
begin
  if !unit[p].live then error "issue of an op the unit does not hold"; endif;
  if is_ld(p) then
    if unit[p].ls != L_IDLE then error "second issue of a load"; endif;
    if core[p].fault then
      unit[p].ls := L_DONE;
      out[p].cancel := true;
      out[p].cmp := true;
    else
      load_pass(p);
    endif;
  else
    if unit[p].addrv then error "second issue of a store"; endif;
    unit[p].addrv := true;
    q := NOPS;
    for t: pos_t do
      if q = NOPS & t > p & is_ld(t) & unit[t].live & unit[t].searched & addr[t] = addr[p]
         & (unit[t].src = NOPS | unit[t].src < p) then
        q := t;
      endif;
    endfor;
    if q != NOPS then
      assert unit[q].ls = L_DONE | unit[q].ls = L_PEND "false violation: reported load holds no value";
      report(p, q);
    endif;
    out[p].cmp := true;
  endif;
end;

-- the unit's outputs reach the core in the cycle they are raised
procedure deliver(p: pos_t);
var
  q: pref_t;
begin
  if !(out[p].cancel | out[p].wake | out[p].cmp | out[p].viol_of != NOPS) then return; endif;
  if !core[p].live then error "message for an op the core does not hold"; endif;
  if out[p].cancel then
    if core[p].cancels != 0 | core[p].cmp then error "unexpected cancel"; endif;
    core[p].cancels := 1;
  endif;
  if out[p].wake then
    if core[p].cancels != 1 | core[p].wakes != 0 then error "unexpected wakeup"; endif;
    core[p].wakes := 1;
  endif;
  if out[p].cmp then
    if core[p].cmp then error "second completion"; endif;
    core[p].cmp := true;
  endif;
  q := out[p].viol_of;
  if q != NOPS then
    if !is_ld(q) | !core[q].live | core[q].committed then error "violation report for a committed op"; endif;
    core[q].viol := true;
  endif;
  out[p].cancel := false;
  out[p].wake := false;
  out[p].cmp := false;
  out[p].viol_of := NOPS;
end;

procedure deliver_all();
begin
  for p: pos_t do deliver(p); endfor;
end;

-- core -----------------------------------------------------------------

rule "core: allocate"
  disp < NOPS
==>
begin
  core[disp].live := true;
  core[disp].issued := false;
  core[disp].cmp := false;
  core[disp].viol := false;
  core[disp].cancels := 0;
  core[disp].wakes := 0;
  core[disp].committed := false;
  core[disp].fault := false;
  undefine unit[disp];
  unit[disp].live := true;
  unit[disp].committed := false;
  if is_ld(disp) then
    unit[disp].ls := L_IDLE;
    unit[disp].searched := false;
    unit[disp].observed := false;
    unit[disp].retry := false;
  elsif is_st(disp) then
    unit[disp].addrv := false;
    unit[disp].sent := false;
    unit[disp].drained := false;
    unit[disp].wrote := false;
  else
    unit[disp].cleared := false;
  endif;
  disp := disp + 1;
end;

ruleset p: pos_t; flt: boolean do
rule "core: issue"
  core[p].live & !core[p].issued & kind[p] != K_FN & (!flt | (is_ld(p) & fault_left > 0))
==>
begin
  core[p].issued := true;
  core[p].fault := flt;
  if flt then fault_left := fault_left - 1; endif;
  unit_issue(p);
  deliver_all();
end;
end;

-- commit the oldest, or flush from it when it was reported or faulted
rule "core: commit"
  exists p: pos_t do
      core[p].live & !core[p].committed & core[p].cmp
      & forall q: pos_t do q >= p | core[q].committed endforall
    endexists
==>
var
  p: pos_t;
  s: pref_t;
  v: ver_t;
begin
  for t: pos_t do
    if core[t].live & !core[t].committed & forall q: pos_t do q >= t | core[q].committed endforall then
      p := t;
    endif;
  endfor;
  if is_ld(p) & (core[p].viol | core[p].fault) then
    -- the flush reaches the unit in the same cycle
    for t: pos_t do
      if t >= p then
        if unit[t].live & unit[t].committed then error "flush of a committed op"; endif;
        clear_unit(t);
        core[t].live := false;
        core[t].gen := !core[t].gen;
        undefine core[t].issued;
        undefine core[t].cmp;
        undefine core[t].viol;
        undefine core[t].cancels;
        undefine core[t].wakes;
        undefine core[t].committed;
        undefine core[t].fault;
      endif;
    endfor;
    -- answers to requests of flushed loads are dropped, as in W
    purge(p);
    disp := p;
    return;
  endif;

  if is_ld(p) then
    assert core[p].cancels = core[p].wakes "one cancel, then exactly one wakeup";
    s := NOPS;
    for t: pos_t do
      if t < p & is_st(t) & addr[t] = addr[p] then s := t; endif;
    endfor;
    if unit[p].src != NOPS then
      assert unit[p].src = s "forwarded from a store that is not the youngest older one";
      if unit[s].wrote then
        v := unit[s].sv[addr[p]];
        assert v >= seen[addr[p]] "CoRR: forwarded value older than an earlier load's";
      else
        v := mem[addr[p]];
      endif;
    else
      v := unit[p].rv;
      if s != NOPS then
        assert unit[s].wrote & v >= unit[s].sv[addr[p]] "missed violation: load older than its older store";
      endif;
      assert v >= seen[addr[p]] "missed violation: CoRR";
      for f: pos_t do
        if f < p & kind[f] = K_FN then
          assert v >= ffloor[addr[p]] "load passed a fence";
        endif;
      endfor;
    endif;
    if v > seen[addr[p]] then seen[addr[p]] := v; endif;
  endif;
  core[p].committed := true;
  if is_ld(p) & unit[p].ls != L_DONE then error "commit of a load that has not completed"; endif;
  unit[p].committed := true;
end;

-- unit -----------------------------------------------------------------


ruleset p: pos_t do
rule "unit: retry"
  unit[p].live & is_ld(p) & unit[p].ls = L_WAIT & !req[p]
  & ((unit[p].reason = R_LINE & unit[p].lready) | unit[p].reason = R_ANY
     | (unit[p].reason = R_FENCE & !fence_holds(p)))
==>
begin
  unit[p].retry := true;
  undefine unit[p].reason;
  undefine unit[p].lready;
  load_pass(p);
  deliver_all();
end;
end;

-- drain the oldest committed store
rule "unit: store write"
  st_write = NOPS
  & exists s: pos_t do is_st(s) & unit[s].live & unit[s].committed & !unit[s].sent endexists
==>
var
  h: pref_t;
begin
  h := NOPS;
  for s: pos_t do
    if h = NOPS & is_st(s) & unit[s].live & !unit[s].drained then h := s; endif;
  endfor;
  if unit[h].committed & !unit[h].sent then
    unit[h].sent := true;
    st_write := h;
  endif;
end;

-- fences clear in order once their predecessors are done
ruleset f: pos_t do
rule "unit: fence clears"
  kind[f] = K_FN & unit[f].live & !unit[f].cleared
  & forall q: pos_t do
      q >= f
      | (kind[q] = K_FN & unit[q].cleared)
      | (is_ld(q) & (!fpr | unit[q].committed))
      | (is_st(q) & (!fpw | unit[q].drained))
    endforall
==>
begin
  unit[f].cleared := true;
  for a: addr_t do ffloor[a] := 0; endfor;
  for q: pos_t do
    if q < f & is_ld(q) & fpr then
      for a: addr_t do
        if unit[q].snap[a] > ffloor[a] then ffloor[a] := unit[q].snap[a]; endif;
      endfor;
    endif;
    if q < f & is_st(q) & fpw then
      for a: addr_t do
        if unit[q].sv[a] > ffloor[a] then ffloor[a] := unit[q].sv[a]; endif;
      endfor;
    endif;
  endfor;
  out[f].cmp := true;
  deliver_all();
end;
end;

-- messages from the cache, in order
rule "unit: receive from cache"
  cqn > 0
==>
var
  m: cm_t;
begin
  m := cq[0];
  pop();
  switch m.kind
  case C_HIT, C_MISS, C_NACK:
    if unit[m.p].live & core[m.p].gen = m.g then
      if unit[m.p].ls != L_PEND then error "cache answer for a load that has not asked"; endif;
      if m.kind = C_HIT then
        unit[m.p].rv := m.v;
        complete(m.p);
      elsif m.kind = C_MISS then
        cancel(m.p, R_LINE);
      else
        cancel(m.p, R_ANY);
      endif;
    endif;
  case C_REFILL:
    for t: pos_t do
      if is_ld(t) & unit[t].live & unit[t].ls = L_WAIT & unit[t].reason = R_LINE & addr[t] = m.a then
        unit[t].lready := true;
      endif;
    endfor;
  case C_INV:
    error "invalidate on the answer queue";
  case C_ACCEPT:
    error "store accept on the answer queue";
  endswitch;
  deliver_all();
end;

-- cache -----------------------------------------------------------------

ruleset p: pos_t; k: 0..2 do
rule "cache: answer"
  req[p] & cqn < QDEPTH & (k != 0 | req_hit[p]) & (k != 2 | nack_left > 0)
==>
begin
  req[p] := false;
  if k = 0 then
    push(C_HIT, p, req_g[p], addr[p], req_v[p]);
  elsif k = 1 then
    push(C_MISS, p, req_g[p], addr[p], 0);
    owed[addr[p]] := true;
  else
    push(C_NACK, p, req_g[p], addr[p], 0);
    nack_left := nack_left - 1;
  endif;
  undefine req_g[p];
  undefine req_v[p];
  undefine req_hit[p];
end;
end;

ruleset a: addr_t do
rule "cache: refill"
  owed[a] & cqn < QDEPTH
==>
begin
  owed[a] := false;
  present[a] := true;
  push(C_REFILL, 0, false, a, 0);
end;
end;

-- an accepted store leaves its line held, so a later remote write is reported
rule "cache: accept store"
  st_write != NOPS
==>
var
  s: pos_t;
begin
  s := st_write;
  assert mem[addr[s]] < MAXV "version range";
  mem[addr[s]] := mem[addr[s]] + 1;
  unit[s].sv := mem;
  unit[s].wrote := true;
  present[addr[s]] := true;
  -- Ready is a wire, so the unit frees the entry in the acceptance cycle. Told
  -- later, it forwards the entry's data after a remote write has replaced it
  -- (mc_accept_late).
  st_write := NOPS;
  unit[s].drained := true;
  unit[s].addrv := false;
end;

ruleset a: addr_t do
rule "remote writer: write"
  rw_left > 0 & cqn < QDEPTH
==>
begin
  rw_left := rw_left - 1;
  assert mem[a] < MAXV "version range";
  mem[a] := mem[a] + 1;
  if present[a] then
    present[a] := false;
    invalidate(a);
  endif;
end;
end;

ruleset a: addr_t do
rule "cache: evict"
  ev_left > 0 & present[a] & cqn < QDEPTH
==>
begin
  ev_left := ev_left - 1;
  present[a] := false;
  invalidate(a);
end;
end;

-- start ----------------------------------------------------------------

ruleset ps: pos_t; pf: 1..NOPS-1; a0: addr_t; a1: addr_t; fk: 0..2 do
startstate "program"
  for p: pos_t do kind[p] := K_LD; addr[p] := 0; endfor;
  kind[ps] := K_ST;
  if ps = pf then
    kind[(pf % (NOPS - 1)) + 1] := K_FN;
  else
    kind[pf] := K_FN;
  endif;
  -- addresses are symmetric, so the store takes address 0
  for p: pos_t do
    if is_ld(p) then
      if exists q: pos_t do q < p & is_ld(q) endexists then addr[p] := a1; else addr[p] := a0; endif;
    endif;
  endfor;
  fpr := fk != 2;
  fpw := fk != 1;

  for p: pos_t do
    undefine core[p];
    core[p].live := false;
    core[p].gen := false;
    undefine unit[p];
    unit[p].live := false;
    out[p].cancel := false;
    out[p].wake := false;
    out[p].cmp := false;
    out[p].viol_of := NOPS;
      req[p] := false;
    undefine req_g[p];
    undefine req_v[p];
    undefine req_hit[p];
  endfor;
  disp := 0;
  st_write := NOPS;
  for i: 0..QDEPTH-1 do undefine cq[i]; endfor;
  cqn := 0;
  for a: addr_t do
    mem[a] := 0;
    present[a] := false;
    owed[a] := false;
    seen[a] := 0;
    ffloor[a] := 0;
  endfor;
  rw_left := REMOTE_WRITES;
  ev_left := EVICTIONS;
  nack_left := NACKS;
  fault_left := FAULTS;
end;
end;

function finished(): boolean;
begin
  return disp = NOPS & cqn = 0
    & forall p: pos_t do
        core[p].live & core[p].committed & (!is_st(p) | unit[p].drained)
      endforall;
end;

-- Every move of the cache and the remote writer is limited, so a hang ends in a
-- state with no enabled rule, which the checker reports as a deadlock.
rule "finished"
  finished()
==>
begin
end;
