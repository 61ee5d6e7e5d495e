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

Top-level targets of the requirements, measured through the ports against
the reference model (each a make target outside CI; `doc/arch/measure.rst`
explains each figure):

| Target | Figure | Required | Make target |
|---|---|---|---|
| Throughput, coherent primary rays, 4,096-triangle closed mesh, warm cache, saturated cores | 0.631 box-node tests per cycle, divider utilization 1.00 | at least 0.8 | `make measure-throughput` |
| Throughput on the 4,096-triangle grid, saturated cores (not judged) | 0.611 box-node tests per cycle, divider utilization 1.00 | none | `make measure-throughput` |
| Fair sharing on saturated cores, 10,000-cycle windows | largest deviation 0.04% of the share with weights 1, 2, 3, 6 and 0.00% with 1, 15 | within 5% | `make measure-fairness` |
| Isolation, victim on disjoint ways against three saturated aggressors | 97.8% of its solo rate at weight 1 with 4 rays open, 90.8% to 97.2% at weight 4 with 4 to 16 open | at least 90% | `make measure-isolation` |
| Bounded wait on saturated cores | not measured, the wait checker is not in the build | 512 cycles | `make measure-wait` |

## Known issues

Each line names the missing piece, failing test or missed target and the
reason.

- Throughput misses its target on saturated cores: 0.631 box-node tests per
  cycle on the 4,096-triangle sphere against 0.8 (`make measure-throughput`).
  Its rays need 7.00 divides each, so the divider's 6/9 divides per cycle
  caps them at 0.095 rays per cycle. Without the divide for the culling
  distance the cap is 0.735 box steps per cycle on this mesh, still below 0.8.
- Isolation is judged only where the victim alone stays inside its weighted
  share. A weight-1 victim with 8 or more rays open uses more than a quarter
  of the divider, and keeps 88.7% of its solo rate at 16 rays open and 67.9%
  at 32 (`make measure-isolation`).
- With fifteen saturated contexts (weights 1 to 15, one cache way and an AXI
  cap of 2 each) rays take 8 to 24 box and 5 to 28 leaf issues per finished
  ray against the model's 5 and 2.5, the block finishes a third of the
  four-context rate, and box shares stray up to 2.5 times from the weights
  (`make measure-wait`). Rays that miss appear to be issued again many times.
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
- `make synth` of the whole design and `make pnr` have not been run. The RAM
  wrappers are not yet mapped to the PDK's macros, so every build with an
  array over 4,096 bits (result, stack, ray buffer, node cache and the top
  level) stops at the flow's memory limit. The unit figures above are before
  placement, and the traversal control modules have not been synthesized.
  Synthesis of `jrt_box_pipe` takes 39 minutes.
- The per-slot owner checker covers the six slot queues and the parked set,
  but not the reissue and release queues, the pipelines or the stack's
  fill-wait state.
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
