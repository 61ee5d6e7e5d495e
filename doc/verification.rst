Jonkoping-RTU verification
==========================

The block is checked against one transaction-level reference model, written
in C++ from the specification alone, which predicts every result bit for bit.
Two independent checks back the model: softfloatpy checks every divide it
performs, and a NumPy float64 brute-force intersector checks its closest hits
within the specification's tolerance. The hardest units (FP primitives,
divider, box and triangle pipes, commit, cache, stack) also have testbenches
of their own, whose expected values come from softfloatpy, exact rational or
GMP arithmetic, or the model's kernels.

Every test runs on fixed seeds with random initial state and assertions on,
prints ``<name>: N passed, M failed`` and prints its seed and the failing case
on a failure. ``make test`` runs all of them, several at a time.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-fp``
     - Add, subtract, multiply, compare and min/max against softfloatpy,
       special classes crossed pairwise and 100,000 random pairs per mode,
       and the box pipe's bound multiplier (``jrt_box_mul``) against
       softfloatpy products of an eight-bit bound and a step
   * - ``test-div``
     - Divider pool against softfloatpy, 200,000 random pairs and every
       special class, throughput, latency and fairness between requesters
   * - ``test-setup``, ``test-inst``
     - Setup and the instance transform against the model's kernels
   * - ``test-setup-ctrl``
     - Setup issue (``jrt_setup_ctrl``) alone, with the ages counted by the
       testbench: object-space rays go ahead of world rays, a world ray goes
       first only once the oldest setup list head has waited ``ESC_AGE`` and
       is older than the object-space head, and the setup pick is held only
       while the object-space head has waited ``ESC_AGE`` and is the older
       one. Each decision acts one cycle after the ages that make it. Four
       loads run at escalation ages of 4, 12, 40 and 100
   * - ``test-box``
     - Box pipe against exact GMP arithmetic (no entered box culled) and bit
       for bit against the model's box test
   * - ``test-tri``
     - Closed meshes hit exactly once at shared edges and vertices, culling,
       opacity, and bit for bit against the model's triangle test
   * - ``test-commit``
     - Exact compares, ties, tmin and tmax boundaries, culling refresh,
       finish, park and resume, the divide list under saturated leaf issue
       and with every triangle parking
   * - ``test-commit-bounds``
     - The ``test-commit`` run with the divide list wait asserted against 511
       cycles (known failing)
   * - ``test-leaf-pick``
     - Turns of leaf issue (``jrt_leaf_pick``) between the scheduler's pick,
       fill reissues and held records, with the line queue room back every
       first to fourth cycle
   * - ``test-sched-paths``
     - Turns and path escalation of box issue (``jrt_sched_paths``) at one
       path and at three, against a model of the wait order on 20,000 random
       cycles each
   * - ``test-pick``
     - The round robin that picks commit's next result (``jrt_hit_pick``)
       against a loop from the start, on 200,000 random request patterns
   * - ``test-finish``
     - Commit's results and the end queue of ``jrt_finish_ctrl`` taking
       turns into the result unit while results arrive in every cycle, with
       one to six rays ending at once
   * - ``test-intake``, ``test-regs``, ``test-result``
     - Admission at every quota boundary, every register and refused write
       through the C register header, result formatting and per-port
       backpressure
   * - ``test-raybuf``
     - The ray buffer's control field groups against a model of the record:
       every write and read lane busy on different slots, each pair of
       writers and all six on one slot, random lanes on a few hot slots and
       a reset in mid-traffic
   * - ``test-macros``
     - Elaborates ``jrt_top`` and checks that every array of the storage
       table in ``doc/architecture.rst`` sits on the macros the table gives
       (the reissue queue of ``jrt_leaf_pick`` is not in the table and is
       listed unchecked)
   * - ``test-sched``, ``test-stack``
     - DWRR shares, escalation and the wait bound; the stack with spill and
       fill against an unbounded model through the real AXI master, and the
       loans of idle staging blocks with every other context's limit kept
   * - ``test-stack-write-order``
     - Weights 1 and 15 with twenty blocks of context 1 staged ahead of two
       of context 0: each block of context 0 must leave after at most 15
       writes of context 1
   * - ``test-cache``
     - Node cache and AXI master against an AXI slave model, the review
       cases and every counterexample of the protocol models
   * - ``test-cache-victim-bypass``
     - Every lookup decided one to 45 cycles after a miss on either port took
       the way of its line must not hit it (rule 8 of the protocol models)
   * - ``test-model``
     - The model's soft-float against softfloatpy, its traversal against brute
       force, float64 agreement and logged divides
   * - ``test-axi-model``
     - The harness's AXI slave memory model on its own
   * - ``test-top``, ``test-top-share``, ``test-top-isolation``
     - The whole block through its ports against the model: random scenes,
       watertight meshes, axis-parallel rays, admission, backpressure, AXI
       errors, reset, registers, drain, resume, deep stacks with late write
       responses, stack overflow at 32 blocks, malformed records, a drain
       with parked rays, a slot held past its ray's final result until the
       spill write responds, weighted shares and isolation. The short
       cases of the traversal control add every kind of dropped resume with
       its RSM_MISMATCH event, context resets, an error and a drain at swept
       points of a burst, instance masks beside a malformed instance, and a
       cap of zero held for 2,400 cycles before it is raised or the context
       is reset
   * - ``test-top-saturated``
     - Box shares of weights 1, 2, 3 and 6 on saturated cores over one
       10,000-cycle window, with every result checked against the model
   * - ``test-top-deepshare``
     - Box shares of weights 15 and 1 on saturated cores over deep chains
       that spill, in four 10,000-cycle windows
   * - ``test-top-deepshare-landing``
     - The deep-share test on seed 101, whose returned stack blocks take up
       to 23 cycles to land, so the slow landings of
       ``cover_fill_landing_20_cycles`` are reached under ``fill_landing_26``.
       Seed 102 took up to 22 cycles before the resume change and 17 after
       it, and seed 105 took 23 before the HIT empty flag (commit f897705)
       and 14 after it
   * - ``test-top-capreset``
     - A context reset after the context's AXICAP is written to 0 with a read
       outstanding and a spill staged, while another context fills
   * - ``test-top-resume-wait``
     - The short resume test on seed 104, where every hit is non-opaque and
       parks, with the leaf waits held to the 511-cycle bound
   * - ``test-top-stack-wait``, ``test-top-drain-wait``
     - The short stack test on seed 108 and the short drain test on seed 107,
       where box waits once passed the 511-cycle bound
   * - ``test-top-stack-deepwait``
     - The short stack test on seed 110, where deep box waits once passed
       the 511-cycle bound
   * - ``test-top-bounds``
     - The short suite with ``leaf_line_queue_pause`` of the wait checker,
       which asserts that leaf issue never waits for line queue room, and
       ``deep_row_pause_26``, which holds each deep wait to 26 cycles of
       staging pause
   * - ``test-top-deep-pause``
     - The deep-reset test on seed 102 with the stated bounds asserted.
       Context 0's writes take 300 to 400 cycles there, and its deep rays
       pause past 26 cycles (known failing)
   * - ``test-top-staging-pause``
     - The long stack test on seed 104, where reserved staging keeps a deep
       head out for close to 26 cycles
   * - ``test-top-admission-hang``
     - The admission test on seed 108, where context 1, running alone, once
       ran past the watchdog while its flood still had slow memory
   * - ``test-top-parked``, ``test-top-instances``
     - Short runs of ``measure-parked`` and ``measure-instances`` with the
       wait checker asserting. In ``test-top-parked`` every finish is a
       miss, so it also shows that a finish without a hit does not wait for a
       HIT read
   * - ``test-top-counters``, ``test-top-outstanding``
     - Every per-context counter and occupancy register read under traffic
       against the counts at the ports before the read's access cycle, and
       cleared by a context reset. AXI_OUTSTANDING must equal the address
       handshakes less the last responses of its context. The short form
       runs in ``test-top``, and ``test-top-outstanding`` runs the full form
       on its own seed in CI
   * - ``test-top-drainweight``
     - A drain and then a weight decrease of a weight-15 context holding its
       210 slots beside a weight-1 context, with the slots held by each read
       every 16 cycles

Two checks run in Icarus Verilog, because it keeps unknown values that the
two-state Verilator models lose:

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``xreset``
     - The whole block starts with every flip-flop and RAM word unknown and
       gets one reset cycle. While ``rst_n`` is low and in the cycle that
       samples it high, every ready, valid and ``irq`` must be low. In the
       next cycle every valid, ready, ``irq``, ``PREADY`` and ``PSLVERR``
       must be known and every port ready, and so must every flip-flop that
       reaches one of them through logic alone (listed by a Yosys run on the
       RTL, ``dv/xreset/output_flops.ys``). Context 0 is then enabled on a
       scene of one node and one triangle, held by a small AXI memory in the
       testbench, and one ray goes in on each port. Two must hit with t 1.0,
       u 0.5 and v 0.25, two must miss, and every result beat must be known
       and carry its ray's tag. ``xreset-data`` asks the same of the AXI
       address, ID, AxUSER and write data, the result data and ``PRDATA``
       and their flip-flops
   * - ``gate-div``
     - The routed netlist of the divider pool from ``make pnr
       UNIT=jrt_div_pool``, with the PDK's cell models, on the vectors of
       ``test-div`` (every directed case and 2% of the random mix), with
       latency, tags, saturation of all six engines, fairness and a reset in
       mid-traffic checked as in the unit test. It is not part of CI,
       because it needs a finished layout. Verilator 5.052 with the same cell
       models returns the synthesized netlist's quotients a cycle early and
       some of them wrong, where Icarus and the RTL agree, so this check runs
       in Icarus

Register arrays that Yosys keeps as memories are not in the flip-flop lists
of ``xreset``, so an array read straight to an output port (the result
unit's output records) is checked only at the port.

``make ci`` runs ``lint``, ``elab``, ``xreset`` and ``formal`` in parallel
first (``JOBS`` at a time, with each target's output kept together), so the
single-threaded Icarus run and the proofs share the cores with the many
small lint and elab jobs. ``coverage-gate`` follows, and then ``mutants``,
which takes its clean runs from the coverage run.

Deliberate test bugs are listed in ``dv/mutants.tsv``, and ``make mutants``
runs every row of it in CI (see below). The protocol models of the cache
and stack run under ``make model``. Measurements of the requirements'
targets are separate targets outside CI, described in the performance
measurements of the architecture documents. ``make test-top-sweep`` runs the long form of every top-level test
on seeds 101 to 130 with ``+stated_bounds``, also outside CI, and every test
target takes ``SEED=<n>`` for a single run on another seed.

Every top-level test's long form (``+long``) is longer than the form CI runs.
A test that CI runs short gets its full form. The tests that CI runs in full
take larger sizes. The stack, capreset, deepshare, instmask, counters,
outstanding and drainweight tests send more rays or run more rounds, the
share and saturated tests measure four 10,000-cycle windows instead of one,
and the isolation test runs its aggressors for 30,000 cycles instead of
3,000. On seed 101 the long forms of the share, saturated and isolation
tests passed in 16, 20 and 28 s.

Coverage
--------

``make coverage`` runs ``make test``, with the same tests and seeds and every
checker asserting, on models built with Verilator's line, branch and user
coverage, and fails on a failing test before it judges the figures. CI runs
the suite this way only, once. The coverage models compile their evaluation
code at ``-O1`` and their run-once code at ``-O0``, which keeps the top-level
model's compile time near that of the plain build. The test makefiles stay as
they are, because ``scripts/verilator-coverage``
stands in for ``verilator`` on the path and adds the coverage options and a
small module (``dv/coverage/jrt_coverage_dump.sv``) whose final block writes
the model's counts and then clears the context's points. Without the clear, a
testbench that builds a new model for every case would write the freed
counters of the earlier models into every later file. Verilator 5.052 returns 0 from ``get_coverage()``, so
``scripts/coverage.py`` reads the data files itself and sums every point
over all runs and instances.

Lines are Verilator's statement blocks and branches are the arms of every
``if``, ``case`` and ``?:``, both counted in ``rtl/*.v`` only (checkers and
testbenches are left out). Each must reach 90%. Points that no test can
reach are listed in ``dv/coverage/exclusions.txt``, one file and line (or a
module) per row with its reason, and a row that matches nothing fails the
target. Uncovered points are written to ``build/coverage/missed.txt``.

The test plan's cover points are cover properties in ``jrt_top_chk``, bound
to the top level. Every cover property seen in any model must be hit, and
every name in ``dv/coverage/cover_points.txt`` must be present, so a point
that is renamed or dropped also fails the target.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
   * - ``cover_status_<status>``
     - A result of that status leaves a result port (all ten statuses)
   * - ``cover_node_<type>_child``
     - A node with a child of that type (empty, internal, leaf, instance)
       enters the box pipe
   * - ``cover_triangle_record``, ``cover_instance_record``
     - A triangle enters the triangle pipe, an instance record is transformed
   * - ``cover_axis_parallel_ray``
     - A request with one or two zero direction components is accepted
   * - ``cover_origin_on_box_face``
     - A child passes the box test while the ray's origin lies on its box
       face, judged in exact arithmetic from the quantized bounds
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

Stated bounds
-------------

Most cycle bounds of the specification are asserted in the bound checkers,
so every test whose model holds the unit judges them. Each count starts and
ends where the specification puts it. A count "within N cycles" of a
handshake allows the event N cycles after the handshake's cycle, and one
"within N cycles" of a state counts the first cycle of that state as cycle 1.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
     - What is asserted
   * - ``landing_within_26``
     - ``jrt_stack_chk``
     - A landing block is written into the ring by the 26th cycle of its
       landing
   * - ``one_gap_per_landing``
     - ``jrt_stack_chk``
     - Box issue is asked for at most one empty pick per stack fill
   * - ``fill_landing_26``
     - ``jrt_wait_chk``
     - A stack fill is in the ring at most 26 cycles after its last read beat
       at the AXI port, unless its data is dropped
   * - ``staging_release_24``
     - ``jrt_wait_chk``
     - A staging block reserved for a deep pick is released to the pool at
       most 24 cycles after the box pick handshake, unless the ray spilled
   * - ``escalation_debt_within_32``, ``escalation_debt_holds_at_32``
     - ``jrt_sched_chk``
     - A scheduler deficit never wraps, so a debt stays within 32 issues and
       credit within 15, and an escalation at a debt of 32 leaves it at 32
   * - ``park_sequence_step``
     - ``jrt_wait_chk``
     - Every ANYHIT record that commit sends carries the slot's sequence
       advanced by one for each admission into the slot and each park since
       the slot's first record
   * - ``three_reciprocals_per_setup``
     - ``jrt_setup_chk``
     - Every setup, in world or object space, sends exactly one reciprocal
       ``1 / d[i]`` per axis and gets three quotients back
   * - ``three_quotients_per_hit``, ``no_quotient_for_miss``
     - ``jrt_hit_commit_chk``
     - A HIT or ANYHIT result leaves after exactly three divides (t, u and v),
       a MISS after none. A culling refresh holds no job entry
   * - ``done_never_waits``, ``list_in_order``, ``list_head_starts``
     - ``jrt_hit_commit_chk``
     - The done port never waits, and the divide list starts its jobs in
       joining order whenever an entry is free. Commit has no ready on its
       triangle input, so it takes a decision in every cycle by construction
       and no assertion is needed for that
   * - ``sweep_64``
     - ``jrt_wait_chk``
     - Sweeps run one at a time and each ends with its done pulse 64 cycles
       after it started
   * - ``setup_row_508``, ``object_queue_row_243``
     - ``jrt_wait_chk``
     - A world ray waits at most ESC_AGE_SETUP + 28 x 9 cycles (508 at the
       reset value), taking the largest age since reset, and an
       object-space ray at most 27 x 9 = 243 cycles in its queue
   * - ``total_below_224``
     - ``jrt_intake_chk``
     - An admission leaves at least 32 slots free
   * - ``box_reissue_pause_1``
     - ``jrt_wait_chk``
     - A round-robin box pick waits at most one cycle for a reissue, and an
       escalated pick never waits for one
   * - ``leaf_turn_pause_2``
     - ``jrt_wait_chk``
     - A leaf pick that is not escalated waits at most two cycles for the
       turns of reissues and held records
   * - ``escalation_takes_oldest``, ``turn_within_two``
     - ``jrt_leaf_pick_chk``
     - An escalated leaf issue is the oldest head of the three paths, and
       outside escalation every path that offers a ray is served within two
       other turns
   * - ``hold_row_418``, ``instance_step_pause_22``
     - ``jrt_wait_chk``
     - A held instance record waits at most ``ESC_AGE_LEAF`` + 23 x 6 cycles
       (418 at the reset value), taking the largest ``ESC_AGE_LEAF`` since
       reset, and the instance queue stays full at most 22 cycles while a
       record is held
   * - ``leaf_line_queue_pause``
     - ``jrt_wait_chk``
     - Leaf issue stops for line queue room only while the triangle at the
       queue's head waits for commit, in that cycle or the one before,
       because room comes back a cycle after the triangle leaves

The checks in ``jrt_wait_chk`` run at the top level only. With
``+wait_report_only`` (the ``measure-*`` targets) the cycle bounds there are
printed rather than asserted, like the wait bound. Each model prints the
largest value it saw of every bound at the end of its run, in lines that
start with ``bound-check``, ``stack-bound`` and ``sched-bound``.

Some numbers have no check. The box rows of the wait budget leave 26 cycles
for landing gaps, which the specification does not bound, so only their sum
with the 511-cycle total is judged. The 80 cycles of a staged write depend on the AXI slave.
Counters wrap at ``2^32``, which no test reaches. The park sequence is checked
only from each slot's first ANYHIT record on, because its value after reset
is not specified.

Results
~~~~~~~

Figures are the largest values seen on each target's default seed. The runs
raise Verilator's error limit (``+verilator+error+limit+1000000``), so a run
goes on past a failed assertion and the whole run is counted.

.. list-table::
   :header-rows: 1

   * - Bound
     - Stated
     - Largest seen
     - Failing targets
   * - Landing, from its first cycle
     - 26
     - 26 (``make test-stack``), 10 (``make test-top-stack-brief``)
     - None
   * - Stack fill in the ring, from its last read beat
     - 26
     - 167 (``make test-top-deepshare``), 15 (``make test-top-stack``)
     - ``test-top-deepshare``
   * - Staging block released, from the pick
     - 24
     - 26 (``make test-top-instmask``), 25 (``make test-top``,
       ``test-top-stack``, ``test-top-stack-brief``, ``test-top-isolation``,
       ``test-top-resume``, ``test-top-errors``)
     - Each target with 25 or 26
   * - Staging pause within one deep wait
     - 26
     - 17 (``make test-top-stack-brief SEED=103``), 5 (``SEED=101``), 0
       (``make test-top-bounds``, ``test-top-stack``, ``test-top-deepshare``)
     - None
   * - Leaf issue stopped for line queue room
     - Never
     - Never (``make test-top-bounds``, ``test-top-resume``,
       ``test-top-stack``, ``test-top-counters``)
     - None
   * - Held instance record wait
     - 418
     - 116 (``make test-top-resume-wait``), 83 (``make test-top-instmask``),
       77 (``make test-top-errors``)
     - None
   * - Instance step pause
     - 22
     - 23 (``make test-top-counters`` on commit 1730c71), 17 (``make
       test-top-counters-pause``), 8 (``make test-top-resume-wait``,
       ``test-top-errors``, ``test-top-instburst``), 7 (``make
       test-top-instmask``)
     - ``test-top-counters`` at full length
   * - Escalation debt
     - 32 issues
     - 32 (``make test-sched``)
     - None
   * - Setup wait
     - 508
     - 260 (``make test-top-drain``), 102 (``make test-top-instburst``)
     - None
   * - Object-space queue wait
     - 243
     - 5 (``make test-top-instmask``), 3 (``make test-top-instburst``)
     - None
   * - Park sequence
     - One step per admission and park
     - 9,426 records checked (``make test-top-stack``), 4,694
       (``make test-top-capreset``)
     - None
   * - Context sweep
     - 64 cycles
     - 4 sweeps (``make test-top-capreset``)
     - None
   * - Reciprocals per setup, quotients per hit
     - 3
     - 20,000 setups (``make test-setup``), every result of ``make test-commit``
     - None
   * - Box reissue pauses
     - One cycle, none for an escalated pick
     - 505 pauses, none longer (``make test-top-resume``)
     - None
   * - Leaf turn pauses
     - Two cycles outside escalation
     - 3,370 pauses, none longer (``make test-top-resume``)
     - None

Three of the bounds fail. A stack fill waits for its landing behind every
returned block of a lower tracker number, so under the deep traffic of
``test-top-deepshare`` trackers 4 to 7 (mostly 7) wait up to 167 cycles
before their landing starts, while the landing itself takes at most 9. Late
staging releases pass through box issue's release queue, which can take two
releases in a cycle and gives one, and we think a release that meets another
is the one that misses, although this has not been traced. The instance
step pause counts only object-space setups ahead of a held record, but a
world setup that has waited ``ESC_AGE_SETUP`` and is older than the
object-space head goes first. The counters test runs its second round at
escalation ages of 12, and on seed 37 the instance queue then stays full for
23 cycles.

Deliberate test bugs
--------------------

A deliberate test bug (a mutant) is a one-line fault in a copy of the RTL.
Each row of ``dv/mutants.tsv`` gives the file and line, the old and new text,
the operator that made the fault and the test that must catch it.
``scripts/mutants.py`` copies the repository into the build folder, applies
the row there and runs the row's test on the copy. The
product is never changed.

Drawing rows
~~~~~~~~~~~~

Every RTL file with a candidate line has two rows, except the two named
below and four with a third row. ``jrt_node_cache.v`` has had three rows
(M26 to M28) since its rows were first drawn, and ``jrt_hit_commit.v``,
``jrt_intake.v`` and ``jrt_regs.v`` each got a third when a lost row came
back (see `History of the table`_). The RAM macro models (``fakeram*``, ``fakeregfile*``) hold none of
our logic and have none. A line is a candidate when it assigns or tests
something, a net declared with its value (``wire x = ...``) included, and
one of the fixed operators applies to it (``==`` to ``!=``, ``&&`` to
``||``, ``+`` to ``-``, ``1'b0`` to ``1'b1``, dropping a ``!``, swapping the
arms of a select, a reduction ``|`` to ``&`` and so on). For each file
``make mutants-draw FILES="rtl/jrt_fifo.v ..."`` shuffles the candidates
with ``shuf``, seeded with the file's name, and takes lines until the file
has two rows, one on a control line and one on a data line where the file
has both. A second ``shuf`` picks the operator of each line. A file with a
single candidate line gets a second operator on that line. The step of a
``for`` loop is never changed, because a step that runs away leaves Yosys
elaborating forever and the model looping inside one cycle.
``jrt_box_delay.v`` and ``jrt_tri_delay.v`` have a single row because their
one line takes only one operator. ``jrt_box_slab.v`` (registers and
instances) and ``jrt_hit_recip.v`` (a generated table of constants) have no
candidate line and no row.

Rows M138 to M149 came from a later draw, after net declarations and the
last two operators joined the candidates. Before it, ``jrt_div_low.v``,
``jrt_fp_minmax.v``, ``jrt_hit_unpack.v`` and ``jrt_setup_axes.v`` had one
row each, and ``jrt_box_axis.v``, ``jrt_div_round.v``,
``jrt_sched_first.v`` and ``jrt_sched_rotate.v`` had none.

Draws only add rows. A line that has moved is found by its text, and of
several equal lines the one nearest the drawn line number is taken. How rows
left and came back in earlier revisions is told under `History of the
table`_ below.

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
     - The test built and then failed. A failed check, an assertion, the
       testbench's cycle watchdog and a simulator error all count.
   * - proved equivalent
     - Every proof of the row in ``dv/mutants/`` succeeds, which shows that
       the fault cannot change what the design does. The reason is in the
       table.
   * - survived
     - The test passed. The row needs a test case that kills it or a proof.
   * - survived (known)
     - The test passed, and the row is listed in ``dv/mutants_known.txt``
       with a one-line reason, as a known issue of the release.
   * - waived
     - The table gives a reason and there is no proof. At most two rows may
       be waived.
   * - not decided
     - The named test failed on the unchanged design, the copy did not
       build, the test stopped without a failing check (a crash, or a
       generator that could not run), the test or proof ran past its
       wall-clock limit, the line is gone or the proof failed.

``make mutants`` prints one line per row with its outcome and time, writes
``results.tsv`` in ``$(BUILD)/mutants`` and ends with the count of each
outcome, the number of rows, the CPU seconds of everything it ran and its
wall time. A simulator stopped at its limit is missing from the CPU seconds. It fails if a row survives without being listed, if any row is
not decided, or if more than two rows are waived. A listed row that is now
killed or proved equivalent is printed as well, so that the list can
shrink. The list stays empty during a release, and at its end the rows that
still survive after a real effort go into it and into the README's known
issues.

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
     - 14 (M03, M13, M18, M68, M69, M80, M92, M94, M95, M109, M112, M125,
       M129, M134)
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
coverage 14 minutes and the mutant table 30.

The run before these changes, of commit 3a2e4af, took 6,762 CPU seconds
and 3,400 s for the table and 5,599 s for the whole ``.ci/run``. It ran
every named test clean first (``test-top`` alone 510 s), built the
top-level model at ``-O1`` for every top-level row (M90, M91, M105 and M132
took 319 to 352 s each) and ran xreset and formal one after another.

The rows below were decided in this release. Each ran on its own with
``scripts/mutants.py run --ids`` on the commit that decided it, and again in
the whole run above.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Decided by
     - Outcome
   * - M69
     - ``&&`` to ``||`` in the tail link write of ``jrt_hit_list``
     - ``dv/mutants/M69.sby``
     - proved equivalent
   * - M75
     - leaf index 7 instead of 0 in the instance entry write of
       ``jrt_inst_ctrl``
     - its reason (see `Waived mutants`_)
     - waived
   * - M80
     - reset value of ``now_reg`` in ``jrt_leaf_pick``
     - ``dv/mutants/M80.sby``
     - proved equivalent
   * - M93
     - tile count of the macro shape choice in ``jrt_ram_1r1w``
     - ``test-macros``
     - killed
   * - M103
     - reset value of the leaving slot of ``jrt_slot_queue``
     - ``top-short-resume``
     - survived (known)
   * - M106
     - context compare of the leaf escalation count in ``jrt_top``
     - ``top-short-counters``
     - killed
   * - M109
     - reset value of ``reserve_dec_reg`` in ``jrt_intake``
     - ``dv/mutants/M109.ys``
     - proved equivalent
   * - M112
     - the release order's waiting slots in ``jrt_box_ctrl``
     - ``dv/mutants/M112.ys``
     - proved equivalent
   * - M118
     - the intake limits refreshed in the other order
     - its reason (see `Waived mutants`_)
     - waived
   * - M128
     - ``path_any`` never set in ``jrt_sched_paths``
     - ``test-sched-paths``
     - killed
   * - M133
     - object-space ages shifted in every cycle in ``jrt_setup_ctrl``
     - ``test-setup-ctrl``
     - killed
   * - M137
     - a RUNNING context counted as stopped in ``jrt_spill``
     - the cycle watchdog of ``test-stack``
     - killed
   * - M150 to M152
     - the faults of M12, M21 and M30 (see `History of the table`_)
     - ``test-commit``, ``test-intake``, ``test-regs``
     - killed

M106 adds every leaf escalation to the count of each context except its own.
The counters test compares each context's ESCALATIONS with the escalated
issues that the wait checker counts per pipeline and context, and its
second round runs at an escalation age of 12, so all three pipelines
escalate. In the short form on seed 25 the counts were off by four to six on
all three contexts.

M128 never marks a path head as found, so a reissue past the escalation age
gives way to every escalated pick of the scheduler, however young.
``test-sched-paths`` drives ``jrt_sched_paths`` at one path and at three
with random heads, ages, stalls and escalation ages, and checks every cycle
against the wait order of the architecture. A path head at or past the
escalation age must issue, flagged as escalated, unless the scheduler's
escalated pick is older. An escalated pick never waits for a younger path, a
stall issues nothing, and below the escalation age the scheduler and the
offering paths take turns. The mutant fails at both sizes within 420
cycles.

M133 moves the ages of the object-space queue of ``jrt_setup_ctrl`` down
the queue in every cycle, so the head takes the age of the stale entries
behind it and the setup pick is held for a head two cycles old.
``test-setup-ctrl`` drives the module alone with escalation ages 4, 12, 40
and 100 and keeps its own count of the object-space ages. It checks the
order of ``doc/interface.rst``: object-space rays first, an escalated and
older world head ahead of them, and the pick held only for an escalated
object-space head that is the older one.

M137 counts a RUNNING context as stopped in ``jrt_spill``, so no deep push
gets a staging block. The stack bench used to report a 5,000-cycle wait and
go on, and its cases that push until a block lands then looped until the
wall-clock limit. It now stops with a WATCHDOG line at the first staging
wait past 5,000 cycles or settle past 20,000 (cycle 5,004 for M137). On the
clean RTL ``make test-stack`` prints a longest staging wait of 1 cycle and a
longest settle of 339 cycles.

M93 changes the area estimate with which ``jrt_ram_1r1w`` picks its macro
shape, and the read first beats and the spill staging then sit on
``fakeregfile_128x64`` instead of ``fakeregfile_64x64``. Every shape stores
the same data, so no simulation sees it. ``test-macros`` checks the macros
of every array against the storage table of ``doc/architecture.rst``. A
first proof of the row passed for the wrong reason, because Yosys took the
outputs of the black-box macros as free inputs, and it was dropped.

M112 clears the slots that ``jrt_box_ctrl`` shows as waiting in its release
order (``order_pending``). No output of the module reads that vector. It
reaches only ``staging_release_held`` in ``jrt_top_chk``, through a
hierarchical name, so under the fault that assertion checks nothing while
the design is unchanged. ``dv/mutants/M112.ys`` compares every output of
``jrt_box_ctrl`` at the top level's sizes in every cycle, and fails on 41
bits of the node address against the copy of M113.

M103 sets the reset value of the slot that ``jrt_slot_queue`` shows to all
ones. Its earlier proof compared the slot only while ``m_valid`` is high,
and its users read it while ``m_valid`` is low, as read addresses of the
stack banks, the cull read and the control read lanes. The data read then is
unused as far as we traced it, but a consumer proof at ``jrt_top`` had
settled only 1,250 of 12,666 signal pairs after ten minutes at 2.4 GB, and
no test can see the fault. It is listed in ``dv/mutants_known.txt`` and in
the README's known issues.

Fourteen rows survived or stopped in earlier releases and were killed then
by new or stronger tests: M56 by ``test-finish``, M70 and M71 by
``test-pick``, M81 by ``test-leaf-pick``, M105 by the short counters test,
M43 and M44 by the divider bench's cycle watchdog, M67 by the commit bench's
index check, M117 by the deep lists test's age check, M126 by the sort check
of ``test-sched``, M135 by ``test-setup``'s 256 request vectors, M122 and
M123 by ``test-intake``, and M90 by the result checks of
``top-short-random``.

History of the table
~~~~~~~~~~~~~~~~~~~~

Up to this release a row left the table when its copy did not build or its
line was gone from the RTL, and six rows left that way. Three of them left
only because their lines were reworded, and one line of the same file still
does the same job today. Those come back as new rows at the end of the table
with their original faults, and their old ids stay unused.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Why it left
     - Now
   * - M12
     - ``==`` to ``!=`` in the compare that frees a commit job when its
       result leaves (``jrt_hit_commit.v``)
     - The condition lost its second term, the free of a job at the leaf
       end after a culling refresh, when that end stopped going through the
       job table
     - M150, on ``if (res_fire && (res_job == k[JOB_W-1:0])) begin``
   * - M21
     - ``+`` to ``-`` in intake's sum of the weights of the running
       contexts (``jrt_intake.v``)
     - The line was rewritten to sum ``effective_reg`` over ``counted1``
     - M151, on the rewritten sum
   * - M30
     - ``1'b0`` to ``1'b1`` in the reset of ``irq_enable_reg``
       (``jrt_regs.v``)
     - The line was realigned, so its text no longer matched
     - M152, on the same statement
   * - M23
     - ``-`` to ``+`` in the replication width of the ``IRQ_ENABLE`` read
       (``jrt_regs.v``)
     - The copy does not build. The wider concatenation is cut to
       ``global_data``, and Verilator's ``WIDTHTRUNC`` warning stops the
       ``test-regs`` build.
     - No row
   * - M39, M108
     - The step of the one loop in ``jrt_box_delay.v`` and
       ``jrt_tri_delay.v`` made to count down
     - The copies do not build, because the loop never ends and Yosys never
       finished elaborating them
     - No row

None of M23, M39 and M108 ever got a verdict from its test, so none of them
was a survivor. A fault that cannot build tells us nothing about the tests,
so they get no row, and the draw now leaves the step of a ``for`` loop
alone.

The intake row on ``reserve_dec_reg`` was drawn as M32 to replace M21 in
its unit and kind. It became M33 when it was merged beside the commit row
M32 (drawn to replace M12), and M109 in a later merge, after the rows
that the scheduler, box, setup and admission files had drawn meanwhile. Its reason was later
rewritten from an equivalence without proof to a waiver, and it is now
proved equivalent by ``dv/mutants/M109.ys``. The ids M32 and
M33 now belong to a commit row and an AXI row. Rows whose lines moved (M17,
M24, M25 and M32 among them) were followed to the moved line with the same
text and fault.

The ``ci`` column marks the 30 rows that formed the CI sample before every
row ran in CI. ``scripts/mutants.py`` no longer reads it, and it is kept so
that no row has to change.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

A mutant whose fault cannot change the design's behaviour gets its reason
in the table and a proof in ``dv/mutants/``, named after the row. A proof is
an eqy script (``.eqy``), a Yosys script (``.ys``) or a SymbiYosys job
(``.sby``). A row can have more than one proof file, the others named
``<ID>.<part>.<suffix>`` (``M18.consumer.ys``, for example), and
``scripts/mutants.py`` counts the row as proved equivalent only when every
one of them succeeds. The Yosys scripts match the signals of the two copies
by name and prove each pair equal by SAT, given the pairs in the cycle
before. They start both copies in the same state, as two copies of one
netlist do.

A proof that compares an output only while its valid is high covers only the
unit that drives it. It needs a second proof, at the unit that consumes the
output, that any value at all while the valid is low leaves every output of
the consumer unchanged in every cycle. In a consumer proof both sides are the
unmutated RTL, and on one side the output is replaced by a free input
whenever its valid is low. The table gives each proof row with its wall time
in ``scripts/mutants.py run --ids``, one proof at a time beside other work on
the machine, on commit d6084c8 and for M18 on commit 335a5a6.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof files
     - Compared
     - Restriction
     - Time (s)
   * - M03
     - ``M03.eqy``
     - Every output of ``jrt_div_unpack``, which holds both ``jrt_lzc``
       instances and has no registers, one SAT step per output
     - None
     - 6
   * - M13
     - ``M13.ys``
     - Every output and register of ``jrt_setup`` at ``TAG_W`` 81, the
       quotient counts matched through ``M13.enc``
     - None
     - 23
   * - M18
     - ``M18.ys``, ``M18.consumer.ys``
     - Every output of ``jrt_stack``, with ``m_pop_entry`` only while
       ``m_pop_found`` is high. Every output of ``jrt_pop_ctrl`` and the
       offset and code fields it writes, wired as in ``jrt_top``
     - The wrapper repeats the lane wiring of ``jrt_top``. The first cycle
       of the induction is argued
     - 182
   * - M68
     - ``M68.ys``, ``M68.consumer.ys``
     - Every output of ``jrt_hit_list``, with ``m_slot`` and ``m_kind`` only
       while ``m_valid`` is high. Every output of ``jrt_hit_commit``
     - None
     - 92
   * - M92
     - ``M92.ys``
     - Every output of ``jrt_ram_1r1w`` at the eleven sizes the design builds
     - A new size needs the proof again
     - 42
   * - M94, M95
     - ``M94.ys``, ``M95.ys``
     - Every output of ``jrt_ram_sp`` at 256 words of 256 bits, its only size
     - A new size needs the proof again
     - Under 1 each
   * - M125
     - ``M125.sby``
     - Every output of ``jrt_sched`` from reset, by PDR
     - ``s_ready`` is held low in the first cycle after reset
     - 161
   * - M129
     - ``M129.ys``
     - Every output of ``jrt_sched_paths`` at one path, its only size
     - A new size needs the proof again
     - 1
   * - M134
     - ``M134.ys``
     - Every output and register of ``jrt_setup`` at ``TAG_W`` 81
     - None
     - 39

``dv/mutants/M03.eqy`` checks the operand unpack of the divider with the
mutant's ``jrt_lzc`` against the design. It matches only the ports, so eqy
solves one combinational partition per output with the SAT strategy, in a
few seconds instead of the ten minutes of one partition per internal bit.
Because the unpack has no registers, the single SAT step is a complete proof.
``dv/mutants/M13.ys`` checks ``jrt_setup`` as ``jrt_top`` builds it. The
mutant's quotient count runs 0, 3, 2 where the design's runs 0, 1, 2, so
``dv/mutants/M13.enc`` matches each count with its negative, and the
multiplier, which is the same file on both sides, is kept as one black box.
Reset clears every count to 0 on both sides, where the map starts.

M18 sets the stack's default top index to 7 instead of 0. That index only
picks the bank read when no entry was kept, so the fault changes
``m_pop_entry`` only while ``m_pop_found`` is low. ``dv/mutants/M18.ys``
checks ``jrt_stack_found`` (a wrapper in ``dv/mutants`` that passes every
port of ``jrt_stack`` through and shows ``m_pop_entry`` only while
``m_pop_found`` is high) against the same wrapper around the mutant's stack,
at the stack's full size. Every signal of the same name is matched except
the top index and the registers that hold the pop entry. The bank RAM
wrappers and ``jrt_spill`` are the same files on both sides, so they are cut
out as ports, which compares their inputs and shares their outputs. Yosys
matches the rest of the two netlists by structure, except in the top index
logic, where the two sides really differ. The SAT pass then settles every
signal but ``m_pop_entry``, whose held value needs the cycle before, and
``equiv_induct`` settles that with a one-cycle step. The step starts from a
cycle in which every matched signal agrees. We expect the first cycle to be
one, because the two copies start in the same state and ``m_pop_entry`` is a
register (``result_entry_reg``), but no tool checks that cycle. Against a copy
whose pop returns the bank above the top index the proof fails on
``m_pop_entry``, and against mutant M19 it fails too, as it should.

``dv/mutants/M18.consumer.ys`` first reads ``jrt_top`` with every unit as a
black box and checks that the pop entry goes to ``jrt_pop_ctrl`` and to no
other cell. The control write of ``jrt_pop_ctrl`` carries the entry's offset
and code into the next-item lanes of the ray buffer's offset and code
fields, with a lane valid that includes the write's valid, and its box and
leaf enqueues use the code only for a found pop. The script then checks
``jrt_pop_next``, a wrapper that holds ``jrt_pop_ctrl`` and the two
``jrt_ray_field`` instances with the lane wiring of ``jrt_top`` written out
again by hand, against the same wrapper with ``IDLE`` set, where the entry is
replaced by a free input whenever ``m_pop_found`` is low. Every output (the
pop step's own and the two fields' reads) matches in every cycle. Against a
wrapper that replaces the entry on ``s_res_to_world`` instead, the proof
fails.

M68 resets the head of commit's divide list (``jrt_hit_list``) to 255
instead of 0. The list is empty after reset, and an empty list loads its
head from the joining slot in every cycle, so the reset value shows at
``m_slot`` and ``m_kind`` only while ``m_valid`` is low. ``dv/mutants/M68.ys``
checks ``jrt_hit_list_valid`` (a wrapper in ``dv/mutants`` that shows the
head only while ``m_valid`` is high) against the same wrapper around the
mutant's list, with the head register left unmatched. The shown head holds by
induction, because a head that is shown was either shown in the cycle
before or loaded then. The step starts from a cycle in which every matched
signal agrees, and the first cycle is one, because the two copies start in
the same state and differ only in what reset loads into the head. Against
mutant M69 the proof fails on the link array, as it should.
``dv/mutants/M68.consumer.ys`` then reads ``jrt_hit_commit`` with its list
as a black box and puts one of the two stand-ins of
``dv/mutants/jrt_hit_list_idle.v`` in its place. Both hold the real list,
and the idle one shows a free slot and kind while ``m_valid`` is low. Every
output and register of commit matches. A stand-in that always shows the free
slot fails.

M125 resets the scheduler's first escalation candidate (``first_valid_reg``
in ``jrt_sched``) to valid. The register is read only in the first cycle
after reset, and then ``s_ready`` is low at every instance, because each
instance's ready bits come from ``jrt_ready_lists`` counts that reset to
zero (the box family ORs the box and deep lists' bits). No context is wanted,
so the candidate is dropped either way. ``dv/mutants/M125.sby`` puts both
copies inside ``jrt_sched_started``, a wrapper that holds ``s_ready`` low in
the first cycle after reset, and ``jrt_sched_miter`` starts them in reset
and asserts that every output agrees. PDR proves it in about three minutes
of CPU time. That ``s_ready`` is low in that cycle at all four instances
(three in ``jrt_top`` and one in ``jrt_leaf_pick``) is read from the RTL and
not proved. Against a copy that loads the candidate as valid in every cycle
the job fails within a minute, as it should. We first tried Yosys's
temporal induction (``sat -tempinduct``) with every register exposed, but
its base case also passed against that broken copy, so we do not use it.

M129 starts the search for the oldest path head of ``jrt_sched_paths`` at
the largest age instead of zero. The start value is read only while no path
head is valid, and then no path can be old, so the outputs never differ.
``dv/mutants/M129.ys`` matches the two copies at box issue's size (one path,
11-bit ages), the only instance in the design, with the oldest age left
unmatched, and SAT settles every output in a second. Against the copy of
M128, which never marks a path head as found, it fails.

M134 sets the default index of ``jrt_setup_pick`` to all ones. The index
differs only while no request bit is set, and then no setup entry is free,
``s_ready`` is low and ``jrt_setup`` takes no ray. ``dv/mutants/M134.ys``
compares ``jrt_setup`` with the mutant's pick against the design, with
``TAG_W`` 81 as in ``jrt_top``. Only the picked entry is left unmatched.
Setup loads it only on an accepted ray, so SAT settles every register and
output. Against mutant M135, which never picks entry 0 while another entry is
free, the proof fails.

M92, M94 and M95 are in the RAM wrappers. ``jrt_ram_sp`` is used only at
256 words of 256 bits (REQ and CAND of the ray buffer), where one macro row
holds the whole depth, so the row decode that M94 and M95 change is never
elaborated. M92 takes the padded branch of ``jrt_ram_1r1w`` when the tiles
are exactly as wide as the data, and the pad is then empty. That happens at
three of the eleven sizes the design builds (40 by 256, 256 by 256 and 512
by 512 bits). ``dv/mutants/jrt_ram_1r1w_sizes.v`` places one wrapper of each
size on shared inputs, and ``dv/mutants/M92.ys`` compares all of them.
``scripts/ram_sizes.py`` writes that wrapper. It elaborates ``jrt_top`` with
the RAM wrappers as black boxes and reads the parameters of every instance,
and it stops if ``jrt_ram_sp`` is built at any size but 256 by 256, the one
that the proofs of M94 and M95 cover. It must be run again when a RAM is
added or resized. Against a copy that pads with ones the proof fails.

M103 resets the output slot of ``jrt_slot_queue`` to 255 instead of 0. It
had only the first half of a proof, at six sources, while the design builds
the queue with 1, 3, 5 and 7 sources. The queue's users read ``m_slot``
while ``m_valid`` is low: the pop step sends it to the stack as the bank read
address and to the ray buffer's cull read, and the box and leaf queues send
it to control read lanes. As far as we have traced, the data those reads
return is then unused, but a consumer proof would have to take in the
stack's bank macros and most of ``jrt_top``, and we have not written one.
A first try at ``jrt_top`` with every unit but the pop, finish and resume
steps as black boxes had settled 1,250 of its 12,666 signal pairs after ten
minutes at 2.4 GB, and we stopped it. The row is judged by its test again
(see Results).

M109 resets intake's ``reserve_dec_reg`` to 1 instead of 0. The register
corrects the reserved-slot sum for an admission of the cycle before, and its
reset value is read only in the first cycle after reset. Then no admission
is in stage 1 or 2, nothing is reserved and 224 slots are below the total,
so one more slot of margin changes no compare. ``dv/mutants/M109.ys``
matches ``jrt_intake`` against the mutant's copy as for M68, with the flag
and the two margins it feeds (``view_margin`` and ``reserve_margin``) left
unmatched (``dv/mutants/M109.names``). The SAT pass looks one cycle back
from every matched signal. Where that cycle is a reset, the counts are at
their reset values too, and otherwise both flags come from the same
``reserve_dec_next``, so every compare of a margin agrees and all 21,837
matched signals are proved. It takes about six minutes and 0.7 GB. Against a
copy that loads the flag with 1 in every cycle it fails on 18 signals of the
margin compares, as it should.

M80 resets the leaf issue timestamp (``now_reg`` in ``jrt_leaf_pick``) to
all ones, so the mutant's timestamp runs one behind the design's. The
timestamp is read only as the stamp written into the reissue queue and in
the age ``now_reg`` minus a stamp read back, and the queue only reads words
written after the reset, so the offset cancels in every age.
``dv/mutants/M80.sby`` runs both copies in ``jrt_leaf_pick_miter`` from a
reset and asserts that every output agrees, with the offset, the equal
queue pointers and the head register as invariants for k-induction. Two cuts
keep the job small. The hold lists and hold scheduler are the same files in
both copies, so the gate copy takes the gold copy's outputs, which are left
free, and the miter asserts that their inputs agree. The two queue RAMs are
replaced by one RAM model with the read and write behaviour that
``jrt_ram_1r1w`` documents. It holds the gold copy's words, and the gate copy
reads them with the stamp one lower. That is what the gate copy's own RAM
would return, because the miter asserts that the gate copy writes exactly
those words and reads only words written since the reset (checked for any
one word, chosen by the solver, so for every word). Yices proves it in a few
seconds. Against a copy that also stamps the queue with ``now_reg`` plus one
it fails, and against the design itself it fails on the offset, as it
should. A first version that asserted the written words one by one, 256
invariants, ran for over five minutes without an answer.

M69 writes the link of the divide list's tail in every cycle in which the
list keeps a slot, not only when a slot joins, and the link of the old tail
when a slot joins an emptied list. The tail's link is read only once another
slot has joined behind it, and that join writes the link in both copies, so
the extra writes are never read. The link arrays differ in reachable states,
so the matched-name induction of M68 cannot show it. ``dv/mutants/M69.sby``
runs both copies in ``jrt_hit_list_miter`` from a reset and asserts that
every output agrees. The miter keeps a shadow of the list: which slots are
in it, the place each took in the order of joins and which slot holds each
place. For one slot, chosen freely by the solver and fixed for the run, it
checks that a slot in the list lies between the head and the tail, owns its
place and links to the slot that joined next, the same in both copies,
unless it is the tail. The step from one head to the next needs the same
property for the old head, which is assumed one cycle late. That is sound,
because in the first cycle in which any slot broke the property, the check
on that slot would fail. The miter assumes the list's protocol (a slot that
joins is not in the list, the head leaving in that cycle included, two
joining slots differ, and the list holds at most 256 jobs), and the kinds,
which have no reset, start equal in both copies. Yices proves it in about
100 s. Against a copy that links the two joining slots the wrong way round,
and against the copy of M68, it fails, as it should. Our first versions
checked all 256 slots at once, and one counted the slots in the list, and
none of them gave an answer within ten minutes with Yices, Bitwuzla or Z3.

Waived mutants
~~~~~~~~~~~~~~

Two rows are waived, which is as many as the requirements allow.

M118 walks the contexts of ``jrt_intake_limit`` downwards (0, 15, 14 and so
on) instead of upwards. ``doc/arch/intake.rst`` says only that the divider
works through the contexts in turn and that a limit may lag its
configuration by up to 130 cycles. Both orders rewrite every limit every 112
cycles, which ``test-intake`` checks with its 130-cycle lag, so a test that
fixed the order would take its expected values from the RTL. The two orders
give different limits for a few cycles after a reset or a weight change, so
the row is not equivalent either, and it is waived as a fault that the
specification allows.

M75 sets the unwritten bits of the instance entry's control write in
``jrt_inst_ctrl`` to ones, which makes the leaf index 7 instead of 0. The
ray leaves the instance step at a node, and box writeback and the pop write
the leaf index with every next pointer before leaf issue or a commit step
reads it, so we expect it to be equivalent at the top level. A proof of
``jrt_inst_ctrl`` alone fails, because the entry write differs at its port
whenever a ray enters an instance, and the only module that holds both the
write and the leaf readers is ``jrt_top`` (191,985 flip-flops after
synthesis), which is beyond our Yosys and SymbiYosys proofs.

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys. Each harness
instantiates one unit at a small size, set through the unit's parameters,
drives its inputs freely under the assumptions listed below, and states its
properties as immediate assertions, which is the form Yosys accepts. A proof
that fails, times out or ends undecided fails the target. The three proofs
below are unbounded, so their properties hold in every reachable state of
the harness, and a cover check of the scheduler harness runs beside them.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Assumptions
     - Depth
   * - ``slot``
     - ``jrt_ready_lists``, 8 slots, 4 contexts, one skid source, the
       priority lane and the return to the front
     - A slot leaves the lists only if it is in them and only from the front
       of its own list, the arbiter hands on the oldest entry of the skid
       buffer, a held slot is in one place at one position, a list is ready
       exactly while it holds rays
     - Only free slots are enqueued or returned, only ready lists are
       dequeued
     - Unbounded
   * - ``mshr``
     - ``jrt_mshr``, 4 MSHRs, 16 contexts, with the drop of unsent reads
     - One read per allocation for its own line and context, release only
       after the walk with no chained ray left, closed and context outputs,
       free MSHR and per-context held counts, and a drop only of an unsent
       read of a resetting context in a cycle without a fill
     - Allocation takes the offered free MSHR, never the line of a busy MSHR
       of the same context (the lookup's merge rule) nor its way, rays join
       a chain before its walk and leave it at most once, fills follow reads.
       The resetting contexts are free in every cycle, and a drop closes its
       MSHR as the node cache does.
     - Unbounded
   * - ``sched``
     - ``jrt_sched`` with ``jrt_sched_paths`` and two paths beside the
       context lists (a reissue queue and held records), 4 of 16 contexts
       used, every list and path a queue of two rays, escalation age 4,
       10-bit ages
     - Every ray issues within 16 cycles in which the pipeline is not
       stalled, and at most one ray issues per cycle
     - A ray joins a queue with room, at most one per queue and cycle, and
       ages from the cycle it joins. Weights and charged contexts are free in
       every cycle, every path issue is charged, and a stall lasts at most
       31 cycles in a row.
     - Unbounded

All three proofs use k-induction with the bitwuzla solver.

The scheduler proof covers the order of the box pipe, where
``jrt_sched_paths`` sets the box reissue queue beside the scheduler's pick.
The harness gives ``jrt_sched_paths`` two paths, and the box pipe uses it with
one. The leaf pipe's order is ``jrt_leaf_pick``, which takes its own turns
among the leaf scheduler's pick, the fill reissues and the held records and
has no proof. Its rules are asserted by ``escalation_takes_oldest`` and
``turn_within_two`` in ``jrt_leaf_pick_chk`` in every top-level test, and
``test-leaf-pick`` runs it alone. The setup order, with object-space rays
ahead of world rays, has no proof either. No proof includes ``jrt_spill``.

The scheduler harness follows every ray, not only the heads. Each context
list and each path is a queue of two rays, and every ray keeps its age (every
cycle since it joined) and its wait (the cycles since then in which the
pipeline was not stalled). The scheduler sees the age of each list head, so a
ray that reaches the head behind an older one can arrive there already past
the escalation age. The bound of 16
is the escalation age and one cycle for each of the 12 rays the harness can
hold. The argument is the escalation backstop alone. Once a ray has waited
the escalation age, every unstalled cycle issues a ray at least as old as it,
and rays that join later are younger, so it waits at most one cycle for each
ray that was at least as old when it reached the age. The deficits, the
round-robin pointer and the turns of the paths do not enter the bound.

The harness asserts these invariants on its ray model, and with them the
induction closes at a length of two:

- every queue is packed toward its head and strictly older toward it,
- a ray's wait is at most its age, and its age is at most 32 times its wait
  plus the stalls of the current run, so no age saturates,
- a ray at the escalation age or older has a wait that, added to the number
  of other rays at least as old, stays below the bound.

None is needed on the state of ``jrt_sched``. Its candidate registers and
last pick are written from the cycle before, so an induction of two cycles
sees them consistent with the ages, and the deficits, the round-robin
pointer and the turn of the paths may hold any value without changing the
bound. The run took
119 s of wall time (95 s of process time) and, in a second run beside a
simulation, 139 s (110 s), on a machine loaded about three times over. The harness keeps 10-bit ray ages, and a stall run is
limited to 31 cycles, longer than any pause the wait budget states, so that
no age can reach 1,023 and saturate. With stalls of any length the
scheduler's ages do saturate, equal ages are then broken by context number,
and an old ray can lose every tie, which is one reason the wait budget
bounds every pause.

To show that the assumptions leave the harness room to reach the cases the
proof is about, ``sched_cover.sby`` runs the same harness as a cover check
to 12 cycles, in ``make formal`` too, and fails if a cover point is not
reached. It reaches an escalated list pick and an escalated path issue at
cycle 6, a head that arrives past the escalation age at cycle 7, and a wait
of 8 unstalled cycles at cycle 11, in 109 s of wall time.

To see that the invariants do not hide a fault, we ran the harness on two
faulty copies: ``jrt_sched`` without escalation of the last-picked context's
new head, and ``jrt_sched_paths`` giving a path precedence only when it is
two cycles older than the scheduler's candidate. Both fail the induction step
on ``wait_and_rays_ahead`` and ``wait_bounded`` after 10 s of process time.

The MSHR properties alone are not inductive, so the harness also asserts
invariants that tie ``jrt_mshr`` to its shadow: busy, closed and walked flags
and chain counts equal, the context, line and way of every busy MSHR equal,
an unsent read in at most one of the pending set, the offer register and the
drop stage, and no two busy MSHRs on one set and way. With them the induction
closes at a length of three, and SymbiYosys checks the base case to its
default of 20 cycles. The run took 216 s of wall time (106 s of process
time) on a machine loaded about twice over. ABC's ``pdr`` was still opening
frames after 16 minutes on the same harness, without the invariants, and was
stopped. To see that the invariants do not hide a fault, we ran the harness on
three faulty copies of ``jrt_mshr``: a drop that ignores a fill in its cycle,
a release that ignores the chain count and a drop stage that leaves its MSHR
in the pending set. None passes. The first gives a counterexample four
cycles from reset (base case to 10 cycles), and the other two fail the
induction step at a length of three (base case to three cycles).

The slot harness follows every slot, not a single watched one. For each slot
it keeps whether the slot is listed, in which list, and how many rays are
ahead of it, and it keeps the two entries of the skid buffer. The properties
then say that a dequeue returns the slot with no ray ahead of it in the
dequeued list. A slot returned to the front has none ahead of it, and every
slot of its list moves one place back. To make the properties inductive the
harness also asserts that the list registers agree with that shadow: the
head is the listed slot with none
ahead, the tail the one with ``length - 1`` ahead, the cached successor (when
its list was not dequeued in the cycle before) the one with one ahead, and
the link entry of every listed slot that is not a tail names the slot one
place further back. Each list length equals the unit's count, positions in a
list are distinct, and the list lengths and skid entries add up to the slots
held. The skid FIFO's count, pointers and the entries it holds match the
shadow too. A list register is checked by looking up the slot it names in
the shadow, rather than by counting the members of its list. With these the
induction closes at a length of one.

At 8 slots and 4 contexts the proof took 1,040 s of wall time (424 s of
process time) on a machine with a load average near 20. A whole ``make
formal`` with two runs at a time took 11 min 40 s of wall time and 637 s of
process time on a machine loaded about three times over, with 272 s of
process time for the slot proof, 134 s for the MSHR proof, 158 s for the
scheduler proof at an induction length of three and 71 s for its cover
check, so it stays within the CI budget on two cores.
On the RTL of commit 8a948b1, ``make formal PROOF_JOBS=2`` passed all four
jobs in 561 s of wall time on a machine with a load average near 20. The slot
proof took 389 s (265 s of process time), the MSHR proof 132 s (80 s), the
scheduler proof 170 s (94 s) and its cover check 156 s (58 s).
The old harness, which followed one watched slot and left PDR to find the
invariants, was stopped after eight minutes of ``pdr`` at this size. So was
k-induction on a shadow that kept each list as an ordered array and counted
the copies of every slot, after four minutes in the induction step. With four contexts a
dequeue, the priority lane, the arbiter and a return to the front can each
change a different list in one cycle, which two contexts cannot show.

To see that the invariants do not hide a fault, we ran the harness with
mutant M16 applied (the cached successor refreshed whenever a list is not
empty). The induction step fails on ``next_matches`` after 5 s of process
time.

The same rules run as concurrent assertions in every top-level test. In
``jrt_top_chk`` these are list membership (a slot joins a list only from
outside and only a member is picked), one read per MSHR allocation, and no
MSHR release while its chain holds rays. The merge rule assumed of the
lookup is checked there by ``line_unique`` in ``jrt_node_cache_chk``.

The slot owner checker in ``jrt_top_chk`` follows every held slot from its
admission to its release, and a held slot must be in exactly one place in
every cycle. A slot in two places fails ``place_owner_onehot`` and a held slot
in none fails ``slot_not_lost``, both in the cycle it happens, so the checker
needs no time limit. This rests on every hand-off between units passing
through a register or queue that the checker follows. The places are these:

- intake's setup queue, the setup lists, setup issue (from the pick through
  the REQ read and the world queue) and ``jrt_setup`` up to its return to the
  box list,
- the deep and shallow box lists, the leaf lists, the box, leaf, pop, finish,
  end and resume queues with their output registers, and the box and leaf
  reissue queues,
- the box and leaf lookups (stage A to the lookup result), the box pipe, box
  writeback, the leaf line queue, the triangle issue register and the
  triangle pipe,
- the hold queue of instance records waiting for room, the instance queue,
  the instance step (REQ read and transform) and the object queue,
- commit's compare, its step register, and its divide list, job entries and
  refresh pipeline taken together, and the HIT read that a resume makes
  before it reaches commit,
- the stack pop, the fill wait, the fill trackers up to the landing, the
  landed ray on its way back to the pop queue, and the stack's end register,
- the node cache lists (MSHR chains, miss-wait lists and their output
  queues), the parked set, and the result unit from the commit handshake to
  the release.

A place of one register is followed through its valid bit. Every other place
is a set of slots kept from the unit's own entry and exit handshakes. A slot
must enter it from outside and only a member may leave, and wherever the unit
keeps a count (a FIFO count, free credits, busy job or setup entries, valid
pipeline stages, fill trackers in use) the set must hold exactly that many
slots. The checker reads these counts and depths through hierarchical names,
so a deeper queue needs no change in it. The lookups and pipes are matched
against their valid stages in the same way. In the node cache lists it also
checks that the walker takes a ray only from the list it works on and that a
walked chain leaves no ray behind.

We planted one-shot faults in a copy of the RTL to see each check stop a
top-level run. A slot put in a second place (at setup entry, at the line
queue, at a commit job) failed ``place_owner_onehot``, a slot dropped (at
setup writeback, at a leaf end, at a fill landing) failed ``slot_not_lost``,
an object-space ray missing from its queue failed ``set_size_match``, and a
job that recorded the wrong slot failed ``set_enter_exit``.

Two further faults, kept in ``dv/checker_faults.tsv``, show the check that
follows the box reissue queue and the check on the release each stopping a
run. ``make checker-faults`` runs them outside CI with ``scripts/mutants.py``,
which applies each row to a copy of the RTL, builds the copy at ``-O0`` and
runs the row's test. A row counts as killed only when the assertion it names
is the first to fail, and the target fails otherwise.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - First failure
   * - C1
     - ``jrt_top.v`` passes leaf replays to the box reissue queue too
       (``s_reissue_valid`` of ``u_box_ctrl`` becomes ``replay_valid &&
       replay_chained``)
     - ``make top-short-drain``
     - ``reissue_followed``
   * - C2
     - ``jrt_result.v`` marks a slot for release after every record it
       reads, ANYHIT records included (``if (read_valid_reg)`` in place of
       ``if (read_final)`` at ``release_reg``)
     - ``make top-short-resume``
     - ``release_held_slot``, at the release of the first parked ray, whose
       slot has no final result record

The box reissue queue can hand a slot on in the cycle after it arrives. When
a mistaken leaf replay goes at once, ``set_enter_exit`` fails in the same
cycle as ``reissue_followed`` and is reported first, which is what the short
random, stack, saturated and resume tests show with C1. In the short drain,
deep-share and counters tests the first mistaken replay waits a cycle for its
turn, so ``reissue_followed`` stops the run, and C1 runs the drain test.
On commit 633ec08 both rows were killed, in 422 s of wall time with two rows
at a time.

The checker leaves some things out. It follows slots, not what they carry,
so a ray whose data is corrupted in a place is caught only by the result
checks. It does not check that a slot ever leaves a place, which is left to
the wait checker and the testbench's cycle watchdog. The box and leaf reissue
queues keep no count, so for them it checks only that every waiting slot is
followed.

The scheduler bound also runs as ``head_wait_bounded`` in
``jrt_sched_chk``, on all three schedulers. A wanted context must be picked
within ``ESC_AGE`` + 2 x 16 cycles in which the pick can be taken. A head
that takes over without a pick starts its own count again. The checker sees
only heads, not the rays behind them, so at the top level a head that
arrives older than the escalation age, or a new ``ESC_AGE``, starts every
count again. The proof follows the rays behind the heads and needs no such
restart.

.. include:: arch/model.rst
.. include:: arch/harness.rst
.. include:: arch/measure.rst
