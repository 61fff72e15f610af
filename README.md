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
  error buffer, and a C header in `sw/sbq_regs.h`.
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
| `make synth` | synthesis of the units, the `D_MAX` 5 engine, the `D_MAX` 5 two-engine top and the default top with the OpenROAD flow scripts, with cells per kept module and slow-corner timing before placement |
| `make pnr` | layout of each target of `PNR_TARGETS` (default: the `D_MAX` 5 two-engine top and the default engine) from `syn/config.mk` and `syn/constraint.sdc`, then `syn/layout_check.tcl`, which fails on an unrouted net, a router DRC violation or negative setup or hold slack at the WC or BC corner |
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
`test_top_stuck.py::test_duplicated_share` found 44 of 44 windows run on two or
more copies.

Engine-count sweep, measured by `make top-sweep` (`D_MAX` 5, d = 5, 0.5 %
noise, 20 windows, one engine retired by software in mid-run).

| Engines | Duplicated windows | Voted windows |
|---|---|---|
| 5 | 14 | 6 |
| 6 | 6 | 14 |
| 7 | 1 | 19 |
| 8 | 1 | 19 |

These counts were taken before the checker was corrected to flag and count a
window run on three copies as duplicated too, so the voted windows are
counted in the second column only.

Long engine run, measured by `make soak-engine` (2,000 windows per `D_MAX`,
seeds 101 to 108) on the final RTL: 2,000 random windows at each `D_MAX` of 3,
5, 11 and 17, 1,556 of the 8,000 overflow windows, every window checked per
corrected edge against the model, with no failure. On the engine RTL before
its area rework the same run took 4,000 windows at `D_MAX` 3 and 5, 5,750 at
11 and 3,250 at 17 and found only the overflow case that
`test_engine.py::test_engine_case` now keeps.

Mutants, measured by `make mutants`: of the 29 rows, 25 are killed by their
tests, one (M27) is proved equivalent with eqy, two (M17, M30) are waived as
equivalent with their reasons, and one (M12) waits (see known issues).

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
`make synth-UNIT` (units at `D_MAX` 11 with four engines, zero wire load,
high-fanout nets buffered in memory before timing, a third of the period on
each side of every port). Cells include flops and macros.

| Target | Make target | Cells | Macros | Setup slack (ps) |
|---|---|---|---|---|
| engine, `D_MAX` 11 | `make synth-engine` | 49,216 | 93 | +211.6 |
| scheduler | `make synth-scheduler` | 44,546 | 0 | +325.5 |
| checker | `make synth-checker` | 29,280 | | +703.3 |
| round buffer | `make synth-round_buffer` | 14,795 | 10 | +753.5 |
| ingest | `make synth-ingest` | 12,508 | 0 | +349.3 |
| release | `make synth-release` | 11,438 | 4 | +363.7 |
| frame | `make synth-frame` | 5,117 | 0 | +923.6 |
| top, `D_MAX` 5, two engines | `make synth-top` | 171,526 | 52 | +93.0 port to port (APB read), +508.1 register to register |
| top, `D_MAX` 3, two engines | `make synth-top SBQ_DMAX=3 SBQ_ENGINES=2` | 159,819 | | not timed |
| top, `D_MAX` 11, four engines | `make synth-full` | 398,756 | 422 | +127.3 port to port, +267.3 register to register |

The engine and the `D_MAX` 5 top were taken on the final RTL except the
growth unit's stopped-pass change and the scheduler's assertion section, the
`D_MAX` 3 top on the final RTL, and each unit after its timing changes. The default top was taken before the
engine's area rework and the scheduler's registered engine interface. In the
`D_MAX` 5 top the scheduler holds 56,471 cells and each engine about 31,100,
of which 13,100 are in the fusion unit.

Layout at 2,083 ps, measured by `make pnr PNR_TARGETS=<unit>` on four cores at
both corners. Neither target of the requirements fits what the flow routes on
these machines (about 60,000 cells), so units of the default build were laid
out in their place. Every net was routed with no router DRC violation. The
release unit was laid out before its spacing query was registered, and has
not been laid out again.

| Target | Cells | Setup WC / BC (ps) | Hold WC / BC (ps) | Run time |
|---|---|---|---|---|
| frame, `D_MAX` 11 | 5,876 | +625.1 / +1,089.8 | +82.4 / +37.0 | 43 min |
| release, `D_MAX` 11 | 12,749 | +331.8 / +981.8 | +89.6 / +18.0 | 48 min |

Gate-level run, measured by `make gls` on the synthesized (not laid-out)
`D_MAX` 3 two-engine top of the final RTL (159,819 cells) in Icarus from
unknown state, with only the pins driven. Every control output
(`s_axis_syn_tready`, `m_axis_cmt_tvalid`, `flip_strobe_o`, `pready_o`,
`pslverr_o`, `irq_o`) was known 18 cycles after the reset pins rose, and a
d = 3 experiment released 3 records, each exactly `L` after its close and
equal to the model. The run took 24 minutes.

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

The six tasks of `make formal` took 8 to 115 s each in the CI run below. Outside `make formal`,
`sched_order` cover_free reaches a B launch and an F launch from a free table
state that satisfies the invariants (step 17), and `sched_order` bmc holds from
reset to 23 cycles (349 s).

Coverage, measured by `make coverage` in the CI run below: 3,534 of 3,552
RTL lines (99.5 %) and 1,103 of 1,112 branches (99.2 %), with 63 lines and 4
branches excluded as functions that run only at elaboration, and 63 of 63
cover points of `dv/tb/sbq_*_cover.sv` hit. The exclusions and their reasons
are in `dv/coverage/exclusions.tsv`.

CI time, measured by `.ci/run` on a clean clone with an empty home folder.
On six cores (`taskset -c 2-7`, with a gate-level run on the same cores) the
whole run passed in 1,333 s (22 minutes), of which the coverage suite took
12 minutes. Pinned to two cores (`taskset -c 0,1`, the other work of the
machine kept off them) it took 2,918 s (49 minutes), on a commit before the
last fixes, where five engine bench cases failed at the end of their run on
a wrong dump folder, so the final coverage check (under a minute) did not
run.

## Known issues

- `make pnr` has not laid out either target of the requirements. After the
  macro mapping and the engine's area rework the `D_MAX` 5 two-engine top
  synthesizes to 171,526 cells (469,275 before) and the default engine to
  49,216 cells with 93 macros (144,878 before), both past the roughly 60,000
  cells that route here. The `D_MAX` 3 two-engine top is 159,819 cells. The
  scheduler (56,471 cells at `D_MAX` 5) and the fusion unit (about 13,100 per
  engine at `D_MAX` 5) are the largest blocks of logic. Only the frame and
  release units have been laid out. Ingest, the round buffer, the scheduler
  and the checker have not.
- The default engine leaves +211.6 ps of setup slack before placement
  (`make synth-engine`), below the 300 ps aim for every unit. The worst path
  runs from the loader's artificial mask to the peeling unit's state macro in
  28 levels. The `D_MAX` 5 top leaves +93.0 ps port to port on the APB read
  path, and the default top, taken before the last reworks, +127.3 ps.
- The gate-level run uses the synthesized netlist, because no top layout
  exists. A routed netlist with clock buffers has not been simulated.
- The minimum input delay of the SDC assumes the far side's clock insertion
  delay is at most about 250 ps at the slow corner. The frame unit's is
  153 ps. The release unit's hold slack at the fast corner is +18.0 ps, below
  the flow's 20 ps repair margin.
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
- Mutant row M12 (`rtl/sbq_grow_eval.sv`, the write phase of the visited bits)
  survives its test and is equivalent by analysis. Its eqy harness
  `dv/mutants/eqy/M12.eqy` ran without a counterexample but did not finish
  within its 25-minute limit, so the row waits in
  `dv/mutants/pending_units.txt`. Rows M17 and M30 are waived as equivalent,
  with their reasons in `dv/mutants/waived.tsv`, and M27 is proved equivalent
  by `dv/mutants/eqy/M27.eqy`. Row M21 left the table because its line was
  dead logic and was removed.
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
