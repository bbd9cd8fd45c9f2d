-- Load-hit speculation pipeline, cycle by cycle

-- Thread 0 runs L0, A = f(L0), B = f(A). Thread 1 runs L1, C = f(L1).
-- A and B are single-cycle ALU uops. C is an ALU uop or, by start state, a
-- uop that may not issue speculatively. By start state A also reads L1, which
-- stands for one thread running L1, C, L0, A, B with the squash after C.
-- One rule fires per clock cycle and its parameters are the environment's
-- choices for that cycle. The select reads flops only: the masks of its
-- cycle act behind it, where they drop a selected part.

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
  ld_state_t: enum { LD_QUEUED, LD_PIPE, LD_WAIT_FILL, LD_FILLED, LD_DONE, LD_DEAD };
  entry_state_t: enum { EN_NONE, EN_WAIT, EN_HELD, EN_FREE, EN_DEAD };
  age_t: 1..8;
  dep_age_t: 0..3;

var
  ld: array [load_t] of record
    state: ld_state_t;
    age: age_t;
    refused: boolean;
    hit: boolean;
    ghost: boolean;      -- squashed while the LSU may still answer
    ghost_age: age_t;
    ghost_fill: 0..2;    -- cycles in which the LSU may still fill it
  end;
  dep: array [dep_t] of record
    entry: entry_state_t;
    rdy: boolean;
    vec: vec_t;
    rdy2: boolean;       -- second source, L1, of A only
    vec2: vec_t;
    page: dep_age_t;     -- 1 RR, 2 EX, 3 WB
    pvec: vec_t;
    pgood: boolean;
    done: 0..2;
  end;
  sb: array [prod_t] of record
    rdy: boolean;
    vec: vec_t;
  end;
  avail: array [prod_t] of boolean;
  good: array [prod_t] of boolean;
  dead: array [prod_t] of boolean;
  slot: array [slot_t] of record
    busy: boolean;
    owner: load_t;
  end;
  offer_valid: boolean;
  offer: slot_t;
  rsp_valid: boolean;
  rsp_hit: boolean;
  rsp_vec: vec_t;
  squashed: boolean;
  c_spec: boolean;
  a_pair: boolean;
  ds_next0: 0..2;
  ds_c: boolean;

function src_of(d: dep_t): prod_t;
begin
  if d = 0 then return 0; elsif d = 1 then return 2; else return 1; endif;
end;

function may_spec(d: dep_t): boolean;
begin
  return d != 2 | c_spec;
end;

-- Loads whose results the dependent is computed from
function depends(d: dep_t; l: load_t): boolean;
begin
  if d = 2 then return l = 1; else return l = 0 | a_pair; endif;
end;

-- A reads L1 as a second source
function has2(d: dep_t): boolean;
begin
  return d = 0 & a_pair;
end;

function empty(v: vec_t): boolean;
begin
  return forall s: slot_t do !v[s] endforall;
end;

function meets(a: vec_t; b: vec_t): boolean;
begin
  return exists s: slot_t do a[s] & b[s] endexists;
end;

-- Clear the bits of m from v
function minus(v: vec_t; m: vec_t): vec_t;
var r: vec_t;
begin
  for s: slot_t do r[s] := v[s] & !m[s]; endfor;
  return r;
end;

-- Bits of either vector
function either(a: vec_t; b: vec_t): vec_t;
var r: vec_t;
begin
  for s: slot_t do r[s] := a[s] | b[s]; endfor;
  return r;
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

function load_live(l: load_t): boolean;
begin
  return ld[l].state != LD_DEAD;
end;

-- Squash kill point k: 1 kills L0, A, B; 2 kills A, B; 3 kills B
function kills(k: 0..3; p: prod_t): boolean;
begin
  if k = 0 then return false; endif;
  if p = 0 then return k = 1; endif;
  if p = 2 then return k <= 2; endif;
  if p = 3 then return true; endif;
  return false;
end;

ruleset lsel: 0..2; refuse: boolean; hit: boolean; fill: boolean;
        ds0: boolean; ds1: boolean; selgate: boolean; sq: 0..3 do
rule "cycle"
  -- Prune choices that change nothing in this state
  (lsel = 2 | ld[lsel].state = LD_QUEUED) &
  (!refuse | exists l: load_t do ld[l].state = LD_PIPE & ld[l].age = 1 & !ld[l].refused endexists) &
  (!hit | exists l: load_t do (ld[l].state = LD_PIPE & ld[l].age = 7) |
                             (ld[l].ghost & ld[l].ghost_age = 7) endexists) &
  (!fill | exists l: load_t do ld[l].state = LD_WAIT_FILL | ld[l].ghost_fill > 0 |
                              (ld[l].state = LD_PIPE & ld[l].age = 8 & !ld[l].hit) endexists) &
  (!ds0 | ds_next0 < 2) &
  (!ds1 | !ds_c) &
  (sq = 0 | !squashed)
==>
var
  clr: vec_t;
  can: vec_t;
  kill: array [prod_t] of boolean;
  wake: array [prod_t] of boolean;
  wvec: array [prod_t] of vec_t;
  sel: array [dep_t] of boolean;
  drop: array [dep_t] of boolean;
  res: vec_t;
  avec: vec_t;
  evec: array [dep_t] of vec_t;
  resp: boolean;
  resp_load: load_t;
  resp_hit_now: boolean;
  fill_ok: boolean;
  filled: boolean;
  new_rsp_vec: vec_t;
  p: prod_t;
  free_found: boolean;
begin
  -- Kill set of this cycle's squash
  for q: prod_t do kill[q] := kills(sq, q) & !dead[q]; endfor;
  if sq != 0 then squashed := true; endif;

  -- Masks of this cycle: the registered response, then the squash
  clr := none_vec();
  can := none_vec();
  if rsp_valid then
    if rsp_hit then clr := rsp_vec; else can := rsp_vec; endif;
  endif;
  for s: slot_t do
    if slot[s].busy & kill[slot[s].owner] then
      clr[s] := true;
      can[s] := false;
    endif;
  endfor;

  -- Slot that resolves in this cycle, known from its allocation three
  -- cycles before
  res := none_vec();
  for s: slot_t do
    if slot[s].busy then
      if ld[slot[s].owner].state = LD_PIPE then
        if ld[slot[s].owner].age = 8 then
          res[s] := true;
          assert clr[s] | can[s] "resolving slot neither cleared nor cancelled";
        endif;
      endif;
    endif;
  endfor;

  -- Wakeups of this cycle
  for q: prod_t do
    wake[q] := false;
    wvec[q] := none_vec();
  endfor;

  -- Select of the dependents from flops, then the drop behind the select.
  -- A uop that cannot issue speculatively requests when its only bits
  -- belong to the resolving slot.
  for d: dep_t do
    sel[d] := false;
    drop[d] := false;
    avec := either(dep[d].vec, dep[d].vec2);
    evec[d] := minus(avec, clr);
    if selgate & dep[d].entry = EN_WAIT & !kill[d + 2] & dep[d].rdy & dep[d].rdy2 &
       (may_spec(d) | empty(minus(avec, res))) then
      assert forall l: load_t do
               depends(d, l) -> (ld[l].state != LD_WAIT_FILL & ld[l].state != LD_FILLED)
             endforall "part selected before the fill of its load wakes it";
      if meets(avec, can) then
        drop[d] := true;
      else
        assert may_spec(d) | empty(evec[d]) "uop issues with a load bit it may not carry";
        sel[d] := true;
        wake[d + 2] := true;
        wvec[d + 2] := evec[d];
      endif;
    endif;
  endfor;

  -- Speculative load wakeup at select + 5
  for l: load_t do
    if ld[l].state = LD_PIPE & ld[l].age = 5 & !kill[l] then
      assert offer_valid "no free shadow slot at a speculative wakeup";
      wake[l] := true;
      wvec[l] := one_vec(offer);
    endif;
  endfor;

  -- Fill wakeup one cycle after the fill
  for l: load_t do
    if ld[l].state = LD_FILLED & !kill[l] then
      wake[l] := true;
      wvec[l] := none_vec();
    endif;
  endfor;

  -- No wakeup carries a bit of its cycle's masks, so every receiver takes
  -- its vector as it is
  for q: prod_t do
    if wake[q] then
      assert !meets(wvec[q], can) & !meets(wvec[q], clr) "wakeup carries a bit of its cycle's masks";
    endif;
  endfor;

  -- Dependent pipelines: write back first, then execute
  for d: dep_t do
    if dep[d].page != 0 then
      if kill[d + 2] then
        dep[d].page := 0;
      elsif meets(dep[d].pvec, can) then
        assert dep[d].page != 3 "cancel reaches a uop in write back";
        assert may_spec(d) "cancel reaches a uop that cannot be killed";
        dep[d].page := 0;
      else
        dep[d].pvec := minus(dep[d].pvec, clr);
      endif;
    endif;
    if dep[d].page = 3 then
      assert empty(dep[d].pvec) "uop writes back before its loads resolve";
      assert dep[d].pgood "uop completes with wrong data";
      assert dep[d].done = 0 "uop completes twice";
      dep[d].done := dep[d].done + 1;
      avail[d + 2] := true;
      good[d + 2] := dep[d].pgood;
    endif;
  endfor;

  -- Load result in the WB flop: hit at select + 8
  for l: load_t do
    if ld[l].state = LD_PIPE & ld[l].age = 8 & !kill[l] & ld[l].hit then
      avail[l] := true;
      good[l] := true;
    endif;
    if ld[l].state = LD_FILLED & !kill[l] then
      avail[l] := true;
      good[l] := true;
    endif;
  endfor;

  for d: dep_t do
    if dep[d].page = 2 then
      assert avail[src_of(d)] & (!has2(d) | avail[1]) "uop reads a register not yet written";
      dep[d].pgood := good[src_of(d)] & (!has2(d) | good[1]);
    endif;
  endfor;

  -- Advance the dependent pipelines
  for d: dep_t do
    if dep[d].page = 3 then
      dep[d].page := 0;
      dep[d].pvec := none_vec();
      undefine dep[d].pgood;
    elsif dep[d].page != 0 then
      dep[d].page := dep[d].page + 1;
    endif;
    if sel[d] then
      dep[d].page := 1;
      dep[d].pvec := evec[d];
      undefine dep[d].pgood;
    endif;
  endfor;

  -- Queue entries: select, cancel, clear, squash
  for d: dep_t do
    if kill[d + 2] then
      dep[d].entry := EN_DEAD;
      dep[d].rdy := false;
      dep[d].vec := none_vec();
      dep[d].rdy2 := !has2(d);
      dep[d].vec2 := none_vec();
      dep[d].page := 0;
      dep[d].pvec := none_vec();
      undefine dep[d].pgood;
      dead[d + 2] := true;
    elsif sel[d] then
      if empty(evec[d]) then
        dep[d].entry := EN_FREE;
      else
        dep[d].entry := EN_HELD;
      endif;
      dep[d].vec := minus(dep[d].vec, clr);
      dep[d].vec2 := minus(dep[d].vec2, clr);
    elsif dep[d].entry = EN_WAIT | dep[d].entry = EN_HELD then
      -- A cancel makes only the sources it hits not ready
      if dep[d].rdy & meets(dep[d].vec, can) then
        dep[d].entry := EN_WAIT;
        dep[d].rdy := false;
        dep[d].vec := none_vec();
      else
        dep[d].vec := minus(dep[d].vec, clr);
      endif;
      if dep[d].rdy2 & meets(dep[d].vec2, can) then
        dep[d].entry := EN_WAIT;
        dep[d].rdy2 := false;
        dep[d].vec2 := none_vec();
      else
        dep[d].vec2 := minus(dep[d].vec2, clr);
      endif;
      if dep[d].entry = EN_HELD & empty(either(dep[d].vec, dep[d].vec2)) then
        dep[d].entry := EN_FREE;
      endif;
      p := src_of(d);
      if wake[p] & dep[d].entry = EN_WAIT then
        assert !dep[d].rdy "wakeup of a source that is already ready";
        dep[d].rdy := true;
        dep[d].vec := wvec[p];
      endif;
      if has2(d) & wake[1] & dep[d].entry = EN_WAIT then
        assert !dep[d].rdy2 "wakeup of a source that is already ready";
        dep[d].rdy2 := true;
        dep[d].vec2 := wvec[1];
      endif;
    endif;
  endfor;

  -- Dispatch: the scoreboard read with the masks, this cycle's wakeups as they are
  for d: dep_t do
    if (d = 0 & ds0 & ds_next0 = 0) | (d = 1 & ds0 & ds_next0 = 1) |
       (d = 2 & ds1) then
      if kill[d + 2] | dead[d + 2] then
        dep[d].entry := EN_DEAD;
        dead[d + 2] := true;
      else
        p := src_of(d);
        dep[d].entry := EN_WAIT;
        if sb[p].rdy & !meets(sb[p].vec, can) then
          dep[d].rdy := true;
          dep[d].vec := minus(sb[p].vec, clr);
        else
          dep[d].rdy := false;
          dep[d].vec := none_vec();
        endif;
        if wake[p] then
          dep[d].rdy := true;
          dep[d].vec := wvec[p];
        endif;
        if has2(d) then
          if sb[1].rdy & !meets(sb[1].vec, can) then
            dep[d].rdy2 := true;
            dep[d].vec2 := minus(sb[1].vec, clr);
          else
            dep[d].rdy2 := false;
            dep[d].vec2 := none_vec();
          endif;
          if wake[1] then
            dep[d].rdy2 := true;
            dep[d].vec2 := wvec[1];
          endif;
        endif;
      endif;
    endif;
  endfor;
  if ds0 then ds_next0 := ds_next0 + 1; endif;
  if ds1 then ds_c := true; endif;
  -- A squash drops the thread's uops that are not yet dispatched
  if sq != 0 then
    for d: dep_t do
      if kills(sq, d + 2) then dead[d + 2] := true; endif;
    endfor;
  endif;

  -- Scoreboard: masks, then wakeups
  for q: prod_t do
    if sb[q].rdy & meets(sb[q].vec, can) then
      sb[q].rdy := false;
      sb[q].vec := none_vec();
    else
      sb[q].vec := minus(sb[q].vec, clr);
    endif;
    if wake[q] then
      sb[q].rdy := true;
      sb[q].vec := wvec[q];
    endif;
  endfor;

  -- LSU response at select + 7, matched to a slot and registered
  resp := false;
  resp_hit_now := false;
  for l: load_t do
    if (ld[l].state = LD_PIPE & ld[l].age = 7) | (ld[l].ghost & ld[l].ghost_age = 7) then
      resp := true;
      resp_load := l;
      resp_hit_now := hit;
    endif;
  endfor;
  new_rsp_vec := none_vec();
  if resp then
    for s: slot_t do
      new_rsp_vec[s] := slot[s].busy & slot[s].owner = resp_load & !clr[s];
    endfor;
  endif;

  -- A fill takes a result cycle with no hit or miss due
  fill_ok := fill & !resp;
  filled := false;

  -- Load pipelines
  for l: load_t do
    if ld[l].ghost then
      if ld[l].ghost_age = 8 then
        ld[l].ghost := false;
        undefine ld[l].ghost_age;
      else
        ld[l].ghost_age := ld[l].ghost_age + 1;
      endif;
    endif;
    if ld[l].ghost_fill > 0 then
      if fill_ok & !filled then
        -- Fill of a squashed load: the block must drop it
        filled := true;
        ld[l].ghost_fill := 0;
      else
        ld[l].ghost_fill := ld[l].ghost_fill - 1;
      endif;
    endif;
    if kill[l] then
      if ld[l].state = LD_PIPE then
        if ld[l].age = 6 | ld[l].age = 7 then
          ld[l].ghost := true;
          ld[l].ghost_age := ld[l].age + 1;
        endif;
      endif;
      if ld[l].state = LD_WAIT_FILL then
        ld[l].ghost_fill := 2;
      elsif ld[l].state = LD_PIPE then
        if ld[l].age = 7 then
          if !hit then ld[l].ghost_fill := 2; endif;
        elsif ld[l].age = 8 then
          if !ld[l].hit then ld[l].ghost_fill := 2; endif;
        endif;
      endif;
      ld[l].state := LD_DEAD;
      undefine ld[l].age;
      undefine ld[l].hit;
      dead[l] := true;
    else
      switch ld[l].state
      case LD_QUEUED:
        if lsel = l then
          ld[l].state := LD_PIPE;
          ld[l].age := 1;
        endif;
      case LD_PIPE:
        if ld[l].age = 1 & refuse & !ld[l].refused then
          ld[l].state := LD_QUEUED;
          ld[l].refused := true;
          undefine ld[l].age;
        elsif ld[l].age = 7 then
          ld[l].hit := hit;
          ld[l].age := 8;
        elsif ld[l].age = 8 then
          -- The fill may take the first free result cycle after the miss
          if ld[l].hit then
            ld[l].state := LD_DONE;
          elsif fill_ok & !filled then
            filled := true;
            ld[l].state := LD_FILLED;
          else
            ld[l].state := LD_WAIT_FILL;
          endif;
          undefine ld[l].age;
          undefine ld[l].hit;
        else
          ld[l].age := ld[l].age + 1;
        endif;
      case LD_WAIT_FILL:
        if fill_ok & !filled then
          filled := true;
          ld[l].state := LD_FILLED;
        endif;
      case LD_FILLED:
        ld[l].state := LD_DONE;
      else
      endswitch;
    endif;
  endfor;

  -- Shadow slots: clear, allocate, register the next offer
  for s: slot_t do
    if clr[s] | can[s] then
      slot[s].busy := false;
      undefine slot[s].owner;
    endif;
  endfor;
  for l: load_t do
    if wake[l] & !empty(wvec[l]) then
      slot[offer].busy := true;
      slot[offer].owner := l;
    endif;
  endfor;
  free_found := false;
  undefine offer;
  offer_valid := false;
  for s: slot_t do
    if !slot[s].busy & !free_found then
      free_found := true;
      offer_valid := true;
      offer := s;
    endif;
  endfor;

  rsp_valid := resp;
  if resp then
    rsp_hit := resp_hit_now;
    rsp_vec := new_rsp_vec;
  else
    undefine rsp_hit;
    rsp_vec := none_vec();
  endif;
end;
end;

ruleset cs: boolean; bp: boolean do
startstate "reset"
begin
  for l: load_t do
    ld[l].state := LD_QUEUED;
    undefine ld[l].age;
    ld[l].refused := false;
    undefine ld[l].hit;
    ld[l].ghost := false;
    undefine ld[l].ghost_age;
    ld[l].ghost_fill := 0;
  endfor;
  for d: dep_t do
    dep[d].entry := EN_NONE;
    dep[d].rdy := false;
    dep[d].vec := none_vec();
    dep[d].rdy2 := !(d = 0 & bp);
    dep[d].vec2 := none_vec();
    dep[d].page := 0;
    dep[d].pvec := none_vec();
    undefine dep[d].pgood;
    dep[d].done := 0;
  endfor;
  for q: prod_t do
    sb[q].rdy := false;
    sb[q].vec := none_vec();
    avail[q] := false;
    good[q] := false;
    dead[q] := false;
  endfor;
  for s: slot_t do
    slot[s].busy := false;
    undefine slot[s].owner;
  endfor;
  offer_valid := true;
  offer := 0;
  rsp_valid := false;
  undefine rsp_hit;
  rsp_vec := none_vec();
  squashed := false;
  c_spec := cs;
  a_pair := bp;
  ds_next0 := 0;
  ds_c := false;
end;
end;

-- Every dependency bit names a slot that is still allocated
invariant "no stale load-dependency bit"
  forall s: slot_t do
    !slot[s].busy ->
      (forall q: prod_t do !(sb[q].rdy & sb[q].vec[s]) endforall) &
      (forall d: dep_t do
         !((dep[d].entry = EN_WAIT | dep[d].entry = EN_HELD) & (dep[d].vec[s] | dep[d].vec2[s])) &
         !(dep[d].page != 0 & dep[d].pvec[s])
       endforall)
  endforall;

-- A slot belongs to exactly one live load between its wakeup and resolution
invariant "slot owner is live"
  forall s: slot_t do
    slot[s].busy -> (ld[slot[s].owner].state = LD_PIPE & ld[slot[s].owner].age >= 6)
  endforall;

invariant "squashed uop never completes"
  forall d: dep_t do dead[d + 2] -> dep[d].page = 0 endforall;

liveness "every live uop completes"
  (forall l: load_t do ld[l].state = LD_DONE | ld[l].state = LD_DEAD endforall) &
  (forall d: dep_t do dead[d + 2] | (dep[d].done = 1 & dep[d].entry = EN_FREE) endforall);
