-- =============================================================================
-- rec_pipe.m : record cache lookup pipeline, cycle by cycle
-- =============================================================================

-- Each rule firing is one clock edge. An accepted operation enters P1, which
-- reads the set arrays from the registered set, P2 compares the tags and
-- searches the MSHRs, and P3 writes the arrays and the MSHRs. Two blocks share
-- the one way of the one set, so every pair of operations meets. STALL_P1,
-- STALL_P2 and STALL_P3 hold a new operation back while an older one on its
-- set is in that stage.

const
  BLOCKS   : 2;
  MSHRS    : 2;
  WAITERS  : 1;
  STALL_P1 : true;
  STALL_P2 : true;
  STALL_P3 : false;

type
  block_t  : scalarset(BLOCKS);
  mshr_t   : scalarset(MSHRS);
  waiter_t : scalarset(WAITERS);
  rec_t    : 0..3;
  bit_t    : 0..1;
  kind_t   : enum { K_LOOKUP, K_OFFSET, K_PATROL, K_FW_WRITE, K_FILL };
  mstate_t : enum { M_FREE, M_READ_WAIT, M_FILL, M_FILL_BUSY, M_WB_WAIT };

  way_t : record
    valid : boolean;
    dirty : boolean;
    blk   : block_t;
    val   : rec_t;
  end;

  -- One pipeline register, with the way read in P1 and the registered tag
  -- compare and MSHR search of P2
  stage_t : record
    valid : boolean;
    kind  : kind_t;
    blk   : block_t;
    val   : rec_t;
    fill  : mshr_t;
    rd    : way_t;
    hit   : boolean;
    cam   : boolean;
    camid : mshr_t;
  end;

  mshr_entry_t : record
    state  : mstate_t;
    blk    : block_t;
    mask   : rec_t;
    upd    : rec_t;
    data   : rec_t;
    reread : boolean;
  end;

  waiter_entry_t : record
    valid  : boolean;
    m      : mshr_t;
    mask   : rec_t;
    upd    : rec_t;
    expect : rec_t;
    gmask  : rec_t;
    gupd   : rec_t;
  end;

var
  dram       : array [block_t] of rec_t;
  gold       : array [block_t] of rec_t;
  ghost_mask : array [block_t] of rec_t;
  ghost_upd  : array [block_t] of rec_t;
  way        : way_t;
  p1         : stage_t;
  p2         : stage_t;
  p3         : stage_t;
  mshr       : array [mshr_t] of mshr_entry_t;
  waiter     : array [waiter_t] of waiter_entry_t;

-- -----------------------------------------------------------------------------
-- Record arithmetic
-- -----------------------------------------------------------------------------
function pick(m : bit_t; u : bit_t; x : bit_t) : bit_t;
begin
  if m = 1 then return u; else return x; endif;
end;

function compose(mask : rec_t; upd : rec_t; base : rec_t) : rec_t;
begin
  return pick(mask % 2, upd % 2, base % 2) + 2 * pick(mask / 2, upd / 2, base / 2);
end;

function or2(x : rec_t; y : rec_t) : rec_t;
begin
  return pick(x % 2, 1, y % 2) + 2 * pick(x / 2, 1, y / 2);
end;

function kind_mask(k : kind_t) : rec_t;
begin
  switch k
  case K_OFFSET : return 1;
  case K_PATROL : return 2;
  else return 3;
  endswitch;
end;

function kind_upd(k : kind_t; v : rec_t) : rec_t;
begin
  switch k
  case K_OFFSET : return v % 2;
  case K_PATROL : return 2 * (v % 2);
  else return v;
  endswitch;
end;

function client_ok(k : kind_t; v : rec_t) : boolean;
begin
  switch k
  case K_LOOKUP   : return v = 0;
  case K_OFFSET   : return v <= 1;
  case K_PATROL   : return v <= 1;
  case K_FW_WRITE : return true;
  else return false;
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Resource checks
-- -----------------------------------------------------------------------------
function busy_mshrs() : 0..MSHRS;
var n : 0..MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if mshr[m].state != M_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function busy_waiters() : 0..WAITERS;
var n : 0..WAITERS;
begin
  n := 0;
  for i : waiter_t do
    if waiter[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function client_stages() : 0..3;
var n : 0..3;
begin
  n := 0;
  if p1.valid & p1.kind != K_FILL then n := n + 1; endif;
  if p2.valid & p2.kind != K_FILL then n := n + 1; endif;
  if p3.valid & p3.kind != K_FILL then n := n + 1; endif;
  return n;
end;

function lookup_stages() : 0..3;
var n : 0..3;
begin
  n := 0;
  if p1.valid & p1.kind = K_LOOKUP then n := n + 1; endif;
  if p2.valid & p2.kind = K_LOOKUP then n := n + 1; endif;
  if p3.valid & p3.kind = K_LOOKUP then n := n + 1; endif;
  return n;
end;

-- Every operation on the set is in conflict, since there is one set
function set_busy() : boolean;
begin
  return (STALL_P1 & p1.valid) | (STALL_P2 & p2.valid) | (STALL_P3 & p3.valid);
end;

-- A client operation reserves an MSHR and, for a lookup, a waiter
function client_room(k : kind_t) : boolean;
begin
  return busy_mshrs() + client_stages() < MSHRS
         & (k != K_LOOKUP | busy_waiters() + lookup_stages() < WAITERS);
end;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
procedure clear_mshr(m : mshr_t);
begin
  mshr[m].state  := M_FREE;
  undefine mshr[m].blk;
  mshr[m].mask   := 0;
  mshr[m].upd    := 0;
  mshr[m].data   := 0;
  mshr[m].reread := false;
end;

procedure clear_waiter(i : waiter_t);
begin
  waiter[i].valid  := false;
  undefine waiter[i].m;
  waiter[i].mask   := 0;
  waiter[i].upd    := 0;
  waiter[i].expect := 0;
  waiter[i].gmask  := 0;
  waiter[i].gupd   := 0;
end;

procedure clear_stage(var s : stage_t);
begin
  s.valid    := false;
  s.kind     := K_LOOKUP;
  undefine s.blk;
  s.val      := 0;
  undefine s.fill;
  s.rd.valid := false;
  s.rd.dirty := false;
  undefine s.rd.blk;
  s.rd.val   := 0;
  s.hit      := false;
  s.cam      := false;
  undefine s.camid;
end;

function is_wb(s : mstate_t) : boolean;
begin
  return s = M_WB_WAIT;
end;

-- -----------------------------------------------------------------------------
-- P3: the one place that writes the way and changes MSHR ownership
-- -----------------------------------------------------------------------------
procedure stage3();
var x     : block_t;
var m     : mshr_t;
var found : boolean;
var i     : waiter_t;
var val   : rec_t;
begin
  x := p3.blk;

  if p3.kind = K_FILL then
    m := p3.fill;
    assert mshr[m].state = M_FILL_BUSY "fill of an MSHR that is not filling";
    assert !(p3.rd.valid & p3.rd.blk = x) "fill of a block that is cached";
    for j : waiter_t do
      if waiter[j].valid & waiter[j].m = m then
        assert compose(waiter[j].mask, waiter[j].upd, mshr[m].data) = waiter[j].expect
          "waiting lookup returns every earlier operation";
        clear_waiter(j);
      endif;
    endfor;
    val := compose(mshr[m].mask, mshr[m].upd, mshr[m].data);
    ghost_mask[x] := 0;
    ghost_upd[x]  := 0;
    way.dirty := mshr[m].mask != 0;
    if p3.rd.valid & p3.rd.dirty then
      -- The victim takes over the MSHR; its write reaches the DRAM at once
      -- and the B response is awaited
      mshr[m].state   := M_WB_WAIT;
      mshr[m].blk     := p3.rd.blk;
      mshr[m].mask    := 0;
      mshr[m].upd     := 0;
      mshr[m].data    := 0;
      mshr[m].reread  := false;
      dram[p3.rd.blk] := p3.rd.val;
    else
      clear_mshr(m);
    endif;
    way.valid := true;
    way.blk   := x;
    way.val   := val;
    return;
  endif;

  if p3.hit then
    if p3.kind = K_LOOKUP then
      assert p3.rd.val = gold[x] "lookup hit returns the latest value";
    else
      gold[x]   := compose(kind_mask(p3.kind), kind_upd(p3.kind, p3.val), gold[x]);
      way.valid := true;
      way.dirty := true;
      way.blk   := x;
      way.val   := compose(kind_mask(p3.kind), kind_upd(p3.kind, p3.val), p3.rd.val);
    endif;
    return;
  endif;

  -- Miss: the P2 search is qualified by the MSHR still being busy
  found := p3.cam;
  if found then
    m := p3.camid;
    found := mshr[m].state != M_FREE & mshr[m].blk = x;
  endif;
  if !found then
    assert !(exists n : mshr_t do mshr[n].state != M_FREE & mshr[n].blk = x endexists)
      "P2 search missed the MSHR of its block";
    assert exists n : mshr_t do mshr[n].state = M_FREE endexists "no MSHR free for a reserved miss";
    for n : mshr_t do
      if !found & mshr[n].state = M_FREE then
        m := n;
        found := true;
      endif;
    endfor;
    mshr[m].state := M_READ_WAIT;
    mshr[m].blk   := x;
    ghost_mask[x] := 0;
    ghost_upd[x]  := 0;
  elsif is_wb(mshr[m].state) & !mshr[m].reread then
    mshr[m].reread := true;
    ghost_mask[x]  := 0;
    ghost_upd[x]   := 0;
  endif;

  if p3.kind = K_LOOKUP then
    found := false;
    for j : waiter_t do
      if !found & !waiter[j].valid then
        i := j;
        found := true;
      endif;
    endfor;
    assert found "no waiter free for a reserved lookup";
    waiter[i].valid  := true;
    waiter[i].m      := m;
    waiter[i].mask   := mshr[m].mask;
    waiter[i].upd    := mshr[m].upd;
    waiter[i].expect := gold[x];
    waiter[i].gmask  := ghost_mask[x];
    waiter[i].gupd   := ghost_upd[x];
  else
    gold[x]       := compose(kind_mask(p3.kind), kind_upd(p3.kind, p3.val), gold[x]);
    mshr[m].upd   := compose(kind_mask(p3.kind), kind_upd(p3.kind, p3.val), mshr[m].upd);
    mshr[m].mask  := or2(kind_mask(p3.kind), mshr[m].mask);
    ghost_upd[x]  := compose(kind_mask(p3.kind), kind_upd(p3.kind, p3.val), ghost_upd[x]);
    ghost_mask[x] := or2(kind_mask(p3.kind), ghost_mask[x]);
  endif;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for x : block_t do
    dram[x]       := 0;
    gold[x]       := 0;
    ghost_mask[x] := 0;
    ghost_upd[x]  := 0;
  endfor;
  way.valid := false;
  way.dirty := false;
  undefine way.blk;
  way.val   := 0;
  clear_stage(p1);
  clear_stage(p2);
  clear_stage(p3);
  for m : mshr_t do
    clear_mshr(m);
  endfor;
  for i : waiter_t do
    clear_waiter(i);
  endfor;
end;

-- -----------------------------------------------------------------------------
-- One clock edge
-- -----------------------------------------------------------------------------
-- c: a client offers operation k on block x with value v this cycle
procedure edge(c : boolean; k : kind_t; x : block_t; v : rec_t);
var n1   : stage_t;
var n2   : stage_t;
var n3   : stage_t;
var fill : boolean;
var fm   : mshr_t;
begin
  clear_stage(n1);
  clear_stage(n2);
  clear_stage(n3);

  -- P2 to P3: tag compare and MSHR search on the current registers
  if p2.valid then
    n3     := p2;
    n3.hit := p2.kind != K_FILL & p2.rd.valid & p2.rd.blk = p2.blk;
    n3.cam := false;
    for m : mshr_t do
      if mshr[m].state != M_FREE & mshr[m].blk = p2.blk then
        n3.cam   := true;
        n3.camid := m;
      endif;
    endfor;
  endif;

  -- P1 to P2: the arrays are read before this edge's P3 write lands
  if p1.valid then
    n2    := p1;
    n2.rd := way;
  endif;

  -- Acceptance: a fill goes first, then the client
  fill := false;
  if !set_busy() then
    for m : mshr_t do
      if !fill & mshr[m].state = M_FILL then
        fill := true;
        fm   := m;
      endif;
    endfor;
    if fill then
      n1.valid := true;
      n1.kind  := K_FILL;
      n1.blk   := mshr[fm].blk;
      n1.fill  := fm;
    elsif c & client_room(k) then
      n1.valid := true;
      n1.kind  := k;
      n1.blk   := x;
      n1.val   := v;
    endif;
  endif;

  -- P3 writes the way and the MSHRs
  if p3.valid then
    stage3();
  endif;
  if fill then
    mshr[fm].state := M_FILL_BUSY;
  endif;

  p1 := n1;
  p2 := n2;
  p3 := n3;
end;

-- AXI responses land after the P3 update of the same edge
procedure r_response(m : mshr_t);
begin
  mshr[m].state := M_FILL;
  mshr[m].data  := dram[mshr[m].blk];
end;

procedure b_response(m : mshr_t);
begin
  if mshr[m].reread then
    -- No write-back of the block is outstanding any more, so it is read
    mshr[m].state  := M_READ_WAIT;
    mshr[m].reread := false;
  else
    clear_mshr(m);
  endif;
end;

ruleset k : kind_t; x : block_t; v : rec_t do
  rule "clock, operation offered"
    client_ok(k, v)
  ==>
  begin
    edge(true, k, x, v);
  end;
endruleset;

ruleset x : block_t do
  rule "clock, idle"
    true
  ==>
  begin
    edge(false, K_LOOKUP, x, 0);
  end;
endruleset;

ruleset c : boolean; k : kind_t; x : block_t; v : rec_t; m : mshr_t do
  rule "clock, R response"
    (c -> client_ok(k, v)) & (!c -> (k = K_LOOKUP & v = 0))
    & mshr[m].state = M_READ_WAIT
  ==>
  begin
    edge(c, k, x, v);
    r_response(m);
  end;

  rule "clock, B response"
    (c -> client_ok(k, v)) & (!c -> (k = K_LOOKUP & v = 0))
    & mshr[m].state = M_WB_WAIT
  ==>
  begin
    edge(c, k, x, v);
    if mshr[m].state = M_WB_WAIT then
      b_response(m);
    endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "one MSHR a block"
  forall m : mshr_t do forall n : mshr_t do
    m = n | mshr[m].state = M_FREE | mshr[n].state = M_FREE | mshr[m].blk != mshr[n].blk
  endforall endforall;

invariant "a cached block has no MSHR"
  !way.valid
  | !(exists m : mshr_t do mshr[m].state != M_FREE & mshr[m].blk = way.blk endexists);

invariant "a write-back carries no update until a miss joins it"
  forall m : mshr_t do
    !is_wb(mshr[m].state) | mshr[m].reread | mshr[m].mask = 0
  endforall;

invariant "owner holds the latest value"
  forall x : block_t do
    ((way.valid & way.blk = x) -> way.val = gold[x])
    & ((way.valid & way.blk = x & !way.dirty) -> dram[x] = gold[x])
    & ((!(way.valid & way.blk = x)
        & !(exists m : mshr_t do mshr[m].state != M_FREE & mshr[m].blk = x endexists))
       -> dram[x] = gold[x])
    & (forall m : mshr_t do
         (mshr[m].state != M_FREE & mshr[m].blk = x)
         -> ((mshr[m].state = M_READ_WAIT
              -> compose(mshr[m].mask, mshr[m].upd, dram[x]) = gold[x])
             & ((mshr[m].state = M_FILL | mshr[m].state = M_FILL_BUSY)
              -> compose(mshr[m].mask, mshr[m].upd, mshr[m].data) = gold[x])
             & (is_wb(mshr[m].state)
              -> compose(mshr[m].mask, mshr[m].upd, dram[x]) = gold[x]))
       endforall)
  endforall;

-- Deadlock freedom: an unfinished state always has a step of its own (a
-- pipeline stage, a fill to issue or a response to wait for), and each moves
-- an operation or an MSHR strictly forward
invariant "an unfinished state can move on its own"
  (!p1.valid & !p2.valid & !p3.valid
   & (forall m : mshr_t do mshr[m].state = M_FREE endforall)
   & (forall i : waiter_t do !waiter[i].valid endforall))
  | p1.valid | p2.valid | p3.valid
  | (exists m : mshr_t do mshr[m].state != M_FREE endexists);

invariant "a busy fill is in the pipeline"
  forall m : mshr_t do
    mshr[m].state != M_FILL_BUSY
    | (p1.valid & p1.kind = K_FILL & p1.fill = m)
    | (p2.valid & p2.kind = K_FILL & p2.fill = m)
    | (p3.valid & p3.kind = K_FILL & p3.fill = m)
  endforall;
