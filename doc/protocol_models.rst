Node cache and stack protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The node cache, its MSHRs and the stack spill and fill traffic are checked by
two Murphi models at the smallest sizes at which requests collide. The message
model (``model/cache_msg.m``) follows rays, lines, MSHRs, chains, pins, AXI
transactions and context resets one event at a time. The pipeline model
(``model/cache_pipe.m``) follows the lookup pipeline of both ports cycle by
cycle. ``make model`` translates both with rumur, compiles the verifiers with
``cc -O2 -mcx16`` and runs them one after the other in ``build/model/`` with
two verifier threads (``MODEL_THREADS``). It fails if rumur, the C compiler or
``timeout`` is missing, or if a model violates a property, reaches a state with
no successor other than the all-done state, leaves a cover point unreached or
runs past its limit of five minutes (``MODEL_TIMEOUT``, in seconds). Each model
has its own target (``make model-cache_msg``, ``make model-cache_pipe``). The
target is not part of CI.

Message model
^^^^^^^^^^^^^

Each rule of the message model is one event: an admission, a box issue with
its lookup, a box writeback, a spill or fill request, one AXI read beat or
write response, a context command or a step of the reset. A message that the
receiving state does not expect is an assertion failure, for example a read
beat for an MSHR that is not reading or a write response for a slot with no
spill outstanding. The slave returns responses of different IDs in any order
and interleaves the read beats of different IDs. Every first beat has its own
entry indexed by RID, so ``RREADY`` never drops and the slave is never made
to wait.

.. list-table:: Message model size
   :header-rows: 1

   * - Item
     - Model
   * - Contexts
     - 2, each with cap 1 (the caps sum to the number of MSHRs)
   * - Way masks
     - Context 0 owns way 0, context 1 owns ways 0 and 1
   * - Ray slots
     - 3, with 3 admissions in a run, so a slot is used again, by either
       context, when its first ray finishes before the last admission
   * - Lines
     - 2 addresses in one set of 2 ways, so 4 tags compete for the set
   * - MSHRs, fill trackers
     - 2 and 1
   * - Ray program
     - 2 box lookups, each followed by a push or a pop, at any address
   * - Stack
     - A ring of one entry standing for eight and one block in memory
   * - Staging pool
     - 3 blocks shared by both contexts at weights 2 and 1, so a context may
       take another block while ``held * W <= 1 * w`` (one block each while
       both run, two for a context running alone)
   * - Faults
     - At most one AXI error (node read, fill read or spill write) and one
       context reset with its sweep and a later ENABLE

Waiters follow the specification's wake rule. A ray that misses without an
MSHR, an evictable way or room under its cap joins the tail of its context's
miss-wait list and notes whether it found no way. The head of a list is woken
by a rule of its own while the free MSHRs outnumber the promises of all
contexts, its context's held MSHRs plus promises are below the cap, and the
head found a way, or a way was freed for its context since, or every MSHR is
free and no promise is held. A woken ray holds a promise until its next
lookup. A freed way goes to one context in turn among those whose mask holds
it and whose list has a ray that found no way. A head whose line has gone
pending is moved onto that line's MSHR instead. The wake rule may fire
whenever it holds, not only at the visits of the RTL, so the model allows
every timing the RTL can take.

A deep ray (a full ring and no spilled block) is issued only with a block of
the staging pool reserved, and its writeback either stages its spill in that
block or returns it. Staged blocks leave in any order while their context is
RUNNING and below its cap, and a context in ERROR or RESETTING drops them. A
staged spill keeps one unit of its context's cap from node reads and fills.

A spilled block carries the version number of its spill and the life of the
slot that wrote it. The fill compares what memory returns with the last
version the ray spilled. Each line records the context, tenant and address of
the data its fill brought, and every hit compares them with the lookup.

.. list-table:: Message model checks
   :header-rows: 1

   * - Property
     - Check
   * - Ownership
     - Every allocated ray is in exactly one of a ready list, the box pipe, one
       MSHR chain, a miss-wait list, the stack wait, one fill tracker or the
       finished state
   * - Data
     - A hit returns the data of its own context, tenant and address. A fill
       returns the last block the ray spilled, never an older one
   * - Order
     - A fill is issued only after every spill write of its slot has
       responded, and the fill comparison above fails if it overtakes one
   * - Counts
     - MSHR counts equal chained plus owing rays. Held MSHRs and outstanding
       transactions match the tables and never exceed the cap. One line per
       tag in the set. A pending or pinned line belongs to a live MSHR of its
       tag
   * - Isolation
     - A chain, a read beat, a write response and an error reach only the
       context on the transaction's AxUSER. A DISABLED context holds no line,
       MSHR, slot, staging block, waiter or transaction
   * - Staging
     - A spilling push always holds a reserved block, and the pool never holds
       more blocks than its size
   * - Lists
     - Each miss-wait list holds exactly its context's waiting rays, once
       each, and a promise is held only by a ready ray
   * - Deadlock
     - Every reachable state has a successor or is the all-done state, in
       which every ray has finished and every MSHR, pin, staging block and
       transaction is free
   * - Liveness
     - From every reachable state the all-done state can still be reached

Pipeline model
^^^^^^^^^^^^^^

One rule firing of the pipeline model is one clock cycle. The box and leaf
schedulers may each issue one ray, the last read beat of any reading MSHR may
land, and a primary miss may take any evictable way. A lookup reads the tag
copy when it issues and decides two cycles later, so its tag copy lags the
line state by two cycles. At the decision it compares the copy with the
allocations made since, reads the line state flops and, for a primary miss,
allocates the line, the MSHR and the tag copies in that cycle. As in the RTL,
a hit is not checked against the other port's allocation of its own decision
cycle. With the box port first, a leaf lookup can therefore hit the way that
the box port takes in that cycle, and it reads the old line in the next one.
The data read of a hit, the append of a secondary miss and the join of the
miss-wait list happen one cycle after the decision. A fill installs only if the line is still
pending on its MSHR and closes the chain in its own cycle. The walker starts
in the next cycle and returns one ray per cycle. A failed read invalidates the
line and the walker finishes its rays with MEM_ERROR. In a cycle without a
walk step the walker visits the head of the miss-wait list, moves it onto
the MSHR of its line if that line went pending, or wakes it under the same
rule as the message model. A promise lasts until the woken ray's next
decision, and a freed way counts for the list when a waiter, or a ray on its
way to the list, found no way.

.. list-table:: Pipeline model size
   :header-rows: 1

   * - Item
     - Model
   * - Ports
     - Box and leaf, one lookup each per cycle, one allocation per cycle with
       the box port first
   * - Rays
     - 3, each with 2 lookups on either port. Rays 0 and 1 start on line A,
       ray 2 on line B, and the second lookups are B, A and A
   * - Lines, ways, MSHRs
     - 2 lines of one set, 2 ways, 2 MSHRs, one context
   * - Faults
     - At most one failed read

.. list-table:: Pipeline model checks
   :header-rows: 1

   * - Property
     - Check
   * - Allocation
     - No two valid or pending ways of the set hold one tag, and no two live
       MSHRs share a line or a way
   * - Fill
     - A fill lands on a line still pending on its own MSHR and under the tag
       it was requested for. A hit reads the data of its own line
   * - Chains
     - No ray stays on a chain that has been walked. Every ray is in exactly
       one place (ready list, pipeline stage, chain, miss-wait list or
       finished). MSHR counts equal chained plus owing rays
   * - Deadlock
     - From every reachable state the all-done state (every ray finished,
       every MSHR free, no pin) can still be reached

Cover points in both models make the run fail unless the collisions of
interest occur. Every branch of the wake rule is a cover point of the message
model: a head woken because it found a way, because a way was freed for it,
or because every MSHR is free, a head moved onto the MSHR of a line that went
pending and a way release that goes to the other context's waiter. So is every
branch of the staging pool: a context holding a second block, a deep ray held
at its block limit, a full pool, a staged spill dropped by a reset or an
error, a spill write error and a ray that finishes with its spill outstanding.
Other cover points include read beats interleaved between IDs, a slot reused,
a late append, a release in the cycle a ray is on its way to the miss-wait
list and a hit on the way that the box port takes in the hit's decision
cycle.

What the models leave out
^^^^^^^^^^^^^^^^^^^^^^^^^

- The message model has no leaf port. Leaf misses use the same MSHRs and
  chains as box misses, and the pipeline model has both ports.
- A message model run has three admissions, one fewer than the model first
  had, to keep it within five minutes. A slot is still reused and still
  spills and fills, but no run has three rays live after a slot was reused.
- Victims are chosen freely among evictable ways, which covers every
  not-recently-used state.
- Write IDs equal the slot in the message model, and a slot has at most one
  spill in flight (one block). Slots that share an ID modulo 32 and several
  writes on one ID are not modelled.
- STACK_OVERFLOW needs a second block and is not reached. Drain, parked rays
  and register writes of caps, masks and weights are left out, so ``W``
  counts the RUNNING contexts only and never rises above a context's held
  blocks while it runs.
- The deep list is not modelled as a queue. A deep ray that cannot reserve a
  block stays ready and is issued once it can, so its order against the
  context's other deep rays is free.
- The message model hands a stopping context's miss-wait list back at once.
  The RTL hands it out ray by ray, and every such ray is aborted at its pick
  either way.
- In the pipeline model (two lines in two ways) no waiter ever lacks a way,
  and no waiter's line goes pending before its visit, so those two branches
  of the wake rule are reached only in the message model.
- The pipeline model has no caps, contexts, sweep or AXI channel. A fill is the
  arrival of a last beat, in any cycle after the allocation. The data read of
  a hit sees the data copy before any fill write of the same cycle.
- The RTL pipeline is deeper than the two-cycle lag taken here. Its bypass
  must cover every allocation made from the cycle of its tag read on, which is
  the rule the model checks at its own depth. The tag ways sit on macros with
  a one-cycle read that returns the old word when the word is written in the
  same cycle, as the flops before them did, so the lag is unchanged.
- The pipeline model always gives the allocation to the box port, so only a
  leaf lookup meets the exception of rule 8. The RTL alternates, and the
  exception is symmetric between the ports.

Results
^^^^^^^

The figures below were measured by ``make model-cache_pipe`` and ``make
model-cache_msg`` with two verifier threads, one after the other, on an
eight-core machine shared with other jobs (a load average of 11 to 13). The
message model is unchanged by the exception of rule 8 and gives the same
state count as before. Its time depends on the load. At a load average near
15 it took 286 s of its 300 s limit, and a run beside a proof and a synthesis
run had explored 830,000 states after 263 s and was stopped at the limit, so
the message model has little margin on a busy machine. The pipeline model
took 169 s at a load near 15.

.. list-table::
   :header-rows: 1

   * - Model
     - Threads
     - States
     - Rules fired
     - Time
     - Result
   * - Message model
     - 2
     - 868,300
     - 3,933,073
     - 130 s, liveness pass included
     - No error found
   * - Pipeline model
     - 2
     - 270,751
     - 881,709
     - 60 s, liveness pass included
     - No error found

The pipeline model had 282,913 states before the exception of rule 8, when a
leaf lookup of the box port's victim got RETRY instead of its hit. The box
port already met the exception the other way round, because a box decision
never sees the leaf port's allocation of its cycle.

Every cover point of both models was hit.

With the wake rule and the shared pool in place and four admissions in a run,
the message model had 11,295,057 states and took 2,730 s with four threads,
and the pipeline model had 348,781 states and took 326 s with two threads,
209 s of it in the liveness pass. Both runs were made by hand with the options
``make model`` used then. We then undefined the fields that are idle
in a state and cut the size. The message model no longer keeps the address of
a ray in the box pipe, the generation bit of its slots once the last admission
is made, or the way credit of a stopped context, and its MSHRs are a scalarset.
The run at four admissions was not repeated after those changes, and three
admissions give the state count above. The pipeline model no longer keeps the
data of a line whose read failed or the lookup count of a ray finished by a
read error, and it skips the victim choice in cycles without a lookup to
decide. Unpacked states and no scalarset schedules then made both verifiers
about twice as fast for the same state count, which left room for a liveness
pass in the message model as well.

Before the wake rule and the pool, the message model had 2,473,675 states
(125 s) and the pipeline model 341,557 states (72 s), both with every core.

The first version of the pipeline model compared the tag copy without the line
state, as the plan describes the lookup. It found that a read error leaves the
failed tag in both tag copies (case 8 below). A later lookup of that line
matched the invalid way, took it for a miss while the line was valid in
another way, and allocated it a second time. The other rules below were
settled while the models were written. Rules 1 to 5, 8, 11 and 13 were each
confirmed by a run with the rule taken out, which gives the counterexample
listed with it. Rules 7 and 12 gave no counterexample without them, and rules
6 and 10 were not run without them.

Rules
^^^^^

These rules follow from the models and bind the RTL.

#. Held MSHRs and outstanding AXI transactions are counted separately, each
   against the context's cap. An MSHR counts from allocation until it is
   freed, and a transaction from its address handshake until its last
   response.
#. A ray whose next box writeback may spill (its ring holds six or more
   entries, and a writeback pushes up to three) is issued to the box pipe only
   with a block of the shared staging pool reserved for it, within its
   context's share of the pool. The reservation lasts until its writeback, so
   box writeback never finds the pool full, and the ray's context's other
   rays are not held back.
#. A way that becomes evictable (its pin is released or its line is
   invalidated) can wake a waiter of any context whose way mask contains that
   way, not only of the context that released it. The RTL gives each released
   way to one such context in turn and lets any head go while every MSHR is
   free, so no waiter is left behind when the way went to another context.
#. A stack fill is issued only while its context is RUNNING or DRAINING (the
   model has no DRAINING state), and fill data that returns after the context
   has entered ERROR or RESETTING is discarded. In both cases
   the ray finishes with ABORTED. A failed spill write leaves the block in
   memory stale, so its fill must not be used.
#. A slot's outstanding spill count rises when its block enters the spill
   staging, not when the write is sent, and the slot is freed only when that
   count is zero. A write response is routed by its ID to the slot and so to
   the slot's context.
#. A node fill for a RESETTING context installs nothing, returns the line to
   invalid, and its chained rays finish with ABORTED. The cache hands them out
   through the replay queue, marked as owing the MSHR nothing, and the
   scheduler aborts them when it picks them. The MSHR is then freed like any
   other.
#. When a context enters ERROR or RESETTING, its miss-wait list is handed
   out ray by ray without waiting for resources, and the scheduler aborts the
   rays when it picks them.
   The models show that every waiting ray is woken by a later release anyway,
   so this rule only shortens the reset.
#. A lookup compares its tag copy and also the allocations made from the cycle
   of its tag read up to the cycle before its decision, and the other port's
   allocation in its decision cycle, newest first. A match with one of those
   allocations is a secondary miss on its MSHR (or a hit once filled). A way
   taken by any of them is excluded from the tag copy compare, with one
   exception. The way of the other port's allocation in the decision cycle is
   not excluded from a hit, because that would loop the hit through the port
   arbitration. Such a hit reads the old line, which rule 13 keeps until the
   fill. The pipeline model has the same exception. The message model decides
   a lookup in one step, so it has no decision cycle that two lookups share.
#. A tag copy match counts only on a way whose line state is not invalid,
   because a failed read leaves its tag in both copies.
#. Only one line is allocated per cycle. The model gives the box port
   priority, and the RTL lets the two ports take turns, so box misses cannot
   starve leaf allocations. The model's argument holds for either order. A
   lookup that misses the other port's new line in that cycle chains on the
   new MSHR. A primary miss on another line that loses the turn gets RETRY and
   goes back to its ready list, never to the miss-wait list.
#. A secondary miss appends to its chain after the line state was read. If
   the MSHR is no longer reading by then (its fill has landed), the ray goes
   back to its ready list. The walk of a chain starts in the cycle after its
   fill. The RTL starts the walk two cycles after the fill, so an append
   decided in the cycle of the fill still joins the chain and is walked. The
   specification leaves this choice free.
#. A release counts for the rays on the miss-wait list and also for every ray
   whose lookup has decided to join it but has not yet joined. Removing this rule
   gave no counterexample at the pipeline model's size, because a later
   release always came, but nothing in the design guarantees one in general.
#. A victim way keeps its old data until its fill writes the new line. A hit
   on the victim's old line can be decided in the cycle the way is allocated,
   and its data read follows one cycle later. The pipeline model gave this
   trace at once when the data of a newly allocated way was left undefined.

Counterexample cases
^^^^^^^^^^^^^^^^^^^^

Each case is the shortest trace a model gives when the rule is taken out, and
each becomes a directed test of the cache testbench.

#. Separate counts (rule 1). Context 0 has cap 1. Ray A misses line P and
   takes an MSHR, ray B chains on it, and the fill returns both to the ready
   list still owing the MSHR. Ray C of the same context pushes past a full
   ring, so its block waits in the staging buffer and box issue of context 0
   is held back. With one combined count the MSHR fills the cap, the spill
   write cannot start, A and B cannot issue to free the MSHR, and context 0
   deadlocks.
#. Staging reservation (rule 2). Two rays of one context, each with a full
   ring, are issued to the box pipe back to back while the staging is empty.
   Both writebacks push, the first spill takes the staging, and the second
   writeback finds it full with nowhere to put its block.
#. Wake across contexts (rule 3). A ray of context 1 misses and takes way 0,
   the only way of context 0. Two rays of context 0 miss, find no evictable
   way and join the miss-wait list. Context 1's read fails and its line
   returns to invalid. If only context 1's list is woken, context 0's rays
   wait forever.
#. Fill after a spill error (rule 4). A ray spills its block, the write gets
   SLVERR and the context enters ERROR. The ray pops, its ring is empty, and
   the fill returns the block that was never written. Without the rule the
   ray can finish with a normal status computed from stale stack entries.
#. Fill before its spill (rule 5, and the fill order the specification
   states). A ray spills a block and at once pops back into it. If the fill
   does not wait for the spill's response, memory still holds the old block
   and the fill returns it.
#. Slot freed with a spill outstanding (rule 5). A ray of context 0 spills, the
   write is sent, context 0 is reset and the ray is aborted in the stack wait.
   If the slot is freed at once, it can be given to a ray of context 1 before
   the write response arrives, and the response and any SLVERR on it are
   routed to context 1.
#. Bypass window (rule 8). Rays A and B look up line P two cycles apart. A
   allocates P in the cycle in which B reads its tag copy, so the copy does
   not show it. If only the allocation of the cycle before the decision is
   compared, B allocates P a second time in the other way. If the compare is
   made but the way taken is not excluded from the tag copy compare, a lookup
   of the line that way held before matches the stale tag and chains on the
   new line's MSHR.
#. Stale tag after a read error (rule 9). Ray A misses line P, which is
   allocated in way 0, and the read fails, so way 0 is invalid but both tag
   copies still hold P. Ray B then allocates P in way 1 and its fill makes it
   valid. Ray C looks up P, matches both ways, takes way 0 as a miss and
   allocates P again.
#. Late append (rule 11). Ray A misses line P and allocates it. Ray B, one
   cycle behind on the same port, reads P as pending through the bypass, and
   in that cycle P's fill lands. In the next cycle the walker hands out A and
   ends the walk, and B's append lands on a chain that has been walked. B is
   never issued again.
#. Victim data (rule 13). Line P is valid and unpinned in way 0. Ray A's
   lookup of P hits way 0 in the cycle in which ray B's primary miss on line
   Q takes way 0 as its victim. A's data read in the next cycle must still
   return P, so the data of way 0 may change only when Q's fill lands.
