-- Node cache, MSHRs and stack spill/fill of Jonkoping-RTU at message level

const
  NUM_CTX: 2;
  NUM_RAYS: 3;
  NUM_ADDRS: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  NUM_FILL_TRK: 1;
  CAP_CTX0: 1;
  CAP_CTX1: 1;
  STEPS: 2;
  LIVES: 4;
  MAX_ERRORS: 1;
  MAX_RESETS: 1;
  MAX_OUTSTANDING: NUM_MSHRS + NUM_FILL_TRK + NUM_RAYS;
  -- staging pool of POOL_SHARE plus one block per context, weights 2 and 1
  POOL_SHARE: 1;
  NUM_BLOCKS: POOL_SHARE + NUM_CTX;
  WEIGHT_CTX0: 2;
  WEIGHT_CTX1: 1;

type
  ctx_t: 0..NUM_CTX - 1;
  ray_t: scalarset(NUM_RAYS);
  addr_t: 0..NUM_ADDRS - 1;
  way_t: 0..NUM_WAYS - 1;
  mshr_t: 0..NUM_MSHRS - 1;
  trk_t: 0..NUM_FILL_TRK - 1;
  epoch_t: 0..MAX_RESETS;
  gen_t: 0..1;
  ver_t: 0..STEPS;
  step_t: 0..STEPS;
  count_t: 0..NUM_RAYS;
  queue_t: 0..NUM_RAYS - 1;
  blocks_t: 0..NUM_RAYS;
  weight_t: 0..WEIGHT_CTX0 + WEIGHT_CTX1;
  held_t: 0..NUM_MSHRS;
  outstanding_t: 0..MAX_OUTSTANDING;

  ctx_state_t: enum {C_RUNNING, C_ERROR, C_RESETTING, C_SWEEPING, C_DISABLED};
  line_state_t: enum {L_INVALID, L_PENDING, L_VALID};
  ray_loc_t: enum {R_FREE, R_READY, R_PIPE, R_CHAINED, R_MISS_WAIT,
                   R_STACK_WAIT, R_FILLING, R_DONE};
  stack_op_t: enum {OP_PUSH, OP_POP};

  -- a spilled block is identified by the ray life that wrote it and its version
  stamp_t: record
    gen: gen_t;
    ver: ver_t;
  end;

  ctx_rec: record
    state: ctx_state_t;
    epoch: epoch_t;
    held: held_t;
    outstanding: outstanding_t;
    way_credit: boolean;
  end;

  -- miss-wait list, oldest first
  wait_list_rec: record
    len: 0..NUM_RAYS;
    q: array [queue_t] of ray_t;
  end;

  line_rec: record
    state: line_state_t;
    pinned: boolean;
    mshr: mshr_t;
    tag_ctx: ctx_t;
    tag_addr: addr_t;
    data_ctx: ctx_t;
    data_epoch: epoch_t;
    data_addr: addr_t;
  end;

  mshr_rec: record
    busy: boolean;
    reading: boolean;
    ctx: ctx_t;
    addr: addr_t;
    way: way_t;
    count: count_t;
    chain: array [ray_t] of boolean;
  end;

  trk_rec: record
    busy: boolean;
    ray: ray_t;
  end;

  -- the slave's view of a read in flight, with AxUSER carried as ctx
  read_rec: record
    busy: boolean;
    beats: 0..1;
    ctx: ctx_t;
    epoch: epoch_t;
    addr: addr_t;
  end;

  write_rec: record
    busy: boolean;
    ctx: ctx_t;
    stamp: stamp_t;
  end;

  ray_rec: record
    loc: ray_loc_t;
    ctx: ctx_t;
    gen: gen_t;
    addr: addr_t;
    steps: step_t;
    ring: 0..1;
    blocks: 0..1;
    ver: ver_t;
    owes: boolean;
    owed: mshr_t;
    reserve: boolean;
    promise: boolean;
    no_way: boolean;
  end;

var
  ctxs: array [ctx_t] of ctx_rec;
  lines: array [way_t] of line_rec;
  mshrs: array [mshr_t] of mshr_rec;
  trks: array [trk_t] of trk_rec;
  node_reads: array [mshr_t] of read_rec;
  fill_reads: array [trk_t] of read_rec;
  writes: array [ray_t] of write_rec;
  stack_mem: array [ctx_t] of array [ray_t] of stamp_t;
  rays: array [ray_t] of ray_rec;
  spills: array [ray_t] of 0..1;
  ready: array [ray_t] of boolean;
  miss_wait: array [ray_t] of boolean;
  wait_lists: array [ctx_t] of wait_list_rec;
  staged: array [ray_t] of boolean;
  stage_stamp: array [ray_t] of stamp_t;
  way_turn: ctx_t;
  slot_gen: array [ray_t] of gen_t;
  lives: 0..LIVES;
  resets: 0..MAX_RESETS;
  errors: 0..MAX_ERRORS;

-- configuration

function cap(c: ctx_t): outstanding_t;
begin
  if c = 0 then return CAP_CTX0; else return CAP_CTX1; end;
end;

function weight(c: ctx_t): weight_t;
begin
  if c = 0 then return WEIGHT_CTX0; else return WEIGHT_CTX1; end;
end;

-- context 1 owns both ways and can pin the only way of context 0
function in_mask(c: ctx_t; w: way_t): boolean;
begin
  return c = 1 | w = 0;
end;

-- queries

function tag_match(w: way_t; c: ctx_t; a: addr_t): boolean;
begin
  return lines[w].state != L_INVALID & lines[w].tag_ctx = c & lines[w].tag_addr = a;
end;

function evictable(w: way_t): boolean;
begin
  return lines[w].state = L_INVALID | (lines[w].state = L_VALID & !lines[w].pinned);
end;

-- a staged spill keeps one unit of its context's cap from reads
function staged_in(c: ctx_t): boolean;
begin
  return exists r: ray_t do staged[r] & rays[r].ctx = c endexists;
end;

function read_room(c: ctx_t): boolean;
begin
  if staged_in(c) then
    return ctxs[c].outstanding + 1 < cap(c);
  else
    return ctxs[c].outstanding < cap(c);
  end;
end;

function has_room(c: ctx_t): boolean;
begin
  return ctxs[c].held < cap(c) & read_room(c);
end;

function can_allocate(c: ctx_t): boolean;
begin
  return has_room(c)
       & (exists m: mshr_t do !mshrs[m].busy endexists)
       & (exists w: way_t do in_mask(c, w) & evictable(w) endexists);
end;

-- staging blocks held, reserved or staged
function blocks_of(c: ctx_t): blocks_t;
var
  n: blocks_t;
begin
  n := 0;
  for r: ray_t do
    if rays[r].loc != R_FREE then
      if rays[r].ctx = c & (rays[r].reserve | staged[r]) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function pool_used(): blocks_t;
var
  n: blocks_t;
begin
  n := 0;
  for r: ray_t do
    if rays[r].reserve | staged[r] then
      n := n + 1;
    end;
  end;
  return n;
end;

function weight_sum(): weight_t;
var
  n: weight_t;
begin
  n := 0;
  for c: ctx_t do
    if ctxs[c].state = C_RUNNING then
      n := n + weight(c);
    end;
  end;
  return n;
end;

function may_reserve(c: ctx_t): boolean;
begin
  return pool_used() < NUM_BLOCKS & blocks_of(c) * weight_sum() <= POOL_SHARE * weight(c);
end;

-- promises: rays woken from a miss-wait list and not yet looked up again
function promises(): count_t;
var
  n: count_t;
begin
  n := 0;
  for r: ray_t do
    if rays[r].promise then
      n := n + 1;
    end;
  end;
  return n;
end;

function promises_of(c: ctx_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for r: ray_t do
    if rays[r].promise then
      if rays[r].ctx = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function free_mshrs(): held_t;
var
  n: held_t;
begin
  n := 0;
  for m: mshr_t do
    if !mshrs[m].busy then
      n := n + 1;
    end;
  end;
  return n;
end;

function has_no_way_waiter(c: ctx_t): boolean;
begin
  return exists r: ray_t do miss_wait[r] & rays[r].ctx = c & rays[r].no_way endexists;
end;

function quiescent(): boolean;
begin
  return (forall r: ray_t do rays[r].loc = R_FREE endforall)
       & (forall m: mshr_t do !mshrs[m].busy & !node_reads[m].busy endforall)
       & (forall f: trk_t do !trks[f].busy & !fill_reads[f].busy endforall)
       & (forall r: ray_t do !writes[r].busy endforall)
       & (forall w: way_t do !(lines[w].state = L_VALID & lines[w].pinned) endforall)
       & (forall r: ray_t do !staged[r] endforall)
       & (forall c: ctx_t do
            ctxs[c].state != C_RESETTING & ctxs[c].state != C_SWEEPING
          endforall);
end;

function chain_length(m: mshr_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for r: ray_t do
    if mshrs[m].chain[r] then
      n := n + 1;
    end;
  end;
  return n;
end;

function owing(m: mshr_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for r: ray_t do
    if rays[r].owes then
      if rays[r].owed = m then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function held_by(c: ctx_t): held_t;
var
  n: held_t;
begin
  n := 0;
  for m: mshr_t do
    if mshrs[m].busy then
      if mshrs[m].ctx = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function in_flight(c: ctx_t): outstanding_t;
var
  n: outstanding_t;
begin
  n := 0;
  for m: mshr_t do
    if node_reads[m].busy then
      if node_reads[m].ctx = c then
        n := n + 1;
      end;
    end;
  end;
  for f: trk_t do
    if fill_reads[f].busy then
      if fill_reads[f].ctx = c then
        n := n + 1;
      end;
    end;
  end;
  for s: ray_t do
    if writes[s].busy then
      if writes[s].ctx = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- miss-wait lists

procedure join_wait(r: ray_t);
var
  c: ctx_t;
begin
  c := rays[r].ctx;
  miss_wait[r] := true;
  rays[r].loc := R_MISS_WAIT;
  wait_lists[c].q[wait_lists[c].len] := r;
  wait_lists[c].len := wait_lists[c].len + 1;
end;

procedure pop_head(c: ctx_t);
begin
  for i: queue_t do
    if i + 1 < wait_lists[c].len then
      wait_lists[c].q[i] := wait_lists[c].q[i + 1];
    end;
  end;
  wait_lists[c].len := wait_lists[c].len - 1;
  undefine wait_lists[c].q[wait_lists[c].len];
end;

-- a freed way goes to one context, in turn, whose mask holds it and whose
-- list has a ray that found no way
procedure wake_way(w: way_t);
var
  given: boolean;
  c: ctx_t;
begin
  given := false;
  c := way_turn;
  for i: ctx_t do
    if !given & in_mask(c, w) & has_no_way_waiter(c) then
      cover "way release goes to another context's waiter"
        exists r: ray_t do miss_wait[r] & rays[r].ctx != c endexists;
      ctxs[c].way_credit := true;
      given := true;
      if c = NUM_CTX - 1 then way_turn := 0; else way_turn := c + 1; end;
    end;
    if c = NUM_CTX - 1 then c := 0; else c := c + 1; end;
  end;
end;

-- a stopping context hands its whole list back for the scheduler to abort
-- at pick; the RTL hands it out ray by ray, which the abort makes equivalent
procedure hand_out(c: ctx_t);
begin
  for r: ray_t do
    if miss_wait[r] then
      if rays[r].ctx = c then
        miss_wait[r] := false;
        rays[r].no_way := false;
        rays[r].loc := R_READY;
        ready[r] := true;
      end;
    end;
  end;
  wait_lists[c].len := 0;
  for i: queue_t do
    undefine wait_lists[c].q[i];
  end;
end;

procedure invalidate(w: way_t);
begin
  lines[w].state := L_INVALID;
  lines[w].pinned := false;
  undefine lines[w].mshr;
  undefine lines[w].tag_ctx;
  undefine lines[w].tag_addr;
  undefine lines[w].data_ctx;
  undefine lines[w].data_epoch;
  undefine lines[w].data_addr;
end;

procedure context_error(c: ctx_t);
begin
  if ctxs[c].state = C_RUNNING then
    ctxs[c].state := C_ERROR;
    hand_out(c);
  end;
end;

-- ray end and MSHR release

-- the slot is freed once the result is out and its spill writes have
-- responded; the stack block it leaves in memory is of no further use
procedure release(r: ray_t);
begin
  assert !staged[r] "slot freed with its spill still staged";
  undefine stack_mem[rays[r].ctx][r];
  rays[r].loc := R_FREE;
  undefine rays[r].ctx;
end;

procedure finish(r: ray_t);
begin
  rays[r].loc := R_DONE;
  undefine rays[r].addr;
  undefine rays[r].steps;
  undefine rays[r].ring;
  undefine rays[r].blocks;
  undefine rays[r].ver;
  undefine rays[r].gen;
  rays[r].owes := false;
  undefine rays[r].owed;
  rays[r].reserve := false;
  rays[r].promise := false;
  rays[r].no_way := false;
  if spills[r] = 0 then
    release(r);
  end;
end;

procedure try_free_mshr(m: mshr_t);
var
  w: way_t;
  c: ctx_t;
begin
  if mshrs[m].busy & !mshrs[m].reading & mshrs[m].count = 0 then
    w := mshrs[m].way;
    c := mshrs[m].ctx;
    if lines[w].state = L_VALID & lines[w].pinned then
      if lines[w].mshr = m then
        lines[w].pinned := false;
        undefine lines[w].mshr;
      end;
    end;
    ctxs[c].held := ctxs[c].held - 1;
    mshrs[m].busy := false;
    undefine mshrs[m].ctx;
    undefine mshrs[m].addr;
    undefine mshrs[m].way;
    wake_way(w);
  end;
end;

procedure drop_owed(r: ray_t);
var
  m: mshr_t;
begin
  if rays[r].owes then
    m := rays[r].owed;
    mshrs[m].count := mshrs[m].count - 1;
    rays[r].owes := false;
    undefine rays[r].owed;
    try_free_mshr(m);
  end;
end;

procedure to_ready(r: ray_t);
begin
  rays[r].loc := R_READY;
  ready[r] := true;
end;

-- pop one stack entry and route the ray; with no lookups left, entries are culled
procedure pop(r: ray_t; a: addr_t);
begin
  if rays[r].ring = 1 then
    rays[r].ring := 0;
    if rays[r].steps > 0 then
      rays[r].addr := a;
      to_ready(r);
      return;
    end;
  end;
  if rays[r].blocks = 1 then
    rays[r].loc := R_STACK_WAIT;
    undefine rays[r].addr;
  else
    finish(r);
  end;
end;

-- start

startstate
begin
  for c: ctx_t do
    ctxs[c].state := C_RUNNING;
    ctxs[c].epoch := 0;
    ctxs[c].held := 0;
    ctxs[c].outstanding := 0;
    ctxs[c].way_credit := false;
    wait_lists[c].len := 0;
    for i: queue_t do
      undefine wait_lists[c].q[i];
    end;
    for r: ray_t do
      undefine stack_mem[c][r];
    end;
  end;
  for w: way_t do
    invalidate(w);
  end;
  for m: mshr_t do
    mshrs[m].busy := false;
    mshrs[m].reading := false;
    undefine mshrs[m].ctx;
    undefine mshrs[m].addr;
    undefine mshrs[m].way;
    mshrs[m].count := 0;
    for r: ray_t do
      mshrs[m].chain[r] := false;
    end;
    node_reads[m].busy := false;
    undefine node_reads[m].beats;
    undefine node_reads[m].ctx;
    undefine node_reads[m].epoch;
    undefine node_reads[m].addr;
  end;
  for f: trk_t do
    trks[f].busy := false;
    undefine trks[f].ray;
    fill_reads[f].busy := false;
    undefine fill_reads[f].beats;
    undefine fill_reads[f].ctx;
    undefine fill_reads[f].epoch;
    undefine fill_reads[f].addr;
  end;
  for r: ray_t do
    writes[r].busy := false;
    undefine writes[r].ctx;
    undefine writes[r].stamp;
    spills[r] := 0;
    rays[r].loc := R_FREE;
    undefine rays[r].ctx;
    undefine rays[r].addr;
    undefine rays[r].steps;
    undefine rays[r].ring;
    undefine rays[r].blocks;
    undefine rays[r].ver;
    undefine rays[r].gen;
    rays[r].owes := false;
    undefine rays[r].owed;
    rays[r].reserve := false;
    rays[r].promise := false;
    rays[r].no_way := false;
    ready[r] := false;
    miss_wait[r] := false;
    staged[r] := false;
    undefine stage_stamp[r];
    slot_gen[r] := 0;
  end;
  way_turn := 0;
  lives := 0;
  resets := 0;
  errors := 0;
end;

-- admission

ruleset r: ray_t; c: ctx_t do
  rule "admit"
    rays[r].loc = R_FREE & ctxs[c].state = C_RUNNING & lives < LIVES
  ==>
  begin
    cover "slot reused" slot_gen[r] = 1;
    rays[r].ctx := c;
    rays[r].gen := 1 - slot_gen[r];
    slot_gen[r] := rays[r].gen;
    lives := lives + 1;
    rays[r].addr := 0;
    rays[r].steps := STEPS;
    rays[r].ring := 0;
    rays[r].blocks := 0;
    rays[r].ver := 0;
    to_ready(r);
  end;
endruleset;

-- box issue and lookup

ruleset r: ray_t do
  rule "abort at pick"
    rays[r].loc = R_READY & ctxs[rays[r].ctx].state != C_RUNNING
  ==>
  begin
    ready[r] := false;
    drop_owed(r);
    finish(r);
  end;
endruleset;

-- a ray whose next push could spill issues only with a staging block
-- reserved, so box writeback always finds one
function deep(r: ray_t): boolean;
begin
  return rays[r].ring = 1 & rays[r].blocks = 0;
end;

function may_issue(r: ray_t): boolean;
var
  c: ctx_t;
begin
  c := rays[r].ctx;
  if ctxs[c].state != C_RUNNING then
    return false;
  end;
  if deep(r) & !may_reserve(c) then
    return false;
  end;
  return true;
end;

procedure issue(r: ray_t);
begin
  ready[r] := false;
  rays[r].promise := false;
  if deep(r) then
    cover "context holds a second staging block" blocks_of(rays[r].ctx) > 0;
    rays[r].reserve := true;
  end;
end;

ruleset r: ray_t; w: way_t do
  rule "issue hit"
    rays[r].loc = R_READY & may_issue(r)
    & lines[w].state = L_VALID & tag_match(w, rays[r].ctx, rays[r].addr)
  ==>
  var
    c: ctx_t;
  begin
    c := rays[r].ctx;
    assert lines[w].data_ctx = c & lines[w].data_epoch = ctxs[c].epoch
         & lines[w].data_addr = rays[r].addr "lookup sees another line's data";
    issue(r);
    rays[r].steps := rays[r].steps - 1;
    drop_owed(r);
    rays[r].loc := R_PIPE;
  end;

  rule "issue secondary miss"
    rays[r].loc = R_READY & may_issue(r)
    & lines[w].state = L_PENDING & tag_match(w, rays[r].ctx, rays[r].addr)
  ==>
  var
    m: mshr_t;
  begin
    m := lines[w].mshr;
    cover "secondary miss chains a second ray" mshrs[m].count > 0;
    assert mshrs[m].busy & mshrs[m].reading & mshrs[m].ctx = rays[r].ctx
         "chain on another context's MSHR";
    issue(r);
    rays[r].reserve := false;
    drop_owed(r);
    mshrs[m].chain[r] := true;
    mshrs[m].count := mshrs[m].count + 1;
    rays[r].loc := R_CHAINED;
  end;
endruleset;

ruleset r: ray_t; w: way_t; m: mshr_t do
  rule "issue primary miss"
    rays[r].loc = R_READY & may_issue(r)
    & !(exists v: way_t do tag_match(v, rays[r].ctx, rays[r].addr) endexists)
    & has_room(rays[r].ctx) & !mshrs[m].busy
    & in_mask(rays[r].ctx, w) & evictable(w)
  ==>
  var
    c: ctx_t;
  begin
    c := rays[r].ctx;
    issue(r);
    rays[r].reserve := false;

    mshrs[m].busy := true;
    mshrs[m].reading := true;
    mshrs[m].ctx := c;
    mshrs[m].addr := rays[r].addr;
    mshrs[m].way := w;
    mshrs[m].count := 1;
    mshrs[m].chain[r] := true;
    ctxs[c].held := ctxs[c].held + 1;

    cover "victim is another context's valid line"
      lines[w].state = L_VALID & lines[w].tag_ctx != c;
    invalidate(w);
    lines[w].state := L_PENDING;
    lines[w].mshr := m;
    lines[w].tag_ctx := c;
    lines[w].tag_addr := rays[r].addr;

    node_reads[m].busy := true;
    node_reads[m].beats := 0;
    node_reads[m].ctx := c;
    node_reads[m].epoch := ctxs[c].epoch;
    node_reads[m].addr := rays[r].addr;
    ctxs[c].outstanding := ctxs[c].outstanding + 1;

    rays[r].loc := R_CHAINED;
    -- the owed count moves to the new MSHR only after it is taken
    drop_owed(r);
  end;
endruleset;

ruleset r: ray_t do
  rule "issue miss wait"
    rays[r].loc = R_READY & may_issue(r)
    & !(exists v: way_t do tag_match(v, rays[r].ctx, rays[r].addr) endexists)
    & !can_allocate(rays[r].ctx)
  ==>
  var
    c: ctx_t;
  begin
    c := rays[r].ctx;
    issue(r);
    rays[r].reserve := false;
    drop_owed(r);
    rays[r].no_way := !(exists w: way_t do in_mask(c, w) & evictable(w) endexists);
    join_wait(r);
  end;
endruleset;

-- wake-up of a list head, one per free resource: free MSHRs beyond the
-- promises, room under the cap beyond the context's promises, and for a head
-- that found no way a way freed for its context since
ruleset c: ctx_t do
  rule "wake head"
    ctxs[c].state = C_RUNNING & wait_lists[c].len > 0
    & !(exists w: way_t do lines[w].state = L_PENDING
          & tag_match(w, c, rays[wait_lists[c].q[0]].addr) endexists)
    & free_mshrs() > promises()
    & ctxs[c].held + promises_of(c) < cap(c)
    & (!rays[wait_lists[c].q[0]].no_way | ctxs[c].way_credit
       | (free_mshrs() = NUM_MSHRS & promises() = 0))
  ==>
  var
    r: ray_t;
  begin
    r := wait_lists[c].q[0];
    cover "head woken by a way freed for it" rays[r].no_way & ctxs[c].way_credit;
    if rays[r].no_way then
      ctxs[c].way_credit := false;
    end;
    pop_head(c);
    miss_wait[r] := false;
    rays[r].promise := true;
    rays[r].no_way := false;
    to_ready(r);
  end;

  -- a head whose line went pending waits on that MSHR, without a promise
  rule "head chains on its pending line"
    ctxs[c].state = C_RUNNING & wait_lists[c].len > 0
    & exists w: way_t do lines[w].state = L_PENDING
        & tag_match(w, c, rays[wait_lists[c].q[0]].addr) endexists
  ==>
  var
    r: ray_t;
    m: mshr_t;
  begin
    r := wait_lists[c].q[0];
    for w: way_t do
      if lines[w].state = L_PENDING then
        if tag_match(w, c, rays[r].addr) then
          m := lines[w].mshr;
        end;
      end;
    end;
    cover "head chained on a line that went pending" true;
    assert mshrs[m].busy & mshrs[m].reading & mshrs[m].ctx = c "head chains on a closed MSHR";
    pop_head(c);
    miss_wait[r] := false;
    rays[r].no_way := false;
    mshrs[m].chain[r] := true;
    mshrs[m].count := mshrs[m].count + 1;
    rays[r].loc := R_CHAINED;
  end;

endruleset;

-- box writeback

ruleset r: ray_t; op: stack_op_t; a: addr_t do
  rule "box writeback"
    rays[r].loc = R_PIPE
  ==>
  var
    c: ctx_t;
  begin
    c := rays[r].ctx;
    -- after its last lookup a ray pops with culling, so its last push
    -- is popped again at once
    switch op
    case OP_PUSH:
      if rays[r].ring = 1 then
        assert rays[r].blocks = 0 "push beyond the modelled stack";
        assert rays[r].reserve "box writeback spills without a staging block";
        rays[r].ver := rays[r].ver + 1;
        staged[r] := true;
        stage_stamp[r].gen := rays[r].gen;
        stage_stamp[r].ver := rays[r].ver;
        spills[r] := spills[r] + 1;
        rays[r].blocks := 1;
      end;
      rays[r].reserve := false;
      rays[r].ring := 1;
      if rays[r].steps > 0 then
        rays[r].addr := a;
        to_ready(r);
      else
        pop(r, a);
      end;
    case OP_POP:
      rays[r].reserve := false;
      pop(r, a);
    endswitch;
  end;
endruleset;

-- stack fill

ruleset r: ray_t do
  rule "stack abort"
    rays[r].loc = R_STACK_WAIT & ctxs[rays[r].ctx].state != C_RUNNING
  ==>
  begin
    finish(r);
  end;
endruleset;

ruleset r: ray_t; f: trk_t do
  rule "fill issue"
    rays[r].loc = R_STACK_WAIT & ctxs[rays[r].ctx].state = C_RUNNING
    & spills[r] = 0 & !trks[f].busy
    & read_room(rays[r].ctx)
  ==>
  var
    c: ctx_t;
  begin
    c := rays[r].ctx;
    trks[f].busy := true;
    trks[f].ray := r;
    fill_reads[f].busy := true;
    fill_reads[f].beats := 0;
    fill_reads[f].ctx := c;
    fill_reads[f].epoch := ctxs[c].epoch;
    ctxs[c].outstanding := ctxs[c].outstanding + 1;
    rays[r].loc := R_FILLING;
  end;
endruleset;

-- spill writes from the staging pool

ruleset s: ray_t do
  rule "spill issue"
    staged[s] & ctxs[rays[s].ctx].state = C_RUNNING
    & ctxs[rays[s].ctx].outstanding < cap(rays[s].ctx)
  ==>
  var
    c: ctx_t;
  begin
    c := rays[s].ctx;
    assert !writes[s].busy "second write in flight on one ID";
    writes[s].busy := true;
    writes[s].ctx := c;
    writes[s].stamp := stage_stamp[s];
    ctxs[c].outstanding := ctxs[c].outstanding + 1;
    staged[s] := false;
    undefine stage_stamp[s];
  end;

  -- a context in ERROR or RESETTING never writes its staged blocks
  rule "spill drop"
    staged[s] & ctxs[rays[s].ctx].state != C_RUNNING
  ==>
  begin
    cover "staged spill dropped" true;
    assert ctxs[rays[s].ctx].state = C_ERROR | ctxs[rays[s].ctx].state = C_RESETTING
         "spill staged for a context that has been reset";
    staged[s] := false;
    undefine stage_stamp[s];
    spills[s] := spills[s] - 1;
    if rays[s].loc = R_DONE & spills[s] = 0 then
      release(s);
    end;
  end;
endruleset;

-- AXI slave: write response, in order per ID, any order between IDs

ruleset s: ray_t; bad: boolean do
  rule "write response"
    writes[s].busy & (!bad | errors < MAX_ERRORS)
  ==>
  var
    c: ctx_t;
  begin
    c := writes[s].ctx;
    if !bad then
      stack_mem[c][s] := writes[s].stamp;
    end;

    -- master routes the response by ID to the slot and its context
    assert spills[s] > 0 "write response the slot does not expect";
    assert rays[s].loc != R_FREE & rays[s].ctx = c "write response routed to another context";
    spills[s] := spills[s] - 1;
    ctxs[c].outstanding := ctxs[c].outstanding - 1;
    writes[s].busy := false;
    undefine writes[s].ctx;
    undefine writes[s].stamp;
    if bad then
      cover "spill write error" true;
      errors := errors + 1;
      context_error(c);
    end;
    if rays[s].loc = R_DONE & spills[s] = 0 then
      release(s);
    end;
  end;
endruleset;

-- AXI slave: read beats, interleaved between IDs; the first beat of every
-- read has its own entry, so RREADY never drops

ruleset m: mshr_t do
  rule "node read first beat"
    node_reads[m].busy & node_reads[m].beats = 0
  ==>
  begin
    assert mshrs[m].busy & mshrs[m].reading & mshrs[m].ctx = node_reads[m].ctx
         "read beat the MSHR does not expect";
    cover "read beats interleaved between IDs"
      exists n: mshr_t do node_reads[n].busy & node_reads[n].beats = 1 endexists
    | exists f: trk_t do fill_reads[f].busy & fill_reads[f].beats = 1 endexists;
    node_reads[m].beats := 1;
  end;
endruleset;

ruleset m: mshr_t; bad: boolean do
  rule "node read last beat"
    node_reads[m].busy & node_reads[m].beats = 1 & (!bad | errors < MAX_ERRORS)
  ==>
  var
    c: ctx_t;
    w: way_t;
  begin
    c := node_reads[m].ctx;
    assert mshrs[m].busy & mshrs[m].reading & mshrs[m].ctx = c
         "read beat the MSHR does not expect";
    w := mshrs[m].way;
    assert lines[w].state = L_PENDING & lines[w].mshr = m
         "fill finds its line no longer pending on its MSHR";
    assert ctxs[c].state != C_SWEEPING & ctxs[c].state != C_DISABLED
         "read response for a context that has been reset";

    mshrs[m].reading := false;
    ctxs[c].outstanding := ctxs[c].outstanding - 1;

    if !bad & ctxs[c].state != C_RESETTING then
      -- install, close the chain and walk it
      lines[w].state := L_VALID;
      lines[w].pinned := true;
      lines[w].data_ctx := c;
      lines[w].data_epoch := node_reads[m].epoch;
      lines[w].data_addr := node_reads[m].addr;
      for r: ray_t do
        if mshrs[m].chain[r] then
          mshrs[m].chain[r] := false;
          rays[r].owes := true;
          rays[r].owed := m;
          to_ready(r);
        end;
      end;
    else
      invalidate(w);
      for r: ray_t do
        if mshrs[m].chain[r] then
          mshrs[m].chain[r] := false;
          mshrs[m].count := mshrs[m].count - 1;
          finish(r);
        end;
      end;
      if bad then
        cover "read error fails chained rays" mshrs[m].count = 0;
        errors := errors + 1;
        context_error(c);
      end;
    end;

    node_reads[m].busy := false;
    undefine node_reads[m].beats;
    undefine node_reads[m].ctx;
    undefine node_reads[m].epoch;
    undefine node_reads[m].addr;
    try_free_mshr(m);
    if lines[w].state = L_INVALID then
      wake_way(w);
    end;
  end;
endruleset;

ruleset f: trk_t do
  rule "fill read first beat"
    fill_reads[f].busy & fill_reads[f].beats = 0
  ==>
  begin
    assert trks[f].busy "read beat the fill tracker does not expect";
    fill_reads[f].beats := 1;
  end;
endruleset;

ruleset f: trk_t; bad: boolean; a: addr_t do
  rule "fill read last beat"
    fill_reads[f].busy & fill_reads[f].beats = 1 & (!bad | errors < MAX_ERRORS)
  ==>
  var
    c: ctx_t;
    r: ray_t;
  begin
    c := fill_reads[f].ctx;
    assert trks[f].busy "read beat the fill tracker does not expect";
    r := trks[f].ray;
    assert rays[r].loc = R_FILLING & rays[r].ctx = c "fill routed to another context";

    ctxs[c].outstanding := ctxs[c].outstanding - 1;
    trks[f].busy := false;
    undefine trks[f].ray;
    fill_reads[f].busy := false;
    undefine fill_reads[f].beats;
    undefine fill_reads[f].ctx;
    undefine fill_reads[f].epoch;
    undefine fill_reads[f].addr;

    if bad then
      errors := errors + 1;
      context_error(c);
      finish(r);
    elsif ctxs[c].state != C_RUNNING then
      finish(r);
    else
      cover "stack block filled back" true;
      assert !isundefined(stack_mem[c][r].gen)
           & stack_mem[c][r].gen = rays[r].gen & stack_mem[c][r].ver = rays[r].ver
           "stack fill returns stale data";
      rays[r].ring := 1;
      rays[r].blocks := 0;
      pop(r, a);
    end;
  end;
endruleset;

-- context commands

ruleset c: ctx_t do
  rule "context reset"
    (ctxs[c].state = C_RUNNING | ctxs[c].state = C_ERROR) & resets < MAX_RESETS
  ==>
  begin
    cover "reset with an MSHR held" ctxs[c].held > 0;
    cover "reset with a ray on the miss-wait list"
      exists r: ray_t do miss_wait[r] & rays[r].ctx = c endexists;
    ctxs[c].state := C_RESETTING;
    resets := resets + 1;
    hand_out(c);
  end;

  rule "context drained"
    ctxs[c].state = C_RESETTING
    & (forall r: ray_t do rays[r].loc = R_FREE | rays[r].ctx != c endforall)
    & ctxs[c].held = 0 & ctxs[c].outstanding = 0 & !staged_in(c)
  ==>
  begin
    ctxs[c].state := C_SWEEPING;
  end;

  rule "context sweep"
    ctxs[c].state = C_SWEEPING
  ==>
  begin
    for w: way_t do
      if lines[w].state != L_INVALID then
        if lines[w].tag_ctx = c then
          assert lines[w].state = L_VALID & !lines[w].pinned "sweep finds a busy line";
          invalidate(w);
          wake_way(w);
        end;
      end;
    end;
    ctxs[c].state := C_DISABLED;
  end;

  rule "context enable"
    ctxs[c].state = C_DISABLED
  ==>
  begin
    cover "context enabled for a new tenant" true;
    ctxs[c].epoch := ctxs[c].epoch + 1;
    ctxs[c].way_credit := false;
    ctxs[c].state := C_RUNNING;
  end;
endruleset;

rule "idle"
  quiescent()
==>
begin
end;

cover "deep ray held back at its staging limit"
  exists r: ray_t do ready[r] & deep(r) & ctxs[rays[r].ctx].state = C_RUNNING
    & !may_reserve(rays[r].ctx) endexists;

cover "pop waits for its own spill"
  exists r: ray_t do rays[r].loc = R_STACK_WAIT & spills[r] > 0 endexists;

cover "ray finishes with its spill outstanding"
  exists r: ray_t do rays[r].loc = R_DONE & spills[r] > 0 endexists;

-- ownership: every allocated ray is in exactly one place

invariant "ray in exactly one place"
  forall r: ray_t do
    (rays[r].loc = R_READY) = ready[r]
  & (rays[r].loc = R_MISS_WAIT) = miss_wait[r]
  & (rays[r].loc = R_CHAINED) = (exists m: mshr_t do mshrs[m].chain[r] endexists)
  & (rays[r].loc = R_FILLING) = (exists f: trk_t do trks[f].busy & trks[f].ray = r endexists)
  & (forall m: mshr_t do forall n: mshr_t do
       m = n | !mshrs[m].chain[r] | !mshrs[n].chain[r] endforall endforall)
  & (forall f: trk_t do forall g: trk_t do
       f = g | !(trks[f].busy & trks[f].ray = r) | !(trks[g].busy & trks[g].ray = r)
     endforall endforall)
  endforall;

invariant "chained rays share the context of their MSHR"
  forall m: mshr_t do forall r: ray_t do
    !mshrs[m].chain[r] | (mshrs[m].busy & rays[r].ctx = mshrs[m].ctx)
  endforall endforall;

invariant "MSHR count matches its chain and owing rays"
  forall m: mshr_t do
    mshrs[m].count = chain_length(m) + owing(m)
  endforall;

invariant "MSHR and cap counters match"
  forall c: ctx_t do
    ctxs[c].held = held_by(c) & ctxs[c].outstanding = in_flight(c)
  & ctxs[c].held <= cap(c) & ctxs[c].outstanding <= cap(c)
  endforall;

invariant "one line per tag in the set"
  forall v: way_t do forall w: way_t do
    v = w | lines[v].state = L_INVALID | lines[w].state = L_INVALID
  | lines[v].tag_ctx != lines[w].tag_ctx | lines[v].tag_addr != lines[w].tag_addr
  endforall endforall;

invariant "pending and pinned lines belong to a live MSHR of their tag"
  forall w: way_t do
    (lines[w].state = L_PENDING | (lines[w].state = L_VALID & lines[w].pinned))
    -> (mshrs[lines[w].mshr].busy & mshrs[lines[w].mshr].way = w
      & mshrs[lines[w].mshr].ctx = lines[w].tag_ctx
      & mshrs[lines[w].mshr].addr = lines[w].tag_addr
      & mshrs[lines[w].mshr].reading = (lines[w].state = L_PENDING))
  endforall;

invariant "a disabled context owns nothing"
  forall c: ctx_t do
    ctxs[c].state != C_DISABLED
    | (ctxs[c].held = 0 & ctxs[c].outstanding = 0 & !staged_in(c) & wait_lists[c].len = 0
     & (forall w: way_t do lines[w].state = L_INVALID | lines[w].tag_ctx != c endforall)
     & (forall r: ray_t do rays[r].loc = R_FREE | rays[r].ctx != c endforall))
  endforall;

invariant "miss-wait lists hold exactly the waiting rays"
  forall c: ctx_t do
    (forall i: queue_t do
       i >= wait_lists[c].len
     | (miss_wait[wait_lists[c].q[i]] & rays[wait_lists[c].q[i]].ctx = c
      & forall j: queue_t do j = i | j >= wait_lists[c].len
          | wait_lists[c].q[j] != wait_lists[c].q[i] endforall)
     endforall)
  & (forall r: ray_t do !miss_wait[r] | rays[r].ctx != c
       | exists i: queue_t do i < wait_lists[c].len & wait_lists[c].q[i] = r endexists endforall)
  endforall;

cover "staging pool full"
  pool_used() = NUM_BLOCKS;

invariant "staging pool within its size"
  pool_used() <= NUM_BLOCKS;

invariant "promises only on ready rays"
  forall r: ray_t do
    !rays[r].promise | rays[r].loc = R_READY
  endforall;
