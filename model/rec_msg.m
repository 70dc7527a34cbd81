-- =============================================================================
-- rec_msg.m : record cache message and ownership model
-- =============================================================================

-- Two blocks share the one way of one set, with two MSHRs and a two-bit
-- record (bit 0 best offset, bit 1 patrol result). A reset is the firmware
-- write of the default record, so it is not a kind of its own. A firmware
-- read is a lookup from the other port. An operation takes effect
-- atomically when it arrives; AXI messages travel one slot an ID and the DRAM
-- serves them in any order.

const
  BLOCKS  : 2;
  MSHRS   : 2;
  WAITERS : 1;

type
  block_t  : scalarset(BLOCKS);
  mshr_t   : scalarset(MSHRS);
  waiter_t : scalarset(WAITERS);
  rec_t    : 0..3;
  bit_t    : 0..1;
  kind_t   : enum { K_OFFSET, K_PATROL, K_FW_WRITE };
  mstate_t : enum { M_FREE, M_READ_REQ, M_READ_WAIT, M_WB_REQ, M_WB_WAIT };

  way_t : record
    valid : boolean;
    dirty : boolean;
    blk   : block_t;
    val   : rec_t;
  end;

  mshr_entry_t : record
    state  : mstate_t;
    blk    : block_t;
    mask   : rec_t;
    upd    : rec_t;
    data   : rec_t;
    reread : boolean;
    flush  : boolean;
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

  r_msg_t : record
    pend : boolean;
    data : rec_t;
    err  : boolean;
  end;

var
  dram        : array [block_t] of rec_t;
  gold        : array [block_t] of rec_t;
  ghost_mask  : array [block_t] of rec_t;
  ghost_upd   : array [block_t] of rec_t;
  way         : way_t;
  mshr        : array [mshr_t] of mshr_entry_t;
  waiter      : array [waiter_t] of waiter_entry_t;
  r           : array [mshr_t] of r_msg_t;
  b           : array [mshr_t] of boolean;
  flush_on    : boolean;
  flush_walk  : boolean;
  flush_need  : array [block_t] of boolean;

-- -----------------------------------------------------------------------------
-- Record arithmetic
-- -----------------------------------------------------------------------------
function pick(m : bit_t; u : bit_t; x : bit_t) : bit_t;
begin
  if m = 1 then return u; else return x; endif;
end;

-- Bits set in mask come from upd, the rest from base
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
  case K_OFFSET   : return v % 2;
  case K_PATROL   : return 2 * (v % 2);
  else return v;
  endswitch;
end;

function kind_value_ok(k : kind_t; v : rec_t) : boolean;
begin
  switch k
  case K_OFFSET   : return v <= 1;
  case K_PATROL   : return v <= 1;
  else return true;
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Lookups into the design state
-- -----------------------------------------------------------------------------
function hit(x : block_t) : boolean;
begin
  return way.valid & way.blk = x;
end;

function has_mshr(x : block_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].state != M_FREE & mshr[m].blk = x endexists;
end;

function mshr_of(x : block_t) : mshr_t;
begin
  for m : mshr_t do
    if mshr[m].state != M_FREE & mshr[m].blk = x then return m; endif;
  endfor;
  error "no MSHR for block";
end;

function has_free_mshr() : boolean;
begin
  return exists m : mshr_t do mshr[m].state = M_FREE endexists;
end;

function free_mshr() : mshr_t;
begin
  for m : mshr_t do
    if mshr[m].state = M_FREE then return m; endif;
  endfor;
  error "no free MSHR";
end;

function has_free_waiter() : boolean;
begin
  return exists i : waiter_t do !waiter[i].valid endexists;
end;

function free_waiter() : waiter_t;
begin
  for i : waiter_t do
    if !waiter[i].valid then return i; endif;
  endfor;
  error "no free waiter";
end;

function is_wb(s : mstate_t) : boolean;
begin
  return s = M_WB_REQ | s = M_WB_WAIT;
end;

-- An operation can always be taken unless it opens a miss with no MSHR free
function can_take(x : block_t) : boolean;
begin
  return hit(x) | has_mshr(x) | has_free_mshr();
end;

procedure clear_mshr(m : mshr_t);
begin
  mshr[m].state  := M_FREE;
  undefine mshr[m].blk;
  mshr[m].mask   := 0;
  mshr[m].upd    := 0;
  mshr[m].data   := 0;
  mshr[m].reread := false;
  mshr[m].flush  := false;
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

-- Open a miss on x, or join the one in flight; returns the MSHR
function open_miss(x : block_t) : mshr_t;
var m : mshr_t;
begin
  flush_need[x] := false;
  if has_mshr(x) then
    m := mshr_of(x);
    if is_wb(mshr[m].state) & !mshr[m].reread then
      mshr[m].reread := true;
      ghost_mask[x]  := 0;
      ghost_upd[x]   := 0;
    endif;
  else
    m := free_mshr();
    mshr[m].state := M_READ_REQ;
    mshr[m].blk   := x;
    ghost_mask[x] := 0;
    ghost_upd[x]  := 0;
  endif;
  return m;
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
      flush_need[x] := false;
    endfor;
    way.valid := false;
    way.dirty := false;
    undefine way.blk;
    way.val   := 0;
    for m : mshr_t do
      clear_mshr(m);
      r[m].pend  := false;
      r[m].data  := 0;
      r[m].err   := false;
      b[m]       := false;
    endfor;
    for i : waiter_t do
      clear_waiter(i);
    endfor;
    flush_on   := false;
    flush_walk := false;
  end;

-- -----------------------------------------------------------------------------
-- Client operations
-- -----------------------------------------------------------------------------
ruleset x : block_t; k : kind_t; v : rec_t do
  rule "update"
    kind_value_ok(k, v) & can_take(x)
  ==>
  var m : mshr_t;
  begin
    gold[x]       := compose(kind_mask(k), kind_upd(k, v), gold[x]);
    flush_need[x] := false;
    if hit(x) then
      way.val   := compose(kind_mask(k), kind_upd(k, v), way.val);
      way.dirty := true;
    else
      m := open_miss(x);
      mshr[m].upd   := compose(kind_mask(k), kind_upd(k, v), mshr[m].upd);
      mshr[m].mask  := or2(kind_mask(k), mshr[m].mask);
      ghost_upd[x]  := compose(kind_mask(k), kind_upd(k, v), ghost_upd[x]);
      ghost_mask[x] := or2(kind_mask(k), ghost_mask[x]);
    endif;
  end;
endruleset;

ruleset x : block_t do
  rule "lookup"
    can_take(x) & (hit(x) | has_free_waiter())
  ==>
  var m : mshr_t;
  var i : waiter_t;
  begin
    if hit(x) then
      assert way.val = gold[x] "lookup hit returns the latest value";
    else
      m := open_miss(x);
      i := free_waiter();
      waiter[i].valid  := true;
      waiter[i].m      := m;
      waiter[i].mask   := mshr[m].mask;
      waiter[i].upd    := mshr[m].upd;
      waiter[i].expect := gold[x];
      waiter[i].gmask  := ghost_mask[x];
      waiter[i].gupd   := ghost_upd[x];
    endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Read channel and DRAM
-- -----------------------------------------------------------------------------
ruleset m : mshr_t do
  -- The DRAM reads at the AR handshake, and the R may return at any later time
  rule "ar issue"
    mshr[m].state = M_READ_REQ
  ==>
  begin
    assert !r[m].pend "read ID reused";
    for n : mshr_t do
      assert !(is_wb(mshr[n].state) & mshr[n].blk = mshr[m].blk)
        "read of a block with a write-back outstanding";
    endfor;
    r[m].pend     := true;
    r[m].data     := dram[mshr[m].blk];
    r[m].err      := false;
    mshr[m].state := M_READ_WAIT;
  end;

  rule "ar issue, DRAM error"
    mshr[m].state = M_READ_REQ
  ==>
  begin
    assert !r[m].pend "read ID reused";
    r[m].pend     := true;
    r[m].data     := 0;
    r[m].err      := true;
    mshr[m].state := M_READ_WAIT;
  end;

  -- The fill is installed when R arrives; the pipeline model covers its timing
  rule "r response"
    r[m].pend
  ==>
  var x   : block_t;
  var val : rec_t;
  var dty : boolean;
  begin
    if mshr[m].state != M_READ_WAIT then
      error "R for an MSHR that is not reading";
    endif;
    x := mshr[m].blk;
    assert !hit(x) "fill of a block that is cached";
    if r[m].err then
      -- The default record replaces the block, under the merged updates
      gold[x]       := compose(ghost_mask[x], ghost_upd[x], 0);
      flush_need[x] := false;
    endif;
    val := compose(mshr[m].mask, mshr[m].upd, r[m].data);

    for i : waiter_t do
      if waiter[i].valid & waiter[i].m = m then
        if r[m].err then
          waiter[i].expect := compose(waiter[i].gmask, waiter[i].gupd, 0);
        endif;
        assert compose(waiter[i].mask, waiter[i].upd, r[m].data) = waiter[i].expect
          "waiting lookup returns every earlier operation";
        clear_waiter(i);
      endif;
    endfor;

    -- A dirty victim takes over the MSHR for its write-back
    dty := mshr[m].mask != 0 | r[m].err;
    if way.valid & way.dirty then
      mshr[m].state  := M_WB_REQ;
      mshr[m].blk    := way.blk;
      mshr[m].mask   := 0;
      mshr[m].upd    := 0;
      mshr[m].data   := way.val;
      mshr[m].reread := false;
      mshr[m].flush  := flush_on & !flush_walk;
    else
      clear_mshr(m);
    endif;
    way.valid := true;
    way.dirty := dty;
    way.blk   := x;
    way.val   := val;
    ghost_mask[x] := 0;
    ghost_upd[x]  := 0;
    r[m].pend := false;
    r[m].data := 0;
    r[m].err  := false;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Write channel and DRAM
-- -----------------------------------------------------------------------------
ruleset m : mshr_t do
  -- The DRAM writes at the W handshake, and the B may return at any later time
  rule "w issue"
    mshr[m].state = M_WB_REQ
  ==>
  begin
    assert !b[m] "write ID reused";
    dram[mshr[m].blk] := mshr[m].data;
    b[m]              := true;
    mshr[m].state     := M_WB_WAIT;
  end;

  rule "b response"
    b[m]
  ==>
  begin
    if mshr[m].state != M_WB_WAIT then
      error "B for an MSHR that is not writing";
    endif;
    b[m] := false;
    if mshr[m].reread then
      mshr[m].state  := M_READ_REQ;
      mshr[m].reread := false;
      mshr[m].flush  := false;
      mshr[m].data   := 0;
    else
      clear_mshr(m);
    endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Flush
-- -----------------------------------------------------------------------------
rule "flush request"
  !flush_on
==>
begin
  flush_on   := true;
  flush_walk := false;
  for x : block_t do
    flush_need[x] := false;
  endfor;
  if way.valid & way.dirty then
    flush_need[way.blk] := true;
  endif;
  -- A write-back that a miss has joined with an update carries a value that
  -- is not yet in the cache, so the flush does not cover it
  for m : mshr_t do
    if is_wb(mshr[m].state) then
      mshr[m].flush := true;
      flush_need[mshr[m].blk] := mshr[m].mask = 0;
    endif;
  endfor;
end;

rule "flush walk"
  flush_on & !flush_walk & (!(way.valid & way.dirty) | has_free_mshr())
==>
var m : mshr_t;
begin
  if way.valid & way.dirty then
    m := free_mshr();
    mshr[m].state := M_WB_REQ;
    mshr[m].blk   := way.blk;
    mshr[m].data  := way.val;
    mshr[m].flush := true;
    way.valid     := false;
    way.dirty     := false;
  endif;
  flush_walk := true;
end;

rule "flush response"
  flush_on & flush_walk & (forall m : mshr_t do !mshr[m].flush endforall)
==>
begin
  for x : block_t do
    assert !flush_need[x] | dram[x] = gold[x] "flush left a dirty value out of DRAM";
    flush_need[x] := false;
  endfor;
  flush_on := false;
  flush_walk := false;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "one MSHR a block"
  forall m : mshr_t do forall n : mshr_t do
    m = n | mshr[m].state = M_FREE | mshr[n].state = M_FREE | mshr[m].blk != mshr[n].blk
  endforall endforall;

invariant "a cached block has no MSHR"
  !way.valid | !has_mshr(way.blk);

invariant "a write-back carries no update until a miss joins it"
  forall m : mshr_t do
    !is_wb(mshr[m].state) | mshr[m].reread | mshr[m].mask = 0
  endforall;

invariant "a lookup waits only on an open miss"
  forall i : waiter_t do
    !waiter[i].valid
    | mshr[waiter[i].m].state = M_READ_REQ
    | mshr[waiter[i].m].state = M_READ_WAIT
    | (is_wb(mshr[waiter[i].m].state) & mshr[waiter[i].m].reread)
  endforall;

-- Exactly one place holds the latest value of each block
invariant "owner holds the latest value"
  forall x : block_t do
    (hit(x) -> way.val = gold[x])
    & (hit(x) & !way.dirty -> dram[x] = gold[x])
    & (!hit(x) & !has_mshr(x) -> dram[x] = gold[x])
    & (forall m : mshr_t do
         (mshr[m].state != M_FREE & mshr[m].blk = x)
         -> (((mshr[m].state = M_READ_REQ | (mshr[m].state = M_READ_WAIT & (!r[m].pend | r[m].err)))
              -> compose(mshr[m].mask, mshr[m].upd, dram[x]) = gold[x])
             & ((mshr[m].state = M_READ_WAIT & r[m].pend & !r[m].err)
              -> compose(mshr[m].mask, mshr[m].upd, r[m].data) = gold[x])
             & (is_wb(mshr[m].state)
              -> compose(mshr[m].mask, mshr[m].upd, mshr[m].data) = gold[x]))
       endforall)
  endforall;

invariant "a pending read has its R in flight"
  forall m : mshr_t do
    (mshr[m].state = M_READ_WAIT) = r[m].pend
  endforall;

invariant "a pending write has its B in flight"
  forall m : mshr_t do
    (mshr[m].state = M_WB_WAIT) = b[m]
  endforall;

-- Deadlock freedom: unless idle, some step other than a client operation is
-- enabled, and each such step moves an MSHR or the flush strictly forward,
-- so with no new operations every state drains
invariant "an unfinished state can move on its own"
  ((forall m : mshr_t do mshr[m].state = M_FREE endforall)
   & (forall i : waiter_t do !waiter[i].valid endforall)
   & !flush_on)
  | (exists m : mshr_t do
       mshr[m].state = M_READ_REQ | r[m].pend | mshr[m].state = M_WB_REQ | b[m]
     endexists)
  | (flush_on & !flush_walk & (!(way.valid & way.dirty) | has_free_mshr()))
  | (flush_on & flush_walk & (forall m : mshr_t do !mshr[m].flush endforall));
