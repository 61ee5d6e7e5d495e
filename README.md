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
| `make pnr UNIT=<build>` | Place and route of one build, timing at both corners and the sign-off figures |
| `make pnr-report UNIT=<build>` | The sign-off figures of a finished layout again |
| `make gate-div` | The routed divider pool in Icarus with the PDK's cell models, after `make pnr UNIT=jrt_div_pool` |
| `make model` | The two protocol models |
| `make checker-faults` | Two planted faults, each of which must stop its test on the check it names |

The tests need Verilator, slang, Yosys, Icarus Verilog, g++ with GMP and
Python 3 with numpy and softfloatpy. `make formal` and `make mutants` also
need SymbiYosys, eqy, yices, bitwuzla and ccache, `make model` needs rumur,
and `make synth`, `pnr` and `gate-div` need the OpenROAD flow scripts in
`FLOW_HOME`. The measurements, the sweep, the layouts, `make model` and
`make checker-faults` are outside CI.

The whole design is about two million cells, more than the layout flow can
place in memory, so `make pnr` runs unit by unit with the same
`syn/config.mk` and `syn/constraint.sdc` as `make synth`.

## Release 1.2

Every target of the requirements and every sign-off figure is below, with
the commit it was measured on. Commit b945c53 holds the RTL of this release
(the later commits change documents and the list of known failing tests
only). A figure taken on older RTL says so. `doc/arch/measure.rst` explains
each measurement.

| Target | Required | Figure | Result | Make target | Commit |
|---|---|---|---|---|---|
| Throughput, closed mesh, warm cache | at least 0.8 box-node tests per cycle | 0.992, divider busy 0.89 | pass | `make measure-throughput` | a30a3b8 |
| Fair sharing, weights 1, 2, 3, 6; 1, 15; 15, 15, 15, 1 | within 5% over 10,000-cycle windows | 0.06%, 0.00%, 0.28% | pass | `make measure-fairness` | a30a3b8 |
| Fair sharing, sixteen contexts at 1 to 15 and 15, 24 seeds (34 to 2334 in steps of 100), windows after 15,000 cycles | within 5% | 3.49% on seed 2234, 5.53% to 19.69% on the other 23 (worst seed 1234) | miss | `make measure-fairness CASE=4 SEED=31` (to `2331`) | a30a3b8 |
| Isolation, victim on disjoint ways | at least 90% of its solo rate | 98.2% to 101.3% in the five judged cases, 98.0% against aggressors that miss | pass | `make measure-isolation` | a30a3b8 |
| Wait, weights 15, 15, 15, 1 | at most 511 cycles on every path | setup 262, box 241, leaf 49, divide list 204 | pass | `make measure-wait` | a30a3b8 |
| Wait, fifteen contexts at 1 to 15 / sixteen at 1 to 15 and 15 | at most 511 cycles | 89 / 81 | pass | `make measure-wait` | a30a3b8 |
| Wait, every hit parked | at most 511 cycles | leaf 268, box 147, divide list 3 | pass | `make measure-parked` | a30a3b8 |
| Wait, every ray enters two instances | at most 511 cycles | held records 314, setup 264 | pass | `make measure-instances` | a30a3b8 |
| Wait, divide list on the throughput scenes | at most 511 cycles | 110 (sphere), 79 (grid) | pass | `make measure-throughput` | a30a3b8 |
| Wait, 224 resumes at once | at most 511 cycles, asserted | passes with the stated bounds on | pass | `make test-top-resume-all`, `test-top-resume-burst` | a30a3b8 |
| Wait, rays already traversing that finish together | at most 511 cycles | 1,317 cycles, 196 jobs (a miss by capacity) | miss (known failing) | `make test-commit-bounds` | a30a3b8 |
| Spilled blocks under AW and W backpressure, with macro models that drive a wrong word between reads | every spill write equals the ray's stack block | every block matches on one and two contexts | pass | `make test-top-spill-backpressure`, `test-top-spill-backpressure-two` | a30a3b8 |
| Spill order | a context's blocks leave in staging order | in order, with write responses 40 to 200 cycles late | pass | `make test-top-spill-order` | a30a3b8 |
| Deep head at a staging limit of one block | at most 26 staging pause cycles in one deep wait | 36 (`staging-one`, seed 3) and 42 (`staging-twelve`, seed 2) | miss (known failing) | `make test-top-staging-one`, `test-top-staging-twelve` | a30a3b8 |
| Stack fill landing, fills under pushes | in the ring within 26 cycles of the last beat, at most 16 landing gaps in one box wait | 26 cycles at most, but 34 landing gaps in one box wait (seed 5) | miss on the gaps (known failing) | `make test-top-landing-gap` | a30a3b8 |
| Seed sweep | every run passes its stated bounds | not run on this RTL; on the RTL of 5444702 279 of 300 and 277 of 300 runs passed | not run | `make test-top-sweep` | 5444702 |
| Whole-design synthesis at 3.0 ns, slow corner | no negative setup slack | +239.1 ps to every flip-flop, TNS 0, 1,995,449 cells, on RTL older than this release | not run on this RTL | `make synth` | 5444702 |
| Layout of `jrt_mshr` (RTL unchanged) | no DRC, antenna or negative slack at WC and BC with the tree padded to the target, tree within target, spread within skew | padded +51.9 / +36.1 ps WC, +380.0 / +3.2 ps BC (padding 62.5 / 15.8 ps), tree 159.5-187.5 / 92.0-109.2 ps against 250 / 125, 0 DRC, 0 antenna, 20,193 cells | pass | `make pnr-report UNIT=jrt_mshr` after `make pnr` | RTL 364f196, constraints a7d16f4 |
| Layouts of `jrt_box_ctrl`, `jrt_sched` and `jrt_div_pool` | as above | not run on this RTL under these constraints (box control's routing did not finish, the divider pool's run was stopped, and the scheduler was laid out only with a change that is not in this release) | not run | `make pnr UNIT=<unit>` | |
| Line and branch coverage, cover points | 90% each, every point hit | lines 1,119 of 1,119, branches 1,499 of 1,502 (99.80%), 38 of 39 cover points (`cover_fill_landing_20_cycles` missed) | miss on one cover point (known failing) | `make coverage` | c51643d |
| Proofs | every proof passes, a bounded one to its depth | 6 of 6: slot, MSHR and scheduler unbounded, scheduler cover to 12, leaf order to 13 and setup order to 20 (bounded) | pass | `make formal` | c51643d |
| Deliberate test bugs | every row killed or proved equivalent, at most two waived | 129 killed, 14 proved equivalent, 2 waived, 1 known survivor (M103) of 146 | miss (one known survivor) | `make mutants` | c51643d |
| CI on two cores | under an hour | 2,020 s on two cores (`taskset -c 0,1`) from a clean clone with an empty HOME: lint and elab on 33 builds, xreset 426 and 444 checks, formal 6 of 6, coverage, and all 146 mutant rows in 1,202 s (818 s on six cores) | pass | `.ci/run` | c51643d |

## Known issues

Each line gives the miss, the failing test or the missing piece and its
reason.

- Sixteen-context fairness misses 5% on 23 of 24 seeds, up to 19.69% on
  seed 1234 with the windows taken after 15,000 cycles of warm-up. The
  weight-1 and weight-2 contexts issue almost only by escalation, and the
  debt that their cold start leaves takes tens of thousands of cycles to pay
  back, so a window follows their debt. A debt limited to what a context
  earns in 256 issues, with the deficit kept while its lists are empty, met
  5% on seven of eight seeds (6.75% on seed 734), but with it the short
  top-level suite stops on `instance_step_pause_22` (below), so it is not in
  this release. The weighted slot limits of the sixteen contexts add up to
  230 against the 224 slots that admission allows, so a light context that
  has released its slots can lose the race for freed ones for hundreds of
  cycles.
- The instance step pause can reach 23 cycles against its row of 22, because
  an escalated world setup goes ahead of the object queue while a record is
  held. `test-top-counters-pause` (seed 37) reaches it since stack fills ask
  for their landing gaps in their first cycle, and it is listed in
  `dv/known_failing.txt`. The last sweep showed it on 17 seeds of
  `counters`.
- Nothing limits how often stack fills return, and a fill that a push meets
  in its first landing cycle asks box issue for a gap so that it is in the
  ring within 26 cycles, so a box wait can pass 16 landing gaps
  (`test-top-landing-gap` 34, `test-top-capzero-deep` 19,
  `test-top-enable-share` 24, all known failing).
- A context whose staging limit is one block can hold more than 26 staging
  pause cycles in one deep wait while every context's first rays return from
  cold node misses (`test-top-staging-one` 36, `test-top-staging-twelve` 42,
  both known failing). The reissue path now sits out a cycle for a deep head
  that a reissued ray at box issue keeps out, so the head is no longer held
  by a stream of reissued rays, and `staging_pause_26` itself held in every
  run.
- The cover point `cover_fill_landing_20_cycles` is not hit: with the gap
  asked in a landing's first cycle no passing test has a stack fill that
  takes 20 cycles to land (19 at most, `test-top-staging-pause`), and
  `test-top-landing-gap`, which reaches 26, stops before its coverage is
  written. `coverage` is listed in `dv/known_failing.txt`.
- `test-commit-bounds` (rays already traversing that finish together) waits
  1,317 cycles on the divide list in the commit testbench, whose divider
  takes a divide in two cycles of three and one in eight in its slow rounds.
  It is a miss by capacity, listed in `dv/known_failing.txt`.
- The seed sweep and the whole-design synthesis are older than this RTL,
  as the release table marks. The sweep's last figures (RTL of 5444702) include waits past 511
  in `instances` (520, seed 125) and `enable-share` (746, seed 102).
- A context at its staging limit with half of it staged reserves again only
  once all its blocks have left, which adds uncounted latency (a wait on
  memory) to a slow-write context's deep rays.
- With the AXI master's pick registered a cycle ahead, the short errors case
  held an instance step pause of 23 cycles, so that pick is not in this
  release.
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
- Several units miss the port budget on a same-cycle path from an input to
  an output before placement: `jrt_sched` (-873.4 ps on the RTL of this
  release), and on RTL older than this release `jrt_deep_lists` -536.2,
  `jrt_stack` -509.0, `jrt_axi_master` -190.6 and `jrt_box_ctrl` -110.3 ps.
- Sign-off is the padded timing of `syn/corners.tcl` at each corner, but the
  flow repairs against one SDC at both corners, so hold at WC is
  over-repaired, and the unpadded figures are printed and not judged (MSHR
  -10.6 ps setup at WC and -12.6 ps hold at BC).
- Without a layout under the padded sign-off: `jrt_box_ctrl`, `jrt_sched`
  and `jrt_div_pool` (see the release table), and the units over 35,000
  cells (`jrt_deep_lists` 84,627, `jrt_spill` 112,854, `jrt_stack` 172,796,
  `jrt_axi_master` 40,885 and larger). The divider pool's last layout missed
  setup by 199.1 ps at WC and its tree reached 141.6 ps at BC against 125.
  Routed trees at BC are 0.57 to 0.69 of WC, so the 125 ps target looks low.
- Whole-design timing is before placement, where hold reads -180.0 ps at
  macro inputs fed from ports.
- Arrays over 4,096 bits with several unclocked readers stay in flops, so
  the flow's memory limit is 16,384 bits.
- `jrt_intake` and `jrt_div_engine` have no unit synthesis of the current
  RTL, and that of `jrt_stack` and `jrt_deep_lists` is older than it. The
  PDK macro models keep the macro names.
