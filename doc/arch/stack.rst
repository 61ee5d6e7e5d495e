Traversal stack
~~~~~~~~~~~~~~~

``jrt_stack`` keeps the top of each ray's traversal stack on chip and the rest
in the context's spill area in memory. The on-chip part is a ring of up to
eight entries per slot in eight 1R1W banks of 256 x 64 (``jrt_ram_1r1w``), one
entry per bank at the slot's address. Deeper entries live in 64-byte blocks of
eight at ``spill base + slot * 2048 + block * 64``. ``jrt_spill``, which
``jrt_stack`` instantiates, owns the memory side: a pool of 40 staging
blocks shared by the contexts, the write path toward the AXI master, the
per-slot count of spill writes awaiting a response and eight fill trackers.
The module list is ``rtl/jrt_stack.f``. The deep lists that keep deep rays
away from box issue until they have a staging block are in
``jrt_deep_lists``, beside the box lists in the top level.

Entry ``i`` of a stack, counted from the bottom, sits in bank
``(i + s) mod 8``, where ``s`` is the slot. Blocks always hold eight entries
starting at a multiple of eight, so the ring is the window above the spilled
blocks and entry ``k`` of the block that is spilled or filled sits in bank
``(k + s) mod 8``. The offset by slot spreads the pushes of rays at one depth
over the banks, which is what lets returned blocks land beside them (see
`Landing`_). The pop and the spill read turn the bank words back into ring
order, and a returned block is kept already turned into bank order. Each slot keeps in flops its ring
depth (0 to 8), its number of spilled blocks (0 to 32), its instance boundary
as an absolute depth, its context, its outstanding spill writes, a flag for a
failed spill write and a flag for a ray waiting for a fill.

Push
^^^^

Box writeback pushes the children that did not become the next item,
farthest first, in one push of one to three entries. Entry 0 of
``s_push_entries`` is the farthest and ends up deepest. A push that fits the
ring writes up to three banks and raises the depth. For example, a push of
three entries onto a ring of two in slot 0 writes banks 2, 3 and 4 and sets
the depth to 5, and the same push in slot 13 writes banks 7, 0 and 1.

A push that would take the ring past eight entries first spills the oldest
eight entries of ring and push together as one block, so the ring always
holds the top of the stack. Take a ring of seven and a push of three. Block
``b`` (``b`` is the old block count) gets the seven ring entries and the first
pushed entry, the other two pushed entries go to banks 0 and 1, the depth
becomes 2 and the block count ``b + 1``. In the push cycle all eight banks of
the slot are read. The RAM returns the old word when a bank is read and
written in the same cycle, so one cycle later the block is assembled from the
read data below the old depth and the registered push entries above it, and
written into the context's staging block.

A push that would need block 33 is refused with ``m_push_overflow`` and
changes nothing, and box writeback ends the ray with STACK_OVERFLOW. A ray
therefore holds at most 264 entries.

Pop and culling
^^^^^^^^^^^^^^^

A pop reads the slot's ring from all banks in the request cycle. In the next
cycle every valid entry's distance (the 28-bit field with four zero bits
appended, which is never above the box test's value) is compared with the
culling distance given with the request, using ``jrt_fp_cmp``. An entry is
dropped when its distance is above the culling distance, so equal distances
and a NaN on either side keep it. The topmost kept entry is the result, and the
depth becomes that entry's position, so the dropped entries and the popped
one leave the stack together. With nothing kept and no block in memory the
stack is empty, ``m_pop_found`` is low and the ray finishes.

Take a stack holding distances 1.0, 2.0, 9.0, 8.0 and 7.0 from bottom to top
and a culling distance of 5.0. The pop drops 7.0, 8.0 and 9.0 and returns the
entry at 2.0, and the depth becomes 1.

A pop that keeps nothing while blocks remain in memory gives no result. The
ring is left empty and the ray waits in the stack for its top block. Once the
block has been read and written into the banks, the depth is 8, the block
count drops by one and the slot leaves on ``m_repop_valid``. Pop control puts
it back in its pop queue and it pops again with its culling distance. The ray
is in the stack all the while, so its culling distance has not changed and
the two pops together give exactly the result of one pop of the whole stack.
A pop may fill several blocks in a row this way.

Instance boundary
^^^^^^^^^^^^^^^^^

``s_mark_valid`` records the slot's current absolute depth (eight times the
block count plus the ring depth) as its instance boundary when the ray enters
a BLAS. Entries below the boundary belong to world space. A pop whose result
lies below the boundary, or that empties the stack while a boundary is set,
asserts ``m_pop_to_world`` and clears the boundary. Culling is the same in
both spaces, so a single pop can cross the boundary and return a world entry.
In the example above with the boundary at depth 2, the pop returns the world
entry at 2.0 with ``m_pop_to_world`` set. A pop that goes through fills
reports the crossing with its final result.

Staging pool
^^^^^^^^^^^^

A spilled block waits in a staging pool until the AXI master takes its
write. The pool holds 40 blocks of 512 bits in a 40 x 512 ``jrt_ram_1r1w``,
with the slot, context, spill base and block number of each block in flops.
The spill base is taken when the block enters the pool, and the address is
formed from these fields when the block is offered. The spill base is 2 KiB
aligned, so the slot is added to base bits 47:11 and the block number fills
bits 10:6.

Box writeback never waits, so a spilling push must always find a free block.
A ray whose ring holds six or more entries (``m_deep``) may spill at its next
writeback, and it goes down the box pipe only with a block reserved for it.
The reservation is taken at box issue (``s_reserve_valid``) and ends with
``s_release_valid`` after the ray's writeback, or at any outcome that keeps
it out of the box pipe. A release acts only when its slot holds a
reservation. A ray that spills turns its reservation into the staged block,
so we mark its slot in ``spilled_reg`` at the spill and its release then
frees nothing. Box control releases a ray a cycle after its writeback, which
is the cycle its block reaches the pool at the earliest, so a block is never
counted free between the two. Each context counts the blocks it holds,
reserved and not yet spilled or staged, each block once.

Each context has a share of ``floor(24 * w / W) + 1`` blocks, with ``w`` its
effective weight and ``W`` the weight sum below. The shares of ``n``
contexts sum to at most ``24 + n``, so they leave at least ``16 - n`` blocks
idle, and we lend the idle blocks by an exact weighted partition. Each
context gets ``floor(idle * w / W)`` of them, and the blocks left over go
one each to the contexts with the largest remainders ``idle * w mod W``, the
lower context first on a tie, and there is no floor of one loan per
context. A context's
limit is its share plus its part of the loans, and the limits of the
contexts in ``W`` add up to exactly 40. A context may reserve while it holds
fewer blocks than its limit, so every context finds its own limit free
whatever the others hold, and a context whose writes wait behind its own cap
or a slow memory holds its own part of the loans and nothing more.

Take weights 15 and 1. The shares are 23 and 2 and leave 15 blocks idle,
which split 14.06 to 0.94, so context 0 lends 14 and context 1 gets the one
left over, for limits of 37 and 3. Sixteen contexts of weight 1 have shares
of 2 and split 8 idle blocks at 0.5 each, so contexts 0 to 7 get limits of 3
and the others 2.

The weights here are admission's effective weights ``w'(c)``, which
``jrt_intake`` drives on ``effective_weight``. The stack registers
``s_ctx_effective`` once before it reaches the spill unit's staging limits.
The register sits in the stack rather than at the top level, because reset
flops at the top level load the reset net ahead of the port gates (see the
top level's reset). A lowered weight comes down in
``w'(c)`` one step at a time as the context's slots are released, so the
context keeps the staging limit of its effective weight while the deep rays
it already holds run out. If the limit followed the programmed weight, a
context lowered from 15 to 1 beside one of weight 1 would drop from 37
blocks to 3 at once while its deep rays are still open, and those rays would
then issue about one per block turnover.

``W`` sums a staging weight per context, which follows ``w'(c)``. A context
counts while it is RUNNING or DRAINING or holds a block. A raised ``w'(c)``,
or the ``w'(c)`` of a context that holds no block, counts at once. A lowered
``w'(c)`` stays in ``W`` until the context's blocks fit under the limit
worked out for it, while the context's own limit is worked out from
``w'(c)`` at once. The other contexts' limits therefore grow only as its
blocks leave. After an enable or a raised weight, the context's new limit
grows only from free blocks, since the others keep what they hold above
their new limits until it is released or written.

``jrt_stage_limits`` works the limits out in a round of 21 cycles. It takes
a snapshot of the effective and own weights, adds up ``W``, and divides with
two bit-serial dividers per context, one quotient bit per cycle, first for
the shares and then for the loans. A rank of every context by remainder
takes one more cycle, and the whole set is published at the end of the
round. There is no divide operator on a signal and every step is a compare
and a subtract of at most 14 bits. The published limits can be up to two
rounds (42 cycles) older than the states they follow, and 43 cycles older
than ``w'(c)`` because of the register in ``jrt_top``. That is safe because
each published set is a complete partition of the pool that the
contexts reserve against, and a context that stops takes nothing from the
next cycle, since the running test is applied directly. Staleness only delays
a new limit, and during a change two rules keep the pool whole. For four
cycles after a set that changed anything is published (picks made on the old
limits reach the counts within three) and while any context holds more than
its part, a reservation also needs two free blocks in the pool, one for a
pick already on its way to box issue. A context below its limit that is kept
out by this rule waits for another context's blocks above its part to leave,
which the wait checker counts as a wait on memory (``pool_wait_reg``).

``m_deep_ok[c]`` is high while context ``c`` may reserve one more block and
``m_deep_ok2[c]`` while it may reserve two more. Both are registered and
include every reservation, release, spill and write of the previous cycle.
The compares are made on the registered counts for each possible change of
the cycle, and the changes only select one.

A context that holds its whole limit with at least half of it staged stops
reserving until all of its blocks have left the pool (``refill_reg``). Its
open reservations end within 24 cycles, and from then on every block it
holds is staged and it may take no further block, so its deep rays wait on
memory until the last write is taken. They then leave together and share
one reservation window. Without this rule each write that leaves frees one
block, the deep head reserves it and holds it for about 22 cycles until its
writeback spills into it, and every other deep ray of the context counts
those cycles. With writes slower than the spills the windows overlap, so the
context is nearly always at its limit with a reservation open, and a deep
ray behind a few dozen others passed both the 26-cycle staging pause and the
511-cycle bound (``make test-top-deep-pause`` had 28 pause cycles on slot 59,
and a context at weight 15 coming back from a cap of zero had deep waits of
674 cycles and 304 pause cycles). Triggering only when every block was
staged missed that case, because a reservation was nearly always open. With
fast writes a context rarely has half its limit staged, and the deep waits of
``make test-top-stack`` stay at 229 cycles.

Spill writes
^^^^^^^^^^^^

One staged block at a time is offered on the AXI master's spill-write port
(``m_wr_*``). Contexts take turns by weighted rotation. A context offers
while it is RUNNING or DRAINING, has write room (``s_ctx_wroom``, the
master's ``m_ctx_wroom``) and has a staged block not yet offered. The context
whose turn it is (``turn_ctx_reg``) sends up to its weight in writes
(``turn_left_reg``), and the turn moves to the next offering context as soon
as it has sent them or has nothing to offer, so no cycle is lost to a context
without blocks. An offer whose context loses its room or stops before it is
taken is withdrawn, so a context at its cap never holds up another context's
spills. The block is free again in the cycle the AXI master takes the write.
The master then sends the address and data from its own buffer with AXI ID
``slot mod 32``, so all writes of a slot complete in order.

Within a context the blocks leave in the order they were staged, whichever
pool entries they sit in. Each context keeps its staged blocks in a list
through the pool, with its head and tail in ``ctx_head_reg`` and
``ctx_tail_reg`` and one link per block in ``blk_link_reg``. A new block
joins at the tail, a pick takes the head, and the offered block stays at the
head until its write is taken. A withdrawn offer is therefore picked again
before any later block of its context. For example, a context has staged
blocks A and B when A is offered and then withdrawn because the context
reached its cap. It then stages C in a pool entry above A's. When the
context has room again, its turns send A, B and C in that order. The next
block of every context is its head, or the block behind the offer when the
context is picked again in the cycle its offer is taken. Both come from
registers, and the turn only selects one of them, which keeps the context
state and room inputs away from the staging macros' read address.

A staged block is read from the pool once, in the cycle of its pick, and the
macros drive the word only in the cycle after a read. The offer takes the
word straight from the RAM in its first cycle and keeps it in
``offer_data_reg`` from then on, so an offer held back by AW or W
backpressure still carries its block, and the register adds no cycle to the
write.

A staged spill keeps one unit of its context's AXI cap. The master takes a
read of a context only while its outstanding count plus one for a staged
block (``m_ctx_staged``) is below the cap, and a write while the count alone
is below it. A staged spill therefore leaves as soon as one transaction of
its context completes, and it waits longer only while its context's cap is
below its count. The flag is registered, so a read taken in the cycle a
block is staged can still take the last unit, and the spill then waits for
one more completion.

A context that enters RESETTING or ERROR drops its staged blocks, one per
cycle from the head of its list, without a write. A head that is offered
waits one cycle until the offer is taken or withdrawn. Each dropped block
lowers its slot's count of outstanding writes as a response would and marks
the slot failed, so the ray can never fill that block again. It ends with
ABORTED at its next scheduling point or at its fill, because its context is
no longer running. A reset therefore never waits on a write that a lowered
cap holds back. The node cache does the same for node reads. An MSHR of a
RESETTING context whose read has not been sent is closed without a read, and
its chained rays are aborted, so a cap of zero cannot hold a reset on the
node side either.

Deep lists
^^^^^^^^^^

A deep ray never takes its box issue slot without a block. Rays on their way
to the box lists pass ``jrt_deep_lists``, which sends every deep ray to its
context's deep list instead. The deep lists are a second ``jrt_ready_lists``
with the same priority lane (box writeback) and the same two enqueue sources
(setup and the box queue). The box scheduler sees a context as ready when its
box list holds a ray or its deep list holds a ray and the context may
reserve, and the context's head age is that of the head it would issue. When
the scheduler picks a context, the older of the two eligible heads is
dequeued. A deep pick reserves one cycle later at box issue, so in that cycle
a second pick of the same context needs ``m_deep_ok2``. A deep ray that waits
for a block therefore stays in its own deep list and never holds back the
shallow rays of its context, and deep rays of one context leave in order.

Chained rays that the cache hands back are reissued ahead of the scheduler
and may be deep. Such a ray reserves at box issue only if its context may
and has no deep ray waiting (``m_deep_waiting`` of the deep lists, in the
same cycle). A reissued ray therefore never takes the block of a deep head
that the deep lists offer beside it. Only the ray at box issue reserves, so
at most one block is reserved per cycle. A reissued deep ray that does not
reserve looks up, which settles its MSHR, and then returns through the box
queue to its deep list.

Take a context whose limit is one block (weight 1 beside four contexts of
weight 15 gives ``floor(24 / 61) + 1 = 1``) while reissued rays keep coming.
Its deep head is offered in every cycle in which the context may reserve.
When the scheduler picks it on the reissue path's turn, the reissued ray
issues and the next cycle is the scheduler's turn, in which the head is
offered again. The head therefore loses at most one cycle in two to
reissues.

A deep head waits for a block while its context holds its whole limit, while
the context refills after half of its limit was staged, and after a change of
weights or states while the pool is held by other contexts' blocks above
their parts.
A reserved block is released at most 24 cycles after its pick (22 cycles to
writeback, one to route the ray and one in the release register) unless the
ray spilled, and a staged block is free once the master takes its write. Box
issue hands out one release per cycle. A release at writeback goes out at
once, and a release at the lookup result of a ray that does not enter the box
pipe waits in a 16-entry order, in pick order, for a cycle without a
writeback release. The pick of such a ray leaves its own writeback cycle
without a reserved ray, so its release leaves by then at the latest. The
stack keeps one reservation per slot, so a ray whose earlier release still
waits in the order does not reserve. It is held and retries like a deep ray
without a block. A
head's age runs from the cycle the ray joined its list, so its wait for a
block is part of the age that escalation uses. The wait counts against the
511-cycle bound, except while every block the context holds is staged and it
may reserve no further block, and except for the wait behind other contexts'
blocks after a change. Both are waits on memory. The wait checker takes the
first from ``m_deep_ok``, ``m_ctx_staged`` and the reservations it tracks
itself, and the second from ``pool_wait_reg``. A deep head of a context that is not RUNNING or DRAINING is offered
whatever its room, and box issue aborts it.

Outstanding spill writes
^^^^^^^^^^^^^^^^^^^^^^^^

Each slot counts its spill writes from the cycle its block enters the pool
until the write response (``s_wresp_*``) names the slot or the block is
dropped. The count never exceeds 32, because a fill waits for zero and a ray
holds at most 32 blocks between fills. ``m_spill_busy`` shows the slots with
a nonzero count. The result unit must not free such a slot, so a write
response and a write error always reach the ray that spilled, never a later
ray in the same slot.

Fills
^^^^^

Rays waiting for a fill form a 256-bit set. Each cycle one of them whose spill
count is zero is picked, taking the slots above the last pick first. One
cycle later the pick is decided:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Context not RUNNING or DRAINING
     - The ray ends with ABORTED
   * - A spill write of the slot failed or its block was dropped
     - The ray ends with MEM_ERROR (ABORTED if its context has stopped), the
       stale block is never read
   * - The context has read room and the fetch register is free
     - The fill address is formed and the ray moves to the fetch register
   * - Otherwise
     - The ray stays in the set and is picked again later

The fetch register offers its read (``m_frd_*``) while a tracker is free and
its context is running and has read room. A fill tracker is taken in the
cycle the AXI master accepts the read, which is the cycle the master counts
it against the cap, and the read leaves with ID ``32 + tracker``. If the
context loses its room or stops first, the register gives the ray back to the
set at once. A context at its cap therefore holds neither a tracker nor the
fetch register, and a tracker is held only by a read that the master has
accepted or by its returned block. The returned block (``s_sfill_*``) is
handled by its tracker:

.. list-table::
   :header-rows: 1

   * - Returned block
     - Outcome
   * - SLVERR or DECERR
     - The ray ends with MEM_ERROR
   * - Context no longer RUNNING or DRAINING
     - The data is dropped and the ray ends with ABORTED
   * - Otherwise
     - The block waits in its tracker's 512 flops (``fill_data_reg``) until
       it is written into the ring

Every returned block can be written in any cycle, so the eight blocks are
flops and not a RAM. Each is stored in the bank order of its slot.

Landing
^^^^^^^

A returned block is written into its slot's eight banks in the cycles in
which a push does not use them, because pushes come from box writeback, which
never waits. All returned blocks land at once. In every cycle each bank that
no push uses takes the oldest block that still needs it, so a block never
waits for a younger one, and a block that waits for one bank leaves the
other banks to the blocks behind it. A push uses at most three banks, so a
block that no push meets is written in its first cycle, and one that a push
meets usually in its second.

A block that may not finish on its own raises ``m_gap_valid`` in its first
cycle, and box issue leaves that cycle's pick empty. The empty pick reaches
box writeback 22 cycles later as a cycle without a push, in which every bank
is free. A gap can only help once it reaches writeback, so it has to be asked
for in the first landing cycle to meet the 26 cycles from the last read beat.

To ask only when it is needed, we look at the rays already in the box pipe.
Each ray that enters the pipe (``s_enter_valid``, ``s_enter_slot``, the box
pipe's input) can push only into the three banks from ``depth + slot``
upwards, and its depth does not change while it is in the pipe. The stack
keeps these bank windows for the 12 pipe stages ahead of writeback. A bank
is free in a writeback whose window leaves it out, and a gap already in the
pipe has an empty window. The older blocks that still need a bank take its
free cycles first, one each. So a block in its first cycle is sure to finish
within 12 cycles when every bank is free in more of the 12 windows than there
are older blocks needing that bank. Otherwise it asks for its gap. The count
takes the blocks as they were before this cycle's writes, which only asks
more often and keeps the push inputs out of ``m_gap_valid``. For example, a
block behind one older block that still needs bank 3 is sure to finish if
bank 3 is free in two of the windows and every other bank in one.
``jrt_stack_chk`` asserts that every push lies in the window foreseen for
it.

When the gap of a block reaches writeback, every older block is already
written, because each was either sure to finish within 12 cycles of its own
first cycle or had its own gap arrive earlier. The block therefore takes all
the banks it still needs in that cycle, 22 cycles after its first. A block
asks for a gap only in its first cycle, so there is at most one gap per stack
fill, which ``jrt_stack_chk`` asserts. Blocks that return together do not
wait for one another's gaps, and rays at one ring depth push different banks
unless their slots differ by a multiple of eight, so most blocks need no gap.

A written block hands its ray back on ``m_repop_valid``. Several blocks can
be written in one cycle, so the rays leave one per cycle, the lowest tracker
first, and a tracker is freed when its ray leaves.

Counted from the last read beat on the AXI bus, a block spends these cycles:

.. list-table::
   :header-rows: 1

   * - Cycle after the last beat
     - Step
   * - 1
     - The AXI master registers the completed read
   * - 2
     - ``s_sfill_valid``, the block is written into its tracker's flops
   * - 3
     - First landing cycle, the block takes the banks it wins, and
       ``m_gap_valid`` if it is not sure to finish
   * - 25
     - Writeback cycle of the empty pick, the block is written
   * - 27 at the earliest
     - ``m_repop_valid``

Rays ended by the stack leave on ``m_end_*``, at most one per cycle. A
returning fill goes first, and a decision that would end a ray in the same
cycle is simply taken again later.

Errors
^^^^^^

The AXI master reports every failed transaction on its own ``m_err_*``
output, with the context from the write's AxUSER and the write flag, and that
report sends the context to ERROR. The stack adds no second report. A failed
spill write also marks its slot, and the ray ends at its fill as the table
above shows. Its status is MEM_ERROR, or ABORTED once the context has left
RUNNING, which is within what the specification allows for a context in
ERROR. A failed fill read is reported by the master the same way.

Latency and request rules
^^^^^^^^^^^^^^^^^^^^^^^^^

``m_push_overflow`` is combinational in the push cycle. A pop result appears
two cycles after the pop is taken. ``s_pop_ready`` is low only in the cycle
of a spilling push, whose read uses the banks. A filled ray leaves on
``m_repop_valid`` at the earliest two cycles after its block is written, and
one cycle later for each ray ahead of it that was written in the same cycle. A slot may be pushed,
marked, initialized or popped again from the cycle in which its pop result
appears. In one cycle each request must name a different slot, no request
may name a slot whose pop is in its culling cycle, and no request may name a
slot that waits for a fill. A ray is in one place at a time, so these rules
hold by construction in the block. The spill write leaves the pool at the
earliest three cycles after its push, and a fill at the earliest two cycles
after the spill count of its slot reaches zero.

Per-context counts
^^^^^^^^^^^^^^^^^^

The AXI master enforces each context's cap on outstanding transactions, from
the cycle it takes a request to its last response, and the stack only ever
offers a request whose context has room. ``m_ctx_spills`` counts each
context's spill writes from staging to response or drop, ``m_ctx_fills`` its
trackers in use, ``m_ctx_blocks`` its blocks of the pool (reserved or staged)
and ``m_ctx_staged`` flags the contexts with a staged block. They cover the work the stack holds for a context before and
after the master's count, for the drain and reset logic and for the checkers.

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
     - Clock and synchronous reset. Reset empties every stack, staging
       block, count, reservation and tracker. ``s_pop_ready`` and every valid
       output except ``m_frd_valid`` and ``m_wr_valid`` are low from the first
       cycle of reset. Those two go to the AXI master without a gate, because
       the master resets at the same edge and keeps nothing of a request taken
       in reset
   * - ``s_ctx_state``
     - in
     - 48
     - Context state codes, context ``c`` at ``3c+2:3c``
   * - ``s_ctx_spill``
     - in
     - 768
     - Spill base addresses, context ``c`` at ``48c+47:48c``
   * - ``s_ctx_weight``
     - in
     - 64
     - Context weights for the write rotation, context ``c`` at ``4c+3:4c``
   * - ``s_ctx_effective``
     - in
     - 64
     - Effective weights of admission, context ``c`` at ``4c+3:4c``
   * - ``s_ctx_room``, ``s_ctx_wroom``
     - in
     - 16, 16
     - Contexts with read room and with write room under their AXI cap (the
       master's ``m_ctx_room`` and ``m_ctx_wroom``)
   * - ``s_init_valid``, ``s_init_slot``, ``s_init_ctx``
     - in
     - 1, 8, 4
     - Empty the slot's stack for a new ray of the context (slot allocation)
   * - ``s_push_valid``, ``s_push_slot``, ``s_push_count``
     - in
     - 1, 8, 2
     - Push request of 1 to 3 entries
   * - ``s_push_entries``
     - in
     - 192
     - Entry ``k`` at bits ``64k+63:64k``, entry 0 deepest
   * - ``m_push_overflow``
     - out
     - 1
     - The push would need block 33 and was not performed
   * - ``s_mark_valid``, ``s_mark_slot``
     - in
     - 1, 8
     - Set the instance boundary at the current depth
   * - ``s_pop_valid``, ``s_pop_ready``, ``s_pop_slot``
     - in, out, in
     - 1, 1, 8
     - Pop request, held until ready
   * - ``s_pop_cull``
     - in
     - 32
     - The ray's culling distance (FP32)
   * - ``m_pop_valid``, ``m_pop_slot``
     - out
     - 1, 8
     - Pop result and its slot, two cycles after the pop is taken
   * - ``m_pop_found``, ``m_pop_entry``, ``m_pop_to_world``
     - out
     - 1, 64, 1
     - Entry kept (low for an empty stack), the entry, boundary crossed
   * - ``m_repop_valid``, ``m_repop_slot``
     - out
     - 1, 8
     - A filled ray to be popped again
   * - ``m_gap_valid``
     - out
     - 1
     - A landing or a waiting block needs a gap, box issue leaves one pick empty
   * - ``s_enter_valid``, ``s_enter_slot``
     - in
     - 1, 8
     - A ray enters the box pipe, and writes back 13 cycles later
   * - ``m_end_valid``, ``m_end_slot``, ``m_end_status``
     - out
     - 1, 8, 4
     - A ray ended by a fill, with ABORTED or MEM_ERROR
   * - ``m_deep``
     - out
     - 256
     - Slots whose ring holds six or more entries
   * - ``m_deep_ok``, ``m_deep_ok2``
     - out
     - 16, 16
     - Contexts that may reserve one more block, and two more
   * - ``s_reserve_valid``, ``s_reserve_slot``
     - in
     - 1, 8
     - Box issue of a deep ray, reserves a block of the pool
   * - ``s_release_valid``, ``s_release_slot``
     - in
     - 1, 8
     - End of a reserving ray's box step
   * - ``m_spill_busy``
     - out
     - 256
     - Slots with spill writes awaiting a response
   * - ``m_ctx_staged``, ``m_ctx_blocks``
     - out
     - 16, 96
     - Contexts with a staged block, and blocks held per context at
       ``6c+5:6c``
   * - ``m_ctx_capped``
     - out
     - 16
     - Contexts that may not reserve a block and whose blocks are all staged
       while their write room is closed
   * - ``m_ctx_spills``, ``m_ctx_fills``
     - out
     - 96, 96
     - Per context at ``6c+5:6c``: spill writes staged and not yet
       answered, fill trackers held
   * - ``m_frd_valid``, ``m_frd_ready``, ``m_frd_id``, ``m_frd_ctx``,
       ``m_frd_addr``
     - out, in, out, out, out
     - 1, 1, 3, 4, 48
     - Stack fill toward the AXI master
   * - ``s_sfill_valid``, ``s_sfill_id``, ``s_sfill_data``,
       ``s_sfill_error``
     - in
     - 1, 3, 512, 1
     - Completed stack fill from the AXI master
   * - ``m_wr_valid``, ``m_wr_ready``, ``m_wr_slot``, ``m_wr_ctx``,
       ``m_wr_addr``, ``m_wr_data``
     - out, in, out, out, out, out
     - 1, 1, 8, 4, 48, 512
     - Spill write toward the AXI master, entry ``k`` of the block at bits
       ``64k+63:64k``
   * - ``s_wresp_valid``, ``s_wresp_slot``, ``s_wresp_error``
     - in
     - 1, 8, 1
     - Spill write response from the AXI master

Connection in the top level
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``rtl/jrt_top.f`` lists ``rtl/jrt_spill.v`` ahead of ``rtl/jrt_stack.v`` and
``rtl/jrt_deep_lists.v`` after ``rtl/jrt_ready_lists.v``. The stack's ports
connect as follows.

.. list-table::
   :header-rows: 1

   * - Stack port
     - Connects to
   * - ``s_ctx_state``, ``s_ctx_spill``, ``s_ctx_weight``
     - ``ctx_state``, ``ctx_spill`` and ``ctx_weight`` of ``jrt_regs``
   * - ``s_ctx_effective``
     - ``effective_weight`` of ``jrt_intake``, registered once inside the stack
   * - ``s_ctx_room``, ``s_ctx_wroom``
     - ``m_ctx_room`` and ``m_ctx_wroom`` of ``jrt_axi_master``
   * - ``m_ctx_staged``
     - ``s_ctx_staged`` of ``jrt_axi_master``
   * - ``s_init_valid``, ``s_init_slot``, ``s_init_ctx``
     - The admission (``adm_take``, ``adm_slot``, ``adm_ctx``)
   * - ``s_pop_ready``
     - The ready of pop control's stack pop, which becomes the ``m_ready``
       of its slot queue
   * - ``m_repop_valid``, ``m_repop_slot``
     - One more ``s_set`` lane of pop control's queue
   * - ``m_end_valid``, ``m_end_slot``, ``m_end_status``
     - One more lane of the end queue in ``jrt_finish_ctrl``
   * - ``m_deep``, ``m_deep_ok``, ``m_deep_ok2``
     - ``jrt_deep_lists``, and ``m_deep`` and ``m_deep_ok`` also box control
   * - ``s_reserve_*``, ``s_release_*``, ``m_gap_valid``
     - Box control, as described below
   * - ``s_enter_valid``, ``s_enter_slot``
     - ``box_pipe_valid`` and the slot field of ``box_pipe_tag``, the box
       pipe's input
   * - ``m_spill_busy``
     - ``spill_busy`` of ``jrt_result``
   * - ``m_frd_*``, ``s_sfill_*``
     - ``s_frd_*`` and ``m_sfill_*`` of ``jrt_axi_master``
   * - ``m_wr_*``, ``s_wresp_*``
     - ``s_wr_*`` and ``m_wresp_*`` of ``jrt_axi_master``
   * - ``m_ctx_capped``, ``m_ctx_spills``, ``m_ctx_fills``, ``m_ctx_blocks``
     - Free for the drain logic and checkers, otherwise left open

``jrt_deep_lists`` sits between the sources of the box lists (box
writeback's priority lane, setup and the box queue) and the box lists
(``u_box_lists``), and between the box lists and the box scheduler. It gives
the scheduler the merged ready flags and head ages and gives box control the
picked slot and whether it came from a deep list (``s_pick_deep``).

Box control keeps these rules:

#. A ray picked from a deep list reserves at box issue, one cycle after the
   pick, with ``s_reserve_valid``. A reissued chained ray that is deep
   reserves if ``m_deep_ok`` of its context is high and no deep ray of its
   context waits. A deep ray without a reservation looks up and then
   retries into its deep list, which only happens on the reissue path or
   after a change of weights.
#. Every ray that reserved drives exactly one ``s_release_valid`` with its
   slot: after its box writeback (whether it pushed, did not push, or was
   malformed), or at a lookup outcome that keeps it out of the box pipe
   (miss, retry or abort). Releases from two places in one cycle may be
   queued, since a late release only keeps the block unavailable longer.
#. A push refused with ``m_push_overflow`` ends the ray with STACK_OVERFLOW.
   It happens only when block 33 would be needed.
#. In a cycle with ``m_gap_valid`` high, neither the scheduler's pick nor a
   reissued ray is taken, so the cycle's issue slot stays empty.

Pop control must hold its pop request while ``s_pop_ready`` is low, and must
treat a missing result as normal: a pop that goes to a fill answers only after
the ray has come back on ``m_repop_valid`` and been popped again. The ray is
owned by the stack in between, and no other unit touches its slot.

Checkers
^^^^^^^^

``jrt_stack_chk`` asserts the request rules above, that a pop waits only in
the cycle of a spilling push and is held meanwhile, the ring depth, block
count and boundary ranges, that no request names a slot whose block is
landing or whose ray has not yet left, that a returned block is in the ring
within 32 cycles and at most 24 cycles after it reaches the stack (26 after
its last read beat), that only a returned block is written and its ray leaves
only after it is written, and that a gap is asked for only in the first
landing cycle of a block. ``jrt_spill_chk``
asserts that a spill comes only from a ray holding a reservation and finds a
free block, that a reservation is taken only when allowed, that every write response belongs to a counted
spill and no count passes 32, that a fill is decided and issued only when its
slot has no spill write outstanding, that a fill is offered only with a free
tracker and read room, that responses belong to reading trackers, that a
write offer is held until taken unless its context loses its room or stops,
that a context's writes leave in the order it staged its blocks
(``writes_in_staging_order``),
that only a stopped context loses staged blocks, and that a tracker is freed
by its landing only while it holds a returned block. ``jrt_box_ctrl_chk`` asserts that a gap request empties
the issue cycle and the writeback cycle 22 cycles later, that a box list pick
is never deep and that only deep rays reserve. ``jrt_axi_master_chk``
asserts that a read is taken only while the outstanding count plus one for a
staged spill is below the cap.

Verification
^^^^^^^^^^^^

``make test-stack`` runs the stack together with ``jrt_axi_master`` against a
C++ model of an unbounded stack and a C++ AXI slave. The slave takes
addresses and data with random ready, commits a write to its memory only when
it sends the write's response after a random delay, returns responses of
different IDs in any order and interleaves read beats of different IDs. It
checks every spill write (address, ID ``slot mod 32``, AxUSER and data
against the block the specification predicts) and every fill (address, ID,
that it is the slot's top block, that no spill write of the slot is still
unanswered, and that the context is running). Every result is compared with
the unbounded model. The build takes about ten seconds and the run about nine.
The random cases also count the staged blocks that stopping contexts drop,
which the slave never sees. The bench pushes without a box pipe in front of the stack, so
it holds every bank window full, and every block that a push meets in its
first cycle asks for its gap. The top-level tests run the windows. Every
block is checked against 26 cycles from its last read beat to the cycle it
is written.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (seed 1)
   * - Pushes of 3, 3 and 2 entries popped back top first, then an empty pop
     - Pass
   * - The ninth entry spills block 0, nine pops back through one fill
     - Pass
   * - Pushes of 1 to 3 entries onto rings of 6, 7 and 8 with 0 to 2 blocks
       below, popped back whole
     - Pass, 27 cases
   * - 32 blocks and a full ring, pushes that need block 33 refused, all 264
       entries popped back through 32 fills
     - Pass
   * - Pop culling with the culling distance equal to the entry distance, one
       FP32 unit and one 19-bit unit above and below, over 316 distances
       (signed zeros, subnormals, the largest values and infinities included)
     - Pass, 1580 pops
   * - Instance boundary kept by object-space pops and cleared by the
       crossing pop, also when the crossing pop fills two blocks
     - Pass
   * - Deep flag at six entries, a limit of two blocks for context 12
       among sixteen of weight 1, release by the reserving slot only, a
       staged block counted until its write is taken at a cap of zero
     - Pass
   * - Every context reserving up to its limit in turn, for eight weight
       sets (15 and 1, 1 and 15, 15 alone, sixteen of weight 1, weights 15 to
       1 and 1, 15 and fifteen of weight 1, 8, 8 and 1, eight of weight 2 and
       eight of weight 1)
     - Pass, all 72 contexts took exactly their share and their part of
       the idle blocks, and every set fills all 40
   * - Four contexts of weight 1, context 0 with its writes stalled after
       staging its blocks, then every context reserving in turn
     - Pass, context 0 holds its limit of 10 (share 7 and 3 of the 12 idle
       blocks) and no more, and the other three reach 10 each
   * - Cap 1 with a fill read out and a staged spill, the cap written to 0,
       then RESETTING, while another context fills
     - Pass, the staged block dropped one cycle after the reset without a
       write, both rays ABORTED, nothing left outstanding
   * - Cap 1 with a fill read out, a staged spill and a second fill waiting
     - Pass, the spill leaves first and the second fill is read 7 cycles
       after the spill's response
   * - Eight contexts with fills waiting and the read address channel
       stalled, their caps lowered to 0, and a ninth context filling
     - Pass, one tracker held (the read the master had taken) and none once
       it returns, the ninth context fills
   * - A fill landing under 150 pushes to bank 3 in every cycle (each
       stream starts at depth ``(3 - s) mod 8``), with box issue modelled as
       leaving the requested gap 22 cycles later
     - Pass, in the ring 25 cycles after its last read beat with one gap
   * - Three fills returning together under the same pushes
     - Pass, the last in the ring 25 cycles after its last read beat, three
       gaps
   * - A spill at exactly eight entries while a fill of the same context and
       write ID is pending for 200 cycles
     - Pass
   * - Depth oscillating around eight on five slots, three on one write ID,
       write responses delayed 20 to 300 cycles and reordered between IDs
     - Pass, 200 spills and 200 fills
   * - A slot reused by another context after its previous ray's failed
       spill answered 400 cycles late (busy until then, error to the old
       context, the new ray unaffected)
     - Pass
   * - A first-hit ray of context 12 that finishes after one pop from its
       ring while its spill write waits 300 cycles for SLVERR, then a new ray
       of context 13 in the slot
     - Pass, the slot stays busy until the response and is free two cycles
       later, the error goes to context 12, the new ray starts empty
   * - SLVERR on a fill and on a spill write
     - Pass, both rays MEM_ERROR, one report each, the stale block never read
   * - A context entering RESETTING with a fill outstanding, one entering
       ERROR with a fill waiting, and a DRAINING context that still fills
     - Pass
   * - A fill waiting behind a busy read address when its context enters
       ERROR
     - Pass, ABORTED without a read
   * - 400,000 cycles of random pushes, pops, marks, reservations and new
       rays on 24 slots of five contexts, with a reset in mid-traffic
     - Pass, about 20,000 spills and fills
   * - 200,000 cycles of the same with caps of 1 to 3, a slower slave, 1% of
       spill writes and fills failing and four contexts stopping (ERROR,
       RESETTING, DRAINING) in mid-traffic, every end checked against the
       statuses allowed
     - Pass, 219 MEM_ERROR and 4 ABORTED ends, longest fill wait 827
       cycles
   * - Push and pop in the first cycle after reset
     - Pass

``make test-stack-write-order`` runs the same bench on two cases of the
write order. In the first, twenty blocks of a weight-15 context are staged
ahead of two of a weight-1 context behind a stalled write channel, and each
weight-1 block must leave after at most 15 writes of the other context. In
the second, the master holds one write of a context with AW stalled, the
context's next block is offered and withdrawn when its cap falls to 1, and a
third block is staged. The three must be written in staging order. On seed 1
both pass, the second writing slots 60, 61 and 62 in that order.

A second testbench in the same target runs ``jrt_deep_lists`` with the box
lists, the box scheduler and the issue turn (``jrt_sched_paths`` with a
reissue path as in box control) against a C++ model of a pool rule (the
share alone), of reservation one cycle after a deep pick and of release 24
cycles later. It
checks that every pick takes one of the first three rays of its list in the
model (rays that join a cycle apart through the priority lane and the
skid-buffered sources may be linked in either order), that a deep pick
always has room in the model, and that no box list receives a deep ray.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (seed 1)
   * - Weights 15 and 1 with 60 and 12 rays, two thirds of them deep, 20,000
       cycles of saturation
     - Pass, shares 93.8% and 6.2%, longest deep wait 43 and 169 cycles,
       longest shallow wait 41 and 169, at most 24 blocks held
   * - Every deep ray of the weight-15 context spills and holds its block
       2,000 cycles
     - Pass, 138 deep picks in 12,000 cycles, 60 deep rays left waiting, its
       shallow rays waited at most 25 cycles
   * - A context one block above its share for 50 cycles, then the context
       RESETTING with no room
     - Pass, no deep pick without room, then all 8 deep rays picked for
       abort
   * - Context 1 at weight 1 beside four contexts at weight 15 (a limit of
       one block) with a reissued ray offered in every cycle, 5,000 cycles
       with only its deep rays ready and 5,000 with the others' shallow rays
       ready as well
     - Pass, 271 deep picks and 7,265 reissues, its deep head kept out for
       at most 24 cycles in a row and never two cycles in a row lost to
       reissues

Known limitations
^^^^^^^^^^^^^^^^^

A deep head's wait for a block includes the time its context's staged blocks
wait for the AXI write channel, which depends on the slave's ``AWREADY`` and
``WREADY`` and is not bounded by the block. With blocks that are only
reserved, the wait is at most 24 cycles.

A gap costs a box issue slot, and a returned block takes one when the pushes
of the rays in the box pipe may keep one of its banks for 12 cycles. That
takes rays whose ``depth + slot`` falls in a range of three banks modulo 8,
such as rays at one depth in slots eight apart. Nothing limits how often
fills return, so a load that keeps the box pipe that way while many fills
return can still pass 16 gaps in one box wait (``box_gaps_16``). None of the
top-level tests does: ``make test-top-landing-gap``, where every ray spills
and fills about 18 blocks, has no gap at all, against up to 34 in one box
wait when blocks landed one at a time.

A reissued chained ray that is deep and finds no block looks up once more
than it needs before it joins its deep list, because its lookup settles its
MSHR.

After a change of weights or states a context may hold more than its new
limit until its own blocks are released or written, and until then another
context may find less than its limit free. A context at a cap of zero keeps
its staged blocks until its cap is raised or it is reset, so after an enable
beside it the new context's deep rays can wait on memory for as long as the
cap stays at zero. The pool is never overcommitted, because in that case
every reservation also needs two free blocks in the whole pool.

A refilling context's deep rays wait for all of its staged writes, not just
the first, before the next of them issues. That wait is on memory and does
not count, but it adds up to a limit's worth of write time to the real
latency of those rays. The rays of a refill also leave, spill and later fill
close together, so their returned blocks queue for the landing. In a test
where a weight-15 context at a cap of four runs 64 deep rays on 40-triangle
chains (seed 39), a block now waits at most 9 cycles from its last read beat
to the ring, with no landing gap.

The staged flag that keeps a unit of the cap is registered, so a read taken
in the cycle a block is staged may still take the last unit. The spill then
waits for one more completion of its context.

``make synth UNIT=jrt_spill`` builds the unit with the staging pool on eight
64 x 64 macros. With the staging lists and the registers that hold the
offered and the landing block it takes 16,387 um^2, 112,854 cells and 14,315
flip-flops, and every path meets setup at the slow corner before placement.
The tightest path to a flip-flop (+340.4 ps) runs from ``s_spill_slot`` into
``m_deep_ok2``, and the tightest of all (+114.0 ps) from ``offer_blk_reg``
through its fanout buffers to ``m_wr_addr``. With the same constraints, the
design that picked blocks by pool index takes 15,948 um^2 and 12,993
flip-flops and gives +371.4 ps and +183.7 ps. ``jrt_stack`` was last built
alone before the staging share check.
