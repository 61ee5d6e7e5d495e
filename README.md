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
  held instance records, every issue charged to its context
- Eight-entry stack ring per ray, spilled through a shared pool of 40
  staging blocks with loans of its idle blocks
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
| `doc/design_review.rst` | Review record |
| `sw/include/jrt_regs.h` | Register header for software |

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, a `.f` filelist per build, bound checkers in `rtl/sva/` |
| `dv/` | Reference model, scene generator, unit and top-level testbenches, proofs, mutant table |
| `model/` | Murphi protocol models of the node cache and the stack |
| `doc/` | Specification and design documents (reStructuredText) |
| `sw/include/` | Register header |
| `syn/` | Synthesis and layout configuration and constraints |
| `scripts/` | Coverage, mutant, layout report and generator scripts |

## Running

The test command, run by CI, is `make ci`. `.ci/run` installs libgmp-dev,
Icarus Verilog, ccache and a Python virtual environment with numpy and
softfloatpy, checks that every other tool is present and then runs it.
Every target takes `BUILD=<folder>`, and test targets take `SEED=<n>`.

| Target | What it does |
|---|---|
| `make ci` | `lint` and `elab` in parallel, then `xreset`, `coverage-gate`, `formal` and `mutants` |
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

## Release 1.0

Every target of the requirements and every sign-off figure is below.
`doc/arch/measure.rst` explains each figure.

| Target | Required | Figure | Result | Make target | Commit |
|---|---|---|---|---|---|
| Throughput, closed mesh, warm cache | at least 0.8 box-node tests per cycle | @@0.876 | pass | `make measure-throughput` | @@be7cd23 |
| Fair sharing, weights 1, 2, 3, 6 | within 5% over 10,000-cycle windows | @@0.06% | pass | `make measure-fairness` | @@be7cd23 |
| Fair sharing, weights 1, 15 | within 5% | @@0.00% | pass | `make measure-fairness` | @@be7cd23 |
| Fair sharing, weights 15, 15, 15, 1 | within 5% | @@0.32% | pass | `make measure-fairness` | @@be7cd23 |
| Fair sharing, 16 contexts, seed 34 | within 5% | @@2.81% | pass | `make measure-fairness` | @@be7cd23 |
| Fair sharing, 16 contexts, seed 134 | within 5% | @@5.55% | miss | `make measure-fairness CASE=4 SEED=131` | @@be7cd23 |
| Fair sharing, 16 contexts, seed 234 | within 5% | @@2.83% | pass | `make measure-fairness CASE=4 SEED=231` | @@be7cd23 |
| Fair sharing, 16 contexts, seed 334 | within 5% | @@5.54% | miss | `make measure-fairness CASE=4 SEED=331` | @@be7cd23 |
| Fair sharing, 16 contexts, seed 434 | within 5% | @@2.56% | pass | `make measure-fairness CASE=4 SEED=431` | @@be7cd23 |
| Isolation, victim on disjoint ways | at least 90% of its solo rate | @@96.3% to 99.2% | pass | `make measure-isolation` | @@be7cd23 |
| Wait, weights 15, 15, 15, 1, scheduler paths | at most 511 cycles | @@241 | pass | `make measure-wait` | @@be7cd23 |
| Wait, weights 15, 15, 15, 1, commit's divide list | at most 511 cycles | @@877 | miss | `make measure-wait` | @@be7cd23 |
| Wait, fifteen contexts at weights 1 to 15 | at most 511 cycles | @@57 | pass | `make measure-wait` | @@be7cd23 |
| Wait, sixteen contexts at weights 1 to 15 and 15 | at most 511 cycles | @@60 | pass | `make measure-wait` | @@be7cd23 |
| Wait, every hit parked | at most 511 cycles | @@281, divide list 9 | pass | `make measure-parked` | @@be7cd23 |
| Wait, every hit parked, short run | at most 511 cycles | @@281, divide list 9 | pass | `make test-top-parked` | @@be7cd23 |
| Wait, every ray enters two instances | at most 511 cycles | @@299 | pass | `make measure-instances` | @@be7cd23 |
| Wait, two instances, short run | at most 511 cycles | @@299 | pass | `make test-top-instances` | @@be7cd23 |
| Wait, commit's divide list on the throughput scene | at most 511 cycles | @@1,820 (sphere), 1,458 (grid) | miss | `make measure-throughput` | @@be7cd23 |
| Wait, commit's divide list, 200 to 250 rays parking at once | at most 511 cycles | @@1,120 with 242 jobs | miss (known failing) | `make test-commit-bounds` | @@not recorded |
| Seed sweep, seeds 101 to 111 | every run passes its stated bounds | @@323 of 374 runs, deep rays wait 519 to 586 cycles | miss | `make test-top-sweep` | @@be7cd23 |
| Whole-design synthesis at 3.0 ns, slow corner | no negative setup slack | @@+98.0 ps | pass, before the wait-order change | `make synth` | @@95cd663 |
| Layout of `jrt_div_pool` | no DRC, antenna or negative slack at WC and BC | @@+80.7 / +62.9 ps WC, +204.9 / +17.1 ps BC | pass | `make pnr UNIT=jrt_div_pool` | @@not recorded |
| Layout of `jrt_mshr` | as above | @@+176.4 / +72.1 ps WC, +405.4 / +31.0 ps BC | pass | `make pnr UNIT=jrt_mshr` | @@9625127 |
| Layout of `jrt_box_ctrl` | as above | @@+9.4 / 0.0 ps WC, +292.4 / 0.0 ps BC | pass | `make pnr UNIT=jrt_box_ctrl` | @@be7cd23 |
| Layout of `jrt_axi_master` | as above | @@-194.5 ps setup, -196.3 ps hold | miss after two runs | `make pnr UNIT=jrt_axi_master` | @@c87a84f |
| Layout of `jrt_result` | as above | @@-57.8 ps setup, -339.7 ps hold | miss after two runs | `make pnr UNIT=jrt_result` | @@c0deac2 |
| Line and branch coverage | 90% each | @@100.00% lines, 99.93% branches | pass | `make coverage` | @@3a2e4af |
| Cover points | every point hit | @@38 of 38 | pass | `make coverage` | @@3a2e4af |
| Proofs | every proof passes | @@4 of 4 | pass | `make formal` | @@3a2e4af |
| Deliberate test bugs | every row killed or proved equivalent, at most two waived | @@129 killed, 14 equivalent, 2 waived, 1 survived of 146 | miss (one survivor) | `make mutants` | @@3a2e4af |
| CI time on two cores | half an hour (aim) | @@5,599 s | over the aim | `.ci/run` | @@3a2e4af |

## Known issues

Each line gives the miss, the failing test or the missing piece and its
reason.

- Commit's divide list misses the 511-cycle bound by capacity. It drains one
  job per 3 to 6 cycles and its budget row closes only with at most 84 jobs
  ahead, while 224 slots allow 223. A stalled result port stops it for every
  context.
- `test-commit-bounds` (200 to 250 rays parking at once) fails with 1,120
  cycles and 242 jobs and is listed in `dv/known_failing.txt`.
- Sixteen-context fairness misses 5% on seeds 134 and 334, because the
  low-weight contexts escalate ahead of their credit while the block fills
  and enter the measured windows in debt.
- On the fairness scenes with sixteen contexts, box escalation fires in
  normal operation (37,839 of about 80,000 box issues), because a weight-15
  context takes its 15 issues in a row. At the scheduler's reset age of 256 the weight-1 context
  escalates too (2,441 escalations in `make test-sched`).
- Fifteen saturated contexts that wait mostly on misses get box shares that
  do not follow their weights.
- The seed sweep fails 51 of 374 runs on `commit_list_row_511`,
  `deep_row_pause_26`, `box_wait_bound` (deep rays at 519 to 586 cycles in
  `capzero` and `deepreset`, whose staged writes leave slowly) and
  `instance_step_pause_22`.
- `test-top-deep-pause` fails `deep_row_pause_26` with 28 pause cycles and is
  listed in `dv/known_failing.txt`. A reserved loan counts as on-chip wait,
  and the loan check can grant a block for one cycle and take it back.
- The 26-cycle staging pause holds by argument only while loans remain.
  Loans go to whichever context asks first, so one context can hold them all.
- Staging shares use the programmed weights, so a raised weight gets its
  share only once other contexts' blocks leave. The weighted slot limit can
  follow a weight change up to 130 cycles late.
- A resumed ray's bound is shown only with at most 140 resumes queued. With
  224 its queue wait can reach 446 cycles past the leaf escalation age.
- A leaf ray answered with RETRY goes back in front of its list and can hide
  the head's age from escalation. A retried chained ray joins the tail of
  its box or deep list with its own age.
- A miss-wait list is served from its head, and waiters are woken across
  contexts in rotation, not oldest first.
- A reissued deep chained ray without a staging block looks up once more.
- The full-length counters test fails `instance_step_pause_22` with 23
  cycles, because an escalated world setup goes ahead of the object queue.
- `box_gaps_16` is asserted but not enforced, because nothing limits how
  often stack fills land. A fill that needs its gap takes 29 cycles from its
  last beat, so `fill_landing_26` holds from the landing's first cycle.
- ESCALATIONS counts two cycles after the pick, MSHRS_HELD is checked only
  against the cap and zero, and the setup list limit and pacing credit have
  no boundary check, because no port shows them.
- `top-errors` accepts RETRY until STATE reads ERROR, because the
  specification does not bound that delay. `make xreset` checks only the
  first reset.
- Landing gaps of the box rows, the 80-cycle staged write, counter wrap and
  the park sequence before a slot's first record have no check.
- The message model runs 3 admissions instead of 4 to stay within five
  minutes. The pipeline model has no caps, contexts, sweep or AXI channel.
- The slot owner checker follows slots, not data, and the reissue queues by
  membership only. `head_wait_bounded` skips windows with heads that arrive
  past `ESC_AGE`.
- The proofs hold at small sizes only, and the leaf issue and setup orders
  have none. Several equivalence proofs of the mutant table carry restrictions
  (`doc/verification.rst`).
- Mutant M103 survives `top-short-resume` (`dv/mutants_known.txt`), and M75
  and M118 are waived.
- `.ci/run` takes 5,599 s on two cores against the half-hour aim, 57
  minutes of it in the mutant table.
- The layouts of `jrt_axi_master` and `jrt_result` miss after two runs each
  on port-to-port setup and input hold. The port delays are taken from the
  ideal clock, without the clock tree's insertion delay.
- Whole-design timing is before placement, and the RTL after commit 95cd663
  (the wait-order change, the AXI_OUTSTANDING count, the staging loans and
  write turn) has no whole-design figure.
- Built alone, six units miss the port budget on a same-cycle pick from an
  input to an output (worst `jrt_leaf_pick`, -917.5 ps), and
  `jrt_axi_master` and `jrt_spill` miss by 52.0 and 16.0 ps to an output.
- Arrays over 4,096 bits with several unclocked readers stay in flops (the
  ray buffer groups and `jrt_leaf_pick`'s 4,864-bit link array), so the
  flow's memory limit is 16,384 bits.
- A macro written straight from an input port misses its 50 ps hold by
  30 ps before placement.
- The node cache's data write enables depend on the context state in the
  fill cycle (+1,314.3 ps).
- The staging share check of `jrt_spill` is checked by tests only, because
  its equivalence run was inconclusive.
- `jrt_div_engine` has not been built alone since the six-cycle engine.
- The PDK macro simulation models keep the macro names, not the `jrt_`
  prefix.
- An origin on a stored box face never gives an entry distance of exactly
  zero, so `cover_zero_entry_distance` is hit only by rays just outside a
  face.
