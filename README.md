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

## Release 1.0

Release 1.0 has the features below. Every target of the requirements is in
the table with its figure and the make target that measured it. Some of
them miss: the wait bound on commit's divide list, the wait bound of deep
rays in the seed sweep's slow-write tests, the sixteen-context
fairness case on two of four extra seeds, the layout timing of two of
the four units that must be laid out, and the mutant table, which has one
known survivor. The known issues give each miss with its reason.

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
- One wait order per pipeline over the context lists, the deep lists, the
  reissue queues, the held instance records and resumed rays, with every
  issue charged to its context
- A shared pool of 40 spill staging blocks with a deep list per context,
  loans of its idle blocks and staged writes by weighted rotation
- Per-context counters (finished rays, box and leaf issues, escalations,
  misses, spills, fills, any-hit records) and occupancy registers

| Target | Required | Figure | Result | Make target |
|---|---|---|---|---|
| Throughput on the closed mesh | at least 0.8 box-node tests per cycle | 0.876 (commit be7cd23) | pass | `make measure-throughput` |
| Fair sharing, weights 1, 2, 3, 6; 1, 15; 15, 15, 15, 1 | within 5% over 10,000-cycle windows | 0.06%, 0.00%, 0.32% (commit be7cd23) | pass | `make measure-fairness` |
| Fair sharing, sixteen contexts at 1 to 15 and 15 | within 5% | 2.81% on seed 34, 2.83% on seed 234 and 2.56% on seed 434, 5.55% and 5.54% on seeds 134 and 334 (commit be7cd23) | miss on two seeds | `make measure-fairness`, `CASE=4 SEED=131` to `431` |
| Isolation inside the victim's share | at least 90% | 96.3% to 99.2%, and 100.1% against aggressors that miss on 54% of lookups (commit be7cd23) | pass | `make measure-isolation` |
| Wait of a ready ray, every scheduler path | at most 511 cycles | at most 299 cycles in every measurement (commit be7cd23) | pass | `make measure-wait`, `make measure-instances`, `make measure-parked` |
| Wait of a ready ray in the seed sweep (seeds 101 to 111) | at most 511 cycles | deep rays wait 519 to 586 cycles in `capzero` on five seeds and in `deepreset` on one, where the context's staged writes leave slowly or not at all (commit be7cd23) | miss | `make test-top-sweep` |
| Wait on commit's divide list | at most 511 cycles | 877 cycles with weights 15, 15, 15 and 1, 9 with every hit parked (commit be7cd23) | miss | `make measure-wait`, `make measure-parked` |
| Whole-design synthesis at 3.0 ns, slow corner | no negative setup slack | +98.0 ps to every flip-flop (commit 95cd663) | pass, before the wait-order change | `make synth` |
| Layout of `jrt_div_pool` | no DRC, antenna or negative slack at WC and BC | +80.7 / +62.9 ps WC, +204.9 / +17.1 ps BC, 0 DRC | pass | `make pnr UNIT=jrt_div_pool` |
| Layout of `jrt_mshr` | as above | +176.4 / +72.1 ps WC, +405.4 / +31.0 ps BC, 0 DRC, 0 antenna (commit 9625127) | pass | `make pnr UNIT=jrt_mshr` |
| Layout of `jrt_axi_master` | as above | first run -325.9 ps setup into the first-beat macros in the clock tree step; second run -194.5 ps setup (`s_wr_ready`) and -196.3 ps hold when the clock tree step ran out of hold buffers | miss after two runs | `make pnr UNIT=jrt_axi_master` |
| Layout of `jrt_result` | as above | first run -365.0 ps setup into the record macros in the clock tree step; second run -57.8 ps setup on the port-to-port path to `s_com_ready` and hold repair stopped at -339.7 ps in the clock tree step | miss after two runs | `make pnr UNIT=jrt_result` |
| Line and branch coverage, cover points | 90%, every point hit | lines 1,053 of 1,053 (100.00%), branches 1,421 of 1,422 (99.93%), 38 of 38 cover points (commit eb729f7) | pass | `make coverage` |
| Proofs | unbounded at their sizes | 4 of 4 (slot ownership, MSHR merging, scheduler wait, and its cover check) | pass | `make formal` |
| Deliberate test bugs | every row killed, proved equivalent or waived with a reason, at most two waived | 129 killed, 14 proved equivalent, 2 waived, 1 survived (M103, a known issue), 0 not decided of 146 (commit eb729f7) | miss (one survivor) | `make mutants` |
| CI | passes from a clean clone with an empty HOME | 5,599 s on two cores for commit 3a2e4af, with lint, elab, xreset, coverage, formal and the whole mutant table passing | pass, over the half-hour aim | `.ci/run` |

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

It runs lint and elab side by side, then xreset, coverage, formal and
mutants one after another. The suite of
`make test` runs once in CI, inside `make coverage`, which runs the same
targets and seeds with every bound checker asserting on models that also
count coverage, and fails on any failing test before it judges the coverage
figures.

| Target | What it checks | What it leaves out |
|---|---|---|
| `make lint` | Verilator -Wall and slang on every filelist in `rtl/` | Testbenches and checkers beyond what the filelists pull in |
| `make test` | Every unit and top-level test on fixed seeds, with every bound checker asserting | The long runs and measurements (`test-*-long`, `test-*-sweep`, `measure-*`) |
| `make elab` | Yosys on every filelist, failing on latches, loops, undriven and multiply driven nets | Synthesis and timing (`make synth`) |
| `make xreset` | The whole block in Icarus from unknown values in every flip-flop and RAM: one reset cycle, every valid, ready, `irq`, `PREADY` and `PSLVERR` and every flip-flop that reaches them known in the first cycle after reset, then the same for the AXI address, ID, AxUSER and write data, the result data and `PRDATA` (`make xreset-data`), then four rays through a two-record scene with their tags, statuses and hits checked | The synthesized netlist |
| `make coverage` | The `make test` suite on coverage models, then 90% of the lines and branches of `rtl/jrt_*.v` after the exclusions of `dv/coverage/exclusions.txt`, and every cover point of `dv/coverage/cover_points.txt` hit | Toggle and expression coverage, and the measurements |
| `make formal` | Unbounded proofs (k-induction, bitwuzla) of ready-list slot ownership at 8 slots and 4 contexts, of MSHR merging with the drop of unsent reads at 4 MSHRs, and of the scheduler wait at 4 contexts and two side paths with queues of two rays and an escalation age of 4, with a cover check of that harness to 12 cycles (`dv/formal/`) | Full sizes, and the leaf issue order of `jrt_leaf_pick` and the setup order, which have no proof |
| `make mutants` | Every row of the deliberate test bugs in `dv/mutants.tsv`, each against its named test or an equivalence proof, after each named test has passed once on the unchanged design | Faults on lines outside the drawn rows |

A clean-clone `.ci/run` of commit 3a2e4af with an empty HOME passed in
5,599 s on two cores of the eight-core machine (`taskset -c 0,1`, so `make`
saw two), while other simulations and a layout ran on the other cores.
Lint and elab passed on 32 builds, `make xreset` passed its 426 and 444
checks, and `make coverage` ran the suite with 46 targets passing, none
failing and 2 known failing (`test-commit-bounds` and
`test-top-deep-pause`), reaching 1,053 of 1,053 lines and 1,421 of 1,422
branches (99.93%) with 7 exclusions, and hitting all 38 cover points, the
plan's 23 among them. `make formal` passed 4 of 4 (slot ownership, MSHR
merging and the scheduler wait unbounded, and the scheduler harness's cover
check). Lint, elab and xreset took about 7 minutes, coverage about 25,
formal about 7 and the mutant table 57. That is under the 120-minute limit
of the CI machine but about three times the half hour that CI aims at. The
commits after 3a2e4af change only the documents.

`make mutants` runs all 146 rows of `dv/mutants.tsv` in CI and prints the
count of each outcome. In that run it found 129 killed, 14 proved
equivalent, 2 waived (M75 and M118), M103 surviving as listed in
`dv/mutants_known.txt`, and no row undecided, in 6,762 CPU seconds and
3,400 s of wall time with two rows at once. Each named test first runs once
on the unchanged design, and the top-level tests, which take longest, go
first. The models compile through ccache and through
`scripts/verilator-mutant`, which has Verilator split each model finely
and compile every file on its own, so that a row recompiles only the one
or two files its fault changes. Most killed top-level rows now take 36 to 51 s
against 118 to 208 s before. M90, M91, M105 and M132 took 319 to 352 s,
and their time was not broken down into compile and simulation. Each row's copy and model
are deleted once it is judged, and its logs are kept. Any survivor not
listed as known, any row not decided and a third waiver fail the target.
Rows M150 to M152 bring back the faults of M12, M21 and M30, which had
left the table when their lines were reworded (see
`doc/verification.rst`).

On the RTL of commit 8a948b1, `make formal PROOF_JOBS=2` passed 4 of 4 in
561 s of wall time at a load average near 20 (slot 389 s, MSHR 132 s,
scheduler 170 s, its cover check 156 s), and `make model` passed both models
(the message model in 183 s, the pipeline model in 98 s). `make
checker-faults`, outside CI, applies the two planted faults of
`dv/checker_faults.tsv` to copies of the RTL and passes only if each stops
its top-level test on the slot owner check it names (`reissue_followed` and
`release_held_slot`).

The coverage models compile their evaluation code at `-O1` and their
run-once code (constructors and initial blocks) at `-O0`
(`scripts/verilator-coverage`), because the run-once files of the top-level
coverage model take over ten minutes at `-O1`. The mutant runs build the
unit models at `-O0` and the top-level model at `-O1`, also with the
run-once code at `-O0`.

The tests need Verilator, slang, Yosys, Icarus Verilog, a C++ compiler and
Python 3 with numpy and softfloatpy, and the proofs need SymbiYosys and eqy
with the yices and bitwuzla solvers. `.ci/run` installs the Python packages
in a virtual environment and Icarus (`iverilog`) with apt if it is missing,
and stops with a message if another tool is missing. `make model` runs the protocol models
with rumur and is not part of CI.

## Measured results

Each figure names the make target that measured it.

| Figure | Value | Target |
|---|---|---|
| Divider pool, sustained divides per cycle with six engines | 1.000 (6/6), requesters 50.00% each | `make test-div` |
| Ray setup with the real divider, rays per cycle | 0.333 | `make test-setup` |
| Scheduler unit, worst share error over 10,000-cycle windows at ESC_AGE 256 | 3.95% of the weight share (weights 1 to 15 and 15) | `make test-sched` |
| Scheduler unit, largest wait at ESC_AGE 256 (bound 511) | 270 cycles | `make test-sched` |
| Message protocol model, 2 threads, liveness included | 868,300 states, 130 to 286 s | `make model` |
| Pipeline protocol model, 2 threads, liveness included | 270,751 states, 60 to 169 s | `make model` |

Synthesis with the stock flow at the ASAP7 slow corner and a 3.0 ns clock,
before placement, with 40% of the cycle outside every port. The whole design
is built by `make synth` (unit `jrt_top`). Its RAM arrays are the PDK's
macros, tiled by the RAM wrappers as the storage section of
`doc/architecture.rst` lists. Every unit under `jrt_top`, and the spill, MSHR
and node cache parts, stays a module of its own (`syn/keep_units.tcl`), so ABC
maps one unit at a time with the flow's area script. Constants and unused
outputs still cross the unit ports.

The latest whole-design run (`make synth`) is of commit 95cd663, with the
node cache's tag ways on macros and the ray buffer's control state in field
groups. It took 2 h 33 min in Yosys on a loaded machine (82 min of CPU time,
62% of it in ABC) with a peak of 4.2 GB, and 2 h 43 min with the timing
report. The run of commit 986bbd7 and the first run, on the RTL before the
timing fixes below, are given beside it.

| Figure | First run | Commit 986bbd7 | Commit 95cd663 |
|---|---|---|---|
| Area with macros | 301,931 um^2 | 302,174 um^2 | 274,788 um^2 |
| Cells | 2,036,693 | 2,033,527 | 1,813,033 |
| Flip-flops | 231,811 | 233,886 | 191,985 |
| RAM macros | 156 | 156 | 172 |
| Worst setup slack to a flip-flop | -2,352.2 ps | +101.8 ps | +98.0 ps |
| Total negative setup slack | -2,158,381 ps | 0 ps | 0 ps |
| Worst hold slack | -30.0 ps | -30.0 ps | -30.0 ps |

Every flip-flop and macro input meets setup at the slow corner. The only
other setup check is the enable latch of each divider engine's clock gate,
which borrows from `rst_n`, so the flow's overall worst slack reads 0.0 ps.
In commit 95cd663 the tightest units are the result unit (+98.0 ps,
commit's `res_ptr` to a result link), the register block (+138.2 ps),
commit (+184.0 ps), finish control (+256.2 ps) and resume control (+358.5
ps). The commit also carries the three changes that the run of 986bbd7
missed (the node cache's hit mask, box issue's staging release order and
the spill unit's landing order).

The flip-flops per unit of commit 95cd663, largest first (`make synth`,
from the flow's `synth_stat.txt`):

| Unit | Flip-flops | Macros | Cells | Area (um^2) |
|---|---|---|---|---|
| `u_ray_buffer` | 45,068 | 42 | 401,379 | 65,520 |
| `u_box_pipe` | 12,449 | 0 | 181,471 | 21,128 |
| node cache (`u_cache` with its lines, lists, MSHR and two ports) | 15,488 | 84 | 147,967 | 40,852 |
| `u_stack/u_spill` | 11,009 | 8 | 87,247 | 12,870 |
| `u_commit` | 9,508 | 0 | 92,767 | 11,472 |
| `u_result` | 9,209 | 16 | 74,863 | 13,766 |
| `u_tri_pipe` | 7,864 | 0 | 157,341 | 17,922 |
| `u_intake` | 7,774 | 0 | 57,585 | 7,634 |
| `u_leaf_ctrl` | 7,526 | 2 | 44,196 | 6,359 |
| `u_regs` | 7,367 | 0 | 43,794 | 6,152 |
| `u_axi` | 6,614 | 4 | 35,603 | 5,982 |
| `u_deep_lists` | 5,823 | 0 | 45,523 | 5,804 |
| `u_box_lists`, `u_setup_lists`, `u_leaf_lists` | 5,819, 5,789, 5,789 | 0 | 116,258 | 15,518 |
| `u_setup` | 5,720 | 0 | 40,429 | 5,343 |
| `u_stack` | 5,395 | 16 | 57,724 | 11,454 |
| `u_inst_xform` | 3,966 | 0 | 76,578 | 8,768 |
| `u_resume_ctrl` | 3,105 | 0 | 32,888 | 3,993 |
| `u_finish_ctrl` | 2,519 | 0 | 23,367 | 2,809 |
| `u_div_pool` | 2,228 | 0 | 27,857 | 3,424 |
| Other units (instance, setup, box and pop control, slot queues, schedulers) | 5,956 | 0 | 68,196 | 8,021 |

The 16 tag macros replace the 40,960 flip-flops of the tag ways. The ray
buffer kept its size (65,600 um^2 and 401,387 cells in the run of commit
986bbd7), because the flow had already trimmed each read lane of the single
record to the fields its reader uses. Its 45,068 flip-flops are the control
groups and the culling distances, none of which has one writer and one
reader per cycle (see the known issues).

Four units failed setup in the first run, and each got two attempts:

| Unit | First run (ps) | First fix | Second fix | Commit 986bbd7 (ps) |
|---|---|---|---|---|
| `u_cache` | -2,352.2 | the MSHR chooses a resetting context's drop a cycle early, which takes the context state out of the fill path (-1,676.1 in a run of commit 74e9abc) | `jrt_axi_master` announces each fill a cycle ahead, the MSHR reads the closing MSHR's set, way and context into registers then, and the lines pick the fill's line state with one-hot set and way | +1,314.3 |
| `u_cache/u_lines` | -1,808.9 | as above (-1,132.8) | as above | +1,479.5 |
| `u_stack/u_spill` | -332.7 | the staging share check compares registered counts (+339.2) | `rst_n` no longer gates the stack's write and fill-read requests to the AXI master, which resets in the same cycle | +685.7 |
| `u_regs` | -103.9 | none (-103.9) | each context's ANYHIT count is a popcount of per-port match bits, with each AXI handshake's context decoded once | +232.3 |

The RTL after commit 95cd663 has not been synthesized in the whole design:
the wait-order change (schedulers with charges and the oldest head, box and
leaf issue order, held record lists, commit's divide list, admission and
setup order) and the AXI_OUTSTANDING count at the address handshake. Their
unit figures are below where a build exists.

Units built alone (`make synth UNIT=<build>`):

| Build | Area (um^2) | Worst setup slack to a flip-flop (ps) |
|---|---|---|
| `jrt_fp_add` | 206 | +442.5 |
| `jrt_fp_mul` | 558 | +321.7 |
| `jrt_box_mul` | 322 | +776.0 |
| `jrt_div_pool` (six engines) | 3,198 | +568.6 |
| `jrt_setup` (81-bit tag) | 5,409 | +982.8 |
| `jrt_inst_xform` | 7,353 | +140.6 |
| `jrt_box_pipe` (148,090 cells, 25 min 13 s) | 19,067 | +1,099.8 |
| `jrt_tri_pipe` | 14,472 | +1,146.5 |
| `jrt_hit_commit` (commit be7cd23, 82,704 cells) | 10,937 | +748.0 |
| `jrt_intake` | 7,713 | +686.8 |
| `jrt_deep_lists` | 5,558 | +688.3 |
| `jrt_sched` (commit be7cd23) | 770 | +62.3 |
| `jrt_box_ctrl` (33,700 cells, 5,559 flip-flops) | 4,424 | +1,181.8 |
| `jrt_leaf_pick` (41,244 cells, 5,954 flip-flops) | 6,024 with 2 macros | +204.1 |
| `jrt_leaf_ctrl` (55,860 cells, 9,017 flip-flops) | 8,593 with 4 macros | +441.3 |
| `jrt_stack` (before the share check) | 24,540 with 24 macros | -287.6 |
| `jrt_spill` (loans and weighted write turn, 96,433 cells, 11,221 flip-flops) | 13,887 with 8 macros | +63.5 |
| `jrt_mshr` (staged drop and early close read) | 2,591 | +665.2 |
| `jrt_node_cache` (tag ways on macros, 144,161 cells, 15,519 flip-flops, 37 min) | 39,890 with 84 macros | +318.3 |
| `jrt_axi_master` (bus count at the address handshake, payload registers reset) | 6,194 | +636.5 |
| `jrt_regs` | 6,791 | +936.7 |
| `jrt_finish_ctrl` (seven end entries) | 3,377 | +1,170.4 |
| `jrt_resume_ctrl` | 3,475 | +781.9 |
| `jrt_inst_ctrl` | 1,229 | +1,465.2 |
| `jrt_result` (commit be7cd23, with the record register) | 13,962 with 16 macros | +1,057.0 |
| `jrt_ray_buffer` (field groups, 475,908 cells, 19 min 37 s) | 73,655 with 42 macros | +1,151.8 |

The node cache built alone has its 16 tag macros beside the 64 data macros
and the 4 miss-wait line macros. In the whole design of commit 986bbd7 its
parts took 49,900 um^2 (18,500 for `u_cache` with its macros and 15,700 for
each port), with +1,314.3 ps. Built alone it takes 39,890 um^2, but with the
speed script and the unit's port budgets, so not all of the difference is
the tags. Its worst setup path runs from the input port `s_rd_room` to the
MSHR's read address. Between flip-flops the worst slack is
+1,259.8 ps, and from a tag macro to the P2 match register it is +2,572.0
ps.

The box and leaf issue builds time the age compares in front of their picks.
In `jrt_box_ctrl` the worst path to a flip-flop runs from `s_oldest_age`
through the turn between the scheduler and the reissue queue (+1,181.8 ps),
and the same compare reaches the output `s_pick_ready` with +162.8 ps. In
`jrt_leaf_pick` it runs from `s_inst_room` through the held-record scheduler
(+204.1 ps). Inside `jrt_leaf_ctrl` that input comes from a register, and
the worst path to a flip-flop is the held-record scheduler's deficit update
from `s_weight` (+441.3 ps). Both leaf builds miss the port budget from an
input to an output (see the known issues). Yosys stops on a failed assertion
in `memory_share` when it flattens either leaf build before its coarse
passes, so these two builds run the coarse passes module by module and are
flattened afterwards, as the whole design is (`syn/config.mk`).

`jrt_spill` took two changes to meet setup to its flip-flops. With loans and
the weighted write turn it first missed by 47.4 ps (94,959 cells and 13,784
um^2). The context state input decided the turn, and the turn then compared
every staged block's context with it ahead of the staging macros' read
address. The unit now finds the next block of every context from registers
and lets the turn select one. That build missed by 161.5 ps into the total
of lent blocks, through a stopped context's drop, and by 82.9 ps into the
stored block address, through the slot's context and spill base. The total
now moves by the cycle's loan and repayments, and each block keeps its spill
base and block number, so the address is added when the block is offered.
The figure in the table is of commit 1f6fb21. The changes are meant to
leave every pick, count and address as it was. `make test-stack`,
`test-stack-write-order`, `test-top-random`, `test-top-stack`,
`test-top-stack-brief`, `test-top-capreset` and `test-top-deepshare` pass
on that commit, `make xreset` passes its 426 and 444 checks, and
`test-top-deepshare` gives the same check counts and waits as on the commit
before it. The unit's one remaining miss is on an output (see the known
issues).

The ray buffer alone took 17 min 39 s in Yosys with a peak of 1.5 GB. Its
eleven control field groups are kept as modules in that build, and the
next offset (12,974 um^2, four write lanes) and BLAS base (10,658 um^2)
groups are the largest. Its control groups are written through generic
lanes there, while in the whole design the admission lane's constant
fields are trimmed. `jrt_box_pipe` is slow because of its size. It
holds 12 `jrt_fp_mul`, 24 eight-row bound multipliers (`jrt_box_mul`) and 36
`jrt_fp_add`. The bound multipliers replaced 24 full `jrt_fp_mul` in the
slabs, bit for bit, but saved only 667 um^2 (19,734 before), because
synthesis had already dropped the zero rows of the old bound operand. Each
of the 24 still normalizes its step on its own, although the four children
share one step per axis and side.

The whole design is about two million cells, and the layout flow needs
about 18 GB for 60,000 ASAP7 cells, so it is placed and routed unit by unit.
`make pnr UNIT=<build>` takes one build through the stock OpenROAD flow with
the same `syn/config.mk` and `syn/constraint.sdc` as `make synth`: one clock
at 3.0 ns, 40% of the cycle outside every port, and minimum delays of 20 ps
on the inputs and -20 ps on the outputs, so hold is checked at the ports as
well. After the flow, `syn/corners.tcl` times the routed design at the slow
(WC) and fast (BC) corners with the parasitics of the final extraction, and
`scripts/pnr_report.py` prints cells, area, utilization, setup and hold
slack and TNS at both corners, the router's DRC count, antenna violations,
run time and peak memory. It fails on a missing report or a line it cannot
read, and on any DRC or antenna violation or negative slack. `make
pnr-report UNIT=<build>` prints the figures of a finished layout again. The
flow runs on three cores (`PNR_CORES`).

Layouts so far, each run on two or three cores of a machine shared with
other runs:

| Unit | Cells | Area (um^2) | Utilization | WC setup / hold (ps) | BC setup / hold (ps) | TNS | DRC | Antenna | Time | Peak memory | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `jrt_div_pool` | 24,896 | 3,346 | 42.0% | +80.7 / +62.9 | +204.9 / +17.1 | 0 at both corners | 0 | 0 | 3 h 40 min | 7.6 GB | `make pnr UNIT=jrt_div_pool` |
| `jrt_mshr` | 21,034 | 2,698 | 42.4% | +176.4 / +72.1 | +405.4 / +31.0 | 0 at both corners | 0 | 0 | 2 h 14 min | 6.9 GB | `make pnr UNIT=jrt_mshr` |
| `jrt_box_ctrl` (commit be7cd23) | 38,280 | 4,860 | 44.0% | +9.4 / 0.0 | +292.4 / 0.0 | 0 at both corners | 0 | 0 | 2 h 27 min | 11.3 GB | `make pnr UNIT=jrt_box_ctrl` |

The box control unit meets every target on its first run. Its worst setup
path at WC runs from the input `s_oldest_age` to the output
`s_pick_ready` through the unit, within the two port budgets, and its
worst flip-flop setup slack is +624.5 ps at WC and +1,254.7 ps at BC. The
hold slack of 0.0 ps at both corners is on the node word, which passes
from `s_look_data` to `m_pipe_node` as a plain wire with no cell on the
path.

Its worst flip-flop setup slack at WC is the same +80.7 ps, and at BC it is
+1,043.5 ps.
The MSHR's first run (commit dcab89a, 21,574 cells) routed clean but missed
setup at WC by 16.8 ps on the path from the input `s_probe_line` to the
output `m_probe_id`. That path compares a line with every MSHR and got only
the 600 ps that the two port budgets of 40% leave. The probe answer is now
registered inside the MSHR and read by the miss-wait walker in the same
cycle as before (commit 9625127), so the compare has the cycle from the
input budget to a flip-flop. The second run (commit 9625127) meets every
target. Its worst setup slack between flip-flops is +190.0 ps at WC and
+1,020.3 ps at BC.

The AXI master and the result unit have no routed layout. In their first
runs (commit dcab89a) the clock tree step's timing repair held at -325.9 ps
into the data pins of the AXI master's first-beat macros and at -365.0 ps
into those of the result unit's record macros, both straight from input
ports, for over 1,900 and 6,000 repair iterations. Both units now register
the data ahead of the macro write (commits c87a84f and b9b1aed). The second
run of the AXI master (commit c87a84f) no longer shows that path, but it
missed setup by 194.5 ps on the port-to-port path to `s_wr_ready` (the
52.0 ps miss of `make synth UNIT=jrt_axi_master` after placement), found
5,822 endpoints with hold violations (-395.5 ps at worst, inputs straight
into the first-beat macros' read address and into flip-flops), and stopped
in the clock tree step after 8,692 hold buffers with `RSZ-0060 Max buffer
count reached` and -196.3 ps left. We think the hold misses come from the
constraint rather than the unit. The 20 ps minimum input delay is taken from
the ideal clock at the port, while the unit's own flip-flops and macros see
the clock after five levels of clock buffers, and the divider pool has
fewer inputs that reach a flip-flop directly. The second run of the result
unit (commit c0deac2) no longer shows the macro path either. Its clock tree
step left setup at -57.8 ps on the port-to-port path to `s_com_ready`, and
its hold repair was still at -338.8 ps after 1,500 iterations, on inputs
that reach flip-flops directly, and it was still there (-339.7 ps, TNS
-717,554 ps) after the same 1,500 iterations when the run was resumed from
its placement and stopped. Both units have had their two runs and are
listed as misses in the known issues.

The port delays of `syn/constraint.sdc` are taken from the ideal clock at
the port. A partner on the same clock tree launches and captures about one
insertion delay later (102 to 235 ps in the MSHR layouts), so the hold
checks at inputs are stricter than such a partner needs, and the setup
checks from inputs are looser by the same amount, with the output side the
other way round. The MSHR's worst setup slack between flip-flops, +190.0 ps
at WC, is about what an input path would lose. A virtual clock with the
tree's insertion delay would model both sides, and it has not been tried.

Units without a layout:

| Build | Cells | Reason |
|---|---|---|
| `jrt_axi_master` | not counted | two runs missed (see above) |
| `jrt_result` | not counted | two runs missed (see above) |
| `jrt_leaf_pick` | 41,244 | not run, each run takes two to four hours here |
| `jrt_leaf_ctrl` | 55,860 | not run, as above |
| `jrt_fp_add`, `jrt_fp_mul`, `jrt_box_mul`, `jrt_setup`, `jrt_inst_xform`, `jrt_tri_pipe`, `jrt_hit_commit`, `jrt_intake`, `jrt_deep_lists`, `jrt_sched`, `jrt_regs`, `jrt_finish_ctrl`, `jrt_resume_ctrl`, `jrt_inst_ctrl` | not counted (each under 15,000 um^2 in `make synth`) | not run, as above |
| `jrt_spill` | 96,433 | over the about 60,000 cells the flow can place in 24 GB |
| `jrt_node_cache` | 144,161 | as above |
| `jrt_box_pipe` | 148,090 | as above |
| `jrt_ray_buffer` | 475,908 | as above |
| `jrt_stack`, `jrt_top` | over 96,433 (they hold `jrt_spill`) | as above |


`make gate-div` simulates the routed netlist of the divider pool in Icarus
with the PDK's cell models on the vectors of `make test-div` (every directed
case and 2% of the random mix, 8,490 divides). On the routed netlist of
`make pnr UNIT=jrt_div_pool` all 8,503 checks passed in 9,038 cycles (11
min in Icarus), as they did on the netlist after clock tree synthesis. Every quotient
matched softfloatpy with the RTL's latency of 8 cycles, all six engines were
busy through the 1,200-cycle saturation window, each requester got half of
the divides, and the ports closed and reopened as specified around a reset
in mid-traffic.

Top-level targets of the requirements, measured through the ports against
the reference model on saturated cores. Each is a make target outside CI, and
`doc/arch/measure.rst` explains each figure. The measurements were run
again on commit be7cd23, the head of this release, whose RTL and
measurement code are those of commit f897705. Since commit 1730c71 the MSHR
registers its probe answer, a staging loan is paid back only when a block
leaves the pool, and the ray buffer keeps an empty flag beside HIT. Every
figure came out as in its last run on commit f897705 or 1730c71, except the
sixteen-context fairness case on seed 434, which now passes.

| Target | Figure | Required | Result | Make target | Commit |
|---|---|---|---|---|---|
| Throughput, coherent primary rays, 4,096-triangle closed mesh, warm cache | 0.876 box-node tests per cycle, divider utilization 0.79, miss rate 0.0034 | at least 0.8 | pass | `make measure-throughput` | be7cd23 |
| Throughput on the 4,096-triangle grid (not judged) | 0.886 box-node tests per cycle, 5.91 divides per ray | none | | `make measure-throughput` | be7cd23 |
| Fair sharing, 10,000-cycle windows, layered chain scenes of about 23 box steps per ray, box pipe at 1.000 issues per cycle | largest deviation 0.06% of the share with weights 1, 2, 3, 6, 0.00% with 1, 15 and 0.32% with 15, 15, 15, 1 | within 5% | pass | `make measure-fairness` | be7cd23 |
| Fair sharing, sixteen contexts at weights 1 to 15 and 15, same scenes, fixed seed 34 | largest deviation 2.81% of the share, every context with a ray in the block in every measured cycle | within 5% | pass | `make measure-fairness` | be7cd23 |
| Fair sharing, sixteen contexts, seed 134 | 5.55%, the weight-2 context at 0.0140 against 0.0148 in window 2 | within 5% | miss | `make measure-fairness CASE=4 SEED=131` | be7cd23 |
| Fair sharing, sixteen contexts, seed 234 | 2.83% | within 5% | pass | `make measure-fairness CASE=4 SEED=231` | be7cd23 |
| Fair sharing, sixteen contexts, seed 334 | 5.54%, the weight-1 context at 0.0070 against 0.0074 in window 5 | within 5% | miss | `make measure-fairness CASE=4 SEED=331` | be7cd23 |
| Fair sharing, sixteen contexts, seed 434 | 2.56%, the weight-1 context without a ray in the block for 18 measured cycles (5.51% and 88 cycles on commit 1730c71) | within 5% | pass | `make measure-fairness CASE=4 SEED=431` | be7cd23 |
| Isolation, victim on disjoint ways against three aggressors | 96.3% to 99.2% of its solo rate in every case inside its weighted share, 100.1% against aggressors that miss on 54% of lookups | at least 90% | pass | `make measure-isolation` | be7cd23 |
| Bounded wait, weights 15, 15, 15 and 1 | largest waits 126, 241 and 24 cycles (setup, box, leaf), reissue paths 3 and 3, held records, deep and object-space 0, commit's divide list 877 | 511 cycles | miss (commit's divide list) | `make measure-wait` | be7cd23 |
| Bounded wait, fifteen contexts at weights 1 to 15 | largest waits 57, 56 and 17 cycles (setup, box, leaf), reissue paths 3 and 2, held records, deep and object-space 0, commit 2, no escalation | 511 cycles | pass | `make measure-wait` | be7cd23 |
| Bounded wait, sixteen contexts at weights 1 to 15 and 15 | largest waits 60, 25 and 16 cycles (setup, box, leaf), reissue paths 4 and 3, held records, deep and object-space 0, commit 2, no escalation | 511 cycles | pass | `make measure-wait` | be7cd23 |
| Bounded wait, every hit parked, weights 1, 2, 3 and 6 | largest waits 70, 119 and 281 cycles (setup, box, leaf), resumed rays 281, reissue paths 3 and 3, commit's divide list 9 (finish and any-hit), 5 jobs on the list, 0.864 leaf issues per cycle with resumes | 511 cycles | pass | `make measure-parked` | be7cd23 |
| Bounded wait, every hit parked (short run in CI) | largest waits 70, 119 and 281 cycles (setup, box, leaf), resumed rays 281, commit's divide list 9 (finish and any-hit), 5 jobs on the list, 0.865 leaf issues per cycle with resumes | 511 cycles | pass | `make test-top-parked` | be7cd23 |
| Bounded wait, every ray enters two instances, weights 1 and 15 | largest waits 264, 16 and 299 cycles (setup, box, leaf), held records 299, object-space queue 14, reissue paths 4 and 9, commit 13 | 511 cycles | pass | `make measure-instances` | be7cd23 |
| Bounded wait, every ray enters two instances (short run in CI) | largest waits 264, 11 and 299 cycles (setup, box, leaf), held records 299, object-space queue 12 | 511 cycles | pass | `make test-top-instances` | be7cd23 |

## Known issues

Each line names the missing piece, failing test or missed target and the
reason.

- `.ci/run` takes about 93 minutes on two cores (5,599 s for commit
  3a2e4af, with other runs on the machine's other cores), against the half
  hour that CI aims at. The whole mutant table takes 57 minutes of it and
  `make coverage` about 25. The table runs in full because every row must
  be decided in CI.

- With sixteen contexts (weights 1 to 15 and 15), the weight-1 context's
  second box ray and its setup ray wait past their escalation ages at their
  share (270 and 810 cycles), so escalation fires in normal operation at the
  reset value of 256. The scheduler unit test shows it (2,441 escalations
  and a worst window of 3.95% in the ramp set, `make test-sched`). The leaf
  escalation age is 280 at reset, which covers the 270 cycles of the second
  leaf ray.
- A leaf ray answered with RETRY goes back in front of its context's leaf
  list with its age. For a ray picked from that list the order stays the
  ready order, but a reissued chained ray or a held instance record can be
  younger than the head it passes, and that head's age is then hidden from
  leaf escalation until the returned ray issues at its context's next turn.
  `leaf_retry_keeps_age` of the wait checker (`+stated_bounds`) checks the
  age of every ray issued after a RETRY, not the order behind it.
- The held record lists of `jrt_leaf_pick` keep a link array of 256 entries
  of slot and ready cycle (4,864 flip-flops), over the 4,096 bits that may
  stay in flops. It has one write and one read per cycle, but it is the link
  array of `jrt_ready_lists`, which is read without a clock at the slot that
  the dequeue of the same cycle makes head. On a macro the read address must
  come a cycle earlier, which puts the scheduler's pick in front of the
  macro's address pins, and a link written in that cycle must be bypassed,
  so it stays in flops for now. The leaf issue order puts an age compare and
  a three-way select in front of the leaf scheduler's pick ready, and the
  reissue queue's head comes from its macro's read data. These paths have
  unit figures only (`make synth UNIT=jrt_leaf_pick` and
  `UNIT=jrt_leaf_ctrl`).
- With fifteen saturated contexts (weights 1 to 15, an AXI cap of 2 and one
  shared cache way each) every context gets about the same box share
  whatever its weight, and rays take 6.6 to 9.1 box issues per finished ray
  against the model's 4.6 to 5.4 (`make measure-wait`, commit be7cd23).
  These contexts spend most of their time waiting on misses, so the box
  scheduler rarely sees them all ready. `make measure-fairness` measures
  two and four contexts, whose rays rarely wait on memory.
- The weighted slot limit used for a clamped minimum can follow weight
  changes up to 130 cycles late.
- The staging pool's shares use the programmed weights of the RUNNING and
  DRAINING contexts. After a weight is raised or a context is enabled,
  another context can hold more than its new share until its staged blocks
  leave, and a context at its AXI cap keeps them, so the new share is not
  available at once. Loans of the pool's idle blocks follow the number of
  running contexts in the same way, so a context that is enabled can find
  up to `16 - n` of the old loans still out.
- Loans of idle staging blocks go to whichever context at its limit asks
  first, with no share among the borrowers, so one context whose staged
  blocks sit behind its cap can hold every loan while another context's
  staged blocks wait too. The loan check and the weighted write turn are
  new since the last whole-design synthesis and have no timing figure.
- Commit's divide list misses the 511-cycle bound by capacity. Any ray in
  flight past setup may join it, and it drains one job per 6 cycles while
  setup is busy and one per 3 cycles while setup is idle, so its row of the
  wait budget (1,344 cycles plus pauses) closes only with at most 84 jobs
  ahead, while 224 slots allow 223. `make test-commit-bounds`, where 200 to
  250 rays park at once with no admission in front, fails with 242 jobs and
  1,120 cycles and is listed in `dv/known_failing.txt`. With every hit
  parked the list once reached 202 jobs, but that was not capacity (see
  `make test-top-parked` below). Stopping
  admission from 24 jobs on the list until it fell below 8 was tried. It cut
  the finishing wait of `make measure-wait` with weights 15, 15, 15 and 1
  from 591 to 149 cycles and that of `make test-top-parked` from 402 to 380,
  but it held admission in 126,312 of 128,952 cycles of `make
  measure-throughput`, where the list still reached 198 jobs, and the box
  rate fell to 0.732 box-node tests per cycle against 0.8, so it is not in
  the RTL. On commit be7cd23, as on f897705, `make measure-throughput`
  prints up to 201 jobs on the list and a finishing wait of 1,820 cycles on
  the sphere and 1,458 on the grid, where the list reaches 193 jobs (1,736
  and 1,479 with 205 jobs on commit 1730c71), which that target does not
  judge. Its finishes have hits, so they still read HIT between leaf issue's reads, and
  the divider is busy in 79% of the cycles on the sphere. A result port
  that stops taking results keeps entries busy and stops the list for every
  context.
- A resumed ray waits in the resume queue before it joins its leaf list with
  the age it has from the match, and the queue hands on one resume at least
  every other cycle. The leaf rows of the wait budget hold for a resume while
  at most 140 resumes are queued. With more, its wait in the queue past the
  leaf escalation age adds to the row, up to 446 cycles with 224 resumes
  queued, so the 511-cycle bound is not shown for that case (see the wait
  budget in `doc/interface.rst`). Commit's CAND write enable and its job's
  CAND read now come straight from the last stage of the ratio compares,
  which has not been synthesized.
- A context's miss-wait list is served from its head. A head waiting for a
  way holds back the rays behind it, and only the head is compared with the
  MSHRs for a line that went pending. Across contexts, waiters are woken in
  rotation rather than strictly oldest first, because waiting rays carry no
  age stamp.
- ESCALATIONS takes a box or leaf escalation two cycles after the pick, once
  the ray's context has been read from its control state, while the register
  table counts it in the cycle of the pick. A read whose access phase falls in
  those two cycles returns the count without it. The box and leaf reissue
  queues keep no context, so counting at the pick would need one stored with
  every entry. The tests compare ESCALATIONS only once a run has settled.
- MSHRS_HELD is checked at the top level only against the cap and against
  zero when idle, because MSHR allocation is not visible at the ports.
- A reissued chained ray that is deep and finds no staging block, or whose
  context already has a deep ray waiting, looks up once more before it joins
  its deep list, because its lookup settles its MSHR.
- The top-level admission test does not check the setup list limit or the
  pacing credit at their boundaries, because neither count is visible at a
  port or register, and no port-visible check of either exists.
  `top-errors` accepts RETRY for a context from its AXI error response until
  a STATE read returns ERROR, because the specification gives no bound on how
  soon a context enters ERROR.
- `make xreset` checks every ready, valid and `irq` of the block from
  unknown values only from the first reset edge on, and only for the reset
  that starts the simulation. The top-level testbench checks them from the
  first cycle of every global reset, the power-up one included, but on the
  random two-state values of Verilator.
- `make test-top-instances` stopped on `hold_row_418` before the box path
  changes (a held instance record waited 430 cycles against 418, seed 38,
  slot 102, cycle 1,512). On commit be7cd23, as on 1730c71 and 8a948b1, it
  passes with held records at 299 cycles, as does `make measure-instances`.
- On the layered scenes of `make measure-fairness`, where the box pipe issues
  in every cycle, box escalation fires in normal operation with sixteen
  contexts at weights 1 to 15 and 15. On commit be7cd23, as on 1730c71 and
  8a948b1, ESCALATIONS counts 592 to 4,461 per context over the 80,000
  measured cycles, 37,839 in all against about 80,000 box issues, while the
  setup and leaf waits stay below 61 cycles and the box lists wait up to 252
  cycles against the box escalation age of 240. Each weight-15 context holds
  about 25 slots, and a list of that length drains at its share of 15/135 in
  about 225 cycles. The scheduler keeps its pointer on a context until the
  context's credit runs out, so a weight-15 context takes its 15 issues in a
  row and then waits about 120 cycles, and the heads that land behind such a
  gap pass 240. The shares still stay within 2.81%, and no wait passes
  511 cycles. With four contexts the same scenes give 0 to 195 escalations
  in the whole run.
- The sixteen-context case of `make measure-fairness` passes on its fixed
  seed (34, 2.81%) and on seeds 234 and 434 (2.83% and 2.56%), but misses
  the 5% target by one window of a low-weight context on seeds 134 and 334
  (5.55% and 5.54%, `SEED=131` and `331` with `CASE=4`, commit be7cd23, the
  same figures as on commits 1730c71, 8a948b1 and 72597e5). On seed 134 the
  weight-2 context (context 1) gets 0.0140 of the box issues in window 2
  against 0.0148, and had a ray in the block in every measured cycle. On
  seed 334 the weight-1 context (context 0) gets 0.0070 in window 5 against
  0.0074, and had no ray in the block for 75 measured cycles. Seed 434
  missed the same way on those commits (5.51%, 88 cycles without a ray in
  the block), and on commit be7cd23 its weight-1 context is without a ray in
  the block for 18 cycles only. A window holds only about 74 issues of the
  weight-1 context, so 5% is four issues.
  The cause lies in the debt of these two contexts. They hold two and four
  slots, so at their share a ray waits about two rounds of 135 issues, and
  their heads reach the box escalation age before their turn comes. Every
  pick of context 0 in the measured windows is escalated, on seeds 134 and
  334 alike. Each escalation is charged, and in the first 6,000 cycles,
  while the block fills, both contexts are escalated far ahead of their
  credit. By cycle 6,000 context 0 owes 30 issues on seed 134 and 27 on
  seed 334, and context 1 owes 31 on seed 134. A context that owes more
  than its weight gets no round-robin pick, so its count in a window is its
  number of escalations, and the scheduler cannot make up a window in which
  the context pays back debt or waits for a new ray. On seed 134 context 1
  enters window 2 owing 10 issues and leaves it owing 2, so 8 of its 148
  issues went to the debt. On seed 334 context 0 pays back 4 issues in
  window 5 (from 29 to 25) and its box list was empty for 115 cycles of it.
  Contexts 7 to 10 are above their share in that window.
  These figures come from a trace of the box scheduler's picks and deficits
  in a copy of commit be7cd23, where `make measure-fairness CASE=4` gives
  the same shares as above.
  Three scheduler changes were measured and none is in the RTL. Moving the
  pointer on after every pick spreads each context's issues over the round
  and cuts the box escalations of the whole run on seed 134 from 49,709 to
  3,993, and after the first 12,000 cycles only contexts 0 and 1 escalate.
  The case still misses (6.20% on seed 134, 5.54% on seed 334), because
  those two contexts still enter the measured windows in debt. With the
  box escalation age also raised to 246, the most that keeps the deep rows
  of the wait budget at 511, contexts 0 and 1 still escalate and the case
  misses by more (5.40% on seed 134, 10.83% on seed 334). Limiting the
  debt to the context's weight together with the pointer change, at the
  age of 240, meets the target on all five seeds (1.98% to 4.16%), but
  `make test-sched` then fails its pair charged, quad charged and
  escalation charged cases, because charges and escalations beyond one
  weight of debt are no longer recorded.
- `make measure-wait` misses the 511-cycle bound with weights 15, 15, 15 and
  1 on commit be7cd23, because commit's divide list holds a finishing ray for
  up to 877 cycles (`commit-list: finish max` of `jrt_hit_commit_chk`, with
  up to 147 jobs on the list). Commits 1730c71 and 8a948b1 gave the same
  figures, and the run on commit 72597e5 gave 591. Every scheduler path
  stays within the bound in that run (setup 126, box 241, leaf 24, both
  reissue paths 3, held records, deep and object-space 0). The same case
  run with `+stated_bounds` fails only `commit_list_row_511`,
  in 9,656 takes of the list, the longest being slot 206 at 877 cycles. The
  specification's commit row allows 1,344 cycles plus pauses (2,016 before
  the row took the divider's rate of one divide per cycle), which is itself
  past the bound (see the divide list above). The measurements judge every
  path, commit's divide list included, against 511 cycles.
- `make test-top-parked` and `make measure-parked` pass on commits f897705
  and be7cd23, with commit's divide list at 5 jobs and 9 cycles, and the
  full case run with `+stated_bounds` fails no assertion. They failed from
  commit 3fe4d44 on (530 and 532 cycles), and the short run (seed 37) waited 874
  cycles with 193 jobs from commit 1730c71 on, against 402 cycles before.
  The divider was not the limit. Every finish there is a miss, but a finish
  still read HIT on the finish lane, which leaf issue's own HIT reads hold
  off. Leaf issue reads HIT for every item of the triangle pipe, and each of
  the two commits put more items into it (retries back in front of their
  lists, then resumes riding the pipe), so the finish at the start stage
  found a free read cycle less and less often and held every job behind it
  on the list while the divider stood idle. The ray buffer now keeps an
  empty flag beside HIT, and a finish of a ray without a hit becomes a MISS
  without the read. Every scheduler path stays within 281 cycles, and a
  resumed ray waits up to 281 cycles.
- `make test-top-sweep` was run on the RTL of commit be7cd23 on seeds 101
  to 111 in full, one run at a time up to seed 109 and two at a time after
  it. Seeds 112 to 130 were not run. A seed has 34 runs, the long forms of
  the 29 top-level tests and of `share`, `saturated`, `isolation-smoke`,
  `parked` and `instances`, all with `+stated_bounds`. Of the 374 runs,
  323 pass and 51 fail. Every failure is a bound checker's assertion
  on the RTL. No run disagreed with the reference model, stopped on the
  watchdog or timed out, and no bench fault was found, so the testbench is
  unchanged. `backpressure` passed on every seed, with the rays of
  contexts 0, 1 and 3 done by cycle 28,845 to 78,778 of the 400,000-cycle
  stall.

  | Failing check | Class | Failed runs | First case |
  |---|---|---|---|
  | `commit_list_row_511` | RTL, commit's divide list (the capacity miss above) | `stack` and `stack-brief` (the same long run) on every seed, `errors` on 104, 109 and 110, `drain` on 109 | `stack` seed 101, slot 89 taken from the list after 513 cycles against 511, at cycle 5,101 of the bench |
  | `deep_row_pause_26` | RTL, one deep wait holds at most 26 staging pause cycles | `capzero` on every seed, `deepreset` on 102 to 105 and 109 to 111, `stack` and `stack-brief` on 102, 103, 104, 106, 109, 110 and 111 | `deepreset` seed 102, slot 59 with 28 pause cycles at cycle 1,569 and 184 at most, `make test-top-deep-pause` |
  | `box_wait_bound` and the wait checker's final count | RTL, a ready ray issues within 511 cycles | `capzero` on 101, 102, 108, 110 and 111, `deepreset` on 111 | `capzero` seed 101, box slot 8 (a deep ray) waited 516 cycles at cycle 26,311 and 537 at cycle 26,346 |
  | `instance_step_pause_22` | RTL, the instance step pauses at most 22 cycles | `counters` on 101, 102, 103, 106, 107, 109 and 111 | `counters` seed 101, 23 cycles at cycle 35,092 |

  A case is rerun by narrowing the sweep to it, for example `make
  test-top-sweep SWEEP_SEEDS=101 SWEEP_TESTS=stack`. The cycles are those
  that the wait checker prints. `commit_list_row_511` prints no cycle, so
  its cycles come from a rerun of the same runs on a copy of the bench that
  advances the simulation time once per cycle, a count that runs 10 cycles
  ahead of the wait checker's. There the first take past 511 cycles falls
  at cycle 5,101 of `stack` on seed 101 and at cycle 10,212 of `errors` on
  seed 104 (slot 27, 520 cycles).

  The long stack run keeps a finish or an any-hit record on commit's
  divide list for 527 to 614 cycles with 160 to 182 jobs at most, on every
  seed. In `errors` the list reaches 699 cycles with 107 jobs on seed 104
  and 1,203 cycles with 185 jobs on seed 110, and in `drain` on seed 109
  552 cycles with 97 jobs. In `capzero` the deep-row pauses reach 209
  cycles, and on five seeds they hold a deep ray past 511 cycles (537,
  519, 528, 538 and 586 cycles). `deepreset` on seed 111 does the same
  with 256 pause cycles, and box slots 45, 47, 57 and 59 wait 520 to 572
  cycles between cycles 3,876 and 3,934. These are the only runs in which
  the wait checker counted a ready ray over the bound. In both tests the
  context's staged writes leave slowly or not at all (a cap of zero, or
  writes of 300 to 400 cycles), and the specification counts its deep head
  as ready while any of its blocks is only reserved. The largest wait
  in a passing run is 380 cycles, a held instance record in
  `instances` on seed 101, against the 418 cycles of `hold_row_418`.

  Against the sweep of commit 633ec08 (seeds 101 to 109 and eight tests of
  seed 110, 283 of 306 runs passing on seeds 101 to 109), four failures
  are new. The long stack run now fails `commit_list_row_511` on every
  seed and `deep_row_pause_26` on seven of eleven, `drain` fails
  `commit_list_row_511` on seed 109, `counters` fails
  `instance_step_pause_22` by one cycle on seven seeds, as the full-length
  counters test does on its own seed (see below), and `capzero` and
  `deepreset` now hold a ready ray past 511 cycles on five seeds and one.
  The `staging_pause_26` failures of the stack run on seeds 104 and 106 are gone, with a staging pause of at
  most 24 cycles on every seed, and `admission` on seed 108 passes with the
  bench's memory fix. `make test-top-deep-pause` still fails as listed in
  `dv/known_failing.txt`, first at slot 59 with 28 pause cycles at cycle
  1,569. The sweep is outside CI, and its failing runs were not added to
  CI or to `dv/known_failing.txt`.

  The deep-row pauses come from the way a context that waits on memory gets
  its blocks. In `make test-top-deep-pause` context 0 holds 36 staged
  blocks against a limit of 25, with all 13 loans out. Each accepted write
  frees one block, the head of context 0's deep list reserves it, and that
  ray holds it for about 20 cycles until its writeback spills into it. For
  those cycles the context holds a block that is only reserved, so each of
  its other deep rays counts them, as wait and, once it has waited
  `ESC_AGE_BOX`, as staging pause. A deep ray with two older deep rays of
  its context ahead of it counts two such windows, and the 26 cycles hold
  only while at most one is ahead. Because the window runs from the pick
  to the writeback and a freed block serves one ray, we found no RTL change
  that keeps it within 26 cycles. In the long runs of `deepreset` and
  `capzero` on seed 102, 645 of the 661 and 2,396 of the 2,407 cycles in
  which context 0 could not reserve while one of its blocks was only
  reserved came while its staged blocks alone filled its share (counted by
  a monitor bound to the model for this measurement, which is not in the
  repository). The architecture counts a deep ray as waiting on memory
  while every block of its context's share holds a staged spill, which is
  the case here, because the reserved block is a loan. The wait checker and
  `doc/interface.rst` exempt the wait only while every block the context
  holds is staged. The specification has to settle which rule covers a
  reserved loan before this test can pass, so the check is unchanged.

  A smaller fault of the loan check in `jrt_spill` causes the first
  failure on seed 102. The check compares the registered loan total, which
  does not yet hold a loan taken in the same cycle, so `m_deep_ok` can
  grant a block for one cycle and take it back in the next. A deep ray
  picked in that cycle fails to reserve, looks up and retries into the
  front of its deep list, and younger rays that reach the head meanwhile
  take the next blocks. Slot 59 was picked at cycle 1,517 without a block,
  and slots 56 and 8, both younger, reserved ahead of it. Counting the
  loan of the current cycle in the check removes those failed picks. The
  first failure then moves to slot 17 with 32 cycles at cycle 1,635, which
  counts 14 cycles of the window of slot 15 and 18 of that of slot 16, both
  older. This change is not in the RTL. The test still fails with it, and
  although `make test-top-stack`, `test-top-stack-deepwait`,
  `test-top-staging-pause`, `test-top-random`, `test-top`,
  `top-short-random` and `test-stack` pass with it, the largest deep wait
  of `make test-top-stack` rises from 238 to 390 cycles and its largest
  deep-row pause (not asserted there) from 0 to 112, and those of `make
  test-top-stack-deepwait` from 339 to 362 and from 42 to 107 cycles.

  `make test-top-sweep SWEEP_SEEDS="102 103" SWEEP_TESTS="deepreset
  capzero"` on commit be7cd23 fails all four runs on `deep_row_pause_26`,
  with at most 184 and 197 pause cycles in `deepreset` (seeds 102 and 103)
  and 171 and 142 in `capzero`. `capzero` on seed 102 also fails
  `box_wait_bound`, where deep slot 4 waits 519 cycles at cycle 22,895.
  With the loan of the current cycle counted, the same runs give 214, 184,
  191 and 173 pause cycles and largest waits of 486, 454, 451 and 433
  cycles, so the 519-cycle wait is gone on that seed.
- The only cycles without a ready box ray that the ports can show are those
  in which a context has no ray in the block, so those are what `make
  measure-fairness` counts.
- The deep rows of the wait budget rest on loans of the staging pool's idle
  blocks. Without them, a context whose staged blocks wait behind its cap
  (context 0 in the stack tests, with the most deep rays at an equal
  weight) had one block left to reserve, so its deep rays issued one per
  reservation, about 24 counted cycles each, and once its writes were held
  to its weighted turn its deep list grew past the bound: `make
  test-top-stack-brief` waited up to 627 cycles on seed 106 and 533 on
  seed 108 with the weighted order alone, with staging pauses of 334 and
  179 cycles (seed 106 and the CI seed). With loans the deep waits are
  233 cycles on the CI seed and 221 to 297 on seeds 101 to 110, 234 in
  `make test-top-stack` and 204 in `make test-top-deepshare`. The staging
  pause of one deep wait (`deep_row_pause_26`, asserted under
  `+stated_bounds`) is bounded by argument only while loans remain. When
  every loan is out, a context can again have several of its older deep
  rays each wait for a block, and the 26 cycles then rest on the
  measurements (at most 17 cycles, `test-top-stack-brief` on seed 103).
  A reissued deep ray that may take a block ahead of its context's deep
  head moved the failures to other seeds and broke the 26-cycle staging
  pause, so a reissued deep ray may not.
- The landing-gap bound of the box rows (16 gaps within one box wait) is
  asserted by `box_gaps_16` in `jrt_wait_chk` but not enforced by box issue.
  A gap follows a stack fill that has waited four cycles for its banks, and
  nothing limits how often fills ask for one. The stack tests see at most 4.
  Box issue could refuse a gap that would be the 17th within the oldest box
  head's wait, but the landing would then wait for its banks with no bound,
  because pushes from box writeback never wait and may take the same bank in
  every cycle. The interface's 26 cycles for a returned block to reach the
  ring (`fill_landing_26`, and the 32 cycles that `jrt_stack_chk` asserts)
  would then fail in place of the gap bound, and the blocks behind it would
  wait too. Both bounds hold only with a limit on how often fills land,
  which the specification does not give, so the RTL is unchanged.
- `make test-top-counters-pause` failed `instance_step_pause_22` with 23
  cycles at cycle 9,459 on the RTL before resumed rays came through leaf
  issue, and passes on commit 58bce9f with 17 cycles. It is the counters
  test on seed 37, whose second round runs at escalation ages of 12. The 22
  cycles of the instance step pause count only the object-space setups ahead
  of a held record, but a world setup that has waited `ESC_AGE_SETUP` and is
  older than the object-space head goes first, so the instance queue stays
  full for longer. At the reset ages this needs world setups to escalate,
  which sixteen busy contexts or a long run of object-space setups can cause.
  On its own seed 25, `make test-top-counters` reached 18 cycles before
  resumed rays came through leaf issue, and on commit 1730c71 it fails the
  same way with 23 cycles at cycle 11,622, so the full-length counters test
  does not pass on this release. Its short form in `make test-top` and
  `make test-top-outstanding` pass.
- A retried chained ray joins the tail of its box or deep list with its own
  age, so that list is not strictly in ready order until it drains. Rays
  picked from a list and retried go back in front of it.
- `fill_landing_26` (a returned stack block in the ring within 26 cycles of
  its last read beat) passes in every top-level target, with at most 16
  cycles in `make test-top-deepshare`, since returned blocks land in the
  order they returned and back to back. A landing that needs its gap still takes 29 cycles
  from the last beat (the gap rises at cycle 7 and the empty pick's
  writeback comes at cycle 29), so the bound holds only from the landing's
  first cycle in that case, and `make test-stack` prints 30 cycles to the
  repop.
- The box rows of the wait budget leave 26 cycles for landing gaps, which
  have no stated bound, so only the 511-cycle total judges them. The 80 cycles of a staged write
  depend on the AXI slave. Counter wrap at 2^32 is reached by no test. The
  park sequence is checked only from each slot's first ANYHIT record,
  because its value after reset is not specified. The setup and
  object-space rows are judged (`setup_row_508`, `object_queue_row_243`), but
  no test comes near them (260 of 508 and 5 of 243 cycles).
- The protocol message model runs 3 admissions instead of 4 to stay within
  its five-minute limit, so no run has three live rays after a slot is
  reused. It takes 130 s of its 300 s limit with 2 threads at a load average
  near 11 and 286 s near 15 (`make model`), and a run beside a proof and a
  synthesis run was stopped at the limit, so a busy machine can make it fail
  on time. The pipeline model has no caps, contexts, sweep or AXI channel,
  and in it no waiter lacks a way or sees its line go pending.
- The slot owner checker (`jrt_top_chk`) follows slots and not the data
  they carry, and it does not check that a slot ever leaves a place (the
  wait checker and the testbench watchdog do). It checks the box and leaf
  reissue queues for membership only, because they keep no count. A slot
  that the box reissue queue takes by mistake and hands on in the next cycle
  fails `set_enter_exit` in the same cycle as `reissue_followed`, and
  `set_enter_exit` is reported first. `make checker-faults` shows
  `reissue_followed` stopping a run where the slot waits a cycle longer.
- The proofs of `make formal` hold only at their small sizes: slot ownership
  at 8 slots and 4 contexts, MSHR merging at 4 MSHRs, and the scheduler wait
  at 4 contexts, a reissue path and a held-record path, each a queue of two
  rays, with an escalation age of 4. The scheduler proof counts the wait in
  unstalled cycles, allows stalls of at most 31 cycles in a row, and keeps
  every context eligible, so a change of eligibility and the swap of a
  context's box and deep heads are left to simulation. Its side paths go
  through `jrt_sched_paths`, which orders the box pipe. The leaf issue order
  of `jrt_leaf_pick` and the setup order have no proof, and only their
  checkers and tests judge them.
- `head_wait_bounded` in `jrt_sched_chk` restarts every count when a head
  arrives already past `ESC_AGE`, because it sees only heads. Under
  saturation such heads are common, so at the top level it checks only the
  windows without them. The scheduler proof follows the rays behind each
  head and covers such arrivals.
- The equivalence proofs of the mutant table keep some restrictions. M18
  and M68 compare the stack's pop entry and the divide list's head only
  while their valid is high, and a second proof at the consumer
  (`jrt_pop_ctrl` with the ray buffer's offset and code fields, and
  `jrt_hit_commit`) shows that any value while the valid is low changes
  nothing. The M18 consumer proof repeats the ray buffer lane wiring of
  `jrt_top` by hand, and the first cycle of the one-cycle induction of M18
  is argued, not run. M125 holds the scheduler's `s_ready` low in the first
  cycle after reset, which is read from the RTL of its four instances and
  not proved. M92, M94, M95 and M129 are proved at the sizes the design
  builds, so a new size needs the proof again (`scripts/ram_sizes.py` stops
  when `jrt_ram_sp` gets one). M80 replaces the reissue queue's RAM by a
  model of the read and write behaviour of `jrt_ram_1r1w`, and M69 assumes
  the divide list's protocol (a joining slot is not on the list, two
  joining slots differ, at most 256 jobs) and checks one slot that the
  solver picks. The two M18 proofs take three to five minutes and the stack
  proof 2.5 GB, so the proofs run one at a time beside the mutant tests.
- Mutant M103 survives `top-short-resume` and is listed in
  `dv/mutants_known.txt`. It sets the reset value of the slot that
  `jrt_slot_queue` shows to all ones, and that slot is read while `m_valid`
  is low as a read address of the stack banks and the ray buffer. The data
  read then is unused as far as we traced it, but a proof at `jrt_top` did
  not finish, and no test can see the fault. M75 and M118 are waived, the two
  waivers the requirements allow (see `doc/verification.rst`).
- The simulation models of the PDK's RAM macros (`rtl/fakeram*.v`,
  `rtl/fakeregfile*.v`) carry the macro names, so the flow swaps in the
  liberty views, and they do not follow the `jrt_` prefix.
- The whole-design timing of `make synth` is before placement, and `make
  pnr` runs only unit by unit, because the whole design does not fit the
  layout flow's memory on our machines. Nets that cross kept unit ports stay
  unbuffered there (in the first run one AO21x1 drove `m_fill_set[0]` at
  2,074 ps), so placement with buffering will move these figures.
- Of the four units that must be laid out, the divider pool and the MSHR
  meet every layout target, and the AXI master and the result unit miss
  after two runs each. The AXI master's best figures are -194.5 ps setup on
  the port-to-port path to `s_wr_ready` and -196.3 ps hold when its clock
  tree step ran out of hold buffers, and the result unit's are -57.8 ps
  setup on the port-to-port path to `s_com_ready` and -339.7 ps hold in the
  clock tree step (see the layout section). Both hold misses are on inputs
  that reach flip-flops directly. The port delays of `syn/constraint.sdc`
  are taken from the ideal clock, which leaves out the clock tree's
  insertion delay that a partner would share, so hold at the inputs is
  checked more strictly, and setup from the inputs less strictly, than such
  a partner needs. The other units under about 60,000 cells have no layout,
  because each run takes two to four hours here.
- The wait-order change (schedulers, box and leaf issue order, held record
  lists, commit's divide list, admission and setup order, the back-to-back
  landing of stack fills) and the AXI_OUTSTANDING count at the address
  handshake came after the whole-design run of commit 95cd663 and have no
  whole-design figure.
- The node cache's data write enables still depend on the context state in
  the fill cycle (`s_ctx_state` through `resetting[fill_ctx]` to
  `fill_good`), because a fill is discarded by the state in the cycle it
  arrives. This path has +1,314.3 ps or more in the whole design.
- The spill unit's staging share check compares the registered counts
  against each step from -3 to +3 and picks one with this cycle's changes.
  It matches the old check only while no count wraps, which the 40-block
  pool ensures, and a Yosys equivalence run of the two was inconclusive, so
  only the tests check it.
- `make synth UNIT=jrt_axi_master` misses by 52.0 ps on the port-to-port
  path `s_ctx_staged` to `s_wr_ready` under the unit build's port budgets
  (1.2 ns on each side). In the whole design every path through the AXI
  master meets setup.
- `make synth UNIT=jrt_spill` misses by 16.0 ps from the offered block's
  register to the output `m_wr_addr` under the unit build's output budget,
  after the two changes described under Measured results. About 1.5 ns of
  that path is a chain of buffers that synthesis builds for the fanout of
  the block select before placement. Every path to a flip-flop meets setup,
  the tightest (+63.5 ps) from `s_ctx_state` into the total of lent blocks.
- `make synth UNIT=jrt_box_pipe` still takes 25 minutes on a loaded
  machine, from the size of the pipe rather than from one structure, and
  its 12 `jrt_fp_mul` of `jrt_box_axis` are full trees.
- Built alone, several units have a path from an input port to an output
  port that fails the port budget (40% of the cycle on each side): `jrt_sched`
  (-568.8 ps, `s_eligible` to `m_pick_ctx`), `jrt_stack` (-428.4 ps,
  `s_push_slot` to `s_pop_ready`), `jrt_resume_ctrl` (-289.9 ps, the abort
  pick to `m_abort_slot`), `jrt_deep_lists` (-114.4 ps, `s_box_age` to
  `m_pick_slot`), `jrt_leaf_pick` (-917.5 ps, `s_inst_room` to
  `m_issue_age`) and `jrt_leaf_ctrl` (-179.2 ps, `s_weight` to
  `s_pick_ready`). Each is a pick made in the same cycle, and registering it
  would change the port timing. In the whole design of commit 95cd663 every
  path of the first four units meets setup. The two leaf builds came later
  and have no whole-design figure. Their paths hold 1.5 ns of logic between
  two registers of leaf control and 0.8 ns ahead of the leaf scheduler's
  dequeue.
- `jrt_div_engine` has not been built alone since the six-cycle engine.
- Arrays over 4,096 bits that are read without a clock through several ports
  stay in flops, so the flow's memory limit is raised to 16,384 bits
  (`syn/config.mk`). These are the ray buffer's BLAS base (256 x 42), tag
  (256 x 32) and next offset (256 x 32) groups, each with two readers, its
  culling distance (256 x 32) and the result links (512 x 9). Macros for
  them need a copy per reader and every reader to present its slot a cycle
  earlier.
- In `jrt_spill`, `jrt_node_cache` and `jrt_ray_buffer` alone, and in the
  whole design, a macro's write address or data comes straight from an input
  port (in the node cache `s_fill_data` to the data macros), and with the
  20 ps minimum input delay it misses the macro's 50 ps hold time by 30 ps
  before placement (`make synth UNIT=jrt_result` showed the same before its
  records were registered ahead of the macros). The first layouts of the AXI
  master and the result unit also missed setup into such macros, by 325.9 ps
  and 365.0 ps, so `jrt_axi_master` and `jrt_result` now register the first
  beat and the record before the macro write, with a bypass for a read of
  the entry being written.
- An origin on a stored box face never gives an entry distance of exactly
  zero, because the box test widens each offset outward before scaling it.
  `cover_origin_on_box_face` therefore checks the origin against the
  decoded planes of the node at the pipe's input, and
  `cover_zero_entry_distance` is hit only by the origins case's rays that
  start just outside a face.
