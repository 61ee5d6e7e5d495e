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
     - ``make measure-fairness``, ``make measure-fairness-sixteen``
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
which each context had no ray accepted and unanswered. After 15,000 cycles of
warm-up the testbench reads every context's BOX_ISSUES at the edges of eight
consecutive 10,000-cycle windows. A read takes two cycles and every edge reads
the contexts in the same order, so each context's count spans exactly 10,000
cycles. The share of a context is its count over the sum of the counts, and
the figure is the largest deviation from ``weight / W`` over every window and
context, relative to ``weight / W``. Consecutive windows are measured, not
every sliding window.

That count includes rays that are answered with RETRY, which never held a
slot, and a saturated core offers a refused context's rays so often that one
of them is nearly always on its way in or out. The measurement therefore also
prints, for each context, the longest run of measured cycles in which it had
no admitted ray in the block, and the longest such run that starts before the
measured cycles, counted from the context's first admission. Here a ray
counts from its acceptance to its final result and a RETRY not at all, and
each run is given with its first and last cycle after reset. A context that
admission refuses for thousands of cycles shows up in these runs, while its
count of cycles without a ray in the block can stay at zero.

A case that misses 5% is printed again as a case for the box scheduler: its
seed and weights, and for every context the expected share, the share over all
windows, the share and deviation in its worst window, and its cycles without a
ray in the block.

The soups used before (96 triangles, and 20 with sixteen contexts) took about
five and two box steps per ray. With sixteen contexts setup was then the busy
resource, the box pipe issued only 0.74 per cycle and the shares followed the
admissions rather than the box scheduler.

Sixteen contexts on larger triangles
""""""""""""""""""""""""""""""""""""

``make measure-fairness-sixteen`` runs the sixteen-context case (weights 1 to
15 and 15) on a second load. The chain is the same, 24 nodes over the 16 x 16 square with one inner
child and three one-triangle leaves each, but the corners of its triangles lie
up to 0.6 from their centers on each axis instead of 0.0625
(``SceneOptions::layer_size``). Rays start at random x and y in [-2, 2] at
z = 150 and point at random x and y in [-8, 8] at z = -100, the direction
being the target less the origin (``Aim::kPatch``). Every context has AXICAP
2 and way mask ``1 << (c mod 8)``, contexts 8 to 15 place their scenes 2 KiB
higher, and the escalation ages stay at their reset values, as in the fourth
case.

The first window edge falls exactly 15,000 cycles after reset. At every edge
the bench reads BOX_ISSUES of the sixteen contexts and then their
ESCALATIONS, always in the same order, and it checks that each context's
BOX_ISSUES reads are exactly 10,000 cycles apart. Each seed measures eight
windows and prints, for every window and context, the box issues, the
expected share and count (``weight / W`` of the window's sum), the deviation
and the escalations. Every window and context beyond 5% is printed again as a
case, for example ``case seed 1202, window 5, context 0, weight 1: expected
74.1, got 78, 74 escalations (+5.29%)``. The last line of a seed gives its
worst window, the longest run of any context without an admitted ray in the
block (see `Fair sharing`_) and the number of its windows within 5%.

The seeds run ``TEST_JOBS`` at a time, 1201 to 1224 unless ``SEEDS`` is
given (``make measure-fairness-sixteen SEEDS="1202 1203"``). The logs are
kept in ``build/fairness-sixteen``. The final line gives the worst window over
all seeds, the numbers of seeds and windows within 5% and the make target. A
seed that gives no figure, because a result was wrong, the watchdog fired, a
port had no ray to offer or a read missed its edge, fails the run, and so
does any window beyond 5%.

On the RTL of commit 106fab8 the default seeds give a worst window of 2.68%
(seed 1203, window 6, the weight-1 context), and all 24 seeds and 192
windows are within 5%. Seed 1214 gives 1.45%. No context is ever without an
admitted ray in the block over the measured cycles, and the box pipe issues
1.000 per cycle on every seed.

``test-top-fair-sixteen-small`` runs this load on the triangles of size
0.0625 of the other layered scenes, on seed 1203, whose first window follows
a cold start in which the light contexts release their last slots. On
commit 106fab8 its worst window is 1.24% (window 8, the weight-1 context),
with no run without an admitted ray. On the RTL of commit 6e1691c, where the
weighted slot limits of the sixteen contexts added up to 230 against the 224
slots, the weight-1 and weight-2 contexts held no slot for 2,193 and 2,274
cycles before that window, and their make-up gave 89 box issues against 74.1
(+20.17%) and 157 against 148.1 (+6.00%) in it.

Release 1.7 (commit 1f3ace3)
""""""""""""""""""""""""""""

The RTL of release 1.7 offers deep heads beside reissued rays and keeps the
AXI master's turn while reads wait for ``ARREADY``, which changes cycles.
``make measure-throughput``, ``measure-fairness``, ``measure-isolation``,
``measure-wait``, ``measure-parked`` and ``measure-instances`` were run on it and gave the figures of the tables below to
the digit: 0.992 box-node tests per cycle with the divider 0.89 busy (0.962
on the grid), fairness deviations of 0.05%, 0.00% and 0.28% and 1.34% for
the one sixteen-context seed of ``measure-fairness``, 98.0% to 100.5% of the
solo rate in the judged isolation cases, and largest waits of 261 (setup),
272 (box), 18 (leaf) and 188 (divide list) with weights 15, 15, 15 and 1,
leaf 283 and box 146 with every hit parked, and held records 362 and setup
264 with every ray in two instances.
The 24 seeds of ``measure-fairness-sixteen`` and the sweep were not run on it.

Fitted slot limits and a box escalation age of 271
""""""""""""""""""""""""""""""""""""""""""""""""""

The share rule of admission divides ``225 - N`` slots, so the weighted
limits of the contexts fit the 224 slots, and ``ESC_AGE_BOX`` resets to 271,
above the 270-cycle wait of the weight-1 context's second ray at its share
with sixteen contexts. We measured the RTL of commit 106fab8 with the long
measurements (on commit ca4a3ec, whose RTL is the same):

.. list-table::
   :header-rows: 1

   * - Measurement
     - Figure
   * - ``make measure-fairness``, weights 1, 2, 3, 6; 1, 15; 15, 15, 15, 1
     - 0.05%, 0.00%, 0.28%
   * - ``make measure-fairness CASE=4 SEED=31`` to ``SEED=2331`` in steps
       of 100 (sixteen contexts, 24 seeds)
     - 1.24% on 21 seeds, 1.34% on seed 34, 1.47% on seeds 1134 and 1634,
       every window of every seed within 5%. The weight-1 context escalates
       0 to 25 times over a run of about 600 box issues (ESCALATIONS
       counts all three schedulers)
   * - ``make measure-fairness-sixteen`` (24 seeds)
     - 2.68% at worst (seed 1203), all 192 windows within 5%
   * - ``make measure-wait``, largest wait per path
     - 15, 15, 15, 1: setup 261, box 272, leaf 18, commit list 188. Fifteen
       contexts at 1 to 15: setup 62, box 272, leaf 16. Sixteen contexts:
       setup 65, box 25, leaf 16. No violation
   * - ``make measure-parked``
     - leaf 283, box 146, commit list 4
   * - ``make measure-instances``
     - held records 362, setup 264, object-space queue 15
   * - ``make measure-throughput``
     - sphere 0.992 box-node tests per cycle (divider 0.89), commit list 110;
       grid 0.962, commit list 79
   * - ``make measure-isolation``
     - 98.0% to 100.5% in the five judged cases, 96.7% against aggressors
       that miss

The box waits of 272 cycles in ``make measure-wait`` are rays that reached
``ESC_AGE_BOX`` (271) before they issued.

``make test-top-sweep`` ran the eleven tests nearest the bounds (``stack``,
``stack-brief``, ``drain``, ``resume``, ``instances``, ``parked``,
``deepshare``, ``instmask``, ``drainweight``, ``backpressure`` and
``outstanding``) on seeds 101 to 106, and ``counters``, ``capzero``,
``deepreset``, ``capreset``, ``landing-gap``, ``enable-share`` and
``fair-sixteen`` on seeds 101 to 104, on commit a3152b3. Of the 94 runs 92
pass, the largest wait among them being 357 cycles (``instances``, seed
105). ``enable-share`` fails on seed 101, where a deep wait holds 37 staging
pause cycles against 26 (28 on the RTL of 6e1691c), and on seed 103, where
a deep ray waits 528 cycles against 511 (440 on the RTL of 6e1691c). The
deep row of that test's weights sums past 511 at a box escalation age of
271, and this run reaches it.

A copy of this RTL with ``ESC_AGE_BOX`` resetting to 246, the largest age
that keeps the sixteen-context deep row within 511 cycles, was run on six
seeds of the ``measure-fairness-sixteen`` load. Seed 1214 missed with 6.65%
(79 box issues of the weight-1 context against 74.1 in window 1, 75 of them
escalated), and seeds 1203, 1206 and 1208 came to 3.92% to 3.99%, because
at that age the weight-1 context's two rays escalate more often than its
share allows.


Deep heads beside a busy reissue queue
""""""""""""""""""""""""""""""""""""""

``test-top-deep-room-wait`` drives sixteen contexts at weights 1 to 15 and 15
with chains of 30 to 49 nodes, reads answered 300 to 500 cycles late and the
escalation ages at reset (see ``doc/arch/harness.rst``). Each node fill hands
long runs of chained rays to the box reissue queue, and the contexts at
weights 1 to 5 have a staging limit of one block. On the RTL of 82985ae a deep
head of such a context is offered in every cycle in which its context may
reserve, so a pick that a reissue's turn refuses is followed by the
scheduler's turn. With ``make test-top-deep-room-wait SEED=n`` on seeds 1 to
4, no deep head lost two cycles in a row to reissues, one deep wait held at
most 3 or 4 refused picks, and the largest box and deep waits were 361, 358,
342 and 363 cycles. On the RTL of 1798ec4 a reissued ray at box issue still
kept such a head out, which on the same seeds gave runs of 14 to 22 lost
cycles, up to 26 to 37 refused picks in one deep wait and waits of 414 to 419
cycles.

The same load with the stated bounds on (``test-top-deep-room-one``) stops on
``deep_row_pause_26`` on seed 3 at 27 staging pause cycles (deep slot 64,
cycle 1,311, RTL of 82985ae). ``test-top-deep-room-wait`` prints the figure
without asserting it, and there one deep wait holds up to 74, 71, 59 and 74
such cycles on seeds 1 to 4, against 117 to 121 on the RTL of 1798ec4. The
failing rays belong to the contexts at weights 2 to 5, which have a staging
limit of one block and hold up to 8 slots, so each counts the reservation
windows of its context's older deep rays.

A copy that showed deep heads to the box scheduler 25 cycles older than they
are, so that they escalate at 246, was run on the RTL of 3b20201. It brought
the weight-1 context's deep row to 511 cycles but failed
``test-top-staging-one`` (41 staging pause cycles against 26, where that RTL
holds 21), removed the leaf escalations that the short ``counters`` test
asks for, and left ``deep-room-one`` at 77 to 102 pause cycles. It is not in
the RTL.

Staging limits of a lowered weight
""""""""""""""""""""""""""""""""""

The staging limits follow admission's effective weights from the RTL of
3b20201 on, so a context whose weight is lowered keeps the staging limit of
its effective weight while its slots come down. The largest box and deep
waits, with each run going on past its first failure:

.. list-table::
   :header-rows: 1

   * - Test
     - Limits on the programmed weight (RTL bcce395)
     - Limits on the effective weight (RTL 3b20201)
   * - ``test-top-stage-lower``, seed 67
     - 748, 135 waits past 511
     - 249
   * - ``test-top-stage-lower``, seeds 1 to 5
     - 740 to 767
     - 238 to 284
   * - ``test-top-stage-change``, seed 65
     - 565
     - 216
   * - ``test-top-stage-change``, seeds 1 to 5
     - 561 to 608
     - 186 to 248

Both tests now pass with the stated bounds on, and on the RTL of 0083eb8
they give 252 and 265. Release 1.4 gave 810 and 622 on seeds 67 and 65.

Long measurements of release 1.5
""""""""""""""""""""""""""""""""

Every long measurement of the RTL of 0083eb8 gives the figure of release 1.4:
0.992 box-node tests per cycle, fairness 0.05%, 0.00% and 0.28%, case 4 at
1.24% to 1.47% on its 24 seeds, ``measure-fairness-sixteen``
2.68% at worst with all 192 windows within 5%, waits of 261, 272,
18 and 188 with weights 15, 15, 15 and 1, 272 and 65 with fifteen and
sixteen contexts, 283 with every hit parked, 362 for held records and 110
and 79 on the divide list, and isolation of 98.0% to 100.5% in the five
judged cases and 96.7% against aggressors that miss. The fairness loads hold
no deep rays, so the held deep heads and the staging limits do not enter
them.

``make test-top-sweep SWEEP_SEEDS="101 102"`` ran every top-level test in its
long form with the stated bounds on. Of the 128 runs 116 pass, the largest
wait among them being 350 cycles (``enable-share``, seed 102). Ten failures
are ``deep_row_pause_26``: ``deep-room-one``, ``deep-room-wait``,
``stage-weights`` and ``stage-cold`` on both seeds, and ``stage-reissue``
and ``enable-share`` (37 cycles) on seed 101. ``inst-pair`` fails on seed
102, where a held record waits 668 cycles, and ``stage-change`` on seed 101,
where the bench finds its command to a context that it believes DRAINING
refused. No run timed out. The same sweep of the RTL of 3b20201 passed 118
runs, ``enable-share`` and ``stage-change`` among them, and that of bcce395,
whose staging limits still followed the programmed weight, passed 114 and
failed ``stage-change`` and ``stage-lower`` on both seeds.

The scheduler was laid out at fe698ac, where it took the ``s_shown`` input.
``make pnr UNIT=jrt_sched`` took 26 minutes. Every path into a flip-flop met
setup at WC (+33.3 ps padded, against -70.4 ps in the layout of 6e1691c).
The same-cycle paths from the inputs to ``m_pick_ctx``,
``m_pick_escalated``, ``m_oldest_age`` and ``m_pick_valid`` missed by up to
506.6 ps (TNS -7,929.3 ps), 18 endpoints in all. BC, hold, DRC and antenna
were clean, and the tree was 90.1 to 105.6 ps at WC and 49.0 to 59.7 ps at
BC. The RTL of 0083eb8, where a shown context is not escalated, was laid out
again in 35 minutes. Its same-cycle paths miss by up to 524.2 ps (TNS
-8,867.4 ps), a path into a flip-flop misses by 23.9 ps at WC, BC, hold,
DRC and antenna are clean, and the tree is 88.8 to 112.9 ps at WC and 47.9
to 66.7 ps at BC.

Whole-design synthesis of commit 1f3ace3
""""""""""""""""""""""""""""""""""""""""

``make synth`` of the RTL of release 1.7 passes in 72 minutes. Every
flip-flop meets setup with +112.5 ps at worst (``rst_n`` into the divider
pool), the path from the reset to an output port has +36.3 ps (``rst_n`` to
``s_ray_ready[0]``), and the TNS is 0. Hold reads -143.8 ps before
placement, at inputs fed from ports. The design has 2,021,922 cells, 209,949
flip-flops and 188 macros in 303,801 um^2. The scheduler's layout of the
same commit misses setup at WC by 145.2 ps (TNS -1,793.0 ps) on its
same-cycle paths from the inputs to the pick outputs (``m_pick_ctx[2]`` is the
worst endpoint in the flow's repair, and sign-off prints no path), while every path into a flip-flop meets setup with +86.0 ps, and it has 0 DRC
and 0 antenna violations.

Whole-design synthesis of commit 6a040e4
""""""""""""""""""""""""""""""""""""""""

``make synth`` of the RTL of release 1.6 passes. Every flip-flop meets setup
with +118.8 ps at worst (``rst_n`` into the divider pool), the path from the
reset to an output port has +44.3 ps (``rst_n`` to ``s_ray_ready[0]``), and
the TNS is 0. Hold reads -143.8 ps before placement, at inputs fed from
ports. The design has 2,022,767 cells, 209,949 flip-flops and 188 macros in
303,811 um^2, and the run took 113 minutes beside layouts and CI.

The reset port path came back with the effective-weight register moved from
the top level into the stack. Synthesis of that change alone (commit
9744174) gave +32.9 ps on the reset port path and +23.2 ps to every
flip-flop, on the path from the deep lists' counts into the box lists. The
scheduler and box control changes that followed shortened the box issue
paths, and the worst path into the box lists now has +600.9 ps.

Whole-design synthesis of commit 0083eb8


``make synth`` of the RTL of release 1.5 took 53 minutes. Every flip-flop
meets setup with +42.4 ps at worst, on the path from the deep lists' counts
through the box scheduler, box control and the issue turn to the box lists.
The path from the reset to an output port misses by 7.3 ps (``rst_n``
through the ``INVx1`` that drives ``port_hold`` to ``s_ray_ready[1]``, TNS
-14.6 ps), so ``make synth`` exits 1. Release 1.4 had +29.6 ps on that path.
Hold reads -143.8 ps before placement, at inputs fed from ports. The design
has 2,019,696 cells, 209,949 flip-flops and 188 macros in 303,556 um^2.

The RTL of 3b20201, with the yield of the reissue path to a pick of a
one-block deep head, missed by 707.8 ps on the path above, which took the
pick through a context select in the deep lists into the issue turn.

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
rather than the box pipe. Commit's divide list is judged on both scenes
against 511 cycles, from the checker lines that each run prints at its end,
and the grid is the one bound by the divider. The measurement passes only
when the sphere meets its rate and neither list waits past 511 cycles.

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
   * - commit list
     - ``wait-check: path=commit``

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

Five runs of this setup are part of ``make test``. Each ends with the idle
checks of the other tests (FREE_SLOTS, FREE_MSHRS, IN_FLIGHT, RAYS_DONE).
The first three take a few seconds once built and the two sixteen-context
tests about 40 s each.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-top-saturated``
     - The first fairness case on saturated cores for one window after 5,000
       cycles, held to the same 5%
   * - ``test-top-share``
     - The same weights under the older paced load, where each context keeps
       eight rays above its weighted slot limit ``ceil(221 * w / 12)`` open and
       sends them on its ports in turn, held to 5% over one window. At both
       window edges every context must hold no more than its limit, and one
       below its limit must still have a ray outside the block to offer
   * - ``test-top-isolation``
     - A victim of 16 triangles on ways 0 to 3, warmed alone, reads nothing
       from memory for 4,000 cycles, then nothing while three aggressors on
       ways 4 to 7 miss, and keeps finishing rays
   * - ``test-top-fair-sixteen``
     - The load of ``measure-fairness-sixteen`` on seed 1214 for eight
       windows, held to 5% in every window and context. It prints the same
       lines and cases, and the sweep's long form measures sixteen windows
   * - ``test-top-fair-sixteen-small``
     - The same load and checks on triangles of size 0.0625, on seed 1203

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

Commit's divide list after the two copies
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Since commit f40b86a the finish lane reads its own copy of HIT and an any-hit
job reads a copy of CAND, and since commit ef21d3c a context's rays on the
divide list count in its setup share rule (but not in its credit rule). The
wait checker now times the list itself (``wait-check: path=commit``), counts
a late job among its violations, and asserts 511 cycles in every top-level
test. ``measure-throughput`` judges the list on the sphere and on the grid.
These runs are of commit ef21d3c.

.. list-table::
   :header-rows: 1

   * - Make target and case
     - Commit be7cd23
     - Commit ef21d3c
   * - ``measure-throughput``, sphere
     - 0.876 box-node tests per cycle, divider utilization 0.79, commit
       finish 1,820, up to 201 jobs on the list, not judged
     - PASS. 0.993 box-node tests per cycle (0.994 box issues), 6.00 divides
       per ray, divider utilization 0.89, 6.67 box and 5.81 leaf issues per
       finished ray, miss rate 0.0032, commit list 121
   * - ``measure-throughput``, grid
     - 0.886 box-node tests per cycle, divider utilization 0.82, commit
       finish 1,458, not judged
     - PASS on the list. 0.962 box-node tests per cycle (not judged), 5.92
       divides per ray, divider utilization 0.89, commit list 79
   * - ``measure-wait``, weights 15, 15, 15 and 1
     - MISS. Commit finish 877, 147 jobs on the list
     - PASS. Setup 233, box 241, leaf 63, deep 0, box reissue 3, leaf
       reissue 3, held records 0, object-space 0, commit list 136 with 42
       jobs at most, no violation, 4 box escalations in the whole run
   * - ``measure-wait``, weights 1 to 15
     - PASS. Commit finish 2
     - PASS. Setup 57, box 56, leaf 18, commit list 1
   * - ``measure-wait``, sixteen contexts at 1 to 15 and 15
     - PASS. Commit finish 2
     - PASS. Setup 60, box 25, leaf 18, commit list 1
   * - ``measure-parked``
     - PASS. Commit finish 9 and any-hit 9, 5 jobs on the list
     - PASS. 0.864 leaf and 0.658 box issues per cycle, 5,507 ANYHIT
       records, setup 70, box 105, leaf 236, commit list 3
   * - ``measure-instances``
     - PASS. Commit finish 13
     - PASS. Setup 264, object-space 15, box 12, leaf 299, held records 299,
       commit list 1
   * - ``measure-fairness``
     - PASS. 0.06%, 0.00%, 0.32% and 2.81% (sixteen contexts)
     - PASS. 0.06%, 0.00%, 0.32% and 4.19% (sixteen contexts)

The throughput figure rose because the finish of a hitting ray no longer
waits for a cycle without a leaf read, so the divider stays busy and the
list stays short. The wait checker's ``bound-check: commit result wait``
line showed 0 cycles in every measurement and at most 1 in ``make test-top``,
against its bound of 2.

The faster list also lets more rays traverse at once, and on the stack
scenes, whose writes take 20 to 250 cycles, more deep rays spill together.
``make test-top-stack`` now stops on ``box_wait_bound``: from cycle 3,873 of
the default seed, deep rays wait 525 to 650 cycles, one deep wait holds 310
staging pause cycles against the 26 of the deep rows, and deep rays spend
13,777 cycles with every block of their context staged (977 on commit
be7cd23, where the same run holds a finish on the list for 533 cycles). It
is listed in ``dv/known_failing.txt``. This is the staging pause of the deep
rows that the seed sweep already reported on other seeds.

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

Release 1.1
^^^^^^^^^^^

These figures were measured on the RTL of commit 5444702, with the
interleaved schedulers, the two read copies of HIT and CAND, the divide list
counted against the setup limits, the exact loan partition with the refill
rule, and resumes linked oldest first. The sections above give the earlier
runs. Waits are in cycles, and every run counts its violations with the
wait checker.

.. list-table::
   :header-rows: 1

   * - Make target and case
     - Figures
   * - ``measure-throughput``, sphere
     - PASS. 0.992 box-node tests per cycle (0.995 box issues), divider busy
       0.89, 6.67 box and 5.82 leaf issues per finished ray, miss rate
       0.0032. Largest waits setup 21, box 198, deep 180, leaf 187, box
       reissue 8, leaf reissue 13, divide list 110
   * - ``measure-throughput``, grid (not judged)
     - 0.962 box-node tests per cycle, 5.92 divides per ray, divider busy
       0.89. Divide list 79, every path within 511
   * - ``measure-wait``, weights 15, 15, 15, 1
     - PASS. Setup 262, box 241, leaf 49, reissue paths 3 and 3, held
       records, deep and object-space 0, divide list 204 with up to 54 jobs.
       Escalations over the whole run: setup 215, box 3, leaf 0
   * - ``measure-wait``, fifteen contexts at 1 to 15
     - PASS. Setup 89, box 80, leaf 17, divide list 1, no escalation
   * - ``measure-wait``, sixteen contexts at 1 to 15 and 15
     - PASS. Setup 81, box 33, leaf 17, divide list 1, no escalation
   * - ``measure-parked``
     - PASS. 0.866 leaf and 0.654 box issues per cycle, 5,451 ANYHIT
       records. Setup 68, box 147, leaf 268, divide list 3
   * - ``measure-instances``
     - PASS. Setup 264, object-space 13, box 18, leaf 314, held records 314,
       divide list 1
   * - ``measure-isolation``
     - PASS. 97.1% to 101.3% of the solo rate inside the victim's share,
       98.0% against aggressors that miss on 54% of lookups
   * - ``measure-fairness``, weights 1, 2, 3, 6; 1, 15; 15, 15, 15, 1
     - PASS. 0.06%, 0.00% and 0.28%. Box escalations 15 (context 0), 0 and
       136 (context 3) over the whole run
   * - ``measure-fairness CASE=4``, sixteen contexts, seeds 34, 134, 234,
       334, 434 (``SEED=31`` to ``431``)
     - MISS on four seeds. 6.85%, 5.55%, 5.48%, 9.44% and 4.17%. On seed 34
       the weight-1 context is 6.85% off in window 1. On seed 334 the
       weight-2 context gets 0.0134 of the box issues in window 2 against
       0.0148 and the weight-1 context had no ray in the block for 554
       measured cycles. Box escalations 3,978, 4,063, 4,355, 3,719 and 4,059
       over the whole run, 794 of them for the weight-1 and 1,533 for the
       weight-2 context on seed 34

Two copies of this RTL were measured on the sixteen-context case to find
the cause. With the divide list left out of the setup limits, seed 34 gives
2.82% and seed 334 5.54%, so counting the list costs the light contexts
rays in the block on some seeds. With a context's credit kept through a
round while its list is empty, seed 34 gives 4.15% but seeds 134, 234, 334
and 434 give 5.51%, 6.86%, 5.43% and 10.90%. Neither is in the RTL. The
first would take commit's backlog back into the block, and the second does
not meet the target either.

Sixteen contexts after 15,000 cycles of warm-up
""""""""""""""""""""""""""""""""""""""""""""""""

The fairness windows now start after 15,000 cycles of warm-up instead of
20,000, so the windows that follow the light contexts' cold start are judged.
On the RTL of commit b945c53 (measured on a30a3b8) the sixteen-context case
gives these worst windows, ``make measure-fairness CASE=4 SEED=31`` to
``SEED=2331`` in steps of 100:

.. list-table::
   :header-rows: 1

   * - Seeds
     - Worst window
   * - 34, 134, 234, 334, 434, 534, 634, 734
     - 11.57%, 8.24%, 8.22%, 8.12%, 14.96%, 15.66%, 8.23%, 8.20%
   * - 834, 934, 1034, 1134, 1234, 1334, 1434, 1534
     - 12.18%, 8.21%, 6.19%, 11.56%, 19.69%, 8.17%, 8.24%, 12.85%
   * - 1634, 1734, 1834, 1934, 2034, 2134, 2234, 2334
     - 14.98%, 8.90%, 8.23%, 8.24%, 6.85%, 10.93%, 3.49%, 5.53%

The RTL of commit 364f196 gives the same figures on the first eight seeds,
so the stack and spill changes of this release do not move them. The other
three cases give 0.06%, 0.00% and 0.28%, as before.

Debt limit by share and credit bank
"""""""""""""""""""""""""""""""""""

The box scheduler now limits a debt to what its context earns in 256 issues,
and a context banks the weight of the rounds it sits out, up to a credit of
15 (see ``doc/arch/sched.rst``). We measured the sixteen-context case on the
same 24 seeds, ``make measure-fairness CASE=4 SEED=31`` to ``SEED=2331`` in
steps of 100, with the debt limit alone (commit e2e3dc5) and with the bank
as well (commit 0e6248b). The windows start after 15,000 cycles of warm-up,
as above.

.. list-table::
   :header-rows: 1

   * - Seeds
     - Release 1.2
     - Debt limit
     - Debt limit and bank
   * - 34, 134, 234, 334, 434, 534, 634, 734
     - 11.57%, 8.24%, 8.22%, 8.12%, 14.96%, 15.66%, 8.23%, 8.20%
     - 1.26%, 2.59%, 2.60%, 3.95%, 2.59%, 4.00%, 2.59%, 6.75%
     - 2.59%, 1.46%, 1.45%, 1.92%, 1.91%, 2.60%, 2.59%, 5.28%
   * - 834, 934, 1034, 1134, 1234, 1334, 1434, 1534
     - 12.18%, 8.21%, 6.19%, 11.56%, 19.69%, 8.17%, 8.24%, 12.85%
     - 1.47%, 2.59%, 13.50%, 2.63%, 1.46%, 2.63%, 1.45%, 2.01%
     - 1.48%, 1.46%, 1.46%, 3.98%, 1.47%, 2.61%, 2.61%, 1.45%
   * - 1634, 1734, 1834, 1934, 2034, 2134, 2234, 2334
     - 14.98%, 8.90%, 8.23%, 8.24%, 6.85%, 10.93%, 3.49%, 5.53%
     - 2.60%, 5.46%, 2.65%, 2.57%, 1.91%, 1.45%, 3.93%, 1.47%
     - 1.92%, 1.91%, 1.45%, 1.49%, 1.89%, 1.46%, 1.46%, 1.47%

The debt limit alone misses on three seeds and the bank on one. Every miss
is a light context (weight 1 on seeds 734 and 1034, weight 2 on seed 1734)
that the ports show without a ray in the block for hundreds of cycles at a
time. Their weighted slot limits are 2 and 4, and because the limits of the
sixteen contexts add up to 230 against 224 slots, a freed slot goes to
whichever context below its limit reaches a port head first.

On seed 734 every ray of the weight-1 context was refused for want of a
free slot for about 1,500 cycles in window 1, and again for about 620 cycles
that ended 66 cycles before window 2 began. The bank made up the first gap
within window 1. Most of the second gap was made up after the edge, so
window 1 has 71 of its 74 issues (4.1% short) and window 2 has 78 (5.28%
over). The scheduler does not know where a window edge lies, so it cannot
keep such a gap inside one window. What is left of the miss is in
admission, which decides when a light context gets its slots back.

The other three cases give 0.05%, 0.00% and 0.28% on seed 31 with and
without the bank. In ``make measure-wait`` every path stays within 511
cycles with no violation on both commits. With the bank the largest setup
waits of the three cases fall to 233, 62 and 65 cycles, from 262, 220 and
259 with the debt limit alone, and the largest box waits are 252, 241 and
29 cycles (252, 93 and 19).

The same runs on commit b6ccdee, where setup control also holds round-robin
setup picks while a list head is older than a queued object-space ray, give
exactly the figures of commit 0e6248b, in all four fairness cases on every
seed and in every path of ``make measure-wait``.

Whole-design synthesis of commit 106fab8
""""""""""""""""""""""""""""""""""""""""

``make synth`` of the RTL of release 1.4 met setup at the slow corner before
placement: every flip-flop with +110.7 ps at worst and a total negative
slack of 0 (the worst slack of 0.0 is time borrowed at the divider's clock
gate latches). The worst path from the reset to an output port runs from
``rst_n`` through the ``INVx1`` that drives ``port_hold`` (164.5 ps) and
the port enable of intake to ``s_ray_ready[0]``, with +29.6 ps. The release
before it (commit 5800950) missed by 95.4 ps on ``rst_n`` to ``irq``,
where the gate took ``rst_n`` at the end of the register block's buffer
tree. Hold reads -143.8 ps before placement, at inputs fed from ports. The
design has 2,021,967 cells, 209,885 flip-flops and 188 macros in
303,586 um^2. The run took 90 minutes on a loaded machine.

Whole-design synthesis of commit 5444702
""""""""""""""""""""""""""""""""""""""""

``make synth`` of the RTL of this release took 52 minutes in Yosys with a
peak of 5.1 GB on a loaded machine. Every flip-flop and macro input meets
setup at the slow corner before placement, with +239.1 ps at worst (the
front link register of the box lists, fed from the deep list counts through
the box scheduler's pick), and total negative setup slack is 0. The run of
commit 941d7a0 missed by 67.9 ps on the same path into the link array
itself, which is why the front link is now written a cycle late. Hold reads
-180.0 ps before placement, at macro inputs fed straight from ports, where
the fast partner's 125 ps is taken against the ideal 250 ps of ``clk``.
The whole design has 300,345 um^2 with macros, 1,995,449 cells, 209,123
flip-flops and 188 macros. Its units, largest first:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um^2)
   * - ``u_ray_buffer``
     - 398,870
     - 69,200
   * - ``u_box_pipe``
     - 180,291
     - 21,000
   * - ``u_cache``
     - 9,219
     - 18,600
   * - ``u_tri_pipe``
     - 157,049
     - 17,800
   * - ``u_stack.u_spill``
     - 107,963
     - 15,400
   * - ``u_result``
     - 76,878
     - 14,100
   * - ``u_commit``
     - 79,833
     - 11,000
   * - ``u_stack``
     - 52,713
     - 10,900
   * - ``u_deep_lists``
     - 93,591
     - 10,800
   * - ``u_intake``
     - 77,384
     - 9,880
   * - ``u_inst_xform``
     - 77,287
     - 8,840
   * - ``u_leaf_ctrl``
     - 58,323
     - 8,580
   * - ``u_cache.u_lists``
     - 56,244
     - 8,090
   * - ``u_leaf_lists``
     - 69,152
     - 7,950
   * - ``u_box_lists``
     - 65,210
     - 7,544
   * - ``u_cache.u_lines``
     - 57,060
     - 7,190
   * - ``u_resume_ctrl``
     - 53,120
     - 6,550
   * - ``u_axi``
     - 38,121
     - 6,329
   * - ``u_regs``
     - 43,724
     - 6,160
   * - ``u_setup``
     - 40,821
     - 5,390
   * - ``u_setup_lists``
     - 38,399
     - 5,080
   * - ``u_box_ctrl``
     - 32,958
     - 4,500
   * - ``u_div_pool``
     - 28,172
     - 3,450
   * - ``u_cache.u_mshr``
     - 22,525
     - 2,870
   * - ``u_cache.u_leaf_port``
     - 1,604
     - 2,080
   * - ``u_cache.u_box_port``
     - 1,607
     - 2,080
   * - ``u_finish_ctrl``
     - 16,603
     - 1,920
   * - ``u_inst_ctrl``
     - 8,631
     - 1,240
   * - ``u_setup_ctrl``
     - 7,457
     - 963
   * - ``u_box_sched``
     - 8,681
     - 869
   * - ``u_leaf_sched``
     - 8,673
     - 866
   * - ``u_setup_sched``
     - 8,559
     - 852
   * - ``u_pop_ctrl``
     - 6,610
     - 754
   * - ``u_leaf_queue``
     - 5,486
     - 674
   * - ``u_box_queue``
     - 5,511
     - 671
   * - ``u_counters``
     - 584
     - 63

Release sign-off figures
^^^^^^^^^^^^^^^^^^^^^^^^

The release table of the README gives one figure per target. The runs
behind those figures, and the figures of the units and of synthesis and
layout, are given here.

Unit figures from the unit testbenches and the protocol models:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Divider pool, sustained divides per cycle with six engines
     - 1.000 (6/6), each requester 50.00%
     - ``make test-div``
   * - Ray setup with the real divider
     - 0.333 rays per cycle
     - ``make test-setup``
   * - Scheduler unit, worst share error over 10,000-cycle windows at an escalation age of 256
     - 3.95% of the weight share (weights 1 to 15 and 15)
     - ``make test-sched``
   * - Scheduler unit, largest wait at an escalation age of 256
     - 270 cycles against 511
     - ``make test-sched``
   * - Message protocol model, 2 threads, liveness included
     - 868,300 states, 130 to 286 s
     - ``make model``
   * - Pipeline protocol model, 2 threads, liveness included
     - 270,751 states, 60 to 169 s
     - ``make model``

Synthesis
"""""""""

``make synth`` runs the stock flow at the ASAP7 slow corner with a 3.0 ns clock
and 40% of the cycle outside every port, before placement. The RAM arrays are
the PDK's macros, tiled by the RAM wrappers as the storage table of
``doc/architecture.rst`` lists. Every unit under ``jrt_top``, and the spill,
MSHR and node cache parts, stays a module of its own (``syn/keep_units.tcl``),
so ABC maps one unit at a time with the flow's area script. Constants and
unused outputs still cross the unit ports. Yosys stops on a failed assertion
in ``memory_share`` when it flattens either leaf build before its coarse
passes, so those builds and the whole design run the coarse passes module by
module and are flattened afterwards (``syn/config.mk``).

The latest whole-design run is of commit 95cd663. It took 2 h 33 min in Yosys
on a loaded machine (82 min of CPU time, 62% of it in ABC) with a peak of
4.2 GB, and 2 h 43 min with the timing report.

.. list-table::
   :header-rows: 1

   * - Figure
     - Commit 95cd663
   * - Area with macros
     - 274,788 um^2
   * - Cells
     - 1,813,033
   * - Flip-flops
     - 191,985
   * - RAM macros
     - 172
   * - Worst setup slack to a flip-flop
     - +98.0 ps
   * - Total negative setup slack
     - 0 ps
   * - Worst hold slack
     - -30.0 ps

Every flip-flop and macro input meets setup. The only other setup check is
the enable latch of each divider engine's clock gate, which borrows from
``rst_n``, so the flow's overall worst slack reads 0.0 ps. The tightest units
are the result unit (+98.0 ps, commit's ``res_ptr`` to a result link), the
register block (+138.2 ps), commit (+184.0 ps), finish control (+256.2 ps)
and resume control (+358.5 ps). The hold figure is a macro write straight
from an input port, which misses the macro's 50 ps hold time with the 20 ps
minimum input delay (see the known issues).

The RTL after commit 95cd663 has not been synthesized as a whole: the
wait-order change (schedulers with charges and the oldest head, box and leaf
issue order, held record lists, commit's divide list, admission and setup
order), the back-to-back landing of stack fills, the staging loans with the
weighted write turn and the AXI_OUTSTANDING count at the address handshake.
Their unit figures are below where a build exists.

Flip-flops per unit in commit 95cd663, largest first (from the flow's
``synth_stat.txt``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops
     - Macros
     - Cells
     - Area (um^2)
   * - ``u_ray_buffer``
     - 45,068
     - 42
     - 401,379
     - 65,520
   * - ``u_box_pipe``
     - 12,449
     - 0
     - 181,471
     - 21,128
   * - node cache (``u_cache`` with its lines, lists, MSHR and two ports)
     - 15,488
     - 84
     - 147,967
     - 40,852
   * - ``u_stack/u_spill``
     - 11,009
     - 8
     - 87,247
     - 12,870
   * - ``u_commit``
     - 9,508
     - 0
     - 92,767
     - 11,472
   * - ``u_result``
     - 9,209
     - 16
     - 74,863
     - 13,766
   * - ``u_tri_pipe``
     - 7,864
     - 0
     - 157,341
     - 17,922
   * - ``u_intake``
     - 7,774
     - 0
     - 57,585
     - 7,634
   * - ``u_leaf_ctrl``
     - 7,526
     - 2
     - 44,196
     - 6,359
   * - ``u_regs``
     - 7,367
     - 0
     - 43,794
     - 6,152
   * - ``u_axi``
     - 6,614
     - 4
     - 35,603
     - 5,982
   * - ``u_deep_lists``
     - 5,823
     - 0
     - 45,523
     - 5,804
   * - ``u_box_lists``, ``u_setup_lists``, ``u_leaf_lists``
     - 5,819, 5,789, 5,789
     - 0
     - 116,258
     - 15,518
   * - ``u_setup``
     - 5,720
     - 0
     - 40,429
     - 5,343
   * - ``u_stack``
     - 5,395
     - 16
     - 57,724
     - 11,454
   * - ``u_inst_xform``
     - 3,966
     - 0
     - 76,578
     - 8,768
   * - ``u_resume_ctrl``
     - 3,105
     - 0
     - 32,888
     - 3,993
   * - ``u_finish_ctrl``
     - 2,519
     - 0
     - 23,367
     - 2,809
   * - ``u_div_pool``
     - 2,228
     - 0
     - 27,857
     - 3,424
   * - Other units (instance, setup, box and pop control, slot queues, schedulers)
     - 5,956
     - 0
     - 68,196
     - 8,021

The ray buffer's 45,068 flip-flops are its control groups and culling
distances, none of which has one writer and one reader per cycle. The flow
already trims each read lane of the single record to the fields its reader
uses.

Units built alone (``make synth UNIT=<build>``), on the commit of the unit's
last change unless another is named:

.. list-table::
   :header-rows: 1

   * - Build
     - Area (um^2)
     - Worst setup slack to a flip-flop (ps)
   * - ``jrt_fp_add``
     - 206
     - +442.5
   * - ``jrt_fp_mul``
     - 558
     - +321.7
   * - ``jrt_box_mul``
     - 322
     - +776.0
   * - ``jrt_div_pool`` (six engines)
     - 3,198
     - +568.6
   * - ``jrt_setup`` (81-bit tag)
     - 5,409
     - +982.8
   * - ``jrt_inst_xform``
     - 7,353
     - +140.6
   * - ``jrt_box_pipe`` (148,090 cells, 25 min 13 s)
     - 19,067
     - +1,099.8
   * - ``jrt_tri_pipe``
     - 14,472
     - +1,146.5
   * - ``jrt_hit_commit`` (commit be7cd23, 82,704 cells)
     - 10,937
     - +748.0
   * - ``jrt_intake``
     - 7,713
     - +686.8
   * - ``jrt_deep_lists``
     - 5,558
     - +688.3
   * - ``jrt_sched`` (commit be7cd23)
     - 770
     - +62.3
   * - ``jrt_box_ctrl`` (33,700 cells, 5,559 flip-flops)
     - 4,424
     - +1,181.8
   * - ``jrt_leaf_pick`` (41,244 cells, 5,954 flip-flops)
     - 6,024 with 2 macros
     - +204.1
   * - ``jrt_leaf_ctrl`` (55,860 cells, 9,017 flip-flops)
     - 8,593 with 4 macros
     - +441.3
   * - ``jrt_stack`` (before the share check)
     - 24,540 with 24 macros
     - -287.6
   * - ``jrt_spill`` (commit 1f6fb21, 96,433 cells, 11,221 flip-flops)
     - 13,887 with 8 macros
     - +63.5
   * - ``jrt_mshr``
     - 2,591
     - +665.2
   * - ``jrt_node_cache`` (144,161 cells, 15,519 flip-flops, 37 min)
     - 39,890 with 84 macros
     - +318.3
   * - ``jrt_axi_master``
     - 6,194
     - +636.5
   * - ``jrt_regs``
     - 6,791
     - +936.7
   * - ``jrt_finish_ctrl``
     - 3,377
     - +1,170.4
   * - ``jrt_resume_ctrl``
     - 3,475
     - +781.9
   * - ``jrt_inst_ctrl``
     - 1,229
     - +1,465.2
   * - ``jrt_result`` (commit be7cd23)
     - 13,962 with 16 macros
     - +1,057.0
   * - ``jrt_ray_buffer`` (475,908 cells, 19 min 37 s)
     - 73,655 with 42 macros
     - +1,151.8

The node cache alone has its 16 tag macros beside the 64 data macros and the
4 miss-wait line macros. Its worst setup path runs from the input
``s_rd_room`` to the MSHR's read address. Between flip-flops the worst slack is
+1,259.8 ps, and from a tag macro to the P2 match register +2,572.0 ps.

In ``jrt_box_ctrl`` the worst path to a flip-flop runs from ``s_oldest_age``
through the turn between the scheduler and the reissue queue, and the same
compare reaches the output ``s_pick_ready`` with +162.8 ps. In ``jrt_leaf_pick``
it runs from ``s_inst_room`` through the held-record scheduler. Inside
``jrt_leaf_ctrl`` that input comes from a register, and the worst path is the
held-record scheduler's deficit update from ``s_weight``. Both leaf builds miss
the port budget from an input to an output, with 1.5 ns of logic between two
registers of leaf control and 0.8 ns ahead of the leaf scheduler's dequeue.

Built alone, these units have a path from an input port to an output port
that fails the port budget of 40% of the cycle on each side. Each is a pick
made in the same cycle, and registering it would change the port timing. In
the whole design of commit 95cd663 every path of the first four meets setup,
and the two leaf builds came later.

.. list-table::
   :header-rows: 1

   * - Build
     - Slack (ps)
     - Path
   * - ``jrt_sched``
     - -568.8
     - ``s_eligible`` to ``m_pick_ctx``
   * - ``jrt_stack``
     - -428.4
     - ``s_push_slot`` to ``s_pop_ready``
   * - ``jrt_resume_ctrl``
     - -289.9
     - the abort pick to ``m_abort_slot``
   * - ``jrt_deep_lists``
     - -114.4
     - ``s_box_age`` to ``m_pick_slot``
   * - ``jrt_leaf_pick``
     - -917.5
     - ``s_inst_room`` to ``m_issue_age``
   * - ``jrt_leaf_ctrl``
     - -179.2
     - ``s_weight`` to ``s_pick_ready``
   * - ``jrt_axi_master``
     - -52.0
     - ``s_ctx_staged`` to ``s_wr_ready`` (whole design meets setup)
   * - ``jrt_spill``
     - -16.0
     - the offered block's register to ``m_wr_addr``, about 1.5 ns of it a buffer chain for the block select's fanout

The builds at 1d23209 are older than this release's ``jrt_box_ctrl``,
``jrt_deep_lists`` and ``jrt_stack``, which changed again after them. The
units whose RTL changed after commit 364f196 were built again with the
port driver and load of ``syn/config.mk``, each from its own branch merged
with the constraints of commit aadf664. The AXI master, whose RTL did not
change, is given as the middle of the staged-block join
(``doc/arch/layout.rst``).

.. list-table::
   :header-rows: 1

   * - Build
     - RTL commit
     - Cells
     - Worst setup (ps)
     - Path
     - Worst to a flip-flop (ps)
   * - ``jrt_sched`` (a debt limit by share that is not in this release)
     - 95f5b91
     - 12,445
     - -903.0
     - ``s_eligible`` to ``m_pick_ctx``
     - -65.6 (``s_head_age`` to ``second_age_reg``)
   * - ``jrt_box_ctrl``
     - 1d23209
     - 33,517
     - -110.3
     - ``s_esc_age`` to ``s_pick_ready``
     - +975.5
   * - ``jrt_deep_lists``
     - 1d23209
     - 84,627
     - -536.2
     - ``s_enq_slot`` to ``m_enq_age``
     - +324.6
   * - ``jrt_stack`` (holds ``jrt_spill``)
     - 1d23209
     - 172,796 with 24 macros
     - -509.0
     - ``s_push_slot`` to ``m_gap_valid``
     - +241.1
   * - ``jrt_spill``
     - 889687d
     - 112,854 with 8 macros
     - +94.6
     - a block register to ``m_wr_addr``
     - +334.2
   * - ``jrt_axi_master``
     - 364f196
     - 40,885
     - -190.6
     - ``s_ctx_staged`` to ``s_crd_ready``
     - +583.6

Every worst path but that of ``jrt_spill`` runs from an input port to an
output port, and ``jrt_sched`` also misses into a flip-flop. In ``jrt_spill``
the output ``m_ctx_staged`` leaves its register compare about 330 ps after the
clock, and in the routed MSHR ``s_rd_room`` reaches the ``m_rd_addr``
register in 1,608 ps at WC.

``jrt_spill`` finds the next block of every context from registers and lets
the weighted turn select one, moves its total of lent blocks by the cycle's
loan and repayments, and keeps each block's spill base and block number so
that the address is added when the block is offered. Its tightest path to a
flip-flop (+63.5 ps) runs from ``s_ctx_state`` into the total of lent blocks.

The ray buffer alone took 17 min 39 s in Yosys with a peak of 1.5 GB. Its
eleven control field groups are kept as modules in that build, and the next
offset (12,974 um^2, four write lanes) and BLAS base (10,658 um^2) groups are
the largest. ``jrt_box_pipe`` is slow because of its size. It holds 12
``jrt_fp_mul``, 24 eight-row bound multipliers (``jrt_box_mul``) and 36
``jrt_fp_add``, and each bound multiplier normalizes its step on its own,
although the four children share one step per axis and side.

Arrays over 4,096 bits that are read without a clock through several ports
stay in flops, and the flow's memory limit is raised to 16,384 bits
(``syn/config.mk``). These are the ray buffer's BLAS base (256 x 42), tag
(256 x 32), next offset (256 x 32) and culling distance (256 x 32) groups, the
result links (512 x 9) and the held record links of ``jrt_leaf_pick`` (256
entries of slot and ready cycle, 4,864 flip-flops). Macros for them would need
a copy per reader and every reader to present its slot a cycle earlier. The
held record links are read at the slot that the same cycle's dequeue makes
head, so a macro would put the scheduler's pick in front of its address pins
and need a bypass for a link written in that cycle.

Layout
""""""

The whole design is about two million cells, and the layout flow needs about
18 GB for 60,000 ASAP7 cells, so it is placed and routed unit by unit.
``make pnr`` lays out every row of ``syn/layouts.tsv``. A unit under 40,000
cells is a row of its own at full size. A unit past that is laid out at a
reduced size where its size comes from slots, contexts or sets, and by its
parts where it is a floating-point pipe, as the README says. The sizes below
are from whole-design synthesis of commit 9744174 (cells of the unit inside
the whole design) and from ``make synth UNIT=<row>`` for the reduced rows.

.. list-table:: Rows of ``make pnr`` that were laid out
   :header-rows: 1

   * - Row (size)
     - RTL, flow settings
     - Cells
     - WC padding, setup / hold (ps)
     - BC padding, setup / hold (ps)
     - Tree WC / BC (ps)
     - Result, minutes
   * - ``jrt_box_lists`` (32 slots, 8 contexts)
     - cd9a6ff, before the tree settings
     - 12,274
     - 86.4, +120.9 / +36.0
     - 32.2, +379.0 / +15.3
     - 145.3-163.6 / 80.9-92.8
     - pass, 123
   * - ``jrt_setup_lists`` (32 slots, 8 contexts)
     - cd9a6ff, before the tree settings
     - 11,357
     - 82.1, +124.3 / +40.8
     - 29.1, +383.5 / +15.0
     - 139.5-167.9 / 78.4-95.9
     - pass, 121
   * - ``jrt_slot_queue``
     - 48f916c, before the tree settings
     - 5,236
     - 104.5, +986.4 / +57.3
     - 50.3, +1,391.0 / +35.7
     - 127.9-145.5 / 65.0-74.7
     - pass, 68
   * - ``jrt_box_slab``
     - 48f916c, before the tree settings
     - 8,175
     - 122.7, +178.3 / +2.7
     - 52.5, +1,052.0 / +11.9
     - 110.7-127.3 / 60.7-72.5
     - pass, 59
   * - ``jrt_box_child``
     - 48f916c, before the tree settings
     - 2,832
     - 167.9, +245.1 / +28.8
     - 82.6, +1,088.3 / +22.4
     - 74.4-82.1 / 38.2-42.4
     - pass, 24
   * - ``jrt_pop_ctrl``
     - 48f916c, before the tree settings
     - 5,987
     - 109.1, +376.2 / +6.7
     - 52.0, +495.4 / +2.9
     - 124.8-140.9 / 64.0-73.0
     - pass, 34
   * - ``jrt_finish_ctrl``
     - 1798ec4 (RTL 6a040e4), this release
     - 23,812
     - 85.1, +149.6 / +34.1
     - 36.4, +362.2 / +16.4
     - 139.9-164.9 / 72.4-88.6
     - pass, 199
   * - ``jrt_sched``
     - 1f3ace3, this release
     - 13,621
     - 145.9, -145.2 / +36.5
     - 66.1, +257.0 / +29.2
     - 82.8-104.1 / 43.6-58.9
     - miss (setup at WC, port to port), 94
   * - ``jrt_sched``
     - a92ff30 (RTL 6a040e4), release 1.6
     - 14,005
     - 149.4, -121.9 / +69.0
     - 71.0, +261.3 / +44.3
     - 80.0-100.6 / 40.3-54.0
     - miss (setup at WC, port to port), 56
   * - ``jrt_regs`` (4 contexts)
     - cd9a6ff, before the tree settings
     - 14,068
     - 65.5, -11.5 / +34.4
     - 19.8, +317.4 / +4.2
     - 158.1-184.5 / 88.0-105.2
     - miss (setup at WC, port to port), 81
   * - ``jrt_fp_add``
     - 6a040e4, this release
     - 2,250
     - 183.6, +276.6 / -22.6
     - 91.6, +1,084.9 / -0.2
     - 55.9-66.4 / 28.7-33.4
     - miss (hold of a short tree), 8
   * - ``jrt_setup_ctrl``
     - a92ff30 (RTL 6a040e4), this release
     - 9,211
     - 100.0, +74.4 / -4.7
     - 44.4, +328.4 / +1.7
     - 119.4-150.0 / 61.8-80.6
     - miss (hold of a short tree), 53
   * - ``jrt_fp_mul``
     - 48f916c, before the tree settings
     - 5,201
     - 165.4, +195.8 / -23.1
     - 81.2, +1,054.6 / -0.4
     - 75.9-84.6 / 39.2-43.8
     - miss (hold of a short tree), 33
   * - ``jrt_node_cache_port``
     - cd9a6ff, before the tree settings
     - 3,595, 8 macros
     - 87.0, +1,049.0 / +34.2
     - 26.2, +1,438.9 / -2.5
     - 121.3-163.0 / 67.2-98.8
     - miss (BC hold, BC spread 31.6 ps), 31
   * - ``jrt_resume_ctrl_s64`` (64 slots)
     - 1798ec4 (RTL 6a040e4), this release
     - 13,029
     - 92.4, -206.8 / +42.3
     - 42.0, +214.0 / +19.7
     - 127.9-157.6 / 66.9-83.0
     - miss (setup at WC, port to port, TNS -1,324.4 ps), 79
   * - ``jrt_node_cache_lines`` (16 sets)
     - 1798ec4 (RTL 6a040e4), this release
     - 13,634
     - 84.6, -0.6 / +53.2
     - 37.4, +301.6 / +36.1
     - 131.4-165.4 / 68.8-87.6
     - miss (setup at WC, port to port, TNS -0.6 ps), 109

Every row above routed with 0 DRC and 0 antenna violations. The adder and
multiplier miss padded hold only on the rounding-mode input ``s_rm``, which
goes straight from its port into a register, and which every instance in the
pipes ties to a constant. Five more rows ran without a figure. The sort of
the box pipe stopped in clock tree synthesis at the flow's buffer limit
(``RSZ-0060``), after 512 hold buffers on its 260 registered outputs, which
the flow repairs against a partner at 125 ps and a tree of about 80 ps.
Instance control, run with the RTL and settings of this release, stopped
there the same way. The
counters routed with 0 DRC and 0 antenna violations, but they have no clock,
and ``syn/corners.tcl`` stops without one (``STA-0511``), so the row fails its
report. The box axis lane's detailed routing was killed twice for memory.
The divider pool (23,677 cells in synthesis), run with the RTL and settings
of this release, was ended by a signal from outside the flow (signal 15)
after 76 minutes of detailed routing, in its second pass with 4,750
violations left and a peak of 7.1 GB. The MSHR row
keeps its layout of RTL 364f196 (below), whose RTL has not changed since,
under the settings of that time. Every row was run with ``make pnr
UNIT=<row>``. Of the rows in the table, the adder, setup control, the
scheduler, finish and resume control and the cache lines ran with the RTL
and settings of this release, and the others did not. The misses are in the
README's known issues.

Resume control at 64 slots misses setup at WC on the same-cycle abort pick,
from ``s_ctx_state`` to ``m_abort_slot``, which ``make synth`` of the full
unit also shows. The cache lines miss by 0.6 ps from ``s_fill_set_hot`` to
``m_fill_install``. Both paths run from an input port to an output port, so
padding does not move them. Their worst paths to a flip-flop have +539.2 ps
and +617.8 ps. Finish control passes with +149.6 ps of setup slack at WC.
These three rows and the divider pool ran two at a time on two cores, one
core each.

The rows run one to three at a time beside whole-design synthesis and CI on
eight cores, and routing a 12,000-cell row took two hours there. The ray
buffer (62,980 cells at 32 slots), the stack (99,804 at 128 slots) and the
spill unit (43,552 at 32 slots) are past the flow's memory at every size that
keeps their structure.

The older layouts below were taken one unit at a time before the table.
``make pnr UNIT=<build>`` takes one build through the stock OpenROAD flow with
the same ``syn/config.mk`` and ``syn/constraint.sdc`` as ``make synth``, and
then times the routed unit at the slow (WC) and fast (BC) corners with its
clock tree padded to the target, as ``doc/arch/layout.rst`` describes. ``make
pnr-report`` does the timing again on a finished layout, so a layout can be
signed off under constraints newer than the ones it was routed with. The flow
runs on three cores (``PNR_CORES``) of a machine shared with other runs.

.. list-table:: Layouts signed off with the padded tree
   :header-rows: 1

   * - Unit
     - RTL / constraints
     - Cells
     - Area (um^2)
     - WC padding, setup / hold (ps)
     - BC padding, setup / hold (ps)
     - Tree WC / BC (ps)
     - DRC, antenna
     - Time, peak memory
   * - ``jrt_mshr``
     - 364f196 / a7d16f4
     - 20,193
     - 2,638 (41.5%)
     - 62.5, +51.9 / +36.1
     - 15.8, +380.0 / +3.2
     - 159.5-187.5 / 92.0-109.2
     - 0, 0
     - 31 min, 6.9 GB
   * - ``jrt_sched`` (a debt limit by share that is not in this release)
     - 95f5b91 / a7d16f4
     - 14,049
     - 1,443 (43.6%)
     - 144.4, -514.4 / +66.8
     - 64.6, +80.7 / +47.3
     - 87.7-105.6 / 47.2-60.4
     - 0, 0
     - 17 min, 4.2 GB

The MSHR was routed with the constraints of commit 364f196, where the ports
had no driver or load and the skew was 50 ps for setup and 25 ps for hold at
both corners, and timed again with the new ones. Its worst BC hold path runs
from the ``m_fill_set`` register straight to its output, and its worst WC
setup path from ``s_drop_ctx`` into the ``m_rd_addr`` register. Unpadded, the
same layout reads -10.6 ps setup at WC (an input path, whose capture the
padding makes later) and -12.6 ps hold at BC (an output path, whose launch
the padding makes later), which is why those figures are not judged.

The scheduler row is of a scheduler change that was left out of this
release, so the release's own scheduler has no layout under these
constraints. That layout misses setup at WC by 514.4 ps (TNS -8,120.7 ps) on the
same-cycle pick from ``s_eligible`` to the ``m_pick_ctx`` and
``m_pick_escalated`` outputs, a path between two ports that padding does not
move. Its worst path to a flip-flop has +6.5 ps. Its tree is short, so it is
padded by 144.4 ps at WC and 64.6 ps at BC.

The layouts below were timed with the unit's own tree and no padding, under
earlier constraints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um^2)
     - Utilization
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - TNS
     - DRC
     - Antenna
     - Time
     - Peak memory
   * - ``jrt_div_pool``
     - 24,896
     - 3,346
     - 42.0%
     - +80.7 / +62.9
     - +204.9 / +17.1
     - 0 at both corners
     - 0
     - 0
     - 3 h 40 min
     - 7.6 GB
   * - ``jrt_mshr`` (commit 9625127)
     - 21,034
     - 2,698
     - 42.4%
     - +176.4 / +72.1
     - +405.4 / +31.0
     - 0 at both corners
     - 0
     - 0
     - 2 h 14 min
     - 6.9 GB
   * - ``jrt_box_ctrl`` (commit be7cd23)
     - 38,280
     - 4,860
     - 44.0%
     - +9.4 / 0.0
     - +292.4 / 0.0
     - 0 at both corners
     - 0
     - 0
     - 2 h 27 min
     - 11.3 GB

The divider pool's worst flip-flop setup slack is +80.7 ps at WC and
+1,043.5 ps at BC. The MSHR registers its probe answer, which the miss-wait
walker reads in the same cycle as before, so the compare of a line with every
MSHR has the cycle from the input budget to a flip-flop. Its worst setup slack
between flip-flops is +190.0 ps at WC and +1,020.3 ps at BC. The box control
unit's worst setup path at WC runs from the input ``s_oldest_age`` to the
output ``s_pick_ready``, within the two port budgets, and its worst flip-flop
setup slack is +624.5 ps at WC and +1,254.7 ps at BC. Its hold slack of 0.0 ps
at both corners is on the node word, which passes from ``s_look_data`` to
``m_pipe_node`` as a wire with no cell on the path.

The AXI master and the result unit register the data ahead of each macro
write, with a bypass for a read of the entry being written, because their
first layouts missed setup into those macros straight from input ports. The
second run of the AXI master (commit c87a84f) missed setup by 194.5 ps on the
port-to-port path to ``s_wr_ready``, found 5,822 endpoints with hold
violations (-395.5 ps at worst, inputs straight into the first-beat macros'
read address and into flip-flops), and stopped in the clock tree step after
8,692 hold buffers with ``RSZ-0060 Max buffer count reached`` and -196.3 ps
left. The second run of the result unit (commit c0deac2) left setup at
-57.8 ps on the port-to-port path to ``s_com_ready``, and its hold repair was
at -339.7 ps (TNS -717,554 ps) after 1,500 iterations in the clock tree step,
on inputs that reach flip-flops directly.

Units without a layout under the padded sign-off:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Reason
   * - ``jrt_box_ctrl`` (RTL 1d23209)
     - 33,517
     - detailed routing had not finished when these figures were taken
   * - ``jrt_div_pool``
     - 24,896
     - stopped in detailed routing to give the machine to the units whose RTL changed
   * - ``jrt_deep_lists``, ``jrt_spill``, ``jrt_stack``, ``jrt_axi_master``
     - 84,627, 112,854, 172,796 and 40,885 (table above)
     - over the about 35,000 cells that fit beside the other jobs in 24 GB
   * - ``jrt_setup``, ``jrt_regs``, ``jrt_resume_ctrl``, ``jrt_leaf_pick``, ``jrt_leaf_ctrl``, ``jrt_intake``, ``jrt_inst_xform``, ``jrt_result``, ``jrt_hit_commit``, ``jrt_node_cache``, ``jrt_tri_pipe``, ``jrt_box_pipe``, ``jrt_ray_buffer``, ``jrt_top``
     - 38,692 to about two million
     - as above
   * - ``jrt_fp_add``, ``jrt_fp_mul``, ``jrt_box_mul``, ``jrt_inst_ctrl``
     - under 17,000
     - not run, for want of run time

``make gate-div`` simulates the routed netlist of the divider pool in Icarus
with the PDK's cell models on the vectors of ``make test-div`` (every directed
case and 2% of the random mix, 8,490 divides). All 8,503 checks passed in
9,038 cycles (11 min in Icarus). Every quotient matched softfloatpy with the
RTL's latency of 8 cycles, all six engines were busy through the 1,200-cycle
saturation window, each requester got half of the divides, and the ports
closed and reopened as specified around a reset in mid-traffic.

``make gate`` takes the ``make synth`` netlist of commit 9744174 (2,021,542
cells, 188 RAM macros) through the ``xreset`` run, and it has not run to the
end on this machine. Icarus needs more memory than the machine has to spare.
The compiler parsed the netlist in 44 s to 3.7 GB and was stopped 26 s into
elaboration at 8.6 GB, still growing by about 200 MB/s. A 189,416-cell netlist
(eight copies of the divider pool) took 2.1 GB to compile and 0.7 GB to run,
and both scale with the cell count, so the whole design will need about 22 GB
to compile and 8 GB to run. The checks themselves were tried on the RTL block
with the synthesized divider pool (23,677 cells) in place of its RTL, where
they passed 402 checks in 22 s and 0.5 GB. In the same netlist with every
XNOR2 cell replaced by an XOR2, the hit results came back wrong and the run
failed 10 of its 334 checks.

Seed sweep
""""""""""

``make test-top-sweep`` was run on the RTL of commit be7cd23 on seeds 101 to
111 in full. Seeds 112 to 130 were not run. A seed has 34 runs, the long
forms of the 29 top-level tests and of ``share``, ``saturated``,
``isolation-smoke``, ``parked`` and ``instances``, all with ``+stated_bounds``. Of
the 374 runs, 323 pass and 51 fail, every failure on a bound checker's
assertion. No run disagreed with the reference model, stopped on the
watchdog or timed out. ``backpressure`` passed on every seed, with the rays of
contexts 0, 1 and 3 done by cycle 28,845 to 78,778 of the 400,000-cycle
stall. The largest wait in a passing run is 380 cycles, a held instance
record in ``instances`` on seed 101, against the 418 cycles of ``hold_row_418``.

.. list-table::
   :header-rows: 1

   * - Failing check
     - Bound
     - Failed runs
     - First case
   * - ``commit_list_row_511``
     - commit's divide list within 511 cycles
     - ``stack`` and ``stack-brief`` on every seed, ``errors`` on 104, 109 and 110, ``drain`` on 109
     - ``stack`` seed 101, slot 89 after 513 cycles at cycle 5,101
   * - ``deep_row_pause_26``
     - at most 26 staging pause cycles in one deep wait
     - ``capzero`` on every seed, ``deepreset`` on 102 to 105 and 109 to 111, ``stack`` and ``stack-brief`` on 102, 103, 104, 106, 109, 110 and 111
     - ``deepreset`` seed 102, slot 59 with 28 pause cycles at cycle 1,569
   * - ``box_wait_bound`` and the wait checker's final count
     - a ready ray issues within 511 cycles
     - ``capzero`` on 101, 102, 108, 110 and 111, ``deepreset`` on 111
     - ``capzero`` seed 101, deep box slot 8 at 516 cycles at cycle 26,311
   * - ``instance_step_pause_22``
     - the instance step pauses at most 22 cycles
     - ``counters`` on 101, 102, 103, 106, 107, 109 and 111
     - ``counters`` seed 101, 23 cycles at cycle 35,092

A case is rerun by narrowing the sweep, for example
``make test-top-sweep SWEEP_SEEDS=101 SWEEP_TESTS=stack``. ``commit_list_row_511`` prints no cycle, so
its cycle comes from a rerun on a copy of the bench that advances the
simulation time once per cycle, which runs 10 cycles ahead of the wait
checker's count.

The long stack run keeps a finish or an any-hit record on commit's divide
list for 527 to 614 cycles with 160 to 182 jobs, on every seed. In ``errors``
the list reaches 1,203 cycles with 185 jobs on seed 110. In ``capzero`` and
``deepreset`` the context's staged writes leave slowly or not at all (a cap of
zero, or writes of 300 to 400 cycles), the deep-row pauses reach 209 and 256
cycles, and deep rays wait 519 to 586 cycles.

The deep-row pauses come from the way a context that waits on memory gets its
blocks. In ``make test-top-deep-pause`` context 0 holds 36 staged blocks
against a limit of 25, with all 13 loans out. Each accepted write frees one
block, the head of context 0's deep list reserves it and holds it for about
20 cycles until its writeback spills into it, and every other deep ray of
the context counts those cycles as staging pause once it has waited
``ESC_AGE_BOX``. A deep ray with two older deep rays ahead counts two such
windows. The wait checker and ``doc/interface.rst`` exempt the wait only while
every block the context holds is staged, so a reserved loan is counted.

A second fault adds to it. The loan check of ``jrt_spill`` compares the
registered loan total, which does not yet hold a loan taken in the same
cycle, so ``m_deep_ok`` can grant a block for one cycle and take it back. A
deep ray picked in that cycle fails to reserve and retries into the front of
its deep list while younger rays take the next blocks. Counting the loan of
the current cycle moves the first failure of ``test-top-deep-pause`` to slot 17
with 32 cycles, and takes the four ``deepreset`` and ``capzero`` runs of seeds
102 and 103 to largest waits of 433 to 486 cycles, but it raises the largest
deep wait of ``make test-top-stack`` from 238 to 390 cycles, so it is not in
the RTL.

Misses in detail
""""""""""""""""

The sixteen-context fairness case misses on seeds 134 and 334 through the
debt of its low-weight contexts. They hold two and four slots, so at their
share a ray waits about two rounds of 135 issues, and their heads reach the
box escalation age before their turn. Every pick of context 0 in the measured
windows is escalated, and each escalation is charged. By cycle 6,000 context
0 owes 30 issues on seed 134 and 27 on seed 334, and context 1 owes 31 on
seed 134. A context that owes more than its weight gets no round-robin pick,
so the scheduler cannot make up a window in which it pays back debt or waits
for a new ray. On seed 134 context 1 enters window 2 owing 10 issues and
leaves it owing 2. These figures come from a trace of the box scheduler's
picks and deficits in a copy of commit be7cd23.

Three scheduler changes were measured, and none is in the RTL.

.. list-table::
   :header-rows: 1

   * - Change
     - Seed 134
     - Seed 334
     - Other effect
   * - Pointer moves on after every pick
     - 6.20%
     - 5.54%
     - box escalations of the whole run on seed 134 fall from 49,709 to 3,993
   * - The same, with a box escalation age of 246
     - 5.40%
     - 10.83%
     - 246 is the most that keeps the deep rows at 511
   * - The pointer change and the debt limited to the weight, age 240
     - 1.98% to 4.16% on all five seeds
     -
     - ``make test-sched`` fails its pair, quad and escalation charged cases

Stopping admission from 24 jobs on commit's divide list until it fell below
8 was tried. It cut the finishing wait of ``make measure-wait`` with weights
15, 15, 15 and 1 from 591 to 149 cycles, but it held admission in 126,312 of
128,952 cycles of ``make measure-throughput``, where the list still reached 198
jobs, and the box rate fell to 0.732 box-node tests per cycle, so it is not
in the RTL. On the throughput scene the list reaches 201 jobs and a finishing
ray waits 1,820 cycles on the sphere and 1,458 on the grid (193 jobs), with
the divider busy in 79% of the cycles on the sphere.

CI run
""""""

A clean-clone ``.ci/run`` of commit 3a2e4af with an empty HOME passed in 5,599 s
on two cores of the eight-core machine (``taskset -c 0,1``), while other
simulations and a layout ran on the other cores. Lint and elab passed on 32
builds, ``make xreset`` passed its 426 and 444 checks, and ``make coverage`` ran
the suite with 46 targets passing, none failing and 2 known failing
(``test-commit-bounds`` and ``test-top-deep-pause``). It reached 1,053 of 1,053
lines and 1,421 of 1,422 branches with 7 exclusions and hit all 38 cover
points. ``make formal`` passed 4 of 4, and ``make mutants`` decided all 146 rows.
Lint, elab and xreset took about 7 minutes, coverage about 25, formal about 7
and the mutant table 57. That is under the 120-minute limit of the CI machine
and about three times the half hour that CI aims at.

