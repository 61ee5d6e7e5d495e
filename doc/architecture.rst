Jonkoping-RTU microarchitecture
===============================

A ray lives in one of 256 slots from admission to its result, and the slot
number is what moves between units. The ray's data stays in the ray buffer,
and each unit reads the fields it needs when the ray is issued to it. A slot is
owned by exactly one unit at a time (intake, a setup list, setup, a ready list,
a pipeline, an MSHR chain or miss-wait list, the stack, commit, a parked state
or a result list), so no two units ever update the same ray. A ray has at most
one node, one triangle or one divide group in flight.

The block has one clock (``clk``, 3.0 ns) and one synchronous reset. APB runs
on ``clk`` too, so there is no clock domain crossing.

.. code-block:: text

    ray req x4 --> intake --> setup lists --> setup <--> divider pool (6) <--> hit commit --> results x4
                     |                          |                                  ^
                 ctx table           ray buffer, ready lists, DWRR x3              |
                     |               /                         \                   |
                    APB       box scheduler               leaf scheduler           |
                                   |                             |                 |
                     node cache: box copy | leaf copy, 32 MSHRs ----------> AXI master
                                   |                             |                 ^
                              box pipe --> writeback        tri pipe --> commit    |
                                              |             inst xform --> setup   |
                                           stack (8-entry ring per ray) -----------+ spill, fill

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Ray intake
     - ``jrt_intake``
     - Two-beat assembly and queues per port, validity checks, admission
       against the quotas, slot allocation
   * - Registers and contexts
     - ``jrt_regs``, ``jrt_ctx_table``, ``jrt_counters``
     - APB slave, context configuration and state machine, error capture,
       drain and reset, counters and their event decode, interrupt
   * - Ray setup
     - ``jrt_setup``
     - Dominant axis and shear permutation, reciprocals, shear constants,
       the traversal records for world and object space
   * - Divider pool
     - ``jrt_div_pool``, ``jrt_div_engine``, ``jrt_lzc``
     - Six iterative FP32 dividers shared by setup and commit
   * - Ray buffer and scheduling
     - ``jrt_ray_buffer``, ``jrt_ready_lists``, ``jrt_sched``
     - Ray arrays, per-slot control state, per-context lists, one DWRR
       scheduler with age escalation for each of setup, box and leaf
   * - Traversal stack
     - ``jrt_stack``
     - Per-ray eight-entry ring, pop culling, spill and fill of blocks
   * - Node cache
     - ``jrt_node_cache``, ``jrt_mshr``
     - 32 KiB, 8 ways, two lookup ports, way partitioning, 32 MSHRs
   * - AXI interface
     - ``jrt_axi_master``
     - ID mapping, per-context caps, response and error routing
   * - Box test
     - ``jrt_box_pipe``
     - Dequantization, outward-rounded slab test, NaN-safe min and max, sort
   * - Triangle test
     - ``jrt_tri_pipe``
     - Watertight FP32 test with the edge tie-break
   * - Instance transform
     - ``jrt_inst_xform``
     - World-to-object transform, hands the ray back to setup
   * - Hit commit
     - ``jrt_hit_cmp``, ``jrt_hit_list``, ``jrt_hit_commit``
     - Exact candidate compare, deferred division through the commit divide
       list, any-hit parking, finish
   * - Results
     - ``jrt_result``
     - Per-port result queues and lists, two-beat formatting

Shared pieces are ``jrt_defs.vh`` (widths, fields, codes and states), the FP32
primitives (``jrt_fp_add``, ``jrt_fp_mul``, ``jrt_fp_cmp``,
``jrt_fp_minmax``), the RAM wrappers ``jrt_ram_sp`` and ``jrt_ram_1r1w``,
``jrt_clock_gate`` and ``jrt_fifo``. Assertions sit in bound checkers under
``rtl/sva/``, one file per unit, and are compiled only into simulation.

Life of a ray
-------------

1. A core sends two beats. Intake checks the ray and answers INVALID,
   REJECTED or RETRY at once where the specification says so. Otherwise it
   allocates a slot from the free bitmap, writes beat 0 to REQ and the
   control fields to the slot's flops, and puts the ray on its context's setup
   list.
2. The setup scheduler picks a context by DWRR. Setup reads REQ, finds the
   axes, asks the divider pool for the three reciprocals, forms the shear
   constants with two multiplies and writes the box, triangle and hit records.
   Several rays are in setup at once, so the divider never waits on setup.
   The ray then joins its box list at the root node.
3. The box scheduler issues the ray. The node is looked up in the box copy of
   the cache. On a hit, the node and the ray's box record go down the box
   pipe. On a miss the ray waits on an MSHR chain, or on its context's
   miss-wait list when no MSHR, way or cap room is left.
4. Box writeback takes the sorted passing children. The nearest becomes the
   next item and the rest are pushed. An internal node returns the ray to its
   box list, a leaf or instance to its leaf list, and no passing child sends
   it to the stack for a pop.
5. The leaf scheduler issues one triangle per pick. The triangle line comes
   from the leaf copy of the cache, and the ray's triangle record and best
   hit are read with it. Commit compares the candidate with the best hit and
   writes HIT if it wins. At the end of a leaf in which the best hit changed,
   commit lowers the culling distance to an upper bound of T / det taken
   from a reciprocal table, without the divider.
6. For an instance the leaf port reads the instance record, the transform
   produces the object-space ray, and setup runs again in object mode. The
   stack records its depth as the instance boundary.
7. When the stack is empty, the ray joins commit's divide list. When its
   turn comes, commit reads HIT, divides t, u and v for a hit and hands HIT
   or MISS to the result list of the ray's port. The slot is freed when
   the result is in that port's queue and the slot has no spill write
   outstanding.

Storage
-------

Every array over 4,096 bits with one read and one write port, or with one
shared port, sits behind a RAM wrapper (``jrt_ram_1r1w`` or ``jrt_ram_sp``).
The wrapper tiles the ASAP7 macros side by side and in depth, in the macro
shape with the least area for the array's depth and width, and keeps an array
of up to 4,096 bits in flops. An instance can name the macro shape instead
(``MACRO_SHAPE``), which places even a small array on macros. The node cache
does this for its 16 tag ways (40,960 bits in all), one macro per way, because
a way is written alone and the macros have no write mask. Arrays read
through several ports, or read without a clock, are flops at any size. The
macro models in ``rtl/`` carry the PDK's cell names, so synthesis replaces
them with the liberty views and every simulation runs through the same
tiling.

Both wrappers return read data in the cycle after the read, and the data is
valid in that cycle only. The PDK's macros drive their outputs unknown in
every other clock, and so do our models in four-state simulation. Under
Verilator the models drive the inverse of the last word read instead, so a
reader that expects the word to hold sees every bit wrong. Every reader
therefore takes its data in the cycle after its read, into the next pipeline
stage or into a register of its own where the data has to wait. For example,
the box record goes straight into the box pipe's input register, and a
reissue queue entry that leaf issue cannot take at once moves into the
queue's head register. The flop arrays do hold their word until the next
read, but no reader may rely on that, because the array size alone decides
between flops and macros.

A 1R1W read of the word written in the same cycle returns the old word. The
one-port macros read on every enabled cycle, so a write returns the old word
at its address, and the macros have no write mask. For that reason fields
written at different times live in different arrays. An array that an issue
path reads every cycle is built from 1R1W macros, so its writers never take
an issue cycle.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Built from
     - Writers and readers
   * - REQ
     - 256 x 256, one port
     - 1 fakeram7_256x256
     - Intake writes, setup and the instance transform read
   * - WBOX, OBOX
     - 2 x 256 x 256, 1R1W
     - 8 fakeregfile_128x64 each
     - Setup writes, box issue reads the one for the ray's space
   * - WTRI, OTRI
     - 2 x 256 x 256, 1R1W
     - 8 fakeregfile_128x64 each
     - Setup writes, leaf issue reads. OTRI also holds the instance ID and
       flags
   * - HIT
     - 2 copies of 256 x 256, 1R1W
     - 8 fakeregfile_128x64 each
     - Setup initializes, commit writes, and every write goes to both copies.
       Leaf issue reads one copy and the finish lane the other
   * - CAND
     - 256 x 256, one port
     - 1 fakeram7_256x256
     - Commit writes at a park and reads at the resume
   * - CAND job copy
     - 256 x 256, 1R1W
     - 8 fakeregfile_128x64
     - Takes every CAND write. Any-hit jobs read it when they start
   * - Leaf tmin
     - 256 x 32, 1R1W
     - 2 fakeregfile_128x64
     - World setup writes, leaf issue reads
   * - Leaf reissue queue
     - 256 x 19, 1R1W
     - 2 fakeregfile_128x64
     - Fills hand back chained leaf rays, leaf issue reads the head
   * - Culling distance
     - 256 x 32
     - flops
     - Commit writes, box issue, leaf issue and the stack read
   * - Stack ring
     - 8 banks of 256 x 64, 1R1W
     - 2 fakeregfile_128x64 per bank
     - One push of up to three entries and one pop per cycle, spill reads
       and fill writes all banks
   * - Spill staging
     - 40 x 512, 1R1W
     - 8 fakeregfile_64x64
     - The shared pool of blocks on their way to memory
   * - Fill landing
     - 8 x 512 registers, all read at once
     - flops
     - One block per fill tracker, the returned blocks land side by side
   * - Per-slot control
     - 256 x 144 in 11 field groups
     - flops
     - Each group has the write lanes of its writers and the read lanes of its
       readers: context, port, tag, ray flags, instance mask, space, next
       offset, next code, leaf position, BLAS base and park sequence
   * - Link arrays
     - 256 x 8 each
     - flops
     - Setup lists, box lists, leaf lists, MSHR chains and miss-wait lists.
       A slot is on at most one list. Commit keeps the link array of its
       divide list inside ``jrt_hit_list``
   * - Cache data
     - 2 copies of 512 x 512, 1R1W
     - 32 fakeregfile_128x64 each
     - The box port reads one copy and the leaf port the other. A fill writes
       both
   * - Cache tags
     - 2 copies of 8 ways of 64 x 40, 1R1W
     - 1 fakeregfile_64x64 per way, 16 in all
     - One copy per lookup port. An allocation writes its way in both
   * - Cache line state
     - 512 entries
     - flops
     - Invalid, pending with MSHR number, valid, pin count owner,
       not-recently-used bit
   * - Miss-wait lines
     - 2 copies of 256 x 42, 1R1W
     - 2 fakeregfile_128x64 each
     - The line address of every miss waiter, one copy per lookup port
   * - Read first beats
     - 40 x 256, 1R1W
     - 4 fakeregfile_64x64
     - The first beat of each outstanding read, indexed by its RID
   * - Result records
     - 512 x 209, 1R1W
     - 16 fakeregfile_128x64
     - Commit writes, the result ports read

That is 190 macros: 2 fakeram7_256x256, 160 fakeregfile_128x64 and
28 fakeregfile_64x64. By their liberty areas they take 55,955 um^2.

The per-slot control state is split into field groups, each with the lanes of
its own writers and readers (listed under the ray buffer below). Nine readers
of the whole 148-bit record would take 1,332 bits, of which they use 298, and
a build of ``jrt_ray_buffer`` alone would keep all of them. With the groups,
the unit build holds the same logic as the whole design. The 4-bit state
field has no storage, because it is never written with anything but zero and
has no reader. The tag, next offset and BLAS base groups are over 4,096 bits
but stay in flops, because each has two readers that take their data in the
cycle they present the slot.

Flattened, the whole design ran ABC out of memory, so ``make synth`` keeps
every unit as a module of its own and ABC maps one unit at a time. The last
whole-design run is of commit 95cd663, and its figures are in ``README.md``.
The RTL since then, with the wait-order changes and the two macros of the
leaf reissue queue, has not been synthesized as a whole. The result unit
alone, with the register in front of its record macros, gives 13,962 um^2
with 16 record macros and +1,057.0 ps of setup slack to the worst
flip-flop (``make synth UNIT=jrt_result`` on commit be7cd23).

Node cache
----------

Lines are 64 bytes and the set is address bits 11:6. A tag is the context and
address bits 47:12, so equal addresses in two contexts are two lines. A miss
chooses its victim only among ways in its context's mask that are invalid, or
valid with no pin, not-recently-used first. With disjoint masks, one context
never evicts another's line.

The tag copies lag the line state by their read latency, so every lookup is
also compared with the allocations not yet visible in the tag copies, and a
victim just taken is excluded in the same set. A pending line holds its MSHR
number, and a lookup that finds its tag pending chains the ray on that MSHR.
There is no MSHR search.

A primary miss needs a free MSHR, an evictable way and room under its
context's cap. Otherwise the ray moves to its context's miss-wait list and
returns to its ready list when the context frees an MSHR, a way or cap room,
so a starved context does not burn issue slots on retries. The MSHR closes
its chain before it walks it, and a lookup that would append to a closed chain
sends its ray back to the ready list. The line stays pinned while the MSHR
counts chained rays not yet issued again, and the count drops when such a ray
issues, is aborted or fails.

Read data may interleave between IDs, so the first beat of every read is kept
in an entry indexed by its RID, one for each read that can be outstanding. The
second beat completes the line in that cycle, which then writes both data
copies and installs if the line is still pending on that MSHR. ``RREADY`` never
waits for another burst.

Traversal stack
---------------

Each ray has an eight-entry ring. A push that would overflow it first spills
the oldest eight entries as one 64-byte write through a block of the shared
staging pool, so the ring always holds the top of the stack. Every write of
one slot uses the same AXI ID, and the slot counts its writes still awaiting
a response. A pop from an empty ring with blocks in memory waits until that
count is zero and then fills the top block. A deep ray reserves a block at
box issue, each context may hold only its weighted share of the 40 blocks,
and a deep ray that finds none waits in its context's deep list while the
context's other rays go on.

Scheduling
----------

Setup, box and leaf each have a FIFO list per context and a DWRR scheduler
over the sixteen contexts with the context weights as quanta. Every issue
costs one. Each source of enqueues has a skid buffer in front of an enqueue
arbiter, and box writeback has a port of its own. Every list head carries the
cycle at which it became ready. When the oldest head has waited its
pipeline's escalation age (ESC_AGE_SETUP, ESC_AGE_BOX and ESC_AGE_LEAF, 256,
271 and 280 at reset), it is issued ahead of the DWRR choice. The oldest head
is found a cycle ahead, excluding the context picked in the cycle before, so
the pick stays one cycle deep. A ready ray then issues within the escalation
age, plus one issue for each older ray of its pipeline, plus the pipeline's
pauses. The wait budget in ``doc/interface.rst`` sums these per path, and
every sum must stay within 511 cycles.

Admission keeps each context's slots in proportion to its weight, so under
saturation the list lengths follow the weights and the waits of most
contexts are about equal and below the escalation age. Escalation is then the
exception, and the shares follow the weights. With sixteen contexts the
weight-1 context's second box ray waits about 270 cycles at its share,
which is just under ``ESC_AGE_BOX``, while its setup ray waits past
``ESC_AGE_SETUP``. Setup escalation therefore fires there in normal operation
and box escalation does not (see the wait budget).

Budgets at the throughput target
--------------------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Demand at 0.8 box tests per cycle
     - Capacity
   * - Box pipe
     - 0.8 per cycle
     - 1 per cycle
   * - Leaf port and triangle pipe
     - about 0.3 per cycle
     - 1 per cycle
   * - Cache lookups
     - one per box issue and one per triangle, each on its own copy
     - 1 per cycle per copy
   * - Stack
     - one push or pop per box result, one pop per leaf
     - 1 push and 1 pop per cycle
   * - Divider
     - 3 divides per ray and 3 more per hitting ray, 0.05 to 0.13 rays per cycle
     - 1 per cycle
   * - AXI read
     - a few percent of lookups miss on the 350 KiB scene
     - 32 bytes per cycle

The divider saturates before the box pipe only when hitting rays need fewer
than about six box tests each.

Reset
-----

``rst_n`` goes to every unit straight from the port, so it arrives with the
port's input delay of 1.2 ns and leaves about 1.75 ns for the logic it feeds.
Every unit clears its control state at the first edge in reset. A valid or
ready output that must be low from the first cycle of reset is gated with
``rst_n`` where it leaves its unit, and the logic behind the gate in the
receiving unit must fit in what is left of the cycle. An output of the block
is gated with ``port_hold`` instead, a copy of ``!rst_n`` from the top level
that reaches only these gates (see the top level).

The stack's fill and spill write requests to the AXI master are not gated.
In the first whole-design synthesis that gate put ``rst_n`` through the
master's arbitration and back into the spill unit's staging check in one
cycle. The master and the spill unit reset at the same edge, so a request
taken during reset leaves nothing behind. The counters see ``rst_n`` through
the result valids, together with the late ready inputs of the result and AXI
ports, so their event logic and adders are built for late inputs (see the
register block).

Unit details
------------

The sections below give each unit's ports and timing as built.

.. include:: arch/fp.rst
.. include:: arch/div.rst
.. include:: arch/box.rst
.. include:: arch/tri.rst
.. include:: arch/commit.rst
.. include:: arch/intake.rst
.. include:: arch/regs.rst
.. include:: arch/result.rst
.. include:: arch/sched.rst
.. include:: arch/stack.rst
.. include:: arch/ray_buffer.rst
.. include:: arch/setup.rst
.. include:: arch/cache.rst
.. include:: arch/axi.rst
.. include:: arch/top.rst
.. include:: arch/layout.rst
