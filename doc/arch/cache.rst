Node cache
~~~~~~~~~~

``jrt_node_cache`` holds 512 lines of 64 bytes in 64 sets of 8 ways and
serves two lookup ports, box and leaf, one lookup per cycle each. Every port
has its own copy of the tags (eight 64 x 40 ``jrt_ram_1r1w`` arrays, one per
way, each placed on a fakeregfile_64x64 macro) and of the data (one 512 x 512
array of macros), so a port never waits for the other port or for a fill. Allocations write both tag copies, and fills write
both data copies through the macros' write ports. The line state (valid,
pending, pinned, owning context, MSHR number and a not-recently-used bit) lives
in flops in ``jrt_node_cache_lines``, the 32 MSHRs in ``jrt_mshr`` and the ray
lists in ``jrt_node_cache_lists``. The lists keep the line of every waiting ray
in two 256 x 42 ``jrt_ram_1r1w`` macros, one per port, because both ports can
put a ray on a miss-wait list in one cycle. The module list is
``rtl/jrt_node_cache.f``.

A tag is the context and address bits 47:12, and the set is address bits 11:6.
Equal addresses in two contexts are therefore two different lines.

Lookup pipeline
^^^^^^^^^^^^^^^

A lookup presented in cycle ``n`` returns its outcome in cycle ``n + 6``,
always, on either port.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - P0
     - ``n + 1``
     - Request register, read of the port's tag copy
   * - P1
     - ``n + 2``
     - Eight tag compares, bypass compare with the allocation of cycle ``n + 1``
   * - P2
     - ``n + 3``
     - Line state of the set, bypass compare with the allocation of cycle
       ``n + 2``, hit and pending vectors, first and second victim choice
   * - P3
     - ``n + 4``
     - Decision: hit, chain, allocation (one per cycle over both ports),
       miss-wait or retry. The allocation writes the line state, both tag
       copies and the MSHR in this cycle
   * - P4
     - ``n + 5``
     - Data copy read for a hit, append of the ray to its chain or miss-wait
       list
   * - P5
     - ``n + 6``
     - Outcome, slot and line data on ``m_box_*`` or ``m_leaf_*``

The tag copy of a lookup is read in P0 and cannot show allocations made from
that cycle on. Line state read in P2 shows allocations up to the cycle before.
So the allocations of P0 and P1 are compared with the lookup's set and tag in
P1 and P2 and override the stale way: a way taken since the tag read matches
only if the new tag is the lookup's own. The allocation made in P2 (by the
lookup ahead on the same port or by the other port, deciding in its P3) is
compared in P3. If it is the lookup's own line, the lookup becomes a
secondary miss on that new MSHR. If it took the way the lookup hit, the hit is
dropped, because the way now belongs to another line, and the lookup goes on
as a miss of its line. If it took the lookup's first victim, the second
victim, chosen in P2 with the first one excluded, is used instead. Two
allocations in a row never take the same way, which the checker asserts. A
tag match counts only where the line state is valid (a hit) or pending (a
secondary miss), because a failed read leaves its tag in both copies while
its way is invalid.

For example, rays A and B of a context with a one-way mask miss lines P and Q
of set 5 in cycles 10 and 11. A allocates way 4 in cycle 14. B reads its line
state in cycle 14, before A's allocation is visible, and picks way 4. In cycle
15 B sees that way 4 was just taken, has no second victim, and goes to its
context's miss-wait list. When P's MSHR is released, the freed way wakes B,
which misses again and evicts P.

A hit is handled the same way. Say line P is valid in way 3, the only way of
its context, and a miss on line Q of the same set takes way 3 in cycle 20. A
lookup of P deciding in cycle 21 drops its hit on way 3, finds no victim and
waits. A lookup of P deciding in cycle 20 itself still hits, because a hit is
not checked against the other port's allocation of the same cycle (that check
would loop through the port arbitration). It reads P's data in cycle 21, and
way 3 keeps that data until Q's fill.

Outcomes
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Code
     - Outcome
     - Meaning
   * - 0
     - HIT
     - The line is valid. ``m_*_data`` holds the 64-byte line, byte 0 in bits
       7:0
   * - 1
     - CHAINED
     - The ray waits on an MSHR chain, as a primary miss that took a new MSHR
       or as a secondary miss on a pending line. The cache owns the ray until
       it is replayed or failed
   * - 2
     - MISS_WAIT
     - A primary miss found no free MSHR, no evictable way in its context's
       mask, or no room under its context's cap. The ray waits on its
       context's miss-wait list and the cache owns it until it is replayed
   * - 3
     - RETRY
     - The ray must go back to its ready list now. This happens when the
       other port won the allocation of the cycle for another line, when the
       line's chain was closed by a fill after the line state was read, or
       when a context that is neither RUNNING nor DRAINING misses, because
       such a context starts no read

Only one allocation is made per cycle. When both ports want one, the ports
take turns, so a stream of box misses cannot keep the leaf port from
allocating. A loser that missed the same line as the winner chains on the
winner's new MSHR, so two rays missing one line cause one read. A loser with
another line gets RETRY rather than MISS_WAIT, because its miss found every
resource it needs. The consumer of the outcome puts a RETRY ray back on the
ready list of its pipeline.

Allocation and victims
^^^^^^^^^^^^^^^^^^^^^^

A primary miss takes the lowest free MSHR. Its victim is a way of the
context's mask that is not pinned, which means invalid, or valid with no MSHR
holding it. Among those, ways whose not-recently-used bit is clear come first,
and the lowest way wins a tie. Hits and allocations set the bit, and when all
eight bits of a set would be set, only the bits set in that cycle stay. With
disjoint masks one context therefore never evicts another's line.

A context may hold at most ``AXICAP`` MSHRs, counted from allocation to
release (``m_ctx_held``). The count of outstanding AXI transactions is kept
separately by the AXI master, which holds back a read of a context at its cap
without blocking other contexts.

Chains, replay and pins
^^^^^^^^^^^^^^^^^^^^^^^

Every MSHR has a chain of rays, linked through a 256-entry link array that is
shared with the miss-wait lists (a slot is on at most one list). The primary
ray is the first on the chain. A fill closes the chain in its own cycle, and a
lookup that reaches P3 after that gets RETRY instead of appending, so no ray is
appended to a chain that has already been walked. A single walker takes one
closed chain at a time and hands out one ray per cycle, in chain order, to the
replay queue (``m_replay_*``), or after a failed read to the MEM_ERROR queue
(``m_fail_*``). Both queues are four deep, and the walker waits while its
queue is full. Between chain walks the walker serves the miss-wait heads
described below. When both have work it alternates, one chain, then one head,
so a steady stream of fills cannot starve the waiters, and chains and heads
each rotate among themselves.

The MSHR counts the rays on its chain that have not been issued again. Each
ray replayed from a chain is marked in the cache as owing a reissue. Its next
lookup, or an abort of the slot on ``s_abort_*``, clears the mark and
decrements the count. When the chain has been walked and the count is zero,
the MSHR is released together with the pin of its line, one release per
cycle. Until then the line cannot be evicted, so a reissued chained ray always
hits.

Every ray replayed with ``m_replay_chained`` set must either be looked up
again with ``s_*_reissue`` set or be reported on ``s_abort_*``. Otherwise its
MSHR is never released.

Miss-wait lists
^^^^^^^^^^^^^^^

Each context has one miss-wait list, in the order the rays joined it, and
the record of every ray notes whether it found no evictable way. We wake
waiters one at a time, oldest first within each context, and only against a
resource that is really free. The rule counts promises: a woken ray holds a
promise from the cycle it is put on the replay queue until its next lookup
reaches P3 (or until ``s_abort_*`` reports the slot). The head of context
``c`` may be woken while all of these hold:

- the free MSHRs outnumber the promises of all contexts,
- ``held(c)`` plus the promises of ``c`` is below ``AXICAP(c)``,
- the head found an evictable way, or a way has been freed for ``c`` since
  the last wake-up of a head that did not, or all 32 MSHRs are free and no
  promise is held.

A released MSHR therefore wakes one waiter for the MSHR and the unit of cap
it frees, and its pinned way frees a way for one context. The way goes to
one of the contexts whose mask holds it and that have had a ray find no way
since their list was last emptied, or have one deciding in P3 or joining in
P4, taken in turn. The release is applied one cycle late because a ray
deciding in the release cycle read its line state before the release was
visible. A mask write gives its own context a way. A cap write needs no event because the rule is
checked every time. With every MSHR free and no promise held no way is
pinned, so the last condition keeps a waiter from being stranded when the
release it needed woke another context's ray. It wakes one head at a time,
because the first promise ends it.

A visit to a head takes four cycles: the walker picks the context, reads the
head's line from the line macro, compares the line with the 32 MSHRs, and
then acts. The compare result is registered inside ``jrt_mshr``, so the
compare has the whole cycle from the walker's register and no combinational
path crosses the MSHR's ports. If the line has since gone pending on an open MSHR of the same
context, the ray is moved onto that MSHR's chain and counted there, and the
next head is looked at.
Such a ray holds no promise and comes back with ``m_replay_chained`` set, as
any chained ray does. Otherwise the head is woken if the rule above allows
it. A context's head is looked at when a head leaves a list that stays
filled, when the context allocates a line, or when the rule allows a wake-up.
Only the head is compared, so a ray further back whose line goes pending
waits until it reaches the head. A move waits
while a port appends to the same chain in that cycle.

For example, context 9 has a cap of 1. Ray 0 misses line P and takes the
context's MSHR, and rays 1 to 3 miss line Q and wait. P's release frees one
unit of the cap, so ray 1 alone is woken and allocates Q. That allocation
sends the walker to the head again, finds Q pending, and moves rays 2 and 3
onto Q's chain. One read of each line is made and only ray 1 was replayed
from the list.

A context that is neither RUNNING nor DRAINING has its list handed out a ray
at a time with no promises, so that the scheduler can abort the rays. A woken
ray that misses again joins the tail of its list. Note that a head waiting
for a way keeps the rays behind it waiting too. We accept this because those
rays wait on memory, and the head is woken by the next release of a way in
its mask.

Fills and errors
^^^^^^^^^^^^^^^^

A fill (``s_fill_*``) carries the MSHR number, the line and an error flag. A
good fill writes both data copies and makes the line valid, but only if the
line is still pending on that MSHR. A failed fill installs nothing and returns
the line to invalid, and every ray on the chain goes to the MEM_ERROR queue.
The MSHR is then released as soon as the walk ends.

A fill for a context that is RESETTING is discarded whatever its response. It
installs nothing and returns the line to invalid, and its rays go to the
replay queue with ``m_replay_chained`` low, so they owe nothing and the
scheduler aborts them at their pick. The MSHR is released when the walk ends.
A lookup of such a context that misses gets RETRY, so no read of it starts
after its reset began.

A read that such a context had requested but not sent may never be sent,
because software can lower the cap to zero before the reset. So ``jrt_mshr``
drops every unsent read of a RESETTING context (``m_drop_valid``), one per
cycle and only in a cycle without a fill, and the drop closes the MSHR
exactly as a discarded fill does. A read already offered to the AXI master
goes back to the pending set if it is not taken and is dropped from there. A
taken read is never dropped, and its fill is discarded as above.

The drop is chosen one cycle before it closes the MSHR. We take the lowest
pending read of a RESETTING context out of the pending set into a one-entry
stage, and the next cycle closes it if no fill arrives and its context is
still RESETTING. A fill in that cycle keeps the drop staged. If the
context has left RESETTING, the read goes back to the pending set and is sent
as usual. The stage keeps the context state out of the path that selects the
fill's set and way, which drives the line state and the write enables of both
data copies. The staged MSHR stays held, so its context cannot become quiet
while a drop is staged.

The set, way and context of a close are read from the MSHR a cycle early, so
that the fill cycle starts from flops. The AXI master announces every fill a
cycle ahead (``s_next_fill``, ``s_next_fill_id``), and ``jrt_mshr`` reads that
MSHR, or else the drop that will sit in the stage, into registers. It also
keeps the set and the way one-hot, and ``jrt_node_cache_lines`` picks the
line's pending flag and MSHR number with them by AND-OR instead of a 512-way
mux. An MSHR's line, way and context do not change while it is busy, so the
early read always gives the values of the close, and the cache behaves at its
ports exactly as it did when they were read in the fill cycle. Whether the
close happens, and whether its context is RESETTING, is still decided in the
fill cycle.

Context sweep
^^^^^^^^^^^^^

``m_ctx_quiet[c]`` is high while context ``c`` holds no MSHR, has no ray on
its miss-wait list or in the walker, and has no lookup in P0 to P3 and none
appending to a chain or miss-wait list in P4. A hit or RETRY in P4 changes no
line state, so it does not keep the context busy. The
register block raises ``s_sweep_req[c]`` when the context is RESETTING, holds
no slot, is quiet here and has nothing outstanding in the AXI master. The
cache then invalidates the context's lines, one set per cycle, and pulses
``m_sweep_done[c]`` in the 64th cycle. Requests of several contexts are
served one after the other, lowest context first.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous reset
   * - ``s_box_valid``, ``s_box_slot``, ``s_box_ctx``, ``s_box_addr``,
       ``s_box_reissue``
     - in
     - 1, 8, 4, 48, 1
     - Box lookup. The address is 64-byte aligned. ``reissue`` is set on the
       first lookup of a ray after a replay with ``m_replay_chained``
   * - ``m_box_valid``, ``m_box_slot``, ``m_box_outcome``, ``m_box_data``
     - out
     - 1, 8, 2, 512
     - Box outcome, six cycles after the lookup
   * - ``s_leaf_*``, ``m_leaf_*``
     - in, out
     - as box
     - Leaf lookup and outcome
   * - ``s_ctx_way_mask``
     - in
     - 128
     - Way mask of context ``c`` at ``8c+7:8c``
   * - ``s_ctx_cap``
     - in
     - 96
     - AXICAP of context ``c`` at ``6c+5:6c``
   * - ``s_ctx_state``
     - in
     - 48
     - State of context ``c`` at ``3c+2:3c``
   * - ``m_replay_valid``, ``m_replay_ready``
     - out, in
     - 1, 1
     - Replay queue handshake
   * - ``m_replay_slot``, ``m_replay_ctx``, ``m_replay_leaf``,
       ``m_replay_chained``
     - out
     - 8, 4, 1, 1
     - Ray to return to its ready list, its pipeline (leaf when set), and
       whether it owes its MSHR a reissue
   * - ``m_fail_valid``, ``m_fail_ready``, ``m_fail_slot``, ``m_fail_ctx``
     - out, in, out, out
     - 1, 1, 8, 4
     - Ray of a failed read, to finish with MEM_ERROR
   * - ``s_abort_valid``, ``s_abort_slot``
     - in
     - 1, 8
     - Ray dropped by the scheduler instead of being issued. Ignored unless
       the ray owes a reissue
   * - ``s_sweep_req``, ``m_sweep_done``
     - in, out
     - 16, 16
     - Sweep request per context and the done pulse
   * - ``m_ctx_held``
     - out
     - 96
     - MSHRs held by context ``c`` at ``6c+5:6c``
   * - ``m_ctx_quiet``
     - out
     - 16
     - Context holds nothing in the cache
   * - ``m_free_mshrs``
     - out
     - 6
     - Free MSHRs, for FREE_MSHRS, one cycle late
   * - ``m_rd_valid``, ``m_rd_ready``, ``m_rd_id``, ``m_rd_ctx``,
       ``m_rd_addr``
     - out, in, out, out, out
     - 1, 1, 5, 4, 48
     - Read request of an MSHR to the AXI master. ``m_rd_valid`` is an offer
       for one cycle: a request that is not taken goes back to the pending
       set and is offered again later
   * - ``s_rd_room``
     - in
     - 16
     - Contexts below their cap of outstanding transactions. Only their MSHRs
       are offered
   * - ``s_next_fill``, ``s_next_fill_id``
     - in
     - 1, 5
     - Fill of the next cycle and its MSHR. Every fill must be announced
   * - ``s_fill_valid``, ``s_fill_id``, ``s_fill_data``, ``s_fill_error``
     - in
     - 1, 5, 512, 1
     - Completed read of an MSHR. One fill per cycle at most, never refused

The block combines ``m_ctx_quiet`` with the AXI master's ``m_ctx_idle`` to
form the register block's ``mem_idle``.

Timing
^^^^^^

The tag read of P0 ends at the macro outputs, and P1 spends its cycle on the
macro's read delay and the eight 40-bit compares. The whole way sits in one
64 x 64 macro, so no row select lies between the macro and the compare. A
pair of 32 x 46 macros per way would take less area but would put that
select in P1.

The eight-way compare, the victim choice and the allocation bypass each have
a stage of their own, so P3 only combines registered vectors: one 46-bit
compare with the previous allocation, the hit vector masked with that
allocation's way, a 16-way cap lookup, the port
arbitration and the write enables of the allocation. The chain append and the
count increment wait until P4. A fill reaches the data copies in the cycle it
arrives. A hit reads its data copy at most one cycle after an allocation that
took its way (the other port's, in the hit's decision cycle), and a fill
reaches a line at least seven cycles after the line's allocation. A hit on a
line that the other port evicts meanwhile therefore still reads the old,
correct data.

Checker
^^^^^^^

``jrt_node_cache_chk`` asserts that every allocation is in the context's mask,
on an unpinned way, under the cap and with a free MSHR, that two consecutive
allocations never take the same way, that no hit reads a way allocated from
its tag read up to the cycle before its decision, that the reissue flag agrees
with the cache's record, that a good fill always finds its line pending, that
every fill was announced with its ID, that the set, way and context read early
are those of the closing MSHR and that the one-hot copies match them, that a
sweep is asked only for a quiet context, that no context reads quiet while one
of its lookups is in P0 to P3, and, with a shadow copy of the tags, that a
line is never present twice in a set.

``jrt_node_cache_lists_chk`` asserts that the wake promises match the woken
rays, that a woken ray owes no MSHR, that a head is woken only with its
resources left over, and that a stopped context's head is neither moved nor
promised. It also asserts that no chain the walker loads and no chain a waiter
moves onto is empty. The ray that takes an MSHR joins its chain in the next
cycle, before the MSHR can close or be probed, so the walker's branches for an
empty chain are never taken and are excluded from the coverage count.

Verification
^^^^^^^^^^^^

``make test-cache`` runs ``dv/unit/cache`` with the cache and the AXI master
connected as in the block, against a C++ AXI slave with random latency,
out-of-order responses between IDs, read beats interleaved between IDs, random
``ARREADY``, ``AWREADY`` and ``WREADY``, and injected SLVERR and DECERR. The
memory model returns different data for every context at the same address, as
the system MMU would. The testbench acts as scheduler and stack and checks:

- every hit returns its own context's data for its address, at the fixed
  latency,
- every chained ray is replayed or failed exactly once, only after a read of
  its line ended, and a reissued chained ray always hits,
- a woken ray that waits again does so at most once per freed resource (three
  per release, the MSHR, its way and a unit of cap, and one per mask, cap or
  state write),
- ``AxUSER`` names a context with a chained ray on that line, at most one read
  of a line is outstanding per context, and no context exceeds its cap, in
  held MSHRs or in outstanding transactions,
- every error report matches a failed response, and the first error of each
  context is reported,
- all 32 MSHRs are free after every drain.

Directed cases cover back-to-back misses to one line from one and both ports
(one read per line), two lines of one set under a one-way mask, fills landing
in the cycle of a secondary lookup over memory latencies 0 to 16, a read error
while other lines of the context have chained rays, all 40 read IDs
outstanding with every first beat sent before any second beat (with caps
above the legal sum to reach 40), a context at its cap waiting while another
keeps hitting, cap and mask writes while rays wait, a context reset while its
rays wait for a way that another context pins, a context reset with its cap
lowered to zero while two of its reads are unsent (``reset-drops-unsent-reads``,
in which two held spill writes use up its cap of 2, so both MSHRs must close
without a read and hand their four chained rays back), disjoint masks under three
aggressors (the victim reads each of
its 64 lines once), repeated context resets under traffic (after each sweep no
line of the context hits before it is read again), and global resets in
mid-traffic with lookups in the first cycle after them.

Three cases check the lookup order against the testbench's own model of a
set, which applies the specification's rules decision by decision: a hit on a
valid way of the lookup's line, a secondary miss on a pending one, and
otherwise the lowest unpinned way of the mask that is not recently used. Two
lookups that decide in one cycle both see the set as it stood before that
cycle's allocation.

- ``other-port-alloc``: one port allocates line Q, and the other port's
  lookup decides in the next cycle. The lookup is Q itself (it chains on Q's
  MSHR), a line P in the way that Q did not take (it hits), a line R whose
  first victim Q took (it takes the second victim), or P in the only way of
  its mask, which Q took (it waits). Each runs with Q on either port, and the
  outcomes and the reads of every line must match the model.
- ``sweep-lookups``: context 10 holds a line in way 2 of every set and is
  reset. During its sweep, context 11 misses on the same addresses in every
  third set, decided from three cycles before to three cycles after the sweep
  clears that set (three of them in the very cycle), and context 12 hits its
  own lines at the same addresses on the other port in every cycle. When
  context 10 runs again it must read each of its 64 lines before hitting it.
- ``victim-fill``: a hit on P and a miss on Q that takes P's way decide in
  one cycle on different ports, and Q's read returns at the slave's shortest
  latency. The hit returns P's data, and Q's fill lands six cycles after that
  data read.

``drop-beside-fill`` resets a context whose eight MSHRs hold unsent reads
while another context's fills land every few cycles, at four offsets, so
that fills meet staged drops and hold them for a cycle. Every MSHR closes
without a read and hands its rays back.

``rv05-wake-per-release`` counts wake-ups against releases in four parts in
which every lookup is made before the first fill, so the testbench's own
model gives the counts. Context 2 (cap 3) misses 30 lines: 27 rays wait, each
release wakes exactly one and none waits again. Contexts 4 to 7 (cap 16 each)
miss 96 lines: the 32 MSHRs run out, 64 rays wait and are woken one per
release. Context 9 (cap 1) has one ray on line P and three on line Q: one ray
is woken, two are moved onto Q's chain, and two reads are made. Context 11
pins way 0 of set 50 while three rays of context 12 (mask 0x01) miss other
lines of that set: each release of way 0 wakes exactly one of them, and none
waits again. In every part the number of woken rays may never run ahead of
the releases seen so far.

The counterexamples of the protocol models that concern the cache and the AXI
master are directed cases as well:

.. list-table::
   :header-rows: 1

   * - Model case
     - Test
   * - Separate counts
     - ``model-separate-counts``: a context at its cap of held MSHRs, whose
       replayed rays are held back, still gets its spill write out
   * - Wake across contexts
     - ``model-wake-across-contexts``: two rays of context 0 wait for the only
       way of their mask, which context 1 holds, and are woken when context
       1's read fails
   * - Fill before its spill, slot freed with a spill outstanding
     - ``model-write-routing``: spills of slots sharing a write ID, from four
       contexts, with failing responses, each routed back to its slot in order.
       The ordering itself is the stack's rule, and the testbench's stack side
       keeps it
   * - Bypass window
     - ``dr01-one-line``, ``dr01-one-way`` and ``other-port-alloc``
   * - Stale tag after a read error
     - ``model-stale-tag``: a failed read leaves its tag in way 0, the line is
       then installed in way 1, and later lookups hit without another read
   * - Late append
     - ``dr02-latency-sweep``
   * - Release on the way to the miss-wait list
     - ``model-release-on-join``: the release of an MSHR is swept across the
       decision cycle of a waiting ray, with the only other MSHR held, and the
       ray must be woken by that release
   * - Fill for a context in reset
     - ``reset-discards-fill``: the discarded fill hands its six rays back,
       and later lookups of the stopped context neither hit nor read
   * - Victim data
     - ``model-victim-data``: lookups of a line whose way a miss has taken
       still hit its old data until the fill, and ``make
       test-cache-victim-bypass`` checks that every lookup decided one to 45
       cycles after the taking waits, with the miss on the other port and on
       the same port. ``victim-fill`` runs the hit of the decision cycle
       against the shortest fill

The staging reservation and the fill after a spill error are rules of the
stack unit and have no part in the cache or the AXI master. ``make
test-cache-long`` runs the random part for 400,000 cycles on two more seeds.
