Traversal stack
~~~~~~~~~~~~~~~

``jrt_stack`` keeps each ray's traversal stack in eight 1R1W banks of 256 x 64
(``jrt_ram_1r1w``), one entry per bank at the slot's address. Entry ``i`` of a
stack, counted from the bottom, sits in bank ``i mod 8``, so a push of up to
three entries writes up to three different banks and a pop reads all eight
banks at once. A per-slot depth in flops says how many entries are valid. The
entries are 64-bit stack entries in the specification's format, and the box
pipe delivers them with the entry distance already rounded.

Push
^^^^

Box writeback pushes the children that did not become the next item,
farthest first, in one push of one to three entries. Entry 0 of
``s_push_entries`` is the farthest and ends up deepest, and the last entry
given is the new top. For example, a push of three entries onto a stack of
depth 2 writes banks 2, 3 and 4 and sets the depth to 5. The push takes one
cycle and accepts one request per cycle.

Pop and culling
^^^^^^^^^^^^^^^

A pop reads the slot's entries from all banks in the request cycle. In the
next cycle every valid entry's distance (the 28-bit field with four zero bits
appended, which is never above the box test's value) is compared with the
culling distance given with the request, using ``jrt_fp_cmp``. An entry is
dropped when its distance is above the culling distance, so equal distances
and a NaN on either side keep it. The topmost kept entry is the result, and the
depth becomes that entry's position, so the dropped entries and the popped
one leave the stack together. With no entry kept the stack becomes empty and
``m_pop_found`` is low, which finishes the ray.

Take a stack holding distances 1.0, 2.0, 9.0, 8.0 and 7.0 from bottom to top
and a culling distance of 5.0. The pop drops 7.0, 8.0 and 9.0 and returns the
entry at 2.0, and the depth becomes 1.

Instance boundary
^^^^^^^^^^^^^^^^^

``s_mark_valid`` records the slot's current depth as its instance boundary
when the ray enters a BLAS. Entries below the boundary belong to world space.
A pop whose result lies below the boundary, or that empties the stack while a
boundary is set, asserts ``m_pop_to_world`` and clears the boundary. Culling
is the same in both spaces, so a single pop can cross the boundary and return
a world entry. In the example above with the boundary at depth 2, the pop
returns the world entry at 2.0 with ``m_pop_to_world`` set.

Latency and request rules
^^^^^^^^^^^^^^^^^^^^^^^^^

``m_push_overflow`` is combinational in the push cycle. A pop result appears
two cycles after its request, and the depth is updated at the end of the
cycle before the result. A slot may be pushed, marked, initialized or popped
again from the cycle in which its pop result appears. In one cycle each
request must name a different slot, and no request may name a slot whose pop
is in its culling cycle. A ray is in one place at a time, so these rules hold
by construction in the block. ``jrt_stack_chk`` asserts them, together with
the depth limit and that a set boundary never lies above the depth.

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
     - Clock and synchronous reset. Reset empties every stack
   * - ``s_init_valid``, ``s_init_slot``
     - in
     - 1, 8
     - Empty the slot's stack and clear its boundary (slot allocation)
   * - ``s_push_valid``, ``s_push_slot``
     - in
     - 1, 8
     - Push request
   * - ``s_push_count``
     - in
     - 2
     - Entries to push, 1 to 3
   * - ``s_push_entries``
     - in
     - 192
     - Entry ``k`` at bits ``64k+63:64k``, entry 0 deepest
   * - ``m_push_overflow``
     - out
     - 1
     - The push would exceed eight entries and was not performed
   * - ``s_mark_valid``, ``s_mark_slot``
     - in
     - 1, 8
     - Set the instance boundary at the current depth
   * - ``s_pop_valid``, ``s_pop_slot``
     - in
     - 1, 8
     - Pop request
   * - ``s_pop_cull``
     - in
     - 32
     - The ray's culling distance (FP32), read from the ray buffer
   * - ``m_pop_valid``, ``m_pop_slot``
     - out
     - 1, 8
     - Pop result and its slot, two cycles after the request
   * - ``m_pop_found``
     - out
     - 1
     - An entry was kept. Low means the stack is empty
   * - ``m_pop_entry``
     - out
     - 64
     - The popped entry as stored
   * - ``m_pop_to_world``
     - out
     - 1
     - The pop crossed the instance boundary

Known limitation
^^^^^^^^^^^^^^^^

Spill and fill are not built yet. The ring holds the whole stack, so a push
that would take a ray past eight entries is refused with ``m_push_overflow``,
and box writeback must finish the ray with STACK_OVERFLOW. The specification
allows eight entries on chip plus 32 spilled blocks, so rays through BVHs that
need more than eight stack entries end early today. The depth counter is four
bits wide and will widen when spilling is added.

Verification
^^^^^^^^^^^^

``make test-stack`` checks the stack against a C++ stack model and takes about
ten seconds.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (seed 1)
   * - Pushes of 3, 3 and 2 entries popped back top first, then an empty pop
     - Pass
   * - Pushes to nine entries refused, to eight accepted, the top unchanged
       after a refusal
     - Pass
   * - Pop culling with the culling distance equal to the entry distance, one
       FP32 unit and one 19-bit unit above and below, over 316 distances
       (signed zeros, subnormals, the largest values and infinities included)
     - Pass, 1580 pops
   * - Instance boundary kept by object-space pops and cleared by the crossing
       pop
     - Pass
   * - 200,000 cycles of random pushes, pops, marks and inits on 24 slots,
       with a reset in mid-traffic
     - Pass, about 100,000 pops
   * - Push and pop in the first cycle after reset
     - Pass
