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
    staged: boolean;
    stage_slot: ray_t;
    stage_stamp: stamp_t;
    reserved: boolean;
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
  slot_gen: array [ray_t] of gen_t;
  lives: 0..LIVES;
  resets: 0..MAX_RESETS;
  errors: 0..MAX_ERRORS;

-- configuration

function cap(c: ctx_t): outstanding_t;
begin
  if c = 0 then return CAP_CTX0; else return CAP_CTX1; end;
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

function has_room(c: ctx_t): boolean;
begin
  return ctxs[c].held < cap(c) & ctxs[c].outstanding < cap(c);
end;

function can_allocate(c: ctx_t): boolean;
begin
  return has_room(c)
       & (exists m: mshr_t do !mshrs[m].busy endexists)
       & (exists w: way_t do in_mask(c, w) & evictable(w) endexists);
end;

function slot_staged(r: ray_t): boolean;
begin
  return exists c: ctx_t do ctxs[c].staged & ctxs[c].stage_slot = r endexists;
end;

function quiescent(): boolean;
begin
  return (forall r: ray_t do rays[r].loc = R_FREE endforall)
       & (forall m: mshr_t do !mshrs[m].busy & !node_reads[m].busy endforall)
       & (forall f: trk_t do !trks[f].busy & !fill_reads[f].busy endforall)
       & (forall r: ray_t do !writes[r].busy endforall)
       & (forall w: way_t do !(lines[w].state = L_VALID & lines[w].pinned) endforall)
       & (forall c: ctx_t do
            !ctxs[c].staged
          & ctxs[c].state != C_RESETTING & ctxs[c].state != C_SWEEPING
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

-- miss-wait wakeup

procedure wake(c: ctx_t);
begin
  for r: ray_t do
    if miss_wait[r] then
      if rays[r].ctx = c then
        miss_wait[r] := false;
        ready[r] := true;
        rays[r].loc := R_READY;
      end;
    end;
  end;
end;

procedure wake_way(w: way_t);
begin
  for c: ctx_t do
    if in_mask(c, w) then
      cover "way release wakes a miss of the other context"
        c = 0 & exists r: ray_t do miss_wait[r] & rays[r].ctx = 0 endexists;
      wake(c);
    end;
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
    wake(c);
  end;
end;

-- ray end and MSHR release

-- the slot is freed once the result is out and its spill writes have
-- responded; the stack block it leaves in memory is of no further use
procedure release(r: ray_t);
begin
  assert !slot_staged(r) "slot freed with its spill still staged";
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
    wake(c);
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
    ctxs[c].staged := false;
    undefine ctxs[c].stage_slot;
    undefine ctxs[c].stage_stamp;
    ctxs[c].reserved := false;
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
    ready[r] := false;
    miss_wait[r] := false;
    slot_gen[r] := 0;
  end;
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

-- the staging block is held for a ray whose next push could spill, so that
-- box writeback never finds it full
function may_issue(r: ray_t): boolean;
var
  c: ctx_t;
begin
  c := rays[r].ctx;
  if ctxs[c].state != C_RUNNING | ctxs[c].staged then
    return false;
  end;
  if rays[r].ring = 1 & rays[r].blocks = 0 & ctxs[c].reserved then
    return false;
  end;
  return true;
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
    ready[r] := false;
    rays[r].steps := rays[r].steps - 1;
    if rays[r].ring = 1 & rays[r].blocks = 0 then
      ctxs[c].reserved := true;
      rays[r].reserve := true;
    end;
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
    ready[r] := false;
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
    ready[r] := false;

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
  begin
    ready[r] := false;
    drop_owed(r);
    miss_wait[r] := true;
    rays[r].loc := R_MISS_WAIT;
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
    if rays[r].reserve then
      rays[r].reserve := false;
      ctxs[c].reserved := false;
    end;
    -- after its last lookup a ray pops with culling, so its last push
    -- is popped again at once
    switch op
    case OP_PUSH:
      if rays[r].ring = 1 then
        assert rays[r].blocks = 0 "push beyond the modelled stack";
        assert !ctxs[c].staged "box writeback finds the spill staging full";
        rays[r].ver := rays[r].ver + 1;
        ctxs[c].staged := true;
        ctxs[c].stage_slot := r;
        ctxs[c].stage_stamp.gen := rays[r].gen;
        ctxs[c].stage_stamp.ver := rays[r].ver;
        spills[r] := spills[r] + 1;
        rays[r].blocks := 1;
      end;
      rays[r].ring := 1;
      if rays[r].steps > 0 then
        rays[r].addr := a;
        to_ready(r);
      else
        pop(r, a);
      end;
    case OP_POP:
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
    & ctxs[rays[r].ctx].outstanding < cap(rays[r].ctx)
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

-- spill write from the staging block

ruleset c: ctx_t do
  rule "spill issue"
    ctxs[c].staged & ctxs[c].outstanding < cap(c)
  ==>
  var
    s: ray_t;
  begin
    s := ctxs[c].stage_slot;
    assert ctxs[c].state != C_DISABLED & ctxs[c].state != C_SWEEPING
         "spill issued for a context that has been reset";
    assert !writes[s].busy "second write in flight on one ID";
    writes[s].busy := true;
    writes[s].ctx := c;
    writes[s].stamp := ctxs[c].stage_stamp;
    ctxs[c].outstanding := ctxs[c].outstanding + 1;
    ctxs[c].staged := false;
    undefine ctxs[c].stage_slot;
    undefine ctxs[c].stage_stamp;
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
    wake(c);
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
    wake(c);
    wake_way(w);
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
    wake(c);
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
    -- rays on the miss-wait list are outside the scheduler and would never be aborted
    wake(c);
  end;

  rule "context drained"
    ctxs[c].state = C_RESETTING
    & (forall r: ray_t do rays[r].loc = R_FREE | rays[r].ctx != c endforall)
    & ctxs[c].held = 0 & ctxs[c].outstanding = 0 & !ctxs[c].staged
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
    ctxs[c].state := C_RUNNING;
  end;
endruleset;

rule "idle"
  quiescent()
==>
begin
end;

cover "box issue held back by a full staging block"
  ctxs[0].staged & exists r: ray_t do ready[r] & rays[r].ctx = 0 endexists;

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
    | (ctxs[c].held = 0 & ctxs[c].outstanding = 0 & !ctxs[c].staged
     & (forall w: way_t do lines[w].state = L_INVALID | lines[w].tag_ctx != c endforall)
     & (forall r: ray_t do rays[r].loc = R_FREE | rays[r].ctx != c endforall))
  endforall;
