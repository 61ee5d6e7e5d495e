-- Node cache lookup pipeline of Jonkoping-RTU, one rule firing per clock cycle

const
  NUM_RAYS: 3;
  NUM_ADDRS: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  LOOKUPS: 2;
  MAX_ERRORS: 1;

type
  ray_t: 0..NUM_RAYS - 1;
  ray_pick_t: 0..NUM_RAYS;
  addr_t: 0..NUM_ADDRS - 1;
  way_t: 0..NUM_WAYS - 1;
  mshr_t: 0..NUM_MSHRS - 1;
  mshr_pick_t: 0..NUM_MSHRS;
  count_t: 0..NUM_RAYS;
  queue_t: 0..NUM_RAYS - 1;
  left_t: 0..LOOKUPS;

  port_t: enum {BOX, LEAF};
  stage_t: enum {STAGE_1, STAGE_2};
  line_state_t: enum {L_INVALID, L_PENDING, L_VALID};
  mshr_state_t: enum {M_FREE, M_READING, M_WALKING, M_HELD};
  ray_loc_t: enum {R_READY, R_PIPE, R_CHAINED, R_MISS_WAIT, R_DONE};
  outcome_t: enum {O_NONE, O_HIT, O_SECONDARY, O_PRIMARY, O_RETRY, O_WAIT};

  -- the line state flops; tag is the tag copy contents, written at allocation
  line_rec: record
    state: line_state_t;
    pinned: boolean;
    mshr: mshr_t;
    tag: addr_t;
    data: addr_t;
  end;

  mshr_rec: record
    state: mshr_state_t;
    failed: boolean;
    addr: addr_t;
    way: way_t;
    count: count_t;
    chain: array [ray_t] of boolean;
  end;

  -- a lookup in flight carries the tag copy it read at issue
  stage_rec: record
    valid: boolean;
    ray: ray_t;
    snap: array [way_t] of addr_t;
  end;

  -- stage 3 applies what stage 2 decided, one cycle later
  late_rec: record
    valid: boolean;
    ray: ray_t;
    outcome: outcome_t;
    way: way_t;
    mshr: mshr_t;
    no_way: boolean;
  end;

  alloc_rec: record
    valid: boolean;
    way: way_t;
    addr: addr_t;
    mshr: mshr_t;
  end;

  ray_rec: record
    loc: ray_loc_t;
    port: port_t;
    left: left_t;
    owes: boolean;
    owed: mshr_t;
    promise: boolean;
    no_way: boolean;
  end;

  decision_rec: record
    outcome: outcome_t;
    ray: ray_t;
    way: way_t;
    mshr: mshr_t;
    no_way: boolean;
  end;

var
  lines: array [way_t] of line_rec;
  mshrs: array [mshr_t] of mshr_rec;
  pipe: array [port_t] of array [stage_t] of stage_rec;
  stage_3: array [port_t] of late_rec;
  alloc_1: alloc_rec;
  alloc_2: alloc_rec;
  rays: array [ray_t] of ray_rec;
  -- miss-wait list, oldest first, and a way freed for a head that found none
  wait_len: 0..NUM_RAYS;
  wait_q: array [queue_t] of ray_t;
  way_credit: boolean;
  errors: 0..MAX_ERRORS;

-- rays 0 and 1 start on the same line, ray 2 on the other line of the set
function addr_of(r: ray_t; left: left_t): addr_t;
begin
  if r = 0 then
    if left = 2 then return 0; else return 1; end;
  elsif r = 1 then
    return 0;
  else
    if left = 2 then return 1; else return 0; end;
  end;
end;

function evictable(w: way_t): boolean;
begin
  return lines[w].state = L_INVALID | (lines[w].state = L_VALID & !lines[w].pinned);
end;

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state = M_FREE endexists;
end;

function first_free_mshr(): mshr_t;
begin
  for m: mshr_t do
    if mshrs[m].state = M_FREE then
      return m;
    end;
  end;
  error "no free MSHR";
end;

function owing(m: mshr_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for r: ray_t do
    if mshrs[m].chain[r] then
      n := n + 1;
    elsif rays[r].owes then
      if rays[r].owed = m then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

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

function free_mshrs(): count_t;
var
  n: count_t;
begin
  n := 0;
  for m: mshr_t do
    if mshrs[m].state = M_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function all_done(): boolean;
begin
  return (forall r: ray_t do rays[r].loc = R_DONE endforall)
       & (forall p: port_t do !stage_3[p].valid endforall)
       & (forall m: mshr_t do mshrs[m].state = M_FREE endforall)
       & (forall w: way_t do !lines[w].pinned endforall);
end;

-- The lookup at stage 2 compares the tag copy it read two cycles ago, and
-- the allocations made since (alloc_1, alloc_2, and the same-cycle
-- allocation of the box port for the leaf port), newest first. A way
-- taken by alloc_1 or alloc_2 is excluded from the tag copy compare. The
-- way of the same-cycle allocation is excluded only from a secondary miss,
-- because the RTL does not check a hit against the other port's allocation
-- of its decision cycle. An invalid way keeps its old tag after a read
-- error, so its match is ignored.
function decide(p: port_t; same: alloc_rec; victim: way_t;
                slot_taken: boolean): decision_rec;
var
  d: decision_rec;
  r: ray_t;
  a: addr_t;
  found: boolean;
  w: way_t;
begin
  d.outcome := O_NONE;
  if !pipe[p][STAGE_2].valid then
    return d;
  end;
  r := pipe[p][STAGE_2].ray;
  a := addr_of(r, rays[r].left);
  d.ray := r;
  found := false;

  if same.valid & same.addr = a then
    d.outcome := O_SECONDARY;
    d.mshr := same.mshr;
    return d;
  end;
  if alloc_1.valid & alloc_1.addr = a then
    found := true;
    w := alloc_1.way;
    cover "lookup matches the allocation of the cycle before" true;
  elsif alloc_2.valid & alloc_2.addr = a then
    found := true;
    w := alloc_2.way;
    cover "lookup matches the allocation of two cycles before" true;
  else
    for v: way_t do
      if !isundefined(pipe[p][STAGE_2].snap[v]) then
        if pipe[p][STAGE_2].snap[v] = a & lines[v].state != L_INVALID
           & !(alloc_1.valid & alloc_1.way = v)
           & !(alloc_2.valid & alloc_2.way = v) then
          found := true;
          w := v;
        end;
      end;
    end;
  end;
  -- a victim is invalid or valid, so only a hit can be on the way taken
  -- in this cycle, and it reads the old line, which the way keeps until
  -- its fill
  if found & same.valid then
    if same.way = w then
      if lines[w].state = L_VALID then
        cover "hit on the way the box port takes in the decision cycle" true;
      else
        found := false;
      end;
    end;
  end;

  if found then
    if lines[w].state = L_VALID then
      assert lines[w].tag = a "lookup hits another line";
      d.outcome := O_HIT;
      d.way := w;
      return d;
    elsif lines[w].state = L_PENDING then
      assert lines[w].tag = a "lookup chains on another line's MSHR";
      d.outcome := O_SECONDARY;
      d.mshr := lines[w].mshr;
      return d;
    end;
  end;

  -- primary miss: one allocation per cycle, and the box port goes first
  if slot_taken then
    d.outcome := O_RETRY;
  elsif free_mshr_exists() & (exists v: way_t do evictable(v) endexists) then
    d.outcome := O_PRIMARY;
    d.way := victim;
    d.mshr := first_free_mshr();
  else
    d.outcome := O_WAIT;
    d.no_way := !(exists v: way_t do evictable(v) endexists);
  end;
  return d;
end;

procedure clear_stage(p: port_t; s: stage_t);
begin
  pipe[p][s].valid := false;
  undefine pipe[p][s].ray;
  for w: way_t do
    undefine pipe[p][s].snap[w];
  end;
end;

procedure clear_late(var e: late_rec);
begin
  e.valid := false;
  undefine e.ray;
  undefine e.outcome;
  undefine e.way;
  undefine e.mshr;
  e.no_way := false;
end;

procedure clear_alloc(var e: alloc_rec);
begin
  e.valid := false;
  undefine e.way;
  undefine e.addr;
  undefine e.mshr;
end;

startstate
begin
  for w: way_t do
    lines[w].state := L_INVALID;
    lines[w].pinned := false;
    undefine lines[w].mshr;
    undefine lines[w].tag;
    undefine lines[w].data;
  end;
  for m: mshr_t do
    mshrs[m].state := M_FREE;
    mshrs[m].failed := false;
    undefine mshrs[m].addr;
    undefine mshrs[m].way;
    mshrs[m].count := 0;
    for r: ray_t do
      mshrs[m].chain[r] := false;
    end;
  end;
  for p: port_t do
    for s: stage_t do
      clear_stage(p, s);
    end;
  end;
  clear_alloc(alloc_1);
  clear_alloc(alloc_2);
  for p: port_t do
    clear_late(stage_3[p]);
  end;
  for r: ray_t do
    rays[r].loc := R_READY;
    undefine rays[r].port;
    rays[r].left := LOOKUPS;
    rays[r].owes := false;
    undefine rays[r].owed;
    rays[r].promise := false;
    rays[r].no_way := false;
  end;
  wait_len := 0;
  for i: queue_t do
    undefine wait_q[i];
  end;
  way_credit := false;
  errors := 0;
end;

-- One clock cycle. box and leaf pick the ray each scheduler issues
-- (NUM_RAYS for none), fill picks the MSHR whose last read beat lands
-- (NUM_MSHRS for none), victim is the way a primary miss takes.
ruleset box: ray_pick_t; leaf: ray_pick_t; fill: mshr_pick_t; bad: boolean; victim: way_t do
  rule "cycle"
    (box = NUM_RAYS | (rays[box].loc = R_READY
                       & (isundefined(rays[box].port) | rays[box].port = BOX)))
  & (leaf = NUM_RAYS | (rays[leaf].loc = R_READY & leaf != box
                        & (isundefined(rays[leaf].port) | rays[leaf].port = LEAF)))
  & (fill = NUM_MSHRS | mshrs[fill].state = M_READING)
  & (fill != NUM_MSHRS | !bad)
  & (!bad | errors < MAX_ERRORS)
  & (victim = 0 | (evictable(victim)
                   & (pipe[BOX][STAGE_2].valid | pipe[LEAF][STAGE_2].valid)))
  ==>
  var
    none: alloc_rec;
    same: alloc_rec;
    box_d: decision_rec;
    leaf_d: decision_rec;
    d: decision_rec;
    p: port_t;
    r: ray_t;
    m: mshr_t;
    w: way_t;
    walk_found: boolean;
    m_found: boolean;
    walk_mshr: mshr_t;
    walk_ray: ray_t;
    released: boolean;
    way_freed: boolean;
    head: ray_t;
    joined: boolean;
    walk_ends: array [mshr_t] of boolean;
    tag_read: array [way_t] of addr_t;
    members: count_t;
    next_1: array [port_t] of stage_rec;
  begin
    -- a tag copy read returns the contents before this cycle's allocation
    for v: way_t do
      undefine tag_read[v];
      if !isundefined(lines[v].tag) then
        tag_read[v] := lines[v].tag;
      end;
    end;

    -- decide both stage-2 lookups on the flops as they stand
    clear_alloc(none);
    box_d := decide(BOX, none, victim, false);
    clear_alloc(same);
    if box_d.outcome = O_PRIMARY then
      same.valid := true;
      same.way := box_d.way;
      same.addr := addr_of(box_d.ray, rays[box_d.ray].left);
      same.mshr := box_d.mshr;
    end;
    leaf_d := decide(LEAF, same, victim, box_d.outcome = O_PRIMARY);

    -- a promise lasts until the woken ray's next decision
    if box_d.outcome != O_NONE then
      rays[box_d.ray].promise := false;
    end;
    if leaf_d.outcome != O_NONE then
      rays[leaf_d.ray].promise := false;
    end;

    -- the victim choice only counts for a primary miss
    if box_d.outcome = O_PRIMARY | leaf_d.outcome = O_PRIMARY then
      assume evictable(victim);
    else
      assume victim = 0;
    end;

    -- the chain walker moves one ray per cycle and sees the chain as it
    -- stood at the start of the cycle, so an append in the cycle of its
    -- last step is not walked
    for n: mshr_t do
      members := 0;
      for q: ray_t do
        if mshrs[n].chain[q] then
          members := members + 1;
        end;
      end;
      walk_ends[n] := members <= 1;
    end;
    walk_found := false;
    for n: mshr_t do
      if !walk_found & mshrs[n].state = M_WALKING then
        for q: ray_t do
          if !walk_found & mshrs[n].chain[q] then
            walk_found := true;
            walk_mshr := n;
            walk_ray := q;
          end;
        end;
      end;
    end;

    -- stage 3: data read for a hit, chain append, miss-wait join
    released := false;
    way_freed := false;
    joined := false;
    for k: 0..1 do
      if k = 0 then p := BOX; else p := LEAF; end;
      if stage_3[p].valid then
        r := stage_3[p].ray;
        switch stage_3[p].outcome
        case O_HIT:
          w := stage_3[p].way;
          assert lines[w].data = addr_of(r, rays[r].left) "lookup sees another line's data";
          rays[r].left := rays[r].left - 1;
          if rays[r].left = 0 then
            rays[r].loc := R_DONE;
          else
            rays[r].loc := R_READY;
          end;
          undefine rays[r].port;
        case O_SECONDARY:
          m := stage_3[p].mshr;
          if mshrs[m].state = M_READING then
            mshrs[m].chain[r] := true;
            mshrs[m].count := mshrs[m].count + 1;
            rays[r].loc := R_CHAINED;
          else
            -- the chain closed after the line state was read
            cover "late append sent to the ready list" true;
            rays[r].loc := R_READY;
          end;
        case O_WAIT:
          rays[r].loc := R_MISS_WAIT;
          rays[r].no_way := stage_3[p].no_way;
          wait_q[wait_len] := r;
          wait_len := wait_len + 1;
          joined := true;
        endswitch;
      end;
    end;

    -- stage 2: allocation now, everything else one cycle later
    for k: 0..1 do
      if k = 0 then d := box_d; p := BOX; else d := leaf_d; p := LEAF; end;
      clear_late(stage_3[p]);
      if d.outcome != O_NONE then
        r := d.ray;
        switch d.outcome
        case O_HIT, O_SECONDARY, O_WAIT:
          if d.outcome = O_SECONDARY then
            cover "secondary miss found through the allocation bypass" k = 1 & same.valid;
          end;
          stage_3[p].valid := true;
          stage_3[p].ray := r;
          stage_3[p].outcome := d.outcome;
          if d.outcome = O_HIT then
            stage_3[p].way := d.way;
          end;
          if d.outcome = O_SECONDARY then
            stage_3[p].mshr := d.mshr;
          end;
          if d.outcome = O_WAIT then
            stage_3[p].no_way := d.no_way;
          end;
        case O_RETRY:
          cover "leaf miss retries behind a box allocation" true;
          rays[r].loc := R_READY;
        case O_PRIMARY:
          m := d.mshr;
          w := d.way;
          mshrs[m].state := M_READING;
          mshrs[m].failed := false;
          mshrs[m].addr := addr_of(r, rays[r].left);
          mshrs[m].way := w;
          mshrs[m].count := 1;
          mshrs[m].chain[r] := true;
          lines[w].state := L_PENDING;
          lines[w].pinned := false;
          lines[w].mshr := m;
          -- the old data stays, because a hit decided in this cycle on the
          -- victim reads it in the next one
          lines[w].tag := addr_of(r, rays[r].left);
          rays[r].loc := R_CHAINED;
        endswitch;
      end;
    end;

    -- last read beat: install only while still pending on that MSHR, then close the chain
    if fill != NUM_MSHRS then
      w := mshrs[fill].way;
      assert lines[w].state = L_PENDING & lines[w].mshr = fill
           "fill finds its line no longer pending on its MSHR";
      assert lines[w].tag = mshrs[fill].addr "fill installs under another tag";
      if bad then
        errors := errors + 1;
        mshrs[fill].failed := true;
        lines[w].state := L_INVALID;
        undefine lines[w].mshr;
        undefine lines[w].data;
        released := true;
        way_freed := true;
      else
        lines[w].state := L_VALID;
        lines[w].pinned := true;
        lines[w].data := mshrs[fill].addr;
      end;
      mshrs[fill].state := M_WALKING;
    end;

    -- walk step
    if walk_found then
      mshrs[walk_mshr].chain[walk_ray] := false;
      if mshrs[walk_mshr].failed then
        mshrs[walk_mshr].count := mshrs[walk_mshr].count - 1;
        rays[walk_ray].loc := R_DONE;
        undefine rays[walk_ray].port;
        undefine rays[walk_ray].left;
      else
        rays[walk_ray].loc := R_READY;
        rays[walk_ray].owes := true;
        rays[walk_ray].owed := walk_mshr;
      end;
    end;
    if walk_found then
      if walk_ends[walk_mshr] then
        mshrs[walk_mshr].state := M_HELD;
      end;
    end;

    -- issue: read the tag copy and release the owed chain count
    for k: 0..1 do
      if k = 0 then p := BOX; else p := LEAF; end;
      next_1[p].valid := false;
      undefine next_1[p].ray;
      for v: way_t do
        undefine next_1[p].snap[v];
      end;
    end;
    for k: 0..1 do
      if (k = 0 & box != NUM_RAYS) | (k = 1 & leaf != NUM_RAYS) then
        if k = 0 then r := box; p := BOX; else r := leaf; p := LEAF; end;
        next_1[p].valid := true;
        next_1[p].ray := r;
        for v: way_t do
          if !isundefined(tag_read[v]) then
            next_1[p].snap[v] := tag_read[v];
          end;
        end;
        rays[r].loc := R_PIPE;
        rays[r].port := p;
        if rays[r].owes then
          m := rays[r].owed;
          mshrs[m].count := mshrs[m].count - 1;
          rays[r].owes := false;
          undefine rays[r].owed;
        end;
      end;
    end;

    -- free MSHRs whose walk is done and whose rays have all issued again
    for n: mshr_t do
      if mshrs[n].state = M_HELD & mshrs[n].count = 0 then
        w := mshrs[n].way;
        if lines[w].pinned then
          if lines[w].mshr = n then
            lines[w].pinned := false;
            undefine lines[w].mshr;
            way_freed := true;
          end;
        end;
        mshrs[n].state := M_FREE;
        mshrs[n].failed := false;
        undefine mshrs[n].addr;
        undefine mshrs[n].way;
        released := true;
      end;
    end;

    -- a freed way goes to the list if a ray there, or one on its way, found no way
    if way_freed then
      if (exists q: ray_t do rays[q].loc = R_MISS_WAIT & rays[q].no_way endexists)
         | (exists k: port_t do stage_3[k].valid & stage_3[k].outcome = O_WAIT & stage_3[k].no_way endexists) then
        way_credit := true;
      end;
    end;
    cover "release while a ray is on its way to the miss-wait list"
      released & exists k: port_t do stage_3[k].valid & stage_3[k].outcome = O_WAIT endexists;

    -- between chain walks the walker visits the list head: onto the MSHR of a
    -- line that went pending, or woken for one free MSHR beyond the promises
    if !walk_found & wait_len > 0 then
      head := wait_q[0];
      m_found := false;
      for n: mshr_t do
        if mshrs[n].state = M_READING & mshrs[n].addr = addr_of(head, rays[head].left) then
          m_found := true;
          m := n;
        end;
      end;
      if m_found then
        mshrs[m].chain[head] := true;
        mshrs[m].count := mshrs[m].count + 1;
        rays[head].loc := R_CHAINED;
      elsif free_mshrs() > promises()
            & (!rays[head].no_way | way_credit | (free_mshrs() = NUM_MSHRS & promises() = 0)) then
        cover "head woken in the cycle a ray joins the list" joined;
        if rays[head].no_way then
          way_credit := false;
        end;
        rays[head].loc := R_READY;
        rays[head].promise := true;
      end;
      if rays[head].loc != R_MISS_WAIT then
        rays[head].no_way := false;
        for i: queue_t do
          if i + 1 < wait_len then
            wait_q[i] := wait_q[i + 1];
          end;
        end;
        wait_len := wait_len - 1;
        undefine wait_q[wait_len];
      end;
    end;

    -- advance the pipeline and the allocation history
    for k: 0..1 do
      if k = 0 then p := BOX; else p := LEAF; end;
      pipe[p][STAGE_2] := pipe[p][STAGE_1];
      pipe[p][STAGE_1] := next_1[p];
    end;
    alloc_2 := alloc_1;
    clear_alloc(alloc_1);
    for k: 0..1 do
      if k = 0 then d := box_d; else d := leaf_d; end;
      if d.outcome = O_PRIMARY then
        alloc_1.valid := true;
        alloc_1.way := d.way;
        alloc_1.addr := addr_of(d.ray, rays[d.ray].left);
        alloc_1.mshr := d.mshr;
      end;
    end;
  end;
endruleset;

-- ownership: every ray is in exactly one place

invariant "ray in exactly one place"
  forall r: ray_t do
    (rays[r].loc = R_CHAINED) = (exists m: mshr_t do mshrs[m].chain[r] endexists)
  & (rays[r].loc = R_PIPE)
      = (exists p: port_t do (stage_3[p].valid & stage_3[p].ray = r)
         | exists s: stage_t do pipe[p][s].valid & pipe[p][s].ray = r endexists endexists)
  & (forall m: mshr_t do forall n: mshr_t do
       m = n | !mshrs[m].chain[r] | !mshrs[n].chain[r] endforall endforall)
  & (forall p: port_t do forall s: stage_t do forall q: port_t do forall t: stage_t do
       (p = q & s = t) | !(pipe[p][s].valid & pipe[p][s].ray = r)
       | !(pipe[q][t].valid & pipe[q][t].ray = r)
     endforall endforall endforall endforall)
  & (forall p: port_t do forall q: port_t do
       !(stage_3[p].valid & stage_3[p].ray = r)
     | (p = q & !(exists s: stage_t do pipe[q][s].valid & pipe[q][s].ray = r endexists))
     | (p != q & !(stage_3[q].valid & stage_3[q].ray = r)
        & !(exists s: stage_t do pipe[q][s].valid & pipe[q][s].ray = r endexists))
     endforall endforall)
  endforall;

invariant "no ray on a chain that has been walked"
  forall m: mshr_t do forall r: ray_t do
    !mshrs[m].chain[r] | mshrs[m].state = M_READING | mshrs[m].state = M_WALKING
  endforall endforall;

invariant "one line per tag in the set"
  forall v: way_t do forall w: way_t do
    v = w | lines[v].state = L_INVALID | lines[w].state = L_INVALID
  | lines[v].tag != lines[w].tag
  endforall endforall;

invariant "one MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    m = n | mshrs[m].state = M_FREE | mshrs[n].state = M_FREE
  | mshrs[m].failed | mshrs[n].failed
  | (mshrs[m].addr != mshrs[n].addr & mshrs[m].way != mshrs[n].way)
  endforall endforall;

invariant "MSHR count matches its chain and owing rays"
  forall m: mshr_t do
    mshrs[m].count = owing(m)
  endforall;

invariant "pending lines belong to a reading MSHR"
  forall w: way_t do
    lines[w].state != L_PENDING
    | (mshrs[lines[w].mshr].state = M_READING & mshrs[lines[w].mshr].way = w
     & mshrs[lines[w].mshr].addr = lines[w].tag)
  endforall;

liveness "every ray finishes and every MSHR and pin is freed"
  all_done();

invariant "miss-wait list holds exactly the waiting rays"
  (forall i: queue_t do i >= wait_len | rays[wait_q[i]].loc = R_MISS_WAIT endforall)
  & (forall r: ray_t do rays[r].loc != R_MISS_WAIT
       | exists i: queue_t do i < wait_len & wait_q[i] = r endexists endforall)
  & (forall i: queue_t do forall j: queue_t do
       i = j | i >= wait_len | j >= wait_len | wait_q[i] != wait_q[j] endforall endforall);
