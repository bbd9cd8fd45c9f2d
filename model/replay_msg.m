-- Load-hit speculation, message level

-- Thread 0 runs L0, A = f(L0), B = f(A). Thread 1 runs L1, C = f(L1).
-- Every rule is one message or one action, and any interleaving is allowed
-- except that the LSU answers a load only after its speculative wakeup and
-- sends a fill only after the miss has been delivered (the pipeline timing
-- guarantees both). A message that its receiver does not expect is an error.

const
  NSLOT: 2;
  NLOAD: 2;
  NDEP: 3;
  NPROD: 5;

type
  slot_t: 0..NSLOT-1;
  load_t: 0..NLOAD-1;
  dep_t: 0..NDEP-1;
  prod_t: 0..NPROD-1;
  vec_t: array [slot_t] of boolean;
  ld_state_t: enum { LD_IDLE, LD_ISSUED, LD_SHADOW, LD_MISSED, LD_DONE, LD_DEAD };
  dep_state_t: enum { DP_WAIT, DP_SPEC, DP_DONE, DP_DEAD };
  msg_t: enum { MSG_NONE, MSG_HIT, MSG_MISS };

var
  ld: array [load_t] of record
    state: ld_state_t;
    slot: slot_t;
    in_lsu: boolean;     -- issued to the LSU
    answered: boolean;   -- LSU has sent its hit or miss
    rsp: msg_t;          -- response in flight
    fill: boolean;       -- fill in flight
    owes_fill: boolean;  -- LSU still owes a fill
  end;
  dep: array [dep_t] of record
    state: dep_state_t;
    rdy: boolean;
    vec: vec_t;
    done: 0..2;
  end;
  sb: array [prod_t] of record
    rdy: boolean;
    vec: vec_t;
  end;
  good: array [prod_t] of boolean;
  busy: array [slot_t] of boolean;
  squashed: boolean;

function src_of(d: dep_t): prod_t;
begin
  if d = 0 then return 0; elsif d = 1 then return 2; else return 1; endif;
end;

function empty(v: vec_t): boolean;
begin
  return forall s: slot_t do !v[s] endforall;
end;

function none_vec(): vec_t;
var r: vec_t;
begin
  for s: slot_t do r[s] := false; endfor;
  return r;
end;

function one_vec(x: slot_t): vec_t;
var r: vec_t;
begin
  for s: slot_t do r[s] := (s = x); endfor;
  return r;
end;

-- A wakeup of producer p reaches its waiting consumers
procedure wake(p: prod_t; v: vec_t);
begin
  sb[p].rdy := true;
  sb[p].vec := v;
  for d: dep_t do
    if src_of(d) = p & dep[d].state = DP_WAIT then
      assert !dep[d].rdy "wakeup of a source that is already ready";
      dep[d].rdy := true;
      dep[d].vec := v;
    endif;
  endfor;
end;

-- A dependent whose bits are all clear completes
procedure confirm(d: dep_t);
begin
  assert good[src_of(d)] "uop completes with wrong data";
  assert dep[d].done = 0 "uop completes twice";
  dep[d].done := 1;
  dep[d].state := DP_DONE;
  dep[d].vec := none_vec();
  good[d + 2] := true;
end;

-- Clear slot s everywhere, in age order so a chain confirms in one pass
procedure clear_slot(s: slot_t);
begin
  busy[s] := false;
  for p: prod_t do sb[p].vec[s] := false; endfor;
  for d: dep_t do
    if dep[d].state = DP_WAIT | dep[d].state = DP_SPEC then
      dep[d].vec[s] := false;
      if dep[d].state = DP_SPEC & empty(dep[d].vec) then
        confirm(d);
      endif;
    endif;
  endfor;
end;

-- Cancel slot s: return the tree to waiting
procedure cancel_slot(s: slot_t);
begin
  busy[s] := false;
  for p: prod_t do
    if sb[p].rdy & sb[p].vec[s] then
      sb[p].rdy := false;
      sb[p].vec := none_vec();
    endif;
  endfor;
  for d: dep_t do
    if (dep[d].state = DP_WAIT | dep[d].state = DP_SPEC) & dep[d].vec[s] then
      dep[d].state := DP_WAIT;
      dep[d].rdy := false;
      dep[d].vec := none_vec();
    endif;
  endfor;
end;

ruleset l: load_t do
  rule "issue load"
    ld[l].state = LD_IDLE
  ==>
    ld[l].state := LD_ISSUED;
    ld[l].in_lsu := true;
  end;

  rule "speculative wakeup"
    ld[l].state = LD_ISSUED & exists s: slot_t do !busy[s] endexists
  ==>
  var found: boolean;
  begin
    found := false;
    for s: slot_t do
      if !busy[s] & !found then
        found := true;
        busy[s] := true;
        ld[l].slot := s;
      endif;
    endfor;
    ld[l].state := LD_SHADOW;
    wake(l, one_vec(ld[l].slot));
  end;

  ruleset h: boolean do
    rule "LSU answers"
      !ld[l].answered &
      (ld[l].state = LD_SHADOW | (ld[l].state = LD_DEAD & ld[l].in_lsu))
    ==>
      ld[l].answered := true;
      if h then ld[l].rsp := MSG_HIT; else ld[l].rsp := MSG_MISS; ld[l].owes_fill := true; endif;
    end;
  end;

  rule "deliver response"
    ld[l].rsp != MSG_NONE
  ==>
  var s: slot_t;
  begin
    if ld[l].state = LD_DEAD then
      -- killed like any other stage: nothing to do
    elsif ld[l].state = LD_SHADOW then
      s := ld[l].slot;
      if ld[l].rsp = MSG_HIT then
        good[l] := true;
        ld[l].state := LD_DONE;
        clear_slot(s);
      else
        ld[l].state := LD_MISSED;
        cancel_slot(s);
      endif;
      undefine ld[l].slot;
    else
      error "response that the load does not expect";
    endif;
    ld[l].rsp := MSG_NONE;
  end;

  rule "LSU fills"
    ld[l].owes_fill & ld[l].rsp = MSG_NONE & !ld[l].fill
  ==>
    ld[l].fill := true;
    ld[l].owes_fill := false;
  end;

  rule "deliver fill"
    ld[l].fill
  ==>
    if ld[l].state = LD_DEAD then
      -- killed like any other stage
    elsif ld[l].state = LD_MISSED then
      good[l] := true;
      ld[l].state := LD_DONE;
      wake(l, none_vec());
    else
      error "fill that the load does not expect";
    endif;
    ld[l].fill := false;
  end;
end;

ruleset d: dep_t do
  rule "dependent issues"
    dep[d].state = DP_WAIT & dep[d].rdy
  ==>
    if empty(dep[d].vec) then
      assert good[src_of(d)] "uop issues on an unconfirmed source with no bit";
      confirm(d);
      wake(d + 2, none_vec());
    else
      dep[d].state := DP_SPEC;
      wake(d + 2, dep[d].vec);
    endif;
  end;
end;

-- Older mispredict of thread 0: k = 0 kills L0, A, B; 1 kills A, B; 2 kills B
ruleset k: 0..2 do
  rule "squash"
    !squashed
  ==>
    squashed := true;
    -- The load's dependents are younger, so they die in the same cycle
    -- and the slot's clear confirms none of them
    for d: dep_t do
      if d != 2 & d + 1 > k & dep[d].state != DP_DONE then
        dep[d].state := DP_DEAD;
        dep[d].rdy := false;
        dep[d].vec := none_vec();
      endif;
    endfor;
    if k = 0 & ld[0].state != LD_DONE then
      if ld[0].state = LD_SHADOW then
        clear_slot(ld[0].slot);
        undefine ld[0].slot;
      endif;
      ld[0].state := LD_DEAD;
    endif;
  end;
end;

startstate "reset"
begin
  for l: load_t do
    ld[l].state := LD_IDLE;
    undefine ld[l].slot;
    ld[l].in_lsu := false;
    ld[l].answered := false;
    ld[l].rsp := MSG_NONE;
    ld[l].fill := false;
    ld[l].owes_fill := false;
  endfor;
  for d: dep_t do
    dep[d].state := DP_WAIT;
    dep[d].rdy := false;
    dep[d].vec := none_vec();
    dep[d].done := 0;
  endfor;
  for p: prod_t do
    sb[p].rdy := false;
    sb[p].vec := none_vec();
    good[p] := false;
  endfor;
  for s: slot_t do busy[s] := false; endfor;
  squashed := false;
end;

invariant "no stale load-dependency bit"
  forall s: slot_t do
    !busy[s] ->
      (forall p: prod_t do !(sb[p].rdy & sb[p].vec[s]) endforall) &
      (forall d: dep_t do
         !((dep[d].state = DP_WAIT | dep[d].state = DP_SPEC) & dep[d].vec[s])
       endforall)
  endforall;

invariant "slot held by exactly one load in its shadow"
  forall s: slot_t do
    busy[s] = exists l: load_t do ld[l].state = LD_SHADOW & ld[l].slot = s endexists
  endforall;

liveness "every live uop completes"
  (forall l: load_t do ld[l].state = LD_DONE | ld[l].state = LD_DEAD endforall) &
  (forall d: dep_t do dep[d].state = DP_DONE | dep[d].state = DP_DEAD endforall);
