-- =============================================================================
-- dsc_replay_pipe.m : scheduler and replay pipeline, cycle by cycle
-- =============================================================================

-- One thread, five uops in program order (age = index):
--   0 L0 load, 1 D0 dependent of L0, 2 B branch, 3 L1 load, 4 D1 dependent of L1.
-- The start states pick the kinds and the source edges that differ.

const
  -- earlier timing, 1 = in use: late wakeup from select+3 (a load's fill
  -- from t+6), resolution from select+3
  OldLateWake       : 0;
  OldResolve        : 0;

  -- review fixes, 1 = in place
  FixReadyPoison    : 1;
  FixKillReserved   : 1;
  FixDropCancelled  : 1;
  FixFreeBit        : 1;

  -- late wakeup and cancel of one tag in one cycle: 1 = the wakeup wins
  WakeWinsCancel    : 1;

  NumUops           : 5;
  PoisonWidth       : 4;
  LoadOutcomeLat    : 5;
  CompleteMinLat    : 3;
  ResolveMinLat     : (OldResolve = 1 ? 3 : 4);
  LateWakeMinLat    : (OldLateWake = 1 ? 3 : 7);
  FillMinLat        : (OldLateWake = 1 ? 6 : 7);
  LatMul            : 3;
  ReserveDepth      : 3;
  BitLife           : 6;

  -- smallest bounds that hold (one less fails)
  ReissueBound      : 2;
  MaxStall          : 15;

  MaxAge            : 12;

type
  uop_t     : 0..NumUops-1;
  src_t     : 0..NumUops;
  opnd_t    : 0..1;
  bit_t     : 0..PoisonWidth-1;
  age_t     : 0..MaxAge;
  poison_t  : array[bit_t] of boolean;
  kind_t    : enum { KLoad, KAlu, KMul, KDiv, KBranch };
  stage_t   : enum { SNone, SWait, SIssued, SDone, SRetired };
  outcome_t : enum { OHit, OMiss, OConflict };
  extra_t   : 0..1;

  entry_r : record
    stage     : stage_t;
    rdy       : array[opnd_t] of boolean;
    opois     : array[opnd_t] of poison_t;
    ipois     : poison_t;
    cancelled : boolean;
    rwait     : 0..ReissueBound;
    comps     : 0..1;
  end;

  flight_r : record
    valid   : boolean;
    age     : age_t;
    pois    : poison_t;
    garbage : boolean;
    outcome : outcome_t;
    bit     : bit_t;
    late    : age_t;
  end;

  ready_r : record
    ready : boolean;
    pois  : poison_t;
  end;

  pbit_r : record
    busy  : boolean;
    owner : uop_t;
    life  : 0..BitLife;
  end;

  reserve_r : record
    valid   : boolean;
    owner   : uop_t;
    pois    : poison_t;
    garbage : boolean;
  end;

  act_r : record
    valid   : boolean;
    load    : uop_t;
    outcome : outcome_t;
    bit     : bit_t;
  end;

var
  kind     : array[uop_t] of kind_t;
  src      : array[uop_t] of array[opnd_t] of src_t;

  ent      : array[uop_t] of entry_r;
  ex       : array[uop_t] of flight_r;
  rt       : array[uop_t] of ready_r;
  value    : array[uop_t] of boolean;
  pb       : array[bit_t] of pbit_r;
  resv     : array[0..ReserveDepth-1] of reserve_r;
  act      : array[0..1] of act_r;

  conflicted : array[uop_t] of boolean;
  flushq   : boolean;
  repaired : boolean;
  dptr     : 0..NumUops;
  head     : 0..NumUops;
  stall    : 0..MaxStall;

-- =============================================================================
-- Poison helpers
-- =============================================================================

function meets(a: poison_t; b: poison_t): boolean;
begin
  return exists i: bit_t do a[i] & b[i] end;
end;

function pempty(a: poison_t): boolean;
begin
  return forall i: bit_t do !a[i] end;
end;

procedure pzero(var a: poison_t);
begin
  for i: bit_t do a[i] := false; end;
end;

procedure punion(var a: poison_t; b: poison_t);
begin
  for i: bit_t do a[i] := a[i] | b[i]; end;
end;

procedure premove(var a: poison_t; m: poison_t);
begin
  for i: bit_t do a[i] := a[i] & !m[i]; end;
end;

-- value of a source operand at execute
function src_valid(s: src_t): boolean;
begin
  if s = NumUops then return true; end;
  return value[s];
end;

function all_ready(u: uop_t): boolean;
begin
  return forall o: opnd_t do ent[u].rdy[o] end;
end;

-- =============================================================================
-- Table updates
-- =============================================================================

procedure free_bit(b: bit_t);
begin
  pb[b].busy := false;
  undefine pb[b].owner;
  undefine pb[b].life;
end;

procedure drop_flight(u: uop_t);
begin
  undefine ex[u];
  ex[u].valid := false;
end;

procedure kill_reservations(u: uop_t);
begin
  for k: 0..ReserveDepth-1 do
    if resv[k].valid & resv[k].owner = u then
      undefine resv[k];
      resv[k].valid := false;
    end;
  end;
end;

-- a uop reaches its entry again, ready for dispatch
procedure reset_uop(u: uop_t);
begin
  undefine ent[u];
  ent[u].stage := SNone;
  drop_flight(u);
  rt[u].ready := false;
  pzero(rt[u].pois);
  value[u] := false;
end;

-- wake every waiting operand on tag t with poison p
procedure wake(t: uop_t; p: poison_t);
begin
  for u: uop_t do
    if ent[u].stage = SWait | ent[u].stage = SIssued then
      for o: opnd_t do
        if src[u][o] = t & !ent[u].rdy[o] then
          ent[u].rdy[o] := true;
          ent[u].opois[o] := p;
          if FixReadyPoison = 0 then pzero(ent[u].opois[o]); end;
        end;
      end;
    end;
  end;
end;

procedure set_ready(t: uop_t; p: poison_t; valid: boolean);
begin
  rt[t].ready := true;
  rt[t].pois := p;
  if FixReadyPoison = 0 then pzero(rt[t].pois); end;
  value[t] := valid;
  wake(t, p);
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

procedure cycle(oa: outcome_t; ob: outcome_t; extra: extra_t; disp: boolean;
                mispredict: boolean);
var
  clearm     : poison_t;
  cancelm    : poison_t;
  freem      : poison_t;
  startfree  : poison_t;
  busytag    : array[uop_t] of boolean;
  latewake   : array[uop_t] of boolean;
  complete   : array[uop_t] of boolean;
  resolve    : array[uop_t] of boolean;
  lwvalue    : array[uop_t] of boolean;
  ldsel      : 0..2;
  i0pick     : src_t;
  brpick     : src_t;
  b          : bit_t;
  found      : boolean;
  retired    : boolean;
  flushnext  : boolean;
  nextact    : array[0..1] of act_r;
  n          : 0..2;
  p          : poison_t;
  g          : boolean;
  o          : outcome_t;
begin
  -- masks on the poison port, from the outcomes of the previous cycle
  pzero(clearm);
  pzero(cancelm);
  pzero(freem);
  for k: 0..1 do
    if act[k].valid then
      if act[k].outcome = OHit then
        clearm[act[k].bit] := true;
      else
        cancelm[act[k].bit] := true;
      end;
      freem[act[k].bit] := true;
    end;
  end;
  for i: bit_t do startfree[i] := !pb[i].busy; end;
  for u: uop_t do
    busytag[u] := false;
    latewake[u] := false;
    complete[u] := false;
    resolve[u] := false;
    lwvalue[u] := false;
  end;
  flushnext := false;

  -- squash younger than the branch, accepted last cycle
  if flushq then
    for u: uop_t do
      if u > 2 then
        for i: bit_t do
          if pb[i].busy & pb[i].owner = u & FixFreeBit = 1 then
            cover true "squashed load frees its bit";
            freem[i] := true;
          end;
        end;
        kill_reservations(u);
        reset_uop(u);
      end;
    end;
    dptr := 3;
    flushq := false;
  end;

  -- reports presented by the cluster (it has not seen this cycle's masks)
  for u: uop_t do
    if ex[u].valid then
      switch kind[u]
      case KAlu, KMul:
        if ex[u].age = CompleteMinLat then complete[u] := true; end;
      case KBranch:
        if ex[u].age = ResolveMinLat then
          resolve[u] := true;
          -- the front end redirects on every presented resolution
          if ex[u].garbage then
            error "resolution computed from a missed load reached the front end";
          end;
        end;
      case KDiv:
        if ex[u].age = ex[u].late then
          latewake[u] := true;
          lwvalue[u] := !ex[u].garbage;
          complete[u] := true;
        end;
      case KLoad:
        if ex[u].outcome = OMiss & ex[u].age = ex[u].late then
          latewake[u] := true;
          lwvalue[u] := !ex[u].garbage;
          complete[u] := true;
        end;
      end;
    end;
  end;

  -- engine accepts reports not meeting a cancel
  for u: uop_t do
    if complete[u] | resolve[u] then
      if meets(ex[u].pois, cancelm) then
        cover true "report dropped by a cancel in its cycle";
        complete[u] := false;
        resolve[u] := false;
      else
        if ent[u].stage != SIssued then
          error "report for a uop that is not in flight";
        end;
        if ex[u].garbage then
          error "uop completed with the value of a missed load";
        end;
        if ent[u].comps = 1 then error "uop completed twice"; end;
        ent[u].comps := 1;
        ent[u].stage := SDone;
        undefine ent[u].ipois;
        undefine ent[u].opois;
        undefine ent[u].rdy;
        if resolve[u] & mispredict & !repaired then
          cover exists v: uop_t do v > 2 & kind[v] = KLoad & ex[v].valid end
            "mispredict with a younger load in flight";
          flushnext := true;
          repaired := true;
        end;
        if !latewake[u] then drop_flight(u); end;
      end;
    end;
  end;

  -- outcomes acting this cycle, the load's own transition
  for k: 0..1 do
    if act[k].valid then
      if ent[act[k].load].stage = SIssued & ex[act[k].load].valid then
        switch act[k].outcome
        case OHit:
          if ent[act[k].load].comps = 1 then error "load completed twice"; end;
          ent[act[k].load].comps := 1;
          ent[act[k].load].stage := SDone;
          undefine ent[act[k].load].ipois;
          undefine ent[act[k].load].opois;
          undefine ent[act[k].load].rdy;
          drop_flight(act[k].load);
        case OMiss:
          -- waits for the fill, which carries no poison
          undefine ex[act[k].load].bit;
        case OConflict:
          ent[act[k].load].stage := SWait;
          ent[act[k].load].cancelled := true;
          ent[act[k].load].rwait := 0;
          undefine ent[act[k].load].ipois;
          drop_flight(act[k].load);
        end;
      end;
    end;
  end;

  -- cancel: entries, flights and reservations
  for u: uop_t do
    if ent[u].stage = SIssued & !isundefined(ent[u].ipois[0]) then
      if meets(ent[u].ipois, cancelm) then
        for i: bit_t do
          if pb[i].busy & pb[i].owner = u & FixFreeBit = 1 then
            cover true "cancelled load frees its bit";
            freem[i] := true;
          end;
        end;
        cover kind[u] = KMul & exists k: 0..ReserveDepth-1 do
          resv[k].valid & resv[k].owner = u end
          "reserved broadcast killed by a cancel";
        cover kind[u] = KBranch "branch cancelled before its resolution";
        cover kind[u] = KDiv "late-wakeup uop cancelled";
        ent[u].stage := SWait;
        ent[u].cancelled := true;
        ent[u].rwait := 0;
        undefine ent[u].ipois;
        if FixDropCancelled = 1 then drop_flight(u); end;
        if FixKillReserved = 1 then kill_reservations(u); end;
      end;
    end;
    if ent[u].stage = SWait | ent[u].stage = SIssued then
      for o: opnd_t do
        if ent[u].rdy[o] then
          if meets(ent[u].opois[o], cancelm) then
            ent[u].rdy[o] := false;
            undefine ent[u].opois[o];
          else
            premove(ent[u].opois[o], clearm);
          end;
        end;
      end;
      if ent[u].stage = SIssued then premove(ent[u].ipois, clearm); end;
    end;
    if ex[u].valid then premove(ex[u].pois, clearm); end;
  end;
  for k: 0..ReserveDepth-1 do
    if resv[k].valid then premove(resv[k].pois, clearm); end;
  end;

  -- cancel and clear in the ready table
  for t: uop_t do
    if rt[t].ready then
      if meets(rt[t].pois, cancelm) then
        rt[t].ready := false;
        pzero(rt[t].pois);
        busytag[t] := true;
      else
        premove(rt[t].pois, clearm);
      end;
    end;
  end;

  -- select: loads on LD0 and LD1, oldest ready on I0, branch on I3
  ldsel := 0;
  i0pick := NumUops;
  brpick := NumUops;
  for u: uop_t do
    if ent[u].stage = SWait & all_ready(u) then
      switch kind[u]
      case KLoad:
        ldsel := ldsel + 1;
        if ldsel = 1 then o := oa; else o := ob; end;

        -- the LSQ answers a load with a conflict at most once
        if o = OConflict & conflicted[u] then o := OHit; end;
        cover exists k: 0..1 do
          act[k].valid & act[k].load = u & act[k].outcome = OConflict end
          "conflicted load reissued in its outcome cycle";
        if o = OConflict then conflicted[u] := true; end;
        found := false;
        for i: bit_t do
          if !found & startfree[i] & !pb[i].busy then
            found := true;
            b := i;
          end;
        end;
        if !found then error "load waits for a poison bit"; end;
        if ex[u].valid then error "uop selected while an earlier issue is in flight"; end;
        pb[b].busy := true;
        pb[b].owner := u;
        pb[b].life := 0;
        ent[u].stage := SIssued;
        pzero(ent[u].ipois);
        for q: opnd_t do punion(ent[u].ipois, ent[u].opois[q]); end;
        undefine ex[u];
        ex[u].valid := true;
        ex[u].age := 0;
        ex[u].pois := ent[u].ipois;
        ex[u].garbage := !(forall q: opnd_t do src_valid(src[u][q]) end);
        ex[u].outcome := o;
        ex[u].bit := b;
        if o = OMiss then ex[u].late := FillMinLat + extra; end;
        ent[u].cancelled := false;
        undefine ent[u].rwait;
      case KAlu:
        if i0pick = NumUops & !resv[0].valid then i0pick := u; end;
      case KMul:
        if i0pick = NumUops & !resv[LatMul-1].valid then i0pick := u; end;
      case KDiv:
        if i0pick = NumUops then i0pick := u; end;
      case KBranch:
        if brpick = NumUops then brpick := u; end;
      end;
    end;
  end;
  for u: uop_t do
    if u = i0pick | u = brpick then
      if ex[u].valid then error "uop selected while an earlier issue is in flight"; end;
      ent[u].stage := SIssued;
      pzero(ent[u].ipois);
      for q: opnd_t do punion(ent[u].ipois, ent[u].opois[q]); end;
      undefine ex[u];
      ex[u].valid := true;
      ex[u].age := 0;
      ex[u].pois := ent[u].ipois;
      ex[u].garbage := !(forall q: opnd_t do src_valid(src[u][q]) end);
      ent[u].cancelled := false;
      undefine ent[u].rwait;
      switch kind[u]
      case KAlu:
        resv[0].valid := true;
        resv[0].owner := u;
        resv[0].pois := ex[u].pois;
        resv[0].garbage := ex[u].garbage;
      case KMul:
        resv[LatMul-1].valid := true;
        resv[LatMul-1].owner := u;
        resv[LatMul-1].pois := ex[u].pois;
        resv[LatMul-1].garbage := ex[u].garbage;
      case KDiv:
        ex[u].late := LateWakeMinLat + extra;
      else
      end;
    end;
  end;

  -- broadcasts: I0 reservation, loads at select+2
  if resv[0].valid then
    set_ready(resv[0].owner, resv[0].pois, !resv[0].garbage);
  end;
  for u: uop_t do
    if kind[u] = KLoad & ex[u].valid then
      if ex[u].age = 2 then
        p := ex[u].pois;
        p[ex[u].bit] := true;
        set_ready(u, p, ex[u].outcome = OHit & !ex[u].garbage);
      end;
    end;
  end;

  -- late wakeups carry no poison
  cover !pempty(clearm) & !pempty(cancelm) "clear and cancel in one cycle";
  for u: uop_t do
    if latewake[u] then
      value[u] := lwvalue[u];
      if WakeWinsCancel = 1 | !busytag[u] then
        pzero(p);
        set_ready(u, p, lwvalue[u]);
      end;
      if ex[u].valid then drop_flight(u); end;
    end;
  end;

  -- dispatch reads the ready table after this cycle's updates
  if disp & dptr < NumUops then
    undefine ent[dptr];
    ent[dptr].stage := SWait;
    ent[dptr].cancelled := false;
    ent[dptr].comps := 0;
    for q: opnd_t do
      if src[dptr][q] = NumUops then
        ent[dptr].rdy[q] := true;
        pzero(ent[dptr].opois[q]);
      elsif rt[src[dptr][q]].ready then
        ent[dptr].rdy[q] := true;
        ent[dptr].opois[q] := rt[src[dptr][q]].pois;
        cover !pempty(rt[src[dptr][q]].pois) "dispatch copies ready poison";
        cover !pempty(rt[src[dptr][q]].pois) & src[dptr][q] < NumUops &
          ex[src[dptr][q]].valid & ex[src[dptr][q]].age = 2 &
          kind[src[dptr][q]] = KLoad
          "dispatch meets a load broadcast";
      else
        ent[dptr].rdy[q] := false;
      end;
    end;
    dptr := dptr + 1;
  end;

  -- in-order retire
  retired := false;
  -- nothing younger than a mispredicted branch commits before the flush
  while head < NumUops & ent[head].stage = SDone & !(flushnext & head > 2) do
    if ent[head].comps != 1 then error "retire without one completion"; end;
    if ex[head].valid then error "retire with work in flight"; end;
    if !value[head] & kind[head] != KBranch then
      error "retired a uop whose value is invalid";
    end;
    ent[head].stage := SRetired;
    head := head + 1;
    retired := true;
  end;
  -- progress is counted while a dispatched uop waits to retire
  if retired | head = dptr then
    stall := 0;
  elsif stall = MaxStall then
    error "no retire within MaxStall cycles";
  else
    stall := stall + 1;
  end;

  -- outcomes presented this cycle act in the next
  n := 0;
  for k: 0..1 do
    undefine nextact[k];
    nextact[k].valid := false;
  end;
  for u: uop_t do
    if kind[u] = KLoad & ex[u].valid & ent[u].stage = SIssued then
      if ex[u].age = LoadOutcomeLat then
        nextact[n].valid := true;
        nextact[n].load := u;
        nextact[n].outcome := ex[u].outcome;
        nextact[n].bit := ex[u].bit;
        n := n + 1;
      end;
    end;
  end;
  act := nextact;
  flushq := flushnext;

  -- free the bits of this cycle, reusable from the next
  for i: bit_t do
    if freem[i] then
      free_bit(i);
    elsif pb[i].busy then
      if pb[i].life = BitLife then
        error "poison bit held past its window";
      end;
      pb[i].life := pb[i].life + 1;
    end;
  end;

  -- reissue bound of cancelled uops
  for u: uop_t do
    if ent[u].stage = SWait & ent[u].cancelled then
      if all_ready(u) then
        cover ent[u].rwait + 1 = ReissueBound "reissue waits the full bound";
        if ent[u].rwait = ReissueBound then
          error "cancelled uop not reissued within ReissueBound";
        end;
        ent[u].rwait := ent[u].rwait + 1;
      else
        ent[u].rwait := 0;
      end;
    end;
  end;

  -- advance flights and reservations
  for u: uop_t do
    if ex[u].valid then
      if ex[u].age = MaxAge then error "flight never reported"; end;
      ex[u].age := ex[u].age + 1;
    end;
  end;
  for k: 0..ReserveDepth-2 do resv[k] := resv[k+1]; end;
  undefine resv[ReserveDepth-1];
  resv[ReserveDepth-1].valid := false;
end;

-- =============================================================================
-- Start states: kinds of D0 and D1, source of B, L1 and D1
-- =============================================================================

ruleset k0: 0..2; k1: 0..2; bsrc: 0..1; lsrc: 0..1; dsrc: 0..1 do
  startstate "program"
  begin
    kind[0] := KLoad;
    kind[1] := (k0 = 0 ? KAlu : (k0 = 1 ? KMul : KDiv));
    kind[2] := KBranch;
    kind[3] := KLoad;
    kind[4] := (k1 = 0 ? KAlu : (k1 = 1 ? KMul : KDiv));
    for u: uop_t do
      for o: opnd_t do src[u][o] := NumUops; end;
    end;
    src[1][0] := 0;
    src[2][0] := (bsrc = 0 ? 0 : 1);
    if lsrc = 1 then src[3][0] := 0; end;
    src[4][0] := 3;
    if dsrc = 1 then src[4][1] := 1; end;
    for u: uop_t do reset_uop(u); end;
    for i: bit_t do free_bit(i); end;
    for k: 0..ReserveDepth-1 do
      undefine resv[k];
      resv[k].valid := false;
    end;
    for k: 0..1 do
      undefine act[k];
      act[k].valid := false;
    end;
    for u: uop_t do conflicted[u] := false; end;
    flushq := false;
    repaired := false;
    dptr := 0;
    head := 0;
    stall := 0;
  end;
end;

-- =============================================================================
-- Clock
-- =============================================================================

function load_waits(): boolean;
begin
  return exists u: uop_t do kind[u] = KLoad & ent[u].stage = SWait end;
end;

function late_waits(): boolean;
begin
  return exists u: uop_t do
    (kind[u] = KLoad | kind[u] = KDiv) & ent[u].stage = SWait
  end;
end;

function branch_flies(): boolean;
begin
  return ex[2].valid & !repaired;
end;

ruleset oa: outcome_t; ob: outcome_t; extra: extra_t; disp: boolean;
        mispredict: boolean do
  rule "cycle"
    head < NumUops &
    (oa = OHit | load_waits()) &
    (ob = OHit | load_waits()) &
    (extra = 0 | late_waits()) &
    (!disp | dptr < NumUops) &
    (!mispredict | branch_flies())
  ==>
  begin
    cycle(oa, ob, extra, disp, mispredict);
  end;
end;

rule "drained"
  head = NumUops
==>
begin
end;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "ready tag without poison holds a valid value"
  forall t: uop_t do
    (rt[t].ready & pempty(rt[t].pois)) -> value[t]
  end;

invariant "poison in the ready table names a busy bit"
  forall t: uop_t do forall i: bit_t do
    (rt[t].ready & rt[t].pois[i]) -> pb[i].busy
  end end;

invariant "poison of an operand or an issued uop names a busy bit"
  forall u: uop_t do forall i: bit_t do
    ((ent[u].stage = SWait | ent[u].stage = SIssued) ->
       forall o: opnd_t do (ent[u].rdy[o] -> !ent[u].opois[o][i] | pb[i].busy) end)
    &
    (ex[u].valid -> (!ex[u].pois[i] | pb[i].busy))
  end end;

invariant "a busy bit belongs to a load in flight"
  forall i: bit_t do
    pb[i].busy ->
      (kind[pb[i].owner] = KLoad & ex[pb[i].owner].valid &
       ex[pb[i].owner].bit = i)
  end;

invariant "retired in order"
  forall u: uop_t do
    (ent[u].stage = SRetired) = (u < head)
  end;

invariant "drained with every bit free"
  head = NumUops -> forall i: bit_t do !pb[i].busy end;
