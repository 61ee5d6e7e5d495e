Performance measurements
~~~~~~~~~~~~~~~~~~~~~~~~

The four targets of the requirements are measured on the whole block in the
top-level testbench, from the ports and the registers only, with all four
request ports driven as saturated cores. Every measurement checks each ray it
sends against the reference model, exactly as the tests do, and gives no
figure when a result is wrong, the watchdog fires or a saturated port ever had
no ray to offer. The measurements live in ``dv/tb/jrt_measure.cpp`` and build
their own Verilator model next to the one of the tests. They are kept out of
CI, and each exits non-zero and prints the miss when its target is missed.

.. list-table::
   :header-rows: 1

   * - Target
     - Make target
     - Requirement
   * - Throughput
     - ``make measure-throughput``
     - At least 0.8 box-node tests per cycle, coherent primary rays, a
       4,096-triangle closed mesh, warm cache
   * - Fair sharing
     - ``make measure-fairness``
     - Every context's share of box issues within 5% of ``weight / W`` over
       10,000-cycle windows
   * - Isolation
     - ``make measure-isolation``
     - A victim on disjoint ways keeps at least 90% of its solo completion rate
       against three aggressors
   * - Bounded wait
     - ``make measure-wait``
     - A ready ray issues within 511 cycles
   * - Bounded wait with every hit parked
     - ``make measure-parked``
     - A ready ray issues within 511 cycles
   * - Bounded wait through two instances
     - ``make measure-instances``
     - A ready ray issues within 511 cycles

Load
^^^^

Each core holds rays of every context it serves and keeps at least four of
each context waiting, so its valid is high in every cycle and every context
gets its turn in the rotation (see the saturated core in the harness). A ray
refused with RETRY goes to the back of its context's queue on the same port.
The bench counts the cycles in which a port had nothing to offer over each
measured span, and a figure counts only when that count is zero.

The wait scenes are random soups of 96 triangles with two triangles per leaf
(about 120 records), one per context, and the fairness scenes are described
below. The cache ways and
the 32 AXI caps are split evenly over the active contexts (at most eight each,
and with fifteen contexts two share each way), and no context has a minimum
slot quota. Rays are drawn again when the model
shows that their stack would need more than the eight entries kept on chip, so
spill and fill play no part in these figures.

Every measurement prints, for each context, the box and leaf issues per
finished ray from the BOX_ISSUES, LEAF_ISSUES and RAYS_DONE counters, next to
the box steps, triangle tests and divides the model needed for the same rays.
An issue count far above the model's steps means that rays are issued, fail for
lack of a resource and are issued again.

Fair sharing
^^^^^^^^^^^^

Four cases run from reset, every context on every port: weights 1, 2, 3 and
6, weights 1 and 15, weights 15, 15, 15 and 1, and sixteen contexts at 1 to 15
and 15.

The requirement measures the shares on a warm cache where every context keeps
a ready box ray, so the box pipe has to be the busy resource and every
context's nodes have to stay in its ways. With sixteen contexts two contexts
share each way, which leaves each of them 32 lines. Every context therefore
walks a layered scene (``SceneKind::kLayers``): 72 small triangles spread
over a 16 x 16 square, one per depth, built as a chain with one inner child and
three one-triangle leaves per node. The 24 nodes are the first 24 records, and
every inner box covers nearly the whole square, so a ray sent from above the
scene to a random point below it visits about 23 nodes and enters a leaf on
about one ray in a hundred. At three divides per ray, setup needs only about
0.04 rays per cycle to keep the box pipe busy. Contexts 8 to 15 place their
scenes 2 KiB above the others, in the other half of the sets. The same scene is
used for every case, so the figures of the four cases compare directly.

The ports cannot show whether a ray in the block is ready for a box test, but a
context with no ray in the block certainly has none, so the measurement
prints, as its count of cycles without a ready box ray, the measured cycles in
which each context had no ray accepted and unanswered. After 20,000 cycles of
warm-up the testbench reads every context's BOX_ISSUES at the edges of eight
consecutive 10,000-cycle windows. A read takes two cycles and every edge reads
the contexts in the same order, so each context's count spans exactly 10,000
cycles. The share of a context is its count over the sum of the counts, and
the figure is the largest deviation from ``weight / W`` over every window and
context, relative to ``weight / W``. Consecutive windows are measured, not
every sliding window.

A case that misses 5% is printed again as a case for the box scheduler: its
seed and weights, and for every context the expected share, the share over all
windows, the share and deviation in its worst window, and its cycles without a
ray in the block.

The soups used before (96 triangles, and 20 with sixteen contexts) took about
five and two box steps per ray. With sixteen contexts setup was then the busy
resource, the box pipe issued only 0.74 per cycle and the shares followed the
admissions rather than the box scheduler.


Throughput
^^^^^^^^^^

The mesh is a tetrahedron subdivided five times (4,096 triangles) with its
vertices pushed onto a sphere of radius 8 and displaced along the radius by a
polynomial of the direction, by at most 6%. Vertices are shared by index, so
the mesh is closed. The camera sits 24 units from the centre and its
128 x 128 image lies inside the silhouette, so every primary ray hits. The
BVH has four triangles per leaf. One context of weight 15 and an AXI cap of
17 runs alone, and each core keeps sixteen rays waiting, taking pixels in
order and the ports in turn.

The first pass warms the cache. The measured span starts when an eighth of the
second pass has been sent and ends when the last ray of that pass is sent, so
the cores are saturated throughout. The figure is the model's box steps of the
rays finished in the span over its cycles. BOX_ISSUES over the same cycles is
printed beside it, as are the divides per ray, divider utilization (divides
over one per cycle), box and leaf issues per finished ray and the miss rate
(AXI reads over box and leaf issues).

The grid of the earlier measurements (a 64 x 32 heightfield of 4,096
triangles under a 128 x 128 camera) is measured the same way and printed
beside the mesh, but is not judged. Every grid ray visits the fewest nodes a
BVH allows, so the divider's six quotients per hitting ray set that figure
rather than the box pipe.

Isolation
^^^^^^^^^

The victim (context 0) has ways 0 to 3 and a soup of 48 triangles whose rays
are aimed at its triangles. The three aggressors have ways 4 to 7 and soups of
2,048 triangles, far larger than their ways, and aim random rays at random
triangles. Every context has an AXI cap of 8. The aggressors run on saturated
cores on all four ports. The victim keeps 4, 8, 16 or 32 rays open, sent on
the ports in turn, and runs once with weight 1 (equal weights, a share of 1/4)
and once with weight 4 against aggressors of weight 1 (a share of 4/7).

A ninth case makes the aggressors miss on most of their lookups. Each walks a
soup of 8,192 triangles through one way of its own (ways 4, 5 and 6), against
a victim of weight 1 with 8 rays open. A ray that misses is issued again after
its fill, so the case takes the aggressors' lookups as their box and leaf
issues less their reads, and their miss rate as reads over those lookups.
Issues that found no free MSHR or way count as lookups too, so the rate errs
low. The case has no figure unless the rate is at least one half, and ``make
measure-isolation-missing`` runs it alone.

Each case runs twice from reset with the same seed, once with the aggressors
idle but RUNNING and once with them firing. The victim's completion rate is
the change of its RAYS_DONE over 30,000 cycles after 10,000 cycles of warm-up.
The solo run also gives the victim's own use of the box pipe and the leaf pipe
(its issues per cycle) and of the divider (the model's divides for its
finished rays over one per cycle). A case is judged only when all three are
inside the victim's weighted share, because no share-keeping scheduler can
give a victim more than its share once the aggressors compete for a resource.
The measurement prints the other cases with the resource they exceed.

Bounded wait
^^^^^^^^^^^^

The wait checker bound into the top level times every ready ray in the setup,
box and leaf lists from the cycle it becomes ready to the cycle it issues. At
the end of the simulation it prints the largest wait and the issue count of
each list and the number of escalations. The measurement runs it with
``+wait_report_only``, so a violation is counted instead of stopping the run,
and then judges the figures itself. Missing checker lines give no figure.

Three cases run from reset for 50,000 measured cycles after 10,000 of
warm-up, the worst weight sets of the wait budget: weights 15, 15, 15 and 1 on
four contexts, fifteen contexts with weights 1 to 15, and sixteen contexts
with weights 1 to 15 and 15. Their rays are aimed at triangles, so all three
lists are busy.

Each case prints the largest wait of every path that the checkers report,
under these names:

.. list-table::
   :header-rows: 1

   * - Path
     - Checker line
   * - setup, box, leaf
     - ``wait-check: list=setup``, ``list=box``, ``list=leaf``
   * - deep
     - ``wait-check: deep``
   * - box reissue, leaf reissue
     - ``wait-check: path=box-reissue``, ``path=leaf-reissue``
   * - held records
     - ``wait-check: path=held``, else ``held record`` in the ``bound-check``
       line of the held-record row
   * - object-space
     - ``wait-check: path=object``, else ``object queue`` in the
       ``bound-check`` line of the setup row
   * - finish, any-hit
     - ``commit-list: finish`` and ``anyhit`` (``commit-turn`` before the
       divide list)

A case passes only when no path, commit's divide list included, waits past
511 cycles. A path that no line reports is printed as not reported. The case
has no figure when the setup, box or leaf line is missing, and it fails when
any of the four ``path=`` lines is missing, because that path was not judged.

Box shares against the weights and each context's ESCALATIONS over the
measured cycles are printed beside them. ESCALATIONS counts a context's
escalations in all three schedulers together, so the split by pipeline comes
from the wait checker, which prints one line for each pipeline and context
that escalated during the whole run:

.. code-block:: text

   wait-check: escalations pipe=box ctx=3 count=17

The measurement prints a count for every pipeline and context, zero where no
line was printed. Without the ``path=`` lines the checker is taken to be one
that does not print the split, and the split is printed as not reported.

The two figures cover different spans, so they do not agree: in ``make
test-top-instances`` context 0 shows 12 escalations over the 10,000 measured
cycles and 45 in the checker's lines for the whole run (15 setup and 30 leaf).
After the run has settled, each context's ESCALATIONS is read once more. No
context is reset in these runs, so that value covers the whole run, and it
must equal the sum of the context's checker lines over the three pipelines.
A difference is printed and fails the case, in ``measure-wait``,
``measure-parked`` and ``measure-instances`` alike.

Parked hits
^^^^^^^^^^^

``make measure-parked`` runs four contexts with weights 1, 2, 3 and 6 on
saturated cores, each with a soup of 96 triangles in leaves of four. Every ray
is FORCE_NON_OPAQUE and aimed at a triangle, and every candidate is answered
with ignore, so every hit parks and the ray walks on. After 10,000 cycles of
warm-up it measures 30,000 cycles and prints the leaf and box issues per
cycle, the ANYHIT records, and the largest wait per path, resumed rays among
the leaf rays, with the finish and any-hit waits of the commit checker. It passes when no wait passes 511
cycles. ``make test-top-parked`` runs it in CI with the wait checker asserting,
over 10,000 cycles after 5,000 of warm-up.

Instance entries
^^^^^^^^^^^^^^^^

``make measure-instances`` gives contexts 0 (weight 1) and 1 (weight 15) each
a scene of two instances of one 48-triangle soup, the second moved by 0.0625
in every axis. Rays are aimed at the triangles of the first instance and drawn
again until the model enters both instances, so every ray takes two
object-space setups. The measurement prints the largest object-space queue
wait and the largest wait per path, and passes when no wait passes 511
cycles. ``make test-top-instances`` is its short run in CI, like the parked
one.

Tests in CI
^^^^^^^^^^^

Three short runs of this setup are part of ``make test``. Each ends with the
idle checks of the other tests (FREE_SLOTS, FREE_MSHRS, IN_FLIGHT,
RAYS_DONE) and takes a few seconds once built.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-top-saturated``
     - The first fairness case on saturated cores for one window after 5,000
       cycles, held to the same 5%
   * - ``test-top-share``
     - The same weights under the older paced load, where each context keeps
       eight rays above its weighted slot limit ``ceil(224 * w / W)`` open and
       sends them on its ports in turn, held to 5% over one window. At both
       window edges every context must hold no more than its limit, and one
       below its limit must still have a ray outside the block to offer
   * - ``test-top-isolation``
     - A victim of 16 triangles on ways 0 to 3, warmed alone, reads nothing
       from memory for 4,000 cycles, then nothing while three aggressors on
       ways 4 to 7 miss, and keeps finishing rays

Results
^^^^^^^

These figures were measured on saturated cores on the RTL of commit be7cd23,
the head of release 1.0, whose RTL and measurement code are those of commit
f897705. Since commit 1730c71 the MSHR registers its probe answer, only a
release without a spill, a write or a drop pays back a staging loan, and the
ray buffer keeps an empty flag beside HIT, so a finish of a ray without a hit
needs no HIT read. Every measurement runs with the wait checker counting its
violations (``+wait_report_only``) and prints the checker's lines. Waits are
in cycles.

Every figure is the same as in its last run, on commit f897705 or 1730c71,
except the sixteen-context fairness case on seed 434, which now passes (see
below). Between those two commits the parked case moved, because of the
empty flag, and the throughput figures moved by at most 0.004 per cycle and
0.01 issues per ray. Fairness, isolation, instances and the three wait
cases give the same figures as on commits 1730c71 and 8a948b1. None of their
rays parks, and the wait checker's ``resumed`` line counts no issue in any
of them.

.. list-table::
   :header-rows: 1

   * - Make target
     - Case and figure
     - Target
     - Result
   * - ``measure-throughput``
     - Sphere, 0.876 box-node tests per cycle (0.881 box issues), 6.00 divides
       per ray, divider utilization 0.79, 6.70 box and 5.89 leaf issues per
       finished ray against the model's 6.66 and 5.75, miss rate 0.0034
     - 0.8
     - PASS
   * - ``measure-throughput``
     - Grid, 0.886 box-node tests per cycle (0.890 box issues), 5.91 divides
       per ray, divider utilization 0.82, 6.41 box and 6.52 leaf issues per
       finished ray against the model's 6.38 and 6.05, miss rate 0.0380
     - not judged
     -
   * - ``measure-fairness``
     - Weights 1, 2, 3, 6, largest deviation 0.06% of ``weight / W``, box
       waits up to 241
     - 5%
     - PASS
   * - ``measure-fairness``
     - Weights 1, 15, largest deviation 0.00%, box waits up to 234
     - 5%
     - PASS
   * - ``measure-fairness``
     - Weights 15, 15, 15, 1, largest deviation 0.32%, box waits up to 242
     - 5%
     - PASS
   * - ``measure-fairness``
     - Sixteen contexts at 1 to 15 and 15 (seed 34), largest deviation
       2.81%, box waits up to 252, ESCALATIONS 37,839 over the 80,000
       measured cycles
     - 5%
     - PASS
   * - ``measure-fairness CASE=4 SEED=131``
     - Sixteen contexts, seed 134, 5.55%. The weight-2 context gets 0.0140 of
       the box issues in window 2 against 0.0148
     - 5%
     - MISS
   * - ``measure-fairness CASE=4 SEED=231``
     - Sixteen contexts, seed 234, 2.83%
     - 5%
     - PASS
   * - ``measure-fairness CASE=4 SEED=331``
     - Sixteen contexts, seed 334, 5.54%. The weight-1 context gets 0.0070 in
       window 5 against 0.0074 and had no ray in the block for 75 cycles
     - 5%
     - MISS
   * - ``measure-fairness CASE=4 SEED=431``
     - Sixteen contexts, seed 434, 2.56%. The weight-1 context had no ray in
       the block for 18 cycles
     - 5%
     - PASS
   * - ``measure-isolation``
     - Judged cases keep 96.3% to 99.2% of the solo rate (weight 1 with 4 and
       8 rays open, weight 4 with 4, 8 and 16), and 100.1% with weight 1 and 8
       open against aggressors that miss on 0.54 of their lookups
     - 90%
     - PASS
   * - ``measure-wait``
     - Weights 15, 15, 15 and 1. Setup 126, box 241, leaf 24, deep 0, box
       reissue 3, leaf reissue 3, held records 0, object-space 0, commit
       finish 877, any-hit 0 and resume 0
     - 511
     - MISS (commit finish)
   * - ``measure-wait``
     - Weights 1 to 15. Setup 57, box 56, leaf 17, deep 0, box reissue 3,
       leaf reissue 2, held records 0, object-space 0, commit finish 2
     - 511
     - PASS
   * - ``measure-wait``
     - Sixteen contexts at 1 to 15 and 15. Setup 60, box 25, leaf 16, deep 0,
       box reissue 4, leaf reissue 3, held records 0, object-space 0, commit
       finish 2
     - 511
     - PASS
   * - ``measure-parked``
     - Weights 1, 2, 3 and 6, every hit parked. 0.864 leaf and 0.657 box
       issues per cycle, 5,529 ANYHIT records, setup 70, box 119, leaf 281,
       resumed rays 281, box reissue 3, leaf reissue 3, commit finish 9 and
       any-hit 9, 5 jobs on the list
     - 511
     - PASS
   * - ``test-top-parked``
     - The short run of the same case (seed 37). 0.865 leaf and 0.660 box
       issues per cycle, setup 70, box 119, leaf 281, resumed rays 281,
       commit finish 9 and any-hit 9, 5 jobs on the list
     - 511
     - PASS
   * - ``measure-instances``
     - Weights 1 and 15, two instances per ray. Setup 264, object-space 14,
       box 16, leaf 299, held records 299 (row 418), box reissue 4, leaf
       reissue 9, commit finish 13
     - 511
     - PASS
   * - ``test-top-instances``
     - The short run of the same case. Setup 264, object-space 12, box 11,
       leaf 299, held records 299
     - 511
     - PASS

On the layered scenes every context had a ray in the block in every measured
cycle of the fixed seeds, the box pipe issued 1.000 per cycle and the AXI
reads were 11 to 30 in each case, so the cache stayed warm. Rays took 21.6 to
23.4 box issues per finished ray against the model's 22.1 to 23.9 box steps.
The fairness figures are the same as on commits 1730c71, 8a948b1 and
72597e5, seeds 134 and 334 included. These scenes take about one leaf test
per hundred rays and no deep ray, so the leaf and staging changes of those
commits hardly reach them. A window holds only about 74 issues of the
weight-1 context, so 5% is four issues.

Seed 434 is the one figure that moved. On those commits it missed with
5.51%, with the weight-1 context at 0.0070 of the box issues in window 5
against 0.0074 and without a ray in the block for 88 measured cycles. On
commit be7cd23 it gives 2.56% in two runs, with 45 AXI reads, and the
weight-1 context is without a ray in the block for 18 cycles.

In ``measure-wait`` the wait checker counted no violation on any scheduler
path in the three cases, and ESCALATIONS stayed at zero over the measured
cycles. The escalations of the whole run, split by pipeline and context,
are these:

.. list-table::
   :header-rows: 1

   * - Case
     - Setup
     - Box
     - Leaf
   * - Weights 15, 15, 15 and 1
     - none
     - 6, all of context 3
     - none
   * - Weights 1 to 15
     - none
     - none
     - none
   * - Sixteen contexts at 1 to 15 and 15
     - none
     - none
     - none

The first case misses on commit's divide list alone. The list reached 147
jobs, and a finishing ray waited up to 877 cycles for its entry. We ran the
same case again on commits 1730c71 and be7cd23 on the model of ``make
measure-wait`` with the plusargs ``+case=1 +wait_report_only
+stated_bounds`` and the error limit raised.
The only assertion that failed was ``commit_list_row_511`` of
``jrt_hit_commit_chk``, in 9,656 takes of the list, and the longest of them
was slot 206 at 877 cycles. The row of the wait budget for that list is 1,344 cycles plus
pauses, which is itself past 511 cycles (see ``doc/interface.rst``).

``measure-parked`` and its short run ``test-top-parked`` pass, with
commit's divide list at 5 jobs and 9 cycles. They missed on that list from
commit 3fe4d44 to commit 1730c71. Every finish in this case is a miss, but
it still read HIT on the finish lane, and leaf issue's own HIT reads held
that read off, so the job at the head of the list held every job behind it
while the divider stood idle. On commit 1730c71 the list reached 202 jobs,
and with ``+stated_bounds`` the full case failed ``commit_list_row_511`` in
8,385 takes, the longest at 933 cycles (slots 86 and 188). Since commit
f897705 the ray buffer keeps an empty flag beside HIT, and a finish of a ray
without a hit becomes a MISS without the read. Run with ``+stated_bounds``
on commit be7cd23, the full case fails no assertion. Before that, the full
case gave 530 and 532 cycles with 130 jobs on commit 8a948b1 and failed in 7
takes, and 313 and 320 cycles on commit 92d6b14, where it passed. The short
run gave 377 and 402 cycles on commit d47647f, 530 and 532 from commit
3fe4d44 on, which returns a leaf RETRY to the front of its list with its
age, and 874 from commit 50b1d72 on.

Interleaved rounds
^^^^^^^^^^^^^^^^^^

Commit 2446076 moves the scheduler pointer on after every issue (see
``doc/arch/sched.rst``). The fairness measurement on that commit gives the
figures below. Escalations are the box escalations of the measured cycles as
the per-context lines print them, and the whole run's box escalations (the
wait checker's ``escalations`` line) follow in parentheses. Release 1.0 is
the result table above.

.. list-table::
   :header-rows: 1

   * - Case and seed
     - Release 1.0
     - Commit 2446076
     - Escalations
   * - Weights 1, 2, 3, 6 (seed 31)
     - 0.06%
     - PASS, 0.06%, box waits up to 241
     - 15 of context 0 in the whole run
   * - Weights 1, 15 (seed 32)
     - 0.00%
     - PASS, 0.00%, box waits up to 234
     - none
   * - Weights 15, 15, 15, 1 (seed 33)
     - 0.32%
     - PASS, 0.28%, box waits up to 241
     - 136 of context 3 in the whole run
   * - Sixteen contexts (seed 34)
     - 2.81%, 37,839 escalations
     - PASS, 2.82%, box waits up to 252
     - 1,823, of which 593 of the weight-1 and 1,169 of the weight-2
       context (4,200)
   * - Sixteen contexts (seed 134)
     - MISS, 5.55%
     - MISS, 6.20%. The weight-2 context gets 0.0139 of the box issues in
       window 2 against 0.0148
     - 1,752, of which 587 and 1,142 (3,993)
   * - Sixteen contexts (seed 234)
     - 2.83%
     - PASS, 4.18%
     - 1,847, of which 596 and 1,181 (4,303)
   * - Sixteen contexts (seed 334)
     - MISS, 5.54%
     - MISS, 5.54%. The weight-2 context gets 0.0140 in window 1 against
       0.0148, and the weight-1 context is 5.39% off in window 2
     - 1,691, of which 593 and 1,098 (3,668)
   * - Sixteen contexts (seed 434)
     - 2.56%
     - PASS, 4.16%
     - 1,790, of which 591 and 1,173 (4,162)

Escalation falls from about half of the box issues to about one in fifty
with sixteen contexts, and no heavy context escalates any more. The light
contexts do not improve. The weight-1 and weight-2 contexts still issue
almost only by escalation, because their second and third rays wait past
``ESC_AGE_BOX`` at their share (the budget's reason, see ``doc/interface.rst``),
and every escalation is charged, so their issues in a window follow their
debt. Two of the five seeds still miss, now both on the weight-2 context.
We also ran a copy in which a context keeps its credit through a round while
its list is empty. It passed seeds 134 (4.16%) and 334 (2.85%) but missed
seeds 234 (6.19%) and 434 (7.47%), again on the weight-2 context, so it was
not kept.

Runs of the new cases
^^^^^^^^^^^^^^^^^^^^^

The cases added for the wait order were run on their default seeds on the RTL
of this release before the change (commit bbb9418) and on the main branch
after the commit divide list, the leaf path and the new admission rules had
landed (commit 92d6b14). The wait, parked and instance measurements and the
drain, outstanding, parked, instance and reset tests and ``make test-top``
gave the same results again on commit b4c3692, with the rest of the admission
and register changes. On commit 3950164, with the box path changes, weights
15, 15, 15 and 1 give setup 262, box 241 and leaf 22 with a commit finish of
591, ``test-top-instances`` passes with held records at 348, and
``test-top-drainweight``, ``test-top-parked`` and ``test-top-outstanding``
keep their results. Waits are in cycles, and the commit waits are those of
``commit-list`` (or ``commit-turn`` before the change) in the commit checker.
``+case=<n>`` runs one case of ``measure-fairness`` or ``measure-wait``, and
``make measure-fairness CASE=4`` passes it on.

.. list-table::
   :header-rows: 1

   * - Make target and case
     - Before the change
     - Commit 92d6b14
   * - ``measure-wait``, weights 15, 15, 15 and 1
     - MISS. Setup 102, box 222, leaf 41,569, 49 late rays, ESCALATIONS
       7,444, 7,409, 7,312 and 27, box shares 0.3300, 0.3287, 0.3402 and
       0.0011
     - PASS. Setup 86, box 259, leaf 35, held records 0, no escalation, box
       shares 0.3347, 0.3208, 0.3225 and 0.0220. Commit finish 938
   * - ``measure-wait``, weights 1 to 15
     - PASS. Setup 57, box 72, leaf 31, no escalation
     - PASS. Setup 57, box 34, leaf 33, no escalation
   * - ``measure-wait``, sixteen contexts at 1 to 15 and 15
     - PASS. Setup 60, box 43, leaf 20, no escalation
     - PASS. Setup 60, box 38, leaf 20, no escalation
   * - ``measure-fairness``, weights 15, 15, 15 and 1
     - PASS, 0.32%
     - PASS, 0.33%
   * - ``measure-fairness``, sixteen contexts at 1 to 15 and 15
     - MISS, 28.2%, 0.68 box issues per cycle
     - MISS, 264.0%, 0.74 box issues per cycle, the weight-1 context at
       0.0265 against 0.0074 and without a ray in the block for 255 cycles
   * - ``measure-isolation-missing``, victim of weight 1 with 8 open
     - PASS, keeps 97.3% with an aggressor miss rate of at least 0.55
     - PASS, keeps 101.7% with an aggressor miss rate of at least 0.54
   * - ``measure-parked``, weights 1, 2, 3 and 6
     - PASS. 0.540 leaf and 0.408 box issues per cycle, 3,620 ANYHIT
       records, setup 60, box 180, leaf 261, commit finish 0 and resume 3
     - PASS. 0.622 leaf and 0.471 box issues per cycle, 4,074 ANYHIT
       records, setup 70, box 153, leaf 132, commit finish 313, any-hit 320
       and resume 3
   * - ``measure-instances``, weights 1 and 15
     - MISS. Setup 66, object-space queue 43, box 16, leaf 923, 1,674 late
       rays, 11,401 escalations
     - PASS on the 511 cycles. Setup 265, object-space queue 13, box 16,
       leaf 430, held records 430, over the held-record row of 418

The same runs gave these results for the new tests, which CI runs:

.. list-table::
   :header-rows: 1

   * - Target
     - Before the change
     - Commit 92d6b14
   * - ``test-top-drainweight``
     - Fails. During the drain context 0 takes 26 and then 46 slots while
       context 1 still holds 210, and after the weight decrease both hold 256
     - Passes. Context 0 holds at most 14 slots during the drain and both
       hold at most 224
   * - ``test-top-outstanding``
     - Fails, AXI_OUTSTANDING one or two above the port count
     - Fails the same way
   * - ``test-top-parked``
     - Passes
     - Passes
   * - ``test-top-instances``
     - Fails, leaf wait of 515 cycles (slot 94)
     - Fails, held record of 430 cycles against 418 (slot 102)
   * - ``test-top`` with the first reset cycle checked
     - Passes
     - Passes

With sixteen contexts the soups of 20 triangles used on those commits took
about two box steps per ray, so setup was the busy resource and the box pipe
issued only 0.68 to 0.74 per cycle. The box scheduler then rarely had every
context ready and the box shares followed the admissions. Deeper soups did
not fit the one shared way of each context, and with leaves of one triangle
the deviation grew to 274%.

Isolation cases where the victim alone uses more than its weighted share are
printed but not judged. On commit 1730c71 the victim keeps 98.4% and 99.8%
with weight 1 and 16 or 32 rays open, and 97.8% with weight 4 and 32 open.

With fifteen contexts at weights 1 to 15 every context got between 0.038 and
0.098 of the box issues whatever its weight, and rays took 6.6 to 9.1 box
issues per finished ray against the model's 4.6 to 5.4 (commit 1730c71).
In this case each context has an AXI cap of 2 and one cache way, which it
shares with the context eight above or below it, so most of its rays wait on
misses and the box scheduler rarely sees every context ready. With weights
15, 15, 15 and 1 leaf issue never stops for commit, so the leaf lists drain
at up to one ray per cycle and no leaf pick is escalated.
