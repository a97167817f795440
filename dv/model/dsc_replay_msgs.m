-- =============================================================================
-- dsc_replay_msgs.m : replay messages between scheduler, LSQ and cluster
-- =============================================================================

-- One thread, four uops in program order (age = index):
--   0 L0 load, 1 D0 on L0 (ALU or divide with late wakeup), 2 B branch on
--   L0 or D0, 3 L1 load on L0.
-- Each unit takes its messages in order from one inbox, and a sender waits
-- while the inbox is full. A flush is seen by every unit in one step, as on
-- the flush port.

const
  -- earlier timing, 1 = in use: a late wakeup or a resolution may be sent
  -- in the cycle its poison is cancelled, before the cluster has seen it
  OldLateWake       : 0;
  OldResolve        : 0;

  -- review fixes, 1 = in place
  FixReadyPoison    : 1;
  FixDropCancelled  : 1;
  FixFreeBit        : 1;

  NumUops           : 4;
  PoisonWidth       : 2;
  InboxDepth        : 5;

type
  uop_t     : 0..NumUops-1;
  src_t     : 0..NumUops;
  bit_t     : 0..PoisonWidth-1;
  inst_t    : 0..1;
  slot_t    : 0..InboxDepth-1;
  count_t   : 0..InboxDepth;
  poison_t  : array[bit_t] of boolean;
  kind_t    : enum { KLoad, KAlu, KDiv, KBranch };
  stage_t   : enum { SNone, SWait, SIssued, SDone, SRetired };
  outcome_t : enum { OHit, OMiss, OConflict };
  bitst_t   : enum { BFree, BPending, BActing };

  msg_t : enum {
    MLoadIssue,   -- scheduler to LSQ
    MIssue,       -- scheduler to cluster
    MClear,       -- poison port, clear mask
    MCancel,      -- poison port, cancel mask
    MOutcome,     -- LSQ to scheduler
    MFill,        -- LSQ to scheduler: late wakeup and completion of a miss
    MComplete,    -- cluster to scheduler
    MLateWake,    -- cluster to scheduler: late wakeup and late completion
    MResolve      -- cluster to scheduler and front end
  };

  message_r : record
    kind    : msg_t;
    uop     : uop_t;
    inst    : inst_t;
    bit     : bit_t;
    pois    : poison_t;
    outcome : outcome_t;
    garbage : boolean;
  end;

  inbox_r : record
    count : count_t;
    slot  : array[slot_t] of message_r;
  end;

  sched_r : record
    stage     : stage_t;
    inst      : inst_t;
    rdy       : boolean;
    opois     : poison_t;
    ipois     : poison_t;
    bit       : bit_t;
    broadcast : boolean;
  end;

  pbit_r : record
    state   : bitst_t;
    owner   : uop_t;
    cancel  : boolean;
    ack_ex  : boolean;
    ack_lsq : boolean;
  end;

  lsq_r : record
    busy     : boolean;
    inst     : inst_t;
    bit      : bit_t;
    pois     : poison_t;
    outcome  : outcome_t;
    answered : boolean;
    own_seen : boolean;
  end;

  flight_r : record
    busy    : boolean;
    inst    : inst_t;
    pois    : poison_t;
    garbage : boolean;
  end;

  ready_r : record
    ready : boolean;
    pois  : poison_t;
  end;

var
  kind     : array[uop_t] of kind_t;
  src      : array[uop_t] of src_t;

  sched    : array[uop_t] of sched_r;
  rt       : array[uop_t] of ready_r;
  value    : array[uop_t] of boolean;
  pb       : array[bit_t] of pbit_r;
  lsq      : array[uop_t] of lsq_r;
  ex       : array[uop_t] of flight_r;

  to_sched : inbox_r;
  to_lsq   : inbox_r;
  to_ex    : inbox_r;

  conflicted : array[uop_t] of boolean;
  repaired : boolean;
  dptr     : 0..NumUops;
  head     : 0..NumUops;

-- =============================================================================
-- Helpers
-- =============================================================================

function meets_bit(a: poison_t; b: bit_t): boolean;
begin
  return a[b];
end;

function pempty(a: poison_t): boolean;
begin
  return forall i: bit_t do !a[i] end;
end;

procedure pzero(var a: poison_t);
begin
  for i: bit_t do a[i] := false; end;
end;

function src_valid(s: src_t): boolean;
begin
  if s = NumUops then return true; end;
  return value[s];
end;

procedure send(var box: inbox_r; m: message_r);
begin
  if box.count = InboxDepth then error "inbox overflow"; end;
  box.slot[box.count] := m;
  box.count := box.count + 1;
end;

procedure pop(var box: inbox_r);
begin
  for k: slot_t do
    if k + 1 < box.count then box.slot[k] := box.slot[k+1]; end;
  end;
  box.count := box.count - 1;
  undefine box.slot[box.count];
end;

-- drop every message of a squashed uop, keeping poison messages
procedure purge(var box: inbox_r; young: uop_t);
var
  kept : inbox_r;
begin
  undefine kept;
  kept.count := 0;
  for k: slot_t do
    if k < box.count then
      if box.slot[k].kind = MClear | box.slot[k].kind = MCancel |
         box.slot[k].uop <= young then
        kept.slot[kept.count] := box.slot[k];
        kept.count := kept.count + 1;
      end;
    end;
  end;
  box := kept;
end;

procedure wake(t: uop_t; p: poison_t);
begin
  for u: uop_t do
    if sched[u].stage = SWait & src[u] = t & !sched[u].rdy then
      sched[u].rdy := true;
      sched[u].opois := p;
    end;
  end;
end;

procedure set_ready(t: uop_t; p: poison_t; valid: boolean);
begin
  rt[t].ready := true;
  rt[t].pois := p;
  if FixReadyPoison = 0 then pzero(rt[t].pois); end;
  value[t] := valid;
  wake(t, rt[t].pois);
end;

procedure complete(u: uop_t);
begin
  sched[u].stage := SDone;
  undefine sched[u].rdy;
  undefine sched[u].opois;
  undefine sched[u].ipois;
  undefine sched[u].bit;
  undefine sched[u].broadcast;
end;

-- =============================================================================
-- Poison port: the scheduler acts on an outcome
-- =============================================================================

procedure poison_act(b: bit_t; is_cancel: boolean);
var
  m : message_r;
begin
  for u: uop_t do
    if sched[u].stage = SIssued & meets_bit(sched[u].ipois, b) then
      if is_cancel then
        -- a cancelled load gives up its own bit at once
        if kind[u] = KLoad & pb[sched[u].bit].state = BPending &
           pb[sched[u].bit].owner = u & FixFreeBit = 1 then
          undefine pb[sched[u].bit];
          pb[sched[u].bit].state := BFree;
        end;
        sched[u].stage := SWait;
        sched[u].rdy := false;
        undefine sched[u].opois;
        undefine sched[u].ipois;
        undefine sched[u].bit;
        undefine sched[u].broadcast;
      else
        sched[u].ipois[b] := false;
        sched[u].opois[b] := false;
      end;
    elsif sched[u].stage = SWait & sched[u].rdy then
      if meets_bit(sched[u].opois, b) then
        if is_cancel then
          sched[u].rdy := false;
          undefine sched[u].opois;
        else
          sched[u].opois[b] := false;
        end;
      end;
    end;
    if rt[u].ready & meets_bit(rt[u].pois, b) then
      if is_cancel then
        rt[u].ready := false;
        pzero(rt[u].pois);
      else
        rt[u].pois[b] := false;
      end;
    end;
  end;

  pb[b].state := BActing;
  pb[b].cancel := is_cancel;
  pb[b].ack_ex := false;
  pb[b].ack_lsq := false;
  undefine pb[b].owner;

  undefine m;
  m.kind := (is_cancel ? MCancel : MClear);
  m.bit := b;
  send(to_ex, m);
  send(to_lsq, m);
end;

procedure bit_ack(b: bit_t; from_ex: boolean);
begin
  if pb[b].state != BActing then error "poison message for a bit not acting"; end;
  if from_ex then pb[b].ack_ex := true; else pb[b].ack_lsq := true; end;
end;

-- flush port: squash every uop younger than the branch, in every unit
procedure flush_younger(branch: uop_t);
begin
  for u: uop_t do
    if u > branch then
      for i: bit_t do
        if pb[i].state = BPending & pb[i].owner = u then
          if FixFreeBit = 1 then
            undefine pb[i];
            pb[i].state := BFree;
          end;
        end;
      end;
      undefine sched[u];
      sched[u].stage := SNone;
      sched[u].inst := 0;
      rt[u].ready := false;
      pzero(rt[u].pois);
      value[u] := false;
      undefine lsq[u];
      lsq[u].busy := false;
      undefine ex[u];
      ex[u].busy := false;
    end;
  end;
  purge(to_sched, branch);
  purge(to_lsq, branch);
  purge(to_ex, branch);
  dptr := branch + 1;
end;

-- a report may leave the cluster once every bit of its poison is resolved
-- there; the old timing lets it leave while the bit's message is in flight
function may_report(p: poison_t; early: boolean): boolean;
begin
  if early then
    return forall i: bit_t do !p[i] | pb[i].state = BActing end;
  end;
  return pempty(p);
end;

-- =============================================================================
-- Start states
-- =============================================================================

ruleset k0: 0..1; bsrc: 0..1 do
  startstate "program"
  begin
    kind[0] := KLoad;
    kind[1] := (k0 = 0 ? KAlu : KDiv);
    kind[2] := KBranch;
    kind[3] := KLoad;
    src[0] := NumUops;
    src[1] := 0;
    src[2] := (bsrc = 0 ? 0 : 1);
    src[3] := 0;
    for u: uop_t do
      undefine sched[u];
      sched[u].stage := SNone;
      sched[u].inst := 0;
      rt[u].ready := false;
      pzero(rt[u].pois);
      value[u] := false;
      undefine lsq[u];
      lsq[u].busy := false;
      undefine ex[u];
      ex[u].busy := false;
      conflicted[u] := false;
    end;
    for i: bit_t do
      undefine pb[i];
      pb[i].state := BFree;
    end;
    undefine to_sched;
    to_sched.count := 0;
    undefine to_lsq;
    to_lsq.count := 0;
    undefine to_ex;
    to_ex.count := 0;
    repaired := false;
    dptr := 0;
    head := 0;
  end;
end;

-- =============================================================================
-- Scheduler: dispatch, select, speculative broadcast, retire
-- =============================================================================

rule "dispatch"
  dptr < NumUops
==>
begin
  sched[dptr].stage := SWait;
  if src[dptr] = NumUops then
    sched[dptr].rdy := true;
    pzero(sched[dptr].opois);
  elsif rt[src[dptr]].ready then
    sched[dptr].rdy := true;
    sched[dptr].opois := rt[src[dptr]].pois;
  else
    sched[dptr].rdy := false;
  end;
  dptr := dptr + 1;
end;

ruleset u: uop_t; o: outcome_t do
  rule "select"
    sched[u].stage = SWait & sched[u].rdy &
    to_ex.count < InboxDepth & to_lsq.count < InboxDepth &
    (o = OHit | kind[u] = KLoad) &
    (kind[u] != KLoad | exists i: bit_t do pb[i].state = BFree end)
  ==>
  var
    m : message_r;
    b : bit_t;
    found : boolean;
    oc : outcome_t;
  begin
    sched[u].stage := SIssued;
    sched[u].inst := (sched[u].inst = 0 ? 1 : 0);
    sched[u].ipois := sched[u].opois;
    undefine m;
    m.uop := u;
    m.inst := sched[u].inst;
    m.pois := sched[u].ipois;
    m.garbage := !src_valid(src[u]);
    if kind[u] = KLoad then
      found := false;
      for i: bit_t do
        if !found & pb[i].state = BFree then
          found := true;
          b := i;
        end;
      end;
      undefine pb[b];
      pb[b].state := BPending;
      pb[b].owner := u;
      sched[u].bit := b;
      sched[u].broadcast := false;
      oc := o;
      if oc = OConflict & conflicted[u] then oc := OHit; end;
      if oc = OConflict then conflicted[u] := true; end;
      m.kind := MLoadIssue;
      m.bit := b;
      m.outcome := oc;
      send(to_lsq, m);
    else
      m.kind := MIssue;
      send(to_ex, m);
      if kind[u] = KAlu then
        set_ready(u, sched[u].ipois, !m.garbage);
      end;
    end;
  end;
end;

-- a load wakes its dependents before its outcome
ruleset u: uop_t do
  rule "load speculative broadcast"
    kind[u] = KLoad & sched[u].stage = SIssued & !isundefined(sched[u].broadcast) &
    !sched[u].broadcast & lsq[u].busy & lsq[u].inst = sched[u].inst
  ==>
  var
    p : poison_t;
  begin
    sched[u].broadcast := true;
    p := sched[u].ipois;
    p[sched[u].bit] := true;
    set_ready(u, p, lsq[u].outcome = OHit & src_valid(src[u]));
  end;
end;

rule "retire"
  head < NumUops & sched[head].stage = SDone
==>
begin
  if !value[head] & kind[head] != KBranch then
    error "retired a uop whose value is invalid";
  end;
  sched[head].stage := SRetired;
  head := head + 1;
end;

-- =============================================================================
-- Scheduler inbox
-- =============================================================================

ruleset mp: boolean do
  rule "scheduler takes a message"
    to_sched.count > 0 &
    to_ex.count < InboxDepth & to_lsq.count < InboxDepth &
    (!mp | (to_sched.slot[0].kind = MResolve & !repaired))
  ==>
  var
    m : message_r;
    u : uop_t;
    dropped : boolean;
    p : poison_t;
  begin
    m := to_sched.slot[0];
    pop(to_sched);
    u := m.uop;
    switch m.kind
    case MOutcome:
      if sched[u].stage != SIssued | sched[u].inst != m.inst |
         kind[u] != KLoad | pb[m.bit].state != BPending |
         pb[m.bit].owner != u then
        error "outcome the scheduler does not expect";
      end;
      if !sched[u].broadcast then error "outcome before the load's broadcast"; end;
      switch m.outcome
      case OHit:
        poison_act(m.bit, false);
        complete(u);
      case OMiss:
        poison_act(m.bit, true);
      case OConflict:
        poison_act(m.bit, true);
        sched[u].stage := SWait;
        sched[u].rdy := true;
        sched[u].opois := sched[u].ipois;
        undefine sched[u].ipois;
        undefine sched[u].bit;
        undefine sched[u].broadcast;
      end;

    case MFill:
      if sched[u].stage != SIssued | sched[u].inst != m.inst |
         kind[u] != KLoad | sched[u].broadcast != true then
        error "fill the scheduler does not expect";
      end;
      pzero(p);
      set_ready(u, p, !m.garbage);
      complete(u);

    case MLateWake:
      -- the lane has no poison, so nothing can drop it here
      if sched[u].stage != SIssued | sched[u].inst != m.inst |
         kind[u] != KDiv then
        error "late wakeup the scheduler does not expect";
      end;
      pzero(p);
      set_ready(u, p, !m.garbage);
      complete(u);

    case MComplete, MResolve:
      dropped := false;
      for i: bit_t do
        if m.pois[i] then
          if pb[i].state = BActing & pb[i].cancel then
            dropped := true;
          elsif pb[i].state != BActing then
            error "report carries a poison bit that is not resolved";
          end;
        end;
      end;
      if !dropped then
        if sched[u].stage != SIssued | sched[u].inst != m.inst then
          error "report the scheduler does not expect";
        end;
        if m.garbage then error "uop completed with the value of a missed load"; end;
        complete(u);
        if m.kind = MResolve & mp then
          repaired := true;
          flush_younger(u);
        end;
      end;

    else
      error "message kind the scheduler does not take";
    end;
  end;
end;

-- =============================================================================
-- LSQ
-- =============================================================================

rule "LSQ takes a message"
  to_lsq.count > 0
==>
var
  m : message_r;
begin
  m := to_lsq.slot[0];
  pop(to_lsq);
  switch m.kind
  case MLoadIssue:
    if lsq[m.uop].busy then error "load issue to a busy LSQ entry"; end;
    lsq[m.uop].busy := true;
    lsq[m.uop].inst := m.inst;
    lsq[m.uop].bit := m.bit;
    lsq[m.uop].pois := m.pois;
    lsq[m.uop].outcome := m.outcome;
    lsq[m.uop].answered := false;
    lsq[m.uop].own_seen := false;
  case MClear, MCancel:
    for u: uop_t do
      if lsq[u].busy then
        if lsq[u].pois[m.bit] then
          if m.kind = MCancel & FixDropCancelled = 1 then
            undefine lsq[u];
            lsq[u].busy := false;
          else
            lsq[u].pois[m.bit] := false;
          end;
        elsif lsq[u].answered & !isundefined(lsq[u].bit) then
          if lsq[u].bit = m.bit then
            if m.kind != MCancel | lsq[u].outcome != OMiss then
              error "poison message for an answered load that is not a miss";
            end;
            lsq[u].own_seen := true;
          end;
        end;
      end;
    end;
    bit_ack(m.bit, false);
  else
    error "message kind the LSQ does not take";
  end;
end;

ruleset u: uop_t do
  rule "LSQ answers a load"
    lsq[u].busy & !lsq[u].answered & pempty(lsq[u].pois) &
    to_sched.count < InboxDepth &
    sched[u].stage = SIssued & sched[u].broadcast = true &
    sched[u].inst = lsq[u].inst
  ==>
  var
    m : message_r;
  begin
    undefine m;
    m.kind := MOutcome;
    m.uop := u;
    m.inst := lsq[u].inst;
    m.bit := lsq[u].bit;
    m.outcome := lsq[u].outcome;
    send(to_sched, m);
    if lsq[u].outcome = OMiss then
      lsq[u].answered := true;
    else
      undefine lsq[u];
      lsq[u].busy := false;
    end;
  end;

  rule "LSQ fills a miss"
    lsq[u].busy & lsq[u].answered & to_sched.count < InboxDepth &
    (lsq[u].own_seen | OldLateWake = 1)
  ==>
  var
    m : message_r;
  begin
    undefine m;
    m.kind := MFill;
    m.uop := u;
    m.inst := lsq[u].inst;
    m.garbage := false;
    send(to_sched, m);
    undefine lsq[u];
    lsq[u].busy := false;
  end;
end;

-- =============================================================================
-- Execution cluster and front end
-- =============================================================================

rule "cluster takes a message"
  to_ex.count > 0
==>
var
  m : message_r;
begin
  m := to_ex.slot[0];
  pop(to_ex);
  switch m.kind
  case MIssue:
    if ex[m.uop].busy then error "issue to a uop already in flight"; end;
    ex[m.uop].busy := true;
    ex[m.uop].inst := m.inst;
    ex[m.uop].pois := m.pois;
    ex[m.uop].garbage := m.garbage;
  case MClear, MCancel:
    for u: uop_t do
      if ex[u].busy then
        if ex[u].pois[m.bit] then
          if m.kind = MCancel & FixDropCancelled = 1 then
            undefine ex[u];
            ex[u].busy := false;
          else
            ex[u].pois[m.bit] := false;
          end;
        end;
      end;
    end;
    bit_ack(m.bit, true);
  else
    error "message kind the cluster does not take";
  end;
end;

ruleset u: uop_t do
  rule "cluster reports"
    ex[u].busy & to_sched.count < InboxDepth &
    may_report(ex[u].pois,
               kind[u] = KAlu |
               (kind[u] = KBranch & OldResolve = 1) |
               (kind[u] = KDiv & OldLateWake = 1))
  ==>
  var
    m : message_r;
  begin
    undefine m;
    m.uop := u;
    m.inst := ex[u].inst;
    m.pois := ex[u].pois;
    m.garbage := ex[u].garbage;
    switch kind[u]
    case KAlu:
      m.kind := MComplete;
    case KDiv:
      m.kind := MLateWake;
    case KBranch:
      m.kind := MResolve;
      -- the front end redirects on every resolution it sees
      if m.garbage then
        error "resolution computed from a missed load reached the front end";
      end;
    else
      error "load reported by the cluster";
    end;
    send(to_sched, m);
    undefine ex[u];
    ex[u].busy := false;
  end;
end;

-- a bit is reusable once both units have seen its mask and no report
-- carrying it waits for the scheduler (the same-cycle compare of the pipeline)
ruleset i: bit_t do
  rule "poison bit released"
    pb[i].state = BActing & pb[i].ack_ex & pb[i].ack_lsq &
    !(exists k: slot_t do
        k < to_sched.count &
        (to_sched.slot[k].kind = MComplete | to_sched.slot[k].kind = MResolve) &
        to_sched.slot[k].pois[i]
      end)
  ==>
  begin
    undefine pb[i];
    pb[i].state := BFree;
  end;
end;

rule "drained"
  head = NumUops & to_sched.count = 0 & to_lsq.count = 0 & to_ex.count = 0 &
  forall i: bit_t do pb[i].state = BFree end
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

invariant "a pending bit belongs to an issued load"
  forall i: bit_t do
    pb[i].state = BPending ->
      (sched[pb[i].owner].stage = SIssued & kind[pb[i].owner] = KLoad &
       sched[pb[i].owner].bit = i)
  end;

invariant "poison in the scheduler names a live bit"
  forall u: uop_t do forall i: bit_t do
    (rt[u].ready & rt[u].pois[i] -> pb[i].state != BFree) &
    (sched[u].stage = SIssued -> (!sched[u].ipois[i] | pb[i].state = BPending))
  end end;

invariant "retired in order"
  forall u: uop_t do
    (sched[u].stage = SRetired) = (u < head)
  end;

invariant "drained with every bit free"
  (head = NumUops & to_sched.count = 0 & to_lsq.count = 0 & to_ex.count = 0) ->
    forall i: bit_t do pb[i].state != BPending end;
