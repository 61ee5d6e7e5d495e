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

It runs `make lint` (Verilator -Wall and slang on every filelist in `rtl/`),
`make test` (every unit and top-level test on fixed seeds), `make elab`
(Yosys on every filelist, failing on latches, loops, undriven and multiply
driven nets) and `make mutants` (the deliberate test bugs of
`dv/mutants.tsv`). The tests need Verilator, slang, Yosys, a C++ compiler
and Python 3 with numpy and softfloatpy; `.ci/run` installs the Python
packages in a virtual environment. `make model` runs the protocol models
with rumur and is not part of CI.

## Measured results

Each figure names the make target that measured it.

| Figure | Value | Target |
|---|---|---|
| Divider pool, sustained divides per cycle with six engines | 0.667 (6/9), requesters 50.00% each | `make test-div` |
| Ray setup with the real divider, rays per cycle | 0.222 | `make test-setup` |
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
| `jrt_div_engine` | 357 | +273.2 |
| `jrt_div_pool` | 1,947 | +588.6 |
| `jrt_setup` | 4,626 | +573.5 |
| `jrt_inst_xform` | 7,353 | +140.6 |
| `jrt_box_pipe` | 19,734 | +1,020.3 |
| `jrt_tri_pipe` | 14,472 | +1,146.5 |
| `jrt_hit_commit` | 10,615 | +486.2 |

The top-level targets of the requirements (throughput, fair sharing,
isolation and bounded wait) have no figure yet; see the known issues.

## Known issues

