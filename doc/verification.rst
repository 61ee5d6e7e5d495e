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

Deliberate test bugs are listed in ``dv/mutants.tsv``. ``make mutants`` runs
the CI sample of them and ``make mutants-all`` runs all of them (see below). The protocol models of the cache and stack run under ``make
model``. Measurements of the requirements' targets are separate targets
outside CI, described in the performance measurements of the architecture
documents. ``make test-top-sweep`` runs the long form of every top-level test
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
   * - ``room_always``, ``done_never_waits``, ``list_in_order``,
       ``list_head_starts``
     - ``jrt_hit_commit_chk``
     - Commit takes a decision in every cycle, the done port never waits, and
       the divide list starts its jobs in joining order whenever an entry is
       free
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
the row there and runs the row's test on the copy, built at ``-O0``. The
product is never changed.

Drawing rows
~~~~~~~~~~~~

Every RTL file with a candidate line has two rows, except the two named
below. The RAM macro models (``fakeram*``, ``fakeregfile*``) hold none of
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

Draws only add rows. A row leaves the table only when its copy does not
build or its line is gone from the RTL. A line that has moved is found by
its text, and of several equal lines the one nearest the drawn line number
is taken. Rows M21 and M30 left this way when their lines in
``jrt_intake.v`` and ``jrt_regs.v`` were rewritten, and M39 and M108, which
reversed the step of the loops in ``jrt_box_delay.v`` and
``jrt_tri_delay.v``, left because Yosys never finished elaborating them.

The test of a row is its unit's own test. Files that only the top level
reaches (``jrt_box_ctrl``, ``jrt_sched_paths``, ``jrt_setup_ctrl``, ``jrt_leaf_ctrl``,
``jrt_leaf_pick``, ``jrt_inst_ctrl``, ``jrt_pop_ctrl``,
``jrt_finish_ctrl``, ``jrt_resume_ctrl``, ``jrt_slot_queue`` and
``jrt_top``) are tested by ``test-top``.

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
     - The row's proof in ``dv/mutants/`` shows that the fault cannot change
       what the design does. The reason is in the table.
   * - survived
     - The test passed. The row needs a test case that kills it or a proof.
   * - waived
     - The table gives a reason and there is no proof. At most two rows may
       be waived.
   * - not decided
     - The copy did not build, the test stopped without a failing check (a
       crash, or a generator that could not run), the test or proof ran past
       its wall-clock limit (20 minutes, and an hour for ``test-top``), the
       line is gone or the proof failed.

Both targets print one line per row with its outcome and time, write
``results.tsv`` in their build folder and end with the count of each
outcome. They fail if a row survives or is not decided, or if more than two
are waived.

The CI sample
~~~~~~~~~~~~~

``make mutants`` runs only the rows marked ``yes`` in the table's ``ci``
column. These are the 28 rows of the first draw that are still in the
table, which gave each unit its share of 30 with half of them in control
logic, and M109 and M124, which replace M21 and M30 in the same units and
kinds. The first draw's 30 rows took about 1,700 CPU seconds, which fits
CI's half hour on two cores beside the other targets, and on commit 8e102bc
the sample took 1,444 CPU seconds. The later rows are left to ``make
mutants-all`` because a fifth of them need the top-level model, which takes
about two minutes of two cores to build at ``-O0`` before its test runs, and
a unit row takes about a minute.

Results
~~~~~~~

``make mutants-all JOBS=2`` ran one row at a time, beside other work on the
machine, from commit 633ec08 with the M18 proof reading the
scheduler pick files. Each row copies the working tree when it starts, so a
row that started after one of the test commits 6c3c556, 1821537 and 4539fbd
ran with it. We stopped the run after 109 of the 143 rows, the proofs and M01
to M113. The other rows ran with ``scripts/mutants.py run --ids`` on commit
8e102bc: M114 to M137 in one batch, and M116, M117, M122, M123, M126, M127,
M135 and the new rows M138 to M149 as their tests changed. M124 ran in
``make mutants``. The top model builds of M90 and M129 were stopped by a
SIGTERM from outside the run, so both ran again with ``--ids``. M129
survived its test and was then proved equivalent. M137 ran past the
20-minute limit of ``test-stack`` and is not decided.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed
     - 121
   * - proved equivalent
     - 11 (M03, M13, M18, M68, M92, M94, M95, M103, M125, M129, M134)
   * - survived
     - 7 (M75, M93, M106, M112, M118, M128, M133)
   * - waived
     - 3 (M69, M80, M109)
   * - not decided
     - 1 (M137)
   * - not run
     - 0

Fourteen rows survived or stopped in earlier runs and are killed now by new
or stronger tests. M56 is killed by ``test-finish``, M70 and M71 by
``test-pick``, M81 by ``test-leaf-pick`` and M105 by the short counters test.
M43 and M44 stop the divider's clock and hung ``test-div`` until its
testbench got a cycle watchdog and a limit on outstanding requests. M67 made
the commit testbench index past its rays, which it now reports as a failure.
M117 stops the clock that the deep lists count a queued ray's ready cycle
from, and the deep lists test now stamps a deep and a shallow ray in the box
queue and checks each age at its first pick. M126 gives a tie for second
place in ``jrt_sched_oldest`` to the higher context, and ``test-sched`` now
checks the two oldest heads against a sort of 20,000 vectors. M135 never
picks setup entry 0 while another entry is free, and ``test-setup`` now
drives ``jrt_setup_pick`` with all 256 request vectors. The tie rule and the
lowest free entry are rules of those two modules. The architecture leaves
both open, and at the scheduler and setup ports the two faults only change
which of several equal choices is taken. M122 and M123 now fail checks of
``make test-intake``, and M90 fails result checks of ``top-short-random``
until the bench's watchdog stops it (85 failures and the watchdog at cycle
28,560 in our run).

M75 sets the unwritten bits of the instance entry's control write to ones,
which makes the leaf index 7 instead of 0. Every later move of the ray to a
leaf goes through the box or pop control, which write the leaf index with the
next pointer, so we expect it to be equivalent at the top level, but there is
no proof. M93 changes the area estimate with which ``jrt_ram_1r1w`` picks its
macro shape, so a wrapper may be built from another macro. Every shape stores
the same data, so no test can see it, and we have not proved which sizes it
changes. M112 clears the slots that ``jrt_box_ctrl`` shows as waiting in its
release order. That vector feeds only ``jrt_top_chk`` (the staging release
place of slot ownership), and the checker does not fail without it, which we
have not traced. M106 inverts a context compare in the leaf
escalation count of ``jrt_top``, M128 keeps ``jrt_sched_paths`` from ever
seeing an old path head, and M133 shifts the ages of the object-space queue
of ``jrt_setup_ctrl`` in every cycle instead of on a take. All three touch
only escalation, and the short random test has none (its wait checker counts no
escalation), so they need a top-level case that drives paths past the
escalation age and checks the escalation counters. M118 walks the contexts
of ``jrt_intake_limit`` downwards. Every limit is still rewritten every 112
cycles, which is all the limit's timing promises, so no check drawn from the
specification tells the two orders apart. The limits do differ cycle by
cycle after a reset or a weight change, so the row is not equivalent either,
and a waiver would be the fourth.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

A mutant whose fault cannot change the design's behaviour gets its reason
in the table and a proof in ``dv/mutants/``, named after the row. A proof is
an eqy script (``.eqy``), a Yosys script (``.ys``) or a SymbiYosys job
(``.sby``). The script runs the proof in place of the test and counts the
row as proved equivalent only when the proof succeeds. ``dv/mutants/M03.eqy`` checks the operand unpack of the
divider with the mutant's ``jrt_lzc`` against the design. It matches only
the ports, so eqy solves one combinational partition per output with the
SAT strategy, in a few seconds instead of the ten minutes of one partition
per internal bit. ``dv/mutants/M13.ys`` checks ``jrt_setup`` by induction
with Yosys's equivalence passes. The mutant's quotient count runs 0, 3, 2
where the design's runs 0, 1, 2, so ``dv/mutants/M13.enc`` matches each
count with its negative, and the multiplier, which is the same file on both
sides, is kept as one black box. These two proofs together take under a
minute on two cores.

M18 sets the stack's default top index to 7 instead of 0. That index only
picks the bank read when no entry was kept, so the fault changes
``m_pop_entry`` only while ``m_pop_found`` is low, and the entry has no
meaning then. The argument has two parts. First, ``dv/mutants/M18.ys``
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
induction over the whole state settles that, as for M13. The proof took
about two minutes and 2.5 GB on a loaded machine. Against a copy whose pop
returns the bank above the top index it fails on ``m_pop_entry``, and
against mutant M19 it fails too, as it should.

Second, the top level must never use the entry of a pop that found nothing.
The entry reaches only ``jrt_pop_ctrl``, whose control write and box and
leaf enqueues carry it, and ``pop_entry_found`` in ``jrt_top_chk`` asserts
in every top-level test that none of the three is valid without a found
pop. A control write lane of the ray buffer whose valid is low leaves its
slot unchanged, so the written data is then unused too, and
``idle_lane_writes_nothing`` in ``jrt_ray_field_chk`` and ``jrt_ray_seq_chk``
asserts that for every lane of every field group.

M68 resets the head of commit's divide list (``jrt_hit_list``) to 255
instead of 0. The list is empty after reset, and an empty list loads its
head from the joining slot in every cycle, so the reset value shows at
``m_slot`` and ``m_kind`` only while ``m_valid`` is low. ``dv/mutants/M68.ys``
checks ``jrt_hit_list_valid`` (a wrapper in ``dv/mutants`` that shows the
head only while ``m_valid`` is high) against the same wrapper around the
mutant's list, with the head register left unmatched. The shown head holds by
induction, because a head that is shown was either shown in the cycle
before or loaded then. The proof takes about 25 s, and against mutant M69 it
fails on the link array, as it should. ``jrt_hit_commit`` takes the head
only while ``m_valid`` is high.

M103 resets the output slot of ``jrt_slot_queue`` to 255 instead of 0, and
``dv/mutants/M103.ys`` proves it the same way, with the wrapper
``jrt_slot_queue_valid`` and six sources as in the end queue. The output
register is loaded with the pick in every cycle in which valid rises. The
queue's users take ``m_slot`` only while ``m_valid`` is high, or use it as a
control read address whose data is then unused. The proof takes about a
minute.

M125 resets the scheduler's first escalation candidate (``first_valid_reg``
in ``jrt_sched``) to valid. The register is read only in the first cycle
after reset, and then ``s_ready`` is low at every instance, because each
instance's ready bits come from ``jrt_ready_lists`` counts that reset to
zero (the box family ORs the box and deep lists' bits). No context is wanted,
so the candidate is dropped either way. ``dv/mutants/M125.sby`` puts both
copies inside ``jrt_sched_started``, a wrapper that holds ``s_ready`` low in
the first cycle after reset, and ``jrt_sched_miter`` starts them in reset
and asserts that every output agrees. PDR proves it in about three minutes
of CPU time. Against a copy that loads the candidate as valid in every cycle
the job fails within a minute, as it should. We first tried Yosys's
temporal induction (``sat -tempinduct``) with every register exposed, but
its base case also passed against that broken copy, so we do not use it.

M134 sets the default index of ``jrt_setup_pick`` to all ones. The index
differs only while no request bit is set, and then no setup entry is free,
``s_ready`` is low and ``jrt_setup`` takes no ray. ``dv/mutants/M134.ys``
compares ``jrt_setup_pick_found`` (the pick at setup's size of eight, with
the index shown only while ``m_found`` is high) on both sides by SAT.

M129 starts the search for the oldest path head of ``jrt_sched_paths`` at
the largest age instead of zero. The start value is read only while no path
head is valid, and then no path can be old, so the outputs never differ.
``dv/mutants/M129.ys`` matches the two copies at box issue's size (one path,
11-bit ages) with the oldest age left unmatched, and SAT with induction over
the turn register settles every output in a second. Against the copy of
M128, which never marks a path head as found, it fails.

M92, M94 and M95 are in the RAM wrappers. ``jrt_ram_sp`` is used only at
256 words of 256 bits (REQ and CAND of the ray buffer), where one macro row
holds the whole depth, so the row decode that M94 and M95 change is never
elaborated. M92 takes the padded branch of ``jrt_ram_1r1w`` when the tiles
are exactly as wide as the data, and the pad is then empty.
``dv/mutants/M92.ys``, ``M94.ys`` and ``M95.ys`` prove the wrappers at
that size with the macros as black boxes. M92's proof covers the ray buffer's
size only. The other sizes either pad in both copies or have no pad, so the
same argument holds, but no proof was run for them.

Waived mutants
~~~~~~~~~~~~~~

Three rows are waived as equivalent without a proof, one more than the
requirements allow, so ``make mutants-all`` fails until one of them gets a
proof.

M109 resets intake's ``reserve_dec_reg`` to 1 instead of 0. It survives
``make test-intake``. The register corrects the reserved-slot sum for an
admission of the cycle before, and its reset value is read only in the first
cycle after reset, when no admission is in stage 1 or 2, nothing is reserved
and 224 slots are below the total, so one more slot of margin changes no
compare. An induction over the whole unit would need that invariant. A
SymbiYosys PDR job in the style of M125, with both copies started from their
reset state, was tried on the whole unit and stopped after four minutes, still
in its netlist preparation (two copies of the 256-slot unit), so the row stays
waived. We also tried a one-cycle check in Yosys with every flip-flop turned
into an input and an output (``expose -evert-dff``) and the reserve registers
tied to their reset values. Our Yosys build leaves the flip-flops in place
under that option, so the check passed even against a copy with the free
count tied to zero. It proves nothing and is not used.

M80 resets the leaf issue timestamp (``now_reg`` in ``jrt_leaf_pick``) to
all ones. The timestamp is read only as the age ``now_reg`` minus a stamp
taken from it, and every stamp in the reissue queue is taken after reset,
so the offset cancels in every age. A Yosys encoding map would have to pair
every stamp of the 256-entry queue with its offset value, which is too large.

M69 writes the link of the list's tail in every cycle in which the list
keeps a slot, not only when a slot joins. The tail's link is read only once
another slot has joined behind it, and that join writes the link again, so
the extra write is never read. The link array differs from the design's in
reachable states, so the matched-name induction used for M68 cannot show it.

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
