Traversal stack
~~~~~~~~~~~~~~~

``jrt_stack`` keeps the top of each ray's traversal stack on chip and the rest
in the context's spill area in memory. The on-chip part is a ring of up to
eight entries per slot in eight 1R1W banks of 256 x 64 (``jrt_ram_1r1w``), one
entry per bank at the slot's address. Deeper entries live in 64-byte blocks of
eight at ``spill base + slot * 2048 + block * 64``. ``jrt_spill``, which
``jrt_stack`` instantiates, owns the memory side: one staging block per
context, the write path toward the AXI master, the per-slot count of spill
writes awaiting a response and eight fill trackers. The module list is
``rtl/jrt_stack.f``.

Entry ``i`` of a stack, counted from the bottom, sits in bank ``i mod 8``.
Blocks always hold eight entries starting at a multiple of eight, so the ring
is the window above the spilled blocks and entry ``k`` of the block that is
spilled or filled is simply bank ``k``. Each slot keeps in flops its ring
depth (0 to 8), its number of spilled blocks (0 to 32), its instance boundary
as an absolute depth, its context, its outstanding spill writes, a flag for a
failed spill write and a flag for a ray waiting for a fill.

Push
^^^^

Box writeback pushes the children that did not become the next item,
farthest first, in one push of one to three entries. Entry 0 of
``s_push_entries`` is the farthest and ends up deepest. A push that fits the
ring writes up to three banks and raises the depth. For example, a push of
three entries onto a ring of two writes banks 2, 3 and 4 and sets the depth
to 5.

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

Staging and spill writes
^^^^^^^^^^^^^^^^^^^^^^^^

Each context has one staging block: 512 bits in a 16 x 512 ``jrt_ram_1r1w``,
and the slot and the block's address in flops. The address is formed when the
block enters the staging. The spill base is 2 KiB aligned, so the slot is
added to base bits 47:11 and the block number fills bits 10:6.

One staged block at a time is offered on the AXI master's spill-write port
(``m_wr_*``), taken round-robin among the contexts whose staging is full and
that are below their cap (``s_ctx_room``, the master's ``m_ctx_room``). An
offer whose context loses its room before it is taken is withdrawn, so a
context at its cap never holds up another context's spills. The staging is
free again in the cycle the AXI master takes the write. The master then sends
the address and data from its own buffer with AXI ID ``slot mod 32``, so all
writes of a slot complete in order.

Staging reservation
^^^^^^^^^^^^^^^^^^^

Box writeback never waits, so a spilling push must always find its staging
empty. A ray whose ring holds six or more entries (``m_deep``) may spill at
its next writeback, and box issue lets it go only while ``m_deep_ok`` of its
context is high. That flag is high while the context's staging is empty, not
reserved and not receiving a block assembled in this cycle. The issue of such
a ray reserves the staging (``s_reserve_valid``), and the reservation is
released (``s_release_valid``) after the ray's writeback or at any outcome
that keeps it out of the box pipe. A release acts only when its slot holds
its context's reservation, so a release of any other slot is ignored. The
release may come any number of cycles after the writeback. Until then the
staging stays unavailable to the context, which is safe.

Outstanding spill writes
^^^^^^^^^^^^^^^^^^^^^^^^

Each slot counts its spill writes from the cycle its block enters the
staging until the write response (``s_wresp_*``) names the slot. The count
never exceeds 32, because a fill waits for zero and a ray holds at most 32
blocks between fills. ``m_spill_busy`` shows the slots with a nonzero count.
The result unit must not free such a slot, so a write response and a write
error always reach the ray that spilled, never a later ray in the same slot.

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
   * - A spill write of the slot failed
     - The ray ends with MEM_ERROR, the stale block is never read
   * - A tracker is free, the context has room and has no other tracker
       waiting for the AXI master
     - The ray takes a tracker and leaves the set
   * - Otherwise
     - The ray stays in the set and is picked again later

A tracker offers its read (``m_frd_*``, ID ``32 + tracker``) while its context
is running and below its cap. A tracker still waiting for the master when
its context stops is dropped and its ray ends with ABORTED, so a fill is
issued only for a RUNNING or DRAINING context. The returned block
(``s_sfill_*``) is handled by its tracker:

.. list-table::
   :header-rows: 1

   * - Returned block
     - Outcome
   * - SLVERR or DECERR
     - The ray ends with MEM_ERROR
   * - Context no longer RUNNING or DRAINING
     - The data is dropped and the ray ends with ABORTED
   * - Otherwise
     - The block waits in an 8 x 512 ``jrt_ram_1r1w`` until it lands

Blocks land one at a time. A landing block is written into the slot's eight
banks in the cycles in which a push does not use them, because pushes come
from box writeback, which never waits. A push uses at most three banks, so a
landing usually takes one cycle. Rays ended by the stack leave on
``m_end_*``, at most one per cycle. A returning fill goes first, then a
dropped tracker, and a decision that would end a ray in the same cycle is
simply taken again later.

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
``m_repop_valid`` one cycle after its block has landed. A slot may be pushed,
marked, initialized or popped again from the cycle in which its pop result
appears. In one cycle each request must name a different slot, no request
may name a slot whose pop is in its culling cycle, and no request may name a
slot that waits for a fill. A ray is in one place at a time, so these rules
hold by construction in the block. The spill write leaves the staging at the
earliest three cycles after its push, and a fill at the earliest two cycles
after the spill count of its slot reaches zero.

Per-context counts
^^^^^^^^^^^^^^^^^^

The AXI master enforces each context's cap on outstanding transactions, from
the cycle it takes a request to its last response, and the stack only ever
offers a request whose context has room. ``m_ctx_spills`` counts each
context's spill writes from staging to response and ``m_ctx_fills`` its
trackers in use. They cover the work the stack holds for a context before and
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
       block, count and tracker. Every valid output and ``s_pop_ready`` are
       low from the first cycle of reset
   * - ``s_ctx_state``
     - in
     - 48
     - Context state codes, context ``c`` at ``3c+2:3c``
   * - ``s_ctx_spill``
     - in
     - 768
     - Spill base addresses, context ``c`` at ``48c+47:48c``
   * - ``s_ctx_room``
     - in
     - 16
     - Contexts below their AXI cap (the master's ``m_ctx_room``)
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
   * - ``m_end_valid``, ``m_end_slot``, ``m_end_status``
     - out
     - 1, 8, 4
     - A ray ended by a fill, with ABORTED or MEM_ERROR
   * - ``m_deep``
     - out
     - 256
     - Slots whose ring holds six or more entries
   * - ``m_deep_ok``
     - out
     - 16
     - Contexts whose staging may be reserved
   * - ``s_reserve_valid``, ``s_reserve_slot``
     - in
     - 1, 8
     - Box issue of a deep ray, reserves its context's staging
   * - ``s_release_valid``, ``s_release_slot``
     - in
     - 1, 8
     - End of a reserving ray's box step
   * - ``m_spill_busy``
     - out
     - 256
     - Slots with spill writes awaiting a response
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

``rtl/jrt_top.f`` must list ``rtl/jrt_spill.v`` ahead of ``rtl/jrt_stack.v``
(``jrt_intake_pick`` is already listed). The top-level test then picks up
``jrt_spill_chk`` by name. The stack's ports connect as follows.

.. list-table::
   :header-rows: 1

   * - Stack port
     - Connects to
   * - ``s_ctx_state``, ``s_ctx_spill``
     - ``ctx_state`` and ``ctx_spill`` of ``jrt_regs``
   * - ``s_ctx_room``
     - ``m_ctx_room`` of ``jrt_axi_master``
   * - ``s_init_valid``, ``s_init_slot``, ``s_init_ctx``
     - The admission (``adm_take``, ``adm_slot``, ``adm_ctx``)
   * - ``s_pop_ready``
     - The ready of pop control's stack pop, which becomes the ``m_ready``
       of its slot queue
   * - ``m_repop_valid``, ``m_repop_slot``
     - One more ``s_set`` lane of pop control's queue
   * - ``m_end_valid``, ``m_end_slot``, ``m_end_status``
     - One more lane of the end queue in ``jrt_finish_ctrl``
   * - ``m_deep``, ``m_deep_ok``, ``s_reserve_*``, ``s_release_*``
     - Box control, as described below
   * - ``m_spill_busy``
     - ``spill_busy`` of ``jrt_result``
   * - ``m_frd_*``, ``s_sfill_*``
     - ``s_frd_*`` and ``m_sfill_*`` of ``jrt_axi_master``
   * - ``m_wr_*``, ``s_wresp_*``
     - ``s_wr_*`` and ``m_wresp_*`` of ``jrt_axi_master``
   * - ``m_ctx_spills``, ``m_ctx_fills``
     - Free for the drain logic and checkers, otherwise left open

Box control must keep these rules:

#. When it issues a ray with ``m_deep[slot]`` set, ``m_deep_ok`` of the ray's
   context must be high in that cycle, and the issue drives
   ``s_reserve_valid`` with the slot. A deep ray of a context whose flag is
   low is not issued to the box pipe. It goes back to its box list as a
   retry, which holds back only that context.
#. Every ray that reserved drives exactly one ``s_release_valid`` with its
   slot: after its box writeback (whether it pushed, did not push, or was
   malformed), or at a lookup outcome that keeps it out of the box pipe
   (miss, retry or abort). Releases from two places in one cycle may be
   queued, since a late release only keeps the staging unavailable longer.
#. The push of a writeback needs no change. A spilling push of a reserved
   ray finds its staging empty, and ``jrt_spill_chk`` asserts this.
#. A push refused with ``m_push_overflow`` ends the ray with STACK_OVERFLOW,
   as today. It now happens only when block 33 would be needed.

Pop control must hold its pop request while ``s_pop_ready`` is low, and must
treat a missing result as normal: a pop that goes to a fill answers only after
the ray has come back on ``m_repop_valid`` and been popped again. The ray is
owned by the stack in between, and no other unit touches its slot.

Checker
^^^^^^^

``jrt_stack_chk`` asserts the request rules above, that a pop waits only in
the cycle of a spilling push and is held meanwhile, the ring depth, block
count and boundary ranges, and that no request names a slot whose block is
landing. ``jrt_spill_chk`` asserts that a spill always finds its staging
empty, that a reservation is taken only when allowed, that every write
response belongs to a counted spill and no count passes 32, that a fill is
decided only when its slot has no spill write outstanding, that fill requests
and responses belong to trackers in the right state, that a write offer is
held until taken unless its context loses its room, and that a landing block
is held until written.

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
   * - Deep flag at six entries, reservation and release per context, a
       staged block held by a context at a cap of zero
     - Pass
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
     - Pass, about 200 MEM_ERROR and 15 ABORTED ends
   * - Push and pop in the first cycle after reset
     - Pass

Known limitations
^^^^^^^^^^^^^^^^^

A landing block waits for banks that no push uses in that cycle. Pushes that
hit the same bank in every cycle would hold it back without limit, which
needs a different ray at the same ring depth in every cycle. The wait is not
bounded by design, and the test reports the longest fill wait instead.

At most one tracker per context may wait for the AXI master. A context whose
cap is lowered to zero while its tracker waits keeps that tracker until the
cap is raised, and eight such contexts would hold every tracker.

``jrt_spill`` was synthesized alone with the flow's default settings except
that its two small RAMs were allowed to become flops (15,000 um2 of cells).
At the slow corner the worst path into a flop has 698 ps of slack. It runs
from ``s_spill_slot`` through the slot's context to the spill counts. The
only failing path is the port-to-port path from ``s_spill_slot`` to
``m_deep_ok``, which the unit constraints give 0.6 ns. Inside ``jrt_stack`` it
starts at a register, so it has 1.8 ns. ``jrt_stack`` itself has not been
synthesized, because the flow configuration does not yet map its 256 x 64
banks to macros and ``make synth UNIT=jrt_stack`` stops at the memory size
limit. Its longest path is expected to be the push's depth lookup, which
feeds ``s_pop_ready``, the read address and the bank write enables.
