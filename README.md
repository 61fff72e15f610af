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
- Duplicate checker: two copies compared on a growth signature, the fusion
  checksum and the peel output, three voted, strikes and retirement of a
  faulty engine, and a window whose copy is lost to a retirement run again.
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
| `make formal` | the SymbiYosys proofs of `dv/formal` in `FORMAL_TASKS`, failing on any task that does not end as its file expects (a pass, or a reached cover marked as an expected failure) |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | every cocotb bench and the model's unit tests on Verilator coverage builds (fixed seeds, assertions on, random initial state), then `dv/coverage/check_coverage.py` |

`make test` runs the same suite without coverage. The shipped builds, each
with a top-level test in CI, are `D_MAX` 3 (two engines), 5, 7, 11 and 17 (four
engines) and the engine counts 3, 5, 7 and 8 at `D_MAX` 5 and 6 at `D_MAX` 3.

Outside CI:

| Target | What it runs |
|---|---|
| `make synth` | synthesis of the units, the `D_MAX` 5 engine, the `D_MAX` 5 two-engine top and the default top with the OpenROAD flow scripts, with cells per kept module and slow-corner timing before placement (worst path, worst register-to-register path and worst port-to-port path) |
| `make pnr` | layout of the `D_MAX` 5 two-engine top in the flow's hierarchical mode (`make pnr-tophier`), then of the default engine whole (`make pnr-engine`), from `syn/config.mk` and `syn/constraint.sdc`, each followed by `syn/layout_check.tcl`, which fails on an unrouted net, a router DRC violation or negative setup or hold slack at the WC or BC corner |
| `make pnr-tophier` | `make pnr-blocks` (the engine and the scheduler of that build hardened as blocks, `syn/sbq_engine_syn` and `syn/sbq_scheduler_syn`, each checked and abstracted), the flat synthesis of the top, `syn/block_netlist.py` putting each block in place of its module, then the layout of the top with the blocks as macros; `make pnr-<unit>` with `SBQ_DMAX` and `SBQ_ENGINES` lays out one unit, and `make pnr-units` the units of the `D_MAX` 5 two-engine build one by one |
| `make gls` | the `D_MAX` 3 two-engine top netlist in Icarus from unknown state |
| `make sanity` | logical failure rates at 1 % noise, d = 5 and 7 |
| `make top-sweep` | the engine-count builds of `dv/tests/test_top_sweep.py` with every test |
| `make soak-engine` | the engine bench over `SOAK_WINDOWS` random windows per `D_MAX` of 3, 5, 11 and 17, with stream bubbles, dispatch delays, aborts, core resets and noise up to overflow |
| `make soak-top` | the fault probe of `dv/tests/test_top_stuck.py`: growth, fusion and peeling nodes held in one engine on three seeds, the stuck growth node at three and eight engines, and the stuck-bit probe of the engine RAMs |
| `make formal-deep` | the proofs too long for CI: the release spacing proof, the composed control to the release of a B window, the covers of the epoch proof and the deep fusion tasks |

## Measured results

The figures below name the make target that took them and the RTL they were
taken on. This release changed the engine (growth signature, registered table
reads in the fusion, peeling and growth units, the loader's output register),
the checker and scheduler (a window sent back after a retirement) and
the release timer (beats of a record and a queued record follow without an idle cycle). A figure taken before those changes says so.

### Release timing and model agreement

Every record and strobe of every top-level test (`dv/tests/test_top*.py`) is
checked against `T_close + L` with zero cycles of deviation. A record that
leaves after its release cycle passes only when the sink held
`m_axis_cmt_tready` low while the records ahead of it were sent, and every
record of a non-overflow window is checked against the model. Each of those
tests passes on this release's RTL or stands in the known issues.

### Decoding sanity

Measured by `make sanity` on the RTL of the release before this one (`D_MAX` 7
build, scaled rates, 1 % data and measurement noise, 100 trials of four commit
periods per distance, 400 periods). The bench seed is 1100 and the experiment
of trial n at distance d has seed 1100 + 1000 d + n. Every record agreed with
the model. It was not run again on this release's RTL.

| d | Periods | Logical failures | Rate per trial |
|---|---|---|---|
| 5 | 400 | 5 | 0.05 |
| 7 | 400 | 1 | 0.01 |

### Duplicate checker

Measured by `make test` (`dv/tests/test_top_stuck.py`) on this release's
engine and checker, default build, d = 11 and 0.1 % noise, with a fault held
inside one engine.

| Test | Node held | Outcome |
|---|---|---|
| `test_top_stuck.py::test_stuck_fuse` | fusion root-table read bit of engine 3 at 1 (changes only the fusion checksum) | retired 6 windows after the fault |
| `test_top_stuck.py::test_stuck_peel` | peeling state read bit of engine 2 at 1 | retired 9 windows after the fault |
| `test_top_stuck.py::test_stuck_grow` | growth support read bit of engine 1 at 1 | retired 22 windows after the fault (known issue) |

`test_top.py::test_stuck_engine` (data-mask bit of engine 2's result at 1)
retired engine 2 six windows after the fault on this release's RTL. No healthy engine was retired and
every record left on time in each run. `test_top_stuck.py::test_duplicated_share`
found 44 of 44 windows run on two or more copies, on the RTL of the release
before.

The fault probe, measured by `make soak-top` (`test_top_stuck.py::test_fault_probe`)
on this release's engine, holds one node of engine 1 of four from epoch 2 of a
d = 11 experiment at 0.1 % noise and runs 34 windows after the fault, on seeds
1001, 2001 and 3001. The table gives the windows to retirement per seed, or nc
where no compared value changed in the run, or never where a compared value
changed but the engine was not retired within the 34 windows. Runs marked * are
those where an assertion of the faulted engine fired and the run continued
with Verilator's error limit raised (every assertion stays on, and one outside
engine 1 fails the run), because Verilator 5.052 ignores the scope of
`$assertoff`.

| Node of engine 1 | Held | 1001 | 2001 | 3001 |
|---|---|---|---|---|
| space support bank 0, bit 2 | 1 | 22 | 6 | 18 |
| space support bank 0, bit 0 | 0 | 22 | 6 | 18 |
| space support bank 1, bit 1 | 1 | 22 | 6 | 18 |
| time support bank 2, bit 0 | 0 | 22 | 6 | 18 |
| time support bank 3, bit 1 | 1 | 23 | 7 | 14 |
| visited bank 0, bit 0 | 0 | 22* | 11* | never* |
| visited bank 2, bit 0 | 0 | 22* | 13* | never* |
| visited bank 1, bit 0 | 1 | nc | nc | nc |
| frontier list 0, bit 0 | 1 | nc | nc | nc |
| frontier list 1, bit 4 | 0 | nc | nc | nc |
| frontier list 0, bit 17 | 0 | 7* | 7 | 7* |
| fusion root table, bit 3 | 1 | 5 | 6 | 6 |
| peeling state, bit 4 | 1 | 27 | 6 | 26 |
| link table, 23 bit and value pairs | 0, 1 | nc on all* | never on 11, 11 on 1, nc on 11* | not run |
| peeling state, 20 bit and value pairs | 0, 1 | 5 to 22, nc, or never on 6* | 6 to 11, nc, or never on 5* | not run |

In all 133 runs no healthy engine was retired, no record was lost, every
record left at exactly `L`, and the pool never hung. The cycle backstop fired
once, on the faulted engine (link table bit 0 at 1, seed 2001), which was
retired 11 windows later. The 35 runs over 20 windows are listed in the known
issues.

### Engine-count sweep

Measured by `make top-sweep` (`D_MAX` 5, d = 5, 0.5 % noise, 20 windows, one
engine retired by software in mid-run) on the RTL of the release before this
one, with every test of the sweep passing. A window run on three copies
counts in both columns. It was not run again in full on this release. The
three-engine build's retirement and pairing tests and its engine sweep were
run on this release's scheduler and checker.

| Engines | Duplicated windows | Voted windows |
|---|---|---|
| 5 | 20 | 6 |
| 6 | 20 | 14 |
| 7 | 20 | 19 |
| 8 | 20 | 19 |

### Long engine run

Measured by `make soak-engine` (2,000 windows per `D_MAX`, seeds 101 to 108)
on the engine RTL of the release before this one: 2,000 random windows at
each `D_MAX` of 3, 5, 11 and 17, 1,556 of the 8,000 overflow windows, every
window checked per corrected edge against the model, with no failure. It was
not run on this release's engine.

### Engine step rates

Measured by `make test` (`dv/tests/test_engine_smoke.py::test_step_costs`,
`D_MAX` = 17 build) on this release's engine. The targets are one frontier
vertex, one fusion and one peeled edge per two cycles or better. The frontier
figure is the slope of pass cycles over visits, so it includes the fill of
each pass, which weighs most at d = 5 (11 passes, 53 visits). The tree-edge
figure includes the leaf search. `CostPass` is 24.

| d | Cycles per frontier vertex | Per fusion | Per tree edge (leaf search and peel) | Worst pass turnaround |
|---|---|---|---|---|
| 5 | 2.13 | 0.42 | 2.82 | 19 |
| 7 | 2.02 | 0.91 | 2.39 | 20 |
| 11 | 2.00 | 1.16 | 2.24 | 21 |
| 17 | 2.00 | 1.12 | 2.21 | 19 |

### Synthesis

Slow-corner timing before placement at 2,083 ps, measured by `make synth-UNIT`
(units at `D_MAX` 11 with four engines unless stated, zero wire load,
high-fanout nets buffered in memory before timing, a third of the period on
each side of every port). Cells include flops and macros. The slack is that
of the worst path, with its kind where the worst register-to-register path
differs. The engine and release rows are this release's RTL. The other rows
were taken on the RTL of the release before, and the units whose RTL changed
since are marked.

| Target | Make target | Cells | Macros | Setup slack (ps) |
|---|---|---|---|---|
| engine, `D_MAX` 11 | `make synth-engine` | 50,215 | 93 | +463.9 (growth data stage to fusion `side_q`) |
| engine, `D_MAX` 5 | `make synth-engine-d5` | 33,284 | 19 | +316.2, before the growth read stage |
| scheduler (changed since) | `make synth-scheduler` | 39,744 | 0 | +476.5 input to register, +723.1 register to register |
| scheduler, `D_MAX` 5, two engines (changed since) | `make synth-scheduler SBQ_DMAX=5 SBQ_ENGINES=2` | 36,621 | 0 | +494.7 input to register, +715.0 register to register |
| checker (changed since) | `make synth-checker` | 26,064 | 32 | +572.8 |
| round buffer | `make synth-round_buffer` | 14,047 | 10 | +711.3 input to register |
| ingest | `make synth-ingest` | 12,508 | 0 | +349.3 port to port, +1,032.4 register to register |
| release | `make synth-release` | 10,612 | 4 | +395.6 input to register, +720.7 register to register |
| frame | `make synth-frame` | 4,833 | 0 | +949.8 input to register |
| handoff | `make synth-handoff` | 981 | 4 | +1,061.6 macro to output |
| register file | `make synth-regs` | 2,457 | 0 | +557.1 port to port (reset pin to `pslverr_o`) |
| top, `D_MAX` 5, two engines | `make synth-top` | 150,020 | 52 | +315.3 register to register (growth unit), +355.6 port to port |
| top, `D_MAX` 11, four engines | `make synth-full` | 296,075 | 422 | +184.7 register to register (engine loader to peeling state macro), +332.8 port to port |

The default top was not synthesized again on this release, so its figure
still shows the engine path that this release cut.

### Layout

Layout at 2,083 ps at both corners. The `D_MAX` 5 two-engine top is laid out
in the flow's hierarchical mode (`make pnr-tophier`), and the default engine
whole (`make pnr-engine`). Neither target reached a clean routed result on
this release. The runs below are what was reached, each on the RTL it names.

| Target | RTL | Cells | Setup WC (ps) | DRC, unrouted | Stage reached | Run time |
|---|---|---|---|---|---|---|
| engine block, `D_MAX` 5 (flow of `syn/sbq_engine_syn`, routed to M6) | release before, without this release's engine changes | 29,845 before placement, 33,002 after repair, 19 macros | +196.6 after global routing (estimated wires), no hold violation | 9,633 router violations after the first detailed routing pass | stopped in detailed routing to free memory for the default engine | 65 min to global routing, 65 min in detailed routing |
| top, `D_MAX` 5, two engine blocks (`SBQ_UNIT=tophier`, floorplan only) | release before | 83,718 instances with the blocks | not timed | not routed | floorplan, macro placement and power grid, with no error | 8 min |
| engine, `D_MAX` 11 (`make pnr-engine`) | this release's fusion, peeling and loader read stages, without the growth signature and the growth read stage | 47,797 before placement, 93 macros | +32.2 after clock tree synthesis (placement estimates), no setup or hold violation, 31 maximum slew violations | not reached | global routing with no overflow (23 % of the routing resources), then its repair, still running when this release was made | 47 min to clock tree synthesis, 29 min of global routing |

The hierarchical top's floorplan shows the flat remainder with only the
engines hardened is 83,718 instances, past what routes in this machine's
memory, so `make pnr-tophier` hardens the scheduler as well. The engine
block's global routing used 12 % of the routing resources with no overflow,
and its first detailed routing pass left 9,633 violations. The block's abstract used by the
floorplan run was taken from its global routing stage.

### Gate-level run

Measured by `make gls` on the synthesized (not laid-out) `D_MAX` 3 two-engine
top of the RTL of the release before this one (137,802 cells), in Icarus from
unknown state with only the pins driven. Every control output
(`s_axis_syn_tready`, `m_axis_cmt_tvalid`, `flip_strobe_o`, `pready_o`,
`pslverr_o`, `irq_o`) was known 18 cycles after the reset pins rose, and a
d = 3 experiment released 3 records, each exactly `L` after its close and
equal to the model. It was not run on this release's RTL.

### Formal proofs

The tasks of `make formal` were measured by that target on this release's
RTL, with two tasks at a time on a machine that other jobs kept loaded. The
tasks marked `make formal-deep` were run one by one on the RTL before the
growth read stage and the release timer change, with about 20 runnable jobs
on eight cores. Each proof file in `dv/formal` states what it contains, what it assumes
and why its depth was chosen.

| Proof | Property | Scope | Engine | Bound | Result | Time |
|---|---|---|---|---|---|---|
| `release_timing` prove | every reserved record fires once, exactly in its release cycle, with the strobe | release timer | smtbmc bitwuzla | unbounded (k-induction, depth 2) | pass | 201 s |
| `release_timing` one_due | at most one record falls due per cycle | release timer | smtbmc bitwuzla | unbounded (depth 1) | pass | 15 s |
| `release_timing` bmc | the same as prove, without the induction invariants | release timer | smtbmc yices | 18 cycles | pass | 72 s |
| `unpack_latency` prove | the unpack unit is busy at most 18 cycles (18 is reached) | ingest unpack, `D_MAX` 3 | abc pdr | unbounded | pass | 1 s |
| `epoch` prove_count | every closing beat that ingest accepts gives exactly one reservation, of the right kind | ingest, scheduler and release timer | smtbmc yices | unbounded (k-induction, depth 6) | pass | 9 s |
| `epoch` prove_spacing | the reservation is at `T_close + L`, in a free entry, and apart from every pending release by `R_MAX` | the same | smtbmc yices, bitwuzla | unbounded | undecided (time-out at 20 and 50 min, `make formal-deep`) | |
| `sched_order` prove | no B launch before both handoff flags, no F launch before its lower flag | scheduler | smtbmc yices | unbounded (k-induction, depth 2) | pass | 19 s |
| `fuse_parity` bmc | a root's parity and flag equal the XOR and OR of its cluster's defects and boundaries | fusion unit, four vertices | smtbmc bitwuzla | 15 cycles | pass | 76 s |
| `fuse_parity` bmc_pair | the same | fusion unit, two vertices | smtbmc bitwuzla | 13 cycles | pass | 34 s |
| `fuse_parity` deep | the same, through a path compression (cover at step 14) and a find on a merged pair of defects (cover at step 15) | fusion unit, four vertices | smtbmc bitwuzla | 16 cycles | pass (`make formal-deep`) | 12 min, covers 36 min |
| `control` bmc | each epoch reserved once at `T_close + L`, B and F launches after their masks, each mask written once, each result taken once, one final result per launch by its deadline plus 16 cycles, 22-bit table times equal to the full ones | scheduler, checker, handoff and release timer with two abstract engines that may hang, d = 3, L = 496, BUDGET = 128 | smtbmc yices | 16 cycles (ends before the first dispatch) | pass | 73 s |
| `control` reach_a | an A window's final result is reachable | the same | abc bmc3 | step 22 | reached (`make formal-deep`) | 4 min |
| `control` deep | the release of the B window after the first A window | the same | abc bmc3 | 530 cycles asked | not completed (42 steps in 4 min, then about 15 s a step) | |

The table below gives each assumption of the release-timing chain and what discharges it.

| Assumption | Made by | Discharged by |
|---|---|---|
| every reservation is in a free, unused entry, 2 to 2^31 - 1 cycles ahead | `release_timing` | `epoch` prove_spacing, undecided |
| reservations are apart by `R_MAX` from every pending release | `release_timing` | `epoch` prove_spacing, undecided |
| one legal L and BUDGET per experiment | `epoch` | not discharged (a bmc with free values per experiment reached 26 cycles) |
| at most six release entries in use | `epoch` | not discharged (see the known issue on a header accepted as the last entry is reserved) |
| the unpack unit is busy at most 18 cycles | `epoch` | `unpack_latency` prove |
| handoff flags fall only at a clear | `sched_order` | not discharged |

So exactly once is proved unbounded, and exactly at `L` only to 16 cycles.

### Coverage

Measured by `make coverage` in the CI run below: 3,806 of 3,839 RTL lines
(99.1 %) and 1,187 of 1,200 branches (98.9 %), with 63 lines and 4 branches
excluded as functions that run only at elaboration, and 64 of 64 cover points
of `dv/tb/sbq_*_cover.sv` hit. The exclusions and their reasons are in
`dv/coverage/exclusions.tsv`.

### Mutants

Measured by `make mutants` in the CI run below: of the 30 rows, 26 are killed
by their tests, two are proved equivalent (M27 with eqy, M12 with the
SymbiYosys miter `dv/formal/mutant_M12.sby`), and two (M17, M30) are waived
as equivalent with their reasons. Row M20 left the table on this release,
because the peeling unit's read stage removed its line, and rows M31 and M32
were drawn in its place and that of M21 (`make mutants-draw`, seed 2).

### CI time

Measured by `.ci/run` on a clean clone of this release's RTL and tests with
an empty home folder, on the eight cores of this machine while a layout run
(four threads) used the same cores: the whole run passed in 2,347 s
(39 minutes), of which the coverage suite (115 tests passed, 10 skipped, 2
expected failures) took 18 minutes. The run pinned to two cores was not taken
on this release. The last one, on the release before the one before, took
2,918 s.

## Known issues

- Layout, first attempt of the hierarchical plan: neither layout target is
  laid out clean. The `D_MAX` 5 engine block stopped in detailed routing with
  9,633 router violations after the first pass, the scheduler block was not
  run, and the top was run to its power grid only, with the engines alone as
  blocks. The default engine, on the RTL with the fusion,
  peeling and loader read stages, had +32.2 ps of setup slack after clock tree
  synthesis where the attempt before had -169.8 ps, and its global routing
  finished with no overflow, but the repair after global routing was still
  running when this release was made, so detailed routing and the sign-off
  check were not reached. The gate-level run therefore still uses a
  synthesized netlist, and a routed netlist with blocks and clock tree has not
  been simulated.
- The scheduler is 36,621 cells at `D_MAX` 5 with two engines, against an aim
  of 15,000 with its per-window record in a RAM behind the wrapper. That
  rework was not made.
- Area that does not scale with distance: the `D_MAX` 3 two-engine top is
  137,802 cells, 92 % of the `D_MAX` 5 one. Cells per module at `D_MAX` 3, 5
  and the default build were not reported on this release, and the release
  timer and ingest were not reduced.
- The default top was not synthesized again on this release. Its last figure,
  +184.7 ps (`make synth-full`), is below the 300 ps aim and lies on the
  loader-to-peeling path that this release registered.
- A header can be accepted in the cycle in which the scheduler reserves the
  last free release entry, because ingest judges release room on a flag
  registered one cycle earlier. Two cycles later the scheduler reserves again
  with no entry free and overwrites entry 0 while it is in use. The `epoch`
  k-induction found this from a state with seven entries in use and one
  record streaming under sink back-pressure. It was not reproduced from reset,
  and the simulation assertions `a_reserve_free` and `a_epoch_entry` would
  fire on it. It is not fixed, so the `epoch` proofs assume at most six
  entries in use.
- Formal: released exactly once is proved unbounded (`epoch` prove_count), but
  exactly at `L` and the spacing rule that the release-timer proof assumes are
  undecided (`epoch` prove_spacing timed out at 20 and 50 minutes). The
  composed control bmc ends at 16 cycles, before the first dispatch, so result
  taken once, final result once, mask written once and the final result by
  the deadline plus 16 cycles are asserted there but not exercised, and the
  deep run did not reach the release of a B window. That every launched window
  reaches a final result is not proved. The frame is in no proof. The order
  proof assumes handoff flags that fall only at a clear.
- The release timer starts only one record when two entries fall due in the
  same cycle. `release_timing` one_due proves this unreachable under the
  release proof's assumptions, which rest on the undecided spacing proof.
- The stuck growth node is retired later than 20 windows on its seed at four
  engines (22), at eight (21), and not within 34 windows at three
  (`test_top_stuck.py::test_stuck_grow` and `test_stuck_grow_rare`, expected
  failures), although the checker now compares the growth signature. The held
  bit changes the growth of 2 of the 12 windows that the faulted engine shares
  with another, and retirement needs two different partners. In the fault
  probe 35 of 133 runs were over 20 windows: every support node on seed 1001
  (22 or 23), the CI peeling node on seeds 1001 and 3001 (27 and 26), and 24
  runs never retired within 34 windows (11 link table bits, 11 peeling state
  bits, and the visited bit at 0 on seed 3001). Peeling state bit 8 at 0 on
  seed 2001 changed 4 windows and was not retired, which has not been
  examined.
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
- A window of three copies whose only majority copy belongs to an engine
  retired by that verdict is now run again although outvoted copies exist.
  This has no test. A window that also lost a copy to a deadline abort is sent
  back and released not decoded about 12 cycles later than before, inside
  `TAIL`, and only the scheduler test exercises it.
- An engine can still be dispatched up to three cycles after its retirement
  is written. That copy is withdrawn and the window runs again.
- One pick is in flight at a time in the scheduler, about 9 cycles per
  dispatch.
- The per-tree-edge rate, which includes the leaf search, is 2.21 to 2.82
  cycles (`test_step_costs`), above the two cycles per peeled edge of the
  targets. The peel alone is not measured separately.
- The stopped-pass cost (`CostStop`, 8 steps) rests on measurement and a bound
  of eight lookups in flight, not on a proved worst case. The worst walk fill
  and fusion tail at d = 11 add up to 23 of the 24 cycles of `CostPass`.
- A growth pass stopped while its vertex is an answered lookup, a case of the
  growth signature's stop word, was not reached by the tests or a
  1,500-window engine run. It was checked only with lookup stalls forced in a
  local run, which matched the model.
- The long engine run, the decoding sanity run, the engine-count sweep, the
  gate-level run and the default top's synthesis were not taken on this
  release's RTL.
- Mutant row M12 (`rtl/sbq_grow_eval.sv`, the write phase of the visited
  bits) is proved equivalent by k-induction at depth 8 on the `D_MAX` 3 build
  (`dv/formal/mutant_M12.sby`), under the engine's drive rules only and with an
  invariant that repeats the RTL's visited-index formula. At the growth
  evaluator's own ports it is not equivalent, because a clear that cuts a
  write-back leaves a different visited word in each version. The engine does
  this only on an abort, and that the scrub rewrites such a word before its
  tag returns is checked by an assertion in simulation, not proved. Rows M17 and M30 are waived as equivalent, with
  their reasons in `dv/mutants/waived.tsv`, and M27 is proved equivalent by
  `dv/mutants/eqy/M27.eqy`. Rows M20 and M21 left the table because their
  lines are gone.
- The frontier lists and the feed queue of the growth unit each hold the same
  two-entry landing logic behind their registered reads
  (`rtl/sbq_grow_front.sv` and `rtl/sbq_grow_feed.sv`), written twice rather
  than as one module.
- The late-record check of the top-level bench accepts a late record when the
  sink held `tready` low in any cycle since the chain of queued records began,
  however late. `test_top_stuck.py` does not use the check that a build's test
  list matched every test, so a mistyped name there runs nothing.
- Many read-data bits of the engine's link and peel-state RAMs, held at a
  fixed value, stop the simulation on an engine assertion, so retirement for
  those nodes is tested only in the fault probe.
- The engine-count builds 5 to 8 run at `D_MAX` 5. At `D_MAX` 11 the engine
  counts other than four are linted only.
- The decoding sanity figures rest on 100 trials per distance. A model-only
  estimate over 1,000 trials gives 65 failures at d = 5 against 23 at d = 7, so
  another seed could, with a chance of a few per cent, not show d = 7 lower.
- The scheduler keeps window deadlines and latest dispatch cycles in 22 bits
  and rebuilds full cycle values from the cycle counter, which holds while
  every stored time lies within 2^21 cycles of the counter (`L` is a 20-bit
  field). Simulation assertions and the control bmc (16 cycles) compare them
  with full-width copies, and no unbounded proof covers it.
- The minimum input delay of the SDC (300 ps) is a requirement on the
  integrator, stated in the interface specification. The round buffer's hold
  slack at the fast corner was +12.6 ps in its last layout, below the flow's
  20 ps repair margin.
- A read and a write of the same word of a 1R1W macro in one cycle is not
  defined by the platform views. The RAM wrappers and the macro models assume
  the old word is read.
- The APB read word and error flops of the register file have no reset. They
  load in every cycle from driven inputs and reach the ports only through an
  access phase (`pslverr_o` is gated by `pready_o`), so the gate-level run
  leaves reset with both known. `pslverr_o` can be high for one cycle outside
  an access phase when a master abandons a setup phase as `presetn_i` falls,
  as the interface specification states.
