Jonkoping-RTU verification
==========================

The block is checked against one transaction-level reference model, written
in C++ from the specification alone, which predicts every result bit for bit.
Two independent checks back the model: softfloatpy checks every divide it
performs, and a NumPy float64 brute-force intersector checks its closest hits
within the specification's tolerance. The hardest units (FP primitives,
divider, box and triangle pipes, commit, cache, stack) also have testbenches
of their own, whose expected values come from softfloatpy, exact rational or
GMP arithmetic, or the model's kernels. Expected values never come from the
RTL.

Plan
----

.. list-table::
   :header-rows: 1

   * - Check
     - Where
     - What it covers
   * - Reference model
     - ``dv/model/``
     - Every result of every top-level test, bit for bit
   * - Scene generator
     - ``dv/scene/``
     - Scenes and their BVHs in the block's format
   * - Unit testbenches
     - ``dv/unit/``
     - The hardest units alone
   * - Top-level testbench
     - ``dv/tb/``
     - The block through its ports, with an AXI memory of random latency, backpressure and errors
   * - Bound checkers
     - ``rtl/sva/``
     - Handshakes, FIFOs, invariants and stated bounds of each unit
   * - Slot owner checker
     - ``jrt_top_chk``
     - Every held slot in one place, and the cover points
   * - Wait checker
     - ``jrt_wait_chk``
     - The 511-cycle wait and the top-level budget rows
   * - Formal
     - ``dv/formal/``
     - Slot ownership, MSHR merging and the scheduler wait
   * - Coverage
     - ``make coverage``
     - Lines, branches and cover points
   * - Deliberate test bugs
     - ``dv/mutants.tsv``
     - One-line faults in every RTL file
   * - Reset check
     - ``make xreset``, ``make gate``
     - Known outputs after reset from unknown state, on the RTL and on the synthesized netlist
   * - Sweeps and measurements
     - ``make test-top-sweep``, ``make measure-*``
     - Long tests on 30 seeds, and the requirements' targets (outside CI)
   * - Protocol models
     - ``make model``
     - Node cache and stack protocols (outside CI)

Every test runs on fixed seeds with random initial state and assertions on,
prints ``<name>: N passed, M failed`` and, on a failure, its seed and the
failing case. Every test target takes ``SEED=<n>`` for a run on another seed.
``make test`` runs all of them, several at a time.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-fp``
     - FP primitives and ``jrt_box_mul`` against softfloatpy, special classes crossed pairwise and 100,000 random pairs per mode
   * - ``test-div``
     - The divider pool against softfloatpy, 200,000 random pairs and every special class, throughput, latency and fairness between requesters
   * - ``test-setup``, ``test-inst``
     - Setup and the instance transform against the model's kernels
   * - ``test-setup-ctrl``
     - The setup order alone, at escalation ages 4, 12, 40 and 100
   * - ``test-box``
     - The box pipe against exact GMP arithmetic (no entered box culled) and bit for bit against the model
   * - ``test-tri``
     - Closed meshes hit exactly once at shared edges and vertices, culling, opacity, and bit for bit against the model
   * - ``test-commit``
     - Exact compares, ties, tmin and tmax, culling refresh, finish, park, resume and the divide list
   * - ``test-commit-bounds``
     - The same run with the divide list wait asserted against 511 cycles (known failing)
   * - ``test-leaf-pick``
     - Turns of leaf issue between the scheduler, fill reissues and held records
   * - ``test-sched-paths``
     - Box issue's turns and path escalation at one and three paths against a model of the wait order
   * - ``test-pick``
     - Commit's result round robin on 200,000 random request patterns
   * - ``test-finish``
     - Commit's results and the end queue taking turns, one to six rays ending at once
   * - ``test-intake``, ``test-regs``, ``test-result``
     - Admission at every quota boundary, every register and refused write through the C register header, result formatting and per-port backpressure
   * - ``test-raybuf``
     - The ray buffer's field groups against a model, every lane busy, writers colliding and a reset in mid-traffic
   * - ``test-macros``
     - Every array of the storage table in ``doc/architecture.rst`` on the macros the table gives
   * - ``test-sched``
     - Deficit round robin shares, escalation, charges and the wait bound
   * - ``test-stack``
     - Spill and fill through the real AXI master against an unbounded model, and staging loans
   * - ``test-stack-write-order``
     - A weight-1 block leaves after at most 15 writes of a weight-15 context
   * - ``test-cache``
     - The node cache and AXI master, the review cases, every protocol model counterexample, and fills beside node misses and spill writes offered in every cycle
   * - ``test-cache-victim-bypass``
     - No lookup decided one to 45 cycles after a miss took the way of its line hits it
   * - ``test-model``
     - The model against softfloatpy and brute force
   * - ``test-axi-model``
     - The testbench's AXI memory model alone

Top-level tests
---------------

The top-level tests are described with the testbench below. ``test-top`` runs
the short form of every one of them. ``make test`` also runs the full forms of
the stack, stack-brief, capreset, deepshare, instmask, outstanding and
drainweight tests, the share, saturated and isolation checks of the
measurements, short runs of ``measure-parked`` and ``measure-instances``
(``test-top-parked``, ``test-top-instances``), ``test-top-bounds`` (the short suite
with the stated bounds) and tests pinned to seeds that once came close to a
bound (``test-top-resume-wait``, ``-stack-wait``, ``-drain-wait``,
``-stack-deepwait``, ``-deepshare-landing``, ``-counters-pause``, ``-deep-pause``,
``-staging-pause``, ``-admission-hang``), each described in ``dv/tb/test.mk``.

Reset checks
------------

Three checks run in Icarus Verilog, because it keeps the unknown values that
the two-state Verilator models lose.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``xreset``
     - From every flip-flop and RAM word unknown, one reset cycle. Every ready, valid and ``irq`` low during reset, and in the next cycle every valid, ready, ``irq``, ``PREADY`` and ``PSLVERR`` and every flip-flop that reaches them known. Then one ray per port through one node and one triangle: two hit with t 1.0, u 0.5 and v 0.25, two miss, every result beat known. ``xreset-data`` asks the same of the AXI payload, the result data and ``PRDATA``
   * - ``gate``
     - The ``xreset`` run on the netlist of ``make synth``, with the PDK's cell models and the RAM models of ``rtl/``, outside CI. The same reset, rays and expected results, and the same checks at the ports. The flip-flop checks are left out, because the netlist has no RTL register names
   * - ``gate-div``
     - The routed divider pool with the PDK's cell models on the directed cases and 2% of the random vectors of ``test-div``, outside CI. It runs in Icarus because Verilator 5.052 gives wrong quotients on this netlist

The flip-flop lists come from a Yosys run on the RTL
(``dv/xreset/output_flops.ys``). Register arrays that Yosys keeps as memories
are not in them, so an array read straight to an output port is checked only
at the port. The top-level testbench checks every ready, valid and ``irq`` from
the first cycle of every reset, on Verilator's random two-state values.


``make ci`` runs ``lint``, ``elab``, ``xreset`` and ``formal`` in parallel
first (``JOBS`` at a time, with each target's output kept together), so the
single-threaded Icarus run and the proofs share the cores with the many
small lint and elab jobs. ``coverage-gate`` follows, and then ``mutants``,
which takes its clean runs from the coverage run.

Coverage
--------

``make coverage`` runs ``make test``, with the same tests and seeds and every
checker asserting, on models built with Verilator's line, branch and user
coverage, and fails on a failing test before it judges the figures. CI runs
the suite this way only, once. The coverage models compile their evaluation
code at ``-O1`` and their run-once code at ``-O0`` (``scripts/verilator-coverage``),
and ``scripts/coverage.py`` sums every point over all runs and instances from
the data files, because Verilator 5.052 returns 0 from ``get_coverage()``.

Lines are Verilator's statement blocks and branches are the arms of every
``if``, ``case`` and ``?:``, both counted in ``rtl/*.v`` only. Each must reach 90%.
Points that no test can reach are listed in ``dv/coverage/exclusions.txt``, one
file and line (or a module) per row with its reason, and a row that matches
nothing fails the target. Uncovered points are written to
``build/coverage/missed.txt``.

The test plan's cover points are cover properties in ``jrt_top_chk``, bound to
the top level. Every cover property seen in any model must be hit, and every
name in ``dv/coverage/cover_points.txt`` must be present, so a point that is
renamed or dropped also fails the target. ``coverage-gate`` passes a miss only
while ``coverage`` is listed in ``dv/known_failing.txt``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
   * - ``cover_status_<status>``
     - A result of that status leaves a result port (all ten statuses)
   * - ``cover_node_<type>_child``
     - A node with a child of that type (empty, internal, leaf, instance) enters the box pipe
   * - ``cover_triangle_record``, ``cover_instance_record``
     - A triangle enters the triangle pipe, an instance record is transformed
   * - ``cover_axis_parallel_ray``
     - A request with one or two zero direction components is accepted
   * - ``cover_origin_on_box_face``
     - A child passes the box test while the origin lies on its face, judged exactly from the decoded planes at the pipe's input
   * - ``cover_zero_entry_distance``
     - A passing child leaves the box pipe with an entry distance of zero
   * - ``cover_origin_on_triangle_edge``
     - The triangle pipe gives a candidate at t = 0 with U or V zero
   * - ``cover_spill_at_eight_fill_pending``
     - A push spills a full eight-entry ring while a ray waits for a fill
   * - ``cover_slverr_mid_traversal``
     - A read returns SLVERR while rays wait in the box lists
   * - ``cover_drain_with_parked``
     - A context is draining while one of its rays is parked for any-hit

Cover properties of the other checkers (slow landings, pauses, sweeps)
count toward the same rule.

Stated bounds
-------------

The cycle bounds of the specification are asserted in the bound checkers,
so every test whose model holds the unit judges them. Each count starts and
ends where the specification puts it. A count "within N cycles" of a
handshake allows the event N cycles after the handshake's cycle, and one
"within N cycles" of a state counts the first cycle of that state as cycle 1.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
     - What is asserted
   * - ``setup_wait_bound``, ``box_wait_bound``, ``leaf_wait_bound``
     - ``jrt_wait_chk``
     - A ready ray of a context with nonzero weight issues within 511 cycles
   * - ``landing_within_26``, ``one_gap_per_landing``, ``landing_from_return_24``
     - ``jrt_stack_chk``
     - A landing block is in the ring by the 26th cycle of its landing and 24 cycles after it reaches the stack, with at most one empty pick per fill on its way
   * - ``push_foreseen``
     - ``jrt_stack_chk``
     - Every push lies in the banks foreseen for its ray when it entered the box pipe
   * - ``writes_in_staging_order``
     - ``jrt_spill_chk``
     - A taken spill write is the oldest staged block of its context
   * - ``fill_landing_26``, ``box_gaps_16``
     - ``jrt_wait_chk``
     - A stack fill is in the ring at most 26 cycles after its last read beat unless dropped, and a box wait holds at most 16 landing gaps
   * - ``staging_release_24``, ``staging_pause_26``
     - ``jrt_wait_chk``
     - A block reserved for a deep pick is released within 24 cycles unless the ray spilled, and a deep head kept out by reserved blocks gets one within 26
   * - ``deep_row_pause_26`` (stated bounds only)
     - ``jrt_wait_chk``
     - One deep wait holds at most 26 staging pause cycles
   * - ``escalation_debt_within_32``, ``escalation_debt_holds_at_32``, ``head_wait_bounded``
     - ``jrt_sched_chk``
     - A debt stays within 32 issues and credit within 15, and a wanted context is picked within ``ESC_AGE`` + 2 x 16 cycles in which the pick can be taken
   * - ``park_sequence_step``
     - ``jrt_wait_chk``
     - An ANYHIT record's sequence advances by one per admission and park of its slot
   * - ``three_reciprocals_per_setup``
     - ``jrt_setup_chk``
     - One reciprocal per axis and setup
   * - ``three_quotients_per_hit``, ``no_quotient_for_miss``, ``done_never_waits``, ``list_in_order``, ``list_head_starts``
     - ``jrt_hit_commit_chk``
     - Three divides per HIT or ANYHIT and none per MISS, the done port never waits, and the divide list starts jobs in joining order whenever an entry is free
   * - ``commit_list_row_511`` (stated bounds only)
     - ``jrt_hit_commit_chk``
     - A job is taken from the divide list within 511 cycles
   * - ``sweep_64``
     - ``jrt_wait_chk``
     - Sweeps run one at a time, each done 64 cycles after it started
   * - ``setup_row_508``, ``object_queue_row_243``
     - ``jrt_wait_chk``
     - A world ray waits at most ``ESC_AGE_SETUP`` + 28 x 9 cycles (508 at reset), an object-space ray at most 243 in its queue
   * - ``total_below_224``
     - ``jrt_intake_chk``
     - An admission leaves at least 32 slots free
   * - ``limits_fit_total``
     - ``jrt_intake_chk``
     - Once the weights, ``W`` and ``S`` have been steady for 130 cycles, the weighted limits of the contexts in ``W`` add up to at most 224
   * - ``box_reissue_pause_1``, ``deep_reissue_pause_1``, ``leaf_turn_pause_2``
     - ``jrt_wait_chk``
     - A round-robin box pick waits at most one cycle for a reissue and a leaf pick two for the other paths' turns, an escalated box pick never waits, and a deep head never loses two cycles in a row to reissues
   * - ``escalation_takes_oldest``, ``turn_within_two``
     - ``jrt_leaf_pick_chk``
     - An escalated leaf issue is the oldest head of the three paths, and otherwise every offering path is served within two other turns
   * - ``hold_row_418``, ``instance_step_pause_276``
     - ``jrt_wait_chk``
     - A held instance record waits at most ``ESC_AGE_LEAF`` + 23 x 6 cycles (418 at reset), and the instance queue stays full at most 276 cycles while a record is held
   * - ``leaf_line_queue_pause`` (stated bounds only)
     - ``jrt_wait_chk``
     - Leaf issue stops for line queue room only while the triangle at the queue's head waits for commit
   * - ``leaf_retry_keeps_age`` (stated bounds only)
     - ``jrt_wait_chk``
     - A ray answered with RETRY issues again with the age it had at its issue

A bound that contains an escalation age uses the largest value since reset.
The properties marked stated bounds run only with ``+stated_bounds``
(``make test-top-bounds``, ``make test-top-deep-pause``, the sweep). With
``+wait_report_only`` (the ``measure-*`` targets) the checks of ``jrt_wait_chk``
are printed rather than asserted. Every model prints the largest value it saw
of every bound at the end of its run, in lines that start with
``bound-check``, ``stack-bound``, ``sched-bound`` and ``commit-list``. The sweep
raises Verilator's error limit, so a run goes on past a failed assertion and
the whole run is counted.

Some numbers have no check. The box rows of the wait budget leave 26 cycles
for landing gaps, which the specification does not bound, so only the
511-cycle total judges them. The 80 cycles of a staged write depend on the
AXI slave. Counters wrap at ``2^32``, which no test reaches. The park sequence
is checked only from each slot's first ANYHIT record, because its value after
reset is not specified.

Largest values on each target's default seed:

.. list-table::
   :header-rows: 1

   * - Bound
     - Stated
     - Largest seen
     - Failing targets
   * - Landing, from its first cycle
     - 26
     - 26 (``test-stack``)
     - none
   * - Stack fill in the ring, from its last read beat
     - 26
     - 23 (``test-top-deepshare-landing``), 16 (``test-top-deepshare``)
     - none
   * - Staging pause within one deep wait
     - 26
     - 17 (``test-top-stack-brief SEED=103``)
     - ``test-top-deep-pause`` (28)
   * - Held instance record wait
     - 418
     - 116 (``test-top-resume-wait``)
     - none
   * - Instance step pause
     - 276
     - 25 (``test-top-counters-pause``)
     - none
   * - Setup wait
     - 508
     - 260 (``test-top-drain``)
     - none
   * - Object-space queue wait
     - 243
     - 5 (``test-top-instmask``)
     - none
   * - Commit's divide list
     - 511
     - 1,120 (``test-commit-bounds``)
     - ``test-commit-bounds``

Slot owner checker
------------------

The slot owner checker in ``jrt_top_chk`` follows every held slot from its
admission to its release, and a held slot must be in exactly one place in
every cycle. A slot in two places fails ``place_owner_onehot`` and a held slot
in none fails ``slot_not_lost``, both in the cycle it happens, so the checker
needs no time limit. Every hand-off between units passes through a register
or queue that the checker follows:

- intake's setup queue, the setup lists, setup issue and ``jrt_setup``,
- the box, deep and leaf lists, the box, leaf, pop, finish, end and resume
  queues, and the two reissue queues,
- the lookups, the box pipe and writeback, the leaf line queue and the
  triangle pipe,
- the instance hold queue, instance queue, instance step and object queue,
- commit's compare, step register, divide list, jobs and refresh, and a
  resume's HIT read,
- the stack pop, the fill wait and trackers, the landed ray and the stack's
  end register,
- the node cache lists, the parked set and the result unit.

A place of one register is followed through its valid bit. Any other place
is a set of slots kept from the unit's own handshakes. A slot must enter
from outside and only a member may leave (``set_enter_exit``), and wherever the
unit keeps a count the set must hold that many slots (``set_size_match``). The
rules of the slot and MSHR proofs run here as concurrent assertions, and
the merge rule the MSHR proof assumes is checked by ``line_unique`` in
``jrt_node_cache_chk``.

The checker follows slots, not what they carry, so corrupted data is caught
only by the result checks. It does not check that a slot ever leaves a
place, which is left to the wait checker and the testbench's watchdog. The
reissue queues keep no count, so for them it checks membership only.

``make checker-faults``, outside CI, applies the two faults of
``dv/checker_faults.tsv`` to copies of the RTL, builds each at ``-O1`` and runs
its test. A row counts as killed only when the assertion it names is the
first to fail.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - First failure
   * - C1
     - ``jrt_top.v`` passes leaf replays to the box reissue queue too (``s_reissue_valid`` of ``u_box_ctrl`` becomes ``replay_valid && replay_chained``)
     - ``top-short-drain``
     - ``reissue_followed``
   * - C2
     - ``jrt_result.v`` marks a slot for release after every record it reads (``if (read_valid_reg)`` in place of ``if (read_final)`` at ``release_reg``)
     - ``top-short-resume``
     - ``release_held_slot``, at the first parked ray's release

A mistaken replay that the box reissue queue hands on at once fails
``set_enter_exit`` in the same cycle as ``reissue_followed``, and that is
reported first, so C1 runs the drain test, whose first mistaken replay waits
a cycle for its turn.

Wait checker
------------

``jrt_wait_chk`` is bound to ``jrt_top`` and follows the ready-to-issue wait of
every slot in the setup, box and leaf families, timing a reissued chained
ray to its lookup three cycles after its issue. It asserts the 511-cycle
bound and the top-level budget rows above, and counts escalated issues per
pipeline and context for the counters test. ``head_wait_bounded``
in ``jrt_sched_chk`` sees only the heads, so a head that arrives older than the
escalation age, or a new ``ESC_AGE``, starts every count again. The scheduler
proof follows the rays behind the heads and needs no such restart.


Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys. Each harness
instantiates one unit at a small size, set through the unit's parameters,
drives its inputs freely under the assumptions below and states its
properties as immediate assertions, which is the form Yosys accepts. The
same properties run as concurrent assertions in Verilator. A proof that
fails, times out or ends undecided fails the target. The slot, MSHR and
scheduler proofs are unbounded k-induction with bitwuzla, so their
properties hold in every reachable state of the harness. The leaf and setup
order proofs are bounded model checks from reset to the depth given, and
they say nothing past it.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Assumptions
   * - ``slot``
     - ``jrt_ready_lists``, 8 slots, 4 contexts, one skid source, the priority lane and the return to the front
     - A slot leaves the lists only if it is in them and only from the front of its own list, the arbiter hands on the oldest skid entry, a held slot is in one place at one position, a list is ready exactly while it holds rays
     - Only free slots are enqueued or returned, only ready lists are dequeued
   * - ``mshr``
     - ``jrt_mshr``, 4 MSHRs, 16 contexts, with the drop of unsent reads
     - One read per allocation for its own line and context, release only after the walk with no chained ray left, closed and context outputs, free and per-context held counts, a drop only of an unsent read of a resetting context in a cycle without a fill
     - Allocation takes the offered free MSHR and never the line or way of a busy MSHR of its context, rays join a chain before its walk, fills follow reads
   * - ``sched``
     - ``jrt_sched`` with ``jrt_sched_paths`` and two paths (a reissue queue and held records), 4 of 16 contexts, every list and path a queue of two rays, escalation age 4, 10-bit ages
     - Every ray issues within 16 cycles in which the pipeline is not stalled, and at most one ray issues per cycle
     - A ray joins a queue with room, one per queue and cycle. Weights and charges are free, and a stall lasts at most 31 cycles
   * - ``leaf_pick`` (bounded, depth 13)
     - ``jrt_leaf_pick`` with the leaf ``jrt_sched``, 8 slots
     - Once the oldest ray has waited two cycles past the escalation age, each issue is at most one cycle younger than it (``oldest_first``), and every ray issues within 8 cycles (``wait_bounded``)
     - As for ``sched``, with free fill reissues and held records
   * - ``setup_order`` (bounded, depth 20)
     - ``jrt_setup_ctrl`` with the setup ``jrt_sched``, 8 slots
     - Every ray issues within 12 cycles (``wait_bounded``)
     - Free world and object-space arrivals, one per source and cycle

``sched_cover.sby`` runs the scheduler harness as a cover check to 12 cycles
and fails if a point is not reached: an escalated list pick and an escalated
path issue, a head that arrives past the escalation age, and a wait of 8
unstalled cycles.

Each harness keeps a shadow of the unit and asserts invariants that tie the
unit to it, so that the induction closes (slot at length one, scheduler at
two, MSHR at three). The scheduler harness follows every ray with its age and
unstalled wait. Once a ray has waited the escalation age, every unstalled
cycle issues a ray at least as old, so the bound of 16 is the escalation age
and one cycle for each of the 12 rays the harness holds. A stall run is
limited to 31 cycles so that no 10-bit age saturates. Faulty copies of each unit
fail its harness, so the invariants do not hide those faults.

The scheduler proof covers the box pipe's order, where ``jrt_sched_paths``
sets the box reissue queue beside the scheduler's pick. The two bounded
proofs are short against their wait bounds. Their cover checks reach no
wait of 6 within the 13 cycles of the leaf proof and no wait of 10 within
the 17 cycles of the setup proof, so ``wait_bounded`` is never tested near
its bound, and ABC's PDR did not settle either harness in 20 minutes. The
leaf proof's ``oldest_first`` is what it shows: it fails at cycle 6 on a
copy without escalation and on one where held records always win. The leaf
and setup orders are also judged by ``escalation_takes_oldest``,
``turn_within_two`` and the head bounds of ``jrt_leaf_pick_chk`` and
``jrt_setup_ctrl_chk`` in every top-level test, by ``test-leaf-pick`` and by
``test-setup-ctrl``. No proof includes ``jrt_spill``.

The slot proof reads the link array through the register that holds a front
link for one cycle, as ``jrt_ready_lists`` itself does.

Deliberate test bugs
--------------------

A deliberate test bug (a mutant) is a one-line fault in a copy of the RTL.
Each row of ``dv/mutants.tsv`` gives the file and line, the old and new text,
the operator that made the fault and the test that must catch it.
``scripts/mutants.py`` copies the repository into the build folder, applies
the row there and runs the row's test on the copy. The product is never
changed.

Drawing rows
~~~~~~~~~~~~

A line is a candidate when it assigns or tests something (a net declared
with its value included) and one of the fixed operators applies to it (``==``
to ``!=``, ``&&`` to ``||``, ``+`` to ``-``, ``1'b0`` to ``1'b1``, dropping a ``!``,
swapping the arms of a select, a reduction ``|`` to ``&`` and so on).
``make mutants-draw FILES="..."`` shuffles each file's candidates with ``shuf``,
seeded with the file's name, and takes one control and one data line where
the file has both. A second ``shuf`` picks the operator. The step of a ``for``
loop is never changed, because a runaway step never elaborates.

Every RTL file with a candidate line has two rows, except ``jrt_node_cache.v``,
``jrt_hit_commit.v``, ``jrt_intake.v`` and ``jrt_regs.v`` with three, and
``jrt_box_delay.v`` and ``jrt_tri_delay.v`` with one. ``jrt_box_slab.v``,
``jrt_hit_recip.v`` and the RAM macro models have no candidate line.

Draws only add rows, and a row leaves only if its copy does not build or its
line is gone (M23, M39, M108). A moved line is found by its text, the nearest
of several equal lines taken. M150 to M152 carry the faults of M12, M21 and
M30, whose lines were reworded, and M153 and M154 those of M105 and M106,
whose lines left ``jrt_top.v`` with the counter decode for ``jrt_counters.v``. The ``ci`` column is no longer read.

The test of a row is its unit's own test. Files that only the top level
reaches (``jrt_box_ctrl``, ``jrt_sched_paths``, ``jrt_setup_ctrl``,
``jrt_leaf_ctrl``, ``jrt_leaf_pick``, ``jrt_inst_ctrl``, ``jrt_pop_ctrl``,
``jrt_finish_ctrl``, ``jrt_resume_ctrl``, ``jrt_slot_queue`` and
``jrt_top``) are tested by one short top-level test
(``top-short-random``, ``top-short-resume`` or ``top-short-instburst``),
and a row may name a closer test that was added for it (for example
``test-finish`` or ``top-short-counters``) or the shortest short top-level
test that kills it (see `Running the table in CI`_).

Outcomes
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - killed
     - The test built and then failed. A failed check, an assertion, the testbench's cycle watchdog and a simulator error all count.
   * - proved equivalent
     - Every proof of the row in ``dv/mutants/`` succeeds, which shows that the fault cannot change what the design does. The reason is in the table.
   * - survived
     - The test passed. The row needs a test case that kills it or a proof.
   * - survived (known)
     - The test passed, and the row is listed in ``dv/mutants_known.txt`` with a one-line reason, as a known issue of the release.
   * - waived
     - The table gives a reason and there is no proof. At most two rows may be waived.
   * - not decided
     - The named test failed on the unchanged design, the copy did not build, the test stopped without a failing check, the test or proof ran past its wall-clock limit, the line is gone or the proof failed.

``make mutants`` prints one line per row with its outcome and time, writes
``results.tsv`` in ``$(BUILD)/mutants`` and ends with the count of each outcome,
the number of rows, the CPU seconds of everything it ran and its wall time. A
simulator stopped at its limit is missing from the CPU seconds. It fails if a
row survives without being listed, if any row is not decided, or if more
than two rows are waived. A listed row that is now killed or proved
equivalent is printed as well, so that the list can shrink. The list stays
empty during a release, and at its end the rows that still survive after a
real effort go into it and into the README's known issues.


Running the table in CI
~~~~~~~~~~~~~~~~~~~~~~~

``make mutants`` runs in ``make ci`` and covers every row, ``MUTANT_JOBS``
rows at once (the number of cores by default, so two on the CI machine).
Most of a row's time used to go into compiling its model, so the run is
arranged to compile as little as it can without changing how any row is
judged.

* A row counts only if its test passes on the unchanged design, and a test
  that fails there leaves all its rows not decided. ``make coverage`` has
  just run every ``make test`` target, so ``make mutants`` reads the exit
  code each one left in ``$(BUILD)/coverage/logs``. A short top-level test
  (``top-short-random``) runs inside ``test-top`` with the same seed and
  form, and its own summary line there (``top-random: N passed, 0
  failed``) stands for it. A test without such a result, or with one older
  than any file of the repository, runs once on the unchanged design
  before its rows, as it did before, so ``make mutants`` on its own still
  checks every test.
* The rows are grouped by the model they build (every top-level test
  builds the same one). The first row of a group runs alone and fills the
  cache, and the others of its group start when it ends. The top-level
  group goes first, and the unit groups follow with the most rows first.
* The models are compiled through ``ccache`` (``OBJCACHE=ccache`` in
  Verilator's makefile). The cache is placed in ``$(BUILD)/mutants/ccache``
  with the build folder as its base folder, so the copies of different rows
  hit the same entries. ``.ci/run`` installs ``ccache`` and stops without it.
* ``scripts/mutants.py`` puts ``scripts/verilator-mutant`` in front of
  ``verilator`` on the path of every row. It adds ``--output-split 3000``,
  ``--output-split-cfuncs 3000`` and ``--output-groups 0`` to each build, so
  a unit model is split into small files that are not grouped. A one-line
  fault then changes one or two of them, and ``ccache`` compiles only those,
  while the rest of the model, the testbench C++ and the Verilator runtime
  come from the first row's entries. ``JRT_SPLIT`` sets the split size, and
  ``JRT_SPLIT=0`` turns the wrapper off.
* The top-level model gains little from the cache. Verilator flattens it,
  so a fault renumbers the temporaries and moves the split points (149 of
  the 315 files differed for M90), and every top-level row compiles the
  model nearly in full. It is split at 20,000 instead,
  which compiles with less header overhead.
* Every model is built at ``-O0``. The top-level model took 100 s of CPU
  time to compile at ``-O0`` against 136 s with its evaluation code at
  ``-O1``, and runs ``top-short-random`` in 20 s against 5 s. Because the
  compile outweighs the run, a top-level row names the shortest top-level
  test that kills it where one is known (see the table below).
* The proofs run one at a time beside the tests, because the M18 proof
  needs 2.5 GB.
* Once a row has its verdict, its copy of the repository and its model are
  deleted and only the logs at the top of its folder are kept, because the
  whole table would otherwise leave about 18 GB behind. ``MUTANT_KEEP=1``
  keeps them for debugging.
* The wall-clock limit of a row is 20 minutes (an hour for ``test-top``)
  or five times the clean run of its test where that ran in ``make
  mutants``, whichever is longer. It only
  stops a row that hangs, and such a row is not decided, never killed.

The short top-level tests were tried on the mutant models in the order of
their clean run times (``registers`` first, then ``spillwait``,
``resumedrop``, ``bvherror`` and so on), and the first that killed a row
became its test. Each kill below was seen in that survey.

.. list-table::
   :header-rows: 1

   * - Row
     - Earlier test
     - Test now
     - Kill
   * - M31
     - ``test-top``
     - ``top-short-registers``
     - ``leaf_data_follows_read`` in ``jrt_ray_buffer_chk`` fails
   * - M55
     - ``top-short-random``
     - ``top-short-spillwait``
     - ``slot_not_lost`` in ``jrt_top_chk`` fails
   * - M76
     - ``top-short-instburst``
     - ``top-short-bvherror``
     - ``set_size_match`` in ``jrt_top_chk`` fails
   * - M78
     - ``top-short-random``
     - ``top-short-registers``
     - ``credit_in_range`` in ``jrt_leaf_ctrl_chk`` fails
   * - M79
     - ``top-short-random``
     - ``top-short-spillwait``
     - ``leaf_look_count`` in ``jrt_top_chk`` fails
   * - M91
     - ``top-short-random``
     - ``top-short-resumedrop``
     - ``one_destination`` in ``jrt_pop_ctrl_chk`` fails
   * - M101
     - ``top-short-resume``
     - ``top-short-registers``
     - ``queued_slots_held`` in ``jrt_top_chk`` fails
   * - M104
     - ``top-short-resume``
     - ``top-short-registers``
     - ``place_owner_onehot`` in ``jrt_top_chk`` fails
   * - M105
     - ``top-short-counters``
     - ``top-short-registers``
     - The unmapped address 0x900 reads 0x2ce instead of 0
   * - M113
     - ``top-short-random``
     - ``top-short-spillwait``
     - No ray finishes while its own spill write is open
   * - M132
     - ``top-short-random``
     - ``top-short-registers``
     - ``records_with_enqueue`` in ``jrt_setup_ctrl_chk`` fails

M90 fails ``top-short-resumedrop`` as well, but that run goes on to its end
and took 145 s at ``-O0`` against 20 s for ``top-short-random`` (on loaded
cores), so M90 keeps its test. M102 stops ``top-short-resumedrop`` on the watchdog after
29 s and ``top-short-resume`` after 18 s, so it keeps its test too. M106
passes every shorter test than ``top-short-counters``, its own. The other
top-level rows are proved equivalent, waived or listed as known (M103) and
were not tried.

Results
~~~~~~~

The clean-clone run of ``.ci/run`` on commit 28f1fa9 ran all 146 rows in
``make mutants``, with two rows at once on two cores.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 129
   * - proved equivalent
     - 14 (M03, M13, M18, M68, M69, M80, M92, M94, M95, M109, M112, M125, M129, M134)
   * - survived
     - 0
   * - survived (known)
     - 1 (M103)
   * - waived
     - 2 (M75, M118)
   * - not decided
     - 0

The table took 3,479 CPU seconds and 1,804 s of wall time. Every one of the
27 tests that the rows name took its clean result from ``make coverage``,
so none ran clean again. The 115 killed unit rows took 2,009 s of job time
together, the 14 killed top-level rows 846 s (26 to 137 s each) and the 14
proofs 697 s. The longest rows were the proof of M109 (222 s), M122 on
``test-intake`` (169 s), the proof of M112 (140 s) and the top-level rows
M90, M31 and M91 (117 to 137 s), which compiled the top model nearly in
full. The whole ``.ci/run`` took 2,995 s on two cores (``taskset -c 0,1``,
with a load average of 12 to 20 from other work on the eight-core
machine). Lint, elab, xreset and formal took 5.5 minutes side by side,
coverage 14 minutes and the mutant table 30. A later clean-clone run of
commit 4088c08, with the wait-order changes, took 2,858 s on two cores, the
table 1,775 s of it. There M68's consumer proof failed on commit's new
``m_list_take_slot`` output, which the proof now leaves out (see the
equivalent mutants below), and the row proves on its own in 39 s.

The run before these changes, of commit 3a2e4af, took 6,762 CPU seconds
and 3,400 s for the table and 5,599 s for the whole ``.ci/run``. It ran
every named test clean first (``test-top`` alone 510 s), built the
top-level model at ``-O1`` for every top-level row (M90, M91, M105 and M132
took 319 to 352 s each) and ran xreset and formal one after another.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

A row whose fault cannot change the design gets its reason in the table and
a proof in ``dv/mutants/`` named after the row (``.eqy``, ``.ys`` or ``.sby``, more
parts as ``<ID>.<part>.<suffix>``), and counts only when every part succeeds.
A proof that compares an output only while its valid is high needs a second
proof at the consumer, where the output is a free input while its valid is
low. Every proof fails against a copy with a real fault.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof files
     - Compared
     - Restriction
   * - M03
     - ``M03.eqy``
     - Every output of ``jrt_div_unpack`` (no registers)
     - none
   * - M13
     - ``M13.ys``
     - Every output and register of ``jrt_setup``, counts matched through ``M13.enc``
     - none
   * - M18
     - ``M18.ys``, ``M18.consumer.ys``
     - ``jrt_stack``, ``m_pop_entry`` only while found, and ``jrt_pop_ctrl`` with the fields it writes
     - The consumer wrapper repeats the lane wiring of ``jrt_top`` by hand, and the first cycle of the one-cycle induction is argued, not run
   * - M68
     - ``M68.ys``, ``M68.consumer.ys``
     - ``jrt_hit_list``, its head only while valid, and ``jrt_hit_commit``
     - ``m_list_take_slot`` is left out of the consumer match, because it passes the head on to ``jrt_intake``, which reads it only with ``m_list_take_valid``
   * - M69
     - ``M69.sby``
     - ``jrt_hit_list`` in a miter from reset, one slot picked by the solver
     - Assumes the list's protocol: a joining slot is not on the list, two joining slots differ, at most 256 jobs
   * - M80
     - ``M80.sby``
     - ``jrt_leaf_pick`` in a miter from reset
     - The reissue queue's RAMs are replaced by a model of the read and write behaviour of ``jrt_ram_1r1w``
   * - M92
     - ``M92.ys``
     - ``jrt_ram_1r1w`` at the eleven sizes the design builds
     - A new size needs the proof again (``scripts/ram_sizes.py`` writes the sizes)
   * - M94, M95
     - ``M94.ys``, ``M95.ys``
     - ``jrt_ram_sp`` at its only size
     - A new size needs the proof again (``scripts/ram_sizes.py`` stops on one)
   * - M109
     - ``M109.ys``
     - ``jrt_intake`` but the flag and its two margins
     - none
   * - M112
     - ``M112.ys``
     - ``jrt_box_ctrl`` at the top level's sizes
     - The mutated vector reaches only ``staging_release_held`` in ``jrt_top_chk``, which then checks nothing
   * - M125
     - ``M125.ys``
     - ``jrt_sched`` with 11-bit ages and one charge lane, flip-flops cut into inputs and outputs, three combinational checks (out of reset, in reset, the cycle after reset) that together hold from the first reset when both copies start from the same state
     - ``s_ready`` is held low in the first cycle after reset, which is read from the RTL of its four instances, not proved
   * - M129
     - ``M129.ys``
     - ``jrt_sched_paths`` at one path, its only size
     - A new size needs the proof again
   * - M134
     - ``M134.ys``
     - ``jrt_setup`` at ``TAG_W`` 81
     - none

The two M18 proofs take three to five minutes and the stack proof 2.5 GB, so
the proofs run one at a time beside the tests.

Waived and surviving rows
~~~~~~~~~~~~~~~~~~~~~~~~~

Two rows are waived, as many as the requirements allow.

M118 walks the contexts of ``jrt_intake_limit`` downwards. The specification
lets a limit lag its configuration by up to 130 cycles, which ``test-intake``
checks, and fixes no order, so a test of the order would take its expected
values from the RTL.

M75 makes the leaf index of the instance entry's write 7 instead of 0. Box
writeback and the pop rewrite it before anyone reads it, but only ``jrt_top``
holds the write and its readers, which is beyond our proofs.

M103 resets the output slot of ``jrt_slot_queue`` to all ones. Its users read
it while ``m_valid`` is low as RAM read addresses whose data is unused as far
as we traced, but a consumer proof at ``jrt_top`` did not finish and no test
sees the fault. It is listed in ``dv/mutants_known.txt``.

Known-failing tests
-------------------

A new test that fails stays in the suite and is listed in
``dv/known_failing.txt`` with its reason. ``make test`` and ``make coverage`` run
and report it without failing.

.. list-table::
   :header-rows: 1

   * - Target
     - Reason
   * - ``test-commit-bounds``
     - With 200 to 250 rays parking at once the divide list wait reaches 1,120 cycles with 242 jobs against 511, because the list drains one job per 4.5 to 9 cycles
   * - ``test-top-deep-pause``
     - In the deep-reset test on seed 102, where context 0's writes take 300 to 400 cycles, slot 59 has 28 staging pause cycles at cycle 1,569 against 26

The seed sweep runs outside CI and its failures are not in the list. Its
figures are in the measurement section below.


.. include:: arch/model.rst
.. include:: arch/harness.rst
.. include:: arch/measure.rst
