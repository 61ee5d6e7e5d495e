# Jonkoping-RTU

Jonkoping-RTU is a shared ray-traversal unit for a four-core GPU shader
cluster. It keeps 256 rays in flight across 16 isolated contexts, tests one
four-wide BVH node and one watertight triangle per cycle, and has a 32 KiB
way-partitioned non-blocking node cache, two-level instancing and a shared
FP32 digit-recurrence divider. It is written in Verilog-2005 for one clock at
333 MHz on ASAP7.

```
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
```

## Features

- Four 256-bit ray request ports, four 128-bit result ports and a resume
  port for any-hit decisions
- 256-bit AXI4 master with the context on AxUSER, APB register port, one
  level interrupt
- 16 contexts with weights, slot quotas, cache way masks and AXI caps
- Watertight FP32 triangle test with a fixed edge tie-break, and a
  conservative box test on quantized four-wide nodes
- Deferred division with exact candidate compares, and a culling distance
  bounded from a reciprocal table without the divider
- Refusals decided at every port in parallel, and admission paced by weight
- A shared pool of 40 spill staging blocks with a deep list per context
- Per-context counters (finished rays, box and leaf issues, escalations,
  misses, spills, fills, any-hit records) and occupancy registers

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the verification plan `doc/verification.rst`, and the
review record `doc/design_review.rst`. The
register header for software is `sw/include/jrt_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, a `.f` filelist per build, bound checkers in `rtl/sva/` |
| `dv/` | Reference model, scene generator, unit and top-level testbenches |
| `doc/` | Specification and design documents (reStructuredText) |
| `model/` | Protocol models of the node cache and the stack |
| `sw/include/` | Register header |
| `syn/` | Synthesis and layout configuration |

## Running

The test command, run by CI, is

```
make ci
```

It runs lint, elab, coverage, formal and mutants. The suite of `make test`
runs once in CI, inside `make coverage`, which runs the same targets and seeds
with every bound checker asserting on models that also count coverage, and
fails on any failing test before it judges the coverage figures.

| Target | What it checks | What it leaves out |
|---|---|---|
| `make lint` | Verilator -Wall and slang on every filelist in `rtl/` | Testbenches and checkers beyond what the filelists pull in |
| `make test` | Every unit and top-level test on fixed seeds, with every bound checker asserting | The long runs and measurements (`test-*-long`, `test-*-sweep`, `measure-*`) |
| `make elab` | Yosys on every filelist, failing on latches, loops, undriven and multiply driven nets | Synthesis and timing (`make synth`) |
| `make coverage` | The `make test` suite on coverage models, then 90% of the lines and branches of `rtl/jrt_*.v` after the exclusions of `dv/coverage/exclusions.txt`, and every cover point of `dv/coverage/cover_points.txt` hit | Toggle and expression coverage, and the measurements |
| `make formal` | Bounded proofs of ready-list slot ownership, MSHR merging with the drop of unsent reads, and scheduler wait at small sizes (`dv/formal/`) | Full sizes and unbounded proofs |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants.tsv`, each against its test or an equivalence proof | Faults on lines outside the drawn rows |

The CI machine has two cores, and `.ci/run` took 1,488 s there on the
previous release.

The coverage and mutant models are built at `-O0` (`SIM_OPT`). The box pipe's
coverage model compiles in 98 s of CPU time at `-O0` against over ten minutes
at `-O1`, and the slower simulation costs far less than that.

The tests need Verilator, slang, Yosys, a C++ compiler and Python 3 with
numpy and softfloatpy, and the proofs need SymbiYosys and eqy with the yices and
bitwuzla solvers.
`.ci/run` installs the Python packages in a virtual environment and stops
with a message if a tool is missing. `make model` runs the protocol models
with rumur and is not part of CI.

## Measured results

Each figure names the make target that measured it.

| Figure | Value | Target |
|---|---|---|
| Divider pool, sustained divides per cycle with six engines | 1.000 (6/6), requesters 50.00% each | `make test-div` |
| Ray setup with the real divider, rays per cycle | 0.333 | `make test-setup` |
| Scheduler unit, worst share error over 10,000-cycle windows at ESC_AGE 256 | 3.95% of the weight share (weights 1 to 15 and 15) | `make test-sched` |
| Scheduler unit, largest wait at ESC_AGE 256 (bound 511) | 270 cycles | `make test-sched` |
| Message protocol model, 2 threads, liveness included | 868,300 states, 166 to 180 s | `make model` |
| Pipeline protocol model, 2 threads, liveness included | 282,913 states, 78 s | `make model` |

Synthesis with the stock flow at the ASAP7 slow corner and a 3.0 ns clock,
before placement, with 40% of the cycle outside every port
(`make synth UNIT=<build>`):

| Build | Area (um^2) | Worst setup slack to a flip-flop (ps) |
|---|---|---|
| `jrt_fp_add` | 206 | +442.5 |
| `jrt_fp_mul` | 558 | +321.7 |
| `jrt_box_mul` | 322 | +776.0 |
| `jrt_div_engine` | 570 | +895.5 |
| `jrt_div_pool` (with the nine-cycle engine) | 1,947 | +588.6 |
| `jrt_setup` | 4,626 | +573.5 |
| `jrt_inst_xform` | 7,353 | +140.6 |
| `jrt_box_pipe` (148,090 cells, 25 min 13 s) | 19,067 | +1,099.8 |
| `jrt_tri_pipe` | 14,472 | +1,146.5 |
| `jrt_hit_commit` | 10,615 | +486.2 |

The whole design is built by `make synth` (unit `jrt_top`). Its RAM arrays are
the PDK's macros, tiled by the RAM wrappers as the storage section of
`doc/architecture.rst` lists. Every unit under `jrt_top`, and the spill, MSHR
and node cache parts, stays a module of its own (`syn/keep_units.tcl`), so ABC
maps one unit at a time with the flow's area script. Constants and unused
outputs still cross the unit ports, which trims the ray buffer's read lanes to
the fields each reader uses.

The first whole-design run with the units kept as modules (`make synth`)
spent 48 minutes in the Yosys passes, with Yosys at up to 4.3 GB, and then
mapped the units one at a time. ABC times of the slower units in that run,
from its log sampled every 15 s:

| Unit | ABC time with the area script |
|---|---|
| `jrt_ray_buffer` | 10 min 2 s, at least 3.8 GB |
| `jrt_box_pipe` | 8 min 32 s, at least 4.4 GB |
| `jrt_hit_commit` | 3 min 0 s |
| `jrt_inst_xform` | 2 min 46 s |
| `jrt_node_cache_lists` | 2 min 31 s |
| `jrt_node_cache_port` (each of two) | 2 min 15 s |
| `jrt_intake` | 2 min 15 s |
| `jrt_node_cache_lines` | 2 min 15 s |

The ray buffer is slow in ABC because its control state is 256 x 148 bits of
flops written through six ports and read through up to nine lanes.
`jrt_box_pipe` is slow because of its size. It holds 12 `jrt_fp_mul`, 24
eight-row bound multipliers (`jrt_box_mul`) and 36 `jrt_fp_add`, 148,090
cells in all. The bound multipliers replaced 24 full `jrt_fp_mul` in the
slabs, bit for bit, but saved only 667 um^2 (19,734 before), because
synthesis had already dropped the zero rows of the old bound operand. Each
of the 24 still normalizes its step on its own, although the four children
share one step per axis and side.

That run was on the RTL of this release. It ended while ABC
mapped its last unit (`jrt_tri_pipe`), 1 h 49 min after it started, and never
reached the timing step, so the whole design still has no area, cell count,
flip-flop count or slack.

The first build with its arrays on macros, with the unit settings above
(`make synth UNIT=jrt_result`, 5 min 34 s):

| Build | Area with macros (um^2) | Cells | Flip-flops | RAM macros | Worst setup slack to a flip-flop (ps) |
|---|---|---|---|---|---|
| `jrt_result` | 13,695 | 75,680 | 9,241 | 16 fakeregfile_128x64 (4,403 um^2) | +1,095.4 |

Top-level targets of the requirements, measured through the ports against
the reference model on saturated cores (each a make target outside CI;
`doc/arch/measure.rst` explains each figure):

| Target | Figure | Required | Make target |
|---|---|---|---|
| Throughput, coherent primary rays, 4,096-triangle closed mesh, warm cache | 0.827 box-node tests per cycle, 6.00 divides per ray, divider utilization 0.75 | at least 0.8 | `make measure-throughput` |
| Throughput on the 4,096-triangle grid (not judged) | 0.720 box-node tests per cycle, 5.92 divides per ray | none | `make measure-throughput` |
| Fair sharing, 10,000-cycle windows | largest deviation 0.06% of the share with weights 1, 2, 3, 6 and 0.00% with 1, 15 | within 5% | `make measure-fairness` |
| Isolation, victim on disjoint ways against three aggressors | 97.4% to 99.5% of its solo rate in every case inside its weighted share | at least 90% | `make measure-isolation` |
| Bounded wait, fifteen contexts at weights 1 to 15 | largest waits 57, 32 and 30 cycles (setup, box, leaf), no escalation | 511 cycles | `make measure-wait` |
| Bounded wait, weights 15, 15, 15 and 1 | leaf waits up to 41,569 cycles, 49 late rays (missed) | 511 cycles | `make measure-wait` |

## Known issues

Each line names the missing piece, failing test or missed target and the
reason.

- The 512-cycle wait bound is missed on saturated cores with weights 15, 15,
  15 and 1: leaf waits reach 41,569 cycles with 49 late rays and 25,786
  escalations, the weight-1 context finishes 8 rays in 50,000 cycles, and
  the worst box share strays 95.1% from its weight (`make measure-wait`).
  The throughput run also has leaf waits up to 865 cycles (292 late rays on
  the sphere, 56 on the grid, `make measure-throughput`). Nearly every leaf
  pick is escalated there, and an escalated pick never gives its turn to the
  reissue queue, so chained rays handed back by fills wait with their lines
  pinned. A reissue turn by age (a reissue head older than `ESC_AGE` goes
  ahead of every younger escalated pick), a setup pause while commit is full
  and a ten-entry leaf line queue brought both runs within the bound, but
  made `make test-top-stack` fail the bound (a box ray waited 552 cycles),
  so they are not in this release. In that test a deep ray's context sits
  at its staging limit while its deep list drains at the pace of its own
  spill writes under its AXI cap, and the specification counts every such
  cycle in which the context still holds a reserved block. A spill staged in
  the ray's pick cycle also made the context read full at box issue, so the
  ray was refused and went back to the tail of its deep list. This release
  passes that test at 408 cycles by margin rather than by a bound.
- With sixteen contexts (weights 1 to 15 and 15), the weight-1 context's
  second box or leaf ray and its setup ray wait past `ESC_AGE` at their share
  (270 and 810 cycles), so escalation fires in normal operation at the reset
  `ESC_AGE` of 256. The scheduler unit test shows it (1,982 escalations and a
  worst window of 3.95% in the ramp set, `make test-sched`).
- `make test-top-errors` (the full errors test, outside CI) fails the
  512-cycle bound: a leaf ray waited 552 cycles (slot 76), for the reason
  given for `make test-top-instmask` below. The short errors test in CI
  passes.
- `make test-top-instmask` (seed 34, listed in `dv/known_failing.txt`) fails
  the 512-cycle bound: in one context with an instanced scene and 96 rays in
  48 cycles, leaf waits reach 537 to 614 cycles with no escalation, with or
  without the malformed instance and the ray masks. An instance record whose
  ray finds the two-entry instance queue full is looked up, refused and sent
  to the tail of its leaf list, so records waiting for the instance step are
  not served by age, while the instance step
  moves at the pace of object-space setup, which gets one setup turn in three
  while world rays wait.
  The case is kept out of `+test=all` because the wait checker stops the
  simulation.
- The wait budget of the specification leaves the box and leaf rows 26 and 32
  cycles for late stack landings and for commit having no free job entry, and
  neither has a stated bound. A deep ray's wait for a staging block also
  relies on the AXI slave accepting writes.
- With fifteen saturated contexts (weights 1 to 15, an AXI cap of 2 and one
  shared cache way each) every context gets about the same box share
  whatever its weight, and rays take 6.5 to 9.0 box issues per finished ray
  against the model's 4.5 to 5.3 (`make measure-wait`). These contexts
  spend most of their time waiting on misses, so the box scheduler rarely
  sees them all ready. `make measure-fairness` measures
  two and four contexts, whose rays rarely wait on memory.
- Intake counts only admitted rays in a context's setup list, so
  object-space rays returned for setup are not held by the setup list limit.
  Their wait is bounded by the two-to-one setup turns (72 cycles in the
  budget). The weighted slot limit used for a clamped minimum can follow
  weight changes up to 130 cycles late.
- In commit, a finishing ray or a resume that finds every job entry busy
  waits for a job to leave, which depends on the divider and the result
  port. Their wait has a cycle bound only while an entry is free (31 cycles
  for a finish and 59 for a resume in `make test-commit`, up to 53 and 63 in
  `make test-commit-sweep`).
- A context's miss-wait list is served from its head. A head waiting for a
  way holds back the rays behind it, and only the head is compared with the
  MSHRs for a line that went pending. Across contexts, waiters are woken in
  rotation rather than strictly oldest first, because waiting rays carry no
  age stamp.
- AXI_OUTSTANDING counts from the AXI master's acceptance of a request, which
  can be some cycles before the address handshake that the cap rule names.
  MSHRS_HELD is checked at the top level only against the cap and against
  zero when idle, because MSHR allocation is not visible at the ports.
- A reissued chained ray that is deep and finds no staging block looks up
  once more before it joins its deep list, because its lookup settles its
  MSHR.
- The top-level admission test does not check the setup list limit or the
  pacing credit at their boundaries, because neither count is visible at a
  port or register, and no port-visible check of either exists.
  `top-errors` accepts RETRY for a context from its AXI error response until
  a STATE read returns ERROR, because the specification gives no bound on how
  soon a context enters ERROR.
- `make test-cache-victim-bypass` (listed in `dv/known_failing.txt`) fails:
  a lookup decided one cycle after the other port's miss took the way of its
  line still hits that line, where protocol rule 8 says it must wait. It
  returns the old data, which rule 13 keeps until the fill, so
  `model-victim-data` in `make test-cache` sees no wrong data.
- `make test-top-resume-wait` (seed 104, short, listed in
  `dv/known_failing.txt`) and `make test-top-resume` (seed 21, not in CI)
  fail the 511-cycle bound with leaf waits of 593 and 537 cycles. In them
  every hit is non-opaque and parks. The full test on seed 104 has leaf waits
  up to 1,530 cycles and 1,735 escalations, with every result correct.
- The wait bound fails on other seeds too. On seeds 101 to 110,
  `test-top-stack` fails on 3 seeds and `test-top-stack-brief` on 5, always
  in the deep list (box waits of 515 to 751 cycles), `+test=all +short` fails
  at seed 104 (resume, leaf 593) and seed 107 (drain, box 533), and
  `test-top-instmask` fails on 7 of 10 seeds. Every result check passes in
  those runs.
- Some numbers of the specification have no test that judges them: the ring
  landing within 26 cycles (the stack checker asserts 32 from its own start
  point), the release of a reserved staging block within 24 cycles of the
  pick, the 32-issue limit of escalation debt, the park sequence's step per
  admission and park, the three divides per setup, finish and any-hit at the
  RTL, the 64-cycle sweep, counters wrapping at 2^32, and the rows of the
  wait budget (only the 511-cycle total is judged).
- The protocol message model runs 3 admissions instead of 4 to stay within
  its five-minute limit, so no run has three live rays after a slot is
  reused. It takes 166 to 180 s of its 300 s limit with 2 threads on a
  loaded machine (`make model`), so a much busier machine can make it fail
  on time. The pipeline model has no caps, contexts, sweep or AXI channel,
  and in it no waiter lacks a way or sees its line go pending.
- The slot owner checker (`jrt_top_chk`) follows slots and not the data
  they carry, and it does not check that a slot ever leaves a place (the
  wait checker and the testbench watchdog do). It checks the box and leaf
  reissue queues for membership only, because they keep no count.
  `reissue_followed` and the release-from-the-result-unit part of
  `release_held_slot` have not been shown to fire on a planted fault.
- The proofs are bounded and shallow (`make formal`): slot ownership to 8
  cycles at 4 slots and 2 contexts, MSHR merging with the drop of unsent
  reads to 10 cycles at 4 MSHRs, and the scheduler wait to 24 cycles at 4
  ready contexts. The slot proof gets four to five times slower per step
  from about the sixth step on, in the properties about dequeued slots,
  probably from the solver's case split over link-array aliasing, which is
  not shown.
- `head_wait_bounded` in `jrt_sched_chk` restarts every count when a head
  arrives already past `ESC_AGE`, which the proof assumes away. Under
  saturation such heads are common, so at the top level it checks only the
  windows without them.
- Mutant M18 stays waived without an equivalence proof, because its fault
  changes `m_pop_entry` while `m_pop_found` is low, and no port shows that
  the entry is unused then.
- The simulation models of the PDK's RAM macros (`rtl/fakeram*.v`,
  `rtl/fakeregfile*.v`) carry the macro names, so the flow swaps in the
  liberty views, and they do not follow the `jrt_` prefix.
- `make synth` of the whole design has no figure yet. With each unit kept as
  its own module, Yosys peaked at 4.3 GB and ABC at a few GB per unit, and
  the first run ended in ABC's last unit after 1 h 49 min without reaching
  timing, so there is no whole-design area, cell count, flip-flop count or
  slack, no failing path has been attempted, and `make pnr` has not been run.
- `make synth UNIT=jrt_ray_buffer` does not finish: ABC stopped with an
  error at the 6 GB memory limit of that run, 23 minutes in. Every read lane
  returns the whole 148-bit control record (37,740 multiplexers per lane in
  a generic Yosys mapping, 585,645 in all with nine lanes), while the top
  level uses 298 of the 1,332 bits. Narrower lanes, or macros for the BLAS
  base, next node and tag fields, are not built.
- `make synth UNIT=jrt_box_pipe` still takes 25 minutes on a loaded
  machine, from the size of the pipe rather than from one structure, and
  its 12 `jrt_fp_mul` of `jrt_box_axis` are full trees.
- Units changed since their last synthesis have no timing figure:
  `jrt_intake`, `jrt_spill`, `jrt_deep_lists`, `jrt_node_cache`, `jrt_sched`,
  `jrt_div_pool` (its row above predates the six-cycle engine) and the
  escalation candidate check of `jrt_sched`. In commit, the path from `s_fin_valid` to `m_room` is
  combinational across the finish, commit and leaf units and has +444 ps in
  unit synthesis only.
- Arrays over 4,096 bits that are read without a clock through several ports
  stay in flops, so the flow's memory limit is raised to 16,384 bits
  (`syn/config.mk`). These are the ray buffer's owner (256 x 54), BLAS base
  (256 x 42), next node (256 x 36) and culling distance (256 x 32) arrays and
  the result links (512 x 9). Macros for them need every reader to present
  its slot a cycle earlier. The leaf line queue in `jrt_leaf_ctrl` (8 x 544)
  reads without a clock too and stays in flops.
- In `jrt_result` alone the record macros' write address comes straight from
  an input port, and with the 20 ps minimum input delay it misses the
  macro's 50 ps hold time by 30 ps before placement
  (`make synth UNIT=jrt_result`).
- `jrt_sched.v` line 203 (the second-oldest head age saturating at 2,047
  cycles) is reached by no test. A scheduler unit case with two eligible
  contexts whose head ages reach 2,047 while picks are held off would reach
  it.
- An origin on a stored box face never gives an entry distance of exactly
  zero, because the box test widens each offset outward before scaling it.
  `cover_origin_on_box_face` therefore checks the origin against the
  decoded planes of the node at the pipe's input, and
  `cover_zero_entry_distance` is hit only by the origins case's rays that
  start just outside a face.
