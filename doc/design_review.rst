Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row is a fault that they showed with a
concrete case, the fix now in the specification and architecture, and the
test or run that covers it. "Not yet run" means that the piece is not built
or the test does not pass yet, and the row says which test will cover it.
Named cases in parentheses are the cases of that make target.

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
     - ``make test-cache`` (dr01-one-line, dr01-one-way, model-stale-tag) and
       the pipeline protocol model (``make model``)
   * - DR02
     - A ray reads pending(3) while MSHR 3 walks its chain and appends a cycle
       later to a chain that is never walked again
     - Serious
     - The MSHR closes its chain before the walk, and a late append sends the
       ray to its ready list
     - ``make test-cache`` (dr02-latency-sweep) and the pipeline protocol
       model (``make model``)
   * - DR03
     - Rays chained on an MSHR are aborted after a read error elsewhere in
       their context, so the pin never clears and MSHRs leak
     - Serious
     - The MSHR counts chained rays not yet reissued, and the count drops on
       issue, abort or failure. Discarded responses still close their MSHR,
       and a reset waits for every outstanding transaction
     - ``make test-cache`` (dr03-error-with-chains,
       context-reset-under-traffic) and the message protocol model (``make
       model``)
   * - DR04
     - A block spilled twice on two IDs completes out of order and a later
       fill returns the older data. A staging buffer that outlives its ray
       hands data to the slot's next tenant
     - Serious
     - One AXI ID for all writes of a slot, a fill waits until the slot has no
       spill outstanding, staging freed once its data is sent, a slot freed
       only after its spill responses
     - ``make test-stack`` (depth oscillating around eight, slot reused
       after an outstanding spill, fills waiting for delayed and reordered
       write responses, with the real AXI master) and the message protocol
       model (``make model``)
   * - DR05
     - A stale resume for an aborted parked ray matches a new ray with the
       same tag that parked in the same slot
     - Serious
     - The handle carries an 8-bit park sequence that advances at every
       admission and park, and a resume must match handle, context and tag
     - ``make test-top-resume`` (stale and duplicated resumes after a reset
       and after a second park)
   * - DR06
     - A whole leaf issued as one run is cut by a mid-leaf miss or park, loses
       an opaque winner found earlier in the leaf, and stretches the leaf wait
     - Serious
     - One triangle per leaf pick at cost one, HIT written for every opaque
       winner, the ray holds its leaf position
     - ``make test-commit`` (several winners in one leaf, park and resume
       decisions). Not yet run: a mid-leaf line miss under a one-way mask and
       eight-triangle leaves under saturation at the top level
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
     - ``make test-sched`` reports the largest wait (270 cycles at
       ``ESC_AGE`` 256). On commit be7cd23 ``make measure-wait`` keeps
       every scheduler list and path within 511 cycles, and with weights 15,
       15, 15 and 1 it misses only on commit's divide list (877 cycles, a
       known issue). ``make formal`` proves the scheduler wait with its side
       paths by k-induction, without a depth bound, at 4 of 16 contexts,
       queues of two rays and an escalation age of 4
   * - DR09
     - MSHRs held for replay after their transaction completes let three
       aggressors hold 48 MSHRs' worth, and spill buffers held until the write
       response let one context take them all
     - Serious
     - The cap counts held MSHRs and outstanding transactions, caps sum to at
       most 32, and each context has its own spill staging
     - ``make test-regs`` refuses a cap sum over 32, ``make test-cache``
       counts held MSHRs and transactions separately
       (model-separate-counts, cap-miss-wait). Not yet run: the isolation
       test with aggressors at their caps
   * - DR10
     - Commit's running best is a one-cycle loop of two 24x24 products, a
       compare and a select
     - Serious
     - One triangle per ray in flight, so commit is a pipeline with no loop
     - ``make synth UNIT=jrt_hit_commit`` on commit be7cd23, after the
       changes of commits e2a9fb7 and f897705, gives +748.0 ps of worst
       setup slack to a flip-flop at 3.0 ns. ``make synth`` of commit
       95cd663, before those changes, gave commit +184.0 ps in the whole
       design, and the whole design has not been run since
   * - DR11
     - At 8.5 divides per ray the divider caps box issue below the target,
       and setup in arrival order ignores the weights
     - Serious
     - Shear constants by multiplication with the reciprocal, three divides
       per ray at setup, and setup lists served by DWRR
     - ``make test-div`` measures one divide per cycle since the engines
       run one and a half steps per cycle, ``make test-setup`` 0.333 rays per
       cycle from setup alone, ``make measure-throughput`` prints divides per
       ray and divider utilization, and ``make measure-fairness`` runs
       weights 1, 2, 3 and 6 with equal slot quotas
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
     - The reference model gives the allowed set, and ``make test-top-errors``
       checks membership. The short run in CI makes no spill write in the
       context that has the write error, so the spill error is exercised only
       by ``make test-stack``
   * - DR14
     - There is nowhere to keep a parked candidate
     - Minor
     - The CAND array
     - ``make test-commit`` (park, accept, later opaque winners) and ``make
       test-top-resume``
   * - DR15
     - The tag copies would need several writes per cycle
     - Minor
     - Line state in flops, one allocation per cycle, both tag copies written
       together
     - ``make test-cache`` (dr01-one-line, dr01-one-way)
   * - DR16
     - A warm cache cannot hold the 350 KiB throughput scene
     - Minor
     - The budget counts streaming misses and the throughput test reports the
       miss rate
     - ``make measure-throughput`` reports the miss rate, 0.0034 on the
       4,096-triangle closed mesh at commits 72597e5 and be7cd23
   * - DR17
     - A victim's miss may queue behind aggressor read beats
     - Minor
     - None. The victim's warm working set rarely misses, the isolation test
       measures it, and a per-context read rate limit is the remedy if the
       target is missed
     - ``make measure-isolation`` at commit be7cd23, where the victim kept
       96.3% to 99.2% of its solo rate in the judged cases, and 100.1% with
       weight 1 and eight rays open against aggressors that miss on 0.54 of
       their lookups. ``make test-top-isolation`` checks in CI that a warmed victim
       reads no memory while the aggressors run
   * - DR18
     - Escalation does not fit the one-cycle pick
     - Minor
     - The oldest head is found a cycle ahead, excluding the context picked in
       the cycle before
     - ``make synth UNIT=jrt_sched`` (+105.9 ps of worst setup slack to a
       flip-flop on commit 2446076). The scheduler unit test checks the
       escalation in the pick
       cycle (``make test-sched``)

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
     - ``make test-cache`` (all-ids-interleaved, random cases), the harness's
       AXI memory model interleaves beats in every top-level test, and the
       message protocol model (``make model``)
   * - SR2
     - A context at its cap fills the shared spill staging with writes it
       cannot send, its chained rays cannot reissue, and box traversal stops
       for every context
     - Serious
     - Held MSHRs and outstanding transactions are counted separately against
       the cap, and each context has its own staging block that holds back
       only its own box issue
     - ``make test-stack`` (staging reservation, caps) and the message
       protocol model (``make model``, combined-count and staging cases). A
       deep ray waits in its context's deep list until it can reserve a
       block, so it never takes a box issue slot without one. A reissued
       chained ray that is deep and finds no block looks up once more before
       it joins its deep list, which is listed in the known issues
   * - SR3
     - A ray crossing a shared edge just inside L is given to R by the FP32
       tie-break, and R's box is culled because the slab test widens only for
       the error of the reciprocal, so the ray leaks through a closed mesh
     - Serious
     - The box test widens every child by a power of two of at least 2^-16 of
       the node's coordinate distance from the origin, which covers the
       triangle test's error
     - ``make test-box`` checks in exact arithmetic that no entered box is
       culled, ``make test-tri`` that closed-mesh edges and vertices are hit
       once, and ``make test-top-watertight`` the same through the whole
       block
   * - SR4
     - A line allocated behind a context reset sweep survives, and the next
       tenant chains on a freed MSHR or reads the old tenant's node
     - Serious
     - The sweep starts only when the context holds no slot, MSHR or
       outstanding transaction, and the context is disabled when the sweep
       ends
     - ``make test-cache`` (context-reset-under-traffic, reset-while-waiting,
       reset-discards-fill) and the message protocol model (``make model``)
   * - SR5
     - With equal slot quotas and weights 1 and 3, list waits pass the
       escalation age and the split follows occupancy, about 50/50
     - Serious
     - Admission also limits each context to its weight's share of the slots,
       and each scheduler's escalation age resets to a value that keeps its
       list rows of the wait budget at 511 cycles (ESC_AGE_SETUP 256,
       ESC_AGE_BOX 271, ESC_AGE_LEAF 280). The deep rows add staging pauses
       to the box row and pass 511
     - ``make test-intake`` (weight-share admission), ``make test-sched`` and
       ``make measure-fairness`` (largest deviation 0.06% of the share with
       weights 1, 2, 3 and 6 on commit be7cd23)
   * - SR6
     - Aggressor rays that cannot get an MSHR reissue and fail in a loop and
       take the victim's issue slots
     - Serious
     - A ray whose miss cannot be accepted waits on its context's miss-wait
       list until a resource of its context is released
     - ``make test-cache`` (cap-miss-wait: a capped context waits while
       another keeps hitting) and ``make measure-isolation``

Review after the first integration
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV01
     - Contexts A (weight 15) and B (weight 1) share every port, and each
       core sends a refused ray again at once. B's refusals take the one
       decision per cycle, so A is admitted only between them, admissions
       run 1:1 and the box shares come out near 50/50 instead of 94/6
     - Serious
     - Every port refuses its own head ray in every cycle, on its own result
       lane, and only heads that pass every limit compete for the one
       admission per cycle, picked in rotation over contexts. The admission
       repeats the check on the exact counts, and a ray that loses a race for
       the last slot stays at its head and goes first next time
     - ``make test-intake`` (refusals on three lanes in one cycle with an
       admission, the race for the last slot, rotation over contexts) and
       ``make test-result`` (all four lanes in every cycle), and ``make
       measure-fairness`` with weights 1 and 15 sharing every port on
       saturated cores (largest deviation 0.00% of the share on commit
       be7cd23)
   * - RV02
     - With hitting rays the divider gave setup about 0.11 rays per cycle.
       Fifteen contexts of weights 1 to 15 held 44 rays in their setup lists,
       which drain in about 400 cycles, so every pick was an escalation and
       weight 1 got about 2.3% of box issues against 0.83%. One-step rays
       waited up to 1,247 cycles in their lists
     - Serious
     - A ready ray is one whose next step needs only a pipeline. Admission
       paces each context at its weighted share of the setup issues achieved
       (a credit refilled by every setup issue in proportion to weight),
       limits its setup list to ``16 w / W`` rays and its slots to ``224 w /
       W``, and clamps a minimum quota to that limit. Chained reissues take
       turns with the schedulers. The divider runs one and a half steps per
       cycle, so setup gets about 0.17 rays per cycle. The wait budget table
       of the specification sums drain, escalation age, rays put ahead and
       pauses per list
     - ``jrt_wait_chk`` asserts 511 cycles in every top-level test,
       ``make test-intake`` (every boundary, credit refill, no stall, the
       clamp), ``make test-sched`` (shares at ESC_AGE 256) and ``make
       measure-wait`` (met with weights 1 to 15, and missed with weights 15,
       15, 15 and 1 on commit's divide list alone, see the known issues)
   * - RV03
     - A deep ray holds its context's only staging block from pick to push,
       about 23 cycles, so a context issues at most one deep ray per 23
       cycles, and holding the context back stalls its shallow rays. A
       weight-15 context with two thirds of its steps deep gets about 6.5% of
       box issues
     - Serious
     - A pool of 40 staging blocks in which a context may reserve while
       ``held * W <= 24 * w`` (at most ``floor(24 w / W) + 1`` blocks,
       summing to at most 40), a deep list per context that the box
       scheduler serves with the box list only while the context may
       reserve, the older head first, and one cap unit kept for a staged
       spill
     - ``make test-stack`` (staging reservation, pool shares, staged spill
       keeps a cap unit, saturated deep lists: shares 93.8% and 6.2% for
       weights 15 and 1, shallow rays pass a blocked deep head with a longest
       wait of 25 cycles), ``make test-top-deepshare`` (weights 15 and 1 on
       deep chains under saturation) and ``make test-top``
   * - RV04
     - Context A has a cap of 1, one read out and a staged spill. Software
       writes AXICAP = 0 and then RESET. The staged write is never offered,
       the slot is never freed and no ray is aborted, so the reset never
       completes. A tracker taken before the cap drops is kept, and eight
       such contexts hold all eight trackers
     - Serious
     - A context in RESETTING or ERROR drops its staged blocks (the rays end
       ABORTED) and its deep heads are offered for abort whatever their room.
       A fill tracker is taken only when the AXI master accepts the read. A
       landing fill that a push meets in its first cycle asks box issue for an
       empty pick, so it lands within 26 cycles
     - ``make test-stack`` (reset at a cap of zero, fill trackers at a cap of
       zero, fill landing under pushes, stopped context and held cycles) and
       ``make test-top-capreset`` (the sequence through the ports, with
       another context's fills completing). A resetting context's node reads
       not yet sent are dropped, so its MSHRs close at a cap of zero
   * - RV05
     - Each MSHR release handed a context's whole miss-wait list back to the
       schedulers. Under saturation 82% of leaf lookups ended on a miss-wait
       list, and rays took 31 box and 65 leaf issues each against the
       model's 6.1 and 5.6
     - Serious
     - A release wakes one waiter per freed resource (its MSHR, a unit of its
       context's cap, and its way for one context in turn), oldest first
       within a context, against promises that woken rays hold until their
       next lookup. A waiter whose line has gone pending is moved onto that
       MSHR's chain instead of being replayed
     - ``make test-cache`` (rv05-wake-per-release, and the bound on woken
       rays that wait again in every case) and ``make measure-throughput``
       (6.70 box and 5.89 leaf issues per finished ray on the sphere against
       the model's 6.66 and 5.75, on commit be7cd23)

Review after the second integration
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV06
     - Every hit parks, leaves hold four triangles and one in four wins. That
       makes 0.25 new any-hit jobs per cycle against about 0.17 that commit's
       half of the divider serves, so the 32 job entries fill within a few
       hundred cycles and the next winner has nowhere to put its job.
       Reserving an entry per issued triangle paces leaf issue at the divider
       instead
     - Serious
     - The decision writes HIT or CAND at once and puts the slot on the
       commit divide list, a first-in first-out list through a link array of
       256 x 8 bits with the job kind per slot. Finishing rays join the same
       list. An entry is taken only when the head starts its job and reads
       its numerators from HIT or CAND, and a culling refresh needs no entry.
       Commit takes a decision in every cycle. A resumed ray waits in the leaf
       lists and is decided in the slot of its own leaf issue
     - ``make test-commit`` (every triangle wins and parks with leaf issue in
       every cycle that has a free ray: 10,216 of 10,216 parked, list up to 242
       slots, no triangle refused), ``make test-top-resume`` and ``make
       test-top``, with ``jrt_hit_commit_chk`` asserting the list order.
       Commit has no ready on its triangle input, so it takes a decision in
       every cycle by construction. ``make measure-parked`` and ``make
       test-top-parked`` (non-opaque rays on leaves of four triangles with
       every candidate ignored, on saturated cores, with the leaf issue rate
       and the finish and any-hit waits of the commit checker printed) and
       ``make test-top-resume-wait``. The commit divide list holds a finishing
       ray for up to 877 cycles in ``make measure-wait`` on commits 8a948b1,
       1730c71 and be7cd23, inside the commit row but past 511, and ``make
       test-commit-bounds``, which asserts 511 cycles for the list, is known
       failing
   * - RV07
     - Weights 1 and 15 with staging shares of 2 and 23 blocks. Staged writes
       rotate over blocks, so context 0's two blocks wait behind up to 24
       others and its deep rays issue about once per 36 to 60 cycles against
       a share of one per 16 to 20. Exempting a context's own staged spills
       from the wait hides the loss
     - Serious
     - Staged writes leave by weighted rotation over contexts, a reserved
       block counts as a pause, and no path other than memory waits is
       exempted. Held to its weighted turn, a context whose staged blocks
       wait for its cap kept one block to reserve, so its deep rays issued
       one per 24 counted cycles. The pool's idle blocks are therefore lent
       to a context at its limit with staged blocks, and the deep rows state
       a staging pause of at most 26 cycles per wait
     - ``make test-stack-write-order`` (20 blocks of weight 15 staged ahead
       of 2 of weight 1 behind a stalled write channel, at most 15 writes
       ahead of each weight-1 block), ``make test-stack`` (loans with the
       other contexts' limits kept), and ``make test-top-deepshare``
       (weights 15 and 1 on deep chains under saturation, with the wait
       checker asserting, the deep issue rate of each context from SPILLS
       and from the deep lists, and the staged-write waits per context
       printed)
   * - RV08
     - Context 0 (weight 1) and context 1 (weight 15), context 1 holding 210
       slots. A drain of context 1 or a decrease of its weight to 1 drops W,
       context 0's limit rises and it takes the 46 free slots, while context
       1 keeps weight 15 in the box scheduler, so context 0's 60 box rays
       drain at 1/16 and the last waits over 537 cycles
     - Serious
     - A draining or resetting context stays in W until it holds no slot, a
       lowered weight reaches the slot limit only as held slots fall, and
       admission stops at 224 slots held in all
     - ``make test-top-drainweight`` (this sequence on saturated cores with
       the wait checker asserting, IN_FLIGHT of both contexts read every 16
       cycles). It failed before the fix and passes now
   * - RV09
     - Every ray enters two instances. With two world entries per object
       entry, object-space setup gets about one turn in three while
       admission lets in twice what the object path can serve, so the hold
       queue grows and a held record waits thousands of cycles
     - Serious
     - Object-space setups go ahead of world setups, admission follows the
       world setups achieved, and a ray counts against its context's setup
       limit from its instance record to its object setup
     - ``make measure-instances`` and ``make test-top-instances`` (a scene of
       two overlapping instances of one soup, every ray drawn until the model
       enters both, weights 1 and 15 on saturated cores, with the object-space,
       setup, leaf and held-record waits printed). On commit be7cd23 every
       path stays within 511 cycles, and held records wait at most 299
       cycles against their row of 418
   * - RV10
     - With sixteen contexts the weight-1 context's second box ray waits 270
       cycles at its share, so escalation stays away only at an age of at
       least 271, while 229 rays put ahead and 26 cycles of landing gaps leave
       at most 256. With weights 15, 15, 15 and 1 the weight-1 setup drain
       also passes the age
     - Serious
     - Each scheduler has its own escalation age, and the budget table
       states where escalation fires in normal operation
     - ``make measure-wait`` (weights 15, 15, 15 and 1, weights 1 to 15, and
       sixteen contexts at 1 to 15 and 15 on saturated cores, with the
       largest wait per path and ESCALATIONS per context printed). On
       commit be7cd23 every scheduler list and path stays within 511 cycles
       in all three, and ESCALATIONS stays at zero over the measured cycles.
       Over the whole run the box scheduler escalated six times for context
       3 with weights 15, 15, 15 and 1, which the wait checker reports per
       pipeline, because the ports do not show it. That case still misses on
       commit's divide list (see RV06)

Review after the third integration
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV11
     - Sixteen contexts at 1 to 15 and 15: the shares sum to 32 of the 40
       staging blocks and a floor of one loan per context promises 16 of the
       8 idle ones. Eight contexts with slow writes hold all 8, and a
       weight-15 context whose blocks are staged is refused for want of an
       idle block
     - Serious
     - Loans are an exact weighted partition of the idle blocks, remainders
       to the largest fractions and no floor (``jrt_stage_limits``). The
       loan check that granted a block for a cycle and took it back is gone,
       because each context now reserves against its own limit. Only fully
       staged holdings at the limit wait on memory, and the 26-cycle staging
       pause of the deep rows stays
     - ``make test-top-capzero-deep`` (one context at a cap of zero holding
       staged blocks beside a deep-spilling context, wait checker on): no
       staging pause or wait past its bound, with box and deep waits up
       to 246 cycles, fills landing within 9 cycles of their last beat and
       no landing gap.
       ``make
       test-top-sweep`` with ``capzero`` and ``deepreset`` on seeds 101 to 111
       passes on every seed (largest waits 45 to 58 and 98 to 163 cycles).
       ``make test-top-deep-pause`` passes
   * - RV12
     - A weight-1 context's only finishing ray waits behind 210 jobs of a
       weight-15 context on commit's divide list (1,260 cycles), and every
       hit parked gives 111 jobs (666 cycles)
     - Serious
     - The list stays in the bound. A context's rays on it count against its
       setup limit, so a divider-bound scene's backlog waits in the cores'
       queues. HIT has a second read copy for the finish lane and CAND one
       for any-hit jobs. Only the burst of rays already traversing that
       finish together is listed as a miss by capacity
     - The wait checker asserts the list against 511 cycles in every test and
       counts it in every measurement, the throughput scene included.
       On commit 5444702 the list waits at most 204 cycles in ``make
       measure-wait`` (877 before), 110 on the sphere and 79 on the grid
       in ``make measure-throughput`` (1,820 and 1,458 before, not judged
       then), 3 in ``make measure-parked`` and 1 in ``make
       measure-instances``. ``make test-top-result-stall`` holds one
       result port for
       5,000 cycles and passes. ``make test-commit-bounds`` keeps its row and
       its known-failing line
   * - RV13
     - Weights 15 (A) and 1 (B), A's writes are slow and it holds 37 staged
       blocks. Context C at 15 is enabled, its share is 12 and it holds none,
       and the pool is full
     - Serious
     - The staging shares follow admission's effective weights. A new share
       grows only from free blocks, a lowered weight stays in the sum until
       the excess has left, and that transient is a wait on memory that the
       specification states. A cap lowered to zero keeps its staged blocks
       until the cap is raised or the context is reset
     - ``make test-top-enable-share`` (this sequence with the wait checker
       on): no staging pause or wait past its bound, every staging and
       wait bound holds, fills land within 12 cycles of their last beat
       and no landing gap is taken
   * - RV14
     - A unit whose clock tree is 120 ps at the fast corner feeds one whose
       tree is 350 ps and fails hold by about 200 ps, which no unit run sees
     - Serious
     - One insertion delay target for every unit (250 ps at WC, 125 ps at
       BC, ``syn/config.mk``), port delays from partner clocks that carry it
       as their latency, and an uncertainty between units (50 ps setup,
       25 ps hold). ``doc/arch/layout.rst`` gives the figures
     - ``make pnr-report`` prints each layout's insertion delay at both
       corners against the target and fails a longer tree. The routed
       ``jrt_div_pool`` reaches its clock pins in 210 to 246 ps at WC
       against 250 ps and in 118 to 142 ps at BC against 125 ps, so it
       misses the fast-corner target (see the README)
   * - RV15
     - A shader that guesses the next park sequence matches a resume while
       the slot's any-hit job is still on commit's divide list, and a second
       park relinks the slot and cuts the list
     - Moderate
     - A resume is matched only after the slot's ANYHIT record has left
       commit, as before. The bound checker asserts that a slot is on the
       list at most once (``slot_on_list_once``)
     - ``make test-top-guessed-resume``: every guessed resume is dropped
       (RESUME_DROPS matches the count of guesses), every result matches the
       model and the list keeps every other context's jobs

Review of the fitted slot limits and the box escalation age
-----------------------------------------------------------

The share rule over ``225 - N`` slots and the box escalation age of 271
were reviewed in the same way, from the requirements and the specification
alone.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV16
     - With ``ESC_AGE_BOX`` at 271 the sixteen-context deep row sums to
       271 + 223 + 16 + 26 = 536, where 240 gave 505, and the box rows keep
       one cycle of margin (510), which 18 landing gaps in one wait or two
       RETRY repeats of an older ray would pass
     - Serious
     - None in this release. An age of 246 or less keeps the deep row within
       511, but the weight-1 context's two rays then escalate more often
       than its share allows, which the debt limit cannot charge. Every deep
       row is listed as a miss of the specification's own rows, and the
       landing gaps and RETRY repeats are listed as known issues
     - ``make measure-fairness-sixteen`` passes at 271 (2.68% at worst on
       24 seeds). A copy with the age at 246 gave 6.65% on seed 1214 and
       3.92% to 3.99% on three of five other seeds, with 72 to 75 of the
       weight-1 context's 76 to 79 box issues per window escalated. At 271
       the long form of ``enable-share`` gives deep waits of 285 and 383
       cycles on seeds 101 and 103 (``make test-top-sweep``)
   * - RV17
     - The statement that no box row escalates in normal operation is false:
       a landing gap, a round lengthened by banked credit or a fill handing
       back more than 136 chained rays stretches the 270-cycle wait past 271
     - Moderate
     - The specification lists the cases in which the box rows escalate in
       normal operation, and no test expects zero box escalations
     - ``make measure-fairness`` prints escalations per context, 0 to 25
       for the weight-1 context over a run of the sixteen-context case
   * - RV18
     - A context alone at weight 1 with a minimum of 224 keeps ``L(c)`` at
       224 for up to 130 cycles after a second context is enabled, so its
       reservation refuses every ray of the new context. A raised weight is
       used against the ``W`` of the cycle before, so a context can reach one
       slot over its new limit and a context below its own limit is refused
       until a slot is released
     - Minor
     - The specification qualifies the fit of the limits by the 130-cycle
       lag of ``L(c)`` and the one-cycle lag of ``W``. Neither case touches
       the 224-slot total that the wait budget rests on
     - Not yet run. No test enables a context beside one whose minimum
       covers all 224 slots
   * - RV19
     - The sixteen-context leaf and resume rows count 229 older rays where
       the definition of the table gives 223
     - Minor
     - Not traced in this review. The rows hold with either figure (509 and
       503)
     - Not yet run

Faults found in top-level runs
------------------------------

These two faults were found by top-level tests written from the
specification, not by a review. The rows follow the same form.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV20
     - Sixteen contexts at 1 to 15 and 15 with deep chains and reads 300 to
       500 cycles late. The box reissue queue is never empty, a reissued ray
       is at box issue every other cycle, and a context with room for one
       staging block is offered only in the cycles between, which are all
       the reissue queue's turns. Its picks are never taken, and the
       scheduler drops it from the escalation candidate in each cycle it is
       offered, so deep heads wait up to 712 cycles
     - Serious
     - A reissued ray reserves only for a context with no deep ray waiting,
       so it never takes the block of a head offered beside it, and the deep
       lists no longer keep heads out while a reissued ray is at box issue.
       A head with room for one block is offered in every cycle, and a pick
       refused on the reissue path's turn is made again on the scheduler's
       turn, so it loses at most one cycle in two at every age
       (``deep_reissue_pause_1``)
     - ``make test-top-deep-room-wait`` (seed 3) stops on
       ``deep_reissue_pause_1`` on the RTL before the fix (runs of 14 to 22
       lost cycles on seeds 1 to 4) and passes on 1f3ace3 with runs of 1
       and waits of at most 342 cycles
   * - RV21
     - The deep rows counted the staging windows of the weight-1 context
       only. A context with more slots per staging block counts more: with
       sixteen contexts the weight-5 context holds 8 slots and one block,
       so a deep ray can count 7 reservation windows (170 cycles)
     - Serious
     - None in the design. The rows take the context with the most windows
       and sum to 656, 656 and 680, and no escalation age brings them within
       511. They are listed as misses
     - ``make test-top-deep-room-one`` (stated bounds on) holds 117 to 124
       staging pause cycles in one deep wait on seeds 1 to 10, known failing
