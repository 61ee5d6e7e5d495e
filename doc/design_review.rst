Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row is a fault that they showed with a
concrete case, the fix now in the specification and architecture, and the
test or run that covers it. "Not yet run" means that the unit is not built or
the test does not exist yet, and the row says which test will cover it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR01
     - Two rays of one context with a one-way mask miss two lines of one set a
       cycle apart. The second reads the tag copy before the first allocation
       is visible, takes the same way, and the first fill lands under the
       second tag
     - Serious
     - Line state in flops, victims only among invalid or unpinned ways of the
       mask, lookups compared with allocations not yet in the tag copies, a
       fill installs only if still pending on its MSHR, an empty way mask is
       refused
     - Not yet run: cache testbench back-to-back misses to one line and to two
       lines of one set with a one-way mask, and the pipeline protocol model
       (``make model``)
   * - DR02
     - A ray reads pending(3) while MSHR 3 walks its chain and appends a cycle
       later to a chain that is never walked again
     - Serious
     - The MSHR closes its chain before the walk, and a late append sends the
       ray to its ready list
     - Not yet run: cache testbench latency sweep landing fills in the cycle
       of a secondary-miss lookup, and the pipeline protocol model
   * - DR03
     - Rays chained on an MSHR are aborted after a read error elsewhere in
       their context, so the pin never clears and MSHRs leak
     - Serious
     - The MSHR counts chained rays not yet reissued, and the count drops on
       issue, abort or failure. Discarded responses still close their MSHR,
       and a reset waits for every outstanding transaction
     - Not yet run: cache testbench read error with other chained lines, then
       all 32 MSHRs free, and the message protocol model
   * - DR04
     - A block spilled twice on two IDs completes out of order and a later
       fill returns the older data. A staging buffer that outlives its ray
       hands data to the slot's next tenant
     - Serious
     - One AXI ID for all writes of a slot, a fill waits until the slot has no
       spill outstanding, staging freed once its data is sent, a slot freed
       only after its spill responses
     - Not yet run: top-level stack depth oscillating around eight with
       reordered and delayed write responses, and slot reuse by another
       context with a spill outstanding
   * - DR05
     - A stale resume for an aborted parked ray matches a new ray with the
       same tag that parked in the same slot
     - Serious
     - The handle carries an 8-bit park sequence that advances at every
       admission and park, and a resume must match handle, context and tag
     - Not yet run: top-level stale and duplicated resumes after a reset and
       after a second park
   * - DR06
     - A whole leaf issued as one run is cut by a mid-leaf miss or park, loses
       an opaque winner found earlier in the leaf, and stretches the leaf wait
     - Serious
     - One triangle per leaf pick at cost one, HIT written for every opaque
       winner, the ray holds its leaf position
     - Not yet run: mid-leaf line miss under a one-way mask, an opaque winner
       followed by an ignored non-opaque candidate, eight-triangle leaves
       under saturation
   * - DR07
     - Offset, entry distance, type and count need 69 bits in a 64-bit bank
     - Serious
     - Entry distance kept as sign, exponent and 19 mantissa bits rounded
       toward minus infinity, with a 4-bit code
     - Box testbench checks the rounded distances bit for bit against the
       reference model (``make test-box``). Pop culling at the rounding
       boundary in the stack unit test (``make test-stack``)
   * - DR08
     - Setup writes and fills into one-port arrays steal issue cycles and push
       the wait past 512 cycles
     - Serious
     - 1R1W arrays on every issue path and one data copy per lookup port
     - Scheduler unit test reports the largest wait (``make test-sched``).
       Not yet run: the top-level saturation test and the formal
       bounded-wait proof
   * - DR09
     - MSHRs held for replay after their transaction completes let three
       aggressors hold 48 MSHRs' worth, and spill buffers held until the write
       response let one context take them all
     - Serious
     - The cap counts held MSHRs and outstanding transactions, caps sum to at
       most 32, and each context has its own spill staging
     - Register unit test refuses a cap sum over 32 (``make test-regs``). Not
       yet run: the isolation test with aggressors at their caps
   * - DR10
     - Commit's running best is a one-cycle loop of two 24x24 products, a
       compare and a select
     - Serious
     - One triangle per ray in flight, so commit is a pipeline with no loop
     - Not yet run: synthesis and timing of commit at 3.0 ns
   * - DR11
     - At 8.5 divides per ray the divider caps box issue below the target,
       and setup in arrival order ignores the weights
     - Serious
     - Shear constants by multiplication with the reciprocal, three divides
       per ray at setup, and setup lists served by DWRR
     - Divider unit test measures 6/9 divides per cycle (``make test-div``).
       Not yet run: divider utilization in the throughput test, fairness with
       unequal weights
   * - DR12
     - A context below its maximum is admitted while all 256 slots are used
     - Minor
     - No free slot gives RETRY
     - Intake unit test with all slots in use (``make test-intake``)
   * - DR13
     - The status of in-flight rays after a spill write error depends on
       timing
     - Minor
     - The specification lists the allowed statuses, and the model checks
       membership
     - Not yet run: spill write error under traffic
   * - DR14
     - There is nowhere to keep a parked candidate
     - Minor
     - The CAND array
     - Not yet run: accept after a park, then a later closer opaque hit
   * - DR15
     - The tag copies would need several writes per cycle
     - Minor
     - Line state in flops, one allocation per cycle, both tag copies written
       together
     - Not yet run: the DR01 cache tests
   * - DR16
     - A warm cache cannot hold the 350 KiB throughput scene
     - Minor
     - The budget counts streaming misses and the throughput test reports the
       miss rate
     - Not yet run: throughput test
   * - DR17
     - A victim's miss may queue behind aggressor read beats
     - Minor
     - None. The victim's warm working set rarely misses, the isolation test
       measures it, and a per-context read rate limit is the remedy if the
       target is missed
     - Not yet run: isolation test
   * - DR18
     - Escalation does not fit the one-cycle pick
     - Minor
     - The oldest head is found a cycle ahead, excluding the context picked in
       the cycle before
     - Not yet run: synthesis and timing of the scheduler

Second review
-------------

A second reading of the plan found six more cases. Each is entered here in our
own words with what was done about it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR1
     - AXI4 lets a slave interleave read beats of different IDs. Four half
       filled line buffers and a fifth first beat with RREADY low hang every
       context
     - Serious
     - The first beat of every read is kept in an entry indexed by its RID, so
       RREADY stays high
     - Not yet run: cache testbench and top-level tests with a memory model
       that interleaves beats, and the message protocol model
   * - SR2
     - A context at its cap fills the shared spill staging with writes it
       cannot send, its chained rays cannot reissue, and box traversal stops
       for every context
     - Serious
     - Held MSHRs and outstanding transactions are counted separately against
       the cap, and each context has its own staging block that holds back
       only its own box issue
     - Not yet run: top-level test with a cap of 2, deep stacks and long
       memory latency, and the message protocol model
   * - SR3
     - A ray crossing a shared edge just inside L is given to R by the FP32
       tie-break, and R's box is culled because the slab test widens only for
       the error of the reciprocal, so the ray leaks through a closed mesh
     - Serious
     - The box test widens every child by a power of two of at least 2^-16 of
       the node's coordinate distance from the origin, which covers the
       triangle test's error
     - Box testbench conservativeness check (``make test-box``). Not yet run:
       the top-level closed-mesh edge test
   * - SR4
     - A line allocated behind a context reset sweep survives, and the next
       tenant chains on a freed MSHR or reads the old tenant's node
     - Serious
     - The sweep starts only when the context holds no slot, MSHR or
       outstanding transaction, and the context is disabled when the sweep
       ends
     - Not yet run: repeated context resets under traffic in the cache
       testbench, and the message protocol model
   * - SR5
     - With equal slot quotas and weights 1 and 3, list waits pass the
       escalation age and the split follows occupancy, about 50/50
     - Serious
     - Admission also limits each context to its weight's share of the slots,
       and ESC_AGE resets to 256, keeping the bound at 511 cycles
     - Intake unit test of the weight-share rule (``make test-intake``) and
       the scheduler unit test (``make test-sched``). Not yet run: the
       top-level fairness test
   * - SR6
     - Aggressor rays that cannot get an MSHR reissue and fail in a loop and
       take the victim's issue slots
     - Serious
     - A ray whose miss cannot be accepted waits on its context's miss-wait
       list until a resource of its context is released
     - Not yet run: the isolation test
