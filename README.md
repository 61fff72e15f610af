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

## Features

- Rotated surface code, run-time distance 3 to `D_MAX` (build parameter 3, 5,
  7, 11 or 17), phenomenological graph with run-time space and time weights.
- A, B and F windows per basis with boundary handoff, F windows at the closing
  packet or an abort, and a release epoch per A close.
- Engines of identical union-find units (growth, fusion with path compression,
  peeling) that are bit-exact with the Python reference model, with a
  deterministic step counter and a reservation rule for overflow.
- Duplicate checker: two copies compared, three voted, strikes and retirement
  of a faulty engine.
- Release timer that presents every record and pulses the strobe exactly `L`
  cycles after its closing beat, with release spacing and back-pressure.
- APB4 register file with sticky status, interrupt, counters and the last
  error buffer, no wait states and read data and error driven from flops,
  and a C header in `sw/sbq_regs.h`.
- Separate core and register resets with synchronized assertion and release.
- Arrays behind one-read one-write RAM wrappers that map to the ASAP7
  fakeregfile macros in the layout flow wherever that takes less area than
  flops.

## Documents

- `doc/interface.rst`: ports, packet and record formats, windows, release
  timing, registers and resets.
- `doc/decoder.rst`: the decoding graph and the reference union-find that the
  engines implement bit for bit.
- `doc/design_review.rst`: review findings and the tests that cover them.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
Yices and Bitwuzla, eqy, and Python 3.11 with cocotb 2.1 and pytest. `.ci/run`
installs the Python packages and runs the test command:

```
make ci
```

`make ci` runs the targets below. The coverage run is the test run, so the
suite runs once.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build and on the engine counts 2 to 8 at `D_MAX` 11 |
| `make elab` | Yosys elaboration of the whole design at `D_MAX` 3 with two engines and at the default build, failing on a latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `dv/formal`, failing on any result other than a pass |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | every cocotb bench and the model's unit tests on Verilator coverage builds (fixed seeds, assertions on, random initial state), then `dv/coverage/check_coverage.py` |

`make test` runs the same suite without coverage. The shipped builds, each
with a top-level test in CI, are `D_MAX` 3 (two engines), 5, 7, 11 and 17 (four
engines) and the engine counts 3, 5, 7 and 8 at `D_MAX` 5 and 6 at `D_MAX` 3.

Outside CI:

| Target | What it runs |
|---|---|
| `make synth` | synthesis of the units, the `D_MAX` 5 engine, the `D_MAX` 5 two-engine top and the default top with the OpenROAD flow scripts, with cells per kept module and slow-corner timing before placement (worst path, worst register-to-register path and worst port-to-port path) |
| `make pnr` | layout of the units of the `D_MAX` 5 two-engine build one by one (`PNR_UNITS`), then of the default engine whole, from `syn/config.mk` and `syn/constraint.sdc`, each followed by `syn/layout_check.tcl`, which fails on an unrouted net, a router DRC violation or negative setup or hold slack at the WC or BC corner; `make pnr-<unit>` with `SBQ_DMAX` and `SBQ_ENGINES` lays out one target |
| `make gls` | the `D_MAX` 3 two-engine top netlist in Icarus from unknown state |
| `make sanity` | logical failure rates at 1 % noise, d = 5 and 7 |
| `make top-sweep` | the engine-count builds of `dv/tests/test_top_sweep.py` with every test |
| `make soak-engine` | the engine bench over `SOAK_WINDOWS` random windows per `D_MAX` of 3, 5, 11 and 17, with stream bubbles, dispatch delays, aborts, core resets and noise up to overflow |
| `make soak-top` | the stuck-bit probe of the engine RAMs and the stuck growth node at three and eight engines |

## Measured results

Timing at the release: every record and strobe of every top-level test
(`make test`, `dv/tests/test_top*.py`) is checked for zero cycles of deviation
from `T_close + L`, and every one of those tests passes or stands in the known
issues.

Decoding sanity, measured by `make sanity` on the final RTL (`D_MAX` 7 build,
scaled rates, 1 % data and measurement noise, 100 trials of four commit
periods per distance, 400 periods). The bench seed is 1100 and the experiment
of trial n at distance d has seed 1100 + 1000 d + n. Every record agreed with
the model.

| d | Periods | Logical failures | Rate per trial |
|---|---|---|---|
| 5 | 400 | 5 | 0.05 |
| 7 | 400 | 1 | 0.01 |

Duplicate checker, measured by `make test` on the default build at d = 11 and
0.1 % noise. The table gives the runs with a fault held inside one engine.

| Test | Node held | Outcome |
|---|---|---|
| `test_top.py::test_stuck_engine` | data-mask bit of engine 2's result at 1 | retired 6 windows after the fault |
| `test_top_stuck.py::test_stuck_fuse` | fusion root-table read bit of engine 3 at 1 (changes only the fusion checksum) | retired 6 windows after the fault |
| `test_top_stuck.py::test_stuck_peel` | peeling state read bit of engine 2 at 1 | retired 9 windows after the fault |
| `test_top_stuck.py::test_stuck_grow` | growth support read bit of engine 1 at 1 | retired 22 windows after the fault (known issue) |

No healthy engine was retired and every record left on time in each run.
The `test_top_stuck.py` counts were taken again on the scheduler's table
rework of this release, with the same outcome. The `test_top.py` count dates
from the release before, and CI checks only that the engine is retired within
the test's limit.
`test_top_stuck.py::test_duplicated_share` found 44 of 44 windows run on two or
more copies.

Engine-count sweep, measured by `make top-sweep` (`D_MAX` 5, d = 5, 0.5 %
noise, 20 windows, one engine retired by software in mid-run) on the final
RTL except the reset value of the scheduler's round event register, with
every test of the sweep passing. A window run on three copies counts in
both columns.

| Engines | Duplicated windows | Voted windows |
|---|---|---|
| 5 | 20 | 6 |
| 6 | 20 | 14 |
| 7 | 20 | 19 |
| 8 | 20 | 19 |

Long engine run, measured by `make soak-engine` (2,000 windows per `D_MAX`,
seeds 101 to 108) on the engine RTL of this release (the RAM wrappers' macro
read path, changed afterwards, is used only in the layout flow): 2,000 random windows at each `D_MAX` of 3,
5, 11 and 17, 1,556 of the 8,000 overflow windows, every window checked per
corrected edge against the model, with no failure. On the engine RTL before
its area rework the same run took 4,000 windows at `D_MAX` 3 and 5, 5,750 at
11 and 3,250 at 17 and found only the overflow case that
`test_engine.py::test_engine_case` now keeps.

Mutants, measured by `make mutants` in the CI run below: of the 29 rows, 25
are killed by their tests, two are proved equivalent (M27 with eqy, M12 with
the SymbiYosys miter `dv/formal/mutant_M12.sby`), and two (M17, M30) are
waived as equivalent with their reasons.

Engine step rates, measured by `make test`
(`dv/tests/test_engine_smoke.py::test_step_costs`, `D_MAX` = 17 build). The
targets are one frontier vertex, one fusion and one peeled edge per two cycles
or better. The frontier figure is the slope of pass cycles over visits, so it
includes the fill of each pass. At d = 5 the fit rests on 11 passes with 53
visits, so the fill of about 14 cycles per pass raises the slope.

| d | Cycles per frontier vertex | Per fusion | Per tree edge (leaf search and peel) | Worst pass turnaround |
|---|---|---|---|---|
| 5 | 2.13 | 0.46 | 2.74 | 17 |
| 7 | 2.02 | 0.92 | 2.36 | 18 |
| 11 | 2.00 | 1.16 | 2.21 | 19 |
| 17 | 2.00 | 1.10 | 2.16 | 17 |

Slow-corner timing before placement at 2,083 ps, measured by
`make synth-UNIT` on the final RTL (units at `D_MAX` 11 with four engines
unless stated, zero wire load, high-fanout nets buffered in memory before
timing, a third of the period on each side of every port). Cells include
flops and macros. The slack is that of the worst path, with its kind where
the worst register-to-register path differs.

| Target | Make target | Cells | Macros | Setup slack (ps) |
|---|---|---|---|---|
| engine, `D_MAX` 11 | `make synth-engine` | 43,533 | 93 | +273.1 |
| scheduler | `make synth-scheduler` | 39,744 | 0 | +476.5 input to register, +723.1 register to register |
| scheduler, `D_MAX` 5, two engines | `make synth-scheduler SBQ_DMAX=5 SBQ_ENGINES=2` | 36,621 | 0 | +494.7 input to register, +715.0 register to register |
| checker | `make synth-checker` | 26,064 | 32 | +572.8 |
| round buffer | `make synth-round_buffer` | 14,047 | 10 | +711.3 input to register |
| ingest | `make synth-ingest` | 12,508 | 0 | +349.3 port to port, +1,032.4 register to register |
| release | `make synth-release` | 10,530 | 4 | +321.8 input to register, +680.8 register to register |
| frame | `make synth-frame` | 4,833 | 0 | +949.8 input to register |
| handoff | `make synth-handoff` | 981 | 4 | +1,061.6 macro to output |
| register file | `make synth-regs` | 2,457 | 0 | +557.1 port to port (reset pin to `pslverr_o`) |
| top, `D_MAX` 5, two engines | `make synth-top` | 150,020 | 52 | +315.3 register to register (growth unit), +355.6 port to port |
| top, `D_MAX` 3, two engines | `make gls` (synthesis step) | 137,802 | | not timed |
| top, `D_MAX` 11, four engines | `make synth-full` | 296,075 | 422 | +184.7 register to register (engine loader to peeling state macro), +332.8 port to port |

In the `D_MAX` 5 top the scheduler holds 36,378 cells and each
engine about 30,200, of which 12,660 are in the fusion unit.

Layout at 2,083 ps, measured by `make pnr-<unit> SBQ_DMAX=5 SBQ_ENGINES=2` (two
cores each) and `make pnr-engine` (four cores), the targets that `make pnr`
runs, at both corners. The `D_MAX` 5 two-engine top synthesizes to
150,020 cells, past the 40,000 above which the requirements allow layout
unit by unit and past the roughly 60,000 that the flow routes in this
machine's memory, so the units of that build are laid out one by one. The
default engine (43,533 cells and 93 macros) was run whole. Every unit in
the table is the final RTL except the checker, which was laid out before the
RAM wrappers' read path change. The scheduler's layout was still in detailed
routing (13,187 router violations after the first pass, 2,363 after the
second) when this release was made, so its row gives the figures after
global routing.

| Target | Cells | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC, unrouted | Result | Run time |
|---|---|---|---|---|---|---|
| ingest | 11,199 | +387.2 / +555.4 | +61.6 / +25.0 | 0, 0 | pass | 33 min |
| round buffer | 6,576 | +787.5 / +1,124.1 | +83.8 / +12.6 | 0, 0 | pass | 26 min |
| scheduler | 36,621 before placement | +140.7 / not reported (after global routing, estimated wires) | not reported | routing not finished | not finished | over 80 min |
| checker | 13,856 | +738.8 / +1,100.6 | +49.7 / +29.0 | 0, 0 | pass | 64 min |
| handoff | 3,633 | +891.0 / +1,151.8 | +82.4 / +37.3 | 0, 0 | pass | 13 min |
| register file | 2,848 | +527.7 / +610.1 | +81.9 / +36.5 | 0, 0 | pass | 10 min |
| release | 12,222 | +337.5 / +1,021.2 | +95.6 / +20.7 | 0, 0 | pass | 47 min |
| frame | 2,995 | +933.1 / +1,177.0 | +82.9 / +37.0 | 0, 0 | pass | 25 min |
| engine, `D_MAX` 5 | not run | | | | | |
| engine, `D_MAX` 11 | 43,533 before placement | -169.8 / not reached (after clock tree synthesis) | repaired at clock tree synthesis | not reached | failed in global routing | 74 min |

The default engine failed after global routing, which itself finished with no
overflow (22 % of the routing resources used). The repair after it inserted
932 buffers on long wires, most of them on the read data of the fusion unit's
link tables, and 20 of those could not be legalized between the macros
(detailed placement error DPL-0036). Its setup slack at the slow corner was
-169.8 ps after clock tree synthesis, with 598 failing endpoints, the worst
of them the fusion unit's `side_q` flops behind the link table read (see
known issues). A first run of this attempt, on the RTL before the RAM
wrappers' read path change, had -415.4 ps after detailed placement on the
same path and was stopped during clock tree synthesis to start this one.

Gate-level run, measured by `make gls` on the synthesized (not laid-out)
`D_MAX` 3 two-engine top of the final RTL (137,802 cells) in Icarus from
unknown state, with only the pins driven. Every control output
(`s_axis_syn_tready`, `m_axis_cmt_tvalid`, `flip_strobe_o`, `pready_o`,
`pslverr_o`, `irq_o`) was known 18 cycles after the reset pins rose, and a
d = 3 experiment released 3 records, each exactly `L` after its close and
equal to the model. The run took 18 minutes, of which 7 were synthesis. The
first run of this release failed: `s_axis_syn_tready` went unknown 60 cycles
after reset. The release timer's spacing compare, as synthesized, passed the
unknown bits of the offered epoch to its result although no epoch was
offered, and that epoch is built from the scheduler's round event register,
which had no reset. That register is now reset.

Formal proofs, measured by `make formal`. Each proof file in `dv/formal`
states what it contains, what it assumes and why its depth was chosen, and
every property is also a concurrent assertion in the RTL, checked by
`make test`.

| Proof | Property | Scope | Engine | Bound | Result |
|---|---|---|---|---|---|
| `release_timing` prove | every reserved record fires once, exactly in its release cycle, with the strobe | release timer | smtbmc bitwuzla | unbounded (k-induction, depth 2) | pass |
| `release_timing` bmc | the same, without the induction invariants | release timer | smtbmc yices | 18 cycles | pass |
| `sched_order` prove | no B launch before both handoff flags, no F launch before its lower flag | scheduler | smtbmc yices | unbounded (k-induction, depth 2) | pass |
| `fuse_parity` bmc | a root's parity and flag equal the XOR and OR of its cluster's defects and boundaries | fusion unit, four vertices | smtbmc bitwuzla | 14 cycles | pass |
| `fuse_parity` bmc_pair | the same | fusion unit, two vertices | smtbmc bitwuzla | 13 cycles | pass |
| `control` bmc | each epoch reserved once, at `T_close + L` (dispatch, results and handoff lie past this depth) | scheduler, checker, handoff and release timer with two abstract engines | smtbmc yices | 16 cycles | pass |

The six tasks of `make formal` took 17 to 139 s each in the CI run below. Outside `make formal`,
`sched_order` cover_free reaches a B launch and an F launch from a free table
state that satisfies the invariants (step 17), and `sched_order` bmc holds from
reset to 23 cycles (349 s).

Coverage, measured by `make coverage` in the CI run below: 3,626 of 3,644
RTL lines (99.5 %) and 1,123 of 1,132 branches (99.2 %), with 63 lines and 4
branches excluded as functions that run only at elaboration, and 63 of 63
cover points of `dv/tb/sbq_*_cover.sv` hit. The exclusions and their reasons
are in `dv/coverage/exclusions.tsv`.

CI time, measured by `.ci/run` on a clean clone of the final commit with an
empty home folder, on the eight cores of this machine while two layout runs
(six threads) used the same cores: the whole run passed in 1,965 s
(33 minutes), of which the coverage suite (111 tests passed, 8 skipped) took
19 minutes. On the release before, a run pinned to two cores took 2,918 s
(49 minutes), with five engine bench cases failing on a dump folder that was
fixed afterwards. The two-core figure has not been taken on this release,
which adds about 3 minutes of register tests and a 4-minute proof of mutant
M12 on one core.

## Known issues

- Layout, after two attempts: neither target of the requirements is laid out
  whole and clean. The `D_MAX` 5 two-engine top (150,020 cells) is past
  what routes here, so its units are laid out one by one. Of those, the
  engine at `D_MAX` 5 (about 30,200 cells) has not been laid out, the
  scheduler's detailed routing had not finished when this release was made
  (+140.7 ps of setup slack at the slow corner after global routing),
  the checker's layout predates the RAM wrappers' read path change, and the
  top's own glue (about 4,300 cells of domain crossing, reset control and the
  commit FIFO) is in no unit. The default engine (43,533 cells) failed after
  global routing: 20 repair buffers on the fusion unit's link table read
  wires could not be legalized between the macros, and its setup slack was
  -169.8 ps at the slow corner after clock tree synthesis (`make pnr-engine`).
  The link table of each fusion port is nine macros (2,448 words of 18 bits,
  folded eight words to a macro word), so every read data bit gathers from
  all nine and crosses the macro array before the fusion unit's compare and
  update logic. The fix is in the RTL (a register stage after the link and
  root table reads, with the step costs of the model to match, or an unfolded
  shape at more area), and has not been made.
- The default engine leaves +273.1 ps of setup slack before placement
  (`make synth-engine`) and the default top +184.7 ps (`make synth-full`), below
  the 300 ps aim for every unit. The worst path runs from the loader's
  artificial mask to the peeling unit's state macro in 28 to 30 levels.
- The gate-level run uses the synthesized netlist, because no top layout
  exists. A routed netlist with clock buffers has not been simulated.
- The minimum input delay of the SDC assumes the far side's clock insertion
  delay is at most about 250 ps at the slow corner. The frame unit's is
  153 ps at `D_MAX` 11. The round buffer's hold slack at the fast corner is
  +12.6 ps, below the flow's 20 ps repair margin.
- A read and a write of the same word of a 1R1W macro in one cycle is not
  defined by the platform views. The RAM wrappers and the macro models assume
  the old word is read.
- Formal: released exactly once at exactly `L` is proved end to end only to
  16 cycles (`control` bmc), which ends before dispatch, results and handoff,
  so result intake once, final result once and handoff mask once are checked
  in simulation only. No B launch is reachable from reset within 29 steps, so
  the B order proof is shown to be reachable only from a free table state.
  The order proof assumes handoff flags that rise at any time. The
  release-timer proof assumes the spacing rule on its reservations. That
  every window reaches a final result is not proved. The fusion proofs reach
  no path compression, and the four-vertex task does not reach a find on a
  merged pair of defects.
- The release timer starts only one record when two entries fall due in the
  same cycle, and the other is never sent. The spacing rule prevents this and
  an assertion checks it, but the timer does not tolerate it.
- Mutant row M12 (`rtl/sbq_grow_eval.sv`, the write phase of the visited
  bits) is proved equivalent by k-induction at depth 8 on the `D_MAX` 3 build
  (`dv/formal/mutant_M12.sby`), under the engine's drive rules only. At the
  growth evaluator's own ports it is not equivalent, because a clear that cuts
  a write-back leaves a different visited word in each version. The engine
  does this only on an abort, and that the scrub rewrites such a word before
  its tag returns is checked by an assertion in simulation, not proved. Rows
  M17 and M30 are waived as equivalent, with their reasons in
  `dv/mutants/waived.tsv`, and M27 is proved equivalent by
  `dv/mutants/eqy/M27.eqy`. Row M21 left the table because its line was dead
  logic and was removed.
- A growth support bit held in one engine changes few windows at 0.1 % noise,
  so on its seed the engine is retired 22 windows after the fault at four
  engines, 21 at eight engines, and not within 34 windows at three engines,
  against the 20 windows of the requirements
  (`test_top_stuck.py::test_stuck_grow`, expected failure). On seeds 2, 3 and
  4 the same node was retired after 6, 16 and 11 windows.
- The checker compares the growth-step count (`grow_count`), not the total
  step count (`steps`). A visited bit held at 0 changed `steps` in 2 of 14
  windows and was never flagged.
- Many read-data bits of the engine's link and peel-state RAMs, held at a
  fixed value, stop the simulation on an engine assertion, so retirement for
  those nodes cannot be tested at the top with assertions on.
- With exactly three enabled engines every engine meets two different
  partners within three epochs, not two as design review finding R8 asks.
- A software retirement from two cycles before to two cycles after the result
  of a window's only copy releases that window not decoded, on time, although
  engines are free, because the copy of a retired engine is never used.
- An engine can still be dispatched up to three cycles after its retirement
  is written. That copy is withdrawn and the window runs again.
- One pick is in flight at a time in the scheduler, about 9 cycles per
  dispatch.
- The stopped-pass cost (`CostStop`, 8 steps) rests on measurement and a bound
  of eight lookups in flight, not on a proved worst case. A stopped pass still
  waits for the lookups already issued.
- The engine-count builds 5 to 8 run at `D_MAX` 5. At `D_MAX` 11 the engine
  counts other than four are linted only.
- The decoding sanity figures rest on 100 trials per distance. A model-only
  estimate over 1,000 trials gives 65 failures at d = 5 against 23 at d = 7, so
  another seed could, with a chance of a few per cent, not show d = 7 lower.
- The scheduler keeps window deadlines and latest dispatch cycles in 22 bits
  and rebuilds full cycle values from the cycle counter, which holds while
  every stored time lies within 2^21 cycles of the counter (`L` is a 20-bit
  field). Simulation assertions compare them with full-width copies, and no
  proof covers it.
- The APB read word and error flops of the register file have no reset. They
  load in every cycle from driven inputs and reach the ports only through an
  access phase (`pslverr_o` is gated by `pready_o`), so the gate-level run
  leaves reset with both known. `pslverr_o` can be high for one cycle outside
  an access phase when a master abandons a setup phase as `presetn_i` falls,
  as the interface specification states.
