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

## Release 1.1

Every target of the requirements and every sign-off figure is below, with
the commit it was measured on. Commit 5444702 holds the RTL of this release
(the later commits change documents only). `doc/arch/measure.rst` explains
each measurement.

| Target | Required | Figure | Result | Make target | Commit |
|---|---|---|---|---|---|
| Throughput, closed mesh, warm cache | at least 0.8 box-node tests per cycle | 0.992, divider busy 0.89 | pass | `make measure-throughput` | 5444702 |
| Fair sharing, weights 1, 2, 3, 6; 1, 15; 15, 15, 15, 1 | within 5% over 10,000-cycle windows | 0.06%, 0.00%, 0.28% | pass | `make measure-fairness` | 5444702 |
| Fair sharing, sixteen contexts at 1 to 15 and 15, seeds 34, 134, 234, 334, 434 | within 5% | 6.85%, 5.55%, 5.48%, 9.44%, 4.17% | miss on four seeds | `make measure-fairness CASE=4 SEED=31` (to `431`) | 5444702 |
| Isolation, victim on disjoint ways | at least 90% of its solo rate | 97.1% to 101.3%, 98.0% against aggressors that miss | pass | `make measure-isolation` | 5444702 |
| Wait, weights 15, 15, 15, 1 | at most 511 cycles on every path | setup 262, box 241, leaf 49, divide list 204 | pass | `make measure-wait` | 5444702 |
| Wait, fifteen contexts at 1 to 15 / sixteen at 1 to 15 and 15 | at most 511 cycles | 89 / 81 | pass | `make measure-wait` | 5444702 |
| Wait, every hit parked | at most 511 cycles | leaf 268, box 147, divide list 3 | pass | `make measure-parked` | 5444702 |
| Wait, every ray enters two instances | at most 511 cycles | held records 314, setup 264 | pass | `make measure-instances` | 5444702 |
| Wait, divide list on the throughput scenes | at most 511 cycles | 110 (sphere), 79 (grid) | pass | `make measure-throughput` | 5444702 |
| Wait, 224 resumes at once | at most 511 cycles | 221 (all 224 parked, then resumed), 285 (three bursts) | pass | `make test-top-resume-all`, `test-top-resume-burst` | 5444702 |
| Wait, rays already traversing that finish together | at most 511 cycles | 1,317 cycles, 196 jobs (a miss by capacity) | miss (known failing) | `make test-commit-bounds` | 5444702 |
| Seed sweep: seeds 101 to 130 for the ten tests nearest the bounds, 101 to 110 for the other 30 | every run passes its stated bounds | 279 of 300 and 277 of 300 runs pass; waits past 511 in `instances` (520, seed 125) and `enable-share` (746, seed 102) | miss | `make test-top-sweep` | 5444702 |
| Whole-design synthesis at 3.0 ns, slow corner | no negative setup slack | +239.1 ps to every flip-flop, TNS 0, 300,345 um^2, 1,995,449 cells, 209,123 flip-flops, 188 macros | pass | `make synth` | 5444702 |
| Layout of `jrt_div_pool` | no DRC, antenna or negative slack at WC and BC, clock insertion within target | -199.1 ps setup WC, +71.1 / +31.2 ps hold WC / BC, tree 246.3 / 141.6 ps against 250 / 125, 0 DRC, 0 antenna | miss | `make pnr UNIT=jrt_div_pool` | 430f526 |
| Layout of `jrt_mshr` | as above, earlier constraints | +176.4 / +72.1 ps WC, +405.4 / +31.0 ps BC, 0 DRC | pass, before the clock budget | `make pnr UNIT=jrt_mshr` | 9625127 |
| Layout of `jrt_box_ctrl` | as above, earlier constraints | +9.4 / 0.0 ps WC, +292.4 / 0.0 ps BC, 0 DRC | pass, before the clock budget, older than this RTL | `make pnr UNIT=jrt_box_ctrl` | be7cd23 |
| Layout of `jrt_axi_master`, `jrt_result` | as above | AXI master stopped in detailed routing, result not run | miss | `make pnr UNIT=jrt_axi_master` | 965f755 |
| Line and branch coverage, cover points | 90% each, every point hit | lines 1,113 of 1,113, branches 1,477 of 1,480 (99.80%), 39 of 39 cover points, 52 tests passing, 3 known failing | pass | `make coverage` | 4088c08 |
| Proofs | every proof passes, a bounded one to its depth | 6 of 6: slot, MSHR and scheduler unbounded, scheduler cover to 12, leaf order to 13 and setup order to 20 (bounded) | pass | `make formal` | 4088c08 |
| Deliberate test bugs | every row killed or proved equivalent, at most two waived | 129 killed, 14 proved equivalent (M68 in a run of its row after its consumer proof was fixed), 2 waived, 1 known survivor (M103) of 146 | miss (one known survivor) | `make mutants` | 4088c08 |
| CI on two cores | under an hour | 2,858 s from a clean clone with an empty HOME (`taskset -c 0,1`): lint and elab on 33 builds, xreset 426 and 444 checks, formal 6 of 6, coverage, and all 146 mutant rows in 1,775 s | pass | `.ci/run` | 4088c08 |

## Known issues

Each line gives the miss, the failing test or the missing piece and its
reason.

- Sixteen-context fairness misses 5% on four of five seeds (6.85%, 5.55%,
  5.48%, 9.44%, with 4.17% on seed 434). The weight-1 and weight-2 contexts
  issue almost only by escalation, because their second and third rays pass
  `ESC_AGE_BOX` at their share, and escalations are charged, so a window
  follows their debt. Their rays on the divide list count against their
  setup limits, so at times they have no ray in the block (554 cycles on
  seed 334). Keeping credit through a round missed too (up to 10.90%).
- Box escalations with sixteen contexts fell from 37,839 of about 80,000
  box issues to 3,978 (seed 34), 2,327 of them for the two lightest contexts.
- The seed sweep of seeds 101 to 130 and ten tests fails 21 of 300 runs:
  `counters` on 17 seeds (an instance step pause of 23 cycles against 22,
  because an escalated world setup goes ahead of the object queue), `drain`
  on seeds 101 and 110 (19 landing gaps and a late fill) and `instances` on
  seeds 121 and 125, where held instance records wait up to 486 cycles
  against their row of 418 and one waits 520 cycles, past the bound. On
  seeds 101 to 110 the other tests fail 23 of 300 runs: `capzero-deep` and
  `enable-share` on every seed (landing gaps, late fills, deep rows with up
  to 35 staging pause cycles, and deep waits of 538 to 746 cycles in
  `enable-share` on seeds 102 to 104) and `overflow` on seeds 106, 107 and
  110 (a late fill or 19 landing gaps).
- `test-commit-bounds` (rays already traversing that finish together) waits
  1,317 cycles on the divide list, because 224 rays need 672 divides at one
  per cycle. It is a miss by capacity, listed in `dv/known_failing.txt`.
- `test-top-capzero-deep` and `test-top-enable-share` hold every staging
  and wait bound but fail `fill_landing_26` (a fill that needs its landing
  gap reaches the ring 29 cycles after its last beat) and `box_gaps_16`,
  because nothing limits how often fills land. Both are known failing.
- A context at its staging limit with half of it staged reserves again only
  once all its blocks have left, which adds uncounted latency (a wait on
  memory) to a slow-write context's deep rays.
- With the AXI master's pick registered a cycle ahead, the short errors case
  held an instance step pause of 23 cycles, so that pick is not in this
  release.
- The leaf and setup order proofs are bounded (depths 13 and 20) and never
  reach their wait bounds. The other proofs hold at small sizes only.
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
  first reset.
- The message model runs 3 admissions instead of 4 to stay within five
  minutes. The pipeline model has no caps, contexts, sweep or AXI channel.
- The slot owner checker follows slots, not data. `jrt_counters_chk` only
  checks that the counter increments add up.
- Mutant M103 survives (`dv/mutants_known.txt`) and M75 and M118 are waived.
  Unit rows run the whole unit test.
- The layouts under the clock budget of `syn/config.mk` are not closed.
  `jrt_div_pool` was routed while the partner clocks lost their latency
  after clock tree synthesis (source latency fixes it). Against the fixed
  constraints it misses setup by 199.1 ps at WC and its tree reaches
  141.6 ps at BC against 125. It passes `make gate-div` (8,503 checks).
- The AXI master with the pick a cycle ahead was stopped in detailed
  routing. After global routing it met setup (+156.5 ps at WC) with hold
  unrepaired (-229.3 ps) and a tree of up to 354.7 ps.
- Routed trees at BC are 0.57 to 0.69 of WC, so the 125 ps target looks
  low, and units with macros pass 250 ps at WC. The flow reads one SDC at
  both corners, so hold at WC and setup at BC are checked too strictly.
- Without a layout under the clock budget: `jrt_mshr` (19,638 cells),
  `jrt_box_ctrl` (33,700), `jrt_setup` (38,692), `jrt_regs` (50,071) and
  `jrt_leaf_ctrl` (56,446, -421.0 ps before placement) for want of run
  time, and `jrt_intake` (68,720), `jrt_result` (77,378) and the larger
  units because the flow places only about 60,000 cells in 24 GB.
- Whole-design timing is before placement, where hold reads -180.0 ps at
  macro inputs fed from ports. Built alone, several units miss the port
  budget on a same-cycle pick (worst `jrt_leaf_pick`, -986.0 ps).
- Arrays over 4,096 bits with several unclocked readers stay in flops, so
  the flow's memory limit is 16,384 bits.
- `jrt_stack`, `jrt_intake` and `jrt_div_engine` have no unit synthesis of
  the current RTL. The PDK macro models keep the macro names.
