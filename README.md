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
- Deferred division with exact candidate compares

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

It runs six targets:

| Target | What it checks | What it leaves out |
|---|---|---|
| `make lint` | Verilator -Wall and slang on every filelist in `rtl/` | Testbenches and checkers beyond what the filelists pull in |
| `make test` | Every unit and top-level test on fixed seeds, with every bound checker asserting | The long runs and measurements (`test-*-long`, `measure-*`) |
| `make elab` | Yosys on every filelist, failing on latches, loops, undriven and multiply driven nets | Synthesis and timing (`make synth`) |
| `make coverage` | `make test` again with coverage models: 90% of the lines and branches of `rtl/*.v`, and every cover point of the test plan hit | Toggle and expression coverage, and the measurements |
| `make formal` | Bounded proofs of ready-list slot ownership, MSHR merging and scheduler wait at small sizes (`dv/formal/`) | Full sizes, unbounded proofs, and ownership outside the ready lists, which only the top-level checker covers in simulation |
| `make mutants` | The 30 deliberate test bugs of `dv/mutants.tsv`, each against its test or an eqy proof | Faults on lines outside the drawn rows |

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
| Scheduler unit, worst share error over 10,000-cycle windows | 1.4% of the weight share | `make test-sched` |
| Scheduler unit, largest wait at ESC_AGE 256 (bound 511) | 270 cycles | `make test-sched` |
| Message protocol model | 2,473,675 states, 141 s | `make model` |
| Pipeline protocol model | 341,557 states, 65 s | `make model` |

Synthesis with the stock flow at the ASAP7 slow corner and a 3.0 ns clock,
before placement, with 40% of the cycle outside every port
(`make synth UNIT=<build>`):

| Build | Area (um^2) | Worst setup slack to a flip-flop (ps) |
|---|---|---|
| `jrt_fp_add` | 206 | +442.5 |
| `jrt_fp_mul` | 558 | +321.7 |
| `jrt_div_engine` | 570 | +895.5 |
| `jrt_div_pool` | 1,947 | +588.6 |
| `jrt_setup` | 4,626 | +573.5 |
| `jrt_inst_xform` | 7,353 | +140.6 |
| `jrt_box_pipe` | 19,734 | +1,020.3 |
| `jrt_tri_pipe` | 14,472 | +1,146.5 |
| `jrt_hit_commit` | 10,615 | +486.2 |

The whole design is built by `make synth` (unit `jrt_top`). Its RAM arrays are
the PDK's macros, tiled by the RAM wrappers as the storage section of
`doc/architecture.rst` lists. ABC maps the whole design with the flow's area
script, because the speed script ran for over 20 minutes in ABC on the ray
buffer alone.

The first build with its arrays on macros, with the unit settings above
(`make synth UNIT=jrt_result`, 5 min 34 s):

| Build | Area with macros (um^2) | Cells | Flip-flops | RAM macros | Worst setup slack to a flip-flop (ps) |
|---|---|---|---|---|---|
| `jrt_result` | 13,695 | 75,680 | 9,241 | 16 fakeregfile_128x64 (4,403 um^2) | +1,095.4 |

Top-level targets of the requirements, measured through the ports against
the reference model (each a make target outside CI; `doc/arch/measure.rst`
explains each figure):

| Target | Figure | Required | Make target |
|---|---|---|---|
| Throughput, coherent primary rays, 4,096-triangle closed mesh, warm cache, saturated cores | 0.824 box-node tests per cycle | at least 0.8 | `make measure-throughput` |
| Throughput on the 4,096-triangle grid, saturated cores (not judged) | 0.713 box-node tests per cycle | none | `make measure-throughput` |
| Fair sharing on saturated cores, 10,000-cycle windows | largest deviation 0.03% of the share with weights 1, 2, 3, 6 and 0.00% with 1, 15 | within 5% | `make measure-fairness` |
| Isolation, victim on disjoint ways against three saturated aggressors | 94.3% to 97.5% of its solo rate in every case inside its weighted share | at least 90% | `make measure-isolation` |
| Bounded wait on saturated cores | not measured, the wait checker is not in the build | 512 cycles | `make measure-wait` |

## Known issues

Each line names the missing piece, failing test or missed target and the
reason.

- With fifteen saturated contexts (weights 1 to 15, an AXI cap of 2 and one
  shared cache way each) every context gets about the same box share
  whatever its weight, rays take 6.5 to 9.0 box issues per finished ray
  against the model's 4.5 to 5.3, and the block finishes a quarter of the
  four-context rate (`make measure-wait`).
- With weights 15, 15, 15 and 1 on saturated cores age escalation fires
  19,248 times in 50,000 cycles (`make measure-wait`), where it should be
  rare.
- The reference model still computes the culling distance with a divide,
  while the specification now bounds it from a reciprocal table. Results
  agree, but the model's divide counts, and so the divider utilization the
  measurements print, include about one divide per hitting ray too many.
- The bounded-wait target is not measured on saturated cores:
  `make measure-wait` needs the wait checker's end-of-run lines and fails
  while the checker is not in the build. The earlier paced measurement found
  rays waiting over 1,000 cycles in the setup list, because admission let a
  context fill its slots faster than setup could serve them.
- A minimum slot quota above a context's weighted share of the slots lets
  age escalation override the weights (a weight-1 context with 48 minimum
  slots against three weight-15 contexts got about one box issue in 8 instead
  of one in 46). The specification does not yet say what the shares are then.
- A deep ray whose context's spill staging is busy takes its box issue slot
  and returns to its list, where the specification holds the context's box
  issue back. Results are unaffected, but those issue slots count against the
  context. The leaf and setup schedulers also pause while their queue credits
  are used up or a chained ray is reissued, and the wait bound does not cover
  these pauses.
- `make synth` of the whole design does not finish on a shared machine with
  23 GiB. After 61 minutes of Yosys passes the kernel stopped ABC (area
  script) at 12.0 GB, so there is no whole-design area, cell count,
  flip-flop count or slack yet, and `make pnr` has not been run. The next
  step is to keep the large modules as hierarchy (`SYNTH_HIERARCHICAL`), so
  ABC maps one module at a time.
- Arrays over 4,096 bits that are read without a clock through several ports
  stay in flops, so the flow's memory limit is 16,384 bits
  (`syn/config.mk`). These are the ray buffer's owner (256 x 54), BLAS base
  (256 x 42), next node (256 x 36) and culling distance (256 x 32) arrays and
  the result links (512 x 9). Macros for them need every reader to present
  its slot a cycle earlier.
- The leaf line queue in `jrt_leaf_ctrl` (8 x 544, 4,352 bits) has one read
  and one write port but reads without a clock, so it stays in flops. A
  macro needs a registered read in the queue.
- Synthesis of `jrt_box_pipe` takes 39 minutes, and the cause is not fixed.
  Its coarse Yosys passes take 99 s of CPU time (30 s in `opt_clean`, 19 s
  in `share`), so the time is spent in the fine passes or in ABC's speed
  script, which has not been split further.
- In `jrt_result` alone the record macros' write address comes straight from
  an input port, and with the 20 ps minimum input delay it misses the
  macro's 50 ps hold time by 30 ps before placement
  (`make synth UNIT=jrt_result`).
- The ray buffer's control state alone (`make synth UNIT=jrt_ray_buffer`,
  six write and nine read lanes) has no figure. A run with the speed script
  was stopped after 20 minutes in ABC, and one with the area script after 17
  minutes in ABC. In the whole design Yosys
  trims every read lane to the fields its reader uses. Its memory report
  keeps 8 read ports on the owner array, 3 on next node and 2 on BLAS base,
  so a figure for the ray buffer alone would overstate its cost.
- The slot owner checker (`jrt_top_chk`) follows a slot through the slot
  queues, the three ready lists, the reissue queues, the fill wait of the
  stack, the finish and end sets, the parked set and the resume queue, but not
  through the pipelines or an MSHR chain, so a slot duplicated inside the box,
  leaf, setup or commit pipelines is caught only by the result checks.
- The proofs are bounded and shallow (`make formal`): slot ownership in the
  ready lists to 6 cycles at 4 slots and 2 contexts, MSHR merging to 10 cycles
  at 4 MSHRs, and the scheduler wait to 24 cycles at 4 ready contexts. The slot
  proof gets about ten times slower per cycle from the fifth cycle on, for a
  reason not yet found. The scheduler proof assumes a new list head has not
  reached the escalation age and the pick is never stalled, and its bound has
  no concurrent copy in the top-level tests.
- `make coverage` has not yet finished a full run. Over the unit tests alone
  it reaches 99.66% of the lines (591 of 593) and 99.19% of the branches
  (1,105 of 1,114) with no exclusions, but the top-level coverage models had
  not finished building, so the top-only RTL and the 22 cover points of the
  test plan are not yet measured.
- The time of a full `make ci` with all six targets has not been measured.
  On a shared, heavily loaded machine lint, test and elab took about 21
  minutes and `make formal` 5 minutes 15 seconds, and `make coverage` repeats
  the whole test suite on slower models, so CI will likely exceed the
  30-minute aim.
- Two mutants stay waived (M13 and M18) with their reasons in
  `dv/mutants.tsv`. Neither has an equivalence proof yet.
- The short errors test in CI makes no spill write in the context with the
  write error, so the spill write error is exercised only by `make test-stack`.
- A stack fill's data is written into the ring only in cycles when pushes
  leave its banks free, so a stream of pushes to the same bank could delay it
  without a stated bound. At most one fill tracker per context waits for the
  AXI master, and eight contexts with a cap of zero would hold all eight.
- In commit, a finishing ray or a resume that finds every job entry busy
  waits for a job to leave, and that depends on the divider and the result
  port. Their wait has a cycle bound only while an entry is free (31 cycles
  for a finish and 59 for a resume in `make test-commit` with the divider and
  result port taking one request in eight).
- The scheduler unit test measures shares with ESC_AGE 1023 for weight sets
  summing to 135, because a weight-1 context holding two rays waits past 256
  cycles there. Shares at ESC_AGE 256 with such weights are not measured.
- The message protocol model has no liveness pass (only deadlock freedom),
  and both models run at the smallest sizes that `doc/protocol_models.rst`
  lists.
