Performance measurements
~~~~~~~~~~~~~~~~~~~~~~~~

The four targets of the requirements are measured on the whole block in the
top-level testbench, from the ports and the registers only. Every measurement
checks each ray it sends against the reference model, exactly as the tests do,
and gives no figure when a result is wrong, the watchdog fires or the load it
needs was not reached. The measurements live in ``dv/tb/jrt_measure.cpp`` and
build their own Verilator model next to the one of the tests. They are kept
out of CI.

.. list-table::
   :header-rows: 1

   * - Target
     - Make target
     - Requirement
   * - Throughput
     - ``make measure-throughput``, ``make measure-throughput-paced``
     - At least 0.8 box tests per cycle, coherent primary rays, 4,096-triangle
       grid, warm cache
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
     - A ready ray issues within 511 cycles (``ESC_AGE + 255`` at reset)

Each prints one line with the figure, the target and PASS or MISS, and exits
non-zero on a miss.

Load
^^^^

The measurements keep a set number of rays open for each context rather than
filling the port queues, and send each context's rays on its ports in turn.
Every context is held eight rays above the slots it may fill under the
admission rules. We do this because a RETRY costs an admission decision like
any other ray. With every port holding hundreds of rays that come back after
each RETRY, the one decision per cycle goes mostly to contexts that are
already at their quota, so the others never fill their slots and the box
split follows the admission traffic instead of the weights. Weights 1, 2, 3
and 6 gave shares of 0.115, 0.228, 0.341 and 0.317 that way.

Rays are drawn again when the model shows that their stack would need more
than the eight entries kept on chip, so spill and fill play no part in these
figures. The scenes of the fairness and wait measurements are random soups of
96 triangles with two triangles per leaf (about 120 records), one per
context, each in two cache ways of its own. A warm context reads memory a few
times per 10,000 cycles.

Fair sharing
^^^^^^^^^^^^

Contexts 0 to 3 run with weights 1, 2, 3 and 6, minimum slots at three
quarters of their weighted share (16, 32, 48 and 96) and an AXI cap of 8, the
other twelve contexts with a cap of zero. Their rays are aimed at random
points of the scene, so most rays miss and take about five box steps each,
which keeps the box pipe, not the divider, the busy resource. After 20,000
cycles of warm-up the testbench reads every context's BOX_ISSUES at the edges
of eight consecutive 10,000-cycle windows. A read takes two cycles and every
edge reads the contexts in the same order, so each context's count spans
exactly 10,000 cycles. The share of a context is its count over the sum of
the four counts, and the figure is the largest deviation from ``weight / W``
over every window and context, relative to ``weight / W``. The run counts as
saturated only if every context holds at least its minimum slots at every
edge (IN_FLIGHT).

Consecutive windows are measured, not every sliding window.

Isolation
^^^^^^^^^

The victim (context 0) has ways 0 to 3, a minimum of 32 slots and a soup of 48
triangles whose rays are aimed at its triangles. The three aggressors have
ways 4 to 7 and soups of 2,048 triangles, far larger than their ways, and
aim random rays at random triangles. All four have weight 1 and a cap of 8,
and each aggressor keeps its quota of 64 slots filled from its own port. The
victim keeps a fixed number of rays open on port 0. Each case runs twice from
reset with the same seed and the same settings, once with the aggressors idle
and once with them firing, and the victim's completion rate is the change of
its RAYS_DONE over 40,000 cycles after 20,000 cycles of warm-up.

The victim runs with four rays open and with 32. With four rays its solo
demand stays inside its quarter share of box issues and of the divider, and
the target is judged on this case. With 32 the victim alone uses 95% of the
divider, so three equal contexts must take most of that away from it
whatever the cache does, and the figure measures sharing rather than
isolation. Both are printed.

Bounded wait
^^^^^^^^^^^^

Issue times are not visible at the ports, so the wait is bounded from both
sides. Contexts 0 to 2 run with weight 15 and context 3 with weight 1 and a
minimum of 48 slots, so that its lists stay long and age escalation has to
serve it. Each case below runs from reset.

* Long rays everywhere. Context 3's BOX_ISSUES is read back to back, once
  every second cycle, for 100,000 cycles. The longest stretch between two
  increments is a lower bound on the longest wait of the head of its box list,
  provided the list was not empty, which 48 rays of five box steps each make
  near certain.
* One-step rays for context 3 against long rays. Its rays start outside the
  scene and point away from it, so each takes one box step and no triangle
  test. Their latency, from the last request beat to the result, less that
  step, bounds the time each spent in all its lists together. A largest value
  of 511 or less would show the target for these rays.
* One-step rays everywhere, which loads the divider and leaves the box pipe
  mostly idle, and the same rays one at a time on an idle unit. The
  difference of the two latencies is time spent waiting under load, nearly
  all of it in the setup list.

The figures say nothing about the leaf lists, and the lower bound assumes a
ready ray that cannot be seen.

Throughput
^^^^^^^^^^

``make measure-throughput`` queues all 16,384 rays of a pass at once. Its
rays then return RETRY about once per cycle, and after the first 20,000 cycles
the block finishes about one ray per 95 cycles while counting 31 box issues
and 65 leaf issues per finished ray, against the model's 6.1 box steps and 5.6
triangle tests. ``make measure-throughput-paced`` sends the same rays over the
same scene, but keeps at most 256 of them open. All slots stay held and no ray
is refused, and the block then finishes a ray every 10.3 cycles with 6.2 box
issues per ray, so the refused rays, not the full slots, cause the slowdown.
The paced measurement takes the model's box steps of the measured pass over
its cycles as the figure, and also prints the BOX_ISSUES rate.

Smoke tests
^^^^^^^^^^^

Two short versions run in CI with the other tests. ``make test-top-share``
runs the fairness setup for one window after 5,000 cycles and holds it to the
same 5%. ``make test-top-isolation`` warms a victim of 16 triangles on ways 0
to 3 alone, checks that it then reads nothing from memory for 4,000 cycles,
starts the three aggressors on ways 4 to 7 and checks that over the next
5,000 cycles the victim still reads nothing and keeps finishing rays, and that
the aggressors do miss. Both end with the idle checks of the other tests
(FREE_SLOTS, FREE_MSHRS, IN_FLIGHT, RAYS_DONE). Each runs in about ten
seconds once built.

Results
^^^^^^^

These figures were measured with stack spill and fill in place, although no
measured ray needs them.

.. list-table::
   :header-rows: 1

   * - Make target
     - Figure
     - Target
     - Result
   * - ``measure-throughput``
     - 0.320 box issues per cycle, divider utilization 0.12, miss rate 0.061
     - 0.8
     - MISS
   * - ``measure-throughput-paced``
     - 0.594 box-node tests per cycle (0.604 box issues), divider
       utilization 1.00, 10.3 cycles per ray
     - 0.8
     - MISS
   * - ``measure-fairness``
     - Largest deviation 0.04% of ``weight / W``, box pipe busy in every cycle
     - 5%
     - PASS
   * - ``measure-isolation``
     - 97.4% with four rays open (65.8% with 32), no victim read in either
     - 90%
     - PASS
   * - ``measure-wait``
     - Box list at least 72 cycles without an issue, one-step rays at most
       1,247 cycles in all lists, 1,159 cycles with only the divider loaded
       against 67 on an idle unit
     - 511 cycles
     - MISS

The grid's primary rays need 6.87 divides per ray in the model (three at
setup, three at commit and about one for the culling distance), so the
divider's 6/9 divides per cycle allow at most 0.097 rays and 0.595 box steps
per cycle. The paced run sits at that limit, and 0.8 needs about 0.9 divides
per cycle for this scene.

The one-step rays with only the divider loaded waited about 1,090 cycles
beyond their idle latency, in the setup and box lists together, with the box
pipe busy in about a fifth of the cycles. That is more than twice the bound, so the
setup list very likely exceeded it. It matches the slots over the setup rate
(256 rays over 0.222 per cycle is 1,150 cycles). Admission lets a context's
rays fill its slots whatever the setup rate, so once the divider is the busy
resource every ray waits for the whole backlog ahead of it.

In the wait measurement escalation gives context 3 about one box issue in
eight instead of one in 46, because its minimum of 48 slots is above its
weighted share. The fairness guarantee of the specification does not say
what happens when a minimum slot quota is above a context's weighted share.
