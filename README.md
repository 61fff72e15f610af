# Sandbag-QEC

Sandbag-QEC is a streaming union-find decoder for rotated surface-code
experiments, written in SystemVerilog. It decodes the X and Z bases of one
patch at one syndrome round per microsecond on a 480 MHz clock, in A and B
windows spread over a pool of identical engines with a duplicate checker, and
releases every commit record and logical-flip strobe a programmable number of
cycles (L) after the closing beat of the last round it depends on.

```
 s_axis_syn ─> ingest ─> round buffer (X ring, Z ring) ───────┐
                 │ round events                               │ defect streams
                 v                                            v
              scheduler ─── dispatch, abort ──> engine pool [grow > fuse > peel] x N
                 ^   ^                                        │ results
                 │   └── finals, retirement ─── checker <─────┘
                 │                                │      │
                 └── artificial masks ── handoff <┘      └─> frame ─> release ─> m_axis_cmt
 APB ─> regs (configuration, status, counters, irq) <─> core        flip_strobe_o, flip_o
```

## Release 1.0

This is release 1.0. Every feature of the requirements is in the RTL and
tested at the top level, and no data corruption or hang is known. The
figures under Measured results were taken on the release's RTL with the make
targets they name, and the known issues give every missed target with its
best figure and every check that was not run. Two layout targets were missed
after two attempts each: the hierarchical `D_MAX` 5 top, so that `make gls`
has no laid-out netlist to run (the synthesized top passes `make gls-synth`),
and the default engine at `D_MAX` 11. Every unit of the `D_MAX` 5
two-engine build is laid out on its own, routed with no DRC violation and
with positive slack at both corners. On the release's RTL, `.ci/run`,
`make synth`, the unit and block parts of `make pnr`, `make gls-synth`,
`make sanity`, `make top-sweep`, `make soak-engine` and `make soak-top` were
run, and `make top-long` passed in 635 s on two workers. The CI time on two
cores was not taken.

## Features

- Rotated surface code, run-time distance 3 to `D_MAX` (build parameter 3, 5,
  7, 11 or 17), phenomenological graph with run-time space and time weights.
- A, B and F windows per basis with boundary handoff, F windows at the closing
  packet or an abort, and a release epoch per A close.
- Engines of identical union-find units (growth, fusion with path compression,
  peeling) that are bit-exact with the Python reference model, with a
  deterministic step counter and a reservation rule for overflow.
- Duplicate checker: two copies compared on a growth signature, the fusion
  checksum and the peel output, three voted, strikes and retirement of a
  faulty engine (two partners, two lone strikes, or a partner and an
  outvote), a pairing that moves an engine with a partner strike to a new
  partner, a withdrawal that takes a struck engine's copy before a clean
  one, a window whose copy is lost to a retirement run again, and a copy
  stopped by the engine's cycle backstop taken as lost, never compared.
- Release timer that presents every record and pulses the strobe exactly `L`
  cycles after its closing beat, with release spacing, back-pressure and a
  release-entry credit that ingest takes for every beat that fixes a release.
- APB4 register file with sticky status, interrupt, counters and the last
  error buffer, no wait states outside its reset fence, read data and error
  driven from flops, an error response to an engine retirement written while
  the core is in reset, and a C header in `sw/sbq_regs.h`.
- Separate core and register resets with synchronized assertion and release.
- Arrays behind one-read one-write RAM wrappers that map to the ASAP7
  fakeregfile macros in the layout flow wherever that takes less area than
  flops.

## Documents

- Sandbag-QEC interface specification (`doc/interface.rst`): ports, packet
  and record formats, windows, release timing, requests that meet, registers
  and resets.
- Sandbag-QEC decoding engine reference (`doc/decoder.rst`): the decoding
  graph and the reference union-find that the engines implement bit for bit.
- Sandbag-QEC design review (`doc/design_review.rst`): review findings and
  the tests that cover them.

## Build and test

The tools of CI are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys with Yices and Bitwuzla, eqy, a C compiler for the register
header's test, and Python 3.11 with cocotb 2.1, pytest, pytest-xdist and
NumPy. `.ci/run` checks for the tools, installs the Python packages with the
`pip` of the `python3` on the path (which must accept installs, as a virtual
environment or a Python of its own does) and runs the test command:

```
make ci
```

`make ci` runs the targets below. The coverage run is the test run, so the
suite runs once.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, on the engine counts 2 to 8 at `D_MAX` 11 and on the six-engine `D_MAX` 5 build of `make top-sweep`, and Verible's formatter in its verify mode on every SystemVerilog file, failing on a Verilator warning, a slang error or a file that the formatter would change |
| `make elab` | Yosys elaboration of the whole design at `D_MAX` 3 with two engines and at the default build, failing on a latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `dv/formal` in `FORMAL_TASKS`, failing on any task that does not end as its file expects (a pass, or a reached cover marked as an expected failure) |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | every cocotb bench and the model's unit tests on Verilator coverage builds (fixed seeds, assertions on, random initial state), then `dv/coverage/check_coverage.py` |

`make test` runs the same suite without coverage. A test named below as
`file::name` is a cocotb test of that file, and
`SBQ_TESTCASE=name python3 -m pytest dv/tests/file` runs it alone on each
build of the file that has it. The targets outside CI also need the OpenROAD
flow scripts, found through `FLOW_HOME`, for synthesis, layout and the
gate-level runs, and Icarus Verilog 13 for the gate-level runs. The shipped builds, each
with a top-level test in CI, are `D_MAX` 3 (two engines), 5, 7, 11 and 17 (four
engines) and the engine counts 3, 5, 7 and 8 at `D_MAX` 5 and 6 at `D_MAX` 3.

Outside CI:

| Target | What it runs |
|---|---|
| `make synth` | synthesis of the units, the `D_MAX` 5 engine, the `D_MAX` 5 two-engine top and the default top with the OpenROAD flow scripts, with cells per kept module and slow-corner timing before placement (worst path, worst register-to-register path and worst port-to-port path) |
| `make pnr` | the layout of every unit of the `D_MAX` 5 two-engine build one by one (`make pnr-blocks` for the engine and the scheduler, `make pnr-units` for the others), then of that top in the flow's hierarchical mode (`make pnr-tophier`), then of the default engine whole (`make pnr-engine`), from `syn/config.mk` and `syn/constraint.sdc`, each followed by `syn/layout_check.tcl`, which fails on an unrouted net, a router DRC violation or negative setup or hold slack at the WC or BC corner. Every layout target removes its earlier summary first, and `make pnr` fails where any unit, block, the top or the default engine has no passing check |
| `make pnr-tophier` | `make pnr-blocks` (the engine and the scheduler of that build hardened as blocks, `syn/sbq_engine_syn` and `syn/sbq_scheduler_syn`, each checked and abstracted), the flat synthesis of the top, `syn/block_netlist.py` putting each block in place of its module, then the layout of the top with the blocks as macros; `make pnr-<unit>` with `SBQ_DMAX` and `SBQ_ENGINES` lays out one unit |
| `make gls` | the laid-out `D_MAX` 5 two-engine top (routed netlists of the top and of its blocks, with the clock tree) in Icarus from unknown state, then a d = 3 and a d = 5 experiment, and fails where that layout has not been run |
| `make gls-synth` | the same run on the synthesized `D_MAX` 3 two-engine top, with a d = 3 experiment, after the flow synthesizes it again where its sources changed |
| `make sanity` | logical failure rates at 1 % noise, d = 5 and 7 |
| `make top-sweep` | the engine-count builds of `dv/tests/test_top_sweep.py` with every test |
| `make top-long` | `dv/tests/test_top_spec.py` with its two long cases (the largest `L` and the wrap of the round index), which CI leaves out |
| `make soak-engine` | the engine bench over `SOAK_WINDOWS` random windows per `D_MAX` of 3, 5, 11 and 17, with stream bubbles, dispatch delays, aborts, core resets and noise up to overflow |
| `make soak-top` | the fault probe of `dv/tests/test_top_stuck.py`: growth, fusion and peeling nodes held in one engine on three seeds, the stuck growth node at three and eight engines, and the stuck-bit probe of the engine RAMs |
| `make formal-deep` | the proofs too long for CI: the spacing proof in one solver call, the epoch bmc and covers, the composed control bmc to 24 cycles and its runs on one constant path, and the deep fusion tasks |

## Measured results

The figures below name the make target that took them and the RTL they were
taken on. This release's RTL is that of the release before with one change:
a copy stopped by the engine's cycle backstop carries the aborted bit, so the
checker treats it as lost (design review R40). Every figure below was taken
on that RTL unless it says otherwise. The changes since the release before
are otherwise in the specification (the outcome of requests that meet in the
core and on the registers), the tests (`test_top_spec.py`,
`test_top_edges.py`, `test_engine_meet.py`, `test_engine_backstop.py`, new
cases of the register, scheduler, checker, engine and top-level benches),
the `control` path proofs and the layout targets.

### Release timing and model agreement

Measured by `make test` and `make coverage` (every top-level test,
`dv/tests/test_top*.py`, in the CI run below). Every record and strobe is
checked against `T_close + L` with zero cycles of deviation. A record is due
in its release cycle, or in the cycle after the last beat of the record ahead
of it when the sink's stalls held that record past this release, and a record
presented in any other cycle fails the test. Every record of a non-overflow
window is checked against the model. Each of those
tests passes on this release's RTL or stands in the known issues.

### Decoding sanity

Measured by `make sanity` on this release's RTL (`D_MAX` 7 build, scaled
rates, 1 % data and measurement noise, 100 trials of four commit periods per
distance, 400 periods), in 765 s. The bench seed is 1100 and the experiment
of trial n at distance d has seed 1100 + 1000 d + n. Every record agreed with
the model, and 8 sections at d = 5 and none at d = 7 overflowed. The RTL
before this release's changes gave the same failures.

| d | Periods | Logical failures | Rate per trial |
|---|---|---|---|
| 5 | 400 | 5 | 0.05 |
| 7 | 400 | 1 | 0.01 |

### Duplicate checker

Measured by `make soak-top` on this release's RTL, whose
`test_top_stuck.py::test_top_stuck_default` is also the default build's part
of `make test`, at d = 11 and 0.1 % noise, with a fault held inside one
engine. The outcomes equal those of the release before.

| Test | Node held | Outcome |
|---|---|---|
| `test_top_stuck.py::test_stuck_fuse` | fusion root-table read bit of engine 3 at 1 (changes only the fusion checksum) | retired 6 windows after the fault |
| `test_top_stuck.py::test_stuck_peel` | peeling state read bit of engine 2 at 1 | retired 9 windows after the fault |
| `test_top_stuck.py::test_stuck_grow` | growth support read bit of engine 1 at 1 | retired 22 windows after the fault (known issue) |

No healthy engine was retired and every record left on time in each run.
`test_top_stuck.py::test_duplicated_share` found 44 of 44 windows run on two
or more copies, and the three tests above ran 31 of 36, 19 of 28 and 20 of 28
windows on two or more copies. The same node held in engine 5 of eight was
retired 21 windows after the fault, and in engine 1 of three it was not
retired within 34 windows (known issue). `test_top.py::test_stuck_engine`
(data-mask bit of engine 2's result at 1) passes in the CI run, and retired
engine 2 six windows after the fault when last measured, two releases before.
`test_top_stuck.py::test_top_backstop_dmax5` meets the cycle backstop with a
link-table bit of engine 1 held at 1 and checks that the copy is lost.

The fault probe (`make soak-top`, `test_top_stuck.py::test_fault_probe`)
holds one node of engine 1 of four from epoch 2 of a d = 11 experiment at
0.1 % noise and runs 34 windows after the fault, on seeds 1001, 2001 and
3001 for the nodes of the growth, fusion and peeling units, and on seed 1001
for every link-table and peel-state bit that stops the engine bench. The
table gives the windows to retirement per seed, or nc where no compared value
changed in the run, or never where a compared value changed but the engine
was not retired within the 34 windows. Runs marked * are those where an
assertion of the faulted engine fired and the run continued with Verilator's
error limit raised (every assertion stays on, and one outside engine 1 fails
the run), because Verilator 5.052 ignores the scope of `$assertoff`.

| Node of engine 1 | Held | 1001 | 2001 | 3001 |
|---|---|---|---|---|
| space support bank 0, bit 2 | 1 | 22 | 6 | 18 |
| space support bank 0, bit 0 | 0 | 22 | 6 | 18 |
| space support bank 1, bit 1 | 1 | 22 | 6 | 18 |
| time support bank 2, bit 0 | 0 | 19 | 6 | 18 |
| time support bank 3, bit 1 | 1 | 23 | 7 | 14 |
| visited bank 0, bit 0 | 0 | 22* | 8* | never* |
| visited bank 2, bit 0 | 0 | 22* | 13* | never* |
| visited bank 1, bit 0 | 1 | nc | nc | nc |
| frontier list 0, bit 0 | 1 | nc | nc | nc |
| frontier list 1, bit 4 | 0 | nc | nc | nc |
| frontier list 0, bit 17 | 0 | 7* | 7 | 7* |
| fusion root table, bit 3 | 1 | 5 | 6 | 6 |
| peeling state, bit 4 | 1 | 27 | 6 | 26 |
| link table, 23 bit and value pairs | 0, 1 | nc on all* | not run | not run |
| peeling state, 19 bit and value pairs | 0, 1 | 5 to 22 on 8, nc on 7, never on 4* | not run | not run |

The probe took 89 runs, 8 of them stopped by an assertion of the faulted
engine and run again with the error limit raised. In every run no healthy
engine was retired, no record was lost, every record left at exactly `L`,
and the pool never hung. The probe fails its own check, because runs are
retired after more than 20 windows or never (known issue). For every such
run it writes to `build/stuck_probe.md` the windows in which engine 1's
compared value differed, with the partner (E0 to E3) and stages of each:

| Node of engine 1 | Held | Seed | Windows to retirement | Differing windows |
|---|---|---|---|---|
| space support bank 0 bit 2, bank 0 bit 0, bank 1 bit 1 | 1, 0, 1 | 1001 | 22 | 10 with E2, 22 with E0 |
| time support bank 3, bit 1 | 1 | 1001 | 23 | 10 with E2, 23 with E0 |
| visited bank 0 and bank 2, bit 0 | 0 | 1001, 3001 | 22, never | 10 with E2 and 22 with E0, or 18 with E2 |
| peeling state, bit 4 | 1 | 1001, 3001 | 27, 26 | 5 with E0 and 27 with E2, or 14 with E0 and 26 with E2 |
| peeling state, bit 4 and bit 8 | 0 and 1 | 1001 | 22 | 10 with E2 and 22 with E0, or 5 with E0 and 22 with E3 |
| peeling state, bits 1, 2, 6 and 8 | 0 | 1001 | never | one window, 27 or 10 with E2 |

Every run over 20 windows changes two windows of the faulted engine at most,
and the never retired runs change one, so no rule that needs two windows
retires them.

### Engine-count sweep

Measured by `make top-sweep` (`D_MAX` 5, d = 5, 0.5 % noise, 20 windows, one
engine retired by software in mid-run) on this release's RTL, in 1,218 s on
two workers beside layout and CI runs, with every test of the sweep passing
except the pairing test at three engines, an expected failure (7 passed, 2
expected failures). A window run on three copies counts in both columns.
The voted-flag test of the eight-engine build, with no retirement, voted all
20 windows.

| Engines | Duplicated windows | Voted windows |
|---|---|---|
| 5 | 20 | 6 |
| 6 | 20 | 14 |
| 7 | 20 | 19 |
| 8 | 20 | 19 |

### Long engine run

Measured by `make soak-engine` (2,000 windows per `D_MAX`, seeds 101 to 108)
on this release's RTL, in 1,066 s: 2,000 random windows at each `D_MAX` of 3,
5, 11 and 17, 1,620 of the 8,000 overflow windows, every window checked per
corrected edge against the model, with no failure. The independent review of
the engine on the release before also ran 15,500 windows at `D_MAX` 3, 5 and
11 on other seeds with no failure, and at `D_MAX` 17 found the pass that
`CostPass` did not cover (design review R37). The search for deeper finds
(R40) ran about 210 windows on the engine bench at `D_MAX` 5, 11 and 17,
chosen by a model search over about 6,000 windows, and kept the three that
overrun their charge as cases.

### Engine step rates

Measured by `make test` (`dv/tests/test_engine_smoke.py::test_step_costs`,
`D_MAX` = 17 build), taken on this release's RTL with
`python3 -m pytest -rA -s "dv/tests/test_engine_smoke.py::test_engine_smoke[17-test_step_costs]"`,
which prints the figures of that test. The targets are one frontier vertex,
one fusion and one peeled edge per two cycles or better. The frontier figure
is the slope of pass cycles over visits, so it includes the fill of each
pass, which weighs most at d = 5 (10 passes, 52 visits). The peeling unit
first walks its tree-edge list to find the leaves (leaf search) and then
peels. The test measures both phases and fails when the peel is slower than
two cycles per peeled edge.

| d | Cycles per frontier vertex | Per fusion | Per tree edge (leaf search and peel) | Leaf search per tree edge | Peel per peeled edge | Worst pass turnaround |
|---|---|---|---|---|---|---|
| 5 | 2.13 | 0.36 | 2.84 | 1.33 | 1.45 | 19 |
| 7 | 2.02 | 0.91 | 2.39 | 1.08 | 1.27 | 20 |
| 11 | 2.00 | 1.16 | 2.24 | 1.05 | 1.19 | 21 |
| 17 | 2.00 | 1.12 | 2.21 | 1.08 | 1.13 | 19 |

The peel meets its target at every d, and the leaf search and the peel in
sequence do not.

### Synthesis

Slow-corner timing before placement at 2,083 ps, measured by `make synth` on
this release's RTL (units at `D_MAX` 11 with four engines unless stated, zero
wire load, high-fanout nets buffered in memory before timing, a third of the
period on each side of every port). Each row names the make target of its
part of `make synth`. Cells include flops and macros. The slack is that of
the worst path, with its kind where the worst register-to-register path
differs. No path fails at any target. The scheduler row at `D_MAX` 5 with two
engines is outside `make synth` and was taken on the same scheduler RTL.

| Target | Make target | Cells | Macros | Setup slack (ps) |
|---|---|---|---|---|
| engine, `D_MAX` 11 | `make synth-engine` | 48,383 | 93 | +516.6 (engine tag to a fusion link-table macro) |
| engine, `D_MAX` 5 | `make synth-engine-d5` | 33,734 | 19 | +412.5 (growth data stage to fusion `side_q`) |
| scheduler | `make synth-scheduler` | 23,697 | 6 | +415.4 input to register, +695.1 register to register |
| scheduler, `D_MAX` 5, two engines | `make synth-scheduler SBQ_DMAX=5 SBQ_ENGINES=2` | 21,157 | 6 | +445.2 register to output, +830.5 register to register |
| checker | `make synth-checker` | 25,001 | 32 | +526.3 |
| round buffer | `make synth-round_buffer` | 14,047 | 10 | +711.3 input to register |
| ingest | `make synth-ingest` | 10,052 | 0 | +383.2 port to port, +1,052.7 register to register |
| release | `make synth-release` | 9,832 | 2 | +501.7 input to register, +846.9 register to register |
| frame | `make synth-frame` | 4,764 | 0 | +921.6 input to register |
| handoff | `make synth-handoff` | 981 | 4 | +1,061.6 macro to output |
| register file | `make synth-regs` | 2,358 | 0 | +557.6 port to port (reset pin to `pslverr_o`) |
| top, `D_MAX` 5, two engines | `make synth-top` | 134,597 | 55 | +362.6 port to port, +534.9 register to register (growth data stage to fusion `side_q`) |
| top, `D_MAX` 3, two engines | `make synth-top SBQ_DMAX=3 SBQ_ENGINES=2` | 119,485 | 41 | +363.5 port to port, +646.6 register to register |
| top, `D_MAX` 11, four engines | `make synth-full` | 294,120 | 426 | +364.5 port to port, +498.8 register to register (engine tag to a fusion link-table macro) |

The table below gives the cells per kept module of the two-engine tops
(`make synth-top`), on the same RTL.

| Module | `D_MAX` 3 | `D_MAX` 5 |
|---|---|---|
| engine (each) | 28,061 | 33,913 |
| scheduler | 20,447 | 21,182 |
| checker | 10,441 | 10,219 |
| release timer | 9,773 | 9,947 |
| ingest | 7,622 | 7,861 |
| round buffer | 6,513 | 5,816 |
| handoff | 1,871 | 3,595 |
| register file | 2,433 | 2,358 |
| frame | 1,852 | 2,251 |
| top | 119,485 | 134,597 |

### Layout

Layout at 2,083 ps at both corners, measured by the parts of `make pnr` on a
copy of this release's repository. The requirements allow a design past
40,000 cells to be laid out unit by unit, so every unit of the `D_MAX` 5
two-engine build is laid out on its own: the engine and the scheduler as the
hardened blocks of the hierarchical top (`make pnr-blocks`), and the other
units by `make pnr-units`. Each run ends with `syn/layout_check.tcl`, whose
summary is the row below. Every unit is routed with no DRC violation,
no unrouted net and positive setup and hold slack at the WC and BC corners.
The run times are those of the flow steps, with synthesis, simulation and CI
runs beside them on the eight cores.

| Unit, `D_MAX` 5, two engines | Make target | Cells | Setup WC, BC (ps) | Hold WC, BC (ps) | DRC, unrouted | Run time | Peak of detailed routing |
|---|---|---|---|---|---|---|---|
| engine block (`syn/sbq_engine_syn`, 19 macros, routed to M6) | `make pnr-blocks` | 36,916 (33,734 at synthesis) | +221.7, +1,018.6 | +63.7, +26.7 | 0, 0 | 49 min to global routing, 46 min of detailed routing (from 11,038 violations after the first pass to 0 after the eighth), 5 min to the abstract | 16.6 GB |
| scheduler block (`syn/sbq_scheduler_syn`, 6 macros, routed to M6) | `make pnr-blocks` | 21,824 | +72.8, +635.1 | +64.5, +17.8 | 0, 0 | 113 min (73 min of detailed routing) | 9.1 GB |
| checker | `make pnr-checker SBQ_DMAX=5 SBQ_ENGINES=2` | 11,020 | +766.5, +1,127.2 | +83.8, +33.8 | 0, 0 | 20 min, after a first run stopped in detailed routing (see below) | 5.3 GB |
| release timer | `make pnr-release SBQ_DMAX=5 SBQ_ENGINES=2` | 11,579 | +397.9, +1,046.4 | +83.1, +24.6 | 0, 0 | 28 min | 4.7 GB |
| ingest | `make pnr-ingest SBQ_DMAX=5 SBQ_ENGINES=2` | 8,865 | +374.4, +548.2 | +63.6, +26.1 | 0, 0 | 40 min | 3.8 GB |
| round buffer | `make pnr-round_buffer SBQ_DMAX=5 SBQ_ENGINES=2` | 6,499 | +798.7, +1,108.6 | +87.9, +21.9 | 0, 0 | 20 min | 3.4 GB |
| handoff | `make pnr-handoff SBQ_DMAX=5 SBQ_ENGINES=2` | 3,633 | +891.0, +1,151.8 | +82.4, +37.3 | 0, 0 | 19 min | 2.9 GB |
| register file | `make pnr-regs SBQ_DMAX=5 SBQ_ENGINES=2` | 2,873 | +482.5, +577.8 | +86.6, +38.2 | 0, 0 | 16 min | 2.2 GB |
| frame | `make pnr-frame SBQ_DMAX=5 SBQ_ENGINES=2` | 2,715 | +954.8, +1,182.3 | +81.2, +36.7 | 0, 0 | 13 min | 2.2 GB |

The hierarchical top around the blocks (`make pnr-tophier`) was not laid
out on this release. The detailed routing of the two blocks cannot run side
by side in the machine's 24 GB, so they ran one after the other, and the
top's own flow did not fit in what was left of the release's work. Its best
run stays that of the release before: 134,091 cells at synthesis, of which
88,999 are in the three blocks, and 49,168 instances with 14 macros in the
layout, through the floorplan and power grid with no port warning at the
blocks and into global placement. The default engine at `D_MAX` 11
(`make pnr-engine`) was started on this release and stopped in its floorplan
to leave the cores to the blocks. Its best run, three releases before, had
+25.1 ps of setup slack after clock tree synthesis and failed global routing
with 319 overflowing edges (GRT-0116), 114 on M4 and 192 on M6, around the
read data of the fusion unit's link-table macros, where each link table is
folded over nine macros. The first detailed routing of the checker unit was
stopped by the memory group that kept it beside the engine block, and it was
run again from its global routing.

### Gate-level run

Measured by `make gls-synth` on the synthesized `D_MAX` 3 two-engine top of
this release's RTL, which the target synthesized again before its run, in
Icarus from unknown state with only the pins driven. Every control output
(`s_axis_syn_tready`, `m_axis_cmt_tvalid`, `flip_strobe_o`, `pready_o`,
`pslverr_o`, `irq_o`) was known 18 cycles after the reset pins rose, and a
d = 3 experiment released 3 records, each exactly `L` after its close and
equal to the model. The run took 936 s, of which 515 s were simulation.
`make gls`, which runs the laid-out hierarchical top, has not run, because
that top is not laid out (see Layout).

### Formal proofs

The tasks of `make formal` were measured by that target in the CI run below,
two tasks at a time, and `make formal` passed again on the final
`control` harness in 625 s. The `make formal-deep` rows say which RTL they were run on. Each proof
file in `dv/formal` states what it contains, what it assumes and why its depth
was chosen.

| Proof | Property | Scope | Engine | Bound | Result | Time |
|---|---|---|---|---|---|---|
| `release_timing` prove | every reserved record fires once, exactly in its release cycle, with the strobe | release timer | smtbmc bitwuzla | unbounded (k-induction, depth 2) | pass | 171 s |
| `release_timing` one_due | at most one record falls due per cycle | release timer | smtbmc bitwuzla | unbounded (depth 1) | pass | 20 s |
| `release_timing` bmc | the same as prove, without the induction invariants | release timer | smtbmc yices | 18 cycles | pass | 77 s |
| `unpack_latency` prove | the unpack unit is busy at most 18 cycles (18 is reached) | ingest unpack, `D_MAX` 3 | abc pdr | unbounded | pass | 1 s |
| `epoch` lemma | the distance rules of the harness, their operand swap and ingest's own rule agree | harness functions on free 32-bit values | smtbmc bitwuzla | 3 cycles (combinational) | pass | 4 s |
| `epoch` prove_count | every closing beat that ingest accepts gives exactly one reservation, of the right kind, into an entry offered as free and not in use, with the release-entry credit equal to the entries not in use less the beats not yet reserved | ingest, scheduler and release timer, `D_MAX` 3, two engines | smtbmc yices | unbounded (k-induction, depth 6) | pass | 7 s |
| `epoch` prove_pipe | the spacing query pipeline: query times against the cycle counter, the `L` that ingest used, answers that cover the table and ingest's own releases, every closing beat checked and recorded at `T_close + L` | the same | smtbmc bitwuzla | unbounded (one step) | pass | 50 s |
| `epoch` spacing_a to spacing_e | reservation at `T_close + L` into a free, unused entry with 2 or 4 sections at d = 3, 2 to 2^31 - 1 cycles ahead, `R_MAX` from every pending release, entries in use and ingest's own releases pairwise apart | the same | smtbmc bitwuzla | unbounded (one step of an induction on time over the five groups) | pass | 37, 95, 167, 123 and 137 s |
| `sched_order` prove | no B launch before both handoff flags, no F launch before its lower flag | scheduler | smtbmc yices | unbounded (k-induction, depth 2) | pass | 11 s |
| `fuse_parity` bmc | a root's parity and flag equal the XOR and OR of its cluster's defects and boundaries | fusion unit, four vertices | smtbmc bitwuzla | 15 cycles | pass | 51 s |
| `fuse_parity` bmc_pair | the same | fusion unit, two vertices | smtbmc bitwuzla | 13 cycles | pass | 21 s |
| `fuse_parity` deep | the same, through a path compression (cover at step 14) and a find on a merged pair of defects (cover at step 15) | fusion unit, four vertices | smtbmc bitwuzla | 16 cycles | pass (`make formal-deep`, on the fusion unit of the release before) | 12 min, covers 36 min |
| `control` bmc | each epoch reserved once at `T_close + L`, B and F launches after their masks, each mask written once, each result taken once, one final result per launch by its deadline plus 16 cycles, 22-bit table times equal to the full ones | scheduler, checker, handoff and release timer with two abstract engines that may hang, d = 3, L = 496, BUDGET = 128 | smtbmc yices | 16 cycles | pass, but no window is dispatched (see below) | 49 s |
| `control` bmc_dispatch | the same | the same | smtbmc yices | 24 cycles | pass, no dispatch (`make formal-deep`, on the RTL before the scheduler's record RAM) | 744 s |
| `control` path_cover, path_hang_cover | every assertion of `control` on the one trace of a constant experiment of C = U = 1 with L = 608 and BUDGET = 184, with engines that finish in the cycle after dispatch or never, until `path_reached` fails at the release of epoch 1 after an A dispatch (step 21), its final result, a B dispatch (step 68, or 211 after the aborts of the hanging copies), its final result and the release of epoch 0 (step 611) | the same | abc bmc3 | 630 cycles | pass, with the expected failure at step 626 (the tasks of `make formal-deep`, run one by one on this release's RTL) | 97 s and 103 s |

A window is dispatched only when its work limit covers the fixed dispatch
need of 144 cycles, so at the smallest legal BUDGET (128) every window of the
`control` bmc tasks is released not decoded, as the interface specification
allows, and their properties on copies, results, masks and aborts hold only
vacuously. The path tasks follow one experiment with a BUDGET that
dispatches every A window. On the path the other assertions of the harness
are assumptions, and because the trace is unique the expected failure of
`path_reached` is found only if every one of them holds at every step up to
it. A copy of the harness with `epoch_at_latency` broken made the task fail.
On those traces the B-after-both, mask-once, result-once, final-once,
epoch-once, epoch-at-latency and final-in-time assertions are each enabled
between 2 and 356 times, and the F-window assertion never, because the path
has no F window. The earlier path tasks reached no cover, because three of
their covers had been merged into covers that the script then removed, and
smtbmc with a free reset input took about 5 s a step.

The table below gives each assumption of the release-timing chain and what
discharges it.

| Assumption | Made by | Discharged by |
|---|---|---|
| every reservation is in a free, unused entry, 2 to 2^31 - 1 cycles ahead, with 2 or 4 sections | `release_timing` | `epoch` prove_count, spacing_a and spacing_b |
| reservations are apart by `R_MAX` from every pending release | `release_timing` | `epoch` spacing_c |
| the facts of every spacing group in earlier cycles | each of `epoch` spacing_a to spacing_e | the five groups together, an induction on time |
| the count and phase invariants, the spacing pipeline invariants and the distance lemma | `epoch` spacing tasks | `epoch` prove_count, prove_pipe and lemma |
| one legal L and BUDGET per experiment | `epoch` | not discharged (a bmc with free values per experiment reached 26 cycles on the release before) |
| the unpack unit is busy at most 20 cycles | `epoch` | `unpack_latency` prove (18) |
| admission and closing beats `R_MAX` apart | `control` | `epoch` prove_count and spacing_a to spacing_e |
| handoff flags fall only at a clear | `sched_order` | not discharged |

So every window is reserved once and released at exactly `T_close + L`,
unbounded, at d = 3 with two engines, under one legal L and BUDGET per
experiment. That each result is taken once, each final result and mask given
once, and every launched window finished by its deadline plus 16 cycles is
asserted in the `control` harness, but no proof reaches a dispatch.

### Coverage

Measured by `make coverage` in the CI run below: 3,901 of 3,938 RTL lines
(99.1 %) and 1,226 of 1,240 branches (98.9 %), with 64 lines and 4 branches
excluded as functions that run only at elaboration, and 64 of 64 cover points
of `dv/tb/sbq_*_cover.sv` hit. The exclusions and their reasons are in
`dv/coverage/exclusions.tsv`.

### Mutants

Measured by `make mutants` in the CI run below: of the 30 rows, 26 are killed
by their tests, two are proved equivalent (M27 with eqy, M12 with the
SymbiYosys miter `dv/formal/mutant_M12.sby`), and two (M17, M30) are waived
as equivalent with their reasons. Row M33 was drawn on the release before in
place of M08 (`make mutants-draw` with `MUTANT_UNITS` set to the scheduler
unit, `MUTANT_COUNT=1` and `MUTANT_SEED=3`).

### CI time

Measured by `.ci/run` on a clean clone of this release with an empty home
folder, on the eight cores of this machine, beside the layout of the blocks
and the synthesis, sanity, sweep and probe runs of this release: the whole run
passed in 4,303 s (72 minutes), of which the coverage suite (134 tests
passed, 17 skipped, 6 expected failures) took 2,326 s. Its longest chain was
the `D_MAX` 3 top-level build, on which every top-level file then ran on one
worker, so the specification, edge and meeting tests now build folders of
their own and run beside it, and the two longest specification cases run in
`make top-long` instead, which passed in 635 s on two workers (both builds
of `test_top_spec.py` with every case). The run after those changes is the
one that lands this release, and its time was not taken here. The run pinned to two cores
was not taken on this release. The last one, on an earlier release, took
2,918 s.

## Known issues

- Layout: the hierarchical `D_MAX` 5 top was not laid out, after two
  attempts. The detailed routing of its two blocks cannot run side by side in
  the machine's 24 GB (the engine block peaks at 16.4 GB, the scheduler block
  at 9.1 GB), so on this release the blocks took until late in the release's
  work one after the other, and the top's own flow had no time left. Its best
  run stays that of the release before, which reached global placement of
  its 49,168 instances with no port warning at the blocks. `make gls`, which
  needs that top, has not run, and the gate-level run is of the synthesized
  `D_MAX` 3 top (`make gls-synth`). The default engine (`make pnr-engine`,
  `D_MAX` 11) was started on this release and stopped in its floorplan to
  leave the cores to the blocks. Its best run, three releases before, failed
  global routing with 319 overflowing edges (GRT-0116) around the fusion
  link-table macros, after +25.1 ps of setup slack after clock tree
  synthesis. Every unit of the `D_MAX` 5 two-engine build is laid out on its
  own (see Layout), as the requirements allow past 40,000 cells.
- The scheduler is 21,157 cells at `D_MAX` 5 with two engines
  (`make synth-scheduler SBQ_DMAX=5 SBQ_ENGINES=2`, 36,621 three releases
  before), against an aim of 15,000. Its window records are in a RAM, and the
  pick tree keeps no key snapshot. Most of what is left is per-entry state
  that the pick and the expiry compare in parallel (the entry table, the
  latest dispatch cycles, two 22-bit equality compares per entry) for its 16
  entries, whose number follows `L` and the window scheme, not `D_MAX`. This
  was the second attempt, and the aim stands missed.
- Area that does not scale with distance: the `D_MAX` 3 two-engine top is
  119,485 cells, 89 % of the `D_MAX` 5 one (134,597, `make synth-top`). The
  release timer, ingest, checker, frame, top glue and engines are cut to
  their build's sizes, but the engine (28,061 at `D_MAX` 3 against 33,913)
  and the scheduler (20,447 against 21,182) keep most of their cells in
  pipelines whose size follows the rates, not the distance.
- The peel meets its rate of two cycles per peeled edge, but the peeling
  unit's leaf search and its peel run one after the other, so the rate per
  tree edge is 2.21 to 2.84 cycles (`test_step_costs`).
- A B window picked when only the two engines of a mismatched pair are idle
  runs on that pair again (design review R21), because the window does not
  wait for a third engine. A repeated partner adds no strike.
- The stuck growth node is retired later than 20 windows on its seed at four
  engines (22), at eight (21), and not within 34 windows at three
  (`test_top_stuck.py::test_stuck_grow` and `test_stuck_grow_rare`, expected
  failures). The held bit changes the growth of 2 of the 12 windows that the
  faulted engine shares with another, and retirement needs two different
  engines. In the fault probe the runs over 20 windows change the faulted
  engine's compared values in two windows at most, and the never retired
  visited and peeling-state runs in one (see Duplicate checker), so
  `make soak-top` fails its probe's own check.
- Formal: the `control` harness reaches no dispatch at the smallest legal
  BUDGET with free inputs, so its bmc tasks prove the properties on copies,
  results and masks only vacuously. A window is followed from dispatch to
  release only on the two traces of the path tasks of `make formal-deep`,
  which have no F window, closing packet, abort of the experiment, mismatch,
  overflow, retirement or withdrawal. That every launched window reaches a
  final result is not proved. The frame is in no proof. The `epoch` proofs assume one legal L and BUDGET
  per experiment, and the order proof assumes handoff flags that fall only at
  a clear. The single-call `epoch` prove_spacing stays undecided, and the
  split tasks prove the same facts.
- The release timer starts only one record when two entries fall due in the
  same cycle. `release_timing` one_due proves this unreachable under the
  release proof's assumptions, and `epoch` spacing_a to spacing_c discharge
  those, under one legal L and BUDGET per experiment.
- Ingest and the release timer compare release spacing modulo 2^22. A record
  that the sink holds back for more than about three million cycles can make
  ingest hold a closing beat for up to `2 * R_MAX` cycles more than needed,
  as the interface specification states.
- Not run on this release: `make gls` (no laid-out top), the two-core CI
  time, the default engine's layout, and of `make formal-deep` all but its
  two `control` path tasks, whose other rows name the RTL they were run on.
- CI takes far longer than the ten minutes that the requirements aim at:
  4,303 s on this machine beside the release's other runs, and 1,778 s for
  the landing of the release before. Its top-level tests are the bulk of it.
- `rtl/sbq_scheduler.sv` holds about 900 lines of logic, past the split at
  about 600 lines that the coding rules set, because the formal harnesses reach into its state.
  `rtl/sbq_ingest.sv` and `rtl/sbq_release.sv` are at about 600 lines with
  their assertions.
- The fault probe cannot turn off the faulted engine's assertions alone,
  because Verilator 5.052 ignores the scope of `$assertoff`. Runs stopped by
  such an assertion are run again with the error limit raised, every assertion
  still on.
- With frontier list bit 17 held at 0, the checker used the faulted engine's
  copy on a mismatch, so its overflow flag went into a flagged section. The
  copy choice of the interface specification allows this, and the probe
  accepts it, while the tolerance of `test_top.py` would not.
- With exactly three enabled engines every engine meets two different
  partners within three epochs, not two as design review finding R8 asks
  (`test_top_sweep.py::test_pairing_epochs` at three engines, expected
  failure). The reason is in the design review table.
- An engine can still be dispatched up to three cycles after its retirement
  is written, as the interface specification states. That copy is withdrawn
  and the window runs again (`test_top_meet.py::test_retire_meets_dispatch`).
- One pick is in flight at a time in the scheduler, about 9 cycles per
  dispatch. A pick that started with no idle engine starts again when one is
  idle, but not while a new window is being qualified. A window that waits
  for an engine then needs up to 19 cycles of room, not `PickLatency`, and
  with less it is released not decoded
  (`test_scheduler.py::test_restart_during_qualify`, expected failure, which
  found it with 12 to 18 cycles of room when another window closed one to
  seven cycles before an engine came back).
- Testbench limits found by a reading of the top-level tests against the
  specification: the release time of a record is taken from the beats that
  the bench saw accepted, so a hold of `s_axis_syn_tready` that no rule
  allows is caught only by the hold monitor of `test_top_release.py`, which
  the tests of `test_top_spec.py` also run. That monitor counts header holds
  without judging them, because the specification gives no bound for the
  unpacking of a round, which holds the next header. The work limit of a
  section is checked against `BUDGET` only in the tests that set the
  full-limit check, and against its deadline only in
  `test_top_spec.py::test_limit_rule`. The shared counter check bounds the
  copy counters by the sections' flags, and only the tests of
  `test_top_spec.py` require them equal. The stuck-node tests read
  `LAST_ERR` without checking it, and its contents are checked per stage in
  `test_top_spec.py::test_last_err_stages` on faults at the engine result
  ports.
- The interface specification does not say which copy `LAST_ERR` names as
  the first compared copy. In every load seen by
  `test_top_spec.py::test_last_err_stages` it is the lower engine of the
  pair, and the test checks the set of engines only.
- The stopped-pass cost (`CostStop`, 8 steps) rests on measurement and a bound
  of eight lookups in flight, not on a proved worst case. `CostPass` (43)
  covers a first lookup of up to three links and a fusion drain whose finds
  follow one link each, as the decoder specification derives it, but the RTL
  does not bound the depth of a find. A fusion whose two ends lie in clusters
  of several vertices, one of them a link deeper after an earlier union of the
  same pass, reads five links or more and takes more than `CostFuse` on the
  two read ports, so the overrun grows with the fusions of the pass and no
  value of `CostPass` covers it. Dense windows overrun by 35 cycles at
  `D_MAX` 5, 47 at 11 and 344 at 17 (`test_engine.py` cases
  `engine_pass_deep_d5.json`, `engine_pass_deep_d11.json` and
  `engine_pass_deep_d17.json`, expected failures on `pass_within_cost`).
  With the simulator's error limit raised, the `D_MAX` 11 case at its own
  limit and the `D_MAX` 5 and 17 cases at work limits that stop growth
  within or after the overrunning pass (at 17 a stopped pass ran 146 cycles
  over its charge) still matched the model without the cycle backstop,
  because earlier passes and the reservation left spare steps. Nothing bounds
  that margin. A copy that runs out of it meets the cycle backstop, whose
  result now carries the aborted bit (design review R40), so the window is
  taken from another copy or released not decoded at `T_close + L`, and
  `STATUS.backstop` is set. Its engine takes a lone strike, so a healthy
  engine can be retired after two such windows. No run has shown a backstop
  on a healthy engine.
- The result of a copy stopped by the cycle backstop comes one cycle after its
  work limit, not within it as the decoder specification states
  (`test_engine_backstop.py::test_backstop_within_limit`, expected failure).
  A copy whose limit was cut by its deadline loses to the deadline abort in
  that cycle, so the late cycle reaches no record.
- A copy whose work limit was cut by its deadline meets the backstop in the
  cycle of its deadline abort, and the abort wins, as the interface
  specification states. A fault that hangs such a copy is then counted as a
  deadline abort, not reported in `STATUS.backstop`. This was found by
  reading the RTL and is not tested.
- A growth pass stopped while its vertex is an answered lookup, a case of the
  growth signature's stop word, was reached once in a sweep of about 6,000
  stop positions at `D_MAX` 3, 5 and 11 (`test_engine.py::test_stop_sweep`
  with `SBQ_SWEEP_WINDOWS` set, outside CI). It matched the model and is kept
  as the case `engine_stop_answered_d5.json`, which CI runs.
- Mutant row M12 (`rtl/sbq_grow_eval.sv`, the write phase of the visited
  bits) is proved equivalent by k-induction at depth 8 on the `D_MAX` 3 build
  (`dv/formal/mutant_M12.sby`), under the engine's drive rules only and with an
  invariant that repeats the RTL's visited-index formula. At the growth
  evaluator's own ports it is not equivalent, because a clear that cuts a
  write-back leaves a different visited word in each version. The engine does
  this only on an abort, and that the scrub rewrites such a word before its
  tag returns is checked by an assertion in simulation, not proved. Rows M17 and M30 are waived as equivalent, with
  their reasons in `dv/mutants/waived.tsv`, and M27 is proved equivalent by
  `dv/mutants/eqy/M27.eqy`. Rows M08, M20 and M21 left the table because
  their lines are gone.
- The frontier lists and the feed queue of the growth unit each hold the same
  two-entry landing logic behind their registered reads
  (`rtl/sbq_grow_front.sv` and `rtl/sbq_grow_feed.sv`), written twice rather
  than as one module. Four top-level test files each define their own helper
  that clears the sticky status, the counters and the bench's tallies.
- Many read-data bits of the engine's link and peel-state RAMs, held at a
  fixed value, stop the simulation on an engine assertion, so retirement for
  those nodes is tested only in the fault probe.
- The engine-count builds 5 to 8 run at `D_MAX` 5. At `D_MAX` 11 only the
  three- and eight-engine builds run, in the stuck growth node tests of
  `make soak-top`, and the other engine counts are linted only.
- The decoding sanity figures rest on 100 trials per distance. A model-only
  estimate over 1,000 trials gives 65 failures at d = 5 against 23 at d = 7, so
  another seed could, with a chance of a few per cent, not show d = 7 lower.
- The scheduler keeps window deadlines and latest dispatch cycles in 22 bits
  and rebuilds full cycle values from the cycle counter, which holds while
  every stored time lies within 2^21 cycles of the counter (`L` is a 20-bit
  field). Simulation assertions and the `control` bmc (16 cycles) compare
  them with full-width copies, and no unbounded proof covers it.
- The minimum input delay of the SDC (300 ps) is a requirement on the
  integrator, stated in the interface specification. The scheduler block's
  hold slack at the fast corner is +17.8 ps, below the flow's 20 ps repair
  margin (`make pnr-blocks`).
- A read and a write of the same word of a 1R1W macro in one cycle is not
  defined by the platform views. The RAM wrappers and the macro models assume
  the old word is read.
- The APB read word and error flops of the register file have no reset. They
  load in every cycle from driven inputs and reach the ports only through an
  access phase (`pslverr_o` is gated by `pready_o`), so the gate-level run
  leaves reset with both known. `pslverr_o` can be high for one cycle outside
  an access phase when a master abandons a setup phase as `presetn_i` falls,
  as the interface specification states.
