# Jonkoping-RTU

Jonkoping-RTU is a shared ray-traversal unit for a four-core GPU shader
cluster. It keeps 256 rays in flight across 16 isolated contexts, tests one
four-wide BVH node and one watertight triangle per cycle, and shares a 32 KiB
way-partitioned node cache and an FP32 divider between them. It is written in
Verilog-2005 for one clock at 333 MHz (3.0 ns) on ASAP7.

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
- 256-bit AXI4 master with the context on AxUSER, an APB register port and
  one level interrupt
- 16 contexts, each with a weight, slot quotas, a cache way mask and an AXI
  outstanding cap
- Watertight FP32 triangle test with a fixed edge tie-break, and a
  conservative box test on quantized four-wide nodes
- Deferred division with exact candidate compares, on six shared
  digit-recurrence divide engines
- Weighted deficit round robin with escalation for setup, box, leaf and
  held instance records, interleaved within a round, every issue charged
  to its context
- Eight-entry stack ring per ray, spilled through a shared pool of 40
  staging blocks whose idle blocks are lent by weight
- Two-level instancing and any-hit parking with resume
- Per-context error state, drain, reset and counters

## Ports

Widths come from `rtl/jrt_defs.vh`, and every bus is valid/ready.

| Port group | Direction | Width | Purpose |
|---|---|---|---|
| `clk`, `rst_n` | in | 1 each | Clock and active-low synchronous reset |
| `s_ray_valid`, `s_ray_ready` | in, out | 4 | One handshake per request port |
| `s_ray_data` | in | 4 x 256 | Ray requests, two beats per ray (origin, direction, tmin, tmax, flags, context, tag) |
| `m_res_valid`, `m_res_ready`, `m_res_last` | out, in, out | 4 | One handshake per result port, two beats per result |
| `m_res_data` | out | 4 x 128 | Results: tag, status, context, slot, park sequence, t and primitive, then u, v and instance |
| `s_resume_valid`, `s_resume_ready` | in, out | 1 | Any-hit decision handshake |
| `s_resume_data` | in | 64 | Handle of a parked ray (slot, park sequence, context, tag) and its decision |
| `m_axi_aw*` | out (`awready` in) | ID 6, address 48, AWUSER 4 | AXI4 write address, context on AWUSER |
| `m_axi_w*` | out (`wready` in) | data 256, strobe 32 | AXI4 write data (stack spills) |
| `m_axi_b*` | in (`bready` out) | ID 6, response 2 | AXI4 write response |
| `m_axi_ar*` | out (`arready` in) | ID 6, address 48, ARUSER 4 | AXI4 read address, context on ARUSER |
| `m_axi_r*` | in (`rready` out) | ID 6, data 256, response 2 | AXI4 read data (nodes, triangles, stack fills) |
| `s_apb_*` | in (`prdata`, `pready`, `pslverr` out) | address 12, data 32 | APB register port |
| `irq` | out | 1 | Level interrupt |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Specification: ports, registers, formats, ordering and the wait budget |
| `doc/architecture.rst`, `doc/arch/` | Microarchitecture, one file per unit |
| `doc/verification.rst` | Verification plan, checks, cover points and mutants |
| `doc/arch/measure.rst` | Measurements of the targets, synthesis and layout figures |
| `doc/arch/layout.rst` | Clock budget of the unit layouts |
| `doc/design_review.rst` | Review record |
| `sw/include/jrt_regs.h` | Register header for software |

## Repository layout

`rtl/` holds the RTL with a `.f` filelist per build and the bound checkers
in `rtl/sva/`, `dv/` the reference model, scene generator, testbenches,
proofs and mutant table, `model/` the protocol models, `syn/` the synthesis
and layout configuration and `scripts/` the coverage, mutant and report
scripts.

## Running

The test command, run by CI, is `make ci`. `.ci/run` installs libgmp-dev,
Icarus Verilog, ccache and a Python virtual environment with numpy and
softfloatpy, checks that every other tool is present and then runs it.
Every target takes `BUILD=<folder>`, and test targets take `SEED=<n>`.

| Target | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `xreset` and `formal` in parallel, then `coverage-gate`, then `mutants` on the clean results of the coverage run |
| `make lint` | Verilator -Wall and slang on every filelist in `rtl/` |
| `make elab` | Yosys on every filelist, failing on latches, loops, undriven and multiply driven nets |
| `make test` | Every unit and top-level test on fixed seeds with the bound checkers asserting (`TEST_JOBS` at a time) |
| `make xreset` | The block in Icarus from unknown values through reset and four rays, with the payload check of `xreset-data` |
| `make coverage` | The `make test` suite on coverage models, then lines, branches and cover points (`coverage-gate` passes a listed miss) |
| `make formal` | The SymbiYosys proofs of `dv/formal/` (`PROOF_JOBS` at a time) |
| `make mutants` | Every row of `dv/mutants.tsv` on a copy of the RTL (`MUTANT_JOBS` rows at a time) |
| `make test-top`, `make test-top-<test>` | The short top-level suite, or one top-level test |
| `make measure-<target>` | Throughput, fairness, isolation, wait, parked and instances on saturated cores (`CASE=<n>` runs one case) |
| `make test-top-sweep` | Every top-level test in its long form on seeds 101 to 130 with the stated bounds (`SWEEP_SEEDS`, `SWEEP_TESTS`) |
| `make synth UNIT=<build>` | Synthesis and slow-corner timing of one build, `jrt_top` by default |
| `make pnr` | Place and route of every row of `syn/layouts.tsv` (see Layout), failing on any miss |
| `make pnr UNIT=<build>` | Place and route of one row or build, timing at both corners and the sign-off figures |
| `make pnr-report UNIT=<build>` | The sign-off figures of a finished layout again |
| `make gate` | The `xreset` run on the synthesized netlist of `make synth` in Icarus, with the PDK's cell models and only the port checks |
| `make gate-div` | The routed divider pool in Icarus with the PDK's cell models, after `make pnr UNIT=jrt_div_pool` |
| `make model` | The two protocol models |
| `make checker-faults` | Two planted faults, each of which must stop its test on the check it names |

The tests need Verilator, slang, Yosys, Icarus Verilog, g++ with GMP and
Python 3 with numpy and softfloatpy. `make formal` and `make mutants` also
need SymbiYosys, eqy, yices, bitwuzla and ccache, `make model` needs rumur,
and `make synth`, `pnr`, `gate` and `gate-div` need the OpenROAD flow scripts
in `FLOW_HOME`. The measurements, the sweep, the layouts, the gate-level runs,
`make model` and `make checker-faults` are outside CI.

### Layout

The whole design is about two million cells, far more than the layout flow
can place in 24 GB (about 18 GB for 60,000 ASAP7 cells). `make pnr` therefore
lays out every unit of `jrt_top` on its own, from the one `syn/config.mk` and
`syn/constraint.sdc` that `make synth` uses, as the rows of
`syn/layouts.tsv` say:

- A unit under 40,000 cells is laid out whole, with the parameters that
  `jrt_top` gives it.
- A unit past 40,000 cells whose size comes from its slots, contexts or sets
  is laid out at reduced sizes (for example 32 of 256 slots and 8 of 16
  contexts), with every port, lane, bank and pipeline stage of the full
  unit. The full-size paths are timed only by `make synth`.
- The floating-point pipes (`jrt_box_pipe`, `jrt_tri_pipe`, `jrt_inst_xform`)
  have no size to reduce and are laid out by their parts: each distinct
  lane or operator module once. The pipe logic between the parts is not
  laid out, and `make synth` is its only timing.
- The node cache is laid out by its parts (MSHRs, lines, lists and one
  lookup port). Its own logic around them, about 8,700 cells with the data
  macros, is not laid out.

`make pnr` first checks that every unit that `jrt_top` holds has a row
(`make pnr-coverage`), then runs the rows `PNR_JOBS` at a time (3 by default,
`PNR_CORES` cores each) and fails if any row misses sign-off or does not
finish. Sign-off is `scripts/pnr_report.py` on each row: every net routed, no
router DRC or antenna violation, setup and hold slack and TNS at WC and BC
with the clock tree padded to the insertion target, the tree within that
target and its spread within the skew (`doc/arch/layout.rst`). `make pnr
UNIT=<row>` lays out one row, and `make synth UNIT=<row>` synthesizes it.

## Release 1.7

Every target of the requirements and every sign-off figure is below, with
the commit it was measured on. Commit 1f3ace3 holds the RTL of this release.
Two of its changes since the RTL of release 1.6 (6a040e4) change cycles. Box
issue no longer keeps a deep head out while a reissued ray is at box issue,
so a head whose context has room for one staging block is offered in every
cycle. The AXI master keeps its turn when a write is taken while the read
address register is busy, so a stack fill is never passed over more than
twice. `make measure-throughput`, `measure-fairness`, `measure-isolation`,
`measure-wait`, `measure-parked` and `measure-instances` were run again on it
and gave the figures of 0083eb8. The
sixteen-context fairness seeds, the resume, stage-weight and landing rows and
the sweep were not run again, so each of those rows is older than the RTL it
describes. `doc/arch/measure.rst` explains each
measurement.

| Target | Required | Figure | Result | Make target | Commit |
|---|---|---|---|---|---|
| Throughput, closed mesh, warm cache | at least 0.8 box-node tests per cycle | 0.992, divider busy 0.89 | pass | `make measure-throughput` | 1f3ace3 |
| Fair sharing, weights 1, 2, 3, 6; 1, 15; 15, 15, 15, 1 | within 5% over 10,000-cycle windows | 0.05%, 0.00%, 0.28% | pass | `make measure-fairness` | 1f3ace3 |
| Fair sharing, sixteen contexts at 1 to 15 and 15, 24 seeds (34 to 2334 in steps of 100), eight windows after 15,000 cycles | within 5% | 1.24% to 1.47% on all 24 seeds | pass | `make measure-fairness CASE=4 SEED=31` (to `2331`) | 0083eb8 |
| Fair sharing, sixteen contexts at 1 to 15 and 15 on layered triangles of size 0.6, rays from a patch at z = 150, 24 seeds (1201 to 1224), eight windows from 15,000 cycles after reset | within 5% | 2.68% at worst (seed 1203), all 192 windows within 5%, no context without an admitted ray | pass | `make measure-fairness-sixteen`, `test-top-fair-sixteen` (seed 1214, 1.45%), `test-top-fair-sixteen-small` (seed 1203, 1.24%) | 0083eb8 |
| Isolation, victim on disjoint ways | at least 90% of its solo rate | 98.0% to 100.5% in the five judged cases, 96.7% against aggressors that miss | pass | `make measure-isolation` | 1f3ace3 |
| Wait, weights 15, 15, 15, 1 | at most 511 cycles on every path | setup 261, box 272, leaf 18, divide list 188 | pass | `make measure-wait` | 1f3ace3 |
| Wait, fifteen contexts at 1 to 15 / sixteen at 1 to 15 and 15 | at most 511 cycles | 272 / 65 | pass | `make measure-wait` | 1f3ace3 |
| Wait, every hit parked | at most 511 cycles | leaf 283, box 146, divide list 4 | pass | `make measure-parked` | 1f3ace3 |
| Wait, every ray enters two instances | at most 511 cycles | held records 362, setup 264 | pass | `make measure-instances` | 1f3ace3 |
| Wait, divide list on the throughput scenes | at most 511 cycles | 110 (sphere), 79 (grid) | pass | `make measure-throughput` | 1f3ace3 |
| Wait, sixteen contexts of deep chains on saturated ports with reads 300 to 500 cycles late | at most 511 cycles, and no deep head losing two cycles in a row to reissues | 342 on the CI seed 3 (1f3ace3), 361, 358, 342 and 363 on seeds 1 to 4 (82985ae), at most 1 cycle lost in a row and 3 refused picks in one deep wait | pass | `make test-top-deep-room-wait` | 1f3ace3, 82985ae |
| Wait, 224 resumes at once | at most 511 cycles, asserted | passes with the stated bounds on | pass | `make test-top-resume-all`, `test-top-resume-burst` | 0083eb8 |
| Wait, rays already traversing that finish together | at most 511 cycles | 1,317 cycles, 196 jobs (a miss by capacity) | miss (known failing) | `make test-commit-bounds` | b4d8fee, commit RTL unchanged since |
| Wait, a busy context's weight lowered | at most 511 cycles | 252 (`stage-lower`, seed 67) and 265 (`stage-change`, seed 65) with the stated bounds on. On the RTL of 3b20201, which has the same staging limits, seeds 1 to 5 gave 238 to 284 and 186 to 248 | pass | `make test-top-stage-lower`, `test-top-stage-change` | 0083eb8 |
| Deep rows, staging pause in one deep wait | at most 26 cycles | 27 to 34 in five tests at their first failure (`staging-twelve` 34, `stage-weights` 33, `stage-cold` 27, `stage-reissue` 27, `deep-room-one` 27), and 59 to 74 in the `deep-room-wait` load on seeds 1 to 4 when the run goes on; the head's own wait within 26 in every run | miss (known failing) | `make test-top-staging-twelve`, `test-top-stage-weights`, `-stage-cold`, `-stage-reissue`, `-deep-room-one` | 1f3ace3, 82985ae |
| Held instance records, every ray in two instances, weights 1 and 15 | at most 418 cycles (`hold_row_418`) | 472 at the first failure, and 610 when the run goes on (ten records past 511) | miss (known failing) | `make test-top-inst-pair` | a3152b3, same figures on 1f3ace3 |
| Instance step pause | at most 276 cycles | 25 in `counters-pause` (seed 37), 35 at most in the setup tests | pass | `make test-top-counters-pause`, `test-top-inst-short` | a3152b3 |
| Spilled blocks under AW and W backpressure, with macro models that drive a wrong word between reads | every spill write equals the ray's stack block | every block matches in both tests | pass | `make test-top-spill-backpressure`, `test-top-spill-backpressure-two` | 0083eb8 |
| Spill order | a context's blocks leave in staging order | in order, with write responses 40 to 200 cycles late | pass | `make test-top-spill-order` | 0083eb8 |
| AXI master turns, fills beside node misses and spill writes with ARREADY high one cycle in three | no request passed over more than twice | at most 2 passes, longest fill wait 5 cycles, in both tests | pass | `make test-cache` (case `fill-turn`), `make test-top-fill-turn` | 82a946e |
| Stack fill landing | in the ring within 26 cycles of the last beat, at most 16 landing gaps in one box wait | 13 cycles at most and no landing gap in any top-level test | pass | `make test-top-landing-gap`, `test-top-capzero-deep`, `test-top-enable-share`, `test-top-stage-landing` | a3152b3 |
| Seed sweep, part | every run passes its stated bounds | 116 of 128 runs pass: every top-level test in its long form on seeds 101 and 102, largest wait among the passing runs 350 (`enable-share`, seed 102). Ten failures are the staging pause (`deep_row_pause_26`): `deep-room-one`, `deep-room-wait`, `stage-weights` and `stage-cold` on both seeds, and `stage-reissue` and `enable-share` (37 cycles) on seed 101. `inst-pair` fails on seed 102 (a held record waits 668 cycles), and `stage-change` on seed 101, where the bench finds a command refused in a context it believes DRAINING. Seeds 103 to 130 were not run on this RTL | miss on twelve runs | `make test-top-sweep SWEEP_SEEDS="101 102"` | 0083eb8 |
| Whole-design synthesis at 3.0 ns, slow corner | no negative setup slack | +112.5 ps to every flip-flop (`rst_n` into the divider pool), +36.3 ps on the path from the reset to an output port (`rst_n` to `s_ray_ready[0]`), TNS 0, 2,021,922 cells, 209,949 flip-flops, 188 macros, 303,801 um^2, 72 minutes | pass | `make synth` | 1f3ace3 |
| Layout, every row of `make pnr` (`syn/layouts.tsv`, 34 rows) | every net routed, no router DRC or antenna violation, no negative setup or hold slack at WC and BC with the tree padded to the target, tree within target, spread within skew | 20 rows have a layout or a run: 8 pass (`jrt_box_lists`, `jrt_setup_lists`, `jrt_slot_queue`, `jrt_pop_ctrl`, `jrt_box_slab`, `jrt_box_child`, `jrt_finish_ctrl`, and `jrt_mshr` on its layout of RTL 364f196), 8 miss (`jrt_sched` setup -145.2 ps at WC on the RTL of this release, `jrt_resume_ctrl_s64` setup -206.8 ps at WC, `jrt_regs` setup -11.5 ps at WC, `jrt_node_cache_lines` setup -0.6 ps at WC, `jrt_fp_add`, `jrt_fp_mul` and `jrt_setup_ctrl` hold -22.6, -23.1 and -4.7 ps at WC, `jrt_node_cache_port` hold -2.5 ps and spread 31.6 ps at BC), all with 0 DRC and 0 antenna violations, and 4 stop (`jrt_box_sort` and `jrt_inst_ctrl` at the flow's buffer limit in clock tree synthesis, `jrt_counters` in the sign-off timing, which needs a clock, `jrt_div_pool` ended in detailed routing). The other 14 rows were not laid out. Of the rows whose RTL changed in this release, `jrt_sched` was laid out again and `jrt_deep_lists`, `jrt_box_ctrl` and `jrt_axi_master` were not (figures per row in `doc/arch/measure.rst`) | miss (`make pnr` exits 1) | `make pnr`, `make pnr UNIT=<row>` | per row, from 48f916c to 1f3ace3 (`doc/arch/measure.rst`) |
| Synthesized netlist from X in Icarus, one top-level run | passes | not run on the whole netlist, which needs about 22 GB to compile in Icarus; 402 of 402 checks on the divider pool's netlist joined with the RTL of the other units | miss (not run) | `make gate` | 9744174 |
| Line and branch coverage, cover points | 90% each, every point hit | lines 1,153 of 1,153, branches 1,497 of 1,498 (99.93%), 38 of 39 cover points (`cover_fill_landing_20_cycles` missed), 76 tests passing, the known failing ones apart | miss on one cover point (known failing) | `make coverage` | 19f34c2 (RTL 1f3ace3) |
| Proofs | every proof passes, a bounded one to its depth | 6 of 6: slot, MSHR and scheduler unbounded, scheduler cover to 12, leaf order to 13 and setup order to 20 (bounded) | pass | `make formal` | 19f34c2 (RTL 1f3ace3) |
| Deliberate test bugs | every row killed or proved equivalent, at most two waived | 128 killed, 14 proved equivalent, 2 waived, 1 known survivor (M103) of 145 | miss (one known survivor) | `make mutants` | 19f34c2 (RTL 1f3ace3) |
| CI on two cores | under an hour | 4,520 s on two cores (`taskset -c 0,1`) from a clean clone of 19f34c2 (RTL 1f3ace3) with an empty HOME, while layouts and measurements ran on the other cores: lint and elab on 42 builds, xreset 426 and 444 checks, formal 6 of 6, coverage with 76 tests passing, and all 145 mutant rows in 2,155 s | miss (passes in 75 minutes) | `.ci/run` | 19f34c2 (RTL 1f3ace3) |

## Known issues

Each line gives the miss, the failing test or the missing piece and its
reason.

- A deep ray counts the reservation window of every deep ray of its own
  context picked ahead of it, and a staging limit of `B` blocks overlaps at
  most `B` of them, so one deep wait can hold more than 26 staging pause
  cycles. The deep rows of `doc/interface.rst` take the context with the
  most windows (170 cycles for the weight-5 context of sixteen, which holds
  8 slots and one block) and sum to 656, 656 and 680 against 511, a miss of
  the specification's own rows that no escalation age closes.
  `test-top-staging-twelve` (34), `test-top-stage-weights` (33),
  `test-top-stage-cold` (27), `test-top-stage-reissue` (27) and
  `test-top-deep-room-one` (27 at the first failure, 59 to 74 when the
  run goes on) fail `deep_row_pause_26` and are known failing. In the sweep
  `enable-share` fails it on seed 101 (37), `stage-capone` on seed 101 (46,
  on the RTL of 3b20201) and `staging-one` on seed 103 (49), and
  `deep-room-wait` fails it because the sweep turns the stated bounds on. The head's own wait
  for a block (`staging_pause_26`) held in every run, and every box and deep
  wait in these runs stayed within 511.
- Deep heads escalating 25 cycles before `ESC_AGE_BOX` were tried and are not
  in the RTL. That lead broke `test-top-staging-one` (41 staging pause cycles
  against 26) and the leaf escalation of `counters`, and it cannot close the
  sixteen-context deep row.
- An escalated world setup that is older than the object-space head goes
  ahead of it, which the world rows need, so the instance step pause is
  stated as 276 cycles (204 with weights 1 and 15). The held-record rows
  count each record ahead at one object-space setup and leave the pause
  out. Counting one pause they reach 574 and 694, a miss of the
  specification's own rows. With every ray entering two instances at weights
  1 and 15, a held record waits 472 cycles against `hold_row_418`
  (`test-top-inst-pair`, known failing), and when that run goes on past the
  first failure ten held records wait past 511, the longest 610 cycles (the
  same on the RTL of 6e1691c). In the sweep, seed 102 of its long form
  waits 668 cycles. The object-space queue rows (171 and 243)
  leave out the four world rays that can already be in the world queue,
  which would make them 216 and 288.
- Held instance records of a lone weight-1 context wait past the held-record
  rows, which allow 15 records ahead of a held one. The setup limit stops new
  admissions only, so the rays that are already admitted (up to 224) reach
  their instance leaves together. On the RTL of 1f3ace3 a held record waits
  421 cycles against `hold_row_418` in `test-top-inst-alone` (seed 71), 424
  in `test-top-inst-alone-deep` (seed 72) and 421 in `test-top-inst-mix`
  (seed 6, a weight-1 and a weight-15 context on instanced chains), and when
  the runs go on the longest waits are about 945, 564 and 851 cycles. The
  three tests are known failing. Counting every slot of a context against
  its setup limit once one of its instance records has returned does not
  close them, because the first wave of rays is admitted before any record
  returns. Counting every slot also until the context's first release does
  (longest held waits 66, 56 and 55 cycles), but it holds every context to
  its setup share of slots until a ray of it finishes, which breaks
  `test-top-resume-all`, `test-top-resume-burst`, the setup escalation of
  `counters` and four `inst-*` setup tests, and it cuts the throughput of
  `test-top-instances` from 83.5 to 28.1 rays per 1,000 cycles. Neither is
  in the RTL. Meeting these rows needs the block to keep an instanced
  context's rays in flight near its setup share from its first admission,
  which the specification does not describe.
- Nothing limits how often stack fills return. A returned block takes a
  landing gap when the rays in the box pipe may push one of its banks in
  each of the next 12 writebacks, so a load that keeps that up can pass 16
  gaps in one box wait. No test reaches it, and no top-level test takes a
  gap (the longest fill landing is 12 cycles).
- The cover point `cover_fill_landing_20_cycles` is not hit, because no
  top-level test has a fill that waits for its gap. `coverage` is listed in
  `dv/known_failing.txt`.
- `test-commit-bounds` (rays already traversing that finish together) waits
  1,317 cycles on the divide list in the commit testbench, whose divider
  takes a divide in two cycles of three and one in eight in its slow rounds.
  It is a miss by capacity, listed in `dv/known_failing.txt`.
- The seed sweep of this RTL covers every top-level test on seeds 101 and
  102 (128 runs, 116 passing, the failures above). The long form of
  `stage-change` on seed 101 stops where the bench's command to a context
  that it believes DRAINING is refused, which was not traced, and
  `enable-share` on seed 101 holds 37 staging pause cycles. Seeds 103 to 130 were not
  run, and the last full sweep is of the RTL of 5444702, which included
  waits past 511 in `instances` (520, seed 125) and `enable-share` (746,
  seed 102).
- The wait checker's `leaf_wait_bound` message prints the slot and wait of
  the current leaf issue, not of the ray that passed the bound, so its
  figures can read far below 511 (5 to 13 cycles in `inst-pair`, seed 102).
- The wait checker clears a deep ray's pause count at every box pick, so a
  pick held at box issue or answered with RETRY starts its count again and
  the count of one deep wait can come out low.
- A context at its staging limit with half of it staged reserves again only
  once all its blocks have left, which adds uncounted latency (a wait on
  memory) to a slow-write context's deep rays.
- The AXI master's pick registered a cycle ahead was left out when the
  instance step pause was stated as 22 cycles, and has not been tried
  against the row of 276.
- The leaf and setup order proofs are bounded (depths 13 and 20) and never
  reach their wait bounds. The other proofs hold at small sizes only. The
  leaf pick proof runs at 8 slots, where the RAM wrapper is flops, and the
  M80 miter models the queue RAM with a held read word, so neither would
  show a reader that relies on the hold.
- A resumed ray's bound needs `ESC_AGE_LEAF` of at least 229, and a leaf
  queue ray's hardware age starts at its skid buffer.
- The weighted slot limit can follow a weight change up to 130 cycles late.
- A leaf ray answered with RETRY goes back in front of its list and can hide
  the head's age from escalation.
- A miss-wait list is served from its head, and waiters are woken across
  contexts in rotation, not oldest first.
- ESCALATIONS counts two cycles after the pick, MSHRS_HELD is checked only
  against the cap and zero, and the setup limit and pacing credit have no
  boundary check, because no port shows them. `make xreset` checks only the
  first reset, and its scene makes no spill write.
- The message model runs 3 admissions instead of 4 to stay within five
  minutes. The pipeline model has no caps, contexts, sweep or AXI channel.
- The slot owner checker follows slots, not data. `jrt_counters_chk` only
  checks that the counter increments add up. The top-level tests check spill
  order per ray, because a block's staging time is not visible at the
  ports, and `writes_in_staging_order` checks it per context in the block.
- Mutant M103 survives (`dv/mutants_known.txt`) and M75 and M118 are waived.
  Unit rows run the whole unit test.
- Joined paths are not timed after layout. Every unit port leaves 40% of the
  cycle to its partner, so a path through logic in two or more units is
  checked only in parts. The staged-block path (`jrt_spill` `m_ctx_staged`,
  `jrt_axi_master` `s_ctx_staged` to `m_ctx_room`, `jrt_mshr` `s_rd_room`
  into its `m_rd_*` registers) took about 4,000 ps against 3,000, and a
  register at `m_ctx_room` or `m_ctx_staged` would split it.
- `make pnr` fails. Of its 34 rows, 8 pass, 8 miss sign-off, 4 stop in the
  flow and 14 were not run, and most of the rows that ran used the RTL and
  flow settings of their own branch rather than those of this release (the
  release table and `doc/arch/measure.rst` give each row's state and
  commit). The runs shared eight cores and 24 GB with synthesis and CI, a
  12,000-cell row took two hours, and detailed routing of `jrt_div_pool`
  and `jrt_box_axis` was killed for memory.
- Several units miss the port budget on a same-cycle path from an input to
  an output before placement (`make synth UNIT=<unit>`, WC, on the RTL of
  this release unless named): `jrt_stack` -619.3 ps (`s_push_slot` to
  `s_pop_ready`), `jrt_deep_lists` -534.1 ps (`s_enq_slot` to `m_enq_age`),
  `jrt_resume_ctrl` -378.7 ps (`s_ctx_state` to `m_abort_slot`),
  `jrt_axi_master` -307.0 ps (`s_ctx_cap` to `s_wr_ready`), `jrt_leaf_ctrl`
  -244.3 ps at its reduced size (`s_weight` to `s_pick_ready`),
  `jrt_node_cache_lists` -35.5 ps at its reduced size, and `jrt_sched`
  -83.0 ps. Each needs a shallower path or the register at the unit edge
  that the architecture allows, which moves the output a cycle later and
  was not tried. Box control's paths were shortened with the same cycle
  behaviour (`s_esc_age` to `s_pick_ready` from -110.3 to +188.2 ps), and
  so were the scheduler's (from -734.3 ps), both proved equal cycle for
  cycle to the RTL before them.
- The scheduler's layout (RTL 1f3ace3, settings of this release) misses
  setup at WC by 145.2 ps (TNS -1,793.0 ps) with the tree padded, on the
  same-cycle paths from its inputs to the pick outputs (worst endpoint
  `m_pick_ctx[2]` in the flow's repair). Paths into flip-flops meet setup with
  +86.0 ps. Its layout of 6a040e4 missed by 121.9 ps.
- Resume control at 64 slots misses setup at WC by 206.8 ps (TNS -1,324.4
  ps) on the port-to-port path from `s_ctx_state` to `m_abort_slot`, and the
  cache lines at 16 sets by 0.6 ps from `s_fill_set_hot` to
  `m_fill_install`. Both rows ran on the RTL of 1798ec4, which these units
  still have.
- The register block's layout at 4 contexts misses setup at WC by 11.5 ps
  on the same-cycle read from `held_count` to `s_apb_prdata`. An AND-OR read
  select that gains 49 ps before placement was written and proved equal, but
  is not in the RTL of this release.
- The adder and multiplier rows miss hold at WC with the tree padded
  (`jrt_fp_add` -22.6 ps, `jrt_fp_mul` -23.1 ps) on the rounding-mode input
  `s_rm`, which goes straight from its port into a register. Every instance
  in the pipes ties it to a constant, so the path exists only in the part's
  own layout, but the row fails. The flow repairs hold against partners at
  the BC insertion delay, while padded sign-off puts them at the WC target,
  so for a tree this short (66 to 85 ps at WC) the flow sees about 150 ps
  less the tree less than sign-off asks. The hold margin of 15 ps covers
  trees of about 110 ps and more at BC. A margin of 75 ps stopped
  `jrt_fp_add` in clock tree synthesis at the flow's buffer limit.
- Setup control (RTL and settings of this release) misses hold at WC by
  4.7 ps, with its tree of 150 ps padded by 100 ps, for the same reason:
  the flow's repair does not see the padded view.
- The sort of the box pipe (RTL 48f916c) and instance control (RTL and
  settings of this release) stop in clock tree synthesis at the flow's
  buffer limit (`RSZ-0060`): the sort after 512 hold buffers on its 260
  registered outputs. The flow repairs output hold with the unit's own short
  tree (about 80 ps at BC) against a partner at 125 ps, where sign-off pads
  the tree to 125 ps first. A hook that pads the clock after clock tree
  synthesis, so that the flow repairs the view that sign-off times, was not
  tried.
- `jrt_counters` has no clock, and `syn/corners.tcl` stops without one
  (`STA-0511`), so its row fails although it routed with 0 DRC and 0
  antenna violations. A port-to-port check with partners on the target gave
  +115.7 ps setup at WC and +22.8 ps hold at BC, outside the make target.
- The transform's phase select in front of its first multiplier stage is
  timed only by `make synth` (about 125 ps that no layout row sees), and
  the triangle pipe's compares are laid out only inside the box pipe's parts.
- `jrt_node_cache_port` misses hold at BC by 2.5 ps (inputs straight into a
  tag macro) and its BC tree spread is 31.6 ps against 25 ps (flow settings
  before the clock tree settings).
- The clock tree settings (`doc/arch/layout.rst`) were chosen from trees
  measured after clock tree synthesis on placement parasitics. `jrt_box_ctrl`
  and `jrt_div_pool` have no routed layout with them (three runs of the
  divider pool's detailed routing were stopped, two for memory), so whether their trees
  fit 125 ps at BC after routing (estimates 120.6 and 117.2 ps, spread 16.4
  and 22.2 ps) is not known.
- The ray buffer, the stack and the spill unit have no reduced size under
  40,000 cells that keeps their structure: the ray buffer is 62,980 cells at
  32 slots (below that its record arrays leave their macros), the stack
  99,804 at 128 slots (below that its banks become 26,000 flip-flops) and
  the spill unit 43,552 at 32 slots. Their rows are in the table but past
  the flow's memory on this machine. Laying the ray buffer out by field
  group would split it into about eleven rows.
- The reduced rows are not scaled copies of the full units: the admission
  constants of `jrt_intake` wrap at 32 slots, several units warn of width
  mismatches at 32 slots or 4 contexts, `jrt_hit_commit` runs 8 of its 32
  jobs, and some slot arrays are flip-flops rather than macros. Their pick
  trees are also shallower, so a path that misses at a reduced size misses
  by more at full size.
- The logic of the floating-point pipes between their parts, and the node
  cache's own logic and data macros, are not in any row, and `make synth`
  is their only timing.
- CI passes but takes 83 minutes on two cores beside other runs, against
  the hour of the requirements (3,498 s on the RTL of release 1.5). The
  mutant rows took 2,426 s, and the leaf order proof takes about three
  times its earlier process time since the scheduler's pick became a module
  of its own (642 s against 199 s). Neither was made shorter.
- `make gate` has not run on the whole netlist. Icarus needs about 22 GB to
  compile its two million cells and 8 GB to run them, and the compile was
  stopped at 8.6 GB during elaboration. It passed on a netlist of the
  divider pool joined with the RTL of every other unit (402 checks).
- Whole-design timing is before placement, where hold reads -143.8 ps at
  inputs fed from ports.
- Arrays over 4,096 bits with several unclocked readers stay in flops, so
  the flow's memory limit is 16,384 bits.
- `jrt_div_engine` has no unit synthesis of the current RTL. The PDK macro
  models keep the macro names.
