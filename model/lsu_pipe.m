-- rq_lsu load and store pipes, cycle by cycle, against RVWMO

const
  NOPS: 4;
  NBYTES: 2;
  MAXV: 3;
  REMOTE_WRITES: 1;
  EVICTIONS: 0;
  NACKS: 0;
  MISPREDICTS: 1;
  FAULTS: 0;
  REFILL_DELAY: 2;
  CORE_DELAYS: 1;
  STORE_STALLS: 1;
  WATCHDOG: 8;

type
  pos_t: 0..NOPS-1;
  pref_t: 0..NOPS;
  byte_t: 0..NBYTES-1;
  mask_t: 1..3;
  ver_t: 0..MAXV;
  vers_t: array [byte_t] of ver_t;
  kind_t: enum { K_LD, K_ST, K_FN };
  lstate_t: enum { L_IDLE, L_PIPE, L_WAIT, L_DONE };
  reason_t: enum { R_LINE, R_ANY, R_STORE, R_FENCE };
  answer_t: enum { A_HIT, A_MISS, A_NACK };
  inv_t: 0..4;

  op_t: record
    live: boolean;
    gen: boolean;
    iss: boolean;
    done: boolean;
    committed: boolean;
    fault: boolean;
    viol: boolean;
    ls: lstate_t;
    reason: reason_t;
    wst: pos_t;
    lready: boolean;
    searched: boolean;
    observed: boolean;
    src: pref_t;
    rv: vers_t;
    cancels: 0..1;
    wakes: 0..1;
    gval: boolean;
    ginv: boolean;
    addrv: boolean;
    drained: boolean;
    sv: vers_t;
  end;

  slot_t: record
    v: boolean;
    p: pos_t;
    g: boolean;
  end;

  ldm_t: record
    v: boolean;
    p: pos_t;
    g: boolean;
    retry: boolean;
    fault: boolean;
  end;

  ldw_t: record
    v: boolean;
    p: pos_t;
    g: boolean;
    retry: boolean;
    fault: boolean;
    hold: boolean;
    fsrc: pref_t;
    psrc: pref_t;
    lp: boolean;
    rv: vers_t;
    ginv: boolean;
  end;

var
  kind: array [pos_t] of kind_t;
  mask: array [pos_t] of mask_t;
  fpr: boolean;
  fpw: boolean;

  op: array [pos_t] of op_t;
  disp: pref_t;

  ldA: slot_t;
  ldM: ldm_t;
  ldW: ldw_t;
  stA: slot_t;
  stM: slot_t;
  stC: slot_t;
  rep: slot_t;
  resv0: boolean;
  resv1: boolean;
  killA: pref_t;
  srreg: pref_t;

  present: boolean;
  owed: boolean;
  owedage: 0..REFILL_DELAY;
  mem: vers_t;

  seen: vers_t;
  ffloor: vers_t;
  rw_left: 0..REMOTE_WRITES;
  ev_left: 0..EVICTIONS;
  nack_left: 0..NACKS;
  mp_left: 0..MISPREDICTS;
  fault_left: 0..FAULTS;
  delay_left: 0..CORE_DELAYS;
  stall_left: 0..STORE_STALLS;
  quiet: 0..WATCHDOG;
  pend_inv: inv_t;
  pend_mp: pref_t;
  pend_nack: boolean;
  pend_fault: boolean;

-- helpers

function has(m: mask_t; b: byte_t): boolean;
begin
  return (b = 0 & (m = 1 | m = 3)) | (b = 1 & (m = 2 | m = 3));
end;

function overlap(a: mask_t; b: mask_t): boolean;
begin
  return a = 3 | b = 3 | a = b;
end;

function covers(s: mask_t; l: mask_t): boolean;
begin
  return s = 3 | s = l;
end;

function is_ld(p: pos_t): boolean;
begin
  return op[p].live & kind[p] = K_LD;
end;

function is_st(p: pos_t): boolean;
begin
  return op[p].live & kind[p] = K_ST;
end;

-- an older fence with the successor-read bit has not cleared
function fence_holds(p: pos_t): boolean;
begin
  return exists f: pos_t do
    f < p & op[f].live & kind[f] = K_FN & !op[f].done
  endexists;
end;

function ready(p: pos_t): boolean;
begin
  if !is_ld(p) then return false; endif;
  if op[p].ls != L_WAIT then return false; endif;
  switch op[p].reason
  case R_LINE: return op[p].lready;
  case R_ANY: return true;
  case R_STORE: return op[op[p].wst].drained;
  case R_FENCE: return !fence_holds(p);
  endswitch;
end;

procedure clear_op(p: pos_t);
begin
  undefine op[p];
  op[p].live := false;
end;

procedure clear_load_value(p: pos_t);
begin
  op[p].searched := false;
  op[p].observed := false;
  op[p].gval := false;
  op[p].ginv := false;
  undefine op[p].src;
  undefine op[p].rv;
end;

procedure new_op(p: pos_t; g: boolean; flt: boolean);
begin
  undefine op[p];
  op[p].live := true;
  op[p].gen := g;
  op[p].iss := false;
  op[p].done := false;
  op[p].committed := false;
  op[p].viol := false;
  if kind[p] = K_LD then
    op[p].fault := flt;
    op[p].ls := L_IDLE;
    op[p].lready := false;
    op[p].searched := false;
    op[p].observed := false;
    op[p].gval := false;
    op[p].ginv := false;
    op[p].cancels := 0;
    op[p].wakes := 0;
  elsif kind[p] = K_ST then
    op[p].addrv := false;
    op[p].drained := false;
  endif;
end;

procedure drop_slot(var s: slot_t);
begin
  undefine s;
  s.v := false;
end;

-- one clock cycle

procedure cycle(il: pref_t; ist: pref_t; ans0: answer_t; rf: boolean; rdy: boolean);
var
  ans: answer_t;
  inv: inv_t;
  mp: pref_t;
  flt: boolean;
  present0: boolean;
  mem0: vers_t;
  g: boolean;
  kt: pref_t;
  ncommit: pref_t;
  aop: pref_t;
  aretry: boolean;
  afault: boolean;
  mlive: boolean;
  wlive: boolean;
  wcomplete: boolean;
  wcancel_p: pref_t;
  fsrc: pref_t;
  psrc: pref_t;
  hold: boolean;
  st_found: pref_t;
  ld_found: pref_t;
  found: pref_t;
  drain_p: pref_t;
  inv_sig: boolean;
  slot_free: boolean;
  newmem: vers_t;
  v: ver_t;
  sstar: pref_t;
  nM: ldm_t;
  nW: ldw_t;
  nSA: slot_t;
  nSM: slot_t;
  nSC: slot_t;
  nrep: slot_t;
  nLA: slot_t;
  nsr: pref_t;
  fclear: boolean;
  progress: boolean;
begin
  inv := pend_inv;
  mp := pend_mp;
  flt := pend_fault & disp < NOPS & kind[disp] = K_LD;
  ans := ans0;
  if pend_nack & ldW.v & !ldW.fault & !ldW.hold & ldW.fsrc = NOPS & ldW.psrc = NOPS then
    ans := A_NACK;
    pend_nack := false;
  endif;
  pend_inv := 0;
  pend_mp := NOPS;
  if flt then pend_fault := false; endif;
  present0 := present;
  mem0 := mem;
  progress := false;

  -- commits in order, then the flush of a reported or faulting load
  kt := NOPS;
  ncommit := NOPS;
  for p: pos_t do
    if ncommit = NOPS & kt = NOPS & p < mp & op[p].live & !op[p].committed then
      if !op[p].done then
        ncommit := p;
      elsif kind[p] = K_LD & (op[p].viol | op[p].fault) then
        kt := p;
      else
        -- value check of the committed load
        if kind[p] = K_LD then
          assert op[p].cancels = op[p].wakes "one cancel, then exactly one wakeup";
          for b: byte_t do
            if has(mask[p], b) then
              sstar := NOPS;
              for s: pos_t do
                if s < p & is_st(s) & has(mask[s], b) then sstar := s; endif;
              endfor;
              if op[p].src != NOPS then
                assert op[p].src = sstar "forwarded from a store that is not the youngest older one";
                if op[sstar].drained then
                  v := op[sstar].sv[b];
                  assert v >= seen[b] "CoRR: forwarded value older than an earlier load's";
                else
                  v := mem[b];
                endif;
              else
                v := op[p].rv[b];
                if sstar != NOPS then
                  assert op[sstar].drained & v >= op[sstar].sv[b] "missed violation: load older than its older store";
                endif;
                assert v >= seen[b] "missed violation: CoRR";
                for f: pos_t do
                  if f < p & op[f].live & kind[f] = K_FN then
                    assert v >= ffloor[b] "load passed a fence";
                  endif;
                endfor;
              endif;
              if v > seen[b] then seen[b] := v; endif;
            endif;
          endfor;
        endif;
        op[p].committed := true;
        progress := true;
      endif;
    endif;
  endfor;
  if mp != NOPS & mp < kt then kt := mp; endif;

  -- load pipe A: new load or retry in a reserved slot
  aop := NOPS;
  aretry := false;
  afault := false;
  if ldA.v & !(killA != NOPS & ldA.p >= killA) then
    assert !resv0 "new load in a reserved slot";
    assert is_ld(ldA.p) & op[ldA.p].gen = ldA.g & op[ldA.p].ls = L_IDLE "stale load in A";
    aop := ldA.p;
    afault := op[ldA.p].fault;
  elsif resv0 then
  for p: pos_t do
      if aop = NOPS & ready(p) then aop := p; endif;
    endfor;
    if aop != NOPS then aretry := true; endif;
  endif;

  -- load pipe M
  mlive := ldM.v;
  if mlive then
    assert is_ld(ldM.p) & op[ldM.p].gen = ldM.g "stale load in M";
  endif;
  fsrc := NOPS;
  psrc := NOPS;
  hold := false;
  if mlive & !ldM.fault then
    for s: pos_t do
      if s < ldM.p & is_st(s) & op[s].addrv & overlap(mask[s], mask[ldM.p]) then
        if covers(mask[s], mask[ldM.p]) then
          fsrc := s; psrc := NOPS;
        else
          psrc := s; fsrc := NOPS;
        endif;
      endif;
    endfor;
    hold := srreg != NOPS & srreg < ldM.p;
  endif;

  -- load pipe W: outcome of the pass
  wlive := ldW.v;
  wcomplete := false;
  wcancel_p := NOPS;
  if wlive then
    assert is_ld(ldW.p) & op[ldW.p].gen = ldW.g & op[ldW.p].ls = L_PIPE "stale load in W";
    if ldW.fault then
      wcomplete := false;
    elsif ldW.hold then
      wcancel_p := ldW.p;
    elsif ldW.fsrc != NOPS then
      wcomplete := true;
    elsif ldW.psrc != NOPS then
      wcancel_p := ldW.p;
    elsif ans = A_HIT then
      wcomplete := true;
    else
      wcancel_p := ldW.p;
    endif;
  endif;

  -- store's search of younger loads that have searched
  st_found := NOPS;
  if stM.v then
    assert is_st(stM.p) & op[stM.p].gen = stM.g "stale store in M";
    for q: pos_t do
      if st_found = NOPS & q > stM.p & is_ld(q) & op[q].searched & q != wcancel_p
         & overlap(mask[q], mask[stM.p]) then
        if op[q].src = NOPS | op[q].src < stM.p then
          st_found := q;
        endif;
      endif;
    endfor;
  endif;

  -- load's search of younger loads that have searched and observed
  ld_found := NOPS;
  if mlive & !ldM.fault then
    for q: pos_t do
      if ld_found = NOPS & q > ldM.p & is_ld(q) & op[q].searched & op[q].observed
         & q != wcancel_p & overlap(mask[q], mask[ldM.p]) then
        ld_found := q;
      endif;
    endfor;
  endif;

  -- no false violation: the reported load holds a value that the rule condemns
  if st_found != NOPS then
    assert (op[st_found].gval | (ldW.v & ldW.p = st_found & wcomplete))
      "false violation: store search reported a load that holds no value";
  endif;
  if ld_found != NOPS then
    assert (op[ld_found].gval & op[ld_found].ginv)
           | (ldW.v & ldW.p = ld_found & wcomplete & (ldW.ginv | inv != 0))
      "false violation: load search reported a load whose line never left";
  endif;

  found := st_found;
  if ld_found < found then found := ld_found; endif;

  -- store drain, one a cycle in program order
  drain_p := NOPS;
  for s: pos_t do
    if drain_p = NOPS & is_st(s) & !op[s].drained then
      drain_p := s;
    endif;
  endfor;
  if drain_p != NOPS then
    if !op[drain_p].committed | !rdy then drain_p := NOPS; endif;
  endif;

  -- invalidate and refill
  -- A line refilled or written by an accepted store in this cycle is held, so a
  -- remote write to it must be reported. Without the store case a load that
  -- forwarded in the acceptance cycle keeps a stale value unseen (mc_drain_remote).
  inv_sig := (inv = 4) | (inv != 0 & (present | rf | drain_p != NOPS));

  -- slot reservation from this cycle's waiting loads
  slot_free := !exists p: pos_t do ready(p) endexists;

  -- fence clear
  fclear := false;

  ----------------------------------------------------------------------
  -- next state

  newmem := mem;
  if drain_p != NOPS then
    for b: byte_t do
      if has(mask[drain_p], b) then
        assert newmem[b] < MAXV "version range";
        newmem[b] := newmem[b] + 1;
      endif;
    endfor;
    op[drain_p].drained := true;
    progress := true;
    op[drain_p].addrv := false;
    op[drain_p].sv := newmem;
  endif;
  if inv >= 1 & inv <= 3 then
    for b: byte_t do
      if has(inv, b) then
        assert newmem[b] < MAXV "version range";
        newmem[b] := newmem[b] + 1;
      endif;
    endfor;
  endif;

  -- observed for searched loads and the load in M
  if inv_sig then
    for q: pos_t do
      if is_ld(q) & op[q].searched then op[q].observed := true; endif;
      if is_ld(q) & op[q].gval then op[q].ginv := true; endif;
    endfor;
  endif;

  -- W outcome
  if wlive then
    alias e: op[ldW.p] do
      if ldW.fault then
        e.done := true;
        e.ls := L_DONE;
        assert e.cancels = 0 "second cancel";
        e.cancels := 1;
        clear_load_value(ldW.p);
      elsif wcomplete then
        progress := true;
        e.done := true;
        e.ls := L_DONE;
        e.src := ldW.fsrc;
        e.rv := ldW.rv;
        e.gval := true;
        e.ginv := ldW.ginv | inv_sig;
        if ldW.retry then
          assert e.cancels = 1 & e.wakes = 0 "wakeup without a cancel, or twice";
          e.wakes := 1;
        else
          assert e.cancels = 0 "first pass completes after a cancel";
        endif;
        undefine e.reason;
        undefine e.wst;
      else
        if !ldW.retry then
          assert e.cancels = 0 "second cancel";
          e.cancels := 1;
        endif;
        e.ls := L_WAIT;
        e.lready := false;
        undefine e.wst;
        clear_load_value(ldW.p);
        if ldW.hold then
          e.reason := R_FENCE;
        elsif ldW.psrc != NOPS then
          e.reason := R_STORE;
          e.wst := ldW.psrc;
        elsif ans = A_MISS then
          e.reason := R_LINE;
          e.lready := rf;
          owed := true;
        else
          e.reason := R_ANY;
        endif;
      endif;
    endalias;
  endif;

  -- refill of the line wakes loads waiting for it
  if rf then
    for q: pos_t do
      if is_ld(q) & op[q].ls = L_WAIT & op[q].reason = R_LINE then
        op[q].lready := true;
      endif;
    endfor;
    owed := false;
  endif;
  if owed then owedage := owedage + 1; else owedage := 0; endif;
  if rf | drain_p != NOPS then present := true; endif;
  if inv_sig then present := false; endif;
  mem := newmem;

  -- M to W
  undefine nW;
  nW.v := false;
  if mlive then
    nW.v := true;
    nW.p := ldM.p;
    nW.g := ldM.g;
    nW.retry := ldM.retry;
    nW.fault := ldM.fault;
    if !ldM.fault then
      nW.hold := hold;
      nW.fsrc := fsrc;
      nW.psrc := psrc;
      nW.lp := present0 | rf;
      nW.rv := mem0;
      nW.ginv := inv_sig;
      op[ldM.p].searched := true;
      op[ldM.p].observed := inv_sig;
      op[ldM.p].gval := false;
      op[ldM.p].ginv := false;
      op[ldM.p].src := fsrc;
    endif;
  endif;

  -- A to M
  undefine nM;
  nM.v := false;
  if aop != NOPS then
    nM.v := true;
    nM.p := aop;
    nM.g := op[aop].gen;
    nM.retry := aretry;
    nM.fault := afault;
    op[aop].ls := L_PIPE;
    if aretry then
      undefine op[aop].reason;
      undefine op[aop].wst;
      op[aop].lready := false;
    endif;
  endif;

  -- store pipe
  undefine nSM;
  nSM.v := false;
  if stA.v & !(killA != NOPS & stA.p >= killA) then
    assert is_st(stA.p) & op[stA.p].gen = stA.g "stale store in A";
    op[stA.p].addrv := true;
    nSM := stA;
  endif;
  nSC := stM;
  if stC.v then
    assert is_st(stC.p) & op[stC.p].gen = stC.g "stale store completion";
    op[stC.p].done := true;
    progress := true;
  endif;

  -- violation report, one a cycle, the older found
  if rep.v then
    if is_ld(rep.p) & op[rep.p].gen = rep.g then
      op[rep.p].viol := true;
    endif;
  endif;
  undefine nrep;
  nrep.v := false;
  if found != NOPS then
    nrep.v := true;
    nrep.p := found;
    nrep.g := op[found].gen;
  endif;

  -- fence clears when its predecessors are done
  for f: pos_t do
    if op[f].live & kind[f] = K_FN & !op[f].done then
      if forall q: pos_t do
           q >= f | !op[q].live
           | (kind[q] = K_LD & (!fpr | op[q].committed))
           | (kind[q] = K_ST & (!fpw | op[q].drained))
         endforall then
        op[f].done := true;
        progress := true;
        for b: byte_t do ffloor[b] := 0; endfor;
        for q: pos_t do
          if q < f & kind[q] = K_LD & fpr then
            for b: byte_t do
              if op[q].rv[b] > ffloor[b] then ffloor[b] := op[q].rv[b]; endif;
            endfor;
          endif;
          if q < f & kind[q] = K_ST & fpw then
            for b: byte_t do
              if op[q].sv[b] > ffloor[b] then ffloor[b] := op[q].sv[b]; endif;
            endfor;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  nsr := NOPS;
  for f: pos_t do
    if nsr = NOPS & op[f].live & kind[f] = K_FN & !op[f].done then nsr := f; endif;
  endfor;

  -- core: new load and store on the ports
  undefine nLA;
  nLA.v := false;
  if il != NOPS then
    nLA.v := true;
    nLA.p := il;
    nLA.g := op[il].gen;
    op[il].iss := true;
  endif;
  if ist != NOPS then
    nSA.v := true;
    nSA.p := ist;
    nSA.g := op[ist].gen;
    op[ist].iss := true;
  else
    undefine nSA;
    nSA.v := false;
  endif;

  -- mispredict or flush kills from kt on, also the op arriving in A next cycle
  if kt != NOPS then
    for q: pos_t do
      if q >= kt & op[q].live then
        assert !op[q].committed "killed a committed op";
        g := op[q].gen;
        clear_op(q);
        op[q].gen := !g;
      endif;
    endfor;
    if nM.v & nM.p >= kt then undefine nM; nM.v := false; endif;
    if nW.v & nW.p >= kt then undefine nW; nW.v := false; endif;
    if nSM.v & nSM.p >= kt then drop_slot(nSM); endif;
    if nSC.v & nSC.p >= kt then drop_slot(nSC); endif;
    if nrep.v & nrep.p >= kt then drop_slot(nrep); endif;
    if nsr != NOPS & nsr >= kt then nsr := NOPS; endif;
    disp := kt;
  endif;
  killA := kt;

  -- allocation, one op a cycle in program order
  if kt != NOPS | il != NOPS | ist != NOPS then progress := true; endif;
  if kt = NOPS & disp < NOPS then
    progress := true;
    g := op[disp].gen;
    new_op(disp, g, flt);
    disp := disp + 1;
  endif;

  ldA := nLA;
  ldM := nM;
  ldW := nW;
  stA := nSA;
  stM := nSM;
  stC := nSC;
  rep := nrep;
  srreg := nsr;
  resv0 := resv1;
  resv1 := !slot_free;

  -- with every input limited, a long stretch with empty pipes and no progress is a hang
  if progress | ldA.v | ldM.v | ldW.v | stA.v | stM.v | stC.v then
    quiet := 0;
  else
    assert quiet < WATCHDOG "hang: no commit, completion, drain or issue";
    quiet := quiet + 1;
  endif;
end;

function finished(): boolean;
begin
  return disp = NOPS & forall p: pos_t do
    op[p].live & op[p].committed & (kind[p] != K_ST | op[p].drained)
  endforall;
end;

-- a cycle with its nondeterministic inputs

ruleset il: pref_t; ist: pref_t; ans: answer_t; rf: boolean; rdy: boolean do
rule "cycle"
  ans != A_NACK
  & !finished()
  & (il = NOPS | (is_ld(il) & !op[il].iss & !resv1))
  & (ist = NOPS | (is_st(ist) & !op[ist].iss))
  & (delay_left > 0 | il != NOPS | resv1
     | !exists q: pos_t do is_ld(q) & !op[q].iss endexists)
  & (delay_left > 0 | ist != NOPS
     | !exists q: pos_t do is_st(q) & !op[q].iss endexists)
  & (ans = A_HIT | (ldW.v & !ldW.fault & !ldW.hold & ldW.fsrc = NOPS & ldW.psrc = NOPS & !pend_nack))
  & (ans != A_HIT | !ldW.v | ldW.fault | ldW.hold | ldW.fsrc != NOPS | ldW.psrc != NOPS | ldW.lp | pend_nack)
  & (!rf | owed | (ldW.v & !ldW.fault & !ldW.hold & ldW.fsrc = NOPS & ldW.psrc = NOPS & ans = A_MISS & !pend_nack))
  & (rf | !owed | owedage < REFILL_DELAY)
  & (rdy | (stall_left > 0 & exists s: pos_t do is_st(s) & op[s].committed & !op[s].drained endexists))
==>
begin
  if il = NOPS & !resv1 & exists q: pos_t do is_ld(q) & !op[q].iss endexists then
    delay_left := delay_left - 1;
  elsif ist = NOPS & exists q: pos_t do is_st(q) & !op[q].iss endexists then
    delay_left := delay_left - 1;
  endif;
  if !rdy then stall_left := stall_left - 1; endif;
  cycle(il, ist, ans, rf, rdy);
end;
end;

-- inputs that the environment raises a limited number of times, taken by the next cycle

ruleset m: mask_t do
rule "remote write"
  rw_left > 0 & pend_inv = 0 & !finished()
==>
begin
  pend_inv := m;
  rw_left := rw_left - 1;
end;
end;

rule "eviction"
  ev_left > 0 & pend_inv = 0 & present & !finished()
==>
begin
  pend_inv := 4;
  ev_left := ev_left - 1;
end;

ruleset p: pos_t do
rule "mispredict"
  mp_left > 0 & pend_mp = NOPS & p > 0 & op[p].live
  & forall q: pos_t do q < p | !op[q].live | !op[q].committed endforall
==>
begin
  pend_mp := p;
  mp_left := mp_left - 1;
end;
end;

rule "nack"
  nack_left > 0 & !pend_nack & !finished()
==>
begin
  pend_nack := true;
  nack_left := nack_left - 1;
end;

rule "fault"
  fault_left > 0 & !finished()
==>
begin
  pend_fault := true;
  fault_left := fault_left - 1;
end;

-- programs of two loads, one store and one fence over two bytes of a line

ruleset ps: pos_t; pf: 1..NOPS-1; m0: mask_t; m1: mask_t; ms: mask_t; fk: 0..0 do
startstate "program"
  for p: pos_t do kind[p] := K_LD; endfor;
  kind[ps] := K_ST;
  if ps = pf then
    -- the same program as a later start, merged by the checker
    kind[(pf % (NOPS - 1)) + 1] := K_FN;
  else
    kind[pf] := K_FN;
  endif;
  for p: pos_t do mask[p] := 1; endfor;
  -- the two bytes are symmetric, so the store takes byte 0 or both
  mask[ps] := ms;
  if ms = 2 then mask[ps] := 1; endif;
  for p: pos_t do
      if kind[p] = K_LD then
        if exists q: pos_t do q < p & kind[q] = K_LD endexists then
          mask[p] := m1;
        else
          mask[p] := m0;
        endif;
      endif;
    endfor;
  fpr := fk != 2;
  fpw := fk != 1;
  for p: pos_t do
    undefine op[p];
    op[p].live := false;
    op[p].gen := false;
  endfor;
  disp := 0;
  undefine ldA; ldA.v := false;
  undefine ldM; ldM.v := false;
  undefine ldW; ldW.v := false;
  undefine stA; stA.v := false;
  undefine stM; stM.v := false;
  undefine stC; stC.v := false;
  undefine rep; rep.v := false;
  resv0 := false;
  resv1 := false;
  killA := NOPS;
  srreg := NOPS;
  present := false;
  owed := false;
  owedage := 0;
  for b: byte_t do mem[b] := 0; seen[b] := 0; ffloor[b] := 0; endfor;
  rw_left := REMOTE_WRITES;
  ev_left := EVICTIONS;
  nack_left := NACKS;
  mp_left := MISPREDICTS;
  fault_left := FAULTS;
  pend_inv := 0;
  pend_mp := NOPS;
  pend_nack := false;
  pend_fault := false;
  delay_left := CORE_DELAYS;
  stall_left := STORE_STALLS;
  quiet := 0;
end;
end;

rule "finished"
  finished()
==>
begin
end;
