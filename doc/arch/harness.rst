Top-level testbench
~~~~~~~~~~~~~~~~~~~

The top-level testbench drives every port of ``jrt_top`` from C++ under
Verilator and checks every result against the reference model. It is built
from the specification, the register header and the port list alone, so it
treats the block as a black box. Every run uses ``--assert``, random initial
state (``+verilator+rand+reset+2``) and fixed seeds.

Structure
^^^^^^^^^

The bench advances one clock at a time. In each cycle it drives all inputs
with the clock low, evaluates, samples every handshake and checks the outputs,
and then raises the clock. The pieces below live in ``dv/tb``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``jrt_bench.h``, ``jrt_bench.cpp``
     - Ray request drivers, result sinks, resume driver, APB driver,
       interrupt monitor, watchdog and scoreboard
   * - ``jrt_axi_mem.h``, ``jrt_axi_mem.cpp``
     - AXI slave memory model with its protocol, isolation and ordering checks
   * - ``jrt_axi_mem_test.cpp``
     - Self-test of the memory model (``make test-axi-model``)
   * - ``jrt_top_tests.cpp``
     - The top-level tests and their ``main``
   * - ``jrt_top_spill_tests.cpp``
     - The spill data and spill order tests
   * - ``jrt_top_deep_tests.cpp``
     - The staging limit, landing gap and deep room tests on deep chains
   * - ``test.mk``
     - Make targets

Each request port has its own driver. It sends a ray as two beats, holds valid
until the beat is taken, and leaves random gaps between beats and between rays.

For the measurements a driver can instead act as a saturated core. It holds a
queue of rays for every context it serves and keeps valid high in every cycle.
After each ray it moves on to the next context in rotation that has a ray
waiting, and a ray that gets RETRY goes straight to the back of its own
context's queue, so the core offers its other contexts' rays first. The
measurement keeps every queue topped up, and the bench counts the cycles in
which a port had nothing to offer, which must stay at zero for a figure to
count. With four contexts on four saturated ports the block answers about
0.8 rays per cycle with RETRY.

Each result sink takes beats with a per-port ready probability, and a test can
stall one port for a long window. The sink checks that a beat is held stable
while it is not taken, that valid is never withdrawn, and that
``m_res_last`` is high on beat 1 only. The APB driver takes every address and
field from ``sw/include/jrt_regs.h`` and fails an access whose ``PREADY`` is
low in its access phase.

In every cycle in which ``rst_n`` is low, the bench checks that the ready
outputs (``s_ray_ready``, ``s_resume_ready``, ``s_apb_pready``,
``m_axi_rready``, ``m_axi_bready``), the valid outputs (``m_res_valid``,
``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``) and ``irq`` are low,
starting with the first cycle of each global reset, before any clock edge has
reset a register. The power-up reset is checked from its first cycle too,
while the registers still hold the random values Verilator gives them, so an
output that reaches a port without ``rst_n`` gating it would fail there. The
AXI monitor sees idle pins in that one cycle.

The memory model holds the scene images as a sparse map of 64-byte records,
each with the contexts that own it. Reads and writes get random latency, so
responses of different IDs come back out of order, while responses of one ID
keep their order. Read beats of different IDs interleave, and AR, AW and W see
random backpressure. SLVERR and DECERR can be injected by address range, on
the n-th read of a context, or at random per context. Spill writes are stored
when their response is sent, so a fill that overtook its spill would read old
data. The model flags every transfer that breaks a rule of the specification:

* ``AxLEN``, ``AxSIZE``, ``AxBURST``, ``AxLOCK``, ``AxCACHE``, ``AxPROT``,
  ``AxQOS`` and 64-byte alignment,
* ``WSTRB`` all ones and ``WLAST`` on the second beat only,
* valid held with a stable payload until its handshake,
* ``RREADY`` and ``BREADY`` high outside reset, nothing valid in reset,
* read IDs 0 to 39 with one read outstanding each, and write IDs equal to the
  slot modulo 32,
* at most one read of a line outstanding per context,
* no more transactions outstanding per context than its ``AXICAP``,
* every read inside a BVH or the spill area of the context on ``AxUSER``,
  and every write inside that context's spill area,
* no fill of a block that was never spilled, and no fill while a spill write
  of the same slot awaits its response.

Scoreboard
^^^^^^^^^^

When a test queues a ray, the scoreboard asks the reference model for its
ANYHIT records and its final record, using the context's root pointer and the
test's any-hit policy. The same policy answers each ANYHIT record on the
resume port, so the model and the bench agree on every decision. Every ray
must return exactly one final result with its own tag, on its own port, and
with its own context. ANYHIT records are compared in order with the model's
candidates, ignoring the slot and park sequence, which only the block knows.

The bench keeps a history of what it believes each context's state to be. It
updates the history at every command it writes, at every error response the
memory sends, and at every STATE read. The final statuses a ray may return
follow from the states its context passed through from two cycles before the
ray's acceptance until its result, because a port can decide on a view of
its context that is up to two cycles old.

The specification gives no bound on how long a context takes to enter ERROR
after an error response. From the response until a STATE read returns ERROR,
the bench therefore counts the context as both ERROR and the state it had
before (RUNNING or DRAINING). For example, a ray accepted a few cycles after
the response can still get RETRY.

.. list-table::
   :header-rows: 1

   * - Context state seen
     - Statuses allowed
   * - RUNNING
     - The predicted one, RETRY
   * - DISABLED
     - REJECTED
   * - DRAINING
     - The predicted one, REJECTED
   * - RESETTING
     - The predicted one, REJECTED, ABORTED
   * - ERROR
     - The predicted one, REJECTED, ABORTED, MEM_ERROR

An invalid ray must return INVALID whatever the state. A predicted status must
match the model in every field, and any other status must carry zeros in every
hit field. A RETRY sends the ray again after a random delay, which is what a
shader would do.

A watchdog ends a test when, for 20,000 cycles while the test waits for
something, no handshake happens at any port or no ray finishes although some
are inside the design. A RETRY does not count as finishing, because a design
that holds every slot keeps refusing the rays that are sent again. The
watchdog prints a ``WATCHDOG`` line with the test, seed, cycle, the condition
and what was pending, and the test fails. A deliberate stall of a result sink
counts as progress for both conditions. Every test ends with
``<name>: N passed, M failed`` and exits non-zero on a failure, and every
failure prints the seed, the ray, the expected and the received record.

Tests
^^^^^

``make test-top`` runs a short version of every test below in one process
and ends with ``top: N passed, M failed``, counting tests. Each test also has
its own target, ``make test-top-<name>``, which runs the full version.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``random``
     - Six scenes in six contexts with random weights, slot quotas, way masks
       and caps, a seventh context sharing the first one's BVH, random ray
       styles, flags and any-hit policies
   * - ``watertight``
     - Closed meshes, including an integer cube where rays pass exactly
       through edges and vertices. Every opaque ray must hit, and every
       non-opaque ray whose candidates are all ignored must report exactly two
       crossings, one front-facing
   * - ``axis``
     - Axis-parallel rays, with -0 and subnormal direction components
   * - ``origins``
     - Origins on quantized box faces and on triangle edges and vertices
   * - ``admission``
     - INVALID for each validity rule and the valid boundary cases, RETRY at
       a context's maximum, slot shares reached exactly (224 slots for a
       context alone, 56 and 168 for weights 1 and 3), a minimum above the
       weighted limit clamped for its own context and for the others,
       REJECTED in DISABLED, DRAINING, RESETTING and ERROR
   * - ``backpressure``
     - One result port stalled while the other three finish their rays. A
       result held for a stalled port keeps its slot and can keep a commit
       entry, so the stalled port gets only 24 rays, all of context 2. The
       rays of contexts 0, 1 and 3 must all finish before the port is
       released, which happens as soon as they have or after 400,000 cycles
       (30,000 in the short run)
   * - ``errors``
     - SLVERR mid-traversal in one context, DECERR on one node in another and
       an error on a spill write in a third, with ERR_INFO, ERR_ADDR, EVENT,
       IRQ_STATUS, recovery through RESET, and an untouched fourth context.
       The third context is sent only rays that the model says spill, so its
       write error is sent in the short run too
   * - ``reset``
     - Global reset in mid-traffic with random inputs during reset, then rays
       on every port, a resume and an APB read in the first cycle after reset.
       The second reset comes while ``irq`` is high from an enabled drain
       event
   * - ``registers``
     - Reset values of every register, refused writes (read-only, unmapped,
       illegal values and sums, commands in the wrong state, root and spill
       changes while running), field masks, EVENT write-one-to-clear and the
       interrupt
   * - ``drain``
     - Drain of one context and reset of another with rays parked for
       any-hit, under traffic, twice, then normal traffic
   * - ``resume``
     - Duplicated, stale, wrong-tag, wrong-context and reserved-decision
       resumes with RESUME_DROPS checked exactly, then parked rays aborted by
       a context reset and their tags reused by new rays that park, while the
       late resumes for the old candidates arrive
   * - ``stack``
     - Rays down deep BVH chains in four contexts, picked by the model's
       deepest stack so that many stop at exactly 8, 9, 16 or 17 entries.
       Write responses come 20 to 250 cycles late and out of order, so spills
       and fills of one ray overlap, and first-hit rays finish with spilled
       stacks while other contexts take over their slots. The test prints how
       many spill writes, reordered responses, fills within eight cycles of
       their slot's last write response and slot handoffs between contexts
       it saw, and fails if any of them is zero. It also fails if a ray spills
       in a slot while another context's spill write of that slot is open
   * - ``capreset``
     - Context 0 at a cap of 1 spills behind its one outstanding read, its
       AXICAP is written to 0 and it is reset while context 1 keeps spilling
       and filling. The reset must reach DISABLED, context 0 must issue no
       AXI transaction once the new cap has had 64 cycles to act, and every
       ray returns one allowed result
   * - ``counters``
     - CACHE_MISSES, SPILLS, FILLS and ANYHITS of three contexts read
       throughout the traffic and compared with the AR handshakes (ARID below
       32 and 32 to 39), AW handshakes and ANYHIT beat-0 handshakes the bench
       counted before each read's access cycle, so reads in a cycle with an
       update are checked too. AXI_OUTSTANDING must lie between the
       transactions outstanding on the ports and the cap, and MSHRS_HELD must
       not exceed the cap. A context reset clears its counters and no other
       context's. The second of the two rounds runs at escalation ages of 12,
       so that all three schedulers escalate, and at the end each context's
       ESCALATIONS, with what its resets cleared, must equal the escalated
       issues that the wait checker counted for it at the scheduler and path
       outputs. The test fails if a pipeline did not escalate.
       ``test-top-counters-pause`` runs it on seed 37
   * - ``deepshare``
     - Weights 15 and 1 on saturated cores over deep chains that spill. Box
       shares from BOX_ISSUES must be within 5% of the weight shares in every
       10,000-cycle window. The box issues per cycle are printed, and each
       context's deep issue rate from SPILLS over the windows, since every
       deep issue stages one block
   * - ``overflow``
     - Rays from below deep chains of 265 and 266 triangles. In the first
       context every stack reaches 264 entries (eight on chip and 32 spilled
       blocks) and the ray finishes normally. In the second every ray needs a
       33rd block and finishes with STACK_OVERFLOW
   * - ``spillwait``
     - First-hit rays that finish right after spilling, sent one at a time
       with write responses 250 to 300 cycles late. While the finished ray's
       spill write is still open, IN_FLIGHT must read 1 and FREE_SLOTS 255,
       and 64 cycles after the response IN_FLIGHT must read 0. The test fails
       if no ray finishes with its write open
   * - ``drainpark``
     - DRAIN of a context while its rays are parked for any-hit and their
       resumes come up to 800 cycles late. The context must read DRAINING,
       refuse new rays with REJECTED, finish every ray without ABORTED, and
       then reach DISABLED with DRAINED set
   * - ``slverr``
     - One SLVERR on a node read of one context while three contexts have
       rays in their box lists. The context must enter ERROR with ERR_INFO
       1, the other two stay RUNNING with their results unchanged, and a
       RESET returns it to DISABLED
   * - ``bvherror``
     - A child meta byte with bit 5 set under the root of one context,
       instance records with bit 0 of the BLAS base set in a second, and an
       instance child in a BLAS root in a third. Some rays of each context,
       but not all, must finish with BVH_ERROR, and every context stays
       RUNNING with no event set
   * - ``deepreset``
     - RESET of a context at weight 1 and a cap of 1 beside one at weight
       15, while its deep rays wait for staging blocks behind its own spill
       writes answered 300 to 400 cycles late. The reset must reach DISABLED
       with RESET_DONE and abort some rays, the other context keeps
       spilling, and the context runs again after ENABLE
   * - ``outstanding``
     - The ``counters`` traffic at the reset escalation ages, with
       AXI_OUTSTANDING compared exactly with the address handshakes less the
       last responses that the bench saw before the read's access cycle
   * - ``drainweight``
     - Context 0 at weight 1 and context 1 at weight 15 on saturated cores,
       read latency 60 to 120 cycles. Once context 1 holds 200 slots it is
       drained, and context 0 must hold no more than 14 slots while context
       1 still holds any. Context 1 is enabled again, fills up, and its
       weight is written to 1. IN_FLIGHT of both is read every 16 cycles,
       and the two must never hold more than 224 slots together
   * - ``capzero-deep``
     - Two contexts on deep chains. One spills, its AXICAP is written to 0
       while its blocks are staged, and the other sends 160 deep rays that
       must all finish while it is held. The held context must issue no
       transaction once the cap has had 64 cycles to act, and its rays finish
       once the cap is raised. The held context is at weight 1 in the first
       round and 15 in the second, and the other one at 15 and then 1. The
       wait checker's deep line must count at least one issue per spill write
       of the deep context, with no wait past 511
   * - ``enable-share``
     - Context A (weight 15) with write responses 600 cycles late, context B
       (weight 1) and context C (weight 15), all on deep chains. C starts
       DISABLED and is enabled once A has filled its staging share and loans,
       then gets 96 deep rays. Every ray must return the model's result and
       no counted wait may pass 511
   * - ``resume-all``
     - Four contexts at weights 1, 3, 2 and 4, whose slot limits add up to
       224, each sent 16 rays more than its limit. Every ray is
       FORCE_NON_OPAQUE and has a candidate, and resumes are held back until
       all 224 held slots are parked (FREE_SLOTS reads 32). Then the 224
       resumes go in on consecutive cycles. The wait checker's resumed line
       must count them, with no wait past 511
   * - ``result-stall``
     - Saturated cores, port ``p`` with context ``p`` at weights 15, 15, 15
       and 1. Port 1 and later port 3 are held not ready for 5,000 cycles.
       The other ports must finish rays in each 1,000 cycles of a stall, and
       the stalled port's results must all arrive after it
   * - ``guessed-resume``
     - Context 0 (weight 1) sends rays that park at least twice, beside one
       and then three saturated cores of hitting rays at weight 15. From the
       match of a ray's first resume until its second ANYHIT record arrives,
       a resume with the next park sequence is sent every 8 cycles. Each
       guess counts as a drop in RESUME_DROPS, since exactly one of the
       guesses and the real resume for that park can match, and every result
       must match the model. Each phase ends with the idle checks
   * - ``spill-backpressure``
     - Rays up a 30-node chain along z whose nodes push three leaves each,
       so every ray spills 11 blocks, 16 in flight at AXICAP 2 with AW and W
       held back part of the time. Every spill write must equal the model's
       block for its ray, and every fourth ray ignores all its candidates so
       that every entry that comes back from a fill is used
   * - ``spill-backpressure-two``
     - The same on two contexts at weights 1 and 3
   * - ``spill-order``
     - The same load with write responses 40 to 200 cycles late. Each ray's
       blocks must be written in the order the ray staged them
   * - ``fill-turn``
     - 120 chain rays on each of two contexts, beside two contexts that walk
       8,192 triangles through one cache way each, every context at AXICAP
       5. ARREADY is high one cycle in three, AWREADY and WREADY always, and
       write responses come 10 cycles late. The AXI master checker's
       ``axi-turns`` line must show no request passed over more than twice
   * - ``staging-one``
     - Context 1 at weight 1 and AXICAP 3 on a 50-node chain beside four
       contexts at weight 15 and AXICAP 4 on 40-node chains, so context 1's
       staging limit is one block. Every ray goes deep, writes answer in 15
       to 70 cycles with AWREADY high three cycles in four, and one ray in
       three is context 1's. The stated bounds are on
   * - ``staging-twelve``
     - The same chains on twelve contexts at weights drawn from the seed,
       five of them at a one-block staging limit
   * - ``landing-gap``
     - Context 1 (weight 1, AXICAP 3, 50-node chain) and context 2 (weight
       15, AXICAP 4, 40-node chain) with the same write latency, so stack
       fills return under pushes. The stated bounds are on
   * - ``deep-room-one``
     - Sixteen contexts at weights 1 to 15 and 15, each at AXICAP 2 with
       cache way ``c mod 8`` and a chain of 30 to 49 nodes whose leaves hold
       one or two triangles, at 0x2000_0000 plus 0x1_0000 per context and
       0x800 more for contexts 8 to 15. Every port keeps four rays of every
       context waiting as a saturated core for 40,000 cycles (400,000 with
       ``+long``), and then every ray must finish with the model's result.
       Reads are answered 300 to 500 cycles after their address, so each
       node fill hands back a long run of chained rays, and writes in 15 to
       70 cycles with AWREADY high three cycles in four. The escalation ages
       stay at reset and the stated bounds are on. When an assertion stops
       the run, the bench prints the slots of each context by their last
       spill write, since the checkers name only the slot
   * - ``deep-room-wait``
     - The load of ``deep-room-one`` without the stated bounds. It judges
       the 511-cycle bound on every ray, the deep head's own wait for a
       block (26 cycles), the landing gaps and the cycles in a row that a
       deep head loses to reissues (1), and leaves out the staging
       pause of the deep rows, which also counts the reservation windows of
       the context's own older deep rays
   * - ``inst-alone``
     - Context 3 alone at weight 1 on a five-node top chain. Every node holds
       its inner child, one instance and two or three leaves of one triangle
       farther along z. The five instances have the identity matrix shifted
       by 0 to 3 along z and share one 12-node BLAS built the same way, and
       their boxes reach down to the start of the rays, so a hit in one
       instance never culls another. Rays go up z from just below the chain,
       and the model must find five instance entries for every one. Every
       port keeps four rays waiting for 40,000 cycles (400,000 with
       ``+long``), and reads are answered 1 to 60 cycles after their
       address. The ages and quotas stay at reset and the stated bounds are
       off. The test judges the longest held-record wait against the row of
       its weight set (280 cycles and 6 for each record that the setup limits
       allow ahead, 370 for a lone weight-1 context) and every path of the
       wait checker against 511, and fails when no record was held or no
       object-space ray was set up. No checker prints how many records are
       held at once, so that count is not judged
   * - ``inst-alone-deep``
     - The load of ``inst-alone`` on a seven-node top chain over a 19-node
       BLAS, with reads 1 to 100 cycles late
   * - ``inst-mix``
     - A weight-1 context on an instanced chain of 5 to 7 nodes over a BLAS
       of 12 to 19 nodes, beside one to five contexts at weights drawn from
       the seed. Each of those is on an instanced chain as well, or in one
       case of four on a chain of 8 to 15 nodes with triangle leaves alone.
       A weight set whose setup limits allow more than 23 records ahead of a
       held record is drawn again, since 23 is the checker's row. The ports,
       reads and judgment are those of ``inst-alone``. Seed 6 gives context
       2 at weight 1, context 15 at weight 15 (both instanced) and context 4
       at weight 1 without instances, so ``W`` is 17 and the held-record row
       376

The setup tests (``inst-pair`` to ``inst-weights``, in
``jrt_top_setup_tests.cpp``) saturate the setup family and the instance path
as the measurements do, with weights 1 and 15 or sixteen contexts, two or
more instance entries per ray, parked any-hit candidates, escalation ages
at reset, 32, 12 or 1, and weights that rotate. Each checks every result
against the model and at the end judges the checkers' figures against the
budget's rows for its weight set at the reset ages: setup and object-space
waits, held records, the instance step pause and 511 on every path. A run
also fails if its load never reached what it is about (no held record, no
world escalation where one is wanted, no RETRY).

The held-record tests (``inst-alone``, ``inst-alone-deep`` and
``inst-mix``, in ``jrt_top_held_tests.cpp``) write their chains record by
record, as the deep tests do, and take their rows from the setup limits of
the specification. Admission lets a context reach ``ceil(16 * w / W)`` rays
counted in ``setup(c)``, so a lone weight-1 context has 16 and at most 15
records can be ahead of one of its held records. Its held-record row
is then 280 + 6 * 15 = 370 cycles at the reset ``ESC_AGE_LEAF``, leaving out
the instance step pause that the budget lists as a miss, and every path must
stay within 511 cycles. The wait checker asserts 418 (``hold_row_418``), the
row of sixteen contexts, so a wait between a test's own row and 418 is caught
only by the test's figures.

The staging tests (``stage-weights`` to ``stage-capone``, in
``jrt_top_stage_tests.cpp``) send only rays that the model finds deep, each
on a chain of its context's own, and check every spill write against the
model's blocks for that ray (content, slot and the ray's staging order).
They run in rounds from a cold cache and cover weight sets with a context at
a one-block staging limit, sixteen cold contexts, fills under the pushes of
other contexts, chained rays reissued as a stream, weights, caps and modes
changed every 1,500 cycles, a busy weight-15 context lowered to 1, and
AXICAP 1 with slow writes.

``test-top-fair-sixteen`` (in ``jrt_measure.cpp``) runs sixteen contexts at
weights 1 to 15 and 15 on saturated cores for eight 10,000-cycle windows, the
first starting 15,000 cycles after reset, on seed 1214. Each context walks a
chain of 72 layered triangles of size 0.6, with rays from a small patch at
z = 150 down to the whole square at z = -100 (the load of ``make
measure-fairness-sixteen`` in ``doc/arch/measure.rst``). Every result is
checked against the model and the idle checks end the run. The test prints
every window and context with its box issues, expected share, deviation and
ESCALATIONS, prints each window and context beyond 5% as a case with the
seed, and fails when any of them passes 5%.

``test-top-fair-sixteen-small`` runs the same load and checks on seed 1203
with the triangles of size 0.0625 that the other layered scenes use. Both
tests also print, for every context, the longest run of measured cycles in
which it had no admitted ray in the block, and the longest such run that began
before the measured cycles (see ``doc/arch/measure.rst``).

The ``stack``, ``capreset``, ``deepshare``, ``instmask``, ``outstanding``
and ``drainweight`` tests are left out of ``make test-top`` and run as their
own CI targets (``test-top-stack`` and so on), so a known failure in one of
them does not hide the others. ``test-top-stack-brief`` runs the short
version of ``stack`` (640 rays) the same way. The five tests from
``capzero-deep`` to ``guessed-resume`` and ``deep-room-one`` run the same
way, and their targets add ``+stated_bounds`` (``TOP_BOUNDS_TESTS`` in
``test.mk``), so the staging pause and commit's divide list are asserted in
CI as well. ``deep-room-wait`` is its own CI target without them.

A test can hold every resume back with ``Bench::resume_hold_until``, watch
each resume as the port takes it with ``on_resume_taken``, and delay one
context's write responses with ``write_delay_by_ctx`` of the memory model.

At the end of most tests the bench waits for the memory to go quiet and reads
FREE_SLOTS (256), FREE_MSHRS (32), IN_FLIGHT (0), RESUME_DROPS (within the
range the bench counted) and RAYS_DONE (the number of admitted rays it saw
finish), and compares ``irq`` with IRQ_STATUS and IRQ_ENABLE.

Seeds and sweeps
^^^^^^^^^^^^^^^^

A top-level test has three forms. ``+short`` is the form that ``make
test-top`` runs in CI, the full form runs with no option, and the long form
(``+long``) is the one the sweep runs. For the tests that run in ``make
test-top`` the long form is the full form. The tests that CI runs as their
own targets in the full form (``stack``, ``capreset``, ``deepshare``,
``instmask``, ``outstanding`` and ``drainweight``) take more rays, rounds,
windows or cycles under ``+long``, and so does ``counters``, which shares its
traffic with ``outstanding`` except for the escalation ages of its second
round. The long form of ``stack-brief`` is that of
``stack``.

Every test target takes ``SEED=<n>`` to run its full form on another seed,
for example ``make test-top-drain SEED=107``. ``make test-top-sweep`` runs
the long form of every top-level test, and the share, saturated,
isolation, parked and instance runs, on seeds 101 to 130 with
``+stated_bounds`` and the wait checker asserting, ``TEST_JOBS`` runs at a
time (four by default). It is not part of CI,
because it takes hours. The tests that have come closest to the wait bounds
(``SWEEP_FIRST``) run on every seed before the others start. Each run goes on
past a failed assertion, and the sweep prints one line per seed and test
with PASS or FAIL, the largest wait that the wait checker printed and the
first failure. The lines are also kept in ``build/sweep/summary.txt``. A run
passes only when it exits with 0, prints the wait checker's figures and has
no failed check or assertion. A run that cannot start, leaves no exit code or
runs past ``SWEEP_TIMEOUT`` seconds (3,600) fails, and the target fails when
any run fails. ``SWEEP_SEEDS`` and ``SWEEP_TESTS`` narrow it, for example
``make test-top-sweep SWEEP_SEEDS="101 102" SWEEP_TESTS="drain stack"``.

Adding a test
^^^^^^^^^^^^^

A test is a function in ``jrt_top_tests.cpp`` that builds a ``Bench``, loads
its scenes with ``load_worlds`` (or ``Bench::load_scene``), resets and
configures the contexts, queues rays with ``Bench::send`` and waits with
``Bench::wait_all_done``. Expected values always come from the model through
``send``. A test that needs one exact status per ray records the tags and
checks them with ``check_statuses`` after the run. Add the function to
``kTests`` with its seed and its name to ``TOP_TESTS`` in ``test.mk``, and
scale its ray count with ``scaled(full, short)`` so that ``make test-top``
stays short.
